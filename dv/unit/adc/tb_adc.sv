// ============================================================================
// tb_adc.sv : bol_adc testbench, FIFO, filter and loop modes
// ============================================================================
`timescale 1ps / 1ps

module tb_adc;

`include "bol_defs.vh"
`include "bol_regs.vh"

`ifdef TB_ADC_W
  localparam ADC_W = `TB_ADC_W;
`else
  localparam ADC_W = 12;
`endif
  localparam ADC_MAX = (1 << (ADC_W - 1)) - 1;
  localparam ADC_MIN = -(1 << (ADC_W - 1));
  localparam TUNER_DELAY = 96;
  localparam real TUNER_TAU = 48.0;
  localparam real TUNER_REF_DB = 32.0;

  // ==========================================================================
  // Settings
  // ==========================================================================
  string  mode;
  string  stim_path;
  string  out_path;
  string  gain_path;
  integer adc_half_ps;
  integer core_half_ps;
  integer n_samples;
  integer ready_pct;
  integer watchdog_cycles;
  integer dc_en;
  integer iq_en;
  integer dc_sh;
  integer iq_sh;
  integer agc_tgt;
  integer agc_fast_sh;
  integer agc_slow_sh;
  integer fast_samples;
  integer freeze_at;
  real    imb_gain;
  real    imb_phase;
  real    dc_off_i;
  real    dc_off_q;
  real    start_db;
  integer slow_core_half_ps;
  integer rst_edge;
  integer fast_core_half_ps;
  integer wrap_core_half_ps;
  integer sweep;
  integer short_rst;

  initial begin
    if (!$value$plusargs("MODE=%s", mode)) mode = "fifo";
    if (!$value$plusargs("STIM=%s", stim_path)) stim_path = "";
    if (!$value$plusargs("OUT=%s", out_path)) out_path = "";
    if (!$value$plusargs("GAINLOG=%s", gain_path)) gain_path = "";
    if (!$value$plusargs("ADC_HALF=%d", adc_half_ps)) adc_half_ps = 10417;
    if (!$value$plusargs("CORE_HALF=%d", core_half_ps)) core_half_ps = 1250;
    if (!$value$plusargs("NSAMP=%d", n_samples)) n_samples = 20000;
    if (!$value$plusargs("READY_PCT=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("DC_EN=%d", dc_en)) dc_en = 0;
    if (!$value$plusargs("IQ_EN=%d", iq_en)) iq_en = 0;
    if (!$value$plusargs("DC_SH=%d", dc_sh)) dc_sh = 8;
    if (!$value$plusargs("IQ_SH=%d", iq_sh)) iq_sh = 6;
    if (!$value$plusargs("AGC_TGT=%d", agc_tgt)) agc_tgt = 8192;
    if (!$value$plusargs("AGC_FAST=%d", agc_fast_sh)) agc_fast_sh = 1;
    if (!$value$plusargs("AGC_SLOW=%d", agc_slow_sh)) agc_slow_sh = 4;
    if (!$value$plusargs("FAST_SAMPLES=%d", fast_samples)) fast_samples = 4000;
    if (!$value$plusargs("FREEZE_AT=%d", freeze_at)) freeze_at = n_samples;
    if (!$value$plusargs("IMB_GAIN=%f", imb_gain)) imb_gain = 0.0;
    if (!$value$plusargs("IMB_PHASE=%f", imb_phase)) imb_phase = 0.0;
    if (!$value$plusargs("DC_I=%f", dc_off_i)) dc_off_i = 0.0;
    if (!$value$plusargs("DC_Q=%f", dc_off_q)) dc_off_q = 0.0;
    if (!$value$plusargs("START_DB=%f", start_db)) start_db = TUNER_REF_DB;
    if (!$value$plusargs("SLOW_CORE_HALF=%d", slow_core_half_ps)) slow_core_half_ps = 0;
    if (!$value$plusargs("WRAP_CORE_HALF=%d", wrap_core_half_ps)) wrap_core_half_ps = 0;
    if (!$value$plusargs("SWEEP=%d", sweep)) sweep = 0;
    if (!$value$plusargs("RST_EDGE=%d", rst_edge)) rst_edge = 0;
    if (!$value$plusargs("SHORT_RST=%d", short_rst)) short_rst = 0;
  end

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  reg clk = 1'b0;
  reg adc_clk = 1'b0;
  reg rst_in_n = 1'b1;
  reg adc_rst_n = 1'b1;
  reg adc_hold = 1'b0;
  wire rst_n;

  initial begin
    #1;
    forever #(core_half_ps) clk = ~clk;
  end

  initial begin
    #7;
    // the ADC clock stops low while adc_hold is set
    forever begin
      #(adc_half_ps);
      if (adc_clk || !adc_hold) adc_clk = ~adc_clk;
    end
  end

  bol_rst_sync u_core_rst (
      .clk      (clk),
      .rst_n_in (rst_in_n),
      .rst_n_out(rst_n)
  );

  // ==========================================================================
  // DUT
  // ==========================================================================
  reg  [ADC_W-1:0] adc_i;
  reg  [ADC_W-1:0] adc_q;
  reg  [CTL_W-1:0] ctl_vec;
  reg              ctl_restart;
  reg              ctl_agc_fast;
  reg              ctl_fe_freeze;
  wire             out_valid;
  reg              out_ready;
  wire signed [15:0] out_i;
  wire signed [15:0] out_q;
  wire [9:0]       tuner_gain;
  wire             sig_present;
  wire             ev_ovf;
  wire [63:0]      stat;

  bol_adc #(
      .ADC_W(ADC_W)
  ) dut (
      .adc_clk        (adc_clk),
      .adc_rst_n      (adc_rst_n),
      .adc_i          (adc_i),
      .adc_q          (adc_q),
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_vec        (ctl_vec),
      .ctl_restart    (ctl_restart),
      .ctl_agc_fast   (ctl_agc_fast),
      .ctl_fe_freeze  (ctl_fe_freeze),
      .ctl_lock       (1'b0),
      .img_valid      (1'b0),
      .img_use        (1'b0),
      .img_log2       (4'd0),
      .img_re         (16'sd0),
      .img_im         (16'sd0),
      .adc_out_valid  (out_valid),
      .adc_out_ready  (out_ready),
      .adc_out_i      (out_i),
      .adc_out_q      (out_q),
      .tuner_gain     (tuner_gain),
      .adc_sig_present(sig_present),
      .adc_ev_ovf     (ev_ovf),
      .adc_stat       (stat)
  );

  always @(*) begin
    ctl_vec = {CTL_W{1'b0}};
    ctl_vec[CTL_DC_EN_LSB] = dc_en[0];
    ctl_vec[CTL_IQ_EN_LSB] = iq_en[0];
    ctl_vec[CTL_DC_SH_LSB+:4] = dc_sh[3:0];
    ctl_vec[CTL_IQ_SH_LSB+:4] = iq_sh[3:0];
    ctl_vec[CTL_AGC_TGT_LSB+:16] = agc_tgt[15:0];
    ctl_vec[CTL_AGC_FAST_LSB+:4] = agc_fast_sh[3:0];
    ctl_vec[CTL_AGC_SLOW_LSB+:4] = agc_slow_sh[3:0];
  end

  // ==========================================================================
  // ADC source
  // ==========================================================================
  // fifo mode sends a counter on I and its complement on Q. The other modes
  // read complex samples in 1/16 LSB at the reference tuner gain, pass them
  // through the tuner model, the IQ imbalance and the DC offset, and quantize.
  integer    adc_count = 0;
  integer    stim_fd = 0;
  integer    scan_ok;
  integer    src_i;
  integer    src_q;
  integer    gain_line [0:TUNER_DELAY-1];
  integer    gain_ptr = 0;
  integer    gain_fd = 0;
  real       applied_db;
  real       lin;
  real       sr;
  real       si;
  real       vi;
  real       vq;
  integer    qi;
  integer    qq;
  integer    init_index;

  function integer clip_adc(input real value);
    integer rounded;
    begin
      rounded = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
      if (rounded > ADC_MAX) clip_adc = ADC_MAX;
      else if (rounded < ADC_MIN) clip_adc = ADC_MIN;
      else clip_adc = rounded;
    end
  endfunction

  initial begin
    applied_db = start_db;
    for (init_index = 0; init_index < TUNER_DELAY; init_index = init_index + 1)
      gain_line[init_index] = 512;
    adc_i = '0;
    adc_q = '0;
  end

  always @(posedge adc_clk) begin
    adc_count <= adc_count + 1;
    if (mode == "fifo") begin
      adc_i <= adc_count[ADC_W-1:0];
      adc_q <= ~adc_count[ADC_W-1:0];
    end else if (stim_fd != 0) begin
      scan_ok = $fscanf(stim_fd, "%d %d\n", src_i, src_q);
      if (scan_ok != 2) begin
        src_i = 0;
        src_q = 0;
      end
      if (mode == "tuner") begin
        applied_db = applied_db + (gain_line[gain_ptr] / 16.0 - applied_db) / TUNER_TAU;
        gain_line[gain_ptr] = tuner_gain;
        gain_ptr = (gain_ptr + 1) % TUNER_DELAY;
        lin = $pow(10.0, (applied_db - TUNER_REF_DB) / 20.0);
      end else begin
        lin = 1.0;
      end
      sr = lin * src_i / 16.0;
      si = lin * src_q / 16.0;
      vi = sr * (1.0 + imb_gain) + dc_off_i;
      vq = (si * $cos(imb_phase) + sr * $sin(imb_phase)) * (1.0 - imb_gain) + dc_off_q;
      qi = clip_adc(vi);
      qq = clip_adc(vq);
      adc_i <= qi[ADC_W-1:0];
      adc_q <= qq[ADC_W-1:0];
      if (gain_fd != 0 && (adc_count % 256) == 0)
        $fwrite(gain_fd, "%0d %0d %0d %0d %0d %0d\n", adc_count, tuner_gain, dut.dc_est_i,
                dut.dc_est_q, dut.iq_gain, dut.iq_phase);
    end
  end

  // ==========================================================================
  // Output sink
  // ==========================================================================
  integer out_fd = 0;
  integer out_count = 0;
  integer rand_state = 1;
  reg     force_ready = 1'b0;
  reg     block_ready = 1'b0;

  always @(posedge clk) begin
    out_ready <= block_ready ? 1'b0 : (force_ready || ($urandom_range(99) < ready_pct));
    if (rst_n && out_valid && out_ready) begin
      out_count <= out_count + 1;
      if (out_fd != 0) $fwrite(out_fd, "%0d %0d\n", out_i, out_q);
    end
  end

  // ==========================================================================
  // FIFO order check
  // ==========================================================================
  // Every popped sample must follow the previous one. A gap is allowed only
  // after a reset, where the first sample must come from after the release,
  // or after overflows. The samples lost in gaps must equal the overflow
  // events on the port, one event per sample, so merged drops show up. The
  // core side takes an ADC reset at its second core edge, so samples popped
  // at the first two edges after it asserts still follow the previous one.
  localparam RESET_TAKE_EDGES = 2;
  integer core_count = 0;
  integer adc_rst_edge = -1000;

  always @(posedge clk) core_count <= core_count + 1;
  always @(negedge adc_rst_n) adc_rst_edge = core_count;

  reg     seen_any = 1'b0;
  reg     after_reset = 1'b1;
  integer last_value = 0;
  integer release_count = 0;
  integer lost_total = 0;
  integer ev_core = 0;
  integer ev_total = 0;
  integer errors = 0;
  integer pops = 0;
  integer gap;
  integer pop_value;

  always @(posedge clk) begin
    if (mode == "fifo" && rst_n) begin
      if (ev_ovf) begin
        ev_total = ev_total + 1;
        ev_core  = ev_core + 1;
      end
      if (dut.fifo_pop) begin
        pops = pops + 1;
        pop_value = dut.fifo_data[ADC_W-1:0];
        if (dut.fifo_data[2*ADC_W-1:ADC_W] !== ~dut.fifo_data[ADC_W-1:0]) begin
          $error("FIFO data corrupt: %h", dut.fifo_data);
          errors = errors + 1;
        end
        if (after_reset && (core_count - adc_rst_edge >= RESET_TAKE_EDGES)) begin
          gap = (pop_value - release_count + (1 << ADC_W)) % (1 << ADC_W);
          if (gap > 16) begin
            $error("first sample after reset is stale: %0d, release at %0d", pop_value,
                   release_count % (1 << ADC_W));
            errors = errors + 1;
          end
        end else begin
          gap = (pop_value - last_value - 1 + (1 << ADC_W)) % (1 << ADC_W);
          lost_total = lost_total + gap;
        end
        if (core_count - adc_rst_edge >= RESET_TAKE_EDGES) after_reset = 1'b0;
        last_value = pop_value;
      end
    end
  end

  // ==========================================================================
  // Drops near an ADC reset
  // ==========================================================================
  // Every drop is counted, however close an ADC reset follows it. The
  // distance in core edges from the last drop to each reset is kept for the
  // figure.
  integer core_edges = 0;
  integer drop_edge[$];
  integer drops_seen = 0;
  integer nearest_reset = 1000;

  integer most_drops = 0;

  always @(posedge clk) begin
    core_edges <= core_edges + 1;
    if (rst_n && dut.fifo_drops > most_drops) most_drops = dut.fifo_drops;
  end

  always @(posedge adc_clk) begin
    if (mode == "fifo" && dut.u_fifo.wr_drop) begin
      drops_seen = drops_seen + 1;
      drop_edge.push_back(core_edges);
    end
  end

  task automatic account_reset();
    begin
      if (drop_edge.size() != 0 && core_edges - drop_edge[$] < nearest_reset)
        nearest_reset = core_edges - drop_edge[$];
      drop_edge.delete();
    end
  endtask

  // ==========================================================================
  // Capture windows
  // ==========================================================================
  // A flop takes its input only if it has been stable for the setup time
  // before the edge. The core flops behind the FIFO and the ADC-side drop
  // count must therefore see no change in that window, so an ADC reset
  // placed just before an edge must act on a later edge.
  localparam realtime SETUP_PS = 50;
  reg      window_check = 1'b0;
  realtime core_in_change = 0;
  realtime drop_in_change = 0;
  integer  window_errors = 0;

  always @(dut.fifo_valid or dut.fifo_pop or dut.fifo_arrival or dut.fifo_drops)
    core_in_change = $realtime;
  always @(dut.u_fifo.wr_drop) drop_in_change = $realtime;

  always @(posedge clk) begin
    if (window_check && (core_in_change != $realtime) && ($realtime - core_in_change < SETUP_PS)) begin
      $error("FIFO output to the core changed %0t ps before a core edge", $realtime - core_in_change);
      window_errors = window_errors + 1;
    end
  end

  always @(posedge adc_clk) begin
    if (window_check && (drop_in_change != $realtime) && ($realtime - drop_in_change < SETUP_PS)) begin
      $error("drop enable changed %0t ps before an ADC edge", $realtime - drop_in_change);
      window_errors = window_errors + 1;
    end
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  integer core_cycles = 0;

  always @(posedge clk) begin
    core_cycles <= core_cycles + 1;
    if (core_cycles > watchdog_cycles) begin
      $error("watchdog: %0d core cycles", core_cycles);
      $fatal(1, "TEST FAILED");
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================
  task automatic wait_adc(input integer count);
    repeat (count) @(posedge adc_clk);
  endtask

  task automatic adc_reset_pulse(input integer length);
    begin
      @(negedge adc_clk);
      #(adc_half_ps / 3);
      adc_rst_n = 1'b0;
      force_ready = 1'b1;
      wait_adc(length);
      #(adc_half_ps / 5);
      adc_rst_n = 1'b1;
      release_count = adc_count;
      after_reset = 1'b1;
      wait_adc(4);
      force_ready = 1'b0;
    end
  endtask

  task automatic core_reset_pulse(input integer length);
    begin
      #(core_half_ps / 3);
      rst_in_n = 1'b0;
      force_ready = 1'b1;
      repeat (length) @(posedge clk);
      #(core_half_ps / 2);
      rst_in_n = 1'b1;
      @(posedge rst_n);
      ev_core = 0;
      release_count = adc_count;
      after_reset = 1'b1;
      repeat (40) @(posedge clk);
      force_ready = 1'b0;
    end
  endtask

  integer round;
  integer present_low;
  integer ev_before;

  // presence seen low while a short ADC reset is watched
  reg     short_watch = 1'b0;
  reg     short_low = 1'b0;
  integer short_edge = 0;

  always @(posedge clk) begin
    if (short_watch && !sig_present && !short_low) begin
      short_low  <= 1'b1;
      short_edge <= core_count - adc_rst_edge;
    end
  end

  initial begin
    ctl_restart   = 1'b0;
    ctl_agc_fast  = 1'b0;
    ctl_fe_freeze = 1'b0;
    watchdog_cycles = 4000000;
    // an edge on both resets, so flops start from reset and not from their
    // initial random state
    #1;
    rst_in_n  = 1'b0;
    adc_rst_n = 1'b0;
    #2;
    if (out_path != "") out_fd = $fopen(out_path, "w");
    if (gain_path != "") gain_fd = $fopen(gain_path, "w");
    if (stim_path != "") stim_fd = $fopen(stim_path, "r");
    if (mode != "fifo" && stim_fd == 0) $fatal(1, "cannot open stimulus %s", stim_path);
    watchdog_cycles = (n_samples + 2000) * (adc_half_ps / core_half_ps + 1) * 2 + 20000;
    #50000;
    rst_in_n  = 1'b1;
    adc_rst_n = 1'b1;
    release_count = 0;
    after_reset = 1'b1;

    if (mode == "fifo") begin
      wait_adc(300);
      if (!sig_present) begin
        $error("signal presence low with samples arriving");
        errors = errors + 1;
      end
      // A 40 ns ADC reset with samples arriving. The core side takes it, so
      // presence must fall within the watch and be high again at its end.
      if (short_rst != 0) begin
        @(negedge adc_clk);
        #(adc_half_ps / 3);
        short_watch = 1'b1;
        adc_rst_n = 1'b0;
        force_ready = 1'b1;
        #40000;
        adc_rst_n = 1'b1;
        release_count = adc_count;
        after_reset = 1'b1;
        wait_adc(150);
        short_watch = 1'b0;
        force_ready = 1'b0;
        $display("FIGURE adc fifo 40 ns ADC reset, presence low from core edge %0d after it, present after %0d",
                 short_edge, sig_present);
        if (!short_low) begin
          $error("signal presence stayed high across a 40 ns ADC reset");
          errors = errors + 1;
        end else if (short_edge < 4 || short_edge > 5) begin
          $error("signal presence fell at core edge %0d after the ADC reset, expected 4 or 5", short_edge);
          errors = errors + 1;
        end
        if (!sig_present) begin
          $error("signal presence low 150 ADC cycles after a 40 ns ADC reset");
          errors = errors + 1;
        end
      end
      // A core clock slower than the ADC clock overflows the FIFO on most ADC
      // cycles, so several drops can cross within one core cycle.
      if (slow_core_half_ps != 0) begin
        fast_core_half_ps = core_half_ps;
        force_ready = 1'b1;
        core_half_ps = slow_core_half_ps;
        wait_adc(400);
        core_half_ps = fast_core_half_ps;
        wait_adc(200);
        force_ready = 1'b0;
      end
      // Bursts of 15 ADC edges in one period of a core clock 20 times slower,
      // with the output held, so every sample is a drop and the four-bit
      // count moves by 15 between two core edges. Four bursts stay below
      // the pending limit.
      if (wrap_core_half_ps != 0) begin
        block_ready = 1'b1;
        wait_adc(100);
        fast_core_half_ps = core_half_ps;
        adc_hold = 1'b1;
        core_half_ps = wrap_core_half_ps;
        repeat (3) @(posedge clk);
        for (round = 0; round < 4; round = round + 1) begin
          @(posedge clk);
          #1 adc_hold = 1'b0;
          wait_adc(15);
          adc_hold = 1'b1;
        end
        repeat (70) @(posedge clk);
        $display("FIGURE adc fifo wrap phase, most drops between two core edges %0d", most_drops);
        if (most_drops != 15) begin
          $error("wrap phase did not reach 15 drops between two core edges");
          errors = errors + 1;
        end
        core_half_ps = fast_core_half_ps;
        adc_hold = 1'b0;
        wait_adc(50);
        block_ready = 1'b0;
        wait_adc(200);
      end
      // ADC resets placed 5, 20 and 40 ps before a core edge and before an
      // ADC edge, each in a stall with the FIFO full and dropping
      if (rst_edge != 0) begin
        ev_before = ev_total;
        window_check = 1'b1;
        for (round = 0; round < 6; round = round + 1) begin
          wait_adc(100);
          block_ready = 1'b1;
          wait_adc(30);
          if (round < 3) begin
            @(posedge clk);
            #(2 * core_half_ps - ((round == 0) ? 5 : (round == 1) ? 20 : 40));
          end else begin
            @(posedge adc_clk);
            #(2 * adc_half_ps - ((round == 3) ? 5 : (round == 4) ? 20 : 40));
          end
          adc_rst_n = 1'b0;
          force_ready = 1'b1;
          block_ready = 1'b0;
          wait_adc(5);
          adc_rst_n = 1'b1;
          release_count = adc_count;
          after_reset = 1'b1;
          wait_adc(20);
          force_ready = 1'b0;
        end
        window_check = 1'b0;
        wait_adc(100);
        // drops of a stall that a reset ends leave no gap
        lost_total = lost_total + (ev_total - ev_before);
        $display("FIGURE adc fifo resets at edges, capture-window errors %0d", window_errors);
        if (window_errors != 0) errors = errors + window_errors;
      end
      // ADC resets from just after the ADC edge of the first drop of a stall
      // (before any core edge) to 10 core cycles after it, at three phases
      // of the core clock, each reset 5 or 1 ADC cycles long
      if (sweep != 0) begin
        for (round = -1; round <= 10; round = round + 1) begin
          for (int phase = 0; phase < 3; phase++) begin
            wait_adc(100);
            block_ready = 1'b1;
            drop_edge.delete();
            if (round < 0) begin
              while (drop_edge.size() == 0) @(posedge adc_clk);
              #(100 + 500 * phase);
            end else begin
              while (drop_edge.size() == 0) @(posedge clk);
              repeat (round) @(posedge clk);
              #(100 + (2 * core_half_ps / 3) * phase);
            end
            adc_rst_n = 1'b0;
            force_ready = 1'b1;
            account_reset();
            block_ready = 1'b0;
            wait_adc((phase == 2) ? 1 : 5);
            adc_rst_n = 1'b1;
            release_count = adc_count;
            after_reset = 1'b1;
            wait_adc(10);
            force_ready = 1'b0;
          end
        end
        wait_adc(300);
        $display("FIGURE adc fifo reset sweep drops %0d events %0d, nearest reset %0d core edges after a drop",
                 drops_seen, ev_total, nearest_reset);
        if (ev_total != drops_seen) begin
          $error("overflow events %0d, drops %0d", ev_total, drops_seen);
          errors = errors + 1;
        end
      end
      for (round = 0; round < 6 && sweep == 0; round = round + 1) begin
        wait_adc(200 + 37 * round);
        adc_reset_pulse(3 + 50 * (round % 3));
        wait_adc(150 + 11 * round);
        core_reset_pulse(2 + 7 * round);
        wait_adc(150);
        // overflow by holding the output
        block_ready = 1'b1;
        wait_adc(60 + 5 * round);
        block_ready = 1'b0;
        wait_adc(100);
      end
      // long ADC reset drops presence
      if (sweep != 0) lost_total = ev_total;
      @(negedge adc_clk);
      adc_rst_n = 1'b0;
      wait_adc(200);
      present_low = !sig_present;
      adc_rst_n = 1'b1;
      release_count = adc_count;
      after_reset = 1'b1;
      wait_adc(300);
      if (!present_low || !sig_present) begin
        $error("signal presence did not follow the ADC reset");
        errors = errors + 1;
      end
      if (lost_total == 0 || ev_total != lost_total) begin
        $error("overflow events %0d, samples lost in gaps %0d", ev_total, lost_total);
        errors = errors + 1;
      end
      if (stat[63:54] != ((ev_core > 1023) ? 1023 : ev_core)) begin
        $error("overflow count in status %0d, expected %0d", stat[63:54], ev_core);
        errors = errors + 1;
      end
      $display("FIGURE adc fifo pops %0d samples lost %0d overflow events %0d errors %0d", pops,
               lost_total, ev_total, errors);
    end else begin
      if (mode == "tuner") ctl_agc_fast = 1'b1;
      wait_adc(fast_samples);
      ctl_agc_fast = 1'b0;
      wait_adc(freeze_at - fast_samples);
      ctl_fe_freeze = 1'b1;
      wait_adc(n_samples - freeze_at);
      $display("STAT gain %0d dc_i %0d dc_q %0d iq_gain %0d iq_phase %0d", tuner_gain,
               dut.dc_est_i, dut.dc_est_q, dut.iq_gain, dut.iq_phase);
      $display("OUTPUTS %0d", out_count);
    end

    if (out_fd != 0) $fclose(out_fd);
    if (gain_fd != 0) $fclose(gain_fd);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("SIM DONE");
    $finish;
  end

endmodule
