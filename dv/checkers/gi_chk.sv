// ============================================================================
// gi_chk.sv : bound assertions for the ring, metric and windows
// ============================================================================
module gi_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         ctl_restart,
    input wire         smp_valid,
    input wire         smp_ready,
    input wire         wr_valid_q,
    input wire [ 31:0] wr_sidx_q,
    input wire         rr_req,
    input wire [ 31:0] rr_sidx,
    input wire         rr_p1,
    input wire         rr_gnt,
    input wire         rr_valid,
    input wire         trk_rot_wait,
    input wire         mr_req,
    input wire         mr_gnt,
    input wire [ 31:0] gi_widx,
    input wire         gi_job_valid,
    input wire         gi_job_ready,
    input wire [183:0] gi_job_tag,
    input wire         gi_frame_start,
    input wire         gi_found_valid,
    input wire         gi_ev_p1_miss,
    input wire         gi_ev_fef
);

  `include "bol_defs.vh"

  // elementary rate: 33.3 core cycles a sample, so a beat 32 cycles after the
  // previous one must be taken
  localparam RATE_CYC = 32;

  integer since_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_q <= RATE_CYC;
    else if (smp_valid && smp_ready) since_q <= 0;
    else if (since_q < RATE_CYC) since_q <= since_q + 1;
  end

  a_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
                   smp_valid && (since_q >= RATE_CYC) |-> smp_ready);

  // ring port: writes first, reads answered RING_RR_LAT cycles after the grant
  a_no_grant_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) rr_gnt |-> !wr_valid_q && rr_req);
  a_metric_first :
  assert property (@(posedge clk) disable iff (!rst_n) rr_gnt |-> !mr_req);
  a_metric_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) mr_gnt |-> !wr_valid_q && mr_req);
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rr_gnt |-> ##RING_RR_LAT rr_valid);
  a_read_origin :
  assert property (@(posedge clk) disable iff (!rst_n) rr_valid |-> $past(
      rr_gnt, RING_RR_LAT
  ) && $past(
      rst_n, RING_RR_LAT
  ));

  // No transform read, P1 reads included, while the carrier step at the
  // guard found is formed. In the two cycles before that wait starts only a
  // P1 job, which is never rotated, may be granted.
  a_rot_wait :
  assert property (@(posedge clk) disable iff (!rst_n) rr_gnt |-> !trk_rot_wait);
  a_rot_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gi_found_valid |-> !(rr_gnt && !rr_p1) ##1 !(rr_gnt && !rr_p1));
  a_write_index :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_q |=> gi_widx == $past(
      wr_sidx_q
  ) + 32'd1);

  // job request holds with its tag until taken
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gi_job_valid && !gi_job_ready |=> ctl_restart || (gi_job_valid
                   && $stable(
      gi_job_tag
  )));

  // pulses
  a_frame_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gi_frame_start |=> !gi_frame_start);
  a_found_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gi_found_valid |=> !gi_found_valid);
  a_miss_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gi_ev_p1_miss |=> !gi_ev_p1_miss);
  a_fef_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) gi_ev_fef |=> !gi_ev_fef);

endmodule

bind bol_gi gi_chk u_gi_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctl_restart   (ctl_restart),
    .smp_valid     (smp_valid),
    .smp_ready     (smp_ready),
    .wr_valid_q    (wr_valid_q),
    .wr_sidx_q     (wr_sidx_q),
    .rr_req        (rr_req),
    .rr_sidx       (rr_sidx),
    .rr_p1         (rr_p1),
    .rr_gnt        (rr_gnt),
    .rr_valid      (rr_valid),
    .trk_rot_wait  (trk_rot_wait),
    .mr_req        (mr_req),
    .mr_gnt        (mr_gnt),
    .gi_widx       (gi_widx),
    .gi_job_valid  (gi_job_valid),
    .gi_job_ready  (gi_job_ready),
    .gi_job_tag    (gi_job_tag),
    .gi_frame_start(gi_frame_start),
    .gi_found_valid(gi_found_valid),
    .gi_ev_p1_miss (gi_ev_p1_miss),
    .gi_ev_fef     (gi_ev_fef)
);

// ============================================================================
// Metric read requests
// ============================================================================
// A ring read of the metric belongs to the sequence that a sample starts and
// to a hypothesis that is active and whose delay is filled. Any other read
// would take ring cycles from the transform loads.
module gi_metric_chk #(
    parameter HW = 3
) (
    input wire        clk,
    input wire        rst_n,
    input wire        seq_q,
    input wire [HW:0] seq_h_q,
    input wire        h_ready,
    input wire        mr_req
);

  a_read_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
    mr_req |-> (seq_q && !seq_h_q[HW] && h_ready));

endmodule

bind bol_gi_metric_corr gi_metric_chk #(
    .HW(HW)
) u_gi_metric_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .seq_q  (seq_q),
    .seq_h_q(seq_h_q),
    .h_ready(h_ready),
    .mr_req (mr_req)
);

// ============================================================================
// Sliding-sum entry read ahead
// ============================================================================
// The entries of a hypothesis are read in C2 and updated in C3, and every
// collection is followed by three passes on its operands, so collections
// must come at least three cycles apart.
module gi_metric_sum_chk (
    input wire clk,
    input wire rst_n,
    input wire c0_valid_q,
    input wire pass1_q,
    input wire pass2_q
);

  a_sums_spaced :
  assert property (@(posedge clk) disable iff (!rst_n)
    c0_valid_q |-> !pass1_q && !pass2_q);

endmodule

bind bol_gi_metric_corr gi_metric_sum_chk u_gi_metric_sum_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .c0_valid_q(c0_valid_q),
    .pass1_q   (pass1_q),
    .pass2_q   (pass2_q)
);

// ============================================================================
// Transform read rotation
// ============================================================================
// One carrier step per restart, a restart in the cycle of the step pulse
// wins, every rotated sample lies within the ring's reach of the step index,
// and no sample is rotated once the writes have passed the disarm point.
module gi_rot_chk #(
    parameter LANES      = 4,
    parameter REACH_LOG2 = 17
) (
    input wire             clk,
    input wire             rst_n,
    input wire             restart,
    input wire             step_valid,
    input wire             on_q,
    input wire             armed_q,
    input wire             p1_r0,
    input wire [     31:0] first_q,
    input wire [     31:0] sidx_r0,
    input wire [LANES-1:0] older_r1
);

  wire [31:0] distance = first_q - sidx_r0;

  a_rot_once :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid && !restart |-> !on_q);
  a_rot_restart :
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> !on_q && !armed_q);
  a_rot_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
                   older_r1[0] |-> $past(distance < (32'd1 << REACH_LOG2)) && $past(!p1_r0));
  a_rot_disarmed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$past(armed_q) |-> older_r1 == {LANES{1'b0}});

endmodule

bind bol_gi_rot gi_rot_chk #(
    .LANES     (LANES),
    .REACH_LOG2(REACH_LOG2)
) u_gi_rot_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .restart   (restart),
    .step_valid(step_valid),
    .on_q      (on_q),
    .armed_q   (armed_q),
    .p1_r0     (p1_r0),
    .first_q   (first_q[0]),
    .sidx_r0   (sidx_r0),
    .older_r1  (older_r1)
);

// ============================================================================
// Decision on the P2 guard
// ============================================================================
// One decision a search, on an active hypothesis, and only from a run of
// segments that the longest hypothesis closed. While the decision holds the
// filter length, no hypothesis of the set may have left its guard.
module gi_metric_p2_chk #(
    parameter NHYP = 8,
    parameter HW   = 3
) (
    input wire               clk,
    input wire               rst_n,
    input wire               clear,
    input wire               enable,
    input wire [        2:0] st_q,
    input wire               hold,
    input wire               found_valid,
    input wire [     HW-1:0] found_h,
    input wire [   NHYP-1:0] hyp_act,
    input wire [NHYP*13-1:0] hyp_gi_vec,
    input wire [NHYP*13-1:0] hyp_len_vec,
    input wire               cur_tail_q
);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_FIN = 3'd5;
  localparam [2:0] ST_DONE = 3'd6;

  reg decided_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) decided_q <= 1'b0;
    else if (clear) decided_q <= 1'b0;
    else if (found_valid) decided_q <= 1'b1;
  end

  a_p2_once :
  assert property (@(posedge clk) disable iff (!rst_n) found_valid |-> !decided_q);
  a_p2_active :
  assert property (@(posedge clk) disable iff (!rst_n) found_valid |-> hyp_act[found_h]);
  a_p2_from_tail :
  assert property (@(posedge clk) disable iff (!rst_n) (st_q == ST_FIN) |-> cur_tail_q);
  a_p2_idle_when_off :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !enable |-> (st_q == ST_IDLE));
  a_p2_state :
  assert property (@(posedge clk) disable iff (!rst_n) st_q <= ST_DONE);

  genvar g;
  generate
    for (g = 0; g < NHYP; g = g + 1) begin : g_len
      a_p2_len_held :
      assert property (@(posedge clk) disable iff (!rst_n || clear)
        hold && hyp_act[g] |-> hyp_len_vec[13*g+:13] == hyp_gi_vec[13*g+:13]);
    end
  endgenerate

endmodule

bind bol_gi_metric_p2 gi_metric_p2_chk #(
    .NHYP(NHYP),
    .HW  (HW)
) u_gi_metric_p2_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .enable     (enable),
    .st_q       (st_q),
    .hold       (hold),
    .found_valid(found_valid),
    .found_h    (found_h),
    .hyp_act    (hyp_act),
    .hyp_gi_vec (hyp_gi_vec),
    .hyp_len_vec(hyp_len_vec),
    .cur_tail_q (cur_tail_q)
);
