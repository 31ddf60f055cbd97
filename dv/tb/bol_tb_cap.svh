// ============================================================================
// bol_tb_cap.svh : capture readout and interrupt checks
// ============================================================================
// Included in the body of bol_tb ahead of the firmware stand-in.

  // ==========================================================================
  // Settings and records
  // ==========================================================================
  int          cap_cir;
  int          cap_cir_miso;
  int          cap_con;
  bit          irq_check;
  logic [31:0] fw_irq_enable;
  longint      irq_high_cycles;
  int          irq_seen    [NCH][32];
  int          cap_errors;
  int          cap_running;
  int          irq_running;

  localparam int CAP_WAIT_FRAMES = 6;

  // The capture threads share the bus with the channel threads, so every
  // access takes the bus lock as soon as one of them runs.
  initial begin
    cap_cir   = arg_int("cir_cap", 0);
    cap_cir_miso = arg_int("cir_miso", 0);
    cap_con   = arg_int("con_cap", 0);
    irq_check = arg_int("irq_check", 0) != 0;
    fw_irq_enable = (irq_check || cap_cir > 0 || cap_cir_miso > 0 || cap_con > 0) ?
                    32'h0007_FFFF : 32'h0000_FFFF;
    if (cap_cir > 0 || cap_cir_miso > 0 || cap_con > 0 || irq_check) apb_shared = 1;
  end

  always @(posedge clk) if (irq === 1'b1) irq_high_cycles <= irq_high_cycles + 1;

  // Line two cycles after every enabled event pulse of a channel. The check
  // stops before the stand-in clears the enables at the end.
  bit       irq_edge_check;
  bit [1:0] irq_due;
  int       irq_edges;

  initial irq_edge_check = arg_int("irq_edge", 0) != 0;

  always @(posedge clk) begin
    bit due;
    due = 1'b0;
    if (irq_edge_check && dut.rst_core_n === 1'b1)
      for (int c = 0; c < NCH; c++)
        for (int e = 0; e < EV_W; e++)
          if (dut.ch_ev[c*EV_W+e] === 1'b1 && fw_irq_enable[e]) due = 1'b1;
    irq_due <= {irq_due[0], due};
    if (irq_edge_check && irq_due[1]) begin
      irq_edges++;
      if (irq !== 1'b1)
        cap_fail($sformatf("irq low two cycles after an enabled event, at cycle %0d", cycle));
    end
  end

  function automatic void cap_fail(string text);
    cap_errors++;
    $error("fw capture: %s", text);
  endfunction

  // ==========================================================================
  // Interrupt line against the status read
  // ==========================================================================
  // Called by fw_poll after the status word was read and written back. The
  // line rises two cycles after a source, and the clear ends later than that,
  // so an enabled bit that was read must have seen the line high.
  function automatic void fw_irq_note(int c, logic [31:0] st, longint high_before);
    for (int b = 0; b < 19; b++) if (st[b]) irq_seen[c][b]++;
    if (irq_check && (st & fw_irq_enable) != 0 && irq_high_cycles == high_before)
      cap_fail($sformatf("ch%0d C_IRQST %08x read with enabled bits, irq never high", c, st));
  endfunction

  task automatic cap_wait_irq(int c, int bit_index, int count_before, output bit seen);
    longint limit;
    limit = cycle + longint'(CAP_WAIT_FRAMES) * frame_cycles(c);
    while (irq_seen[c][bit_index] == count_before && cycle < limit && cycle < max_cycles)
      repeat (1000) @(posedge clk);
    seen = irq_seen[c][bit_index] != count_before;
  endtask

  function automatic longint frame_cycles(int c);
    bol_tb_cfg cfg;
    cfg = tx[c].cfg;
    return longint'((2048.0 + (cfg.np2 + cfg.ldata) * (cfg.fft_size() + cfg.guard)) * 400.0e6 /
                    ELEM_RATE);
  endfunction

  task automatic cap_read(logic [23:0] addr, output logic [31:0] data, output bit err);
    apb_access(1'b0, addr, 32'd0, data, err);
  endtask

  // ==========================================================================
  // Impulse-response capture
  // ==========================================================================
  // One-shot captures of channel c, each read in full and written to
  // cir_ch<c>.txt, then a continuous capture read while it runs.
  task automatic fw_cir_capture(int c);
    logic [31:0] v;
    logic [31:0] stat;
    logic [31:0] stat_after;
    logic [31:0] tag;
    logic [31:0] woff;
    logic [31:0] words[];
    bit          err;
    bit          seen;
    int          count;
    int          fd;

    // refused before the first capture
    cap_read(tbl_addr(SEL_GLOBAL, TBL_CIR_CAP, 0), v, err);
    if (!err || v != 0) cap_fail($sformatf("CIR read before the first capture gave %08x", v));

    while (!(locked[c] && sb_cell[c].symbols_checked >= 2)) @(posedge clk);
    fd = $fopen($sformatf("%s/cir_ch%0d.txt", out_dir, c), "w");
    for (int n = 0; n < cap_cir; n++) begin
      wr(SEL_GLOBAL, G_CIR_CTRL, (c << CAP_CH_LSB) | (1 << CAP_ARM_LSB));
      rd(SEL_GLOBAL, G_CIR_CTRL, v);
      if (!v[CAP_ARM_LSB] || v[CAP_CH_LSB+:2] != c)
        cap_fail($sformatf("G_CIR_CTRL reads %08x after arming channel %0d", v, c));
      cap_wait_irq(c, 17, irq_seen[c][17], seen);
      rd(SEL_GLOBAL, G_CIR_STAT, stat);
      if (!seen) cap_fail($sformatf("no CIR done interrupt, G_CIR_STAT %08x", stat));
      count = stat[CAP_COUNT_LSB+:16];
      if (stat[CAP_DONE_LSB] !== 1'b1 || stat[CAP_ARMED_LSB] || stat[CAP_BUSY_LSB] ||
          stat[CAP_CUT_LSB] || stat[CAP_SEQ_LSB+:8] != n + 1 || count == 0)
        cap_fail($sformatf("G_CIR_STAT %08x after one-shot capture %0d", stat, n + 1));
      rd(SEL_GLOBAL, G_CIR_TAG, tag);
      rd(SEL_GLOBAL, G_CIR_WOFF, woff);
      words = new[count];
      foreach (words[k]) begin
        cap_read(tbl_addr(SEL_GLOBAL, TBL_CIR_CAP, k), words[k], err);
        if (err) cap_fail($sformatf("CIR word %0d of %0d refused", k, count));
      end
      if (count < (1 << (MAX_FFT_LOG2 - 1))) begin
        cap_read(tbl_addr(SEL_GLOBAL, TBL_CIR_CAP, count), v, err);
        if (!err || v != 0) cap_fail($sformatf("CIR read past the %0d words gave %08x", count, v));
      end
      $fwrite(fd, "C %0d %0d %0d %0d %0d %0d %0d %0d\n", n, tag[CAP_TAG_FRM_LSB+:8],
              sb_cell[c].tx_frame_of(tag[CAP_TAG_FRM_LSB+:8]), tag[CAP_TAG_SYM_LSB+:12],
              tag[CIR_TAG_LOG2_LSB+:4], $signed(tag[CIR_TAG_EXP_LSB+:8]), $signed(woff), count);
      foreach (words[k]) $fwrite(fd, "%0d %0d\n", $signed(words[k][15:0]), $signed(words[k][31:16]));
      $display("fw cir: capture %0d of ch%0d at cycle %0d, frame tag %0d symbol %0d, %0d taps, exponent %0d, window offset %0d",
               n + 1, c, cycle, tag[CAP_TAG_FRM_LSB+:8], tag[CAP_TAG_SYM_LSB+:12], count,
               $signed(tag[CIR_TAG_EXP_LSB+:8]), $signed(woff));
    end
    $fclose(fd);

    // continuous: a read while the capture runs is refused, and a status
    // read before and after the words shows them whole
    wr(SEL_GLOBAL, G_CIR_CTRL, (c << CAP_CH_LSB) | (1 << CAP_CONT_LSB) | (1 << CAP_ARM_LSB));
    stat = 0;
    while (!stat[CAP_BUSY_LSB] && cycle < max_cycles) rd(SEL_GLOBAL, G_CIR_STAT, stat);
    cap_read(tbl_addr(SEL_GLOBAL, TBL_CIR_CAP, 0), v, err);
    if (!err || v != 0) cap_fail($sformatf("CIR read while a capture runs gave %08x", v));
    if (stat[CAP_DONE_LSB]) cap_fail($sformatf("G_CIR_STAT %08x: DONE set while BUSY", stat));
    while (!stat[CAP_DONE_LSB] && cycle < max_cycles) rd(SEL_GLOBAL, G_CIR_STAT, stat);
    if (!stat[CAP_ARMED_LSB] || stat[CAP_SEQ_LSB+:8] != cap_cir + 1)
      cap_fail($sformatf("G_CIR_STAT %08x after the first continuous capture", stat));
    count = stat[CAP_COUNT_LSB+:16];
    for (int k = 0; k < count; k++) begin
      cap_read(tbl_addr(SEL_GLOBAL, TBL_CIR_CAP, k), v, err);
      if (err) cap_fail($sformatf("continuous CIR word %0d refused", k));
    end
    rd(SEL_GLOBAL, G_CIR_STAT, stat_after);
    $display("fw cir: continuous capture status %08x before the words, %08x after", stat,
             stat_after);
    if (!stat_after[CAP_OVW_LSB] && !stat_after[CAP_DONE_LSB])
      cap_fail($sformatf("G_CIR_STAT %08x after the words: neither DONE nor OVW", stat_after));
    if (!stat_after[CAP_OVW_LSB] && stat_after[CAP_SEQ_LSB+:8] != stat[CAP_SEQ_LSB+:8])
      cap_fail($sformatf("SEQ stepped from %08x to %08x without OVW", stat, stat_after));
    wr(SEL_GLOBAL, G_CIR_CTRL, c << CAP_CH_LSB);
    rd(SEL_GLOBAL, G_CIR_STAT, stat);
    if (stat[CAP_ARMED_LSB]) cap_fail($sformatf("G_CIR_STAT %08x after disarming", stat));
  endtask

  // ==========================================================================
  // Impulse-response capture across a MISO switch
  // ==========================================================================
  // Three one-shot captures of channel c: a SISO symbol before the MISO
  // frames, a MISO symbol, and a SISO symbol after them. Each is armed once
  // a data symbol of that mode leaves the output port, and the status is
  // polled until DONE or the done bit shows, so a capture that ends after
  // the even job of a pair is seen. Each capture goes to cir_ch<c>.txt with
  // G_CIR_EXP2 and the status at the first DONE and after the interrupt.
  task automatic fw_cir_miso_capture(int c);
    logic [31:0] v;
    logic [31:0] stat;
    logic [31:0] stat_first;
    logic [31:0] st;
    logic [31:0] tag;
    logic [31:0] woff;
    logic [31:0] exp2;
    logic [31:0] words[];
    bit          err;
    bit          exp2_err;
    bit          seen;
    int          irq_count;
    int          seq;
    int          count;
    int          fd;
    longint      limit;

    while (!(locked[c] && sb_cell[c].symbols_checked >= 2)) @(posedge clk);
    fd = $fopen($sformatf("%s/cir_ch%0d.txt", out_dir, c), "w");
    for (int n = 0; n < 3; n++) begin
      // mode of the data symbols on the port: SISO, MISO, SISO
      limit = cycle + longint'(CAP_WAIT_FRAMES) * frame_cycles(c);
      while (!(sb_cell[c].cur_stype == STYPE_DATA && sb_cell[c].cur_miso == (n == 1)) &&
             cycle < limit && cycle < max_cycles)
        repeat (100) @(posedge clk);
      if (cycle >= limit || cycle >= max_cycles) begin
        cap_fail($sformatf("no %s data symbol left the port for CIR capture %0d",
                           (n == 1) ? "MISO" : "SISO", n + 1));
        break;
      end

      // DONE of the last capture stays set until the next one starts, so
      // the end of this one is the step of SEQ
      irq_count = irq_seen[c][17];
      rd(SEL_GLOBAL, G_CIR_STAT, stat);
      seq = stat[CAP_SEQ_LSB+:8];
      wr(SEL_GLOBAL, G_CIR_CTRL, (c << CAP_CH_LSB) | (1 << CAP_ARM_LSB));
      limit = cycle + longint'(CAP_WAIT_FRAMES) * frame_cycles(c);
      st = 0;
      while (stat[CAP_SEQ_LSB+:8] == seq && !st[17] && irq_seen[c][17] == irq_count &&
             cycle < limit && cycle < max_cycles) begin
        rd(SEL_GLOBAL, G_CIR_STAT, stat);
        rd(c, C_IRQST, st);
      end
      rd(SEL_GLOBAL, G_CIR_STAT, stat_first);
      if (stat_first[CAP_SEQ_LSB+:8] != seq + 1 || !stat_first[CAP_DONE_LSB])
        cap_fail($sformatf("CIR capture %0d: G_CIR_STAT %08x at the done interrupt or SEQ step",
                           n + 1, stat_first));
      cap_wait_irq(c, 17, irq_count, seen);
      rd(SEL_GLOBAL, G_CIR_STAT, stat);
      if (!seen) cap_fail($sformatf("no CIR done interrupt, G_CIR_STAT %08x", stat));
      count = stat[CAP_COUNT_LSB+:16];
      if (stat[CAP_DONE_LSB] !== 1'b1 || stat[CAP_ARMED_LSB] || stat[CAP_BUSY_LSB] ||
          stat[CAP_CUT_LSB] || stat[CAP_SEQ_LSB+:8] != n + 1 || count == 0)
        cap_fail($sformatf("G_CIR_STAT %08x after one-shot capture %0d", stat, n + 1));
      rd(SEL_GLOBAL, G_CIR_TAG, tag);
      rd(SEL_GLOBAL, G_CIR_WOFF, woff);
      cap_read(reg_addr(SEL_GLOBAL, G_CIR_EXP2), exp2, exp2_err);
      if (exp2_err) cap_fail($sformatf("G_CIR_EXP2 read refused after CIR capture %0d", n + 1));
      words = new[count];
      foreach (words[k]) begin
        cap_read(tbl_addr(SEL_GLOBAL, TBL_CIR_CAP, k), words[k], err);
        if (err) cap_fail($sformatf("CIR word %0d of %0d refused", k, count));
      end
      $fwrite(fd, "C %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", n, tag[CAP_TAG_FRM_LSB+:8],
              sb_cell[c].tx_frame_of(tag[CAP_TAG_FRM_LSB+:8]), tag[CAP_TAG_SYM_LSB+:12],
              tag[CIR_TAG_LOG2_LSB+:4], $signed(tag[CIR_TAG_EXP_LSB+:8]), $signed(woff), count,
              exp2_err ? 9999 : int'($signed(exp2[7:0])), stat_first, stat);
      foreach (words[k]) $fwrite(fd, "%0d %0d\n", $signed(words[k][15:0]), $signed(words[k][31:16]));
      $display("fw cir: capture %0d of ch%0d at cycle %0d, frame tag %0d symbol %0d, %0d taps, exponent %0d, odd-class exponent %0d, status %08x at DONE, %08x after",
               n + 1, c, cycle, tag[CAP_TAG_FRM_LSB+:8], tag[CAP_TAG_SYM_LSB+:12], count,
               $signed(tag[CIR_TAG_EXP_LSB+:8]), $signed(exp2[7:0]), stat_first, stat);
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Constellation capture
  // ==========================================================================
  // Three one-shot captures of channel c: the next data symbol from carrier
  // 0, a chosen frame and symbol from carrier 100, and every carrier of P2
  // symbol 0 of the next frame. Each is written to con_ch<c>.txt.
  task automatic fw_con_capture(int c);
    logic [31:0] v;
    logic [31:0] stat;
    logic [31:0] tag;
    logic [31:0] ctrl;
    logic [31:0] words[];
    bit          err;
    bit          seen;
    int          count;
    int          fd;
    int          frame_tag;
    int          k0;

    cap_read(tbl_addr(SEL_GLOBAL, TBL_CON_CAP, 0), v, err);
    if (!err || v != 0) cap_fail($sformatf("constellation read before the first capture gave %08x", v));

    while (!(locked[c] && sb_cell[c].symbols_checked >= 2)) @(posedge clk);
    fd = $fopen($sformatf("%s/con_ch%0d.txt", out_dir, c), "w");
    frame_tag = 0;
    for (int n = 0; n < 3; n++) begin
      ctrl = (c << CAP_CH_LSB) | (1 << CAP_ARM_LSB);
      k0 = 0;
      case (n)
        0: ctrl |= STYPE_DATA << CON_TYPE_LSB;
        1: begin
          k0 = 100;
          ctrl |= (STYPE_DATA << CON_TYPE_LSB) | (1 << CON_MFRM_LSB) | (1 << CON_MSYM_LSB) |
                  (((frame_tag + 1) % 256) << CON_FRM_LSB) | ((fw_cfg[c].np2 + 3) << CON_SYM_LSB);
        end
        default: ctrl |= (STYPE_P2 << CON_TYPE_LSB) | (1 << CON_ALL_LSB) | (1 << CON_MSYM_LSB);
      endcase
      wr(SEL_GLOBAL, G_CON_K0, k0);
      wr(SEL_GLOBAL, G_CON_CTRL, ctrl);
      cap_wait_irq(c, 18, irq_seen[c][18], seen);
      rd(SEL_GLOBAL, G_CON_STAT, stat);
      if (!seen) cap_fail($sformatf("no constellation done interrupt, G_CON_STAT %08x", stat));
      count = stat[CAP_COUNT_LSB+:16];
      if (stat[CAP_DONE_LSB] !== 1'b1 || stat[CAP_ARMED_LSB] || stat[CAP_BUSY_LSB] ||
          stat[CAP_CUT_LSB] || stat[CAP_SEQ_LSB+:8] != n + 1 || count == 0)
        cap_fail($sformatf("G_CON_STAT %08x after capture %0d", stat, n + 1));
      rd(SEL_GLOBAL, G_CON_TAG, tag);
      if (n == 0) frame_tag = tag[CAP_TAG_FRM_LSB+:8];
      words = new[2 * count];
      foreach (words[k]) begin
        cap_read(tbl_addr(SEL_GLOBAL, TBL_CON_CAP, k), words[k], err);
        if (err) cap_fail($sformatf("constellation word %0d of %0d refused", k, 2 * count));
      end
      if (2 * count < (1 << (MAX_FFT_LOG2 - 1))) begin
        cap_read(tbl_addr(SEL_GLOBAL, TBL_CON_CAP, 2 * count), v, err);
        if (!err || v != 0)
          cap_fail($sformatf("constellation read past the %0d words gave %08x", 2 * count, v));
      end
      $fwrite(fd, "C %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", n, tag[CAP_TAG_FRM_LSB+:8],
              sb_cell[c].tx_frame_of(tag[CAP_TAG_FRM_LSB+:8]), tag[CAP_TAG_SYM_LSB+:12],
              tag[CON_TAG_STYPE_LSB+:3], k0, ctrl[CON_ALL_LSB], ctrl, count);
      for (int k = 0; k < count; k++)
        $fwrite(fd, "%0d %0d %0d %0d\n", $signed(words[2 * k][15:0]), $signed(words[2 * k][31:16]),
                words[2 * k + 1][31:16], words[2 * k + 1][15:0]);
      $display("fw con: capture %0d of ch%0d at cycle %0d, frame tag %0d symbol %0d type %0d, %0d cells from carrier %0d",
               n + 1, c, cycle, tag[CAP_TAG_FRM_LSB+:8], tag[CAP_TAG_SYM_LSB+:12],
               tag[CON_TAG_STYPE_LSB+:3], count, k0);
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Interrupt sources
  // ==========================================================================
  // After the captures, a P1 loss limit of one on channel 0 turns the next
  // blanked P1 into a loss of lock, and channel 1 runs without a signal
  // under a P1 search timeout of one unit. Before that, a sample period of
  // one core cycle in C_CPS gives every job of channel 0 a budget it cannot
  // meet, until the first late job.
  task automatic fw_irq_sources();
    bit seen;
    wait (cap_running == 0 || cycle >= max_cycles);
    if (arg_int("irq_deadline", 1) != 0) begin
      wr(0, C_CPS, 32'd256);
      cap_wait_irq(0, EV_DEADLINE, 0, seen);
      wr(0, C_CPS, int'(400.0e6 / ELEM_RATE * 256.0 + 0.5));
    end
    if (arg_int("irq_loss", 1) != 0) begin
      cap_wait_irq(0, EV_P1_BAD, 0, seen);
      wr(0, C_LOSS, 32'd1);
      cap_wait_irq(0, EV_LOSS, 0, seen);
    end
    if (NCH > 1 && active_ch == 1) begin
      fw_controls(1, tx[0].cfg);
      wr(1, C_TOUT, 32'd1);
      wr(1, C_CTRL, 32'd1);
      while (irq_seen[1][EV_TIMEOUT] == 0 && cycle < max_cycles) begin
        repeat (2000) @(posedge clk);
        fw_poll(1);
      end
      wr(1, C_CTRL, 32'd0);
    end
  endtask

  // The line follows the enables and the pending status, and every source
  // seen is listed.
  task automatic fw_irq_final();
    logic [31:0] st;
    logic [31:0] g;
    string       names[19];
    string       seen_text;
    string       unseen_text;
    if (!irq_check) return;
    if (irq_edge_check)
      $display("FIGURE %s interrupt line high two cycles after each of %0d enabled event cycles",
               test_name, irq_edges);
    irq_edge_check = 0;
    for (int c = 0; c < NCH; c++) wr(c, C_IRQEN, 32'd0);
    repeat (3) @(posedge clk);
    rd(SEL_GLOBAL, G_IRQ, g);
    if (g != 0 || irq !== 1'b0) cap_fail($sformatf("G_IRQ %08x, irq %b with every enable clear", g, irq));
    for (int c = 0; c < NCH; c++) begin
      rd(c, C_IRQST, st);
      wr(c, C_IRQEN, fw_irq_enable);
      repeat (3) @(posedge clk);
      rd(SEL_GLOBAL, G_IRQ, g);
      if (st != 0 && (!g[c] || irq !== 1'b1))
        cap_fail($sformatf("ch%0d C_IRQST %08x enabled, G_IRQ %08x, irq %b", c, st, g, irq));
      wr(c, C_IRQST, st);
      for (int b = 0; b < 19; b++) if (st[b]) irq_seen[c][b]++;
      wr(c, C_IRQEN, 32'd0);
    end
    names = '{"P1_FOUND", "P1_MISS", "GI_FOUND", "LOCK", "LOSS", "TIMEOUT", "FEF", "OVERRUN",
              "DEADLINE", "DISCONT", "FIFO_OVF", "P1_BAD", "CFG_LOAD", "CP_FOUND", "L1_READY",
              "SIG_LOSS", "TABLE_TIMEOUT", "CIR_DONE", "CON_DONE"};
    for (int c = 0; c < NCH; c++) begin
      seen_text = "";
      unseen_text = "";
      for (int b = 0; b < 19; b++) begin
        if (irq_seen[c][b] > 0) seen_text = {seen_text, " ", names[b]};
        else unseen_text = {unseen_text, " ", names[b]};
      end
      $display("FIGURE %s ch%0d interrupt sources seen and cleared:%s", test_name, c, seen_text);
      $display("FIGURE %s ch%0d interrupt sources not seen:%s", test_name, c, unseen_text);
    end
  endtask

  task automatic fw_capture_start();
    if (cap_cir > 0) begin
      cap_running++;
      fork
        begin
          fw_cir_capture(0);
          cap_running--;
        end
      join_none
    end
    if (cap_cir_miso > 0) begin
      cap_running++;
      fork
        begin
          fw_cir_miso_capture(0);
          cap_running--;
        end
      join_none
    end
    if (cap_con > 0) begin
      cap_running++;
      fork
        begin
          fw_con_capture(0);
          cap_running--;
        end
      join_none
    end
    if (irq_check) begin
      irq_running++;
      fork
        begin
          fw_irq_sources();
          irq_running--;
        end
      join_none
    end
  endtask
