// ============================================================================
// tb_ctl.sv : acquisition state machine testbench
// ============================================================================
`timescale 1ns / 1ps
module tb_ctl;

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam RESTART_CYC = 8;
  localparam AGC_CYC = 50;
  localparam TRACK_CYC = 40;
  localparam WATCHDOG = 2_000_000;

  `include "dv/unit/ctl/tb_ctl_common.svh"

  // a full configuration committed mid-frame waits for the frame start, and
  // lock follows that load within three cycles
  task automatic lock_at_frame_start(input integer ldata, input string what);
    integer loads;
    integer locks;
    loads = n_loads;
    locks = ev_cnt[EV_LOCK];
    commit(ldata);
    bank_cycles(50);
    if (n_loads != loads) fail($sformatf("%s: configuration loaded mid-frame", what));
    expect_state(S_WAIT_L1, $sformatf("%s: no lock before the frame start", what));
    if (ctl_out_en || ev_cnt[EV_LOCK] != locks) fail($sformatf("%s: output before lock", what));
    bank_cycle(1'b1);
    if (n_loads != loads + 1) fail($sformatf("%s: no load at the frame start", what));
    tick(2);
    expect_state(S_LOCK, $sformatf("%s: lock after the frame start", what));
    tick();
    if (!ctl_out_en || ctl_acq || ev_cnt[EV_LOCK] != locks + 1)
      fail($sformatf("%s: out_en, acq or lock event at lock", what));
  endtask

  // independent model of the offset: floor((int*2^15 + frac) * P1SP / 2^15) mod 2^48
  function automatic [47:0] offset_model(input integer ioff, input integer frac, input [47:0] sp);
    logic signed [127:0] total;
    logic signed [127:0] prod;
    total = ioff * 32768 + frac;
    prod = total * $signed({80'd0, sp});
    offset_model = prod[62:15];
  endfunction

  // short T2 acquisition from a restart to WAIT_L1, with no checks on the way
  task automatic reach_wait_l1(input string what);
    wait_state(S_AGC, 200, $sformatf("%s restart settle", what));
    wait_state(S_P1_SEARCH, AGC_CYC + 10, $sformatf("%s AGC settle", what));
    tick();
    p1_decode(1, 0, 3'd0, 4'h2, 0, 0);
    wait_state(S_WAIT_CFG, 10, $sformatf("%s offset", what));
    commit(0);
    bank_cycle(1'b0);
    tick();
    pulse(gi_found_valid);
    tick();
    trk_cp_ok = 1;
    pulse(trk_cp_valid);
    trk_cp_ok = 0;
    wait_state(S_WAIT_L1, TRACK_CYC + 10, $sformatf("%s track settle", what));
  endtask

  // full acquisition, T2, from RESTART to LOCK
  task automatic acquire_t2(input integer ioff, input integer frac, input [3:0] s2,
                            input bit early = 1'b0);
    wait_state(S_AGC, 200, "restart settle");
    // a decode while the front end settles is discarded
    k = ev_cnt[EV_P1_FOUND];
    p1_decode(1, 0, 3'd0, s2, 1, 0);
    if (ev_cnt[EV_P1_FOUND] != k) fail("P1 event during settling");
    expect_state(S_AGC, "decode during AGC");
    if (!ctl_agc_fast) fail("agc_fast low in AGC");
    wait_state(S_P1_SEARCH, AGC_CYC + 10, "AGC settle");
    tick();
    if (!ctl_p1_en) fail("p1_en low in P1_SEARCH");
    // failed decode
    k = ev_cnt[EV_P1_BAD];
    p1_decode(0, 0, 3'd0, s2, 0, 0);
    tick();
    if (ev_cnt[EV_P1_BAD] != k + 1) fail("P1 bad event");
    expect_state(S_P1_SEARCH, "bad decode keeps searching");
    p1_decode(1, 0, 3'd0, s2, ioff, frac);
    expect_state(S_P1_OFFSET, "offset load");
    wait_state(S_WAIT_CFG, 10, "offset multiply");
    tick();
    if (ctl_frq_off !== offset_model(ioff, frac, ctl_vec[CTL_P1SP_LSB+:48]))
      fail(
          $sformatf(
          "frq_off %h expected %h", ctl_frq_off, offset_model(ioff, frac, ctl_vec[CTL_P1SP_LSB+:48])
          ));
    tick(5);
    expect_state(S_WAIT_CFG, "waits for configuration");
    if (!ctl_acq) fail("acq low while acquiring");
    // the acquisition configuration loads at once
    cfg_vec[CFG_LDATA_LSB+:CFG_LDATA_W] = 60;
    commit(0);
    bank_cycle(1'b0);
    if (commit_pend) fail("acquisition configuration not loaded at once");
    tick();
    expect_state(S_GI, "GI after configuration");
    tick();
    if (!ctl_gi_en) fail("gi_en low in GI");
    pulse(gi_found_valid);
    tick();
    expect_state(S_WINDOWS, "windows after guard");
    tick();
    if (!ctl_win_en || !ctl_cp_en || ctl_gi_en) fail("enables in WINDOWS");
    trk_cp_ok = 0;
    pulse(trk_cp_valid);
    tick();
    expect_state(S_WINDOWS, "CP check failed keeps windows");
    trk_cp_ok = 1;
    pulse(trk_cp_valid);
    trk_cp_ok = 0;
    expect_state(S_TRACK, "track after CP");
    tick();
    if (!ctl_trk_en) fail("trk_en low in TRACK");
    if (early) begin
      // committed before WAIT_L1: loads at once, lock still waits for a frame start
      commit(60);
      bank_cycle(1'b0);
      if (commit_pend) fail("early full configuration not loaded in TRACK");
      wait_state(S_WAIT_L1, TRACK_CYC + 10, "track settle");
      bank_cycles(50);
      expect_state(S_WAIT_L1, "early configuration: no lock before the frame start");
      if (ctl_out_en) fail("early configuration: output before lock");
      bank_cycle(1'b1);
      tick(2);
      expect_state(S_LOCK, "early configuration: lock after the frame start");
      tick();
      if (!ctl_out_en || ctl_acq) fail("early configuration: out_en or acq at lock");
    end else begin
      wait_state(S_WAIT_L1, TRACK_CYC + 10, "track settle");
      tick();
      if (ctl_acq) fail("acq high in WAIT_L1");
      commit(0);
      bank_cycles(10);
      bank_cycle(1'b1);
      tick(2);
      expect_state(S_WAIT_L1, "acquisition reload is not lock");
      lock_at_frame_start(60, "T2");
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  integer gen0;
  initial begin
    ctl_vec[CTL_P1SP_LSB+:48] = 48'h0123_4567_89AB;
    ctl_vec[CTL_LOSS_LSB+:8] = 3;
    ctl_vec[CTL_TOUT_P1_LSB+:16] = 1;
    ctl_vec[CTL_TOUT_LOCK_LSB+:16] = 0;

    // event in the first cycle after reset, machine not running
    tick(3);
    if (ctl_acq) fail("acq high in reset");
    rst_n = 1'b1;
    p1_decode(1, 0, 0, 4'h2, 0, 0);
    tick(20);
    expect_state(S_IDLE, "idle without run");
    if (restarts != 0) fail("restart without run");
    if (ctl_acq || ctl_out_en) fail("acq or out_en in IDLE after reset");

    // a commit made while idle loads once acquisition starts
    commit(0);
    bank_cycles(10);
    if (!commit_pend) fail("configuration loaded while idle");

    // run: full acquisition
    ctl_vec[CTL_RUN_LSB] = 1'b1;
    bank_cycles(2);
    expect_state(S_RESTART, "restart on run");
    if (ctl_gen != 2'd1) fail("generation after first restart");
    bank_cycles(2);
    if (commit_pend || !ctl_acq) fail("idle commit not loaded when acquisition started");
    acquire_t2(-5, 16'sh3000, 4'h2);

    // FEF freezes tracking until the next T2 P1
    pulse(gi_ev_fef);
    tick(2);
    if (!ctl_trk_freeze || !ctl_fe_freeze) fail("freeze on FEF");
    p1_decode(1, 1, 3'd0, 4'h2, 0, 0);
    tick(2);
    if (!ctl_trk_freeze) fail("FEF P1 ends the freeze");
    p1_decode(1, 0, 3'd0, 4'h2, 0, 0);
    tick(2);
    if (ctl_trk_freeze) fail("T2 P1 keeps the freeze");
    expect_state(S_LOCK, "lock after FEF");

    // two misses, a good P1, two misses: still locked
    pulse(gi_ev_p1_miss);
    pulse(gi_ev_p1_miss);
    p1_decode(1, 0, 3'd0, 4'h2, 0, 0);
    pulse(gi_ev_p1_miss);
    pulse(gi_ev_p1_miss);
    tick(2);
    expect_state(S_LOCK, "misses below the limit");
    // third consecutive miss: loss
    gen0 = ctl_gen;
    k = ev_cnt[EV_LOSS];
    pulse(gi_ev_p1_miss);
    tick(2);
    expect_state(S_RESTART, "loss on misses");
    if (ev_cnt[EV_LOSS] != k + 1) fail("loss event");
    if (ctl_frq_off != 48'd0) fail("frq_off not cleared at restart");
    if (ctl_gen != gen0 + 1) fail("generation at re-acquisition");
    if (!ctl_acq || ctl_out_en) fail("acq after loss");

    // re-acquisition at another offset, then a P1 of another size
    acquire_t2(7, -16'sh0800, 4'h2);
    p1_decode(1, 0, 3'd0, 4'h6, 0, 0);
    tick(2);
    expect_state(S_RESTART, "restart on P1 of another size");
    acquire_t2(0, 16'sh0100, 4'h2, 1'b1);

    // SISO to MISO and back with the same size keeps lock
    k = ev_cnt[EV_LOSS];
    restarts_before = restarts;
    p1_decode(1, 0, 3'd1, 4'h2, 0, 0);
    tick(2);
    expect_state(S_LOCK, "lock kept on T2_MISO P1");
    p1_decode(1, 0, 3'd1, 4'h3, 0, 0);
    tick(2);
    expect_state(S_LOCK, "lock kept on T2_MISO P1, S2 bit 0 set");
    p1_decode(1, 0, 3'd0, 4'h2, 0, 0);
    tick(2);
    expect_state(S_LOCK, "lock kept on return to T2_SISO");
    if ((ev_cnt[EV_LOSS] != k) || (restarts != restarts_before)) fail("loss on a SISO/MISO change");
    if (ctl_stat[10:8] != 3'd0) fail("latched S1 changed by a SISO/MISO change");

    // MISO with another size, and an S1 outside the pair, still restart
    p1_decode(1, 0, 3'd1, 4'h6, 0, 0);
    tick(2);
    expect_state(S_RESTART, "restart on T2_MISO P1 of another size");
    acquire_t2(3, 0, 4'h2);
    p1_decode(1, 0, 3'd3, 4'h2, 0, 0);
    tick(2);
    expect_state(S_RESTART, "restart on P1 of another S1");
    acquire_t2(1, 0, 4'h2);

    // CP collapse
    pulse(trk_collapse);
    tick(2);
    expect_state(S_RESTART, "restart on collapse");

    // collapse in T2 acquisition: a FEF P1 clears the hold-off, and a
    // collapse that outlasts the next T2 P1 by the hold-off is a loss
    wait_state(S_AGC, 200, "collapse hold-off: restart settle");
    wait_state(S_P1_SEARCH, AGC_CYC + 10, "collapse hold-off: AGC settle");
    tick();
    p1_decode(1, 0, 3'd0, 4'h2, 0, 0);
    wait_state(S_WAIT_CFG, 10, "collapse hold-off: offset");
    commit(0);
    bank_cycle(1'b0);
    tick();
    pulse(gi_found_valid);
    tick();
    trk_cp_ok = 1;
    pulse(trk_cp_valid);
    trk_cp_ok = 0;
    expect_state(S_TRACK, "collapse hold-off: track");
    k = ev_cnt[EV_LOSS];
    // the hold-off counts symbols with valid CP products
    trk_collapse = 1'b1;
    repeat (6) begin
      tick(200);
      pulse(trk_col_valid);
    end
    if (state() != S_TRACK && state() != S_WAIT_L1) fail("collapse in acquisition lost at once");
    p1_decode(1, 1, 3'd2, 4'h2, 0, 0);
    tick(1000);
    p1_decode(1, 0, 3'd0, 4'h2, 0, 0);
    repeat (3) begin
      tick(2000);
      pulse(trk_col_valid);
    end
    tick(3 * (1 << 14));
    if (state() != S_WAIT_L1 || ev_cnt[EV_LOSS] != k)
      fail("FEF P1 did not clear the hold-off, or the hold-off counted samples");
    pulse(trk_col_valid);
    tick(2);
    if (state() != S_RESTART && state() != S_AGC)
      fail("no restart on a lasting collapse in acquisition");
    if (ev_cnt[EV_LOSS] != k + 1) fail("no loss event for a lasting collapse");
    trk_collapse = 1'b0;

    // with FEF parts configured, lock waits for the FEF phase that a gate of
    // the flywheel confirmed, so cells never leave with a guessed phase
    cfg_vec[CFG_FEFINT_LSB+:CFG_FEFINT_W] = 3;
    reach_wait_l1("FEF phase");
    commit(60);
    bank_cycles(5);
    bank_cycle(1'b1);
    tick(2);
    bank_cycles(5);
    bank_cycle(1'b1);
    tick(2);
    expect_state(S_WAIT_L1, "FEF phase: no lock before a FEF P1");
    if (ctl_out_en) fail("FEF phase: output before lock");
    p1_decode(1, 1, 3'd2, 4'h2, 0, 0);
    gi_fef_ok = 1'b1;
    bank_cycles(5);
    bank_cycle(1'b1);
    tick(2);
    expect_state(S_LOCK, "FEF phase: lock at the frame start after a FEF P1");
    // a restart forgets the phase
    pulse(csr_restart);
    gi_fef_ok = 1'b0;
    tick();
    reach_wait_l1("FEF phase: second");
    commit(60);
    bank_cycles(5);
    bank_cycle(1'b1);
    tick(2);
    expect_state(S_WAIT_L1, "FEF phase: forgotten at the restart");
    cfg_vec[CFG_FEFINT_LSB+:CFG_FEFINT_W] = 0;
    pulse(csr_restart);
    tick();

    // signal loss holds the restart
    acquire_t2(2, 0, 4'h2);
    k = ev_cnt[EV_SIG_LOSS];
    adc_sig_present = 0;
    tick(2);
    expect_state(S_RESTART, "restart on loss of signal");
    if (ev_cnt[EV_SIG_LOSS] != k + 1) fail("signal loss event");
    tick(100);
    expect_state(S_RESTART, "holds while no signal");
    adc_sig_present = 1;
    wait_state(S_AGC, 50, "signal back");

    // P1 search timeout raises the event and keeps searching
    wait_state(S_P1_SEARCH, AGC_CYC + 10, "to search");
    k = ev_cnt[EV_TIMEOUT];
    tick(65536 + 10);
    if (ev_cnt[EV_TIMEOUT] != k + 1) fail("P1 timeout event");
    expect_state(S_P1_SEARCH, "search continues after timeout");

    // lock timeout restarts
    ctl_vec[CTL_TOUT_LOCK_LSB+:16] = 1;
    p1_decode(1, 0, 3'd0, 4'h2, 0, 0);
    wait_state(S_WAIT_CFG, 10, "to wait for configuration");
    k = ev_cnt[EV_TIMEOUT];
    wait_state(S_RESTART, 65536 + 100, "lock timeout");
    tick(2);
    if (ev_cnt[EV_TIMEOUT] != k + 1) fail("lock timeout event");
    ctl_vec[CTL_TOUT_LOCK_LSB+:16] = 0;

    // a load that lands in P1_OFFSET is taken when WAIT_CFG begins
    wait_state(S_AGC, 50, "after timeout");
    wait_state(S_P1_SEARCH, AGC_CYC + 10, "search after timeout");

    // a FEF P1 in the search
    // It raises no event and moves no state. A load that lands in the search
    // is dropped, and the next T2 P1 raises the event and waits for another.
    k = ev_cnt[EV_P1_FOUND];
    p1_decode(1, 1, 3'd2, 4'h2, 0, 0);
    tick(2);
    if (ev_cnt[EV_P1_FOUND] != k) fail("FEF P1 in the search: P1 event");
    expect_state(S_P1_SEARCH, "FEF P1 in the search");
    if (ctl_cfg_wait) fail("FEF P1 in the search: cfg_wait high");
    pulse(csr_cfg_loaded);
    tick(2);
    expect_state(S_P1_SEARCH, "load in the search");
    p1_decode(1, 0, 3'd0, 4'h2, 0, 0);
    wait_state(S_WAIT_CFG, 10, "T2 P1 after a load in the search");
    tick(2);
    if (ev_cnt[EV_P1_FOUND] != k + 1) fail("T2 P1 after a FEF P1 in the search: no P1 event");
    if (!ctl_cfg_wait) fail("T2 P1 after a load in the search: cfg_wait low");
    tick(100);
    expect_state(S_WAIT_CFG, "load in the search dropped");

    // a load made on the event of that T2 P1 ends the wait
    pulse(csr_cfg_loaded);
    tick();
    expect_state(S_GI, "load on the P1 event");
    pulse(csr_restart);
    wait_state(S_AGC, 50, "restart after a load in the search");
    wait_state(S_P1_SEARCH, AGC_CYC + 10, "search after a load in the search");

    p1_decode(1, 0, 3'd0, 4'h2, 0, 0);
    expect_state(S_P1_OFFSET, "offset step");
    pulse(csr_cfg_loaded);
    wait_state(S_GI, 10, "load in P1_OFFSET kept");

    // a P1 of another size after the search restarts, in GI and in WAIT_CFG;
    // a FEF P1 and a P1 of the same size do not
    p1_decode(1, 0, 3'd0, 4'h6, 0, 0);
    tick(2);
    expect_state(S_RESTART, "P1 of another size in GI");
    wait_state(S_AGC, 50, "restart after another size");
    wait_state(S_P1_SEARCH, AGC_CYC + 10, "search after another size");
    p1_decode(1, 0, 3'd0, 4'h2, 0, 0);
    wait_state(S_WAIT_CFG, 10, "wait with the first size");
    p1_decode(1, 1, 3'd0, 4'h6, 0, 0);
    tick(2);
    expect_state(S_WAIT_CFG, "FEF P1 keeps waiting");
    p1_decode(1, 0, 3'd0, 4'h3, 0, 0);
    tick(2);
    expect_state(S_WAIT_CFG, "P1 of the same size keeps waiting");
    p1_decode(1, 0, 3'd0, 4'h6, 0, 0);
    tick(2);
    expect_state(S_RESTART, "P1 of another size in WAIT_CFG");

    // host restart in mid-sequence
    wait_state(S_AGC, 50, "after timeout");
    wait_state(S_P1_SEARCH, AGC_CYC + 10, "search again");
    p1_decode(1, 0, 3'd0, 4'h2, 0, 0);
    wait_state(S_WAIT_CFG, 10, "cfg wait");
    pulse(csr_cfg_loaded);
    tick();
    pulse(csr_restart);
    tick();
    expect_state(S_RESTART, "host restart");

    // run low returns to idle
    ctl_vec[CTL_RUN_LSB] = 1'b0;
    tick(2);
    expect_state(S_IDLE, "idle on run low");
    tick(20);
    expect_state(S_IDLE, "stays idle");
    if (ctl_acq) fail("acq high in IDLE");

    // DVB-T
    cfg_vec[CFG_DVBT_LSB] = 1'b1;
    cfg_vec[CFG_LDATA_LSB+:CFG_LDATA_W] = 0;
    ctl_vec[CTL_RUN_LSB] = 1'b1;
    wait_state(S_AGC, 200, "DVB-T restart");
    wait_state(S_GI, AGC_CYC + 10, "DVB-T guard search");
    if (ctl_p1_en) fail("p1_en in DVB-T");
    pulse(gi_found_valid);
    tick();
    expect_state(S_WAIT_CFG, "DVB-T waits for configuration");
    pulse(csr_cfg_loaded);
    tick();
    expect_state(S_WINDOWS, "DVB-T windows");
    // the CP check alone does not leave the window step before the pilot phase
    gi_sp_ok = 0;
    trk_cp_ok = 1;
    pulse(trk_cp_valid);
    tick(3);
    expect_state(S_WINDOWS, "DVB-T waits for the pilot phase");
    gi_sp_ok = 1;
    pulse(trk_cp_valid);
    trk_cp_ok = 0;
    wait_state(S_WAIT_L1, TRACK_CYC + 10, "DVB-T TPS");
    // the load sets the DVB-T frame alignment, so it happens at once, and lock
    // waits for the frame start that follows it
    tick();
    if (!ctl_acq) fail("DVB-T acq low in WAIT_L1");
    commit(68);
    bank_cycle(1'b0);
    if (commit_pend) fail("DVB-T full configuration not loaded at once");
    bank_cycles(20);
    expect_state(S_WAIT_L1, "DVB-T no lock before the frame start");
    if (ctl_out_en) fail("DVB-T output before lock");
    bank_cycle(1'b1);
    tick(2);
    expect_state(S_LOCK, "DVB-T lock");
    pulse(gi_ev_p1_miss);
    pulse(gi_ev_p1_miss);
    pulse(gi_ev_p1_miss);
    tick(2);
    if (state() != S_LOCK) fail("DVB-T lock counts no P1 miss");

    // reset in mid-sequence with an event in the first cycle after reset
    cfg_vec[CFG_DVBT_LSB] = 1'b0;
    pulse(csr_restart);
    wait_state(S_P1_SEARCH, 200, "before reset");
    rst_n = 1'b0;
    tick(2);
    rst_n = 1'b1;
    p1_decode(1, 0, 3'd0, 4'h2, 0, 0);
    tick();
    if (state() != S_RESTART) fail("restart after reset with run high");
    wait_state(S_AGC, 200, "after reset");

    // other event pulses pass through
    k = ev_cnt[EV_OVERRUN] + ev_cnt[EV_DEADLINE] + ev_cnt[EV_DISCONT] + ev_cnt[EV_FIFO_OVF];
    pulse(fft_drop);
    pulse(fft_late);
    pulse(cell_discont);
    pulse(adc_ev_ovf);
    tick(2);
    if (ev_cnt[EV_OVERRUN] + ev_cnt[EV_DEADLINE] + ev_cnt[EV_DISCONT] + ev_cnt[EV_FIFO_OVF] != k + 4)
      fail("pass-through events");

    // dropped partial-frame symbols counted in the status word, then held
    // at 255, while the generation waits in RESTART for the drain
    if (dut.ctl_stat[63:56] != 8'd0) fail("partial-frame drops not zero after reset");
    for (k = 0; k < 3; k = k + 1) pulse(cell_part_drop);
    tick();
    if (dut.ctl_stat[63:56] != 8'd3)
      fail($sformatf("partial-frame drops %0d, expected 3", dut.ctl_stat[63:56]));
    cell_part_drop = 1'b1;
    tick(300);
    cell_part_drop = 1'b0;
    tick();
    if (dut.ctl_stat[63:56] != 8'hFF) fail("partial-frame drops not saturated at 255");

    // a restart that finds the channel busy waits for the drain and keeps
    // its generation when abandoned through IDLE before it is left
    csr_drained = 1'b0;
    k = ctl_gen;
    pulse(csr_restart);
    tick(RESTART_CYC + 50);
    expect_state(S_RESTART, "restart waits for the drain");
    if (ctl_gen != 2'(k + 1)) fail("restart did not step the generation");
    ctl_vec[CTL_RUN_LSB] = 1'b0;
    tick(3);
    ctl_vec[CTL_RUN_LSB] = 1'b1;
    tick(3);
    expect_state(S_RESTART, "restart again from IDLE");
    if (ctl_gen != 2'(k + 1)) fail("unused generation stepped again");
    csr_drained = 1'b1;
    wait_state(S_AGC, RESTART_CYC + 20, "drained restart");

    for (k = S_IDLE; k <= S_LOCK; k = k + 1)
    if (visited[k] == 0) fail($sformatf("state %0d never visited", k));
    for (k = 0; k < EV_W; k = k + 1)
    if (ev_cnt[k] == 0) fail($sformatf("event %0d never raised", k));

    $display("FIGURE ctl restarts %0d cycles %0d", restarts, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
