// ============================================================================
// trk_chk.sv : tracking pulse, sequencer, step and table-bus assertions
// ============================================================================
module trk_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        trk_cpe_valid,
    input logic        trk_cp_valid,
    input logic        sum_valid,
    input logic [4:0]  loop_state,
    input logic        pend,
    input logic        tbl_ack,
    input logic [31:0] tbl_rdata,
    input logic        trk_win_valid,
    input logic        gif_early,
    input logic        gif_done,
    input logic        restart,
    input logic        gi_found_valid,
    input logic        trk_rot_wait,
    input logic        trk_rot_valid,
    input logic        pull_now,
    input logic        fine,
    input logic        fine_done,
    input logic [3:0]  found_log2,
    input logic signed [15:0] pull_step,
    input logic        tim_arm,
    input logic [5:0]  tim_cnt,
    input logic [2:0]  tim_sh,
    input logic [1:0]  tim_single,
    input logic        trk_probe_done,
    input logic        probe_decide,
    input logic        cp_busy
);

  // one-cycle result pulses
  a_cpe_pulse: assert property (@(posedge clk) disable iff (!rst_n) trk_cpe_valid |=> !trk_cpe_valid)
  else $error("trk_chk: trk_cpe_valid longer than one cycle");
  a_cp_pulse: assert property (@(posedge clk) disable iff (!rst_n) trk_cp_valid |=> !trk_cp_valid)
  else $error("trk_chk: trk_cp_valid longer than one cycle");

  // a symbol's sums are taken before the next symbol's sums arrive
  a_no_overrun: assert property (@(posedge clk) disable iff (!rst_n) sum_valid |-> !pend)
  else $error("trk_chk: symbol sums arrived before the previous ones were taken");

  // the sequencer returns to idle within a bound
  a_seq_bound: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(loop_state != 5'd0) |-> ##[1:400] (loop_state == 5'd0))
  else $error("trk_chk: symbol sequencer took more than 400 cycles");

  // the unit never answers the table bus
  a_no_ack: assert property (@(posedge clk) disable iff (!rst_n) !tbl_ack && tbl_rdata == 0)
  else $error("trk_chk: table bus driven");
  a_win_pulse: assert property (@(posedge clk) disable iff (!rst_n) trk_win_valid |=> !trk_win_valid)
  else $error("trk_chk: trk_win_valid longer than one cycle");

  // one guard-correlation step at the guard found per restart
  a_gif_once: assert property (@(posedge clk) disable iff (!rst_n) gif_early |-> !gif_done)
  else $error("trk_chk: second guard-correlation step at a guard found");

  // The ring reads wait for the step, so the wait starts the cycle after the
  // guard found, ends with the step or a restart, and is short.
  a_rot_start: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(trk_rot_wait) |-> $past(gi_found_valid))
  else $error("trk_chk: ring read wait without a guard found");
  a_rot_bound: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(trk_rot_wait) |-> ##[1:400] !trk_rot_wait)
  else $error("trk_chk: ring read wait longer than 400 cycles");
  a_rot_end: assert property (@(posedge clk) disable iff (!rst_n)
    $fell(trk_rot_wait) |-> trk_rot_valid || $past(restart) || $past(!rst_n))
  else $error("trk_chk: ring read wait ended without a step");
  a_rot_pulse: assert property (@(posedge clk) disable iff (!rst_n) trk_rot_valid |=> !trk_rot_valid)
  else $error("trk_chk: trk_rot_valid longer than one cycle");

  // refinement of the step at the guard found: 1K to 8K only, once per
  // restart, and never 1/16 carrier or more
  a_fine_after_step: assert property (@(posedge clk) disable iff (!rst_n) fine |-> gif_done)
  else $error("trk_chk: refinement armed without a step at the guard found");
  a_fine_size: assert property (@(posedge clk) disable iff (!rst_n) fine |-> found_log2 < 4'd14)
  else $error("trk_chk: refinement armed at 16K or 32K");
  a_fine_once: assert property (@(posedge clk) disable iff (!rst_n) fine_done |-> !fine)
  else $error("trk_chk: second refinement after a restart");
  a_fine_bound: assert property (@(posedge clk) disable iff (!rst_n)
    pull_now && fine |-> pull_step > -16'sd4096 && pull_step < 16'sd4096)
  else $error("trk_chk: refinement of 1/16 carrier or more");

  // sampling pull-in: the count never passes that of its step, and the
  // steps from a single pair take one pair each
  a_tim_count: assert property (@(posedge clk) disable iff (!rst_n)
    tim_arm |-> tim_cnt <= (6'd1 << tim_sh))
  else $error("trk_chk: sampling pull-in count past its step");
  a_tim_single: assert property (@(posedge clk) disable iff (!rst_n)
    tim_single != 2'd0 |-> tim_sh == 3'd0 && tim_single <= 2'd2)
  else $error("trk_chk: step from a single pair over more than one pair");

  // A window probe is reported done once, and its decision comes after the
  // CP check of its own sweep and any correction from it.
  a_probe_pulse: assert property (@(posedge clk) disable iff (!rst_n) trk_probe_done |=> !trk_probe_done)
  else $error("trk_chk: trk_probe_done longer than one cycle");
  a_probe_after_cp: assert property (@(posedge clk) disable iff (!rst_n) probe_decide |-> !cp_busy)
  else $error("trk_chk: probe decided while a CP result or correction was pending");

endmodule

bind bol_trk trk_chk u_trk_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .trk_cpe_valid(trk_cpe_valid),
    .trk_cp_valid (trk_cp_valid),
    .sum_valid    (sum_valid),
    .loop_state   (u_loop.state_q),
    .pend         (u_loop.pend_q),
    .tbl_ack      (tbl_ack),
    .tbl_rdata    (tbl_rdata),
    .trk_win_valid(trk_win_valid),
    .gif_early    (u_loop.gif_early_q),
    .gif_done     (u_loop.gif_done_q),
    .restart      (ctl_restart),
    .gi_found_valid(gi_found_valid),
    .trk_rot_wait (trk_rot_wait),
    .trk_rot_valid(trk_rot_valid),
    .pull_now     (u_loop.pull_now_q),
    .fine         (u_loop.fine_q),
    .fine_done    (u_loop.fine_done_q),
    .found_log2   (u_loop.found_log2_q),
    .pull_step    (u_loop.pull_step),
    .tim_arm      (u_loop.tim_arm_q),
    .tim_cnt      (u_loop.tim_cnt_q),
    .tim_sh       (u_loop.tim_sh),
    .tim_single   (u_loop.tim_single_q),
    .trk_probe_done(trk_probe_done),
    .probe_decide (u_win.done_q && u_win.probe_q),
    .cp_busy      (trk_cp_valid || (u_cpchk.state_q != 3'd0) || u_cpchk.end_q || u_loop.cp_pend_q
                   || (u_loop.state_q == 5'd12))
);
