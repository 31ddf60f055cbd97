// ============================================================================
// bol_gi_p1chk.v : acquisition P1 timing check against the next P1
// ============================================================================
module bol_gi_p1chk (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               ctl_restart,
    input  wire               start,
    input  wire signed [31:0] diff,
    input  wire               shift,
    input  wire        [16:0] period,
    input  wire        [12:0] tol,
    output wire               busy,
    output reg                reanchor,
    output reg                slip,
    output reg                ok
);

  localparam STEP_W = 4;
  localparam [STEP_W-1:0] STEP_MAX = 4'd15;
  localparam P1_LEN = 2048;

  // refuted checks taken as a re-anchor before one is reported as a slip
  localparam REFUTE_W = 2;
  localparam [REFUTE_W-1:0] REFUTE_MAX = 2'd2;

  // ==========================================================================
  // Reduction to one symbol period
  // ==========================================================================
  // The distance is brought into -tol .. period + tol one period a cycle. A
  // P1 on the symbol grid then lies within tol of either end. With shift set
  // a P1 that is off the grid is tried once more, 2,048 samples earlier.
  reg                busy_q;
  reg                shift_q;
  reg signed  [31:0] dist_q;
  reg         [STEP_W-1:0] steps_q;
  reg         [REFUTE_W-1:0] refute_q;

  wire signed [31:0] period_s = $signed({15'd0, period});
  wire signed [31:0] tol_s = $signed({19'd0, tol});
  wire signed [31:0] past_end = dist_q - period_s;
  wire               below = (dist_q < -tol_s);
  wire               above = (past_end > tol_s);
  wire               near_start = !below && (dist_q <= tol_s);
  wire               near_end = !above && (past_end >= -tol_s);

  assign busy = busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      shift_q  <= 1'b0;
      dist_q   <= 32'sd0;
      steps_q  <= {STEP_W{1'b0}};
      refute_q <= {REFUTE_W{1'b0}};
      reanchor <= 1'b0;
      slip     <= 1'b0;
      ok       <= 1'b0;
    end else if (ctl_restart) begin
      busy_q   <= 1'b0;
      shift_q  <= 1'b0;
      refute_q <= {REFUTE_W{1'b0}};
      reanchor <= 1'b0;
      slip     <= 1'b0;
      ok       <= 1'b0;
    end else begin
      reanchor <= 1'b0;
      slip     <= 1'b0;
      if (start && !busy_q && !ok) begin
        busy_q  <= 1'b1;
        shift_q <= shift;
        dist_q  <= diff;
        steps_q <= {STEP_W{1'b0}};
      end else if (busy_q) begin
        if ((below || above) && (steps_q != STEP_MAX)) begin
          dist_q  <= below ? dist_q + period_s : past_end;
          steps_q <= steps_q + 1'b1;
        end else if (near_start || near_end) begin
          busy_q <= 1'b0;
          ok     <= 1'b1;
        end else if (shift_q && !below && !above) begin
          // second pass for a grid moved by one P1 that failed its decode
          shift_q <= 1'b0;
          dist_q  <= dist_q - P1_LEN;
          steps_q <= {STEP_W{1'b0}};
        end else begin
          // A refuted P1 can be right and its anchor late, or both right
          // with a missed P1 between. The later P1 anchors the next check,
          // and only the third refutation since the restart is a slip.
          busy_q <= 1'b0;
          if (refute_q == REFUTE_MAX) begin
            slip <= 1'b1;
          end else begin
            reanchor <= 1'b1;
            refute_q <= refute_q + 1'b1;
          end
        end
      end
    end
  end

endmodule
