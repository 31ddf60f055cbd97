// ============================================================================
// bol_fft_cmul.v : complex multiply, shift, round and saturate
// ============================================================================
// y = round((a * w) / 2^shift), three register stages.
module bol_fft_cmul #(
    parameter IN_W  = 18,
    parameter OUT_W = 16
) (
    input  wire                    clk,
    input  wire signed [ IN_W-1:0] a_re,
    input  wire signed [ IN_W-1:0] a_im,
    input  wire signed [     17:0] w_re,
    input  wire signed [     17:0] w_im,
    input  wire        [      4:0] shift,
    output reg signed  [OUT_W-1:0] y_re,
    output reg signed  [OUT_W-1:0] y_im
);

  localparam PROD_W = IN_W + 18;
  localparam SUM_W = PROD_W + 1;
  localparam signed [SUM_W-1:0] OUT_MAX = {{(SUM_W - OUT_W + 1) {1'b0}}, {(OUT_W - 1) {1'b1}}};
  localparam signed [SUM_W-1:0] OUT_MIN = {{(SUM_W - OUT_W + 1) {1'b1}}, {(OUT_W - 1) {1'b0}}};

  // partial products
  reg signed [PROD_W-1:0] rr_s1;
  reg signed [PROD_W-1:0] ii_s1;
  reg signed [PROD_W-1:0] ri_s1;
  reg signed [PROD_W-1:0] ir_s1;
  reg        [       4:0] shift_s1;

  always @(posedge clk) begin
    rr_s1    <= a_re * w_re;
    ii_s1    <= a_im * w_im;
    ri_s1    <= a_re * w_im;
    ir_s1    <= a_im * w_re;
    shift_s1 <= shift;
  end

  // sums with the rounding constant
  reg signed [SUM_W-1:0] re_s2;
  reg signed [SUM_W-1:0] im_s2;
  reg [4:0] shift_s2;

  wire signed [SUM_W-1:0] half = (shift_s1 == 5'd0) ? {SUM_W{1'b0}} :
      ({{(SUM_W - 1) {1'b0}}, 1'b1} <<< (shift_s1 - 5'd1));

  always @(posedge clk) begin
    re_s2    <= rr_s1 - ii_s1 + half;
    im_s2    <= ri_s1 + ir_s1 + half;
    shift_s2 <= shift_s1;
  end

  // shift and saturate
  wire signed [SUM_W-1:0] re_sh = re_s2 >>> shift_s2;
  wire signed [SUM_W-1:0] im_sh = im_s2 >>> shift_s2;

  function signed [OUT_W-1:0] sat;
    input signed [SUM_W-1:0] value;
    begin
      if (value > OUT_MAX) sat = OUT_MAX[OUT_W-1:0];
      else if (value < OUT_MIN) sat = OUT_MIN[OUT_W-1:0];
      else sat = value[OUT_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    y_re <= sat(re_sh);
    y_im <= sat(im_sh);
  end

endmodule
