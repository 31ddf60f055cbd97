// ============================================================================
// tb_gi_win_slip.sv : acquisition P1 timing check and FEF phase
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_win_slip;

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam MAX_FFT_LOG2 = 13;
  localparam LOG2 = 10;
  localparam N = 1 << LOG2;
  localparam G = 128;
  localparam NG = N + G;
  localparam WADV = 64;
  localparam NP2 = 2;
  localparam P1_LEN = 2048;
  localparam FLEN = P1_LEN + 20 * NG;
  localparam DET_LAT = 4810;
  localparam DEC_LAT = 6656;
  localparam STEP_CYC = 5;
  localparam FEFLEN = 5000;
  localparam FEFLEN_LONG = 40000;
  localparam WATCHDOG = 6_000_000;
  localparam [3:0] S2_1K = 4'b0110;

  `include "dv/unit/gi/tb_gi_common.svh"

  reg [CTL_W-1:0] ctl_vec = '0;
  reg [CFG_W-1:0] cfg_vec = '0;
  reg             ctl_restart = 1'b0;
  reg             ctl_win_en = 1'b0;
  reg [     31:0] widx = 32'hFFFF_F000;
  reg p1_det_valid = 0, p1_dec_valid = 0, p1_dec_ok = 0, p1_dec_fef = 0;
  reg found_valid = 0;
  reg trk_win_valid = 0;
  reg signed [15:0] trk_win_off = 0;
  reg [31:0] p1_det_sidx = 0, p1_dec_sidx = 0;
  reg [3:0] p1_dec_s2 = S2_1K;
  wire            job_valid;
  wire [JT_W-1:0] job_tag;
  wire            p1_slip;
  wire            fef_ok;

  bol_gi_win #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2),
      .TAG_W       (JT_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ch_id        (2'd0),
      .ctl_vec      (ctl_vec),
      .cfg_vec      (cfg_vec),
      .cfg_bank     (1'b0),
      .ctl_restart  (ctl_restart),
      .ctl_gen      (2'd1),
      .ctl_win_en   (ctl_win_en),
      .ctl_frq_load (1'b0),
      .widx         (widx),
      .p1_det_valid (p1_det_valid),
      .p1_det_sidx  (p1_det_sidx),
      .p1_dec_valid (p1_dec_valid),
      .p1_dec_ok    (p1_dec_ok),
      .p1_dec_s2    (p1_dec_s2),
      .p1_dec_fef   (p1_dec_fef),
      .p1_dec_sidx  (p1_dec_sidx),
      .found_valid  (found_valid),
      .found_len    (13'(G)),
      .found_log2   (4'(LOG2)),
      .found_sidx   (32'd0),
      .found_moff   (16'sd0),
      .found_p1_ok  (1'b0),
      .found_p1     (32'd0),
      .trk_win_valid(trk_win_valid),
      .trk_win_off  (trk_win_off),
      .trk_probe_done(1'b0),
      .sp_valid     (1'b0),
      .sp_phase     (2'd0),
      .job_valid    (job_valid),
      .job_ready    (1'b1),
      .job_tag      (job_tag),
      .frame_start  (),
      .ev_p1_miss   (),
      .ev_fef       (),
      .fef_ok       (fef_ok),
      .p1_slip      (p1_slip),
      .stat_frm     (),
      .stat_sym     (),
      .stat_off     (),
      .stat_state   (),
      .stat_locked  (),
      .stat_align   (),
      .sp_ok        ()
  );

  `include "dv/unit/gi/tb_gi_win_common.svh"

  integer n_slip = 0;
  integer n_reanchor = 0;
  integer n_jobs = 0;
  always @(posedge clk) begin
    if (rst_n && p1_slip) n_slip = n_slip + 1;
    if (rst_n && dut.chk_reanchor) n_reanchor = n_reanchor + 1;
    if (rst_n && job_valid) n_jobs = n_jobs + 1;
  end

  // window offset of the first job requested after a re-anchor
  reg                awaiting_job = 1'b0;
  reg signed  [15:0] first_woff = 16'sd0;
  always @(posedge clk) begin
    if (rst_n && dut.chk_reanchor) awaiting_job <= 1'b1;
    else if (rst_n && awaiting_job && job_valid) begin
      awaiting_job <= 1'b0;
      first_woff   <= job_tag[JT_WOFF_LSB+:16];
    end
  end

  // a P1 at p, detected and decoded with the latencies of a single path
  task automatic p1_at(input [31:0] p, input bit ok = 1'b1, input bit fef = 1'b0);
    wait_widx(p + DET_LAT);
    detect(p);
    wait_widx(p + DEC_LAT);
    decode(p, ok, fef, S2_1K);
  endtask

  task automatic restart();
    @(posedge clk);
    #0.1;
    ctl_restart = 1'b1;
    @(posedge clk);
    #0.1;
    ctl_restart = 1'b0;
  endtask

  task automatic expect_slips(input integer count, input integer reanchors, input string what);
    repeat (100) @(posedge clk);
    #0.1;
    if (n_slip != count) fail($sformatf("%s: %0d timing slips, expected %0d", what, n_slip, count));
    if (n_reanchor != reanchors)
      fail($sformatf("%s: %0d re-anchors, expected %0d", what, n_reanchor, reanchors));
  endtask

  task automatic set_offset(input integer off);
    @(posedge clk);
    #0.1;
    trk_win_off   = 16'(off);
    trk_win_valid = 1'b1;
    @(posedge clk);
    #0.1;
    trk_win_valid = 1'b0;
  endtask

  reg [31:0] p;

  task automatic fef_phase_case(input integer gap_err, input bit expect_ok, input string what);
    cfg_vec[CFG_LDATA_LSB+:12]  = 0;
    cfg_vec[CFG_FEFINT_LSB+:8]  = 0;
    cfg_vec[CFG_FEFLEN_LSB+:24] = 0;
    restart();
    p = p + FLEN;
    p1_at(p);
    p = p + FLEN;
    p1_at(p, 1'b1, 1'b1);
    cfg_vec[CFG_LDATA_LSB+:12]  = 20 - NP2;
    cfg_vec[CFG_FEFINT_LSB+:8]  = 2;
    cfg_vec[CFG_FEFLEN_LSB+:24] = FEFLEN;
    p = p + FEFLEN + gap_err;
    p1_at(p);
    if (fef_ok) fail($sformatf("%s: phase confirmed before the gate", what));
    p = p + FLEN + 5;
    p1_at(p);
    repeat (100) @(posedge clk);
    #0.1;
    if (fef_ok != expect_ok) fail($sformatf("%s: gi_fef_ok %0d, expected %0d", what, fef_ok, expect_ok));
    cfg_vec[CFG_LDATA_LSB+:12]  = 0;
    cfg_vec[CFG_FEFINT_LSB+:8]  = 0;
    cfg_vec[CFG_FEFLEN_LSB+:24] = 0;
  endtask

  // ==========================================================================
  // Scenario
  // ==========================================================================
  initial begin
    ctl_vec[CTL_WADV_LSB+:13]  = WADV;
    ctl_vec[CTL_CPS_LSB+:16]   = 16'h2200;
    cfg_vec[CFG_NP2_LSB+:4]    = NP2;
    cfg_vec[CFG_KTOT_LSB+:15]  = 853;
    cfg_vec[CFG_LDATA_LSB+:12] = 0;
    cfg_vec[CFG_LOG2_LSB+:4]   = LOG2;
    cfg_vec[CFG_GI_LSB+:13]    = G;

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    ctl_win_en = 1'b1;

    // The guard is known before the first P1, as after the guard search.
    // A next P1 on the grid passes, and later ones are not checked.
    @(posedge clk);
    #0.1;
    found_valid = 1'b1;
    @(posedge clk);
    #0.1;
    found_valid = 1'b0;
    p = widx + 100;
    p1_at(p);
    p = p + FLEN;
    p1_at(p);
    expect_slips(0, 0, "next P1 on the grid");
    if (!dut.timing_ok) fail("next P1 on the grid: timing not confirmed");
    p = p + FLEN + 300;
    p1_at(p);
    expect_slips(0, 0, "grid confirmed once");

    // A first P1 487 samples late, with an offset from tracking, then the
    // next one on time: the frame is re-anchored on the later P1 at offset
    // zero, and the P1 after it confirms the new grid.
    restart();
    p = p + FLEN + 487;
    p1_at(p);
    set_offset(-300);
    p = p - 487 + FLEN;
    p1_at(p);
    expect_slips(0, 1, "first P1 late by 487 samples");
    if (dut.off_q != 0) fail("late first P1: offset not cleared at the re-anchor");
    wait_widx(p + DEC_LAT + 2 * NG);
    if (awaiting_job || (first_woff != 0))
      fail($sformatf("late first P1: first job after the re-anchor at offset %0d", first_woff));
    p = p + FLEN;
    p1_at(p);
    expect_slips(0, 1, "P1 on the re-anchored grid");
    if (!dut.timing_ok) fail("P1 on the re-anchored grid: timing not confirmed");

    // a P1 within the guard of the grid passes
    restart();
    p = p + FLEN;
    p1_at(p);
    p = p + FLEN - 100;
    p1_at(p);
    expect_slips(0, 1, "next P1 100 samples early");
    if (!dut.timing_ok) fail("next P1 100 samples early: timing not confirmed");

    // a failed decode in the frame moves the grid by the P1 it stood for
    restart();
    p = p + FLEN;
    p1_at(p);
    p = p + FLEN;
    p1_at(p, 1'b0);
    p = p + FLEN;
    p1_at(p);
    expect_slips(0, 1, "next P1 after a failed decode");
    if (!dut.timing_ok) fail("next P1 after a failed decode: timing not confirmed");

    // a P1 off both grids after a failed decode re-anchors
    restart();
    p = p + FLEN;
    p1_at(p);
    p = p + FLEN;
    p1_at(p, 1'b0);
    p = p + FLEN + 600;
    p1_at(p);
    expect_slips(0, 2, "next P1 600 samples late after a failed decode");

    // a late first P1 with a failed decode in its frame is still refuted
    restart();
    p = p + FLEN + 487;
    p1_at(p);
    p = p - 487 + FLEN;
    p1_at(p, 1'b0);
    p = p + FLEN;
    p1_at(p);
    expect_slips(0, 3, "late first P1 and a failed decode");

    // A late first P1 followed by a FEF P1: the FEF part starts on the grid
    // of the T2 frame, so its P1 refutes the first. The T2 P1 after the FEF
    // part starts a frame that the next T2 P1 confirms.
    restart();
    p = p + FLEN + 487;
    p1_at(p);
    p = p - 487 + FLEN;
    p1_at(p, 1'b1, 1'b1);
    expect_slips(0, 4, "late first P1 and a FEF P1");
    p = p + FEFLEN;
    p1_at(p);
    p = p + FLEN;
    p1_at(p);
    expect_slips(0, 4, "T2 P1 after the FEF part");
    if (!dut.timing_ok) fail("T2 P1 after the FEF part: timing not confirmed");

    // a FEF P1 on the grid confirms the timing
    restart();
    p = p + FLEN;
    p1_at(p);
    p = p + FLEN;
    p1_at(p, 1'b1, 1'b1);
    expect_slips(0, 4, "FEF P1 on the grid");
    if (!dut.timing_ok) fail("FEF P1 on the grid: timing not confirmed");

    // The P1 of a long FEF part is missed while the windows run on into it.
    // The T2 P1 after it re-anchors the frame, and the next confirms it.
    restart();
    p = p + FLEN;
    p1_at(p);
    p = p + FLEN + FEFLEN_LONG;
    p1_at(p);
    expect_slips(0, 5, "T2 P1 after a missed FEF P1");
    p = p + FLEN;
    p1_at(p);
    expect_slips(0, 5, "T2 P1 on the re-anchored grid");
    if (!dut.timing_ok) fail("T2 P1 on the re-anchored grid: timing not confirmed");

    // two FEF P1s missed in a row re-anchor twice and no more
    restart();
    p = p + FLEN;
    p1_at(p);
    p = p + FLEN + FEFLEN;
    p1_at(p);
    p = p + FLEN + FEFLEN;
    p1_at(p);
    p = p + FLEN;
    p1_at(p, 1'b1, 1'b1);
    expect_slips(0, 7, "two FEF P1s missed in a row");
    if (!dut.timing_ok) fail("two FEF P1s missed in a row: timing not confirmed");

    // a P1 timing that moves by 700 samples at every frame is a slip at
    // the third refutation
    restart();
    p = p + FLEN;
    p1_at(p);
    p = p + FLEN + 700;
    p1_at(p);
    expect_slips(0, 8, "first P1 refuted by 700 samples");
    p = p + FLEN + 700;
    p1_at(p);
    expect_slips(0, 9, "second P1 refuted by 700 samples");
    p = p + FLEN + 700;
    p1_at(p);
    expect_slips(1, 9, "third P1 refuted by 700 samples");

    // FEF phase from an acquisition FEF P1. The configuration arrives while
    // the windows wait out the FEF part, the next T2 P1 lies CFG_FEFLEN after
    // the FEF P1, and the gate of the first locked frame takes a T2 P1.
    fef_phase_case(0, 1'b1, "FEF phase from an acquisition FEF P1");
    // a T2 P1 500 samples off CFG_FEFLEN after the FEF P1 confirms nothing
    fef_phase_case(500, 1'b0, "T2 P1 off CFG_FEFLEN");

    if (n_jobs == 0) fail("no windows issued");
    $display("FIGURE gi P1 timing check slips %0d re-anchors %0d", n_slip, n_reanchor);
    finish_test();
  end

endmodule
