// ============================================================================
// bol_fft_bfly.v : radix-2^2 butterfly with twiddle multiplies
// ============================================================================
// Five cycles from x to y. The twiddles and the shift are taken two cycles
// after x, as the sums reach the multipliers.
module bol_fft_bfly #(
    parameter DW = 16
) (
    input  wire            clk,
    input  wire            radix2,
    input  wire [4*DW-1:0] x_re,
    input  wire [4*DW-1:0] x_im,
    input  wire [3*18-1:0] w_re,
    input  wire [3*18-1:0] w_im,
    input  wire [     4:0] shift,
    output wire [4*DW-1:0] y_re,
    output wire [4*DW-1:0] y_im
);

  localparam SW = DW + 2;
  localparam signed [17:0] UNITY = 18'sd65536;

  wire signed [DW-1:0] x0_re = x_re[0*DW+:DW];
  wire signed [DW-1:0] x1_re = x_re[1*DW+:DW];
  wire signed [DW-1:0] x2_re = x_re[2*DW+:DW];
  wire signed [DW-1:0] x3_re = x_re[3*DW+:DW];
  wire signed [DW-1:0] x0_im = x_im[0*DW+:DW];
  wire signed [DW-1:0] x1_im = x_im[1*DW+:DW];
  wire signed [DW-1:0] x2_im = x_im[2*DW+:DW];
  wire signed [DW-1:0] x3_im = x_im[3*DW+:DW];

  // first radix-2 stage
  // Radix-4 pairs x0 with x2 and x1 with x3; the radix-2 pass pairs
  // neighbours, so the partners swap.
  wire signed [DW-1:0] p_re = radix2 ? x1_re : x2_re;
  wire signed [DW-1:0] p_im = radix2 ? x1_im : x2_im;
  wire signed [DW-1:0] r_re = radix2 ? x2_re : x1_re;
  wire signed [DW-1:0] r_im = radix2 ? x2_im : x1_im;

  reg signed  [SW-1:0] a0_re_s1;
  reg signed  [SW-1:0] a0_im_s1;
  reg signed  [SW-1:0] a1_re_s1;
  reg signed  [SW-1:0] a1_im_s1;
  reg signed  [SW-1:0] a2_re_s1;
  reg signed  [SW-1:0] a2_im_s1;
  reg signed  [SW-1:0] a3_re_s1;
  reg signed  [SW-1:0] a3_im_s1;
  reg                  radix2_s1;

  function signed [SW-1:0] ext;
    input signed [DW-1:0] value;
    begin
      ext = {{(SW - DW) {value[DW-1]}}, value};
    end
  endfunction

  always @(posedge clk) begin
    a0_re_s1  <= ext(x0_re) + ext(p_re);
    a0_im_s1  <= ext(x0_im) + ext(p_im);
    a1_re_s1  <= ext(x0_re) - ext(p_re);
    a1_im_s1  <= ext(x0_im) - ext(p_im);
    a2_re_s1  <= ext(r_re) + ext(x3_re);
    a2_im_s1  <= ext(r_im) + ext(x3_im);
    a3_re_s1  <= ext(r_re) - ext(x3_re);
    a3_im_s1  <= ext(r_im) - ext(x3_im);
    radix2_s1 <= radix2;
  end

  // second radix-2 stage, -j folded in
  reg signed [SW-1:0] b_re_s2   [0:3];
  reg signed [SW-1:0] b_im_s2   [0:3];
  reg                 radix2_s2;

  always @(posedge clk) begin
    radix2_s2 <= radix2_s1;
    if (radix2_s1) begin
      b_re_s2[0] <= a0_re_s1;
      b_im_s2[0] <= a0_im_s1;
      b_re_s2[1] <= a1_re_s1;
      b_im_s2[1] <= a1_im_s1;
      b_re_s2[2] <= a2_re_s1;
      b_im_s2[2] <= a2_im_s1;
      b_re_s2[3] <= a3_re_s1;
      b_im_s2[3] <= a3_im_s1;
    end else begin
      b_re_s2[0] <= a0_re_s1 + a2_re_s1;
      b_im_s2[0] <= a0_im_s1 + a2_im_s1;
      b_re_s2[1] <= a1_re_s1 + a3_im_s1;
      b_im_s2[1] <= a1_im_s1 - a3_re_s1;
      b_re_s2[2] <= a0_re_s1 - a2_re_s1;
      b_im_s2[2] <= a0_im_s1 - a2_im_s1;
      b_re_s2[3] <= a1_re_s1 - a3_im_s1;
      b_im_s2[3] <= a1_im_s1 + a3_re_s1;
    end
  end

  // twiddle multiplies, unity on the first output and in radix-2 passes
  genvar q;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_mul
      wire signed [17:0] tw_re;
      wire signed [17:0] tw_im;
      if (q == 0) begin : g_unity
        assign tw_re = UNITY;
        assign tw_im = 18'sd0;
      end else begin : g_twiddle
        assign tw_re = radix2_s2 ? UNITY : w_re[(q-1)*18+:18];
        assign tw_im = radix2_s2 ? 18'sd0 : w_im[(q-1)*18+:18];
      end

      bol_fft_cmul #(
          .IN_W (SW),
          .OUT_W(DW)
      ) u_cmul (
          .clk  (clk),
          .a_re (b_re_s2[q]),
          .a_im (b_im_s2[q]),
          .w_re (tw_re),
          .w_im (tw_im),
          .shift(shift),
          .y_re (y_re[q*DW+:DW]),
          .y_im (y_im[q*DW+:DW])
      );
    end
  endgenerate

endmodule
