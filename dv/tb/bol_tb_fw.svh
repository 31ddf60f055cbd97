// ============================================================================
// bol_tb_fw.svh : L1-decoder and firmware stand-in on APB
// ============================================================================
// Included in the body of bol_tb. Programs the block through the register
// names of bol_regs.vh in the order firmware uses.

  // ==========================================================================
  // Control register values
  // ==========================================================================
  localparam real HB_RATE = ADC_RATE / 2.0;
  localparam int  WINDOW_ADVANCE_DIV = 2;
  // centre-carrier correction on, average gain 2^-4
  localparam int  WINDOW_CENTRE_BITS = (1 << 16) | (4 << 20);

  // ==========================================================================
  // Stand-in settings and records
  // ==========================================================================
  int          fw_poll_gap;
  bit          fw_stopping;
  bit          fw_blind;
  bit          fw_skip_window;
  int          fw_np2;
  int          fw_p2dx;
  int          fw_fef_len;
  longint      loss_seen_cycle [NCH];
  longint      p1_return_cycle [NCH];
  int          p1_return_int   [NCH];
  int          p1_return_frac  [NCH];
  longint      relock_cycle    [NCH];
  logic [31:0] ev_counts       [NCH][8];
  bit          ev_counts_read  = 1'b0;
  logic [31:0] unit_status     [NCH][2 * ST_NUNIT];

  // FEF parts, blanked P1s and the port hold, set before the first sample
  initial begin
    int fef_interval;
    int blank;
    wait (models_ready);
    fw_poll_gap = arg_int("poll_gap", 2000);
    fw_blind = arg_int("fw_blind", 0);
    fw_skip_window = arg_int("fw_skip_window", 0);
    fw_fef_len = arg_int("fef_len", 0);
    fef_interval = arg_int("fef_int", 0);
    for (int c = 0; c < NCH; c++) begin
      tx[c].cfg.fefint = fef_interval;
      tx[c].cfg.feflen = fw_fef_len;
      if ($value$plusargs("blank_t2_p1=%d", blank)) tx[c].blank_t2_p1.push_back(blank);
      if ($value$plusargs("blank_fef_p1=%d", blank)) tx[c].blank_fef_p1.push_back(blank);
      if ($value$plusargs("blank_fef_p1_next=%d", blank)) tx[c].blank_fef_p1.push_back(blank);
      if ($value$plusargs("garble_t2_p1=%d", blank)) tx[c].garble_t2_p1.push_back(blank);
    end
    cfg0.fefint = fef_interval;
    cfg0.feflen = fw_fef_len;

    // P2 symbols a frame other than the testbench's usual count, which both
    // the transmitter and the stand-in's acquisition configuration use
    fw_np2 = arg_int("np2", 0);
    if (fw_np2 > 0) begin
      cfg0.np2 = fw_np2;
      for (int c = 0; c < NCH; c++) tx[c].cfg.np2 = fw_np2;
      $display("TB %0d P2 symbols a frame", fw_np2);
    end
    // A SISO P2 spacing set for the transmitter is also the one that the
    // stand-in's acquisition configuration uses, as firmware takes it from
    // S1 and S2 by the standard's rule.
    fw_p2dx = arg_int("p2dx", 0);
    if (fw_p2dx > 0) $display("TB SISO P2 pilots %0d carriers apart in acquisition", fw_p2dx);
    if (fef_interval > 0)
      $display("TB FEF part of %0d samples after every %0d frames", fw_fef_len, fef_interval);
  end

  // output ports held low over a set time
  initial begin
    real hold_at;
    wait (models_ready);
    hold_at = arg_real("hold_at_ms", -1.0);
    if (hold_at >= 0.0) begin
      wait (cycle >= longint'(hold_at * 400.0e3));
      $display("TB output ports held at cycle %0d", cycle);
      hold_ports = 1;
      wait (cycle >= longint'((hold_at + arg_real("hold_ms", 1.0)) * 400.0e3));
      hold_ports = 0;
      $display("TB output ports released at cycle %0d", cycle);
    end
  end

  // ==========================================================================
  // Unit status and estimates
  // ==========================================================================
  // Reads the unit status words and prints the estimates they hold: guard
  // and size found, window offset, P1 offsets, carrier and timing words in
  // use, and the residual drift and phase step of the tracking unit.
  task automatic fw_status(int c, string when);
    logic [63:0] gi;
    logic [63:0] trk;
    logic [63:0] p1;
    logic [63:0] rs;
    logic [47:0] p1sp;
    real         nomt;
    real         step;
    real         carriers;
    int          n;
    for (int w = 0; w < 2 * ST_NUNIT; w++) rd(c, C_ST_UNIT + 4 * w, unit_status[c][w]);
    gi = {unit_status[c][2 * ST_GI + 1], unit_status[c][2 * ST_GI]};
    trk = {unit_status[c][2 * ST_TRK + 1], unit_status[c][2 * ST_TRK]};
    p1 = {unit_status[c][2 * ST_P1 + 1], unit_status[c][2 * ST_P1]};
    rs = {unit_status[c][2 * ST_RSMP + 1], unit_status[c][2 * ST_RSMP]};
    n = 1 << gi[63:60];
    p1sp = word48(ELEM_RATE / 1024.0 / HB_RATE * 281474976710656.0);
    carriers = $signed(rs[31:0]) * 65536.0 / real'(p1sp) * n / 1024.0;
    nomt = HB_RATE / ELEM_RATE;
    step = real'(rs[63:32]) * 65536.0 / 17592186044416.0;
    $display("FIGURE %s ch%0d %s guard hypothesis %0d found %0d, FFT %0d, window offset %0d samples",
             test_name, c, when, gi[18:16], gi[19], n, $signed(gi[59:44]));
    $display("FIGURE %s ch%0d %s P1 S1 %0d S2 %0x int %0d frac %0.4f ok %0d",
             test_name, c, when, p1[2:0], p1[6:3], $signed(p1[15:8]), $signed(p1[31:16]) / 32768.0,
             p1[7]);
    $display("FIGURE %s ch%0d %s carrier word %0.4f carriers, timing step %0.2f ppm from nominal",
             test_name, c, when, carriers, (step / nomt - 1.0) * 1.0e6);
    $display("FIGURE %s ch%0d %s residual drift %0d, band-centre phase step %0.4f rad, rho %0.3f",
             test_name, c, when, $signed(trk[31:16]), $signed(trk[47:32]) * 2.0 * PI / 65536.0,
             trk[55:48] / 256.0);
  endtask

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
    logic [31:0] cp_range;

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

    // guard hypotheses and window advance for the size under test, or from
    // the P1 event when the stand-in does not know the size
    if (!fw_blind) fw_size_controls(c, cfg.log2n, cfg.guard);
    wr(c, C_GICFG, (arg_int("gi_filter", 3) << 16) | (arg_int("gi_thr", 1638) << 4) |
                   arg_int("gi_hyps", 7));

    // loops: FLL, sampling, CP distance 255, CP search range 8 in DVB-T and 1
    // in T2, where the check runs on P2 pilots that repeat every three or six
    // carriers
    cp_range = cfg.dvbt ? 8 : 1;
    wr(c, C_TRK0, (cp_range << 20) | (trk_sco_ki << 15) | (trk_sco_kp << 10) | (trk_fll_ki << 5) | trk_fll_kp);
    wr(c, C_TRK1, (32'd64 << 8) | 32'd255);
    wr(c, C_TOUT, 32'd0);
    begin
      logic [31:0] tout;
      rd(c, C_TOUT, tout);
      $display("FIGURE %s ch%0d timeouts P1 %0d lock %0d (65,536-cycle units, 0 is off)", test_name,
               c, tout[15:0], tout[31:16]);
    end
    wr(c, C_LOSS, arg_int("ctl_loss", 4));
    wr(c, C_MERCFG, arg_int("mercfg", 16));
    wr(c, C_EQCFG, 32'd8);
    wr(c, C_IRQEN, fw_irq_enable);
    if (cfg.dvbt) fw_dvbt_controls(c, cfg);
  endtask

  // seven T2 guards of one size, path midpoint half the guard into the window
  task automatic fw_size_controls(int c, int log2n, int guard);
    int n;
    n = 1 << log2n;
    // the guard sent as the only hypothesis
    if (arg_int("gi_own", 0) != 0) begin
      wr(c, C_GIHYP0, (log2n << 13) | guard);
      for (int h = 1; h < 8; h++) wr(c, C_GIHYP0 + 4 * h, 32'd0);
      wr(c, C_WIN, guard / WINDOW_ADVANCE_DIV | WINDOW_CENTRE_BITS);
      return;
    end
    wr(c, C_GIHYP0 + 0, (log2n << 13) | (n / 4));
    wr(c, C_GIHYP0 + 4, (log2n << 13) | (n * 19 / 128));
    wr(c, C_GIHYP0 + 8, (log2n << 13) | (n / 8));
    wr(c, C_GIHYP0 + 12, (log2n << 13) | (n * 19 / 256));
    wr(c, C_GIHYP0 + 16, (log2n << 13) | (n / 16));
    wr(c, C_GIHYP0 + 20, (log2n << 13) | (n / 32));
    wr(c, C_GIHYP0 + 24, (log2n << 13) | (n / 128));
    wr(c, C_GIHYP0 + 28, 32'd0);
    wr(c, C_WIN, guard / WINDOW_ADVANCE_DIV | WINDOW_CENTRE_BITS);
  endtask

  // ==========================================================================
  // Tables
  // ==========================================================================
  task automatic fw_tables(bol_tb_cfg cfg);
    for (int w = 0; w < 32; w++) wr_table(SEL_BCAST, TBL_P1_MAP, w, tables.p1_map[w]);
    for (int w = 0; w < 144; w++) wr_table(SEL_BCAST, TBL_S12, w, tables.s12[w]);
    for (int w = 0; w < 12; w++) wr_table(SEL_BCAST, TBL_P1_SCR, w, tables.p1_scr[w]);
    for (int w = 0; w < 128; w++) wr_table(SEL_BCAST, TBL_PN, w, tables.pn[w]);
    if (!fw_blind)
      for (int w = 0; w < tables.cflag_words; w++)
        wr_table(SEL_BCAST, TBL_CFLAG, w, tables.cflag[w]);
    for (int w = 0; w < 2048; w++) wr_table(SEL_BCAST, TBL_WIENER, w, tables.wiener[w]);
    fw_p2_bank();
    fw_miso_banks();
    for (int w = 0; w < 32; w++) wr_table(SEL_BCAST, TBL_CHFILT, w, tables.chfilt[w]);
  endtask

  // The image of the data spacing holds phases up to that spacing only, so a
  // SISO configuration whose P2 pilots lie further apart than its scattered
  // pilots takes its P2 bank from the image of the P2 spacing.
  task automatic fw_p2_bank();
    bol_tb_cfg    p2_cfg;
    bol_tb_tables p2_tables;
    int           bank;
    if (cfg0.miso || cfg0.dvbt || cfg0.p2dx == cfg0.dx) return;
    p2_cfg = cfg0.copy();
    p2_cfg.dx = cfg0.p2dx;
    p2_tables = tables_for(p2_cfg);
    bank = (cfg0.wbank + 1) % 8;
    for (int w = 0; w < 256; w++)
      wr_table(SEL_BCAST, TBL_WIENER, 256 * bank + w, p2_tables.wiener[256 * bank + w]);

    // P2 noise factor of the data bank, computed from the bank just written
    bank = cfg0.wbank;
    wr_table(SEL_BCAST, TBL_WIENER, 256 * bank + 1,
             {p2_tables.wiener[256 * bank + 1][31:16], tables.wiener[256 * bank + 1][15:0]});
    $display("TB P2 Wiener bank %0d from the image of spacing %0d", bank, cfg0.p2dx);
  endtask

  // A SISO start with a later MISO configuration keeps the SISO banks and
  // loads MISO coefficients into the two banks that the MISO configuration
  // selects (its data bank and the P2 bank after it). They take banks 1 and 2
  // of the MISO image, because the wider profiles of the higher banks alias
  // at the six-carrier spacing of each class.
  task automatic fw_miso_banks();
    bol_tb_tables miso_tables;
    int           bank;
    if (cfg0.miso || cfg1 == null || !cfg1.miso) return;
    miso_tables = tables_for(cfg1);
    for (int b = 0; b < 2; b++) begin
      bank = (cfg1.wbank + b) % 8;
      for (int w = 0; w < 256; w++)
        wr_table(SEL_BCAST, TBL_WIENER, 256 * bank + w, miso_tables.wiener[256 * (1 + b) + w]);
    end
  endtask

  // ==========================================================================
  // Frame configuration
  // ==========================================================================
  // The continual pilots of a configuration with data symbols go into the
  // list of the bank that its commit will load, which must be free first. A
  // T2 acquisition configuration needs no list, because its data-type
  // windows have no continual pilots.
  task automatic fw_write_list(int c, bol_tb_cfg cfg);
    logic [31:0]  st;
    longint       start;
    int           bank;
    int           pp;
    bol_tb_tables t;
    if (!cfg.dvbt && cfg.ldata == 0) return;
    start = cycle;
    forever begin
      rd(c, C_ST_STATE, st);
      bank = st[8] ? 0 : 1;
      if (!st[9 + bank] && !st[11]) break;
      if (cycle - start > 4000000) begin
        $error("fw ch%0d: no free bank for the continual-pilot list by cycle %0d", c, cycle);
        return;
      end
      repeat (64) @(posedge clk);
    end
    t  = tables_for(cfg);
    pp = bol_tb_tables::pattern(cfg.dx, cfg.dy, cfg.dvbt);
    foreach (t.cpl[pp][i]) wr_table(c, TBL_CPL, (bank << (MAX_FFT_LOG2 - 5)) + i, t.cpl[pp][i]);
    $display("fw ch%0d: continual pilots of pattern %0d (%0d) in bank %0d at cycle %0d", c, pp,
             t.cpl[pp].size() - 1, bank, cycle);
  endtask

  task automatic fw_write_cfg(int c, bol_tb_cfg cfg, int nregs);
    fw_write_list(c, cfg);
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
    a.np2   = (fw_np2 > 0) ? fw_np2 : bol_tb_tables::n_p2(a.log2n);
    a.p2dx  = (fw_p2dx > 0) ? fw_p2dx : ((a.log2n == 15) ? 3 : 6);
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

  // MISO acquisition from S1: P2 pilots three carriers apart, and the
  // narrowest MISO banks (P2 bank 1). The four taps of a sign class lose DC
  // gain in the wider banks (down to 0.86 in bank 4), so the SISO choice of
  // bank 4 for P2 does not carry over.
  function automatic void fw_acq_miso(bol_tb_cfg a);
    a.miso  = 1;
    a.p2dx  = 3;
    a.dx    = 3;
    a.wbank = arg_int("miso_acq_wbank", 0);
    a.cp2   = count_data(tables_for(a), a, STYPE_P2, 0);
  endfunction

  logic [31:0] ev_pending[NCH];
  // L1 cells of a P2 symbol 0, SISO and MISO, at the acquired size
  int          fw_l1_cells[NCH][2];

  // ==========================================================================
  // L1 from the first cells of P2 symbol 0
  // ==========================================================================
  // Takes the first complete run of L1 cells of a P2 symbol 0 (three or four
  // copies of every bit) from the cells gathered so far, adds the soft value
  // of each copy of a bit to llr[], and drops everything up to the run. The
  // soft value is the real part, clipped to L1_CLIP so that a cell in a deep
  // notch cannot outvote the others when its CSI is saturated, weighted by
  // the CSI of the cell, once the scrambling sign is removed.
  //
  // A cell flagged CSI-invalid (every P2 cell of a T2 acquisition) is
  // weighted by the inverse of the mean decision error of the cells within
  // L1_SPREAD of it, the noise of a BPSK cell after equalization. Equal
  // weights let two notch copies of a bit outvote two good ones on a 0 dB
  // echo.
  function automatic bit fw_take_l1(int c, ref real llr[L1_BITS]);
    bit [47:0] data;
    bit [47:0] user;
    real       re_part[L1_CELLS];
    real       im_part[L1_CELLS];
    real       weight[L1_CELLS];
    bit        own[L1_CELLS];
    real       value;
    real       distance;
    real       error_sum;
    int        error_count;
    int        got;
    int        cidx;
    int        start;
    int        i;
    int        want;
    got = 0;
    start = 0;
    want = L1_CELLS;
    for (i = 0; i < l1_data_q[c].size(); i++) begin
      data = l1_data_q[c][i];
      user = l1_user_q[c][i];
      cidx = user[OU_CIDX_LSB+:CIDX_W];
      want = fw_l1_cells[c][user[OU_MISO_LSB]];
      if (user[OU_STYPE_LSB+:STYPE_W] != STYPE_P2 || user[OU_SYM_LSB+:SYM_W] != 0 ||
          cidx >= want)
        continue;
      if (cidx != got) begin
        got = 0;
        if (cidx != 0) continue;
      end
      if (got == 0) start = i;
      re_part[cidx] = real'($signed(data[OUT_I_LSB+:16])) / 4096.0;
      im_part[cidx] = real'($signed(data[OUT_Q_LSB+:16])) / 4096.0;
      own[cidx] = user[OU_INVALID_LSB];
      weight[cidx] = csi_value(data[OUT_CSI_LSB+:16]);
      got++;
      if (got == want) break;
    end

    // keep a run that is still arriving, drop everything before it
    if (got == want) begin
      start = i + 1;
      for (int k = 0; k < want; k++) begin
        if (own[k]) begin
          error_sum = 0.0;
          error_count = 0;
          for (int j = k - L1_SPREAD; j <= k + L1_SPREAD; j++) begin
            if (j < 0 || j >= want) continue;
            distance = (re_part[j] < 0.0) ? re_part[j] + 1.0 : re_part[j] - 1.0;
            error_sum += distance * distance + im_part[j] * im_part[j];
            error_count++;
          end
          weight[k] = real'(error_count) / (error_sum + L1_ERROR_FLOOR * error_count);
        end
        value = re_part[k];
        if (l1_scramble(k)) value = -value;
        if (value > L1_CLIP) value = L1_CLIP;
        if (value < -L1_CLIP) value = -L1_CLIP;
        llr[l1_bit_of(k)] += value * weight[k];
      end
    end else if (got == 0) begin
      start = l1_data_q[c].size();
    end
    for (int k = 0; k < start; k++) begin
      void'(l1_data_q[c].pop_front());
      void'(l1_user_q[c].pop_front());
    end
    return got == want;
  endfunction

  // Soft values summed over the L1 of several frames, bit 1 where the sum is
  // negative. Gives up on a loss of lock.
  task automatic fw_read_l1_votes(int c, int votes, output bit [31:0] words[5], output bit ok);
    real llr[L1_BITS];
    int  v;
    int  epoch;
    llr = '{default: 0.0};
    v = 0;
    ok = 0;
    epoch = fw_epoch;
    while (v < votes) begin
      if (epoch != fw_epoch) return;
      if (fw_take_l1(c, llr)) begin
        v++;
      end else begin
        fw_poll(c);
        if (ev_pending[c][EV_LOSS] || ev_pending[c][EV_SIG_LOSS]) return;
        repeat (fw_poll_gap) @(posedge clk);
      end
    end
    for (int b = 0; b < L1_BITS; b++) words[b / 32][b % 32] = (llr[b] < 0.0);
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

  // Bits by which a decoded L1 differs from the nearest configuration sent
  function automatic int fw_l1_bit_errors(int c, bit [31:0] words[5]);
    bol_tb_cfg sent[3];
    int        best;
    int        count;
    sent = '{tx[c].cfg, tx[c].cfg_after, tx[c].cfg_back};
    best = L1_BITS;
    foreach (sent[k]) begin
      if (sent[k] == null) continue;
      count = 0;
      for (int w = 0; w < 5; w++) count += $countones(words[w] ^ sent[k].reg_word(w));
      if (count < best) best = count;
    end
    return best;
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
    full.feflen = fw_fef_len;
    derive_cells(full);
    return full;
  endfunction

  // ==========================================================================
  // Channel sequence
  // ==========================================================================

  task automatic fw_poll(int c);
    logic [31:0] st;
    longint      irq_before;
    irq_before = irq_high_cycles;
    rd(c, C_IRQST, st);
    if (st != 0) wr(c, C_IRQST, st);
    fw_irq_note(c, st, irq_before);
    if (st[EV_P1_FOUND] && first_p1_cycle[c] == 0) first_p1_cycle[c] = cycle;
    if (st[EV_P1_FOUND]) p1_found[c]++;
    if ((st[EV_LOSS] || st[EV_SIG_LOSS]) && loss_seen_cycle[c] == 0 && locked[c]) begin
      loss_seen_cycle[c] = cycle;
      sb_cell[c].loss_frame = tx_frame_at(c, cycle);
      sb_cell[c].loss_cycle = cycle;
      sb_l1[c].loss_frame = sb_cell[c].loss_frame;
      sb_l1[c].loss_cycle = cycle;
      $display("fw ch%0d: loss of lock seen at cycle %0d (%0.3f ms), sent frame %0d on air", c,
               cycle, cycle * 2.5e-6, sb_cell[c].loss_frame);
    end
    ev_pending[c] = ev_pending[c] | st;
  endtask

  task automatic fw_wait_event(int c, int ev, longint limit, output bit seen);
    longint      start;
    longint      next_report;
    int          epoch;
    logic [31:0] state;
    start = cycle;
    next_report = cycle + 4000000;
    epoch = fw_epoch;
    seen = 0;
    while (!seen && cycle - start < limit && epoch == fw_epoch) begin
      // a long wait prints the control state, bank and commit bits
      if (cycle >= next_report) begin
        rd(c, C_ST_STATE, state);
        $display("fw ch%0d: still waiting for event %0d at cycle %0d, C_ST_STATE %08x", c, ev,
                 cycle, state);
        next_report = cycle + 4000000;
      end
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
        repeat (fw_poll_gap) @(posedge clk);
      end
    end
  endtask

  // acquisition window after EV_P1_FOUND
  // Firmware that loads tables for the size waits for C_ST_STATE[13], and so
  // does the stand-in unless +fw_skip_window is given. It stops waiting when
  // the control unit has gone past its configuration wait, which a commit
  // outstanding before the P1 allows, and at a loss.
  localparam int FW_ST_WAIT_CFG = 5;
  localparam int FW_WINDOW_POLL = 64;

  task automatic fw_wait_acq_window(int c, output bit open);
    logic [31:0] st;
    longint      start;
    int          epoch;
    start = cycle;
    epoch = fw_epoch;
    open = 0;
    while (cycle - start < max_cycles && epoch == fw_epoch) begin
      rd(c, C_ST_STATE, st);
      if (st[13] || st[3:0] > FW_ST_WAIT_CFG) begin
        open = 1;
        return;
      end
      fw_poll(c);
      if (ev_pending[c][EV_LOSS] || ev_pending[c][EV_SIG_LOSS]) begin
        $display("fw ch%0d: loss at cycle %0d before the acquisition window, acquiring again", c,
                 cycle);
        losses[c]++;
        return;
      end
      repeat (FW_WINDOW_POLL) @(posedge clk);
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
    bol_tb_cfg   miso_acq;
    bol_tb_cfg   full;

    if (fw_dvbt[c]) begin
      fw_acquire_dvbt(c);
      return;
    end
    ev_pending[c] = 0;
    fw_wait_event(c, EV_P1_FOUND, max_cycles, seen);
    if (!seen) return;
    // firmware that commits on the event itself, without the window
    if (!fw_skip_window) begin
      fw_wait_acq_window(c, seen);
      if (!seen) return;
    end
    rd(c, C_ST_UNIT + 8 * ST_CTL, st);
    rd(c, C_ST_UNIT + 8 * ST_CTL + 4, st_hi);
    s2 = {st[13:11], 1'b0};
    p1_int[c] = $signed(st_hi[7:0]);
    p1_frac[c] = $signed(st_hi[23:8]);
    $display("fw ch%0d: P1 found at cycle %0d, S1 %0d S2 %0x int %0d frac %0.4f", c, cycle,
             st[10:8], s2, p1_int[c], p1_frac[c] / 32768.0);
    if (loss_seen_cycle[c] != 0 && p1_return_cycle[c] == 0) begin
      p1_return_cycle[c] = cycle;
      p1_return_int[c] = p1_int[c];
      p1_return_frac[c] = p1_frac[c];
    end
    if (s2[3:1] != bol_tb_tables::s2_for_log2(tx[c].cfg.log2n) >> 1)
      $error("fw ch%0d: S2 %0x read, %0x sent", c, s2, bol_tb_tables::s2_for_log2(tx[c].cfg.log2n));
    acq = fw_acq_cfg(s2);
    // The host's Wiener bank for the network is known before L1, so P2
    // symbols take the same bank in acquisition as after lock.
    acq.wbank = tx[c].cfg.wbank;
    miso_acq = acq.copy();
    fw_acq_miso(miso_acq);
    fw_l1_cells[c][0] = L1_BITS * l1_copies(acq.cp2);
    fw_l1_cells[c][1] = L1_BITS * l1_copies(miso_acq.cp2);
    if (st[10:8] == S1_MISO) acq = miso_acq;

    // Without knowledge of the size, the carrier flags and guard hypotheses
    // of the size in S2 are loaded now, before the acquisition configuration
    // is committed. The guard is taken as 1/8 until L1 gives it.
    if (fw_blind) begin
      tables.load(tables_dir, acq.log2n, 1'b0, cfg0.dx);
      for (int w = 0; w < tables.cflag_words; w++) wr_table(c, TBL_CFLAG, w, tables.cflag[w]);
      fw_size_controls(c, acq.log2n, acq.fft_size() / 8);
      $display("fw ch%0d: carrier flags of %0dK loaded at cycle %0d", c, acq.fft_size() / 1024,
               cycle);
    end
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
          (tx[c].cfg_after == null || l1_words[c][w] != tx[c].cfg_after.reg_word(w)) &&
          (tx[c].cfg_back == null || l1_words[c][w] != tx[c].cfg_back.reg_word(w)))
        $error("fw ch%0d: L1 word %0d decoded %08x, sent %08x", c, w, l1_words[c][w],
               tx[c].cfg.reg_word(w));
    if (fw_blind) wr(c, C_WIN, full.guard / WINDOW_ADVANCE_DIV | WINDOW_CENTRE_BITS);
    fw_write_cfg(c, full, CFG_NREG);
    l1_data_q[c].delete();
    l1_user_q[c].delete();

    fw_wait_event(c, EV_LOCK, max_cycles, seen);
    if (!seen) return;
    locked[c] = 1;
    if (lock_cycle[c] == 0) lock_cycle[c] = cycle;
    $display("fw ch%0d: lock at cycle %0d", c, cycle);
    if (loss_seen_cycle[c] != 0 && relock_cycle[c] == 0) relock_cycle[c] = cycle;
    fw_status(c, "at lock");

    // follow L1 frame by frame and commit a changed configuration
    forever begin
      bit [31:0] words[5];
      bit        changed;
      int        errors;
      fw_read_l1_votes(c, 1, words, ok);
      if (!ok && fw_stopping) return;
      if (!ok) begin
        $display("fw ch%0d: loss of lock at cycle %0d, acquiring again", c, cycle);
        losses[c]++;
        return;
      end
      // single-frame decode against what was sent
      errors = fw_l1_bit_errors(c, words);
      l1_frames[c]++;
      if (errors > 0) begin
        l1_wrong_frames[c]++;
        l1_wrong_bits[c] += errors;
        $display("fw ch%0d: L1 of one frame at cycle %0d has %0d wrong bits", c, cycle, errors);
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
      sb_cell[c].resync();
      sb_l1[c].resync();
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
    fw_capture_start();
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
    // Once data flows, or at a fixed time if it does not. Mode 3 resets the
    // core during the re-acquisition that follows a loss of lock, once its
    // first P1 has been found.
    if (reset_mode == 3) begin
      while (p1_return_cycle[0] == 0 && cycle < max_cycles) @(posedge clk);
      repeat (20000) @(posedge clk);
    end else begin
      while (sb_cell[0].symbols_checked < 4 && cycle < reset_latest) @(posedge clk);
      repeat (1000) @(posedge clk);
    end
    reset_cycle = cycle;
    if (reset_mode == 1 || reset_mode == 3) begin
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
        // a reset during re-acquisition starts it again from its own P1
        if (reset_mode == 3) p1_return_cycle[c] = 0;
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
        end else if (frames_done(c) <= frames_needed) begin
          done = 0;
        end
      end
      if (reset_mode != 0 && resets_done == 0) done = 0;
      if (cap_running > 0 || irq_running > 0 || probe_running > 0) done = 0;
    end
    // The channel threads are stopped first, because the APB master takes
    // one access at a time and their polls would interleave with the reads.
    fw_stopping = 1;
    fw_epoch++;
    repeat (fw_poll_gap + 1000) @(posedge clk);
    for (int c = 0; c < active_ch; c++) begin
      for (int w = 0; w < 8; w++) rd(c, C_ST_EVCNT + 4 * w, ev_counts[c][w]);
      fw_status(c, "at end");
      if (arg_int("mer_table", 0) != 0) fw_mer_table(c);
    end
    ev_counts_read = 1'b1;
    tb_sched_events();
    fw_irq_final();
    dvbt_report();
    vt_report();
    report();
    $finish;
  endtask

  // ==========================================================================
  // Per-carrier MER accumulators
  // ==========================================================================
  // Reads TBL_MER for every active carrier and writes it to mer_ch<c>.txt.
  // The table holds the last complete period. The period word is read before
  // and after the carriers, and the read is taken again when a swap fell in
  // between. A read at the end of a period (mer_complete) is followed by a
  // second one after the next counted symbol, written to mer_ch<c>_next.txt.
  task automatic fw_mer_table(int c);
    fw_mer_read(c, arg_int("mer_complete", 0) != 0, "");
    if (arg_int("mer_complete", 0) != 0) fw_mer_read(c, 1'b0, "_next");
  endtask

  task automatic fw_mer_read(int c, bit boundary, string suffix);
    logic [31:0] period_first;
    logic [31:0] period_last;
    logic [31:0] word_first;
    logic [31:0] word_last;
    logic [31:0] words[];
    bit          err;
    int          fd;
    int          symbols;
    int          mer_period_len;
    int          period_addr;
    longint      read_start;
    words = new[fw_cfg[c].ktot];
    mer_period_len = (arg_int("mercfg", 16) == 0) ? 1 : arg_int("mercfg", 16);
    period_addr = (1 << MAX_FFT_LOG2) - 1;
    read_start = 0;

    // The table is read right after a counted symbol has left the port, at
    // the end of a period (mer_complete) or inside one (mer_freeze), and the
    // counted symbols that have left are noted.
    symbols = 0;
    for (int attempt = 0; attempt < 3; attempt++) begin
      symbols = sb_cell[c].symbols[STYPE_DATA] + sb_cell[c].symbols[STYPE_FC];
      while ((sb_cell[c].symbols[STYPE_DATA] + sb_cell[c].symbols[STYPE_FC] == symbols ||
              (boundary &&
               (sb_cell[c].symbols[STYPE_DATA] + sb_cell[c].symbols[STYPE_FC]) %
               mer_period_len != 0) ||
              (arg_int("mer_freeze", 0) != 0 &&
               (sb_cell[c].symbols[STYPE_DATA] + sb_cell[c].symbols[STYPE_FC]) <
               mer_period_len)) && cycle < max_cycles)
        repeat (64) @(posedge clk);
      symbols = sb_cell[c].symbols[STYPE_DATA] + sb_cell[c].symbols[STYPE_FC];
      read_start = cycle;
      apb_access(1'b0, tbl_addr(c, TBL_MER, period_addr), 32'd0, period_first, err);
      if (err) begin
        apb_errors++;
        $error("APB read of the TBL_MER period word refused");
      end
      foreach (words[k]) begin
        apb_access(1'b0, tbl_addr(c, TBL_MER, k), 32'd0, words[k], err);
        if (err) begin
          apb_errors++;
          $error("APB read of TBL_MER word %0d refused", k);
        end
      end
      apb_access(1'b0, tbl_addr(c, TBL_MER, period_addr), 32'd0, period_last, err);
      if (sb_cell[c].symbols[STYPE_DATA] + sb_cell[c].symbols[STYPE_FC] != symbols) continue;
      if (period_first == period_last) break;
    end
    $display("fw ch%0d: MER table read in %0d cycles, period word %08h", c, cycle - read_start,
             period_last);
    fd = $fopen($sformatf("%s/mer_ch%0d%s.txt", out_dir, c, suffix), "w");
    $fwrite(fd, "P %0d %0d %0d %0d %0d\n", period_last[15:0], fw_cfg[c].ktot, symbols,
            boundary, period_last[31:16]);
    foreach (words[k]) $fwrite(fd, "%0d %0d\n", k, words[k]);
    $fclose(fd);
  endtask

  // whole frames delivered, after the return of the signal in a loss test
  function automatic int frames_done(int c);
    int count;
    if (chan[c].loss_start < 0) return sb_cell[c].frames_seen.size();
    if (relock_cycle[c] == 0) return 0;
    count = 0;
    foreach (sb_cell[c].frames_seen[i]) if (sb_cell[c].frames_seen[i] > sb_cell[c].loss_frame) count++;
    return count;
  endfunction

  // ==========================================================================
  // Figures
  // ==========================================================================
  function automatic int tx_frame_at(int c, longint cyc);
    longint sample;
    int     f;
    sample = chan[c].tx_index(longint'(real'(cyc) * ELEM_RATE / 400.0e6));
    f = -1;
    foreach (tx[c].p1_starts[i]) if (tx[c].p1_starts[i] <= sample) f = i;
    return f;
  endfunction

  function automatic void report();
    int  errors;
    bit  ok;
    string names[8];
    names = '{"p1", "p2", "data", "fc", "dvbt", "cir", "6", "7"};
    errors = apb_errors + cap_errors;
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
      $display("FIGURE %s ch%0d DUT P1 integer offset %0d, fractional offset %0.4f spacings (sent %0.4f in all)",
               test_name, c, p1_int[c], p1_frac[c] / 32768.0,
               ((chan[c].loss_start >= 0 && p1_return_cycle[c] != 0) ? chan[c].cfo_after_loss :
                                                                       cfo_carriers * ELEM_RATE / cfg0.fft_size())
               * 1024.0 / ELEM_RATE);
      if (gi_event_cycle[c] != 0)
        $display("FIGURE %s ch%0d first EV_GI_FOUND at %0.3f ms in sent frame %0d, first P1 event in sent frame %0d",
                 test_name, c, gi_event_cycle[c] * 2.5e-6, tx_frame_at(c, gi_event_cycle[c]),
                 tx_frame_at(c, first_p1_cycle[c]));
      else
        $display("FIGURE %s ch%0d no EV_GI_FOUND, first P1 event in sent frame %0d", test_name, c,
                 tx_frame_at(c, first_p1_cycle[c]));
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
      $display("FIGURE %s ch%0d L1 single-frame decodes after lock %0d, %0d with wrong bits, %0d wrong bits",
               test_name, c, l1_frames[c], l1_wrong_frames[c], l1_wrong_bits[c]);
      // The counters are read only at the normal end, never at the watchdog
      if (!ev_counts_read)
        $display("FIGURE %s ch%0d event counters not read, the run stopped at the watchdog",
                 test_name, c);
      else
        $display("FIGURE %s ch%0d events P1_FOUND %0d P1_MISS %0d LOSS %0d TIMEOUT %0d FEF %0d DISCONT %0d P1_BAD %0d SIG_LOSS %0d",
                 test_name, c, ev_counts[c][0][15:0], ev_counts[c][0][31:16],
                 ev_counts[c][2][15:0], ev_counts[c][2][31:16], ev_counts[c][3][15:0],
                 ev_counts[c][4][31:16], ev_counts[c][5][31:16], ev_counts[c][7][31:16]);
      $display("FIGURE %s ch%0d symbols sent under a signal loss %0d, frame rematches %0d, symbols left unmatched %0d",
               test_name, c, sb_cell[c].faded_symbols + sb_l1[c].faded_symbols,
               sb_cell[c].resyncs + sb_l1[c].resyncs, sb_cell[c].unmatched + sb_l1[c].unmatched);
      $display("FIGURE %s ch%0d symbols cut by a restart %0d on the cell port, %0d on the L1 port",
               test_name, c, sb_cell[c].cut_symbols, sb_l1[c].cut_symbols);
      $display("FIGURE %s ch%0d symbols erased %0d on the cell port, %0d on the L1 port",
               test_name, c, sb_cell[c].erased_symbols, sb_l1[c].erased_symbols);
      $display("FIGURE %s ch%0d full-scale CSI unmarked %0d cells in %0d symbols on the cell port, %0d cells in %0d symbols on the L1 port, marked invalid %0d",
               test_name, c, sb_cell[c].csi_full_unmarked, sb_cell[c].csi_full_symbols,
               sb_l1[c].csi_full_unmarked, sb_l1[c].csi_full_symbols,
               sb_cell[c].csi_full_marked + sb_l1[c].csi_full_marked);
      $display("FIGURE %s ch%0d window probe cells %0d in %0d symbols on the cell port, %0d in %0d symbols on the L1 port",
               test_name, c, sb_cell[c].probe_cells, sb_cell[c].probe_symbols,
               sb_l1[c].probe_cells, sb_l1[c].probe_symbols);
      $display("FIGURE %s ch%0d acquisition P2 symbols before EV_L1_READY that follow no sent symbol %0d",
               test_name, c, sb_l1[c].acq_unusable);
      if (sb_cell[c].csi_full_first != "")
        $display("FIGURE %s ch%0d first unmarked full-scale CSI on the cell port at %s", test_name,
                 c, sb_cell[c].csi_full_first);
      if (sb_l1[c].csi_full_first != "")
        $display("FIGURE %s ch%0d first unmarked full-scale CSI on the L1 port at %s", test_name,
                 c, sb_l1[c].csi_full_first);
      if (tx[c].fef_count > 0)
        $display("FIGURE %s ch%0d FEF parts sent %0d, frames sent %0d", test_name, c,
                 tx[c].fef_count, tx[c].frame);
      if (chan[c].loss_start >= 0) begin
        $display("FIGURE %s ch%0d signal lost at %0.3f ms, back at %0.3f ms, sent frame %0d",
                 test_name, c, chan[c].loss_start / ELEM_RATE * 1.0e3,
                 (chan[c].loss_start + chan[c].loss_len) / ELEM_RATE * 1.0e3,
                 tx_frame_at(c, longint'(chan[c].loss_start * 400.0e6 / ELEM_RATE)));
        $display("FIGURE %s ch%0d loss of lock seen at %0.3f ms, lost frames up to %0d",
                 test_name, c, loss_seen_cycle[c] * 2.5e-6, sb_cell[c].loss_frame);
        $display("FIGURE %s ch%0d first P1 after the loss at %0.3f ms in frame %0d, int %0d frac %0.4f",
                 test_name, c, p1_return_cycle[c] * 2.5e-6, tx_frame_at(c, p1_return_cycle[c]),
                 p1_return_int[c], p1_return_frac[c] / 32768.0);
        $display("FIGURE %s ch%0d lock again at %0.3f ms, first data frame after the loss %0d, %0d frames after that P1",
                 test_name, c, relock_cycle[c] * 2.5e-6, sb_cell[c].first_frame_after_loss,
                 sb_cell[c].first_frame_after_loss - tx_frame_at(c, p1_return_cycle[c]));
      end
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
    $display("FIGURE %s cover acquisition states and steps of ch0 %0.1f %%", test_name,
             acq_cover.get_coverage());
    for (int c = 0; c < active_ch; c++)
      $display("FIGURE %s ch%0d cover tag fields %0.1f %% on the cell port, %0.1f %% on the L1 port",
               test_name, c, sb_cell[c].tag_cover(), sb_l1[c].tag_cover());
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
