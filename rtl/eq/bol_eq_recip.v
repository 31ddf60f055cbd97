// ============================================================================
// bol_eq_recip.v : Newton-Raphson reciprocal, seven stages
// ============================================================================
// x = mant * 2^(msb - 17) with mant unsigned Q1.17 in [1, 2), and
// recip = 2^17 / mant (Q1.17, in (0.5, 1]), so 1/x = recip * 2^(-17 - msb).
module bol_eq_recip #(
    parameter IN_W = 32
) (
    input  wire                    clk,
    input  wire [        IN_W-1:0] x,
    output reg                     zero,
    output reg  [$clog2(IN_W)-1:0] msb,
    output reg  [            17:0] mant,
    output reg  [            17:0] recip
);

  localparam MSB_W = $clog2(IN_W);
  localparam MANT_W = 18;
  localparam FRAC = 17;
  localparam [MANT_W:0] TWO = 19'd262144;
  localparam [MANT_W-1:0] ONE = 18'd131072;

  function [MSB_W-1:0] msb_of;
    input [IN_W-1:0] value;
    integer bit_index;
    begin
      msb_of = {MSB_W{1'b0}};
      for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) msb_of = bit_index[MSB_W-1:0];
      end
    end
  endfunction

  // leading one
  reg [IN_W-1:0] x_s1;
  reg [MSB_W-1:0] msb_s1;
  reg zero_s1;

  always @(posedge clk) begin
    x_s1    <= x;
    msb_s1  <= msb_of(x);
    zero_s1 <= (x == {IN_W{1'b0}});
  end

  // normalize; products below keep their top bits only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IN_W-1:0] x_norm = x_s1 << (IN_W[MSB_W:0] - 1'b1 - {1'b0, msb_s1});
  reg [MANT_W-1:0] mant_s2;
  reg [MSB_W-1:0] msb_s2;
  reg zero_s2;

  always @(posedge clk) begin
    mant_s2 <= x_norm[IN_W-1-:MANT_W];
    msb_s2  <= msb_s1;
    zero_s2 <= zero_s1;
  end

  // seed
  wire [MANT_W-1:0] seed;

  bol_eq_recip_seed u_seed (
      .seed_idx(mant_s2[FRAC-1-:6]),
      .seed    (seed)
  );

  reg [MANT_W-1:0] mant_s3;
  reg [MANT_W-1:0] r0_s3;
  reg [MSB_W-1:0] msb_s3;
  reg zero_s3;

  always @(posedge clk) begin
    mant_s3 <= mant_s2;
    r0_s3   <= seed;
    msb_s3  <= msb_s2;
    zero_s3 <= zero_s2;
  end

  // first iteration, t = m * r
  wire [2*MANT_W-1:0] t1_full = mant_s3 * r0_s3;
  reg [MANT_W:0] t1_s4;
  reg [MANT_W-1:0] mant_s4;
  reg [MANT_W-1:0] r0_s4;
  reg [MSB_W-1:0] msb_s4;
  reg zero_s4;

  always @(posedge clk) begin
    t1_s4   <= t1_full[FRAC+:MANT_W+1];
    mant_s4 <= mant_s3;
    r0_s4   <= r0_s3;
    msb_s4  <= msb_s3;
    zero_s4 <= zero_s3;
  end

  // first iteration, r = r * (2 - t)
  wire [MANT_W:0] c1 = TWO - t1_s4;
  wire [2*MANT_W:0] r1_full = r0_s4 * c1;
  reg [MANT_W-1:0] r1_s5;
  reg [MANT_W-1:0] mant_s5;
  reg [MSB_W-1:0] msb_s5;
  reg zero_s5;

  always @(posedge clk) begin
    r1_s5   <= r1_full[FRAC+:MANT_W];
    mant_s5 <= mant_s4;
    msb_s5  <= msb_s4;
    zero_s5 <= zero_s4;
  end

  // second iteration, t = m * r
  wire [2*MANT_W-1:0] t2_full = mant_s5 * r1_s5;
  reg [MANT_W:0] t2_s6;
  reg [MANT_W-1:0] r1_s6;
  reg [MANT_W-1:0] mant_s6;
  reg [MSB_W-1:0] msb_s6;
  reg zero_s6;

  always @(posedge clk) begin
    t2_s6   <= t2_full[FRAC+:MANT_W+1];
    r1_s6   <= r1_s5;
    mant_s6 <= mant_s5;
    msb_s6  <= msb_s5;
    zero_s6 <= zero_s5;
  end

  // second iteration, r = r * (2 - t)
  wire [  MANT_W:0] c2 = TWO - t2_s6;
  wire [2*MANT_W:0] r2_full = r1_s6 * c2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  MANT_W:0] r2 = r2_full[FRAC+:MANT_W+1];

  always @(posedge clk) begin
    recip <= (r2 > {1'b0, ONE}) ? ONE : r2[MANT_W-1:0];
    mant  <= mant_s6;
    msb   <= msb_s6;
    zero  <= zero_s6;
  end

endmodule
