// ============================================================================
// tb_gi_win_acqmiss.sv : acquisition grid across a missed P1 or FEF part
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_win_acqmiss;

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  // ==========================================================================
  // Settings
  // ==========================================================================
`ifdef TB_16K
  localparam MAX_FFT_LOG2 = 14;
  localparam LOG2 = 14;
  localparam G = 4096;
  localparam KTOT = 13921;
  localparam [3:0] S2_T2 = 4'b1000;
  localparam WATCHDOG = 12_000_000;
`elsif TB_2K
  localparam MAX_FFT_LOG2 = 13;
  localparam LOG2 = 11;
  localparam G = 256;
  localparam KTOT = 1705;
  localparam [3:0] S2_T2 = 4'b0000;
  localparam WATCHDOG = 3_000_000;
`else
  localparam MAX_FFT_LOG2 = 13;
  localparam LOG2 = 10;
  localparam G = 128;
  localparam KTOT = 853;
  localparam [3:0] S2_T2 = 4'b0110;
  localparam WATCHDOG = 3_000_000;
`endif
  localparam WADV = 16;
  localparam CPS = 16'h2200;
  localparam NP2 = 2;
  localparam LDATA = 6;
  localparam STEP_CYC = 2;

  // P1 detector latencies from the P1 start, in samples
  localparam DET_LAT = 4790;
  localparam DEC_LAT = DET_LAT + 1867;

  // guard-interval grid against the P1 timing of the first frame
  localparam GRID = -20;
  localparam TOL = G / 4;

  integer seed = 23;

  `include "dv/unit/gi/tb_gi_common.svh"
  `include "dv/unit/gi/tb_gi_win_harness.svh"
  `include "dv/unit/gi/tb_gi_win_common.svh"

  // ==========================================================================
  // P1 detector model
  // ==========================================================================
  // Each listed P1 lies w samples from the start t of its true frame or FEF
  // part. An undetected P1 is not listed.
  localparam NP = 8;
  reg     [31:0] p1_t    [0:NP-1];
  reg     [31:0] p1_s    [0:NP-1];
  reg            p1_fef  [0:NP-1];
  integer        n_p1 = 0;
  integer        n_det = 0;
  integer        n_dec = 0;
  integer        last_dec = -1;

  always @(posedge clk) begin
    p1_det_valid <= 1'b0;
    p1_dec_valid <= 1'b0;
    if (n_det < n_p1 && $signed(widx - (p1_s[n_det] + DET_LAT)) >= 0) begin
      p1_det_valid <= 1'b1;
      p1_det_sidx  <= p1_s[n_det];
      n_det = n_det + 1;
    end else if (n_dec < n_det && $signed(widx - (p1_s[n_dec] + DEC_LAT)) >= 0) begin
      p1_dec_valid <= 1'b1;
      p1_dec_ok    <= 1'b1;
      p1_dec_fef   <= p1_fef[n_dec];
      p1_dec_s2    <= p1_fef[n_dec] ? S2_FEF : S2_T2;
      p1_dec_sidx  <= p1_s[n_dec];
      if (!p1_fef[n_dec]) last_dec = n_dec;
      n_dec = n_dec + 1;
    end
  end

  task automatic add_p1(input [31:0] t, input integer w, input bit fef);
    p1_t[n_p1]   = t;
    p1_s[n_p1]   = t + w;
    p1_fef[n_p1] = fef;
    n_p1         = n_p1 + 1;
  endtask

  // ==========================================================================
  // Window monitor
  // ==========================================================================
  // Every window of the first NSYM symbols of a frame must lie within G / 4
  // of the guard-interval grid of its true frame or of the P1 timing of the
  // P1 that started it. Symbols past NSYM belong to a frame whose P1 was
  // not detected and are only counted.
  integer frame_p1[0:255];
  integer n_checked = 0, n_past = 0, worst = 0;
  integer i_p1, k_sym, err_grid, err_p1, err_min;
  reg [31:0] wstart;

  always @(posedge clk) begin
    if (rst_n && frame_start) frame_p1[dut.frm_q] = last_dec;
    if (rst_n && job_valid && job_ready && !job_is_probe) begin
      i_p1   = frame_p1[job_tag[JT_FRM_LSB+:FRM_W]];
      k_sym  = job_tag[JT_SYM_LSB+:SYM_W];
      wstart = job_tag[JT_WSTART_LSB+:SIDX_W];
      if (k_sym >= NSYM) begin
        n_past = n_past + 1;
      end else begin
        err_grid = $signed(wstart - (p1_t[i_p1] + P1_LEN + GRID + k_sym * NG + G - WADV));
        err_p1   = $signed(wstart - (p1_s[i_p1] + P1_LEN + k_sym * NG + G - WADV));
        err_grid = (err_grid < 0) ? -err_grid : err_grid;
        err_p1   = (err_p1 < 0) ? -err_p1 : err_p1;
        err_min  = (err_grid < err_p1) ? err_grid : err_p1;
        if (err_min > worst) worst = err_min;
        if (err_min > TOL)
          fail($sformatf("frame %0d (P1 %0d) symbol %0d: window %0d off the grid, %0d off the P1",
                         job_tag[JT_FRM_LSB+:FRM_W], i_p1, k_sym, err_grid, err_p1));
        n_checked = n_checked + 1;
      end
    end
  end

  // ==========================================================================
  // Scenario
  // ==========================================================================
`ifdef TB_FEF
  // A FEF part of 7 periods and 100 samples follows the second frame, so the
  // T2 P1 after it lies 100 samples plus its wander from the symbol grid of
  // the frames before. That frame starts from the wait after the FEF P1.
  localparam FEFLEN = 7 * NG + 100;
  localparam NFRAME = 5;
  localparam NPROBE = 5;
