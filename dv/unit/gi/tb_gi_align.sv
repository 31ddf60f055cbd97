// ============================================================================
// tb_gi_align.sv : DVB-T pilot phase and frame alignment testbench
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_align;

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam MAX_FFT_LOG2 = 13;
  localparam LOG2 = 10;
  localparam N = 1 << LOG2;
  localparam G = 128;
  localparam KTOT = 853;
  localparam LFRAME = 12;
  localparam STEP_CYC = 5;
  localparam WATCHDOG = 2_500_000;
  localparam MAXJ = 512;

  `include "dv/unit/gi/tb_gi_common.svh"

  reg  [ CTL_W-1:0] ctl_vec = '0;
  reg  [ CFG_W-1:0] cfg_vec = '0;
  reg               ctl_restart = 1'b0;
  reg               ctl_win_en = 1'b0;
  reg  [      31:0] widx = 32'h0000_1000;
  reg               found_valid = 1'b0;
  reg  [      31:0] found_sidx = 32'h0000_1100;
  reg               sp_valid = 1'b0;
  reg  [       1:0] sp_phase = 2'd0;
  wire              job_valid;
  reg               job_ready = 1'b0;
  wire [  JT_W-1:0] job_tag;
  wire              frame_start;
  wire              part_start;
  wire [       7:0] stat_frm;
  wire              stat_locked;
  wire [       3:0] stat_align;

  bol_gi_win #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2),
      .TAG_W       (JT_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ch_id        (2'd1),
      .ctl_vec      (ctl_vec),
      .cfg_vec      (cfg_vec),
      .cfg_bank     (1'b0),
      .ctl_restart  (ctl_restart),
      .ctl_gen      (2'd0),
      .ctl_win_en   (ctl_win_en),
      .widx         (widx),
      .p1_det_valid (1'b0),
      .p1_det_sidx  (32'd0),
      .p1_dec_valid (1'b0),
      .p1_dec_ok    (1'b0),
      .p1_dec_s2    (4'd0),
      .p1_dec_fef   (1'b0),
      .p1_dec_sidx  (32'd0),
      .found_valid  (found_valid),
      .found_len    (13'(G)),
      .found_log2   (4'(LOG2)),
      .found_sidx   (found_sidx),
      .found_moff   (16'sd0),
      .found_p1_ok  (1'b0),
      .found_p1     (32'd0),
      .trk_win_valid(1'b0),
      .trk_win_off  (16'sd0),
      .trk_probe_done(1'b0),
      .sp_valid     (sp_valid),
      .sp_phase     (sp_phase),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_tag      (job_tag),
      .frame_start  (frame_start),
      .part_start   (part_start),
      .ev_p1_miss   (),
      .ev_fef       (),
      .stat_frm     (stat_frm),
      .stat_sym     (),
      .stat_off     (),
      .stat_state   (),
      .stat_locked  (stat_locked),
      .stat_align   (stat_align)
  );

  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_valid && !job_ready |=> job_valid && $stable(
      job_tag
  ));

  integer seed = 7;

  integer step = 0;
  always @(posedge clk) begin
    if (step == STEP_CYC - 1) begin
      step <= 0;
      widx <= widx + 1;
    end else begin
      step <= step + 1;
    end
  end

  always @(posedge clk) job_ready <= ($unsigned($random(seed)) % 3) != 0;

  // ==========================================================================
  // Job record, one entry per requested symbol in time order
  // ==========================================================================
  reg [ 7:0] got_frm [0:MAXJ-1];
  reg [11:0] got_sym [0:MAXJ-1];
  reg        got_disc[0:MAXJ-1];
  reg        got_noph[0:MAXJ-1];
  reg [ 2:0] got_type[0:MAXJ-1];
  reg        got_lock[0:MAXJ-1];
  reg        got_fs  [0:MAXJ-1];
  reg        got_ps  [0:MAXJ-1];
  reg [ 7:0] got_psf [0:MAXJ-1];
  reg        fs_seen = 1'b0;
  reg        ps_seen = 1'b0;
  reg [ 7:0] ps_frm = 8'd0;
  integer    n_got = 0;

  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready && (n_got < MAXJ)) begin
      got_frm[n_got]  <= job_tag[JT_FRM_LSB+:FRM_W];
      got_sym[n_got]  <= job_tag[JT_SYM_LSB+:SYM_W];
      got_disc[n_got] <= job_tag[JT_DISC_LSB];
      got_noph[n_got] <= job_tag[JT_NOPHASE_LSB];
      got_type[n_got] <= job_tag[JT_STYPE_LSB+:STYPE_W];
      got_lock[n_got] <= stat_locked;
      got_fs[n_got]   <= fs_seen || frame_start;
      got_ps[n_got]   <= ps_seen || part_start;
      got_psf[n_got]  <= part_start ? stat_frm : ps_frm;
      n_got           <= n_got + 1;
    end
    if (rst_n && job_valid && job_ready) fs_seen <= 1'b0;
    else if (rst_n && frame_start) fs_seen <= 1'b1;
    // the partial-frame pulse names the frame it starts
    if (rst_n && job_valid && job_ready) ps_seen <= 1'b0;
    else if (rst_n && part_start) ps_seen <= 1'b1;
    if (rst_n && part_start) ps_frm <= stat_frm;
  end

  task automatic wait_jobs(input integer count);
    integer target;
    target = n_got + count;
    while (n_got < target) @(posedge clk);
  endtask

  task automatic talign(input integer frm, input integer sym, input integer pos);
    @(posedge clk);
    #0.1;
    ctl_vec[CTL_TALIGN_SYM_LSB+:12] = sym;
    ctl_vec[CTL_TALIGN_FRM_LSB+:8]  = frm;
    ctl_vec[CTL_TALIGN_POS_LSB+:11] = pos;
    ctl_vec[CTL_TALIGN_SEQ_LSB]     = ~ctl_vec[CTL_TALIGN_SEQ_LSB];
  endtask

  // position of job j under an alignment that gave job a the position p
  function automatic integer pos_of(input integer j, input integer a, input integer p);
    pos_of = ((p + j - a) % LFRAME + LFRAME) % LFRAME;
  endfunction

  // jobs from first to last follow one alignment, frames restarting at 0
  task automatic check_aligned(input integer first, input integer last, input integer a,
                               input integer p, input string what);
    integer j;
    for (j = first; j <= last; j = j + 1) begin
      if (got_sym[j] != pos_of(j, a, p))
        fail($sformatf("%s: job %0d symbol %0d, expected position %0d", what, j, got_sym[j],
                       pos_of(j, a, p)));
      if (j > first && (got_frm[j] != got_frm[j-1] + ((pos_of(j, a, p) == 0) ? 1 : 0)))
        fail($sformatf("%s: job %0d frame %0d after %0d", what, j, got_frm[j], got_frm[j-1]));
      if (!got_lock[j]) fail($sformatf("%s: job %0d not in a locked frame", what, j));
      if (got_type[j] != STYPE_TDATA) fail($sformatf("%s: job %0d type %0d", what, j, got_type[j]));
    end
  endtask

  // first job after index from that starts a frame at position 0
  function automatic integer first_start(input integer from);
    integer j;
    first_start = -1;
    for (j = n_got - 1; j >= from; j = j - 1)
      if (got_sym[j] == 0 && got_frm[j] != got_frm[j-1]) first_start = j;
  endfunction

  task automatic restart();
    @(posedge clk);
    #0.1;
    ctl_restart = 1'b1;
    @(posedge clk);
    #0.1;
    ctl_restart = 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // acquisition frame from a guard-interval result just ahead of the index
  task automatic acquire();
    @(posedge clk);
    #0.1;
    found_sidx  = widx + 32'd64;
    found_valid = 1'b1;
    @(posedge clk);
    #0.1;
    found_valid = 1'b0;
  endtask

  integer a0, a1, j0, j1, base, frm_named, starts;

  // a write that moves the position of the next symbol by delta
  task automatic move(input integer delta);
    integer am, pm, bm, jm, k, pulses;
    am = n_got - 1;
    pm = ((got_sym[am] + 1 + delta) % LFRAME + LFRAME) % LFRAME;
    talign(got_frm[am], got_sym[am], ((got_sym[am] + delta) % LFRAME + LFRAME) % LFRAME);
    bm = n_got;
    wait_jobs(2 * LFRAME + 2);
    jm = first_start(bm);
    if (jm < 0) fail($sformatf("move %0d: no frame start", delta));
    else begin
      check_aligned(jm, n_got - 1, am, pm - 1, $sformatf("move %0d", delta));
      for (k = bm + 1; k < jm; k = k + 1) begin
        if (got_sym[k] != pos_of(k, am, pm - 1))
          fail($sformatf("move %0d: partial frame job %0d symbol %0d", delta, k, got_sym[k]));
        if (got_lock[k]) fail($sformatf("move %0d: partial frame job %0d locked", delta, k));
      end
      for (k = bm; k < jm; k = k + 1)
        if (got_fs[k] && !(got_lock[k] && got_sym[k] == 0))
          fail($sformatf("move %0d: frame start pulse at partial job %0d", delta, k));
      if (!got_fs[jm]) fail($sformatf("move %0d: no frame start pulse at job %0d", delta, jm));
      pulses = 0;
      for (k = bm; k <= jm; k = k + 1)
        if (got_ps[k]) begin
          pulses = pulses + 1;
          if (k == jm || got_psf[k] != got_frm[k] || got_frm[k] == got_frm[k-1])
            fail($sformatf("move %0d: partial-frame pulse for frame %0d at job %0d of frame %0d",
                           delta, got_psf[k], k, got_frm[k]));
        end
      if (pulses != 1) fail($sformatf("move %0d: %0d partial-frame pulses", delta, pulses));
      $display("INFO move %0d: partial frame of %0d jobs", delta, jm - bm);
    end
  endtask

  // a write that gives the next symbol position 0 cuts the frame short
  // with no partial frame, and that symbol carries JT_DISC
  task automatic move_zero();
    integer am, jz, k;
    if (got_sym[n_got-1] == LFRAME - 1) wait_jobs(1);
    am = n_got - 1;
    talign(got_frm[am], got_sym[am], LFRAME - 1);
    wait_jobs(LFRAME + 2);
    jz = am + 1;
    if (got_sym[jz] != 0 || got_frm[jz] != got_frm[am] + 8'd1)
      fail($sformatf("cut to 0: job %0d frame %0d symbol %0d after frame %0d symbol %0d", jz,
                     got_frm[jz], got_sym[jz], got_frm[am], got_sym[am]));
    if (!got_disc[jz]) fail("cut to 0: no JT_DISC on the first symbol of the new frame");
    if (!got_fs[jz]) fail("cut to 0: no frame start pulse");
    for (k = jz; k < n_got; k = k + 1) begin
      if (got_ps[k]) fail($sformatf("cut to 0: partial-frame pulse at job %0d", k));
      if (k > jz && got_disc[k]) fail($sformatf("cut to 0: JT_DISC on job %0d", k));
    end
    check_aligned(jz, n_got - 1, jz, 0, "cut to 0");
    $display("INFO cut to 0: frame %0d left %0d symbols", got_frm[am], got_sym[am] + 1);
  endtask

  // A write whose SEQ change is seen in the cycle that starts a frame at
  // position 0 of the old alignment, or late cycles after it, applies to
  // that frame's first symbol. The frame start is already given, so a locked
  // frame with no symbol comes before the partial frame.
  task automatic move_at_start(input integer late, input integer delta);
    integer am, jp, js, k;
    while (got_sym[n_got-1] != LFRAME - 1) @(posedge clk);
    am = n_got - 1;
    do @(negedge clk); while (!(dut.go_start && dut.dvbt_align));
    repeat (late) @(negedge clk);
    ctl_vec[CTL_TALIGN_SYM_LSB+:12] = got_sym[am];
    ctl_vec[CTL_TALIGN_FRM_LSB+:8]  = got_frm[am];
    ctl_vec[CTL_TALIGN_POS_LSB+:11] = (LFRAME - 1 + delta) % LFRAME;
    ctl_vec[CTL_TALIGN_SEQ_LSB]     = ~ctl_vec[CTL_TALIGN_SEQ_LSB];
    wait_jobs(2 * LFRAME + 2);
    jp = am + 1;
    if (got_sym[jp] != delta || got_frm[jp] != got_frm[am] + 8'd2)
      fail($sformatf("write at start +%0d: job %0d frame %0d symbol %0d after frame %0d", late,
                     jp, got_frm[jp], got_sym[jp], got_frm[am]));
    if (!got_fs[jp]) fail($sformatf("write at start +%0d: no frame start for the empty frame", late));
    if (!got_ps[jp] || got_psf[jp] != got_frm[jp])
      fail($sformatf("write at start +%0d: no partial-frame pulse for frame %0d", late,
                     got_frm[jp]));
    if (!got_disc[jp]) fail($sformatf("write at start +%0d: no JT_DISC on the partial frame", late));
    js = first_start(jp + 1);
    if (js < 0) fail($sformatf("write at start +%0d: no complete frame after", late));
    else begin
      if (js - jp != LFRAME - delta)
        fail($sformatf("write at start +%0d: partial frame of %0d jobs", late, js - jp));
      for (k = jp + 1; k < js; k = k + 1)
        if (got_fs[k] || got_ps[k]) fail($sformatf("write at start +%0d: pulse at job %0d", late, k));
      check_aligned(js, n_got - 1, jp, delta, $sformatf("write at start +%0d", late));
    end
    $display("INFO write at start +%0d: empty locked frame %0d, partial frame %0d of %0d jobs",
             late, got_frm[am] + 8'd1, got_frm[jp], js - jp);
  endtask

  // no frame and symbol pair leaves twice, no frame is longer than L_data
  task automatic check_tags();
    integer j, k, len;
    for (j = 1; j < n_got; j = j + 1)
      for (k = 0; k < j; k = k + 1)
        if (got_frm[j] == got_frm[k] && got_sym[j] == got_sym[k])
          fail($sformatf("jobs %0d and %0d both frame %0d symbol %0d", k, j, got_frm[j],
                         got_sym[j]));
    len = 1;
    for (j = 1; j < n_got; j = j + 1) begin
      len = (got_frm[j] == got_frm[j-1]) ? len + 1 : 1;
      if (got_lock[j] && len > LFRAME)
        fail($sformatf("frame %0d holds more than %0d symbols", got_frm[j], LFRAME));
    end
  endtask

  always @(posedge clk) if (rst_n && frame_start) starts = starts + 1;

  initial begin
    starts = 0;
    cfg_vec[CFG_DVBT_LSB]      = 1'b1;
    cfg_vec[CFG_LOG2_LSB+:4]   = LOG2;
    cfg_vec[CFG_GI_LSB+:13]    = G;
    cfg_vec[CFG_KTOT_LSB+:15]  = KTOT;
    cfg_vec[CFG_LDATA_LSB+:12] = 0;
    ctl_vec[CTL_WADV_LSB+:13]  = 16;
    ctl_vec[CTL_CPS_LSB+:16]   = 16'h0500;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // acquisition frame from the guard-interval result
    @(posedge clk);
    #0.1;
    found_valid = 1'b1;
    @(posedge clk);
    #0.1;
    found_valid = 1'b0;
    ctl_win_en  = 1'b1;
    wait_jobs(6);

    // pilot phase 3: the next request moves on by four and carries JT_DISC
    @(posedge clk);
    #0.1;
    sp_valid = 1'b1;
    sp_phase = 2'd3;
    @(posedge clk);
    #0.1;
    sp_valid = 1'b0;
    base = n_got;
    wait_jobs(4);
    if (got_sym[base] != got_sym[base-1] + 4 && got_sym[base+1] != got_sym[base] + 4)
      fail($sformatf("phase: symbols %0d %0d %0d", got_sym[base-1], got_sym[base],
                     got_sym[base+1]));
    if (!(got_disc[base] || got_disc[base+1])) fail("phase: no JT_DISC on the moved symbol");
    if (got_lock[base+2]) fail("phase: locked without alignment");
    $display("INFO phase applied, symbols %0d %0d %0d", got_sym[base-1], got_sym[base],
             got_sym[base+1]);

    // a decision of 0 confirms the phase, and the jobs requested after it
    // no longer carry JT_NOPHASE
    @(posedge clk);
    #0.1;
    sp_valid = 1'b1;
    sp_phase = 2'd0;
    @(posedge clk);
    #0.1;
    sp_valid = 1'b0;
    base = n_got;
    wait_jobs(3);
    if (!got_noph[base-1] || !got_noph[0])
      fail("phase: a job requested before the confirmation without JT_NOPHASE");
    if (got_noph[base+1] || got_noph[base+2])
      fail("phase: a job requested after the confirmation with JT_NOPHASE");

    // an alignment written before the frame length is known waits for it
    a0 = n_got - 2;
    talign(got_frm[a0], got_sym[a0], 5);
    wait_jobs(3);
    if (stat_align[0]) fail("alignment applied while CFG_LDATA is 0");
    cfg_vec[CFG_LDATA_LSB+:12] = LFRAME;
    wait_jobs(2 * LFRAME + 2);
    j0 = first_start(a0 + 1);
    if (j0 < 0) fail("no frame start after the alignment");
    else begin
      check_aligned(j0, n_got - 1, a0, 5, "first alignment");
      $display("INFO aligned frame starts at job %0d, %0d jobs after the named one", j0, j0 - a0);
    end
    if (!stat_align[0] || stat_align[1]) fail("status after the first alignment");

    // a late write naming a symbol of the previous frame, in agreement
    base = n_got;
    while (got_sym[n_got-1] != 2) @(posedge clk);
    a1 = n_got - 5;
    talign(got_frm[a1], got_sym[a1], pos_of(a1, a0, 5));
    wait_jobs(LFRAME + 2);
    check_aligned(base, n_got - 1, a0, 5, "agreeing late write");

    // a write that moves the position by 5 cuts the frame in progress short
    a1 = n_got - 1;
    talign(got_frm[a1], got_sym[a1], (pos_of(a1, a0, 5) + 5) % LFRAME);
    base = n_got;
    wait_jobs(2 * LFRAME + 2);
    j1 = first_start(base);
    if (j1 < 0) fail("no frame start after the moving write");
    else check_aligned(j1, n_got - 1, a1, (pos_of(a1, a0, 5) + 5) % LFRAME, "moved alignment");
    if (j1 - base > LFRAME) fail($sformatf("moved alignment took %0d jobs", j1 - base));

    // a write naming an older frame is refused and changes nothing
    a1 = n_got - 1;
    frm_named = got_frm[a1] - 2;
    talign(frm_named, got_sym[a1], 0);
    base = n_got;
    wait_jobs(LFRAME);
    if (!stat_align[1]) fail("write naming an older frame not refused");
    check_aligned(j1, n_got - 1, n_got - 1, got_sym[n_got-1], "after the refused write");

    // moves back by 5 and on by 7: a partial frame from the next symbol
    move(-5);
    move(7);
    move_zero();
    move_at_start(0, 5);
    move_at_start(1, 3);

    // restart clears the alignment and the lock
    restart();
    if (stat_align[0] || stat_align[1] || stat_locked) fail("restart left the alignment");

    // a request waiting for the frame length is dropped by a restart
    cfg_vec[CFG_LDATA_LSB+:12] = 0;
    acquire();
    wait_jobs(6);
    a1 = n_got - 1;
    talign(got_frm[a1], got_sym[a1], 7);
    wait_jobs(2);
    if (stat_align[0] || stat_align[1]) fail("waiting request: status before the restart");
    restart();
    acquire();
    wait_jobs(3);
    cfg_vec[CFG_LDATA_LSB+:12] = LFRAME;
    base = n_got;
    wait_jobs(2 * LFRAME + 2);
    if (stat_align[0]) fail("request from before the restart was applied");
    if (!stat_align[1]) fail("request from before the restart not refused");
    for (j0 = base; j0 < n_got; j0 = j0 + 1)
      if (got_lock[j0]) fail($sformatf("job %0d locked after the dropped request", j0));

    // a named symbol before a pilot-phase correction is refused
    restart();
    acquire();
    wait_jobs(6);
    a1 = n_got - 1;
    wait_jobs(3);
    @(posedge clk);
    #0.1;
    sp_valid = 1'b1;
    sp_phase = 2'd2;
    @(posedge clk);
    #0.1;
    sp_valid = 1'b0;
    wait_jobs(2);
    talign(got_frm[a1], got_sym[a1], 5);
    base = n_got;
    wait_jobs(2 * LFRAME + 2);
    if (stat_align[0]) fail("slip: write naming a symbol before the correction applied");
    if (!stat_align[1]) fail("slip: write naming a symbol before the correction not refused");
    for (j0 = base; j0 < n_got; j0 = j0 + 1)
      if (got_lock[j0]) fail($sformatf("slip: job %0d locked", j0));

    // the same write naming a symbol after the correction is taken
    a1 = n_got - 1;
    talign(got_frm[a1], got_sym[a1], 5);
    wait_jobs(2 * LFRAME + 2);
    j0 = first_start(a1 + 1);
    if (j0 < 0) fail("slip: no frame start after the write that follows the correction");
    else check_aligned(j0, n_got - 1, a1, 5, "after the correction");
    if (!stat_align[0] || stat_align[1]) fail("slip: status after the accepted write");

    check_tags();

    $display("FIGURE gi align jobs %0d frame starts %0d", n_got, starts);
    finish_test();
  end

endmodule
