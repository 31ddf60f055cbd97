// ============================================================================
// bol_tb_topgen.svh : restart burst probe under a held cell port
// ============================================================================
// Included in the body of bol_tb after the P1 probes, whose probe_running
// count it shares. The generation checker bound to bol_demod carries the
// assertions, and the probe prints its figures and verdict as PROBE lines.

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int GENB_RESTART       = 1;
  // six 1K symbols, so the data delay, the cell mapper and the job queue fill
  localparam int GENB_FILL_CYCLES   = 300000;
  localparam int GENB_REPEAT_CYCLES = 100;
  localparam int GENB_RESTART_LIMIT = 524288;
  localparam int GENB_TAIL_CYCLES   = 20000;
  // the cell offered on the top port and the one offered to the output mux
  localparam int GENB_OFFERED_MAX   = 2;

  int genb_count;

  initial begin
    genb_count = arg_int("restart_burst", 0);
    if (genb_count > 0) begin
      apb_shared = 1;
      wait (models_ready);
      probe_running++;
      fork
        begin
          probe_restart_burst();
          probe_running--;
        end
      join_none
    end
  end

  // ==========================================================================
  // Restart burst
  // ==========================================================================
  // The locked channel's ports are held until its delays are full. The host
  // then restarts it genb_count times, each restart written as soon as the
  // previous RESTART is left, with a second write inside the first RESTART.
  // Every restart must step the generation by one, the first RESTART must
  // outlast the drain of the held symbols, and once the ports are released
  // only the cells already offered may leave.
  task automatic probe_restart_burst();
    logic [31:0] st;
    longint      written;
    longint      longest;
    longint      first_len;
    longint      release_cycle;
    longint      beats_before;
    longint      beats_after;
    int          gen_before;
    int          gen_now;
    int          steps;
    bit          failed;

    while (!(locked[0] && sb_cell[0].frames_seen.size() > frames_needed)) @(posedge clk);
    hold_ports = 1;
    $display("TB restart burst: ports held at cycle %0d", cycle);
    repeat (GENB_FILL_CYCLES) @(posedge clk);

    rd(0, C_ST_UNIT + 8 * ST_CTL, st);
    gen_before = st[15:14];
    steps = 0;
    longest = 0;
    first_len = 0;
    failed = 0;
    for (int k = 0; k < genb_count && !failed; k++) begin
      written = cycle;
      wr(0, C_CTRL, 32'd3);
      if (k == 0) begin
        repeat (GENB_REPEAT_CYCLES) @(posedge clk);
        wr(0, C_CTRL, 32'd3);
      end
      rd(0, C_ST_UNIT + 8 * ST_CTL, st);
      while (st[3:0] == GENB_RESTART && cycle - written < GENB_RESTART_LIMIT)
        rd(0, C_ST_UNIT + 8 * ST_CTL, st);
      if (st[3:0] == GENB_RESTART) begin
        $display("PROBE FAIL restart_burst: restart %0d still in RESTART after %0d cycles", k,
                 GENB_RESTART_LIMIT);
        failed = 1;
      end
      gen_now = st[15:14];
      if (gen_now != ((gen_before + k + 1) & 3)) begin
        $display("PROBE FAIL restart_burst: restart %0d left generation %0d, %0d expected", k,
                 gen_now, (gen_before + k + 1) & 3);
        failed = 1;
      end else begin
        steps++;
      end
      if (k == 0) first_len = cycle - written;
      if (cycle - written > longest) longest = cycle - written;
    end
    $display("FIGURE %s restart burst %0d restarts, %0d generation steps, first RESTART %0d cycles, longest %0d cycles",
             test_name, genb_count, steps, first_len, longest);
    if (!failed && first_len <= GENB_REPEAT_CYCLES + 64)
      $display("PROBE FAIL restart_burst: first RESTART of %0d cycles did not wait for the drain",
               first_len);

    // release and count the cells that leave
    beats_before = cell_beats;
    release_cycle = cycle;
    hold_ports = 0;
    repeat (GENB_TAIL_CYCLES) @(posedge clk);
    beats_after = cell_beats - beats_before;
    $display("FIGURE %s restart burst %0d cell-port beats in %0d cycles after the release at cycle %0d",
             test_name, beats_after, GENB_TAIL_CYCLES, release_cycle);
    if (beats_after > GENB_OFFERED_MAX)
      $display("PROBE FAIL restart_burst: %0d cells left after the release, at most %0d offered",
               beats_after, GENB_OFFERED_MAX);
    $display("PROBE DONE restart_burst");
  endtask
