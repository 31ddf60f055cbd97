// ============================================================================
// bol_tb_fw.svh : L1-decoder and firmware stand-in on APB
// ============================================================================
// Included in the body of bol_tb. Programs the block through the register
// names of bol_regs.vh in the order firmware uses.

  // ==========================================================================
  // Control register values
  // ==========================================================================
  localparam real HB_RATE = ADC_RATE / 2.0;
  localparam int  WINDOW_ADVANCE_DIV = 4;

  function automatic logic [47:0] word48(real value);
    real scaled;
    scaled = value;
    if (scaled < 0.0) scaled = scaled + 281474976710656.0;
    return 48'(longint'(scaled));
  endfunction

  task automatic fw_controls(int c, bol_tb_cfg cfg);
    logic [47:0] nomt;
    logic [47:0] p1sp;
    int          cps;
    int          n;

    // rates and nominal steps
    nomt = word48(HB_RATE / ELEM_RATE * 17592186044416.0);
    p1sp = word48(ELEM_RATE / 1024.0 / HB_RATE * 281474976710656.0);
    cps  = int'(400.0e6 / ELEM_RATE * 256.0 + 0.5);
    wr(c, C_NOMF_LO, 32'd0);
    wr(c, C_NOMF_HI, 32'd0);
    wr(c, C_NOMT_LO, nomt[31:0]);
    wr(c, C_NOMT_HI, {16'd0, nomt[47:32]});
    wr(c, C_P1SP_LO, p1sp[31:0]);
    wr(c, C_P1SP_HI, {16'd0, p1sp[47:32]});
    wr(c, C_CPS, cps);

    // front end: -12 dBFS target, fast shift 1, slow shift 4, DC and IQ loops on
    // with time constants of 1.4 ms and 0.3 ms
    wr(c, C_AGC, (32'd4 << 20) | (32'd1 << 16) | 32'd8192);
    wr(c, C_FELOOP, (32'd1 << 9) | (32'd1 << 8) | (32'd10 << 4) | 32'd10);

    // P1: threshold 0.25, split-peak fraction 0.5, bin limit 4x, quality 0.25
    wr(c, C_P1DET, (32'h40 << 24) | (32'h80 << 16) | 32'd8192);
    wr(c, C_P1DEC, 32'd8192);

    // guard hypotheses for the size under test
    n = cfg.fft_size();
    wr(c, C_GIHYP0 + 0, (cfg.log2n << 13) | (n / 4));
    wr(c, C_GIHYP0 + 4, (cfg.log2n << 13) | (n * 19 / 128));
    wr(c, C_GIHYP0 + 8, (cfg.log2n << 13) | (n / 8));
    wr(c, C_GIHYP0 + 12, (cfg.log2n << 13) | (n * 19 / 256));
    wr(c, C_GIHYP0 + 16, (cfg.log2n << 13) | (n / 16));
    wr(c, C_GIHYP0 + 20, (cfg.log2n << 13) | (n / 32));
    wr(c, C_GIHYP0 + 24, (cfg.log2n << 13) | (n / 128));
    wr(c, C_GIHYP0 + 28, 32'd0);
    wr(c, C_GICFG, (32'd3 << 16) | (32'd1638 << 4) | 32'd7);

    // window a quarter of the guard early
    wr(c, C_WIN, cfg.guard / WINDOW_ADVANCE_DIV);

    // loops: FLL, sampling, CP search range 8, CP distance 16
    wr(c, C_TRK0, (32'd8 << 20) | (trk_sco_ki << 15) | (trk_sco_kp << 10) | (trk_fll_ki << 5) | trk_fll_kp);
    wr(c, C_TRK1, (32'd64 << 8) | 32'd16);
    wr(c, C_TOUT, 32'd0);
    wr(c, C_LOSS, 32'd4);
    wr(c, C_MERCFG, 32'd16);
    wr(c, C_EQCFG, 32'd4);
    wr(c, C_IRQEN, 32'h0000_FFFF);
  endtask

  // ==========================================================================
  // Tables
  // ==========================================================================
  task automatic fw_tables(bol_tb_cfg cfg);
    for (int w = 0; w < 32; w++) wr_table(SEL_BCAST, TBL_P1_MAP, w, tables.p1_map[w]);
    for (int w = 0; w < 144; w++) wr_table(SEL_BCAST, TBL_S12, w, tables.s12[w]);
    for (int w = 0; w < 12; w++) wr_table(SEL_BCAST, TBL_P1_SCR, w, tables.p1_scr[w]);
    for (int w = 0; w < 128; w++) wr_table(SEL_BCAST, TBL_PN, w, tables.pn[w]);
    for (int w = 0; w < tables.cflag_words; w++)
      wr_table(SEL_BCAST, TBL_CFLAG, w, tables.cflag[w]);
    for (int w = 0; w < 2048; w++) wr_table(SEL_BCAST, TBL_WIENER, w, tables.wiener[w]);
    for (int w = 0; w < 32; w++) wr_table(SEL_BCAST, TBL_CHFILT, w, tables.chfilt[w]);
  endtask

  // ==========================================================================
  // Frame configuration
  // ==========================================================================
  task automatic fw_write_cfg(int c, bol_tb_cfg cfg, int nregs);
    for (int r = 0; r < nregs; r++) wr(c, C_CFG_MODE + 4 * r, cfg.reg_word(r));
    wr(c, C_COMMIT, 32'd1);
  endtask

  // acquisition configuration from S2, before L1 is known
  function automatic bol_tb_cfg fw_acq_cfg(int s2);
    bol_tb_cfg a;
    a = new();
    case (s2[3:1])
      0: a.log2n = 11;
      1: a.log2n = 13;
      2: a.log2n = 12;
      3: a.log2n = 10;
      4: a.log2n = 14;
      5: a.log2n = 15;
      6: a.log2n = 13;
      default: a.log2n = 15;
    endcase
    a.ext   = 0;
    a.ktot  = bol_tb_tables::k_total(a.log2n, 0);
    a.np2   = bol_tb_tables::n_p2(a.log2n);
    a.p2dx  = (a.log2n == 15) ? 3 : 6;
    a.guard = 0;
    a.dx    = a.p2dx;
    a.dy    = 1;
    a.ldata = 0;
    a.asp   = 21845;
    a.acp   = 21845;
    a.ap2   = 18245;
    a.afc   = 17271;
    a.seed  = 11'h7FF;
    a.cp2   = count_data(tables_for(a), a, STYPE_P2, 0);
    return a;
  endfunction

  logic [31:0] ev_pending[NCH];

  // ==========================================================================
  // L1 from the first 160 cells of P2 symbol 0
  // ==========================================================================
  // Takes the first complete set of cells 0 to 159 of a P2 symbol 0 from the
  // cells gathered so far, and drops everything up to it.
  function automatic bit fw_take_l1(int c, output bit [31:0] words[5]);
    bit [47:0] data;
    bit [39:0] user;
    int        got;
    int        cidx;
    int        start;
    int        i;
    got = 0;
    start = 0;
    words = '{default: 32'd0};
    for (i = 0; i < l1_data_q[c].size(); i++) begin
      data = l1_data_q[c][i];
      user = l1_user_q[c][i];
      cidx = user[OU_CIDX_LSB+:CIDX_W];
      if (user[OU_STYPE_LSB+:STYPE_W] != STYPE_P2 || user[OU_SYM_LSB+:SYM_W] != 0 || cidx >= 160)
        continue;
      if (cidx != got) begin
        got = 0;
        if (cidx != 0) continue;
      end
      if (got == 0) start = i;
      words[cidx / 32][cidx % 32] = $signed(data[OUT_I_LSB+:16]) < 0;
      got++;
      if (got == 160) break;
    end

    // keep a run that is still arriving, drop everything before it
    if (got == 160) start = i + 1;
    else if (got == 0) start = l1_data_q[c].size();
    for (int k = 0; k < start; k++) begin
      void'(l1_data_q[c].pop_front());
      void'(l1_user_q[c].pop_front());
    end
    return got == 160;
  endfunction

  // bitwise majority over the L1 of several frames; gives up on a loss of lock
  task automatic fw_read_l1_votes(int c, int votes, output bit [31:0] words[5], output bit ok);
    bit [31:0] one[5];
    int        count[160];
    int        v;
    int        epoch;
    count = '{default: 0};
    v = 0;
    ok = 0;
    epoch = fw_epoch;
    while (v < votes) begin
      if (epoch != fw_epoch) return;
      if (fw_take_l1(c, one)) begin
        for (int b = 0; b < 160; b++) count[b] += one[b / 32][b % 32];
        v++;
      end else begin
        fw_poll(c);
        if (ev_pending[c][EV_LOSS] || ev_pending[c][EV_SIG_LOSS]) return;
        repeat (2000) @(posedge clk);
      end
    end
    for (int b = 0; b < 160; b++) words[b / 32][b % 32] = (2 * count[b] > votes);
    ok = 1;
  endtask

  // The testbench's L1 has no CRC, so a decoded configuration is taken only
  // when its fields are legal and agree with the acquired FFT size.
  function automatic bit fw_l1_plausible(bit [31:0] words[5], int log2n);
    bol_tb_cfg t;
    t = new();
    t.from_words(words);
    if (t.log2n != log2n || t.dx < 1 || t.dx > 32 || t.p2dx < 1) return 0;
    if (!(t.dy inside {1, 2, 4, 8, 16})) return 0;
    if (t.ktot != bol_tb_tables::k_total(t.log2n, t.ext)) return 0;
    if (t.guard == 0 || t.guard > (1 << t.log2n) / 4 || t.ldata == 0) return 0;
    return 1;
  endfunction

  function automatic bol_tb_cfg fw_full_cfg(bit [31:0] words[5]);
    bol_tb_cfg full;
    full = new();
    full.from_words(words);
    full.asp = 21845;
    full.acp = 21845;
    full.ap2 = 18245;
    full.afc = 17271;
    full.seed = 11'h7FF;
    derive_cells(full);
    return full;
  endfunction

  // ==========================================================================
  // Channel sequence
  // ==========================================================================

  task automatic fw_poll(int c);
    logic [31:0] st;
    rd(c, C_IRQST, st);
    if (st != 0) wr(c, C_IRQST, st);
    if (st[EV_P1_FOUND] && first_p1_cycle[c] == 0) first_p1_cycle[c] = cycle;
    if (st[EV_P1_FOUND]) p1_found[c]++;
    ev_pending[c] = ev_pending[c] | st;
  endtask

  task automatic fw_wait_event(int c, int ev, longint limit, output bit seen);
    longint start;
    int     epoch;
    start = cycle;
    epoch = fw_epoch;
    seen = 0;
    while (!seen && cycle - start < limit && epoch == fw_epoch) begin
      fw_poll(c);
      if (ev_pending[c][ev]) begin
        seen = 1;
        ev_pending[c][ev] = 1'b0;
      end else if (ev != EV_LOSS && (ev_pending[c][EV_LOSS] || ev_pending[c][EV_SIG_LOSS])) begin
        // a loss of lock or signal restarts the sequence
        $display("fw ch%0d: loss at cycle %0d while waiting, acquiring again", c, cycle);
        losses[c]++;
        return;
      end else begin
        repeat (2000) @(posedge clk);
      end
    end
  endtask

  // one acquisition, from the P1 event to lock; returns at a loss of lock
  task automatic fw_acquire(int c);
    bit          seen;
    bit          ok;
    logic [31:0] st;
    logic [31:0] st_hi;
    int          s2;
    bol_tb_cfg   acq;
    bol_tb_cfg   full;

    ev_pending[c] = 0;
    sb_cell[c].resync();
    sb_l1[c].resync();
    fw_wait_event(c, EV_P1_FOUND, max_cycles, seen);
    if (!seen) return;
    rd(c, C_ST_UNIT + 8 * ST_CTL, st);
    rd(c, C_ST_UNIT + 8 * ST_CTL + 4, st_hi);
    s2 = {st[13:11], 1'b0};
    p1_int[c] = $signed(st_hi[7:0]);
    p1_frac[c] = $signed(st_hi[23:8]);
    $display("fw ch%0d: P1 found at cycle %0d, S1 %0d S2 %0x int %0d frac %0.4f", c, cycle,
             st[10:8], s2, p1_int[c], p1_frac[c] / 32768.0);
    if (s2[3:1] != bol_tb_tables::s2_for_log2(tx[c].cfg.log2n) >> 1)
      $error("fw ch%0d: S2 %0x read, %0x sent", c, s2, bol_tb_tables::s2_for_log2(tx[c].cfg.log2n));
    acq = fw_acq_cfg(s2);
    fw_write_cfg(c, acq, CFG_NREG);

    // Optionally wait for the control unit to enter its wait for L1 and take
    // only P2 cells from then on, as its event EV_L1_READY allows.
    if (fw_wait_l1_ready) begin
      fw_wait_event(c, EV_L1_READY, max_cycles, seen);
      if (!seen) return;
      l1_data_q[c].delete();
      l1_user_q[c].delete();
    end
    ok = 0;
    while (!ok) begin
      fw_read_l1_votes(c, l1_votes, l1_words[c], ok);
      if (!ok) return;
      ok = fw_l1_plausible(l1_words[c], acq.log2n);
      if (!ok) begin
        l1_rejected[c]++;
        $display("fw ch%0d: implausible L1 at cycle %0d ignored", c, cycle);
      end
    end
    l1_decoded[c] = 1;
    if (l1_cycle[c] == 0) l1_cycle[c] = cycle;
    full = fw_full_cfg(l1_words[c]);
    fw_cfg[c] = full;
    $display("fw ch%0d: L1 decoded at cycle %0d: %s", c, cycle, full.describe());
    for (int w = 0; w < 5; w++)
      if (l1_words[c][w] != tx[c].cfg.reg_word(w) &&
          (tx[c].cfg_after == null || l1_words[c][w] != tx[c].cfg_after.reg_word(w)))
        $error("fw ch%0d: L1 word %0d decoded %08x, sent %08x", c, w, l1_words[c][w],
               tx[c].cfg.reg_word(w));
    fw_write_cfg(c, full, CFG_NREG);
    l1_data_q[c].delete();
    l1_user_q[c].delete();

    fw_wait_event(c, EV_LOCK, max_cycles, seen);
    if (!seen) return;
    locked[c] = 1;
    if (lock_cycle[c] == 0) lock_cycle[c] = cycle;
    $display("fw ch%0d: lock at cycle %0d", c, cycle);

    // follow L1 frame by frame and commit a changed configuration
    forever begin
      bit [31:0] words[5];
      bit        changed;
      fw_read_l1_votes(c, 1, words, ok);
      if (!ok) begin
        $display("fw ch%0d: loss of lock at cycle %0d, acquiring again", c, cycle);
        losses[c]++;
        return;
      end
      changed = 0;
      for (int w = 0; w < 5; w++) if (words[w] != l1_words[c][w]) changed = 1;
      if (changed && !fw_l1_plausible(words, fw_cfg[c].log2n)) begin
        l1_rejected[c]++;
        $display("fw ch%0d: implausible L1 at cycle %0d ignored", c, cycle);
        changed = 0;
      end
      if (changed) begin
        l1_words[c] = words;
        full = fw_full_cfg(words);
        fw_cfg[c] = full;
        $display("fw ch%0d: L1 change at cycle %0d: %s", c, cycle, full.describe());
        fw_write_cfg(c, full, CFG_NREG);
      end
    end
  endtask

  task automatic fw_channel(int c);
    int epoch;
    epoch = fw_epoch;
    while (epoch == fw_epoch) fw_acquire(c);
  endtask

  // ==========================================================================
  // Whole run
  // ==========================================================================
  task automatic fw_bringup();
    logic [31:0] v;
    rd(SEL_GLOBAL, G_ID, v);
    if (v !== BOL_ID) $error("fw: identity %08x read, %08x expected", v, BOL_ID);
    rd(SEL_GLOBAL, G_PARAM, v);
    $display("fw: parameters %08x", v);
    fw_tables(cfg0);
    tb_channel_tables();
    for (int c = 0; c < active_ch; c++) begin
      fw_controls(c, tx[c].cfg);
      wr(c, C_CTRL, 32'd1);
    end
    for (int c = 0; c < active_ch; c++) begin
      automatic int ch = c;
      fork
        fw_channel(ch);
      join_none
    end
  endtask

  task automatic fw_main();
    fw_bringup();
    if (reset_mode != 0) begin
      fork
        fw_reset_test();
      join_none
    end
    fw_finish();
  endtask

  // ==========================================================================
  // Resets in traffic
  // ==========================================================================
  // Once data cells flow, one clock domain is reset alone for a while, and an
  // APB access starts in the first core cycle after the reset ends.
  task automatic fw_reset_test();
    logic [31:0] v;
    bit          err;
    // once data flows, or at a fixed time if it does not
    while (sb_cell[0].symbols_checked < 4 && cycle < reset_latest) @(posedge clk);
    repeat (1000) @(posedge clk);
    reset_cycle = cycle;
    if (reset_mode == 1) begin
      $display("TB core reset asserted at cycle %0d", cycle);
      fw_epoch++;
      rst_n <= 1'b0;
      repeat (40) @(posedge clk);
      rst_n <= 1'b1;
      apb_access(1'b0, reg_addr(SEL_GLOBAL, G_ID), 32'd0, v, err);
      if (v !== BOL_ID || err) $error("first access after the core reset read %08x", v);
      else $display("TB first access after the core reset read %08x", v);
      for (int c = 0; c < active_ch; c++) begin
        locked[c] = 0;
        l1_data_q[c].delete();
        l1_user_q[c].delete();
      end
      fw_bringup();
    end else begin
      $display("TB ADC reset of channel 0 asserted at cycle %0d", cycle);
      adc_rst_n[0] <= 1'b0;
      repeat (4000) @(posedge clk);
      @(posedge adc_clk[0]);
      adc_rst_n[0] <= 1'b1;
      @(posedge clk);
      apb_access(1'b0, reg_addr(0, C_ST_STATE), 32'd0, v, err);
      if (err) $error("first access after the ADC reset refused");
      else $display("TB first access after the ADC reset read state %08x", v);
    end
    resets_done++;
  endtask

  // run until every active channel has delivered enough whole frames
  task automatic fw_finish();
    bit done;
    done = 0;
    while (!done) begin
      repeat (4096) @(posedge clk);
      done = 1;
      for (int c = 0; c < active_ch; c++) begin
        if (stop_after_l1) begin
          if (!l1_decoded[c] || cycle < l1_cycle[c] + tail_cycles) done = 0;
        end else if (sb_cell[c].frames_seen.size() <= frames_needed) begin
          done = 0;
        end
      end
      if (reset_mode != 0 && resets_done == 0) done = 0;
    end
    tb_sched_events();
    report();
    $finish;
  endtask

  // ==========================================================================
  // Figures
  // ==========================================================================
  function automatic int tx_frame_at(int c, longint cyc);
    longint sample;
    int     f;
    sample = longint'(real'(cyc) * ELEM_RATE / 400.0e6);
    f = -1;
    foreach (tx[c].p1_starts[i]) if (tx[c].p1_starts[i] <= sample) f = i;
    return f;
  endfunction

  function automatic void report();
    int  errors;
    bit  ok;
    string names[8];
    names = '{"p1", "p2", "data", "fc", "dvbt", "cir", "6", "7"};
    errors = apb_errors;
    ok = 1;
    for (int c = 0; c < active_ch; c++) begin
      errors += sb_cell[c].errors + sb_l1[c].errors;
      for (int t = 1; t < 5; t++) begin
        if (sb_cell[c].symbols[t] > 0)
          $display("FIGURE %s ch%0d MER %s %0.2f dB over %0d symbols (cell port)", test_name, c,
                   names[t], sb_cell[c].mer_db(t), sb_cell[c].symbols[t]);
        if (sb_l1[c].symbols[t] > 0)
          $display("FIGURE %s ch%0d MER %s %0.2f dB over %0d symbols (L1 port)", test_name, c,
                   names[t], sb_l1[c].mer_db(t), sb_l1[c].symbols[t]);
      end
      $display("FIGURE %s ch%0d first P1 event at %0.3f ms, lock at %0.3f ms", test_name, c,
               first_p1_cycle[c] * 2.5e-6, lock_cycle[c] * 2.5e-6);
      $display("FIGURE %s ch%0d DUT P1 integer offset %0d, fractional offset %0.4f spacings (sent 0, %0.4f)",
               test_name, c, p1_int[c], p1_frac[c] / 32768.0,
               cfo_carriers * 1024.0 / cfg0.fft_size());
      if (sb_cell[c].first_tx_frame >= 0)
        $display("FIGURE %s ch%0d first data cell in frame %0d, %0d frames after the first P1 event",
                 test_name, c, sb_cell[c].first_tx_frame,
                 sb_cell[c].first_tx_frame - tx_frame_at(c, first_p1_cycle[c]));
      $display("FIGURE %s ch%0d symbols checked %0d on the cell port, %0d on the L1 port",
               test_name, c, sb_cell[c].symbols_checked, sb_l1[c].symbols_checked);
      $display("FIGURE %s ch%0d configuration bank switches %0d, acquisitions after a loss %0d",
               test_name, c, cfg_switches[c], losses[c]);
      $display("FIGURE %s ch%0d L1 decodes rejected as implausible %0d", test_name, c,
               l1_rejected[c]);
      if (stop_after_l1) begin
        if (!l1_decoded[c]) begin
          ok = 0;
          $display("TB ch%0d: L1 not decoded", c);
        end
        continue;
      end
      if (!locked[c]) begin
        ok = 0;
        $display("TB ch%0d: no lock", c);
      end
      if (sb_cell[c].frames_seen.size() <= frames_needed) begin
        ok = 0;
        $display("TB ch%0d: %0d frames delivered, %0d needed", c, sb_cell[c].frames_seen.size(),
                 frames_needed + 1);
      end
    end
    $display("FIGURE %s core cycles %0d (%0.3f ms)", test_name, cycle, cycle * 2.5e-6);
    for (int c = 0; c < active_ch; c++) begin
      $fclose(fd_adc[c]);
      $fclose(tx[c].fd_cells);
      $fclose(sb_cell[c].fd_dump);
      $fclose(sb_l1[c].fd_dump);
    end
    if (errors == 0 && ok) $display("TB CHECKS PASSED");
    else $display("TB CHECKS FAILED: %0d errors", errors);
  endfunction
