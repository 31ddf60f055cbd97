// ============================================================================
// bol_trk_smul.v : serial signed multiplier, 16 by 48 bits
// ============================================================================
module bol_trk_smul (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire signed [15:0] a,
    input  wire signed [47:0] b,
    output reg                done,
    output reg signed  [63:0] prod
);

  reg [15:0] mag_q;
  reg neg_q;
  reg signed [63:0] b_q;
  reg signed [63:0] acc_q;
  reg [4:0] count_q;
  reg busy_q;

  // the magnitude of a is consumed from bit 0 while b doubles
  wire signed [63:0] acc_next = acc_q + (mag_q[0] ? b_q : 64'sd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_q   <= 16'd0;
      neg_q   <= 1'b0;
      b_q     <= 64'sd0;
      acc_q   <= 64'sd0;
      count_q <= 5'd0;
      busy_q  <= 1'b0;
      done    <= 1'b0;
      prod    <= 64'sd0;
    end else begin
      done <= 1'b0;
      if (start) begin
        mag_q   <= a[15] ? -a : a;
        neg_q   <= a[15];
        b_q     <= {{16{b[47]}}, b};
        acc_q   <= 64'sd0;
        count_q <= 5'd0;
        busy_q  <= 1'b1;
      end else if (busy_q) begin
        acc_q   <= acc_next;
        mag_q   <= {1'b0, mag_q[15:1]};
        b_q     <= b_q <<< 1;
        count_q <= count_q + 5'd1;
        if (count_q == 5'd15) begin
          busy_q <= 1'b0;
          done   <= 1'b1;
          prod   <= neg_q ? -acc_next : acc_next;
        end
      end
    end
  end

endmodule
