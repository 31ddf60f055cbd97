// ============================================================================
// tb_gi_win_probe.sv : window probe of T2 acquisition frames
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_win_probe;

  `include "dv/unit/gi/tb_gi_win_set_1k.svh"

  // samples past the probe window start at which the wait ends unanswered
  localparam PROBE_BOUND = 3 * (1 << MAX_FFT_LOG2) / 2 - 64;

  integer seed = 5;

  `include "dv/unit/gi/tb_gi_common.svh"
  `include "dv/unit/gi/tb_gi_win_harness.svh"
  `include "dv/unit/gi/tb_gi_win_common.svh"
  `include "dv/unit/gi/tb_gi_win_jobs.svh"
  `include "dv/unit/gi/tb_gi_win_p1det.svh"
  `include "dv/unit/gi/tb_gi_win_reach.svh"

  // ==========================================================================
  // Job after each probe
  // ==========================================================================
  // Offset, rise cycle and window age at the rise of the first job that
  // follows a probe.
  reg            post_seen = 1'b1;
  reg            rise_now = 1'b0;
  integer        post_woff = 0;
  integer        post_rise = 0;
  integer        post_age = 0;
  integer        my_rise = 0;
  reg     [31:0] rise_widx = 32'd0;

  always @(posedge clk) begin
    rise_now = job_valid && !job_valid_q;
    if (rise_now) begin
      my_rise   = cycle;
      rise_widx = widx;
    end
    if (rst_n && job_valid && job_ready) begin
      if (job_is_probe) begin
        post_seen = 1'b0;
      end else if (!post_seen) begin
        post_seen = 1'b1;
        post_woff = $signed(job_tag[JT_WOFF_LSB+:WOFF_W]);
        post_rise = my_rise;
        post_age  = $signed(rise_widx - job_tag[JT_WSTART_LSB+:SIDX_W]);
      end
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  integer done_cyc = 0;

  // probe answer for frame frm, with a window request one cycle before it
  // when move is set
  task automatic answer(input [7:0] frm, input bit move, input integer value);
    @(posedge clk);
    #0.1;
    if (move) begin
      trk_win_off    = value;
      trk_win_frame  = frm;
      trk_win_valid  = 1'b1;
      off_val[n_off] = value;
      off_cyc[n_off] = cycle;
      n_off          = n_off + 1;
      @(posedge clk);
      #0.1;
      trk_win_valid = 1'b0;
    end
    trk_win_frame  = frm;
    trk_probe_done = 1'b1;
    done_cyc       = cycle;
    @(posedge clk);
    #0.1;
    trk_probe_done = 1'b0;
  endtask

  task automatic wait_probe(input integer count);
    while (n_probe < count) @(posedge clk);
    #0.1;
  endtask

  // no job request for a number of cycles
  task automatic quiet(input integer cycles, input string what);
    integer n, got;
    got = n_got;
    for (n = 0; n < cycles; n = n + 1) begin
      @(posedge clk);
      if (job_valid) begin
        fail($sformatf("%s: job frame %0d symbol %0d requested", what,
                       job_tag[JT_FRM_LSB+:FRM_W], job_tag[JT_SYM_LSB+:SYM_W]));
        n = cycles;
      end
    end
    #0.1;
    if (n_got != got) fail($sformatf("%s: %0d jobs taken", what, n_got - got));
  endtask

  // a restart clears the window offset, and the next frame starts from idle
  task automatic restart();
    @(posedge clk);
    #0.1;
    exp_idle       = 1'b1;
    ctl_restart    = 1'b1;
    off_val[n_off] = 0;
    off_cyc[n_off] = cycle;
    n_off          = n_off + 1;
    @(posedge clk);
    #0.1;
    ctl_restart = 1'b0;
  endtask

  // ==========================================================================
  // Scenario
  // ==========================================================================
  reg [31:0] p[0:11];
  reg [31:0] f;
  integer i, first;
  initial begin
    start_windows();
    cfg_vec[CFG_FC_LSB] = 1'b1;
    probe_answer = 1'b0;

    p[0] = widx + 100;
    p[1] = p[0] + FRAME;
    p[2] = p[1] + FRAME;
    // no P1 in the slot after p[2], so that frame runs past the wait bound
    p[3] = p[2] + 2 * FRAME;
    p[4] = p[3] + FRAME;
    p[5] = p[4] + FRAME;
    p[6] = p[5] + FRAME;
    // on the symbol grid of p[6], decoded before the wait bound
    p[7] = p[6] + P1_LEN + 4 * NG;
    for (i = 0; i <= 7; i = i + 1) send_p1(p[i]);

    // (a) The first acquisition frame is probed at symbol 0 without the
    // pending JT_DISC, and nothing follows until the probe is answered. A
    // request one cycle before the answer places symbol 0 and the rest.
    add_frame(p[0] + P1_LEN, ended(p[0] + P1_LEN, 5, p[1] + DET_LAT), 1, 0, 0, 1);
    wait_probe(1);
    quiet(3000, "first frame before the answer");
    answer(8'd1, 1'b1, 5);
    wait_jobs(1, 20000);
    if (post_woff != 5)
      fail($sformatf("first frame: symbol 0 at offset %0d, 5 expected", post_woff));
    if (post_rise <= done_cyc) fail("first frame: symbol 0 requested before the answer");

    // (b) An answer naming another frame does not end the wait, and a
    // request during the wait places the symbol requested after it.
    first = n_exp;
    add_frame(p[1] + P1_LEN, ended(p[1] + P1_LEN, -4, p[2] + DET_LAT), 2, 0, 0, 0);
    wait_probe(2);
    answer(8'd1, 1'b0, 0);
    quiet(2000, "answer for another frame");
    set_offset(-4);
    quiet(200, "window request during the wait");
    answer(8'd2, 1'b0, 0);
    wait_jobs(first + 1, 20000);
    if (post_woff != -4)
      fail($sformatf("second frame: symbol 0 at offset %0d, -4 expected", post_woff));
    if (post_rise <= done_cyc) fail("second frame: symbol 0 requested before the answer");

    // (c) An unanswered probe waits until the write index has passed its
    // window start by the bound, and symbol 0 then goes out with the offset
    // in force. An answer naming the frame before its probe is taken is
    // ignored.
    first = n_exp;
    add_frame(p[2] + P1_LEN, ended(p[2] + P1_LEN, -4, p[3] + DET_LAT), 3, 0, 0, 0);
    while (stat_frm != 8'd3) @(posedge clk);
    #0.1;
    trk_win_frame  = 8'd3;
    trk_probe_done = 1'b1;
    @(posedge clk);
    #0.1;
    trk_probe_done = 1'b0;
    if (n_probe != 2) fail("answer before the probe: the probe was already taken");
    wait_probe(3);
    f = p[2] + P1_LEN + G - WADV - 4;
    quiet($signed(f + PROBE_BOUND - 20 - widx) * STEP_CYC, "unanswered probe");
    wait_jobs(first + 1, 20000);
    if (post_age <= PROBE_BOUND || post_age > PROBE_BOUND + 4)
      fail($sformatf("unanswered probe: symbol 0 requested %0d samples after its start",
                     post_age));
    if (post_woff != -4)
      fail($sformatf("unanswered probe: symbol 0 at offset %0d, -4 expected", post_woff));

    // (d) Locked frames are never probed, the first one included.
    wait_widx(p[3] + DET_LAT + 10);
    load_config(0, 0);
    add_frame(p[3] + P1_LEN, NSYM, 4, 1, 1, 0);
    add_frame(p[4] + P1_LEN, NSYM, 5, 1, 1, 0);
    wait_widx(p[5] + 200);
    wait_jobs(n_exp, 20000);
    if (n_probe != 3) fail($sformatf("%0d probes after the locked frames, 3 expected", n_probe));

    // (e) A restart during the wait ends it, and the job of the probe is
    // never requested. The next frame is probed again.
    cfg_vec[CFG_LDATA_LSB+:12] = 0;
    cfg_bank = 1'b0;
    restart();
    add_symbols(p[5] + P1_LEN, 0, 1, 6, 0, 0, 1);
    wait_probe(4);
    quiet(500, "probe before the restart");
    restart();
    // the restart drops the job that the probe stood before
    n_got      = n_got + 1;
    probe_seen = 1'b0;

    // (f) A T2 P1 decoded during the wait starts its frame only after the
    // wait. Symbol 0 goes out at the bound, then every window of the old
    // frame that ends before that P1, and the new frame is probed.
    f = p[6] + P1_LEN;
    first = n_exp;
    add_symbols(f, 0, ended(f, 0, p[7]), 7, 0, 0, 1);
    wait_probe(5);
    while (n_got == first && stat_frm == 8'd7) @(posedge clk);
    if (stat_frm != 8'd7) fail("frame restarted in the wait");
    wait (n_got > first);
    #0.1;
    if (post_age <= PROBE_BOUND || post_age > PROBE_BOUND + 4)
      fail($sformatf("deferred P1: symbol 0 requested %0d samples after its start", post_age));
    probe_answer = 1'b1;
    add_symbols(p[7] + P1_LEN, 0, 6, 8, 0, 0, 0);
    wait_jobs(n_exp, 200000);
    if (n_probe != 6) fail($sformatf("%0d probes after the frame restart, 6 expected", n_probe));

    // (g) A request measured on the frame before a re-anchor is discarded.
    // The second P1 lies 500 samples off the grid of the first.
    restart();
    p[8] = widx + 100;
    p[9] = p[8] + P1_LEN + 3 * NG + 500;
    send_p1(p[8]);
    send_p1(p[9]);
    add_symbols(p[8] + P1_LEN, 0, ended(p[8] + P1_LEN, 0, p[9] + DET_LAT), 9, 0, 0, 1);
    add_symbols(p[9] + P1_LEN, 0, 6, 10, 0, 0, 0);
    wait_probe(8);
    @(posedge clk);
    #0.1;
    trk_win_off   = 9;
    trk_win_frame = 8'd9;
    trk_win_valid = 1'b1;
    @(posedge clk);
    #0.1;
    trk_win_valid = 1'b0;
    wait_jobs(n_exp, 200000);
    if (post_woff != 0)
      fail($sformatf("re-anchor: symbol 0 at offset %0d, the request of frame 9 taken", post_woff));

    // (h) The first frame from the idle state is probed with a locked bank,
    // and the frame that its gate starts is not.
    load_config(0, 0);
    restart();
    p[10] = widx + 100;
    p[11] = p[10] + FRAME;
    send_p1(p[10]);
    send_p1(p[11]);
    add_frame(p[10] + P1_LEN, NSYM, 11, 1, 1, 1);
    add_frame(p[11] + P1_LEN, NSYM, 12, 1, 1, 0);
    wait_jobs(n_exp, 400000);
    if (n_probe != 9) fail($sformatf("%0d probes after the locked frames, 9 expected", n_probe));
    cfg_vec[CFG_LDATA_LSB+:12] = 0;
    cfg_bank = 1'b0;

    // (d) DVB-T acquisition is never probed.
    cfg_vec[CFG_DVBT_LSB] = 1'b1;
    exp_dvbt = 1'b1;
    restart();
    f = widx + 100;
    found_sidx = f;
    @(posedge clk);
    #0.1;
    found_valid = 1'b1;
    @(posedge clk);
    #0.1;
    found_valid = 1'b0;
    add_symbols(f, 0, 6, 13, 0, 0, 1);
    wait_jobs(n_exp, 60000);
    if (n_probe != 9) fail($sformatf("%0d probes after DVB-T, 9 expected", n_probe));

    if (n_got != n_exp) fail($sformatf("%0d jobs, expected %0d", n_got, n_exp));
    $display("FIGURE gi window probe jobs checked %0d probes %0d frame starts %0d", n_got, n_probe,
             n_start);
    finish_test();
  end

endmodule
