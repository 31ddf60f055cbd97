// ============================================================================
// tb_ctl_common.svh : control unit harness, state and bank helpers
// ============================================================================
// Included after the testbench sets RESTART_CYC, AGC_CYC, TRACK_CYC and
// WATCHDOG.

  localparam S_IDLE = 0, S_RESTART = 1, S_AGC = 2, S_P1_SEARCH = 3, S_P1_OFFSET = 4;
  localparam S_WAIT_CFG = 5, S_GI = 6, S_WINDOWS = 7, S_TRACK = 8, S_WAIT_L1 = 9, S_LOCK = 10;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.25 clk = ~clk;

  reg [CTL_W-1:0] ctl_vec = '0;
  reg [CFG_W-1:0] cfg_vec = '0;
  reg csr_restart = 0, csr_cfg_loaded = 0, adc_sig_present = 1, adc_ev_ovf = 0;
  reg p1_det_valid = 0, p1_dec_valid = 0, p1_dec_ok = 0, p1_dec_fef = 0;
  reg [2:0] p1_dec_s1 = 0;
  reg [3:0] p1_dec_s2 = 0;
  reg signed [7:0] p1_dec_int = 0;
  reg signed [15:0] p1_dec_frac = 0;
  reg gi_found_valid = 0, gi_frame_start = 0, gi_ev_p1_miss = 0, gi_ev_fef = 0;
  reg gi_fef_ok = 0;
  reg gi_p1_slip = 0;
  reg trk_cp_valid = 0, trk_cp_ok = 0, trk_collapse = 0, trk_col_valid = 0;
  reg gi_sp_ok = 1;
  reg fft_drop = 0, fft_late = 0, cell_discont = 0, cell_part_drop = 0;
  reg csr_drained = 1;

  // elementary-rate sample strobe, one in smp_div cycles
  reg smp_take = 1'b1;
  integer smp_div = 1;
  integer smp_phase = 0;
  always @(posedge clk) begin
    smp_phase <= (smp_phase + 1 >= smp_div) ? 0 : smp_phase + 1;
    smp_take  <= (smp_phase == 0);
  end

  wire ctl_restart, ctl_agc_fast, ctl_fe_freeze, ctl_p1_en, ctl_gi_en, ctl_win_en;
  wire ctl_cp_en, ctl_trk_en, ctl_trk_freeze, ctl_out_en, ctl_acq, ctl_cfg_wait;
  wire [ 1:0] ctl_gen;
  wire [47:0] ctl_frq_off;
  wire        ctl_frq_load;
  wire [15:0] ctl_ev;
  wire [63:0] ctl_stat;

  bol_ctl #(
      .RESTART_CYC(RESTART_CYC),
      .AGC_CYC    (AGC_CYC),
      .TRACK_CYC  (TRACK_CYC)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_vec        (ctl_vec),
      .cfg_vec        (cfg_vec),
      .csr_restart    (csr_restart),
      .csr_cfg_loaded (csr_cfg_loaded),
      .csr_drained    (csr_drained),
      .adc_sig_present(adc_sig_present),
      .adc_ev_ovf     (adc_ev_ovf),
      .smp_take       (smp_take),
      .p1_det_valid   (p1_det_valid),
      .p1_dec_valid   (p1_dec_valid),
      .p1_dec_ok      (p1_dec_ok),
      .p1_dec_s1      (p1_dec_s1),
      .p1_dec_s2      (p1_dec_s2),
      .p1_dec_fef     (p1_dec_fef),
      .p1_dec_int     (p1_dec_int),
      .p1_dec_frac    (p1_dec_frac),
      .gi_found_valid (gi_found_valid),
      .gi_frame_start (gi_frame_start),
      .gi_ev_p1_miss  (gi_ev_p1_miss),
      .gi_ev_fef      (gi_ev_fef),
      .gi_fef_ok      (gi_fef_ok),
      .gi_p1_slip     (gi_p1_slip),
      .gi_sp_ok       (gi_sp_ok),
      .trk_cp_valid   (trk_cp_valid),
      .trk_cp_ok      (trk_cp_ok),
      .trk_collapse   (trk_collapse),
      .trk_col_valid  (trk_col_valid),
      .fft_drop       (fft_drop),
      .fft_late       (fft_late),
      .cell_discont   (cell_discont),
      .cell_part_drop (cell_part_drop),
      .ctl_restart    (ctl_restart),
      .ctl_gen        (ctl_gen),
      .ctl_agc_fast   (ctl_agc_fast),
      .ctl_fe_freeze  (ctl_fe_freeze),
      .ctl_p1_en      (ctl_p1_en),
      .ctl_gi_en      (ctl_gi_en),
      .ctl_win_en     (ctl_win_en),
      .ctl_cp_en      (ctl_cp_en),
      .ctl_trk_en     (ctl_trk_en),
      .ctl_trk_freeze (ctl_trk_freeze),
      .ctl_out_en     (ctl_out_en),
      .ctl_acq        (ctl_acq),
      .ctl_cfg_wait   (ctl_cfg_wait),
      .ctl_frq_off    (ctl_frq_off),
      .ctl_frq_load   (ctl_frq_load),
      .ctl_ev         (ctl_ev),
      .ctl_stat       (ctl_stat)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  integer errors = 0;
  integer cycle = 0;
  integer ev_cnt[0:EV_W-1];
  integer restarts = 0;
  integer visited[0:15];
  integer k;
  integer restarts_before;

  initial begin
    for (k = 0; k < EV_W; k = k + 1) ev_cnt[k] = 0;
    for (k = 0; k < 16; k = k + 1) visited[k] = 0;
  end

  integer m;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: no completion after %0d cycles", WATCHDOG);
      $finish;
    end
    if (rst_n) begin
      for (m = 0; m < EV_W; m = m + 1) if (ctl_ev[m]) ev_cnt[m] = ev_cnt[m] + 1;
      if (ctl_restart) restarts = restarts + 1;
      visited[ctl_stat[3:0]] = visited[ctl_stat[3:0]] + 1;
    end
  end

  function automatic integer state();
    state = ctl_stat[3:0];
  endfunction

  task automatic fail(input string what);
    errors = errors + 1;
    $display("ERROR t=%0d %s (state %0d)", cycle, what, state());
  endtask

  task automatic tick(input integer n = 1);
    repeat (n) @(posedge clk);
    #0.1;
  endtask

  task automatic expect_state(input integer st, input string what);
    if (state() != st) fail($sformatf("%s: expected state %0d", what, st));
  endtask

  task automatic wait_state(input integer st, input integer limit, input string what);
    integer n;
    n = 0;
    while (state() != st && n < limit) begin
      tick();
      n = n + 1;
    end
    if (state() != st) fail($sformatf("%s: state %0d not reached", what, st));
  endtask

  task automatic pulse(ref reg sig);
    sig = 1'b1;
    tick();
    sig = 1'b0;
  endtask

  // ==========================================================================
  // Configuration bank
  // ==========================================================================
  // A commit loads at the next frame start, or at once while ctl_acq is high.
  // The load pulses csr_cfg_loaded and switches cfg_vec in the next cycle.
  reg     commit_pend = 1'b0;
  integer pend_ldata = 0;
  integer n_loads = 0;

  task automatic bank_cycle(input bit start);
    gi_frame_start = start;
    if (commit_pend && (start || ctl_acq)) begin
      commit_pend = 1'b0;
      tick();
      gi_frame_start = 1'b0;
      csr_cfg_loaded = 1'b1;
      cfg_vec[CFG_LDATA_LSB+:CFG_LDATA_W] = pend_ldata;
      n_loads = n_loads + 1;
      tick();
      csr_cfg_loaded = 1'b0;
    end else begin
      tick();
      gi_frame_start = 1'b0;
    end
  endtask

  task automatic bank_cycles(input integer n);
    repeat (n) bank_cycle(1'b0);
  endtask

  task automatic commit(input integer ldata);
    pend_ldata  = ldata;
    commit_pend = 1'b1;
  endtask

  task automatic p1_decode(input bit ok, input bit fef, input [2:0] s1, input [3:0] s2,
                           input integer ioff, input integer frac);
    p1_dec_ok   = ok;
    p1_dec_fef  = fef;
    p1_dec_s1   = s1;
    p1_dec_s2   = s2;
    p1_dec_int  = ioff;
    p1_dec_frac = frac;
    pulse(p1_dec_valid);
  endtask
