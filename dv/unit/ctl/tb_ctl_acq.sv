// ============================================================================
// tb_ctl_acq.sv : acquisition bounds, collapse ride-through and FEF phase
// ============================================================================
`timescale 1ns / 1ps
module tb_ctl_acq;

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam RESTART_CYC = 8;
  localparam AGC_CYC = 50;
  localparam TRACK_CYC = 40;
  localparam WATCHDOG = 100_000_000;

  `include "dv/unit/ctl/tb_ctl_common.svh"

  task automatic t2_p1();
    p1_decode(1, 0, 3'd0, 4'h2, 0, 0);
  endtask

  // restarted and not yet past the P1 search
  function automatic bit restarted();
    restarted = (state() == S_RESTART) || (state() == S_AGC) || (state() == S_P1_SEARCH);
  endfunction

  // T2 acquisition from a restart to WINDOWS
  task automatic reach_windows(input string what);
    wait_state(S_P1_SEARCH, AGC_CYC + 200, $sformatf("%s restart and AGC settle", what));
    tick();
    t2_p1();
    wait_state(S_WAIT_CFG, 10, $sformatf("%s offset", what));
    commit(0);
    bank_cycle(1'b0);
    tick();
    pulse(gi_found_valid);
    tick();
    expect_state(S_WINDOWS, $sformatf("%s windows", what));
  endtask

  // DVB-T acquisition from a restart to WINDOWS
  task automatic reach_dvbt_windows(input string what);
    wait_state(S_GI, RESTART_CYC + AGC_CYC + 200, $sformatf("%s restart and AGC settle", what));
    tick();
    pulse(gi_found_valid);
    tick();
    expect_state(S_WAIT_CFG, $sformatf("%s guard found", what));
    pulse(csr_cfg_loaded);
    tick();
    expect_state(S_WINDOWS, $sformatf("%s windows", what));
  endtask

  task automatic cp_result(input bit ok);
    trk_cp_ok = ok;
    pulse(trk_cp_valid);
    trk_cp_ok = 0;
    tick(3);
  endtask

  // good CP result with gi_sp_ok high in the present cycle only
  task automatic good_cp_phase();
    gi_sp_ok = 1'b1;
    trk_cp_ok = 1'b1;
    pulse(trk_cp_valid);
    trk_cp_ok = 1'b0;
    gi_sp_ok = 1'b0;
  endtask

  // DVB-T WINDOWS with one good CP result, the phase known, in the cycle
  // 2^23 - 1 + offset after the first WINDOWS cycle. Samples come one a
  // cycle and the cycle that enters WINDOWS takes the first, so the 2^23-th
  // sample falls in cycle 2^23 - 2 and the last cycle of WINDOWS, in which
  // the count is complete, is 2^23 - 1.
  task automatic dvbt_bound_result(input integer offset, input string what);
    integer loss_start;
    integer restart_start;
    integer found_start;
    restart_now();
    reach_dvbt_windows(what);
    loss_start = ev_cnt[EV_LOSS];
    restart_start = restarts;
    found_start = ev_cnt[EV_CP_FOUND];
    tick((1 << 23) - 1 + offset);
    expect_state(S_WINDOWS, $sformatf("%s: WINDOWS until the result", what));
    good_cp_phase();
    expect_state(S_TRACK, $sformatf("%s: TRACK", what));
    tick(2);
    if (restarts != restart_start || ev_cnt[EV_LOSS] != loss_start)
      fail($sformatf("%s: %0d restarts and %0d losses (0)", what, restarts - restart_start,
                     ev_cnt[EV_LOSS] - loss_start));
    if (ev_cnt[EV_CP_FOUND] != found_start + 1) fail($sformatf("%s: no EV_CP_FOUND", what));
  endtask

  // T2 acquisition from a restart to WAIT_L1
  task automatic reach_wait_l1(input string what);
    reach_windows(what);
    cp_result(1);
    wait_state(S_WAIT_L1, TRACK_CYC + 10, $sformatf("%s track settle", what));
  endtask

  // a symbol result with valid CP products after a gap of n cycles
  task automatic sym_result(input integer n);
    tick(n);
    pulse(trk_col_valid);
  endtask

  task automatic restart_now();
    pulse(csr_restart);
    tick();
  endtask

  // frame starts of the flywheel, each a frame apart
  task automatic frame_starts(input integer count, input integer gap);
    repeat (count) begin
      bank_cycles(gap);
      bank_cycle(1'b1);
      tick(2);
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  integer loss0;
  integer tout0;
  integer restarts0;
  integer entry;
  integer loads0;
  initial begin
    ctl_vec[CTL_P1SP_LSB+:48] = 48'h0123_4567_89AB;
    ctl_vec[CTL_LOSS_LSB+:8] = 3;
    ctl_vec[CTL_TOUT_P1_LSB+:16] = 0;
    ctl_vec[CTL_TOUT_LOCK_LSB+:16] = 0;
    tick(3);
    rst_n = 1'b1;
    ctl_vec[CTL_RUN_LSB] = 1'b1;

    // ------------------------------------------------------------------------
    // CP check that fails its margin on every sweep
    // ------------------------------------------------------------------------
    reach_windows("CP bound");
    loss0 = ev_cnt[EV_LOSS];
    repeat (7) cp_result(0);
    expect_state(S_WINDOWS, "CP bound: seven failed sweeps keep the window step");
    cp_result(0);
    if (!restarted()) fail("CP bound: no restart after eight failed sweeps");
    if (ev_cnt[EV_LOSS] != loss0 + 1) fail("CP bound: no loss event");

    // a good sweep clears the count
    reach_windows("CP count");
    repeat (5) cp_result(0);
    cp_result(1);
    expect_state(S_TRACK, "CP count: a good sweep after five failures");
    restart_now();
    reach_windows("CP count again");
    repeat (7) cp_result(0);
    expect_state(S_WINDOWS, "CP count: restarts from zero in a new acquisition");
    cp_result(1);

    // windows with no CP result for 2^23 samples, one a cycle here
    restart_now();
    reach_windows("CP wait");
    loss0 = ev_cnt[EV_LOSS];
    tick((1 << 22) - 1000);
    cp_result(0);
    tick((1 << 23) - 1000);
    expect_state(S_WINDOWS, "CP wait: a result starts the count again");
    tick(1100);
    if (!restarted()) fail("CP wait: no restart after 2^23 samples without a result");
    if (ev_cnt[EV_LOSS] != loss0 + 1) fail("CP wait: loss event");

    // a good result in the last cycle of WINDOWS, where the count is complete;
    // reach_windows returns in the second cycle of WINDOWS
    reach_windows("CP wait, last cycle");
    loss0 = ev_cnt[EV_LOSS];
    restarts0 = restarts;
    tick((1 << 23) - 2);
    expect_state(S_WINDOWS, "CP wait, last cycle: WINDOWS until the result");
    trk_cp_ok = 1'b1;
    pulse(trk_cp_valid);
    trk_cp_ok = 1'b0;
    expect_state(S_TRACK, "CP wait, last cycle: TRACK");
    tick(2);
    if (restarts != restarts0 || ev_cnt[EV_LOSS] != loss0)
      fail("CP wait, last cycle: restart or loss event");

    // a failed result in the last cycle of WINDOWS does not start the count
    // again, and the bound restarts the channel
    restart_now();
    reach_windows("CP wait, last cycle failed");
    loss0 = ev_cnt[EV_LOSS];
    restarts0 = restarts;
    tick((1 << 23) - 2);
    expect_state(S_WINDOWS, "CP wait, last cycle failed: WINDOWS until the result");
    trk_cp_ok = 1'b0;
    pulse(trk_cp_valid);
    tick(2);
    if (!restarted()) fail("CP wait, last cycle failed: no restart");
    if (restarts != restarts0 + 1 || ev_cnt[EV_LOSS] != loss0 + 1)
      fail("CP wait, last cycle failed: one restart with a loss event expected");

    // ------------------------------------------------------------------------
    // P1 timing contradicted by the next P1
    // ------------------------------------------------------------------------
    restart_now();
    reach_wait_l1("P1 slip");
    loss0 = ev_cnt[EV_LOSS];
    pulse(gi_p1_slip);
    tick(2);
    if (!restarted()) fail("P1 slip: no restart in WAIT_L1");
    if (ev_cnt[EV_LOSS] != loss0 + 1) fail("P1 slip: loss event");
    reach_windows("P1 slip in WINDOWS");
    pulse(gi_p1_slip);
    tick(2);
    if (!restarted()) fail("P1 slip: no restart in WINDOWS");
    // the slip flag does not act at lock
    reach_windows("P1 slip at lock");
    cp_result(1);
    wait_state(S_WAIT_L1, TRACK_CYC + 10, "P1 slip at lock: track settle");
    commit(60);
    frame_starts(1, 20);
    expect_state(S_LOCK, "P1 slip at lock: lock");
    pulse(gi_p1_slip);
    tick(2);
    expect_state(S_LOCK, "P1 slip at lock: lock kept");
    commit(0);
    restart_now();
    cfg_vec[CFG_LDATA_LSB+:CFG_LDATA_W] = 0;
    reach_windows("after the slip cases");
    cp_result(1);

    // ------------------------------------------------------------------------
    // Collapse in T2 acquisition
    // ------------------------------------------------------------------------
    // A FEF part whose P1 is missed lasts longer than the hold-off. The
    // collapse is a loss only once it outlasts a decoded T2 P1 by four
    // symbols with valid CP products. Samples come one in three cycles.
    wait_state(S_WAIT_L1, TRACK_CYC + 10, "collapse: track settle");
    loss0 = ev_cnt[EV_LOSS];
    smp_div = 3;
    trk_collapse = 1'b1;
    repeat (8) sym_result(3 * 6000);
    expect_state(S_WAIT_L1, "collapse: FEF part with its P1 missed");
    t2_p1();
    repeat (3) sym_result(3 * 1000);
    expect_state(S_WAIT_L1, "collapse: hold-off after the T2 P1 not yet over");
    // a decoded FEF P1 stops the windows, and the next T2 P1 starts the count again
    p1_decode(1, 1, 3'd0, 4'h2, 0, 0);
    repeat (6) sym_result(3 * 1000);
    expect_state(S_WAIT_L1, "collapse: FEF P1 clears the hold-off");
    t2_p1();
    repeat (3) sym_result(3 * 1000);
    expect_state(S_WAIT_L1, "collapse: hold-off restarted by the T2 P1");
    sym_result(3 * 1000);
    tick(2);
    if (!restarted()) fail("collapse: no loss after the hold-off");
    if (ev_cnt[EV_LOSS] != loss0 + 1) fail("collapse: loss event");

    // 16K schedule: the first symbol with valid products ends 41,344 samples
    // after the decode and clears the collapse. Symbols last 16,512 samples.
    reach_wait_l1("collapse 16K");
    loss0 = ev_cnt[EV_LOSS];
    trk_collapse = 1'b1;
    t2_p1();
    tick(3 * 41344);
    expect_state(S_WAIT_L1, "collapse 16K: no loss before the first symbol with products");
    trk_collapse = 1'b0;
    sym_result(3);
    if (ev_cnt[EV_LOSS] != loss0) fail("collapse 16K: loss on a signal that stayed");
    // a collapse that stays for four such symbols after the decode is a loss
    trk_collapse = 1'b1;
    t2_p1();
    tick(3 * 41344);
    repeat (3) sym_result(3 * 16512);
    expect_state(S_WAIT_L1, "collapse 16K: three symbols are inside the hold-off");
    sym_result(3 * 16512);
    tick(2);
    if (!restarted()) fail("collapse 16K: no loss at the fourth symbol");
    if (ev_cnt[EV_LOSS] != loss0 + 1) fail("collapse 16K: loss event");

    // a gate that released no windows also stops the count
    reach_wait_l1("collapse gate");
    trk_collapse = 1'b1;
    t2_p1();
    repeat (3) sym_result(3 * 1000);
    pulse(gi_ev_p1_miss);
    repeat (6) sym_result(3 * 1000);
    expect_state(S_WAIT_L1, "collapse: a gate without windows clears the hold-off");
    if (!ctl_trk_freeze) fail("collapse: no freeze after a gate without windows");
    t2_p1();
    tick(3);
    if (ctl_trk_freeze) fail("collapse: freeze kept after the T2 P1");
    trk_collapse = 1'b0;
    smp_div = 1;
    tick(5);

    // with no P1 at all the collapse is a loss after 2^23 samples
    loss0 = ev_cnt[EV_LOSS];
    trk_collapse = 1'b1;
    tick((1 << 23) - 1000);
    expect_state(S_WAIT_L1, "collapse: no loss before 2^23 samples");
    tick(1100);
    if (!restarted()) fail("collapse: no loss after 2^23 samples");
    if (ev_cnt[EV_LOSS] != loss0 + 1) fail("collapse: long loss event");
    trk_collapse = 1'b0;

    // ------------------------------------------------------------------------
    // FEF phase
    // ------------------------------------------------------------------------
    // A FEF P1 decoded outside a gate leaves the phase unconfirmed, and
    // lock waits for gi_fef_ok.
    cfg_vec[CFG_FEFINT_LSB+:CFG_FEFINT_W] = 3;
    reach_wait_l1("FEF phase");
    commit(60);
    frame_starts(1, 20);
    p1_decode(1, 1, 3'd0, 4'h2, 0, 0);
    frame_starts(2, 20);
    expect_state(S_WAIT_L1, "FEF phase: no lock after a FEF P1 outside a gate");
    if (ctl_out_en) fail("FEF phase: output before lock");
    gi_fef_ok = 1'b1;
    frame_starts(1, 20);
    expect_state(S_LOCK, "FEF phase: lock at the frame start with the phase confirmed");
    gi_fef_ok = 1'b0;
    restart_now();

    // The wait for the phase restarts the lock timeout at every refused
    // frame start, and ends at its own bound, 2 x 3 + 3 frame starts.
    ctl_vec[CTL_TOUT_LOCK_LSB+:16] = 2;
    reach_wait_l1("FEF wait");
    commit(60);
    loss0 = ev_cnt[EV_LOSS];
    tout0 = ev_cnt[EV_TIMEOUT];
    frame_starts(8, 40000);
    expect_state(S_WAIT_L1, "FEF wait: eight refused frame starts");
    if (ev_cnt[EV_TIMEOUT] != tout0) fail("FEF wait: lock timeout during the wait");
    frame_starts(1, 40000);
    tick(2);
    if (!restarted()) fail("FEF wait: no restart at its bound");
    if (ev_cnt[EV_LOSS] != loss0 + 1 || ev_cnt[EV_TIMEOUT] != tout0)
      fail($sformatf("FEF wait: %0d losses (1) and %0d timeouts (0) at the bound",
                     ev_cnt[EV_LOSS] - loss0, ev_cnt[EV_TIMEOUT] - tout0));
    // the timeout still ends a wait with no frame start
    reach_wait_l1("FEF wait timeout");
    wait_state(S_RESTART, 3 * 65536, "FEF wait: lock timeout without frame starts");
    tick(2);
    if (ev_cnt[EV_TIMEOUT] != tout0 + 1) fail("FEF wait: timeout event");
    ctl_vec[CTL_TOUT_LOCK_LSB+:16] = 0;
    cfg_vec[CFG_FEFINT_LSB+:CFG_FEFINT_W] = 0;

    // ------------------------------------------------------------------------
    // Acquisition configuration loaded before the P1 search ends
    // ------------------------------------------------------------------------
    // EV_P1_FOUND from the lock is still set when the signal goes. Firmware
    // that sees it commits in RESTART, where the load lands at once and is
    // dropped, and no lock timeout ends WAIT_CFG after the next T2 P1.
    reach_wait_l1("early load");
    commit(60);
    frame_starts(1, 20);
    expect_state(S_LOCK, "early load: lock");
    loss0 = ev_cnt[EV_LOSS];
    tout0 = ev_cnt[EV_TIMEOUT];
    loads0 = n_loads;
    adc_sig_present = 1'b0;
    tick(2);
    expect_state(S_RESTART, "early load: restart on the loss of signal");
    commit(0);
    bank_cycle(1'b0);
    if (n_loads != loads0 + 1) fail("early load: commit in RESTART not loaded at once");
    adc_sig_present = 1'b1;
    wait_state(S_P1_SEARCH, RESTART_CYC + AGC_CYC + 200, "early load: restart and AGC settle");
    tick();
    t2_p1();
    wait_state(S_WAIT_CFG, 10, "early load: offset");
    tick((1 << 23) - 1000);
    expect_state(S_WAIT_CFG, "early load: no restart before 2^23 samples");
    tick(1100);
    if (!restarted()) fail("early load: WAIT_CFG not left after 2^23 samples");
    if (ev_cnt[EV_LOSS] != loss0 + 1 || ev_cnt[EV_TIMEOUT] != tout0)
      fail($sformatf("early load: %0d losses (1) and %0d timeouts (0)",
                     ev_cnt[EV_LOSS] - loss0, ev_cnt[EV_TIMEOUT] - tout0));

    // a load in WAIT_CFG still ends the wait after the bound restart
    reach_windows("early load, next acquisition");
    cp_result(1);
    restart_now();

    // ------------------------------------------------------------------------
    // DVB-T pilot phase never confirmed
    // ------------------------------------------------------------------------
    // Good CP results keep coming while gi_sp_ok stays low. They do not
    // start the count again, and WINDOWS ends 2^23 samples after its entry.
    cfg_vec[CFG_DVBT_LSB] = 1'b1;
    gi_sp_ok = 1'b0;
    restart_now();
    reach_dvbt_windows("DVB-T pilot phase");
    entry = cycle;
    loss0 = ev_cnt[EV_LOSS];
    tout0 = ev_cnt[EV_TIMEOUT];
    restarts0 = restarts;
    while (cycle - entry < (1 << 23) - 200_000) begin
      tick(100_000);
      cp_result(1);
    end
    tick((1 << 23) - 1000 - (cycle - entry));
    expect_state(S_WINDOWS, "DVB-T pilot phase: no restart before 2^23 samples");
    if (restarts != restarts0) fail("DVB-T pilot phase: early restart");
    tick(999);
    expect_state(S_WINDOWS, "DVB-T pilot phase: last cycle of the bound");
    tick();
    if (!restarted()) fail("DVB-T pilot phase: WINDOWS not left in the cycle after the bound");
    // a good result with the phase one cycle too late finds the restart
    good_cp_phase();
    tick(100);
    if (restarts != restarts0 + 1) fail("DVB-T pilot phase: no restart after 2^23 samples");
    if (ev_cnt[EV_LOSS] != loss0 + 1 || ev_cnt[EV_TIMEOUT] != tout0)
      fail($sformatf("DVB-T pilot phase: %0d losses (1) and %0d timeouts (0)",
                     ev_cnt[EV_LOSS] - loss0, ev_cnt[EV_TIMEOUT] - tout0));

    // a good result with the phase known around the end of the bound
    dvbt_bound_result(-2, "DVB-T bound, result before the 2^23-th sample");
    dvbt_bound_result(-1, "DVB-T bound, result with the 2^23-th sample");
    dvbt_bound_result(0, "DVB-T bound, result in the last cycle");
    restart_now();

    // a confirmed phase still leaves WINDOWS at the next good CP result
    reach_dvbt_windows("DVB-T pilot phase confirmed");
    cp_result(1);
    expect_state(S_WINDOWS, "DVB-T pilot phase confirmed: no exit without the phase");
    gi_sp_ok = 1'b1;
    cp_result(1);
    expect_state(S_TRACK, "DVB-T pilot phase confirmed: exit at the good CP result");

    // a DVB-T commit that loads in AGC is dropped as well
    restart_now();
    wait_state(S_AGC, RESTART_CYC + 20, "DVB-T early load: restart");
    commit(0);
    bank_cycle(1'b0);
    wait_state(S_GI, AGC_CYC + 200, "DVB-T early load: AGC settle");
    tick();
    pulse(gi_found_valid);
    tick();
    expect_state(S_WAIT_CFG, "DVB-T early load: guard found");
    loss0 = ev_cnt[EV_LOSS];
    restarts0 = restarts;
    tick((1 << 23) - 1000);
    expect_state(S_WAIT_CFG, "DVB-T early load: no restart before 2^23 samples");
    tick(1100);
    if (restarts != restarts0 + 1 || ev_cnt[EV_LOSS] != loss0 + 1)
      fail("DVB-T early load: WAIT_CFG not left with a loss after 2^23 samples");
    cfg_vec[CFG_DVBT_LSB] = 1'b0;

    $display("FIGURE ctl acquisition bounds restarts %0d cycles %0d", restarts, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
