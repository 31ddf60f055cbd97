// ============================================================================
// bol_gi_link.v : guard-interval grid against the frame timing of a P1
// ============================================================================
module bol_gi_link (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              ctl_restart,
    input  wire              start,
    input  wire       [31:0] grid,
    input  wire       [31:0] p1_sidx,
    input  wire       [16:0] period,
    output wire              busy,
    output reg               valid,
    output reg        [31:0] sidx,
    output reg signed [15:0] base
);

  localparam P1_LEN = 2048;
  localparam STEP_W = 5;
  localparam [STEP_W-1:0] STEP_LAST = 5'd31;

  localparam LS_W = 2;
  localparam [LS_W-1:0] L_IDLE = 2'd0;
  localparam [LS_W-1:0] L_REM = 2'd1;
  localparam [LS_W-1:0] L_SIGN = 2'd2;
  localparam [LS_W-1:0] L_CENTRE = 2'd3;

  reg  [  LS_W-1:0] ls_q;
  reg  [      31:0] quo_q;
  reg  [      17:0] rem_q;
  reg               neg_q;
  reg  [STEP_W-1:0] step_q;
  reg  [      16:0] period_q;

  // ==========================================================================
  // Remainder of the distance, one bit a cycle
  // ==========================================================================
  wire [      31:0] distance = grid - (p1_sidx + P1_LEN);
  wire [      31:0] distance_mag = distance[31] ? 32'd0 - distance : distance;
  wire [      17:0] rem_shift = {rem_q[16:0], quo_q[31]};
  wire              rem_ge = (rem_shift >= {1'b0, period_q});
  wire [      17:0] half = {2'd0, period_q[16:1]};

  assign busy = (ls_q != L_IDLE) || start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_q     <= L_IDLE;
      quo_q    <= 32'd0;
      rem_q    <= 18'd0;
      neg_q    <= 1'b0;
      step_q   <= {STEP_W{1'b0}};
      period_q <= 17'd0;
      valid    <= 1'b0;
      sidx     <= 32'd0;
      base     <= 16'sd0;
    end else if (ctl_restart) begin
      ls_q  <= L_IDLE;
      valid <= 1'b0;
    end else begin
      case (ls_q)
        L_IDLE: begin
          if (start) begin
            ls_q     <= L_REM;
            quo_q    <= distance_mag;
            rem_q    <= 18'd0;
            neg_q    <= distance[31];
            step_q   <= {STEP_W{1'b0}};
            period_q <= period;
            valid    <= 1'b0;
            sidx     <= p1_sidx;
          end
        end
        L_REM: begin
          rem_q  <= rem_ge ? rem_shift - {1'b0, period_q} : rem_shift;
          quo_q  <= {quo_q[30:0], 1'b0};
          step_q <= step_q + 1'b1;
          if (step_q == STEP_LAST) ls_q <= L_SIGN;
        end
        L_SIGN: begin
          if (neg_q && (rem_q != 18'd0)) rem_q <= {1'b0, period_q} - rem_q;
          ls_q <= L_CENTRE;
        end
        default: begin
          // The frame's windows move by the grid's distance from its P1
          // timing, taken within half a period either way.
          base  <= (rem_q > half) ? period_q[15:0] - rem_q[15:0] : 16'd0 - rem_q[15:0];
          valid <= 1'b1;
          ls_q  <= L_IDLE;
        end
      endcase
    end
  end

endmodule
