// ============================================================================
// bol_tb_topvera.svh : P1 decision probes at the ports
// ============================================================================
// Included in the body of bol_tb ahead of the firmware stand-in, which waits
// for probe_running to fall before it ends the run. A probe prints its
// verdict as PROBE lines, which the runner checks.

  // ==========================================================================
  // Settings and records
  // ==========================================================================
  localparam int  PROBE_P1_SEARCH     = 3;
  localparam real PROBE_CYCLES        = 400.0e6;
  // channel sample at the centre of the first resampler output
  localparam int  PROBE_LOOKAHEAD     = 64;
  // latest decision after its P1 start: detection, transform, decode and the
  // front end, with margin
  localparam int  PROBE_DECIDE_REACH  = 15000;
  localparam real PROBE_OFFSET_TOL    = 0.1;

  int          probe_running;
  bit          probe_watch;
  int          probe_early_lead;
  int          probe_decisions;
  int          probe_wrong_decodes;
  longint      probe_miss_cycles[$];
  logic [31:0] probe_p1_lo;
  logic [31:0] probe_p1_hi;

  initial begin
    int quiet_from;
    probe_early_lead = arg_int("early_p1", 0);
    quiet_from = arg_int("quiet_p1_from", -1);
    // the silent-slot check counts the misses that the watch records
    probe_watch = arg_int("p1_watch", 0) != 0 || quiet_from >= 0;
    if (probe_watch || probe_early_lead > 0) apb_shared = 1;
    wait (models_ready);
    for (int c = 0; c < NCH; c++) begin
      tx[c].quiet_t2_p1_from = quiet_from;
      tx[c].quiet_t2_p1_every = arg_int("quiet_p1_every", 2);
      tx[c].quiet_t2_p1_count = arg_int("quiet_p1_count", 4);
      tx[c].fef_s2 = arg_int("fef_s2", -1);
    end
    if (quiet_from >= 0)
      $display("TB T2 P1 sent as silence in %0d frames from frame %0d, every %0d frames",
               tx[0].quiet_t2_p1_count, quiet_from, tx[0].quiet_t2_p1_every);
    if (tx[0].fef_s2 >= 0) $display("TB FEF P1 sent with S2 %0d", tx[0].fef_s2);
    if (probe_early_lead > 0) begin
      probe_running++;
      fork
        begin
          probe_early_p1();
          probe_running--;
        end
      join_none
    end
    if (quiet_from >= 0) begin
      probe_running++;
      fork
        begin
          probe_quiet_p1();
          probe_running--;
        end
      join_none
    end
  end

  // ==========================================================================
  // Time base
  // ==========================================================================
  function automatic real probe_sample_at(longint cyc);
    return PROBE_LOOKAHEAD + real'(cyc) * ELEM_RATE / PROBE_CYCLES;
  endfunction

  function automatic longint probe_cycle_of(real sample);
    return longint'((sample - PROBE_LOOKAHEAD) * PROBE_CYCLES / ELEM_RATE);
  endfunction

  // Latest P1 sent on air at or before a sample, T2 or FEF, with its kind
  // and number; number -1 when none lies within PROBE_DECIDE_REACH.
  task automatic probe_slot(real sample, output int kind, output int number,
                            output longint start);
    kind = 0;
    number = -1;
    start = -1;
    foreach (tx[0].p1_starts[i])
      if (tx[0].p1_starts[i] <= sample && tx[0].p1_starts[i] > start) begin
        kind = 0;
        number = i;
        start = tx[0].p1_starts[i];
      end
    foreach (tx[0].fef_starts[i])
      if (tx[0].fef_starts[i] <= sample && tx[0].fef_starts[i] > start) begin
        kind = 1;
        number = i;
        start = tx[0].fef_starts[i];
      end
    if (start < 0 || sample - start > PROBE_DECIDE_REACH) number = -1;
  endtask

  // ==========================================================================
  // P1 decisions
  // ==========================================================================
  // Every EV_P1_FOUND and EV_P1_BAD of channel 0 is answered by a read of
  // the P1 unit's status word. A good decode must carry the S1, S2 and offset
  // of the P1 sent in its slot.
  task automatic probe_read_p1();
    rd(0, C_ST_UNIT + 8 * ST_P1, probe_p1_lo);
    rd(0, C_ST_UNIT + 8 * ST_P1 + 4, probe_p1_hi);
  endtask

  function automatic real probe_offset_sent();
    return cfo_carriers * 1024.0 / real'(tx[0].cfg.fft_size());
  endfunction

  task automatic probe_decision(longint at, bit good);
    int     kind;
    int     number;
    longint start;
    int     s1;
    int     s2;
    int     s1_sent;
    int     s2_sent;
    real    total;
    string  slot;
    probe_read_p1();
    probe_slot(probe_sample_at(at), kind, number, start);
    s1 = probe_p1_lo[2:0];
    s2 = probe_p1_lo[6:3];
    total = $signed(probe_p1_lo[15:8]) + $signed(probe_p1_lo[31:16]) / 32768.0;
    if (number < 0) slot = "no P1 sent within reach";
    else if (kind == 1) slot = $sformatf("FEF P1 %0d, %0.0f samples before", number,
                                         probe_sample_at(at) - start);
    else if (tx[0].quiet_p1(number)) slot = $sformatf("silent slot of frame %0d, %0.0f samples before",
                                                      number, probe_sample_at(at) - start);
    else slot = $sformatf("T2 P1 of frame %0d, %0.0f samples before", number,
                          probe_sample_at(at) - start);
    probe_decisions++;
    $display("FIGURE %s P1 decision %0d at %0.3f ms %s ok %0d S1 %0d S2 %0d int %0d frac %0.4f = %0.4f spacings, peak mu %0d; %s",
             test_name, probe_decisions, at * 2.5e-6, good ? "EV_P1_FOUND" : "EV_P1_BAD",
             probe_p1_lo[7], s1, s2, $signed(probe_p1_lo[15:8]),
             $signed(probe_p1_lo[31:16]) / 32768.0, total, probe_p1_hi[15:0], slot);
    if (!good || !probe_p1_lo[7]) return;
    s1_sent = (kind == 1) ? S1_FEF : (tx[0].cfg.miso ? S1_MISO : tx[0].cfg.s1);
    s2_sent = (kind == 1 && tx[0].fef_s2 >= 0) ? tx[0].fef_s2 :
              bol_tb_tables::s2_for_log2(tx[0].cfg.log2n);
    if (number < 0 || (kind == 0 && tx[0].quiet_p1(number))) begin
      probe_wrong_decodes++;
      $display("PROBE FAIL p1 decision %0d at %0.3f ms decoded good (S1 %0d S2 %0d) where no P1 was sent",
               probe_decisions, at * 2.5e-6, s1, s2);
    end else if (s1 != s1_sent || s2[3:1] != s2_sent[3:1]) begin
      probe_wrong_decodes++;
      $display("PROBE FAIL p1 decision %0d at %0.3f ms decoded good with S1 %0d S2 %0d, sent S1 %0d S2 %0d",
               probe_decisions, at * 2.5e-6, s1, s2, s1_sent, s2_sent);
    end
  endtask

  initial begin
    int found;
    int bad;
    int miss;
    wait (models_ready);
    if (probe_watch) begin
      found = 0;
      bad = 0;
      miss = 0;
      forever begin
        @(posedge clk);
        if (ev_count[0][EV_P1_MISS] != miss) begin
          miss = ev_count[0][EV_P1_MISS];
          probe_miss_cycles.push_back(cycle);
        end
        if (ev_count[0][EV_P1_FOUND] != found) begin
          found = ev_count[0][EV_P1_FOUND];
          probe_decision(cycle, 1'b1);
        end else if (ev_count[0][EV_P1_BAD] != bad) begin
          bad = ev_count[0][EV_P1_BAD];
          probe_decision(cycle, 1'b0);
        end
      end
    end
  end

  // ==========================================================================
  // P1 early in the search
  // ==========================================================================
  // Restarts the locked channel so that P1_SEARCH begins probe_early_lead
  // samples (on air) ahead of a P1. A first restart leaves lock, a second one
  // from P1_SEARCH measures the settle time of RESTART and AGC, and the third
  // is placed with it. The first decision after that entry must be a failed
  // decode or carry the offset sent.
  task automatic probe_restart(output longint written, output longint entered);
    logic [31:0] st;
    written = cycle;
    wr(0, C_CTRL, 32'd3);
    entered = -1;
    repeat (200) @(posedge clk);
    while (cycle - written < 4000000) begin
      rd(0, C_ST_STATE, st);
      if (st[3:0] == PROBE_P1_SEARCH) begin
        entered = cycle;
        return;
      end
    end
  endtask

  task automatic probe_early_p1();
    longint written;
    longint entered;
    longint settle;
    longint period;
    longint target;
    longint when;
    real    lead;
    real    total;
    int     decisions;
    bit     placed;
    // after the frames that the run needs, so that it ends with the probe
    while (!(locked[0] && sb_cell[0].frames_seen.size() > frames_needed &&
             tx[0].p1_starts.size() >= 2))
      @(posedge clk);
    probe_restart(written, entered);
    if (entered < 0) begin
      $display("PROBE FAIL early_p1: no P1_SEARCH within 4,000,000 cycles of the restart at lock");
      return;
    end
    $display("FIGURE %s restart at lock at cycle %0d, P1_SEARCH after %0d cycles", test_name,
             written, entered - written);
    probe_restart(written, entered);
    if (entered < 0) begin
      $display("PROBE FAIL early_p1: no P1_SEARCH after the restart from P1_SEARCH");
      return;
    end
    settle = entered - written;
    $display("FIGURE %s restart from P1_SEARCH, settle time %0d cycles", test_name, settle);

    placed = 0;
    lead = 0.0;
    for (int attempt = 0; attempt < 4 && !placed; attempt++) begin
      period = tx[0].p1_starts[tx[0].p1_starts.size() - 1] - tx[0].p1_starts[tx[0].p1_starts.size() - 2];
      target = tx[0].p1_starts[tx[0].p1_starts.size() - 1];
      while (probe_cycle_of(target - probe_early_lead) - settle < cycle + 20000) target += period;
      when = probe_cycle_of(target - probe_early_lead) - settle;
      while (cycle < when) @(posedge clk);
      probe_restart(written, entered);
      if (entered < 0) break;
      decisions = ev_count[0][EV_P1_FOUND] + ev_count[0][EV_P1_BAD];
      lead = target - probe_sample_at(entered);
      $display("FIGURE %s restart at cycle %0d, P1_SEARCH at cycle %0d, %0.1f samples on air before the P1 at sample %0d",
               test_name, written, entered, lead, target);
      placed = (lead > probe_early_lead - 40.0) && (lead < probe_early_lead + 40.0);
    end
    if (!placed) begin
      $display("PROBE FAIL early_p1: P1_SEARCH could not be placed %0d samples ahead of a P1",
               probe_early_lead);
      return;
    end

    // first decision after the entry
    while (ev_count[0][EV_P1_FOUND] + ev_count[0][EV_P1_BAD] == decisions &&
           cycle < entered + 4000000)
      @(posedge clk);
    if (ev_count[0][EV_P1_FOUND] + ev_count[0][EV_P1_BAD] == decisions) begin
      $display("PROBE FAIL early_p1: no P1 decision within 4,000,000 cycles of P1_SEARCH");
      return;
    end
    repeat (400) @(posedge clk);
    probe_read_p1();
    $display("FIGURE %s early P1 first decision: ok %0d S1 %0d S2 %0d int %0d frac %0.4f (%0d), peak mu %0d, sent %0.4f spacings",
             test_name, probe_p1_lo[7], probe_p1_lo[2:0], probe_p1_lo[6:3],
             $signed(probe_p1_lo[15:8]), $signed(probe_p1_lo[31:16]) / 32768.0,
             $signed(probe_p1_lo[31:16]), probe_p1_hi[15:0], probe_offset_sent());
    // The derotator is at zero from the restart, so a good decode carries
    // the whole offset sent.
    total = $signed(probe_p1_lo[15:8]) + $signed(probe_p1_lo[31:16]) / 32768.0;
    if (probe_p1_lo[7] && (total - probe_offset_sent() > PROBE_OFFSET_TOL ||
                           probe_offset_sent() - total > PROBE_OFFSET_TOL))
      $display("PROBE FAIL early_p1: first decision after P1_SEARCH decoded good with offset %0.4f spacings, sent %0.4f, tolerance %0.1f",
               total, probe_offset_sent(), PROBE_OFFSET_TOL);
    if (probe_p1_lo[7] && (probe_p1_lo[2:0] != (tx[0].cfg.miso ? S1_MISO : tx[0].cfg.s1) ||
                           probe_p1_lo[6:4] != bol_tb_tables::s2_for_log2(tx[0].cfg.log2n) >> 1))
      $display("PROBE FAIL early_p1: first decision after P1_SEARCH decoded good with S1 %0d S2 %0d",
               probe_p1_lo[2:0], probe_p1_lo[6:3]);
    repeat (2000) @(posedge clk);
    $display("PROBE DONE early_p1");
  endtask

  // ==========================================================================
  // Silent P1 slots
  // ==========================================================================
  // Each silent slot after lock must give exactly one EV_P1_MISS and every
  // slot with a P1 none. A miss belongs to the latest slot started on air.
  task automatic probe_quiet_p1();
    int     last;
    int     kind;
    int     number;
    longint start;
    longint lock_sample;
    int     misses[int];
    int     wrong;
    string  text;
    last = tx[0].quiet_t2_p1_from + tx[0].quiet_t2_p1_every * (tx[0].quiet_t2_p1_count - 1);
    while (tx[0].p1_starts.size() <= last + 1) @(posedge clk);
    while (probe_sample_at(cycle) < tx[0].p1_starts[last + 1] + PROBE_DECIDE_REACH)
      @(posedge clk);
    if (lock_cycle[0] == 0) begin
      $display("PROBE FAIL quiet_p1: no lock before the end of the silent slots");
      return;
    end
    lock_sample = longint'(probe_sample_at(lock_cycle[0]));
    if (lock_sample > tx[0].p1_starts[tx[0].quiet_t2_p1_from]) begin
      $display("PROBE FAIL quiet_p1: lock at sample %0d, after the first silent slot at %0d",
               lock_sample, tx[0].p1_starts[tx[0].quiet_t2_p1_from]);
      return;
    end
    foreach (probe_miss_cycles[i]) begin
      probe_slot(probe_sample_at(probe_miss_cycles[i]), kind, number, start);
      if (kind == 0 && number >= 0) begin
        if (misses.exists(number)) misses[number]++;
        else misses[number] = 1;
      end
    end
    wrong = 0;
    text = "";
    for (int f = 0; f <= last + 1; f++) begin
      int want;
      int got;
      if (tx[0].p1_starts[f] < lock_sample) continue;
      want = tx[0].quiet_p1(f) ? 1 : 0;
      got = misses.exists(f) ? misses[f] : 0;
      text = {text, $sformatf(" %0d:%0d/%0d", f, got, want)};
      if (got != want) wrong++;
    end
    $display("FIGURE %s EV_P1_MISS per frame after lock (frame:seen/expected):%s", test_name,
             text);
    $display("FIGURE %s P1 decisions %0d, good decodes that disagree with the sent P1 %0d",
             test_name, probe_decisions, probe_wrong_decodes);
    if (wrong > 0)
      $display("PROBE FAIL quiet_p1: %0d frames after lock with a miss count other than one per silent slot",
               wrong);
    $display("PROBE DONE quiet_p1");
  endtask
