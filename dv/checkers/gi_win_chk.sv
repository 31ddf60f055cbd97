// ============================================================================
// gi_win_chk.sv : bound assertions for FEF phase, P1 check, base and probe
// ============================================================================
module gi_win_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       ctl_restart,
    input wire [2:0] fs_q,
    input wire       phase_guess,
    input wire       park,
    input wire       miss,
    input wire       go_start,
    input wire       fef_cancel,
    input wire       gate_t2_start,
    input wire       fef_cand,
    input wire       dec_take,
    input wire       job_valid,
    input wire       fef_ok,
    input wire       p1_slip,
    input wire       timing_ok,
    input wire       chk_hold,
    input wire       chk_reanchor,
    input wire [15:0] off_q,
    input wire       issue,
    input wire       skip,
    input wire       early,
    input wire       base_hold,
    input wire       base_moved,
    input wire       base_apply,
    input wire [16:0] base_q,
    input wire       job_ready,
    input wire       job_probe,
    input wire       job_disc,
    input wire [2:0] job_stype,
    input wire [7:0] job_frm,
    input wire [11:0] job_sym,
    input wire       locked,
    input wire       dvbt,
    input wire       probe_first,
    input wire       probe_wait
);

  `include "bol_defs.vh"

  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_GATE = 3'd3;
  localparam [2:0] F_WAIT = 3'd4;

  // a gate closed without the FEF phase releases no window
  a_park_unconfirmed :
  assert property (@(posedge clk) disable iff (!rst_n) park |-> phase_guess && miss);
  a_no_release_unconfirmed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (fs_q == F_GATE) && miss |-> !(go_start && phase_guess));
  a_park_waits :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_restart) park |=> fs_q == F_WAIT);

  // no job is requested while the frame timing waits for a T2 P1
  a_wait_no_job :
  assert property (@(posedge clk) disable iff (!rst_n) (fs_q == F_WAIT) && $past(
      fs_q == F_WAIT
  ) |-> !$rose(
      job_valid
  ));

  // the phase is confirmed only by a FEF P1 that a gate took, or by a T2 P1
  // that a gate took after an acquisition FEF P1 placed the frame, and only
  // a restart forgets it
  a_fef_ok_gate :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      fef_ok
  ) |-> $past(
      fs_q == F_GATE && dec_take && (fef_cancel || (gate_t2_start && fef_cand))
  ));
  a_fef_ok_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) fef_ok && !ctl_restart |=> fef_ok);

  // a timing slip is one pulse, never once the timing is confirmed, and the
  // confirmation holds to the next restart
  a_slip_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) p1_slip |=> !p1_slip);
  a_slip_not_confirmed :
  assert property (@(posedge clk) disable iff (!rst_n) p1_slip |-> !timing_ok);
  a_timing_ok_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) timing_ok && !ctl_restart |=> timing_ok);

  // a refuted P1 re-anchors the frame at the P1 timing, and no window is
  // requested while the check runs
  a_reanchor_or_slip :
  assert property (@(posedge clk) disable iff (!rst_n) !(chk_reanchor && p1_slip));
  a_reanchor_off :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_restart)
                   chk_reanchor |=> off_q == 16'd0);
  a_reanchor_not_confirmed :
  assert property (@(posedge clk) disable iff (!rst_n) chk_reanchor |-> !timing_ok);
  a_hold_no_job :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(job_valid) |-> !$past(chk_hold));

  // a late window is skipped only before the first job of a frame started
  // from idle, and otherwise left to the transform's overrun check
  reg catch_up_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) catch_up_q <= 1'b0;
    else if (ctl_restart) catch_up_q <= 1'b0;
    else if (go_start) catch_up_q <= (fs_q == F_IDLE);
    else if (issue) catch_up_q <= 1'b0;
  end

  a_skip_catch_up :
  assert property (@(posedge clk) disable iff (!rst_n) skip |-> early || catch_up_q);

  // the window base changes only where a base computation ends, and no window
  // is requested until the change has passed the window pipeline
  a_base_no_job :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(job_valid) |-> !$past(base_hold));
  a_base_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $changed(base_q) |-> base_moved || $past(ctl_restart) || $past(chk_reanchor));
  a_base_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctl_restart || chk_reanchor |=> base_q == 17'd0);

  // the offset never changes while the base is computed
  a_base_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) base_apply |-> !base_hold);
  a_base_off_still :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $changed(off_q) |-> !$past(base_hold) || $past(chk_reanchor) || $past(ctl_restart));

  // a probe is a T2 job of an acquisition frame or of the first frame from
  // the idle state, with no discontinuity, and no job is requested from its
  // acceptance to the end of its wait
  wire job_fire = job_valid && job_ready;

  a_probe_acq :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_valid && job_probe |-> (!locked || probe_first) && !dvbt && !job_disc);
  a_probe_wait_starts :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_restart)
                   job_fire && job_probe |=> probe_wait);
  a_probe_wait_no_job :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(job_valid) |-> !$past(probe_wait));

  // no frame starts while a probe waits
  a_probe_wait_no_start :
  assert property (@(posedge clk) disable iff (!rst_n) probe_wait |-> !go_start);

  // the job after a probe is the P2 job of the same symbol, unless a restart,
  // a frame start or the idle state comes first
  reg        probe_open_q;
  reg [ 7:0] probe_frm_q;
  reg [11:0] probe_sym_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_open_q <= 1'b0;
      probe_frm_q  <= 8'd0;
      probe_sym_q  <= 12'd0;
    end else if (ctl_restart || go_start || (fs_q == F_IDLE)) begin
      probe_open_q <= 1'b0;
    end else if (job_fire) begin
      probe_open_q <= job_probe;
      probe_frm_q  <= job_frm;
      probe_sym_q  <= job_sym;
    end
  end

  a_probe_then_p2 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_fire && probe_open_q |-> !job_probe && (job_stype == STYPE_P2)
                   && (job_frm == probe_frm_q) && (job_sym == probe_sym_q));

endmodule

bind bol_gi_win gi_win_chk u_gi_win_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctl_restart  (ctl_restart),
    .fs_q         (fs_q),
    .phase_guess  (phase_guess),
    .park         (park),
    .miss         (miss),
    .go_start     (go_start),
    .fef_cancel   (fef_cancel),
    .gate_t2_start(gate_t2_start),
    .fef_cand     (fef_cand_q),
    .dec_take     (dec_take),
    .job_valid    (job_valid),
    .fef_ok       (fef_ok),
    .p1_slip      (p1_slip),
    .timing_ok    (timing_ok),
    .chk_hold     (chk_hold),
    .chk_reanchor (chk_reanchor),
    .off_q        (off_q),
    .issue        (issue),
    .skip         (skip),
    .early        (early_q),
    .base_hold    (base_hold),
    .base_moved   (base_moved),
    .base_apply   (base_apply),
    .base_q       (base_q),
    .job_ready    (job_ready),
    .job_probe    (job_probe),
    .job_disc     (job_tag[JT_DISC_LSB]),
    .job_stype    (job_tag[JT_STYPE_LSB+:STYPE_W]),
    .job_frm      (job_tag[JT_FRM_LSB+:FRM_W]),
    .job_sym      (job_tag[JT_SYM_LSB+:SYM_W]),
    .locked       (lk_locked_q),
    .dvbt         (lk_dvbt_q),
    .probe_first  (probe_first_q),
    .probe_wait   (probe_wait_q)
);
