// ============================================================================
// tb_cell.sv : cell mapper testbench
// ============================================================================
module tb_cell;

`include "bol_defs.vh"
`include "bol_regs.vh"

  localparam MAX_BEATS = 32768;
  localparam MAX_CELLS = 32768;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic [2*CFG_W-1:0] cfg_banks = '0;
  logic               ctl_restart = 0, ctl_out_en = 0;
  logic [1:0]         ctl_gen = 0;
  logic               gi_part_start = 0;
  logic [7:0]         gi_part_frm = 0;
  logic               tbl_req = 0, tbl_we = 0;
  logic [3:0]         tbl_id = 0;
  logic [14:0]        tbl_addr = 0;
  logic [31:0]        tbl_wdata = 0;
  wire                tbl_ack;
  wire  [31:0]        tbl_rdata;
  logic               eq_valid = 0;
  wire                eq_ready;
  logic [15:0]        eq_re = 0, eq_im = 0, eq_csi = 0, eq_k = 0;
  logic [2:0]         eq_cls = 0;
  logic               eq_first = 0, eq_last = 0;
  logic [JT_W-1:0]    eq_tag = '0;
  logic               eq_split = 1'b0;
  logic               eq_csi_invalid = 1'b0;
  wire                co_valid, co_last, co_l1;
  logic               co_ready = 0;
  wire  [47:0]        co_data;
  wire  [47:0]        co_user;
  wire                cell_frame_done, cell_frame_done_bank, cell_ev_discont, cell_part_drop;

  bol_cell dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_banks           (cfg_banks),
      .ctl_restart         (ctl_restart),
      .ctl_gen             (ctl_gen),
      .ctl_out_en          (ctl_out_en),
      .gi_part_start       (gi_part_start),
      .gi_part_frm         (gi_part_frm),
      .tbl_req             (tbl_req),
      .tbl_we              (tbl_we),
      .tbl_id              (tbl_id),
      .tbl_addr            (tbl_addr),
      .tbl_wdata           (tbl_wdata),
      .tbl_ack             (tbl_ack),
      .tbl_rdata           (tbl_rdata),
      .eq_valid            (eq_valid),
      .eq_ready            (eq_ready),
      .eq_re               (eq_re),
      .eq_im               (eq_im),
      .eq_csi              (eq_csi),
      .eq_cls              (eq_cls),
      .eq_k                (eq_k),
      .eq_first            (eq_first),
      .eq_last             (eq_last),
      .eq_tag              (eq_tag),
      .eq_split            (eq_split),
      .eq_csi_invalid      (eq_csi_invalid),
      .co_valid            (co_valid),
      .co_ready            (co_ready),
      .co_data             (co_data),
      .co_user             (co_user),
      .co_last             (co_last),
      .co_l1               (co_l1),
      .cell_frame_done     (cell_frame_done),
      .cell_frame_done_bank(cell_frame_done_bank),
      .cell_ev_discont     (cell_ev_discont),
      .cell_part_drop      (cell_part_drop)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int errors = 0;
  int cycle = 0;
  int watchdog = 400000;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%s", what);
    end
  endtask

  // ==========================================================================
  // Stimulus and expected files
  // ==========================================================================
  typedef struct {
    logic [15:0] k, re, im, csi;
    logic first, last, bank, disc, out_en, late_rise, pulse, restart;
    logic [2:0] cls, stype;
    logic [11:0] sym;
    logic [7:0] frm, pulse_frm;
  } beat_t;

  typedef struct {
    logic [47:0] data;
    logic [47:0] user;
    logic last;
  } cell_t;

  beat_t beats[$];
  cell_t expect_cell[$], expect_l1[$], got_cell[$], got_l1[$];
  logic [31:0] tbl_words[$];
  logic [31:0] list_addr[$], list_words[$];
  int expect_done[$], got_done[$];
  int expect_disc, got_disc;
  int expect_drop, got_drop;

  task automatic read_files(input string dir);
    int fd, n;
    logic [31:0] word;
    beat_t b;
    cell_t c;
    logic [47:0] data;
    logic [47:0] user;
    logic [31:0] k, first, last, cls, re, im, csi, sym, stype, frm, bank, disc, out_en, flag;
    logic [31:0] pulse, pulse_frm, restart;
    fd = $fopen({dir, "/tbl.hex"}, "r");
    if (fd == 0) $fatal(1, "missing %s/tbl.hex", dir);
    while ($fscanf(fd, "%h", word) == 1) tbl_words.push_back(word);
    $fclose(fd);
    fd = $fopen({dir, "/cpl.hex"}, "r");
    if (fd == 0) $fatal(1, "missing %s/cpl.hex", dir);
    while ($fscanf(fd, "%h %h", k, word) == 2) begin
      list_addr.push_back(k);
      list_words.push_back(word);
    end
    $fclose(fd);
    fd = $fopen({dir, "/cfg.hex"}, "r");
    for (int i = 0; i < 24; i++) begin
      n = $fscanf(fd, "%h", word);
      cfg_banks[i*32+:32] = word;
    end
    $fclose(fd);
    fd = $fopen({dir, "/beats.hex"}, "r");
    while ($fscanf(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", k, first, last, cls, re,
                   im, csi, sym, stype, frm, bank, disc, out_en, pulse, pulse_frm, restart) == 16)
    begin
      b.k = k;
      b.first = first;
      b.last = last;
      b.cls = cls;
      b.re = re;
      b.im = im;
      b.csi = csi;
      b.sym = sym;
      b.stype = stype;
      b.frm = frm;
      b.bank = bank;
      b.disc = disc;
      // 2 raises the enable only when the symbol reaches the classifier output
      b.out_en = |out_en[1:0];
      b.late_rise = out_en[1];
      b.pulse = pulse;
      b.pulse_frm = pulse_frm;
      b.restart = restart;
      beats.push_back(b);
    end
    $fclose(fd);
    fd = $fopen({dir, "/cell.hex"}, "r");
    while ($fscanf(fd, "%h %h %h", data, user, flag) == 3) begin
      c.data = data;
      c.user = user;
      c.last = flag;
      expect_cell.push_back(c);
    end
    $fclose(fd);
    fd = $fopen({dir, "/l1.hex"}, "r");
    while ($fscanf(fd, "%h %h %h", data, user, flag) == 3) begin
      c.data = data;
      c.user = user;
      c.last = flag;
      expect_l1.push_back(c);
    end
    $fclose(fd);
    fd = $fopen({dir, "/done.hex"}, "r");
    while ($fscanf(fd, "%h", word) == 1) expect_done.push_back(word);
    $fclose(fd);
    fd = $fopen({dir, "/disc.hex"}, "r");
    n = $fscanf(fd, "%h", expect_disc);
    $fclose(fd);
    fd = $fopen({dir, "/part.hex"}, "r");
    if (fd == 0) $fatal(1, "missing %s/part.hex", dir);
    n = $fscanf(fd, "%h", expect_drop);
    $fclose(fd);
    if (beats.size() == 0) $fatal(1, "no beats read from %s", dir);
  endtask

  // ==========================================================================
  // Table bus, as the register block drives it
  // ==========================================================================
  task automatic tbl_access(input bit we, input int addr, input logic [31:0] data,
                            output logic [31:0] rdata, input logic [3:0] id = TBL_CFLAG);
    int wait_cycles = 0;
    @(negedge clk);
    tbl_req   = 1'b1;
    tbl_we    = we;
    tbl_id    = id;
    tbl_addr  = addr[14:0];
    tbl_wdata = data;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > TBL_WAIT_MAX) $fatal(1, "table access not acknowledged");
    end while (!tbl_ack);
    rdata = tbl_rdata;
    @(negedge clk);
    tbl_req = 1'b0;
  endtask

  // ==========================================================================
  // Monitors, sampled at the falling edge
  // ==========================================================================
  int ready_percent = 70;
  bit monitor_on = 0;

  // demapper-port cells and discontinuity pulses of the cut-symbol section
  bit data_open = 0;
  int disc_any = 0;
  logic [47:0] catch_user[$];
  bit catch_on = 0;

  // enable raised in the cycle of a first carrier at the classifier output
  bit late_rise_armed = 0;
  int late_rises = 0;
  always @(negedge clk) begin
    if (late_rise_armed && dut.sym_start) begin
      ctl_out_en = 1'b1;
      late_rise_armed = 1'b0;
      late_rises++;
    end
  end

  // co_ready is set for the coming rising edge, and a beat is taken when
  // co_valid is high with it
  always @(negedge clk) begin
    co_ready = ($urandom_range(0, 99) < ready_percent);
    if (monitor_on) begin
      if (co_valid && co_ready) begin
        cell_t c;
        c.data = co_data;
        c.user = co_user;
        c.last = co_last;
        if (co_l1) got_l1.push_back(c);
        else got_cell.push_back(c);
      end
      if (cell_frame_done) got_done.push_back(cell_frame_done_bank);
      if (cell_ev_discont) got_disc++;
      if (cell_part_drop) got_drop++;
    end
    if (co_valid && co_ready && !co_l1) begin
      data_open = !co_last;
      if (catch_on && co_user[CIDX_W-1:0] == '0) catch_user.push_back(co_user);
    end
    if (cell_ev_discont) disc_any++;
  end

  logic [1:0] beat_gen = 2'd0;

  // Set from a core reset until the lists are written again. A continual
  // pilot then classifies as data, because the reserved-tone and TPS sets of
  // the table set hold no continual pilot.
  bit lists_empty = 1'b0;

  task automatic drive(input beat_t b);
    eq_k     = b.k;
    eq_first = b.first;
    eq_last  = b.last;
    eq_cls   = (lists_empty && b.cls == 3'd2) ? 3'd0 : b.cls;
    eq_re    = b.re;
    eq_im    = b.im;
    eq_csi   = b.csi;
    eq_split = (b.cls == 3'd0) && (b.k % 11 == 5);
    eq_csi_invalid = (b.k % 13 == 7);
    eq_tag   = '0;
    eq_tag[JT_SYM_LSB+:SYM_W]     = b.sym;
    eq_tag[JT_STYPE_LSB+:STYPE_W] = b.stype;
    eq_tag[JT_FRM_LSB+:FRM_W]     = b.frm;
    eq_tag[JT_BANK_LSB]           = b.bank;
    eq_tag[JT_DISC_LSB]           = b.disc;
    eq_tag[JT_CH_LSB+:CH_W]       = 2'd1;
    eq_tag[JT_WSTART_LSB+:SIDX_W] = $urandom();
    eq_tag[JT_GEN_LSB+:GEN_W]     = beat_gen;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  // symbol boundaries crossed with no idle cycle between the last and first beat
  int  back_to_back = 0;
  bit  last_fired_q = 1'b0;

  always @(posedge clk) begin
    if (eq_valid && eq_ready && eq_first && last_fired_q) back_to_back++;
    last_fired_q <= eq_valid && eq_ready && eq_last;
  end

  initial begin
    string dir;
    int seed, index, valid_percent, stall, pulsed, restarted, full_rate, restarts, ready_before;
    logic [31:0] rdata;
    bit fire;
    rst_n = 1'b0;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir= is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("full_rate=%d", full_rate)) full_rate = 0;
    void'($urandom(seed));
    read_files(dir);
    // about 2.3 cycles a beat at the average pacing, with a wide margin
    if (8 * beats.size() > watchdog - 200000) watchdog = 200000 + 8 * beats.size();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // carrier flags in and read back
    foreach (tbl_words[i]) tbl_access(1, i, tbl_words[i], rdata);
    for (int i = 0; i < 16; i++) begin
      automatic int w = $urandom_range(0, tbl_words.size() - 1);
      tbl_access(0, w, 0, rdata);
      check(rdata == tbl_words[w], $sformatf("flag word %0d read %08h", w, rdata));
    end

    // continual-pilot lists of both banks in and read back
    foreach (list_words[i]) tbl_access(1, list_addr[i], list_words[i], rdata, TBL_CPL);
    for (int i = 0; i < 16; i++) begin
      automatic int e = $urandom_range(0, list_words.size() - 1);
      tbl_access(0, list_addr[e], 0, rdata, TBL_CPL);
      check(rdata == {16'd0, list_words[e][15:0]},
            $sformatf("list word %0h read %08h", list_addr[e], rdata));
    end

    // traffic cut by a core reset, then the stream from the first cycle after it
    index = 0;
    fire = 0;
    for (int i = 0; i < 300; i++) begin
      if (fire) index++;
      drive(beats[index]);
      eq_valid = $urandom_range(0, 1);
      fire = eq_valid && eq_ready;
      @(negedge clk);
    end
    rst_n = 1'b0;
    @(negedge clk);
    check(!co_valid && !cell_frame_done, "outputs quiet in reset");
    rst_n = 1'b1;
    ctl_restart = 1'b0;
    // the lists read as empty until they are written again
    lists_empty = 1'b1;

    // Restart with a demapper-port symbol partly delivered. The estimator
    // flags no symbol here, so the flag on the first demapper-port symbol of
    // the new generation can come only from the restart, and the symbol after
    // it must carry none.
    ready_percent = 100;
    ctl_out_en = 1'b1;
    index = 0;
    fire = 0;
    for (int i = 0; i < 40000 && !data_open; i++) begin
      if (fire) index++;
      drive(beats[index]);
      eq_tag[JT_DISC_LSB] = 1'b0;
      eq_valid = 1'b1;
      fire = eq_valid && eq_ready;
      @(negedge clk);
      #0;
    end
    check(data_open, "no demapper-port symbol was partly delivered before the cut");
    eq_valid = 1'b0;
    ready_percent = 0;
    @(negedge clk);
    ctl_restart = 1'b1;
    ctl_gen = 2'd1;
    beat_gen = 2'd1;
    @(negedge clk);
    ctl_restart = 1'b0;
    check(!co_valid, "a cell of the old generation offered after the cut");
    if (fire) index++;
    while (index < beats.size() - 1 && !beats[index].first) index++;
    disc_any = 0;
    catch_on = 1;
    ready_percent = 100;
    fire = 0;
    for (int i = 0; i < 80000 && catch_user.size() < 2 && index < beats.size() - 1; i++) begin
      if (fire) index++;
      drive(beats[index]);
      eq_tag[JT_DISC_LSB] = 1'b0;
      eq_valid = 1'b1;
      fire = eq_valid && eq_ready;
      @(negedge clk);
    end
    eq_valid = 1'b0;
    repeat (50) @(negedge clk);
    catch_on = 0;
    check(catch_user.size() == 2, $sformatf("%0d demapper-port symbols after the cut, 2 needed",
                                            catch_user.size()));
    if (catch_user.size() == 2) begin
      check(catch_user[0][OU_DISC_LSB], "first demapper-port symbol after the cut not flagged");
      check(!catch_user[1][OU_DISC_LSB], "second demapper-port symbol after the cut flagged");
    end
    check(disc_any == 1, $sformatf("%0d discontinuity pulses after the cut, expected 1",
                                   disc_any));
    rst_n = 1'b0;
    ctl_gen = 2'd0;
    beat_gen = 2'd0;
    @(negedge clk);
    rst_n = 1'b1;

    // Traffic of generation 0 with the output held, cut by a restart in the
    // middle of a symbol. Nothing of it may leave, and its later beats must be
    // taken in every cycle they are offered although the FIFO is full.
    ready_percent = 0;
    ctl_out_en = 1'b1;
    index = 0;
    fire = 0;
    for (int i = 0; i < 400; i++) begin
      if (fire) index++;
      drive(beats[index]);
      eq_valid = 1'b1;
      fire = eq_valid && eq_ready;
      @(negedge clk);
    end
    check(co_valid && !eq_ready, "held output did not fill the FIFO before the restart");
    monitor_on = 1;
    ctl_restart = 1'b1;
    ctl_gen = 2'd1;
    if (fire) index++;
    for (int i = 0; i < 200; i++) begin
      drive(beats[index]);
      eq_valid = 1'b1;
      @(posedge clk);
      check(eq_ready, $sformatf("old beat %0d not taken %0d cycles after the restart", index, i));
      if (eq_ready) index++;
      @(negedge clk);
      ctl_restart = 1'b0;
    end
    eq_valid = 1'b0;
    ready_percent = 100;
    repeat (50) @(negedge clk);

    // lists written again, as firmware must after every reset
    foreach (list_words[i]) tbl_access(1, list_addr[i], list_words[i], rdata, TBL_CPL);
    lists_empty = 1'b0;
    check(!co_valid, "a cell of the old generation offered after the restart");
    ready_percent = 70;
    ctl_out_en = 1'b0;
    beat_gen = 2'd1;

    index = 0;
    valid_percent = 80;
    // at full rate every beat follows the one before, also across symbols
    if (full_rate != 0) begin
      valid_percent = 100;
      ready_percent = 100;
    end
    fire = 0;
    pulsed = -1;
    restarted = -1;
    restarts = 0;
    while (index < beats.size()) begin
      if (fire) index++;
      if (index >= beats.size()) break;
      // A restart between two symbols, once every cell before it has left,
      // so that the expected cells do not depend on the pacing.
      if (beats[index].restart && restarted != index) begin
        eq_valid = 1'b0;
        ready_before = ready_percent;
        ready_percent = 100;
        repeat (20) @(negedge clk);
        while (co_valid) @(negedge clk);
        ctl_restart = 1'b1;
        ctl_gen = ctl_gen + 2'd1;
        beat_gen = ctl_gen;
        @(negedge clk);
        ctl_restart = 1'b0;
        ready_percent = ready_before;
        restarted = index;
        restarts++;
      end
      drive(beats[index]);
      // the partial-frame pulse comes once, when its beat is first offered
      gi_part_start = beats[index].pulse && (pulsed != index);
      gi_part_frm   = beats[index].pulse_frm;
      if (gi_part_start) pulsed = index;
      if (beats[index].first && beats[index].late_rise && !ctl_out_en) late_rise_armed = 1'b1;
      else if (beats[index].first) ctl_out_en = beats[index].out_en;
      eq_valid = ($urandom_range(0, 99) < valid_percent);
      // change pacing now and then: long stalls of the output, bursts of input
      if ($urandom_range(0, 999) == 0 && full_rate == 0) begin
        ready_percent = $urandom_range(5, 100);
        valid_percent = $urandom_range(30, 100);
      end
      fire = eq_valid && eq_ready;
      @(negedge clk);
    end
    eq_valid = 1'b0;
    gi_part_start = 1'b0;
    ready_percent = 100;
    repeat (200) @(negedge clk);

    // compare
    check(got_cell.size() == expect_cell.size(),
          $sformatf("cells %0d, expected %0d", got_cell.size(), expect_cell.size()));
    check(got_l1.size() == expect_l1.size(),
          $sformatf("L1 cells %0d, expected %0d", got_l1.size(), expect_l1.size()));
    foreach (expect_cell[i])
      if (i < got_cell.size())
        check(got_cell[i] == expect_cell[i],
              $sformatf("cell %0d: %012h %010h %0d, expected %012h %010h %0d", i,
                        got_cell[i].data, got_cell[i].user, got_cell[i].last,
                        expect_cell[i].data, expect_cell[i].user, expect_cell[i].last));
    foreach (expect_l1[i])
      if (i < got_l1.size())
        check(got_l1[i] == expect_l1[i],
              $sformatf("L1 cell %0d: %012h %010h %0d, expected %012h %010h %0d", i,
                        got_l1[i].data, got_l1[i].user, got_l1[i].last,
                        expect_l1[i].data, expect_l1[i].user, expect_l1[i].last));
    // flags per symbol, so that a wrong flag is named by its tag
    foreach (expect_cell[i])
      if (i < got_cell.size() && expect_cell[i].user[CIDX_W-1:0] == '0 &&
          got_cell[i].user[OU_DISC_LSB] != expect_cell[i].user[OU_DISC_LSB])
        $display("demapper-port symbol f%0d s%0d: discontinuity flag %0d, expected %0d",
                 expect_cell[i].user[OU_FRM_LSB+:FRM_W], expect_cell[i].user[OU_SYM_LSB+:SYM_W],
                 got_cell[i].user[OU_DISC_LSB], expect_cell[i].user[OU_DISC_LSB]);
    foreach (expect_l1[i])
      if (i < got_l1.size() && expect_l1[i].user[CIDX_W-1:0] == '0 &&
          got_l1[i].user[OU_DISC_LSB] != expect_l1[i].user[OU_DISC_LSB])
        $display("L1-port symbol f%0d s%0d: discontinuity flag %0d, expected %0d",
                 expect_l1[i].user[OU_FRM_LSB+:FRM_W], expect_l1[i].user[OU_SYM_LSB+:SYM_W],
                 got_l1[i].user[OU_DISC_LSB], expect_l1[i].user[OU_DISC_LSB]);
    check(got_done == expect_done, $sformatf("frame done banks %p, expected %p", got_done,
                                             expect_done));
    check(got_disc == expect_disc, $sformatf("discontinuities %0d, expected %0d", got_disc,
                                             expect_disc));
    check(got_drop == expect_drop, $sformatf("partial-frame symbols dropped %0d, expected %0d",
                                             got_drop, expect_drop));
    if (full_rate != 0)
      check(back_to_back > 0, "no symbol followed the one before without an idle cycle");
    $display("FIGURE cell beats %0d, cells %0d, L1 cells %0d, frame ends %0d, dropped %0d, cycles %0d",
             beats.size(), got_cell.size(), got_l1.size(), got_done.size(), got_drop, cycle);
    $display("FIGURE cell back-to-back symbol boundaries %0d", back_to_back);
    $display("FIGURE cell enable rises at a first carrier %0d", late_rises);
    $display("FIGURE cell discontinuity pulses %0d, restarts in the stream %0d", got_disc,
             restarts);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
