// ============================================================================
// bol_gi_base.v : window base carried across locked P1s
// ============================================================================
module bol_gi_base (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               ctl_restart,
    input  wire               clear,
    input  wire        [ 7:0] clear_frame,
    input  wire               abort,
    input  wire               start,
    input  wire signed [31:0] diff,
    input  wire               link,
    input  wire               acq,
    input  wire signed [15:0] link_base,
    input  wire        [16:0] period,
    input  wire        [12:0] tol,
    input  wire               take,
    input  wire               locked,
    input  wire signed [15:0] off,
    input  wire        [ 7:0] frame,
    input  wire               req_valid,
    input  wire signed [15:0] req_off,
    input  wire        [ 7:0] req_frame,
    output wire               apply,
    output wire signed [15:0] apply_off,
    output wire               busy,
    output reg                moved,
    output reg signed  [16:0] base
);

  localparam STEP_W = 4;
  localparam [STEP_W-1:0] STEP_MAX = 4'd15;

  localparam BS_W = 3;
  localparam [BS_W-1:0] B_IDLE = 3'd0;
  localparam [BS_W-1:0] B_REDUCE = 3'd1;
  localparam [BS_W-1:0] B_SUM = 3'd2;
  localparam [BS_W-1:0] B_JUDGE = 3'd3;
  localparam [BS_W-1:0] B_APPLY = 3'd4;

  reg         [  BS_W-1:0] bs_q;
  reg signed  [      31:0] dist_q;
  reg         [STEP_W-1:0] steps_q;
  reg signed  [      13:0] dev_q;
  reg signed  [      16:0] cand_q;
  reg signed  [      17:0] place_q;
  reg signed  [      15:0] off_cap_q;
  reg                      req_q;
  reg signed  [      15:0] req_off_q;
  reg         [       7:0] req_frame_q;
  reg         [       7:0] epoch_next_q;
  reg         [       7:0] epoch_q;
  reg                      fresh_q;
  reg                      rebased_q;
  reg                      link_q;
  reg                      acq_q;
  reg                      far_q;
  reg                      carry_q;

  // ==========================================================================
  // Reduction to the nearest symbol of the old grid
  // ==========================================================================
  // As in the P1 timing check, one period a cycle. A P1 that lies more than
  // the guard from every symbol start has no place on the old grid, and the
  // base is kept.
  wire signed [      31:0] period_s = $signed({15'd0, period});
  wire signed [      31:0] tol_s = $signed({19'd0, tol});
  wire signed [      31:0] past_end = dist_q - period_s;
  wire                     below = (dist_q < -tol_s);
  wire                     above = (past_end > tol_s);
  wire                     near_start = !below && (dist_q <= tol_s);
  wire                     near_end = !above && (past_end >= -tol_s);

  // An acquisition P1 after an undetected one lies 2,048 samples off the old
  // grid, which the reduction can fold to within the guard. A grid is
  // carried only for a distance below half the guard and 1,024 samples.
  wire        [      11:0] tol_half = tol[12:1];
  wire        [      11:0] alias_lim = (tol_half > 12'd1024) ? 12'd1024 : tol_half;
  wire        [      13:0] dev_mag = dev_q[13] ? 14'd0 - dev_q : dev_q;
  wire                     dev_alias = acq_q && !link_q && (dev_mag >= {2'd0, alias_lim});

  // ==========================================================================
  // Place of the window against the new P1 timing
  // ==========================================================================
  wire signed [      17:0] place_mag = place_q[17] ? -place_q : place_q;
  wire signed [      17:0] tol_wide = $signed({5'd0, tol});

  assign busy = (bs_q != B_IDLE);

  // ==========================================================================
  // Window requests against the base
  // ==========================================================================
  // A request waits while the base is computed, then passes unless the base
  // was reset or cleared by a re-anchor after the frame of its job. Such a
  // request measured a window that the reset discarded. Jobs of a frame 64
  // frames before the reset can no longer be in flight, so the comparison
  // then stops.
  wire         [       7:0] req_age = req_frame_q - epoch_q;
  wire                      req_before = (req_age >= 8'd128);
  wire         [       7:0] frame_age = frame - epoch_q;
  wire                      req_out = req_q && !busy && !moved;

  assign apply     = req_out && !(fresh_q && req_before);
  assign apply_off = req_off_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q       <= 1'b0;
      req_off_q   <= 16'sd0;
      req_frame_q <= 8'd0;
    end else if (ctl_restart || clear) begin
      req_q <= 1'b0;
    end else if (req_valid) begin
      req_q       <= 1'b1;
      req_off_q   <= req_off;
      req_frame_q <= req_frame;
    end else if (req_out) begin
      req_q <= 1'b0;
    end
  end

  // epoch of the last reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_next_q <= 8'd0;
      epoch_q      <= 8'd0;
      fresh_q      <= 1'b0;
    end else if (ctl_restart) begin
      fresh_q <= 1'b0;
    end else if (clear) begin
      epoch_q <= clear_frame;
      fresh_q <= 1'b1;
    end else begin
      if (start) epoch_next_q <= frame + 1'b1;
      if (rebased_q) begin
        epoch_q <= epoch_next_q;
        fresh_q <= 1'b1;
      end else if (fresh_q && (frame_age == 8'd64)) begin
        fresh_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bs_q      <= B_IDLE;
      dist_q    <= 32'sd0;
      steps_q   <= {STEP_W{1'b0}};
      dev_q     <= 14'sd0;
      cand_q    <= 17'sd0;
      place_q   <= 18'sd0;
      off_cap_q <= 16'sd0;
      moved     <= 1'b0;
      rebased_q <= 1'b0;
      link_q    <= 1'b0;
      acq_q     <= 1'b0;
      far_q     <= 1'b0;
      carry_q   <= 1'b0;
      base      <= 17'sd0;
    end else if (ctl_restart || clear) begin
      bs_q      <= B_IDLE;
      moved     <= 1'b0;
      rebased_q <= 1'b0;
      carry_q   <= 1'b0;
      base      <= 17'sd0;
    end else begin
      moved     <= 1'b0;
      rebased_q <= 1'b0;
      // The offset is sampled at the start, so a request that lands in the
      // computation takes effect after it, whichever cycle it lands in.
      if (start) begin
        // a frame from the P1 that the guard-interval grid was linked to
        // takes the linked base as it stands
        bs_q      <= link ? B_SUM : B_REDUCE;
        dist_q    <= diff;
        steps_q   <= {STEP_W{1'b0}};
        off_cap_q <= off;
        link_q    <= link;
        acq_q     <= acq;
        far_q     <= 1'b0;
      end else if (abort) begin
        bs_q <= B_IDLE;
      end else begin
        case (bs_q)
          B_REDUCE: begin
            if ((below || above) && (steps_q != STEP_MAX)) begin
              dist_q  <= below ? dist_q + period_s : past_end;
              steps_q <= steps_q + 1'b1;
            end else if (near_start) begin
              dev_q <= dist_q[13:0];
              bs_q  <= B_SUM;
            end else if (near_end) begin
              dev_q <= past_end[13:0];
              bs_q  <= B_SUM;
            end else begin
              far_q <= 1'b1;
              bs_q  <= B_APPLY;
            end
          end
          B_SUM: begin
            cand_q <= link_q ? {link_base[15], link_base} : base + {{3{dev_q[13]}}, dev_q};
            if (dev_alias) far_q <= 1'b1;
            bs_q   <= B_JUDGE;
          end
          B_JUDGE: begin
            place_q <= {{2{off_cap_q[15]}}, off_cap_q} - {cand_q[16], cand_q};
            bs_q    <= B_APPLY;
          end
          B_APPLY: begin
            if (take) begin
              bs_q <= B_IDLE;
              if (far_q) begin
                // An acquisition grid does not reach a P1 off every symbol
                // start, so that frame is placed from its P1 timing.
                if (carry_q) begin
                  moved     <= 1'b1;
                  base      <= {off_cap_q[15], off_cap_q};
                  rebased_q <= 1'b1;
                end
              end else if (locked || carry_q || link_q) begin
                moved <= 1'b1;
                if (link_q) carry_q <= 1'b1;
                // A window more than the guard from its P1 timing was not
                // placed on a channel inside the guard, so the P1 is taken.
                if (place_mag > tol_wide) begin
                  base      <= {off_cap_q[15], off_cap_q};
                  rebased_q <= 1'b1;
                end else begin
                  base <= cand_q;
                end
              end
            end
          end
          default: bs_q <= B_IDLE;
        endcase
      end
    end
  end

endmodule
