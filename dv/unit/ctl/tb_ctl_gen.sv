// ============================================================================
// tb_ctl_gen.sv : restart bursts against draining generations
// ============================================================================
`timescale 1ns / 1ps
module tb_ctl_gen;

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam AGC_CYC = 50;
  localparam WATCHDOG = 2_000_000;
  localparam MAX_FFT_LOG2 = 15;
  localparam KTOT = 853;
  localparam KTOT_32K = 27841;
  localparam P2DX = 3;
  localparam BEAT_CYC = 4;
  localparam DRAIN_SYMBOLS = 6;
  localparam DRAIN_SYMBOLS_32K = 3;
  localparam OLD_BOUND = 262144;
  localparam S_IDLE = 0, S_RESTART = 1, S_AGC = 2;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // ==========================================================================
  // Control unit and cell mapper
  // ==========================================================================
  reg  [  CTL_W-1:0] ctl_vec = '0;
  reg  [  CFG_W-1:0] cfg_vec = '0;
  reg                csr_restart = 1'b0;
  wire               csr_drained;
  wire               ctl_restart;
  wire               ctl_out_en;
  wire [        1:0] ctl_gen;
  wire [       63:0] ctl_stat;
  wire               cell_discont;
  wire               cell_part_drop;

  bol_ctl #(
      .AGC_CYC(AGC_CYC)
  ) u_ctl (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_vec        (ctl_vec),
      .cfg_vec        (cfg_vec),
      .csr_restart    (csr_restart),
      .csr_cfg_loaded (1'b0),
      .csr_drained    (csr_drained),
      .adc_sig_present(1'b1),
      .adc_ev_ovf     (1'b0),
      .smp_take       (1'b1),
      .p1_det_valid   (1'b0),
      .p1_dec_valid   (1'b0),
      .p1_dec_ok      (1'b0),
      .p1_dec_s1      (3'd0),
      .p1_dec_s2      (4'd0),
      .p1_dec_fef     (1'b0),
      .p1_dec_int     (8'sd0),
      .p1_dec_frac    (16'sd0),
      .gi_found_valid (1'b0),
      .gi_frame_start (1'b0),
      .gi_ev_p1_miss  (1'b0),
      .gi_ev_fef      (1'b0),
      .gi_fef_ok      (1'b0),
      .gi_p1_slip     (1'b0),
      .gi_sp_ok       (1'b0),
      .trk_cp_valid   (1'b0),
      .trk_cp_ok      (1'b0),
      .trk_collapse   (1'b0),
      .trk_col_valid  (1'b0),
      .fft_drop       (1'b0),
      .fft_late       (1'b0),
      .cell_discont   (cell_discont),
      .cell_part_drop (cell_part_drop),
      .ctl_restart    (ctl_restart),
      .ctl_gen        (ctl_gen),
      .ctl_agc_fast   (),
      .ctl_fe_freeze  (),
      .ctl_p1_en      (),
      .ctl_gi_en      (),
      .ctl_win_en     (),
      .ctl_cp_en      (),
      .ctl_trk_en     (),
      .ctl_trk_freeze (),
      .ctl_out_en     (ctl_out_en),
      .ctl_acq        (),
      .ctl_cfg_wait   (),
      .ctl_frq_off    (),
      .ctl_frq_load   (),
      .ctl_ev         (),
      .ctl_stat       (ctl_stat)
  );

  wire [3:0] state = ctl_stat[3:0];

  reg  [2*CFG_W-1:0] cfg_banks = '0;
  reg                tbl_req = 1'b0;
  reg  [       14:0] tbl_addr = 15'd0;
  wire               tbl_ack;
  reg                eq_valid = 1'b0;
  wire               eq_ready;
  reg  [       15:0] eq_k = 16'd0;
  reg  [        2:0] eq_cls = 3'd0;
  reg                eq_first = 1'b0;
  reg                eq_last = 1'b0;
  reg  [   JT_W-1:0] eq_tag = '0;
  wire               co_valid;
  wire               co_l1;
  wire [       39:0] co_user;

  bol_cell #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2)
  ) u_cell (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_banks           (cfg_banks),
      .ctl_restart         (ctl_restart),
      .ctl_gen             (ctl_gen),
      .ctl_out_en          (ctl_out_en),
      .gi_part_start       (1'b0),
      .gi_part_frm         (8'd0),
      .tbl_req             (tbl_req),
      .tbl_we              (1'b1),
      .tbl_id              (TBL_CFLAG),
      .tbl_addr            (tbl_addr),
      .tbl_wdata           (32'd0),
      .tbl_ack             (tbl_ack),
      .tbl_rdata           (),
      .eq_valid            (eq_valid),
      .eq_ready            (eq_ready),
      .eq_re               (16'sd1000),
      .eq_im               (-16'sd1000),
      .eq_csi              (16'd100),
      .eq_cls              (eq_cls),
      .eq_k                (eq_k),
      .eq_first            (eq_first),
      .eq_last             (eq_last),
      .eq_tag              (eq_tag),
      .co_valid            (co_valid),
      .co_ready            (1'b1),
      .co_data             (),
      .co_user             (co_user),
      .co_last             (),
      .co_l1               (co_l1),
      .cell_frame_done     (),
      .cell_frame_done_bank(),
      .cell_ev_discont     (cell_discont),
      .cell_part_drop      (cell_part_drop)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  integer errors = 0;
  integer cycle = 0;

  task automatic fail(input string what);
    errors = errors + 1;
    if (errors < 20) $error("%s", what);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  // ==========================================================================
  // Generations in flight
  // ==========================================================================
  // Each generation gets an epoch, carried in the frame field of its beats.
  // A generation that has left RESTART may have symbols downstream, so at
  // its end it is queued to drain drain_symbols symbols of drain_carriers,
  // oldest first, as the channel estimator releases them at a restart. The
  // beats come at the equalizer's slowest rate, one every BEAT_CYC cycles.
  reg  [7:0] epoch = 8'd0;
  reg        used = 1'b0;
  reg  [1:0] drain_gen   [$];
  reg  [7:0] drain_epoch [$];
  integer    drain_len   [$];
  integer    drain_kc    [$];
  integer    drain_symbols = DRAIN_SYMBOLS;
  integer    drain_carriers = KTOT;
  integer    draining = 0;
  integer    drained_at = -1;
  integer    restarts = 0;
  integer    steps = 0;
  integer    beats_sent = 0;
  integer    old_cells = 0;
  integer    longest_restart = 0;
  integer    restart_since = 0;
  reg  [1:0] gen_seen = 2'd0;

  assign csr_drained = (draining == 0) && !eq_valid;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ctl_restart) begin
        restarts = restarts + 1;
        if (used) begin
          drain_gen.push_back(gen_seen);
          drain_epoch.push_back(epoch);
          drain_len.push_back(drain_symbols);
          drain_kc.push_back(drain_carriers);
          draining = draining + 1;
        end
        if (ctl_gen != gen_seen) begin
          steps = steps + 1;
          epoch = epoch + 8'd1;
          used  = 1'b0;
        end else if (used) begin
          fail($sformatf("restart kept generation %0d after it had left RESTART", ctl_gen));
        end
        foreach (drain_gen[i])
          if (drain_gen[i] == ctl_gen)
            fail($sformatf("generation %0d reused while epoch %0d of it drains", ctl_gen,
                           drain_epoch[i]));
        gen_seen = ctl_gen;
        restart_since = cycle;
      end
      if (state != S_RESTART && state != S_IDLE && !used) begin
        used = 1'b1;
        if (cycle - restart_since > longest_restart) longest_restart = cycle - restart_since;
        if (draining != 0 || eq_valid)
          fail($sformatf("RESTART left with %0d generations draining", draining));
        if (drained_at >= 0 && cycle - drained_at > 100)
          fail($sformatf("RESTART left %0d cycles after the drain", cycle - drained_at));
      end
      // every cell that leaves belongs to an older generation here
      if (co_valid) begin
        old_cells = old_cells + 1;
        if (old_cells < 5)
          fail($sformatf("cell of epoch %0d left in epoch %0d (generation %0d)",
                         co_user[OU_FRM_LSB+:FRM_W], epoch, ctl_gen));
      end
    end
  end

  // one P2 symbol, pilots every P2DX and at both edges, a beat every
  // BEAT_CYC cycles
  task automatic send_symbol(input [1:0] gen, input [7:0] frm, input integer carriers);
    integer k;
    for (k = 0; k < carriers; k = k + 1) begin
      if (k != 0) begin
        eq_valid = 1'b0;
        repeat (BEAT_CYC - 1) @(posedge clk);
        #0.1;
      end
      eq_valid = 1'b1;
      eq_k     = k[15:0];
      eq_first = (k == 0);
      eq_last  = (k == carriers - 1);
      eq_cls   = ((k % P2DX) == 0 || k == carriers - 1) ? CLS_P2P : CLS_DATA;
      eq_tag   = '0;
      eq_tag[JT_GEN_LSB+:GEN_W]     = gen;
      eq_tag[JT_FRM_LSB+:FRM_W]     = frm;
      eq_tag[JT_STYPE_LSB+:STYPE_W] = STYPE_P2;
      do @(posedge clk); while (!eq_ready);
      beats_sent = beats_sent + 1;
      #0.1;
    end
    eq_valid = 1'b0;
  endtask

  initial begin : drain
    integer s;
    forever begin
      @(posedge clk);
      #0.1;
      if (drain_gen.size() != 0) begin
        for (s = 0; s < drain_len[0]; s = s + 1)
          send_symbol(drain_gen[0], drain_epoch[0], drain_kc[0]);
        void'(drain_gen.pop_front());
        void'(drain_epoch.pop_front());
        void'(drain_len.pop_front());
        void'(drain_kc.pop_front());
        draining = draining - 1;
        if (draining == 0) drained_at = cycle;
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic host_restart();
    @(posedge clk);
    #0.1;
    csr_restart = 1'b1;
    @(posedge clk);
    #0.1;
    csr_restart = 1'b0;
  endtask

  task automatic run_drop();
    @(posedge clk);
    #0.1;
    ctl_vec[CTL_RUN_LSB] = 1'b0;
    repeat (5) @(posedge clk);
    #0.1;
    ctl_vec[CTL_RUN_LSB] = 1'b1;
  endtask

  task automatic wait_agc(input string what, input integer limit);
    integer n;
    n = 0;
    while (state != S_AGC && n < limit) begin
      @(posedge clk);
      n = n + 1;
    end
    if (state != S_AGC) fail($sformatf("%s: AGC not reached", what));
  endtask

  initial begin
    integer i, gen_before, burst_restart, long_restart;
    cfg_banks[CFG_LOG2_LSB+:CFG_LOG2_W] = MAX_FFT_LOG2;
    cfg_banks[CFG_P2DX_LSB+:CFG_P2DX_W] = P2DX;
    cfg_banks[CFG_DX_LSB+:CFG_DX_W]     = 6;
    cfg_banks[CFG_DY_LSB+:CFG_DY_W]     = 4;
    cfg_banks[CFG_NP2_LSB+:CFG_NP2_W]   = 1;
    cfg_banks[CFG_LDATA_LSB+:CFG_LDATA_W] = 4;
    cfg_banks[CFG_KTOT_LSB+:CFG_KTOT_W] = KTOT;
    repeat (4) @(posedge clk);
    #0.1;
    rst_n = 1'b1;

    // carrier flags cleared, so the stream's classes hold
    for (i = 0; i < (1 << (MAX_FFT_LOG2 - 3)); i = i + 1) begin
      @(posedge clk);
      #0.1;
      tbl_req  = 1'b1;
      tbl_addr = i[14:0];
      do @(posedge clk); while (!tbl_ack);
      #0.1;
      tbl_req = 1'b0;
    end

    // the first acquisition
    ctl_vec[CTL_RUN_LSB] = 1'b1;
    wait_agc("start", 200_000);
    repeat (20) @(posedge clk);

    // two bursts of restarts 70 to 300 cycles apart, with CTL_RUN dropped
    // twice inside the first
    for (int burst = 0; burst < 2; burst++) begin
      gen_before = ctl_gen;
      for (i = 0; i < 6; i = i + 1) begin
        host_restart();
        repeat ($urandom_range(70, 300)) @(posedge clk);
        if (burst == 0 && (i == 2 || i == 4)) run_drop();
      end
      if (state == S_RESTART && draining == 0 && !eq_valid)
        fail("RESTART held without a generation draining");
      $display("INFO burst %0d: generation %0d to %0d, %0d restarts, %0d draining", burst,
               gen_before, ctl_gen, restarts, draining);
      wait_agc($sformatf("burst %0d", burst), 200_000);
      repeat (20) @(posedge clk);
    end

    // a restart at 32K lock: three symbols of 27,841 carriers drain, which
    // holds RESTART past the old bound of the checker
    repeat (500) @(posedge clk);
    burst_restart   = longest_restart;
    longest_restart = 0;
    drain_symbols  = DRAIN_SYMBOLS_32K;
    drain_carriers = KTOT_32K;
    cfg_banks[CFG_KTOT_LSB+:CFG_KTOT_W] = KTOT_32K;
    host_restart();
    while (state != S_RESTART) @(posedge clk);
    wait_agc("32K drain", 600_000);
    repeat (2) @(posedge clk);
    long_restart = longest_restart;
    if (long_restart < DRAIN_SYMBOLS_32K * (KTOT_32K - 1) * BEAT_CYC)
      fail($sformatf("32K drain: longest RESTART %0d cycles, shorter than the drain",
                     long_restart));
    if (long_restart <= OLD_BOUND)
      fail($sformatf("32K drain: RESTART of %0d cycles does not pass %0d", long_restart,
                     OLD_BOUND));

    repeat (500) @(posedge clk);
    if (old_cells != 0) fail($sformatf("%0d cells of older generations left", old_cells));
    $display("FIGURE ctl_gen_burst restarts %0d, generation steps %0d, beats drained %0d, old cells %0d, longest RESTART %0d cycles in the bursts, %0d cycles at 32K",
             restarts, steps, beats_sent, old_cells, burst_restart, long_restart);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
