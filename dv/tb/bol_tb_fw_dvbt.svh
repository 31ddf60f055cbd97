// ============================================================================
// bol_tb_fw_dvbt.svh : firmware stand-in for DVB-T channels
// ============================================================================
// Included in the body of bol_tb after bol_tb_fw.svh.

  // ==========================================================================
  // Settings and records
  // ==========================================================================
  localparam int TPS_BITS        = 68;
  localparam int TPS_SYNC_BITS   = 16;
  localparam real CORE_HZ        = 400.0e6;

  // guard hypotheses in C_GIHYP order: 2K and 8K, guards 1/4 to 1/32
  int     dvbt_hyp_log2 [8] = '{11, 11, 11, 11, 13, 13, 13, 13};
  int     dvbt_hyp_div  [8] = '{4, 8, 16, 32, 4, 8, 16, 32};

  longint gi_found_cycle   [NCH];
  longint gi_return_cycle  [NCH];
  int     gi_found_log2    [NCH];
  int     gi_found_guard   [NCH];
  int     tps_log2         [NCH];
  int     tps_guard        [NCH];
  int     tps_constel      [NCH];
  int     tps_frame_number [NCH];
  int     tps_decodes      [NCH];
  int     tps_frame_tag    [NCH];
  real    tps_quality      [NCH];
  bit     tps_trace;
  // first alignment written this many positions late, then corrected once
  int     talign_wrong;
  bit     talign_fixed     [NCH];
  // a write that agrees with the alignment, made once after lock
  bit     talign_agree;
  bit     talign_agreed    [NCH];
  real    tps_value        [NCH][int];

  // ==========================================================================
  // Bring-up of a DVB-T channel
  // ==========================================================================
  // Frame pilot signs are cleared, because DVB-T pilots carry none, and a
  // DVB-T configuration is committed while the channel is stopped, so that
  // the acquisition starts with the guard search.
  task automatic fw_dvbt_controls(int c, bol_tb_cfg cfg);
    bol_tb_cfg start;
    fw_dvbt[c] = 1;

    // TPS symbols repeat from frame to frame, so the L1 port takes the frame
    // offset that the data cells of the cell port give
    sb_l1[c].partner = sb_cell[c];
    tps_trace = arg_int("tps_trace", 0);
    talign_wrong = arg_int("talign_wrong", 0);
    talign_agree = arg_int("talign_agree", 0) != 0;
    for (int h = 0; h < 8; h++)
      wr(c, C_GIHYP0 + 4 * h,
         (dvbt_hyp_log2[h] << 13) | ((1 << dvbt_hyp_log2[h]) / dvbt_hyp_div[h]));
    wr(c, C_GICFG, (32'd3 << 16) | (32'd1638 << 4) | 32'd8);
    for (int w = 0; w < 128; w++) wr_table(c, TBL_PN, w, 32'd0);
    start = vt_dvbt_cfg(c, fw_dvbt_cfg(11, 2048 / 4, 0, cfg.constel));
    fw_write_cfg(c, start, CFG_NREG);
  endtask

  function automatic bol_tb_cfg fw_dvbt_cfg(int log2n, int guard, int ldata, int constel);
    bol_tb_cfg a;
    a = new();
    a.dvbt    = 1;
    a.log2n   = log2n;
    a.ext     = 0;
    a.ktot    = bol_tb_tables::k_total(log2n, 0);
    a.guard   = guard;
    a.dx      = 3;
    a.dy      = 4;
    a.p2dx    = 6;
    a.np2     = 0;
    a.ldata   = ldata;
    a.fc      = 0;
    a.constel = constel;
    a.wbank   = cfg0.wbank;
    a.asp     = 21845;
    a.acp     = 21845;
    a.ap2     = 18245;
    a.afc     = 17271;
    a.seed    = 11'h7FF;
    a.feflen  = 0;
    a.cdata   = count_data(tables_for(a), a, STYPE_TDATA, 0);
    return a;
  endfunction

  // ==========================================================================
  // TPS symbols from the L1 port
  // ==========================================================================
  // Takes every whole DVB-T symbol at the head of the L1 queue of channel c.
  // The TPS state of a symbol is the sum of its TPS cells, each turned by the
  // reference bit of its carrier, over the cell count, and its quality the
  // magnitude of that sum over the sum of the cell magnitudes. A symbol whose
  // pilot pattern was wrong gives a quality near 1 / sqrt(cells), and one
  // of the right pattern near 1 at high SNR.
  task automatic fw_tps_take(int c, bol_tb_cfg acq, ref real quality[$]);
    byte       cls[];
    int        carriers[$];
    int        tag;
    int        count;
    real       sum;
    real       mag;
    bit [47:0] data;
    bit [47:0] user;
    real       re;
    real       im;
    real       first_re;
    real       first_im;
    bit        disc;
    int        frame_tag;
    bit        w_bits[];
    bit [10:0] state;
    bol_tb_tables t;
    t = tables_for(acq);

    // reference bits of the carriers
    w_bits = new[acq.ktot];
    state = acq.seed[10:0];
    foreach (w_bits[k]) begin
      w_bits[k] = state[10];
      state = {state[9:0], state[10] ^ state[1]};
    end
    forever begin
      if (l1_user_q[c].size() == 0) return;
      user = l1_user_q[c][0];
      tag = user[OU_SYM_LSB+:SYM_W];
      if (user[OU_STYPE_LSB+:STYPE_W] != STYPE_TDATA || user[OU_CIDX_LSB+:CIDX_W] != 0) begin
        void'(l1_data_q[c].pop_front());
        void'(l1_user_q[c].pop_front());
        continue;
      end
      disc = user[OU_DISC_LSB];
      frame_tag = user[OU_FRM_LSB+:FRM_W];
      carrier_classes(t, acq, STYPE_TDATA, tag, cls);
      carriers.delete();
      foreach (cls[k]) if (cls[k] == CLS_TPS) carriers.push_back(k);
      if (l1_user_q[c].size() < carriers.size()) return;

      // the whole symbol, or what came of it before the next one
      count = 0;
      sum = 0.0;
      mag = 0.0;
      while (count < carriers.size() && l1_user_q[c].size() != 0) begin
        user = l1_user_q[c][0];
        if (user[OU_SYM_LSB+:SYM_W] != tag || user[OU_CIDX_LSB+:CIDX_W] != count) break;
        data = l1_data_q[c].pop_front();
        void'(l1_user_q[c].pop_front());
        re = real'($signed(data[OUT_I_LSB+:16])) / 4096.0;
        im = real'($signed(data[OUT_Q_LSB+:16])) / 4096.0;
        sum += w_bits[carriers[count]] ? -re : re;
        if (count == 0) begin
          first_re = re;
          first_im = im;
        end
        mag += $sqrt(re * re + im * im);
        count++;
      end
      if (count != carriers.size() || count == 0) continue;

      // A pilot-phase correction flags the first symbol after it, and the
      // symbols before it were estimated with the pilots elsewhere.
      if (disc) tps_value[c].delete();
      tps_frame_tag[c] = frame_tag;
      tps_value[c][tag] = sum / count;
      quality.push_back((mag > 0.0) ? ((sum < 0.0) ? -sum : sum) / mag : 0.0);
      if (tps_trace && quality.size() % 8 == 1) fw_status(c, $sformatf("at TPS symbol %0d", tag));
      if (tps_trace)
        $display("fw ch%0d: TPS symbol %0d, %0d cells, state %0.3f, quality %0.3f, cell 0 %0.3f %0.3f",
                 c, tag, count, sum / count, quality[$], first_re, first_im);
    end
  endtask

  // Differential TPS bit carried by symbol tag, -1 when a symbol is missing
  function automatic int fw_tps_bit(int c, int tag);
    if (!tps_value[c].exists(tag) || !tps_value[c].exists(tag - 1)) return -1;
    return (tps_value[c][tag] * tps_value[c][tag - 1] < 0.0) ? 1 : 0;
  endfunction

  // Tag of the first symbol of a frame whose synchronization word and
  // fields are all in, -1 when there is none yet
  function automatic int fw_tps_search(int c, bol_tb_cfg acq);
    int  tags[$];
    int  b;
    int  inverted;
    bit  match;
    int  field;
    int  tag;
    if (tps_value[c].first(tag)) begin
      do tags.push_back(tag); while (tps_value[c].next(tag));
    end
    foreach (tags[i]) begin
      for (int parity = 0; parity < 2; parity++) begin
        match = 1;
        for (int s = 0; s < TPS_SYNC_BITS && match; s++) begin
          b = fw_tps_bit(c, tags[i] + 1 + s);
          if (b < 0 || b != (tables_for(acq).tps_sync[0][s] ^ parity)) match = 0;
        end
        for (int s = TPS_SYNC_BITS + 1; s < 40 && match; s++)
          if (fw_tps_bit(c, tags[i] + s) < 0) match = 0;
        if (!match) continue;
        field = fw_tps_field(c, tags[i], 23, 2);
        if (field % 2 != parity) continue;
        tps_frame_number[c] = field;
        tps_constel[c] = fw_tps_field(c, tags[i], 25, 2);
        case (fw_tps_field(c, tags[i], 36, 2))
          0:       inverted = 32;
          1:       inverted = 16;
          2:       inverted = 8;
          default: inverted = 4;
        endcase
        tps_log2[c] = fw_tps_field(c, tags[i], 38, 2) ? 13 : 11;
        tps_guard[c] = (1 << tps_log2[c]) / inverted;
        return tags[i];
      end
    end
    return -1;
  endfunction

  function automatic int fw_tps_field(int c, int tag0, int first, int width);
    int value;
    value = 0;
    for (int b = 0; b < width; b++) value = (value << 1) | fw_tps_bit(c, tag0 + first + b);
    return value;
  endfunction

  task automatic fw_read_gi(int c, output logic [63:0] gi);
    logic [31:0] lo;
    logic [31:0] hi;
    rd(c, C_ST_UNIT + 8 * ST_GI, lo);
    rd(c, C_ST_UNIT + 8 * ST_GI + 4, hi);
    gi = {hi, lo};
  endtask

  // ==========================================================================
  // Acquisition of a DVB-T channel
  // ==========================================================================
  task automatic fw_acquire_dvbt(int c);
    bit          seen;
    logic [31:0] st;
    logic [63:0] gi;
    bol_tb_cfg   acq;
    bol_tb_cfg   full;
    real         quality[$];
    real         mean;
    int          tag0;
    int          last;
    int          epoch;
    int          position;
    longint      start;

    ev_pending[c] = 0;
    sb_l1[c].wait_frame = 1;
    epoch = fw_epoch;

    // mode and guard from the guard-interval metric
    fw_wait_event(c, EV_GI_FOUND, max_cycles, seen);
    if (!seen) return;
    fw_read_gi(c, gi);
    gi_found_log2[c] = gi[63:60];
    gi_found_guard[c] = (1 << dvbt_hyp_log2[gi[18:16]]) / dvbt_hyp_div[gi[18:16]];
    if (gi_found_cycle[c] == 0) gi_found_cycle[c] = cycle;
    if (first_p1_cycle[c] == 0) first_p1_cycle[c] = cycle;
    if (loss_seen_cycle[c] != 0 && gi_return_cycle[c] == 0) gi_return_cycle[c] = cycle;
    $display("fw ch%0d: guard found at cycle %0d, hypothesis %0d, FFT %0d, guard %0d, q %0.3f", c,
             cycle, gi[18:16], 1 << gi[63:60], gi_found_guard[c], gi[11:0] / 4096.0);
    $display("FIGURE %s ch%0d DVB-T guard found at %0.3f ms: FFT %0d guard %0d", test_name, c,
             cycle * 2.5e-6, 1 << gi_found_log2[c], gi_found_guard[c]);

    // carrier flags of the size found, in the acquisition window
    start = cycle;
    forever begin
      rd(c, C_ST_STATE, st);
      if (st[13] || cycle - start > 4000000 || epoch != fw_epoch) break;
      repeat (200) @(posedge clk);
    end
    if (!st[13]) begin
      $display("fw ch%0d: acquisition table window not open at cycle %0d", c, cycle);
      return;
    end
    acq = vt_dvbt_cfg(c, fw_dvbt_cfg(gi_found_log2[c], gi_found_guard[c], 0, 0));
    for (int w = 0; w < tables_for(acq).cflag_words; w++)
      wr_table(c, TBL_CFLAG, w, tables_for(acq).cflag[w]);
    wr(c, C_WIN, gi_found_guard[c] / WINDOW_ADVANCE_DIV | WINDOW_CENTRE_BITS);
    fw_write_cfg(c, acq, CFG_NREG);
    fw_wait_event(c, EV_L1_READY, max_cycles, seen);
    if (!seen) return;
    if (tps_trace) fw_status(c, "at EV_L1_READY");

    // TPS frame synchronization and fields, from symbols after the last
    // pilot-phase correction
    tag0 = -1;
    quality.delete();
    while (tag0 < 0) begin
      if (epoch != fw_epoch) return;
      fw_poll(c);
      if (ev_pending[c][EV_LOSS] || ev_pending[c][EV_SIG_LOSS]) begin
        $display("fw ch%0d: loss at cycle %0d during the TPS search", c, cycle);
        losses[c]++;
        return;
      end
      repeat (fw_poll_gap) @(posedge clk);
      fw_tps_take(c, acq, quality);
      tag0 = fw_tps_search(c, acq);
    end
    mean = 0.0;
    foreach (quality[i]) mean += quality[i] / quality.size();
    tps_quality[c] = mean;
    tps_decodes[c]++;
    $display("fw ch%0d: TPS decoded at cycle %0d: frame %0d of the superframe starts at symbol %0d, FFT %0d guard %0d constellation %0d, mean quality %0.3f",
             c, cycle, tps_frame_number[c], tag0, 1 << tps_log2[c], tps_guard[c],
             tps_constel[c], mean);
    if (tps_log2[c] != tx[c].cfg.log2n || tps_guard[c] != tx[c].cfg.guard ||
        tps_constel[c] != tx[c].cfg.constel)
      $error("fw ch%0d: TPS gives FFT %0d guard %0d constellation %0d, sent %0d %0d %0d", c,
             1 << tps_log2[c], tps_guard[c], tps_constel[c], tx[c].cfg.fft_size(),
             tx[c].cfg.guard, tx[c].cfg.constel);
    full = fw_dvbt_cfg(tps_log2[c], tps_guard[c], 68, tps_constel[c]);
    fw_cfg[c] = full;

    // Frame alignment: the newest TPS symbol named by its tag and its
    // position in the frame, then the full configuration
    last = tag0;
    while (tps_value[c].exists(last + 1)) last++;
    position = ((last - tag0) + (talign_fixed[c] ? 0 : talign_wrong)) % TPS_BITS;
    wr(c, C_TALIGN, (position << 20) | (tps_frame_tag[c] << 12) | last);
    $display("fw ch%0d: alignment written at cycle %0d, symbol %0d of tag frame %0d at position %0d",
             c, cycle, last, tps_frame_tag[c], position);
    fw_write_cfg(c, full, CFG_NREG);

    fw_wait_event(c, EV_LOCK, max_cycles, seen);
    if (!seen) return;
    locked[c] = 1;
    sb_cell[c].rematch();
    sb_l1[c].rematch();
    sb_l1[c].wait_frame = 2;
    if (talign_wrong != 0 && !talign_fixed[c]) begin
      sb_cell[c].wait_frame = 1;
      sb_l1[c].wait_frame = 1;
    end
    if (lock_cycle[c] == 0) lock_cycle[c] = cycle;
    $display("fw ch%0d: lock at cycle %0d", c, cycle);
    if (loss_seen_cycle[c] != 0 && relock_cycle[c] == 0) relock_cycle[c] = cycle;
    fw_status(c, "at lock");
    fw_read_gi(c, gi);
    $display("fw ch%0d: alignment status at lock: aligned %0d, refused %0d, pilot phase %0d", c,
             gi[12], gi[13], gi[15:14]);
    if (gi[13]) $error("fw ch%0d: frame alignment write refused", c);
    if (talign_wrong != 0 && !talign_fixed[c]) fw_dvbt_realign(c);
    if (talign_agree && !talign_agreed[c]) fw_dvbt_agree(c);

    // stay locked stop_at a loss
    forever begin
      if (epoch != fw_epoch) return;
      fw_poll(c);
      l1_data_q[c].delete();
      l1_user_q[c].delete();
      if (ev_pending[c][EV_LOSS] || ev_pending[c][EV_SIG_LOSS]) begin
        if (fw_stopping) return;
        $display("fw ch%0d: loss of lock at cycle %0d, acquiring again", c, cycle);
        losses[c]++;
        locked[c] = 0;
        return;
      end
      repeat (fw_poll_gap) @(posedge clk);
    end
  endtask

  // ==========================================================================
  // Realignment while locked
  // ==========================================================================
  // The first alignment was written talign_wrong positions late, so the
  // locked frames are numbered wrongly and are not checked. Once a symbol
  // numbered vt_realign_lo to vt_realign_hi - 1 has left the cell port, and
  // vt_realign_delay cycles later, that symbol is named at its true
  // position, which disagrees with the running alignment. The scoreboards
  // then check the cut frame, the partial frame and the frames after it, and
  // this task checks the dropped-symbol count and EV_DISCONT.
  int     realign_dropped  [NCH];
  int     realign_discont  [NCH];
  int     realign_discont_cell [NCH];
  longint realign_cycle    [NCH];

  task automatic fw_read_drops(int c, output int drops);
    logic [31:0] word;
    rd(c, C_ST_UNIT + 8 * ST_CTL + 4, word);
    drops = word[31:24];
  endtask

  task automatic fw_read_discont(int c, output int count);
    logic [31:0] word;
    rd(c, C_ST_EVCNT + 4 * (EV_DISCONT / 2), word);
    count = word[31:16];
  endtask

  // one turn of the locked loop
  task automatic fw_dvbt_idle(int c);
    fw_poll(c);
    l1_data_q[c].delete();
    l1_user_q[c].delete();
    repeat (fw_poll_gap) @(posedge clk);
  endtask

  task automatic fw_dvbt_realign(int c);
    int     sym;
    int     frm;
    int     position;
    int     epoch;
    int     drops_before;
    int     drops_after;
    int     disc_before;
    int     disc_l1;
    int     disc_after;
    int     l1_flagged;
    int     dropped_want;
    int     last_true;
    bit     l1_first;
    epoch = fw_epoch;
    sb_cell[c].wait_frame = 1;
    sb_l1[c].wait_frame = 1;
    while (!(sb_cell[c].last_sym >= vt_realign_lo && sb_cell[c].last_sym < vt_realign_hi) &&
           cycle < max_cycles &&
           epoch == fw_epoch)
      @(posedge clk);
    sym = sb_cell[c].last_sym;
    frm = sb_cell[c].last_frm;
    position = (sym - talign_wrong % TPS_BITS + TPS_BITS) % TPS_BITS;
    fw_read_drops(c, drops_before);
    fw_read_discont(c, disc_before);
    repeat (vt_realign_delay) @(posedge clk);

    // both ports from the write on
    realign_start(sb_cell[c]);
    realign_start(sb_l1[c]);
    wr(c, C_TALIGN, (position << 20) | (frm << 12) | sym);
    talign_fixed[c] = 1;
    realign_cycle[c] = cycle;
    $display("fw ch%0d: realignment written at cycle %0d, symbol %0d of tag frame %0d at position %0d",
             c, cycle, sym, frm, position);

    // EV_DISCONT of the L1 port's first symbol after the cut is counted
    // apart, so that the cell port's flagged symbol must raise its own
    while (sb_l1[c].partial_state == 1 && cycle < max_cycles && epoch == fw_epoch)
      fw_dvbt_idle(c);
    repeat (2000) @(posedge clk);
    l1_first = sb_cell[c].partial_state == 1;
    fw_read_discont(c, disc_l1);
    l1_flagged = sb_l1[c].flagged_symbols;
    while (sb_cell[c].partial_state == 1 && cycle < max_cycles && epoch == fw_epoch)
      fw_dvbt_idle(c);
    repeat (2000) @(posedge clk);
    fw_read_discont(c, disc_after);
    fw_read_drops(c, drops_after);
    l1_flagged = sb_l1[c].flagged_symbols - l1_flagged;
    if (epoch != fw_epoch || sb_cell[c].partial_state != 0 || sb_l1[c].partial_state != 0) begin
      $error("fw ch%0d: realignment did not complete, cell-port state %0d, L1-port state %0d", c,
             sb_cell[c].partial_state, sb_l1[c].partial_state);
      return;
    end
    realign_dropped[c] = (drops_after - drops_before + 256) % 256;
    realign_discont[c] = (disc_after - disc_before + 65536) % 65536;
    realign_discont_cell[c] = l1_first ? (disc_after - disc_l1 + 65536) % 65536 : -1;

    // Both ports carry the same symbols of the cut frame, and the partial
    // frame takes the symbols from the next one to the end of the frame.
    last_true = ((sb_cell[c].old_last_sym - talign_wrong) % TPS_BITS + TPS_BITS) % TPS_BITS;
    if (sb_cell[c].old_symbols != sb_l1[c].old_symbols ||
        sb_cell[c].old_symbols != 0 && (sb_cell[c].old_last_frm != sb_l1[c].old_last_frm ||
                                         sb_cell[c].old_last_sym != sb_l1[c].old_last_sym))
      $error("fw ch%0d: the cut frame left %0d symbols to f%0d s%0d on the cell port and %0d to f%0d s%0d on the L1 port",
             c, sb_cell[c].old_symbols, sb_cell[c].old_last_frm, sb_cell[c].old_last_sym,
             sb_l1[c].old_symbols, sb_l1[c].old_last_frm, sb_l1[c].old_last_sym);
    if (sb_l1[c].partial_symbols != 0) begin
      if (sb_l1[c].part_first != (last_true + 1) % TPS_BITS)
        $error("fw ch%0d: the partial frame starts at position %0d, the cut frame's last symbol was at position %0d",
               c, sb_l1[c].part_first, last_true);
      if (sb_cell[c].flag_frm != (sb_l1[c].part_frm + 1) % 256)
        $error("fw ch%0d: the flagged cell-port symbol is tagged frame %0d after partial frame %0d",
               c, sb_cell[c].flag_frm, sb_l1[c].part_frm);
    end else if (last_true != TPS_BITS - 1) begin
      $error("fw ch%0d: no partial frame, but the cut frame's last symbol was at position %0d",
             c, last_true);
    end

    // dropped-symbol count and EV_DISCONT
    dropped_want = sb_l1[c].partial_symbols;
    if (drops_before + dropped_want > 255) dropped_want = 255 - drops_before;
    if (realign_dropped[c] != dropped_want)
      $error("fw ch%0d: dropped partial-frame symbols counted %0d (from %0d), %0d symbols dropped",
             c, realign_dropped[c], drops_before, sb_l1[c].partial_symbols);
    if (l1_first && realign_discont_cell[c] == 0)
      $error("fw ch%0d: the flagged cell-port symbol f%0d s%0d raised no EV_DISCONT", c,
             sb_cell[c].flag_frm, sb_cell[c].flag_sym);
    if (!l1_first && realign_discont[c] == 0)
      $error("fw ch%0d: no EV_DISCONT after the realignment", c);
    $display("fw ch%0d: realignment done: cut frame %0d symbols to f%0d s%0d (position %0d), partial frame f%0d of %0d symbols, flagged f%0d s%0d at cycle %0d, dropped count %0d to %0d, EV_DISCONT %0d (%0d after the L1 port's first, %0d L1 flagged symbols in between)",
             c, sb_cell[c].old_symbols, sb_cell[c].old_last_frm, sb_cell[c].old_last_sym,
             last_true, sb_l1[c].part_frm, sb_l1[c].partial_symbols, sb_cell[c].flag_frm,
             sb_cell[c].flag_sym, sb_cell[c].flag_cycle, drops_before, drops_after,
             realign_discont[c], realign_discont_cell[c], l1_flagged);
  endtask

  function automatic void realign_start(bol_tb_sb sb);
    sb.partial_state = 1;
    sb.old_shift = talign_wrong;
    sb.old_symbols = 0;
    sb.old_last_frm = sb.closed_frm;
    sb.old_last_sym = sb.closed_sym;
    sb.partial_symbols = 0;
    sb.partial_cells = 0;
    sb.flag_seen = 0;
    sb.wait_frame = 0;
    sb.offset_may_change = 1;
  endfunction

  // ==========================================================================
  // Agreeing write while locked
  // ==========================================================================
  // Names a symbol of the running frame at the position its tag already
  // gives. Nothing may be dropped: the scoreboards keep checking the order,
  // no symbol may carry the discontinuity flag, and the dropped-symbol count
  // and EV_DISCONT stay put over the next frame.
  task automatic fw_dvbt_agree(int c);
    int     sym;
    int     frm;
    int     epoch;
    int     drops_before;
    int     drops_after;
    int     disc_before;
    int     disc_after;
    int     checked;
    longint stop_at;
    epoch = fw_epoch;
    while (!(sb_cell[c].last_sym >= vt_realign_lo && sb_cell[c].last_sym < vt_realign_hi &&
             sb_cell[c].symbols_checked > 0) &&
           cycle < max_cycles && epoch == fw_epoch)
      @(posedge clk);
    sym = sb_cell[c].last_sym;
    frm = sb_cell[c].last_frm;
    fw_read_drops(c, drops_before);
    fw_read_discont(c, disc_before);
    repeat (vt_realign_delay) @(posedge clk);
    sb_cell[c].no_disc = 1;
    sb_cell[c].no_disc_from_frm = frm;
    sb_cell[c].no_disc_from_sym = sym;
    sb_l1[c].no_disc = 1;
    sb_l1[c].no_disc_from_frm = frm;
    sb_l1[c].no_disc_from_sym = sym;
    checked = sb_cell[c].symbols_checked;
    wr(c, C_TALIGN, (sym << 20) | (frm << 12) | sym);
    talign_agreed[c] = 1;
    realign_cycle[c] = cycle;
    $display("fw ch%0d: agreeing alignment written at cycle %0d, symbol %0d of tag frame %0d at position %0d",
             c, cycle, sym, frm, sym);

    // one frame and a little more
    stop_at = cycle + longint'(1.1 * TPS_BITS * (tx[c].cfg.fft_size() + tx[c].cfg.guard) *
                             CORE_HZ / ELEM_RATE);
    while (cycle < stop_at && cycle < max_cycles && epoch == fw_epoch) fw_dvbt_idle(c);
    fw_read_discont(c, disc_after);
    fw_read_drops(c, drops_after);
    checked = sb_cell[c].symbols_checked - checked;
    realign_dropped[c] = (drops_after - drops_before + 256) % 256;
    realign_discont[c] = (disc_after - disc_before + 65536) % 65536;
    if (epoch != fw_epoch) return;
    if (realign_dropped[c] != 0)
      $error("fw ch%0d: %0d partial-frame symbols counted after a write that agrees", c,
             realign_dropped[c]);
    if (realign_discont[c] != 0)
      $error("fw ch%0d: EV_DISCONT raised %0d times after a write that agrees", c,
             realign_discont[c]);
    if (checked < TPS_BITS)
      $error("fw ch%0d: %0d cell-port symbols checked in the frame after the agreeing write", c,
             checked);
    $display("fw ch%0d: agreeing write done: %0d cell-port symbols checked after it, dropped count %0d to %0d, EV_DISCONT %0d",
             c, checked, drops_before, drops_after, realign_discont[c]);
  endtask

  // ==========================================================================
  // Figures
  // ==========================================================================
  function automatic void dvbt_report();
    for (int c = 0; c < active_ch; c++) begin
      if (!fw_dvbt[c]) continue;
      $display("FIGURE %s ch%0d DVB-T sent FFT %0d guard %0d constellation %0d", test_name, c,
               tx[c].cfg.fft_size(), tx[c].cfg.guard, tx[c].cfg.constel);
      $display("FIGURE %s ch%0d DVB-T found FFT %0d guard %0d at %0.3f ms, TPS FFT %0d guard %0d constellation %0d, TPS quality %0.3f, %0d TPS decodes",
               test_name, c, 1 << gi_found_log2[c], gi_found_guard[c], gi_found_cycle[c] * 2.5e-6,
               1 << tps_log2[c], tps_guard[c], tps_constel[c], tps_quality[c], tps_decodes[c]);
      $display("FIGURE %s ch%0d DVB-T lock at %0.3f ms, TPS MER %0.2f dB over %0d symbols, data MER %0.2f dB over %0d symbols",
               test_name, c, lock_cycle[c] * 2.5e-6, sb_l1[c].mer_db(STYPE_TDATA),
               sb_l1[c].symbols[STYPE_TDATA], sb_cell[c].mer_db(STYPE_TDATA),
               sb_cell[c].symbols[STYPE_TDATA]);
      if (talign_wrong != 0)
        $display("FIGURE %s ch%0d DVB-T realignment: cut frame %0d symbols after the write, partial frame %0d symbols from position %0d, %0d partial-frame cells on the cell port, flagged symbol s%0d, dropped count %0d, EV_DISCONT %0d",
                 test_name, c, sb_cell[c].old_symbols, sb_l1[c].partial_symbols,
                 sb_l1[c].partial_symbols ? sb_l1[c].part_first : -1, sb_cell[c].partial_cells,
                 sb_cell[c].flag_seen ? sb_cell[c].flag_sym : -1, realign_dropped[c],
                 realign_discont[c]);
      if (talign_agree)
        $display("FIGURE %s ch%0d DVB-T agreeing write: dropped count %0d, EV_DISCONT %0d",
                 test_name, c, realign_dropped[c], realign_discont[c]);
      if (chan[c].loss_start >= 0)
        $display("FIGURE %s ch%0d DVB-T loss seen at %0.3f ms, guard found again at %0.3f ms, lock again at %0.3f ms, first data frame after the loss %0d",
                 test_name, c, loss_seen_cycle[c] * 2.5e-6, gi_return_cycle[c] * 2.5e-6,
                 relock_cycle[c] * 2.5e-6, sb_cell[c].first_frame_after_loss);
    end
  endfunction
