// ============================================================================
// bol_trk_sdiv.v : serial restoring divider, saturating quotient
// ============================================================================
// The quotient is known to be below 2^32 after the range check, so the
// remainder starts from the upper 16 numerator bits and brings down one bit
// a cycle.
module bol_trk_sdiv (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [47:0] num,
    input  wire [31:0] den,
    output reg         done,
    output reg  [31:0] quot
);

  reg [31:0] rem_q;
  reg [31:0] low_q;
  reg [31:0] den_q;
  reg [30:0] quot_q;
  reg [5:0] count_q;
  reg busy_q;

  wire [32:0] trial = {rem_q, low_q[31]};
  // a remainder is below the divisor, so bit 32 of the difference is unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] trial_left = trial - {1'b0, den_q};
  /* verilator lint_on UNUSEDSIGNAL */
  wire take = (trial >= {1'b0, den_q});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_q   <= 32'd0;
      low_q   <= 32'd0;
      den_q   <= 32'd0;
      quot_q  <= 31'd0;
      count_q <= 6'd0;
      busy_q  <= 1'b0;
      done    <= 1'b0;
      quot    <= 32'd0;
    end else begin
      done <= 1'b0;
      if (start) begin
        rem_q   <= {16'd0, num[47:32]};
        low_q   <= num[31:0];
        den_q   <= den;
        quot_q  <= 31'd0;
        count_q <= 6'd0;
        busy_q  <= 1'b1;
        // a zero divisor or a quotient of 2^32 or more saturates
        if (den == 32'd0 || ({16'd0, num[47:32]} >= den)) begin
          busy_q <= 1'b0;
          done   <= 1'b1;
          quot   <= 32'hFFFF_FFFF;
        end
      end else if (busy_q) begin
        rem_q  <= take ? trial_left[31:0] : trial[31:0];
        low_q  <= {low_q[30:0], 1'b0};
        quot_q <= {quot_q[29:0], take};
        if (count_q == 6'd31) begin
          busy_q <= 1'b0;
          done   <= 1'b1;
          quot   <= {quot_q[30:0], take};
        end
        count_q <= count_q + 6'd1;
      end
    end
  end

endmodule