`else
  // The P1 of the fourth frame is not detected, so the third frame counts
  // on, and the P1 of the fifth frame lies 2,048 samples plus its wander
  // from that frame's symbol grid. With TB_LOCK that P1 starts the first
  // locked frame, and neither it nor the frame after it is probed.
  localparam NFRAME = 5;
`ifdef TB_LOCK
  localparam NPROBE = 3;
`else
  localparam NPROBE = 5;
`endif
`endif
  reg [31:0] t0;
  integer done_at;

  initial begin
    t0 = widx + 100;
    add_p1(t0, 0, 0);
    add_p1(t0 + FRAME, -10, 0);
`ifdef TB_FEF
    add_p1(t0 + 2 * FRAME, 6, 1);
    add_p1(t0 + 2 * FRAME + FEFLEN, 30, 0);
    add_p1(t0 + 3 * FRAME + FEFLEN, 22, 0);
    add_p1(t0 + 4 * FRAME + FEFLEN, 14, 0);
    done_at = t0 + 5 * FRAME + FEFLEN + DEC_LAT;
`else
    add_p1(t0 + 2 * FRAME, 8, 0);
    add_p1(t0 + 4 * FRAME, 30, 0);
    add_p1(t0 + 5 * FRAME, 20, 0);
    done_at = t0 + 6 * FRAME + DEC_LAT;
`endif

    // the run's middle grid, three symbols into the frame of the first P1
    found_sidx  = t0 + P1_LEN + 3 * NG + GRID + 7;
    found_moff  = -7;
    found_p1    = t0;
    found_p1_ok = 1'b1;

    start_windows();
    cfg_vec[CFG_LOG2_LSB+:4] = LOG2;
`ifdef TB_LOCK
    // configuration loaded before the decode after the missed P1, so that
    // P1 starts the first locked frame
    wait_widx(p1_s[3] + DET_LAT + 10);
    load_config(0, 0);
`endif
    wait_widx(done_at);
    repeat (200) @(posedge clk);

    if (n_checked != NFRAME * NSYM)
      fail($sformatf("%0d windows checked, %0d expected", n_checked, NFRAME * NSYM));
    if (n_probe != NPROBE) fail($sformatf("%0d probes, %0d expected", n_probe, NPROBE));
    $display("FIGURE gi acquisition grid across a %s: %0d windows checked, worst %0d samples (%0d allowed), %0d past a frame end",
`ifdef TB_FEF
             "FEF part",
`else
             "missed P1",
`endif
             n_checked, worst, TOL, n_past);
    finish_test();
  end

endmodule
