// ============================================================================
// bol_fft_twiddle.v : twiddle factor from octant tables
// ============================================================================
// w = exp(-j 2 pi idx / 32768), signed Q1.16, four cycles after idx.
module bol_fft_twiddle (
    input  wire              clk,
    input  wire       [14:0] idx,
    output reg signed [17:0] w_re,
    output reg signed [17:0] w_im
);

  localparam TAB_W = 17;
  localparam PROD_W = 2 * TAB_W;
  localparam FRAC = 16;

  // octant fold
  wire [ 2:0] fold_oct = idx[14:12];
  wire [12:0] fold_phi = fold_oct[0] ? (13'd4096 - {1'b0, idx[11:0]}) : {1'b0, idx[11:0]};

  reg  [ 2:0] oct_s1;
  reg  [ 6:0] coarse_idx_s1;
  reg  [ 5:0] fine_idx_s1;

  always @(posedge clk) begin
    oct_s1        <= fold_oct;
    coarse_idx_s1 <= fold_phi[12:6];
    fine_idx_s1   <= fold_phi[5:0];
  end

  // table look-up
  wire [TAB_W-1:0] coarse_cos;
  wire [TAB_W-1:0] coarse_sin;
  wire [TAB_W-1:0] fine_cos;
  wire [TAB_W-1:0] fine_sin;

  bol_fft_twiddle_rom u_rom (
      .coarse_idx(coarse_idx_s1),
      .fine_idx  (fine_idx_s1),
      .coarse_cos(coarse_cos),
      .coarse_sin(coarse_sin),
      .fine_cos  (fine_cos),
      .fine_sin  (fine_sin)
  );

  reg [      2:0] oct_s2;
  reg [TAB_W-1:0] coarse_cos_s2;
  reg [TAB_W-1:0] coarse_sin_s2;
  reg [TAB_W-1:0] fine_cos_s2;
  reg [TAB_W-1:0] fine_sin_s2;

  always @(posedge clk) begin
    oct_s2        <= oct_s1;
    coarse_cos_s2 <= coarse_cos;
    coarse_sin_s2 <= coarse_sin;
    fine_cos_s2   <= fine_cos;
    fine_sin_s2   <= fine_sin;
  end

  // angle sum products
  reg [       2:0] oct_s3;
  reg [PROD_W-1:0] cc_s3;
  reg [PROD_W-1:0] ss_s3;
  reg [PROD_W-1:0] sc_s3;
  reg [PROD_W-1:0] cs_s3;

  always @(posedge clk) begin
    oct_s3 <= oct_s2;
    cc_s3  <= coarse_cos_s2 * fine_cos_s2;
    ss_s3  <= coarse_sin_s2 * fine_sin_s2;
    sc_s3  <= coarse_sin_s2 * fine_cos_s2;
    cs_s3  <= coarse_cos_s2 * fine_sin_s2;
  end

  // round and unfold
  // Both sums stay below 2^33, so the top bit and the dropped fraction are
  // not read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] cos_sum = cc_s3 - ss_s3 + (1 << (FRAC - 1));
  wire [PROD_W-1:0] sin_sum = sc_s3 + cs_s3 + (1 << (FRAC - 1));
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [17:0] cos_p = {1'b0, cos_sum[FRAC+:TAB_W]};
  wire signed [17:0] sin_p = {1'b0, sin_sum[FRAC+:TAB_W]};

  always @(posedge clk) begin
    case (oct_s3)
      3'd0: begin
        w_re <= cos_p;
        w_im <= -sin_p;
      end
      3'd1: begin
        w_re <= sin_p;
        w_im <= -cos_p;
      end
      3'd2: begin
        w_re <= -sin_p;
        w_im <= -cos_p;
      end
      3'd3: begin
        w_re <= -cos_p;
        w_im <= -sin_p;
      end
      3'd4: begin
        w_re <= -cos_p;
        w_im <= sin_p;
      end
      3'd5: begin
        w_re <= -sin_p;
        w_im <= cos_p;
      end
      3'd6: begin
        w_re <= sin_p;
        w_im <= cos_p;
      end
      default: begin
        w_re <= cos_p;
        w_im <= sin_p;
      end
    endcase
  end

endmodule
