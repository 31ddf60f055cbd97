// ============================================================================
// tb_gi_win_acqgrid.sv : acquisition windows on the guard-interval grid
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_win_acqgrid;

  `include "dv/unit/gi/tb_gi_win_set_1k.svh"

  // guard-interval grid against the P1 timing of the first frame
  localparam GRID = 20;

  integer seed = 11;

  `include "dv/unit/gi/tb_gi_common.svh"
  `include "dv/unit/gi/tb_gi_win_harness.svh"
  `include "dv/unit/gi/tb_gi_win_common.svh"
  `include "dv/unit/gi/tb_gi_win_jobs.svh"
  `include "dv/unit/gi/tb_gi_win_p1det.svh"

  // ==========================================================================
  // Scenario
  // ==========================================================================
  // The guard is found with its mean grid 20 samples after the P1 timing of
  // the last P1 detected. The P1 timing then wanders by tens of samples from
  // frame to frame, as under a 0 dB echo inside the guard. The P2 and data
  // windows of both acquisition frames and of the locked frames must stay on
  // the guard-interval grid, the first locked frame included, with no
  // offset from the tracking model.
  reg [31:0] p[0:7];
  reg [31:0] grid;
  integer i, count, place;
  initial begin
    p[0] = widx + 100;
    p[1] = p[0] + FRAME - 30;
    p[2] = p[1] + FRAME + 25;
    p[3] = p[2] + FRAME - 10;
    p[4] = p[3] + FRAME + 24;
    p[5] = p[4] + FRAME - 18;

    // the run's last peak and its mean, three symbols into the frame of p[0]
    found_sidx  = p[0] + P1_LEN + 3 * NG + GRID + 7;
    found_moff  = -7;
    found_p1    = p[0];
    found_p1_ok = 1'b1;

    start_windows();
    cfg_vec[CFG_FC_LSB] = 1'b1;
    for (i = 0; i <= 5; i = i + 1) send_p1(p[i]);

    // two acquisition frames, the second started by a P1 30 samples early
    grid = p[0] + P1_LEN + GRID;
    add_frame(grid, ended(grid, 0, p[1] + DET_LAT), 1, 0, 0, 1);
    add_frame(grid + FRAME, ended(grid + FRAME, 0, p[2] + DET_LAT), 2, 0, 0, 0);

    // configuration loaded before the decode of p[2], whose frame is the
    // first locked one, 25 samples late on the acquisition grid, which is
    // within the carry bound of half the guard
    wait_widx(p[2] + DET_LAT + 10);
    load_config(0, 0);
    for (i = 2; i <= 4; i = i + 1) add_frame(grid + i * FRAME, NP2 + LDATA, i + 1, 1, 1, 0);

    wait_widx(p[2] + DEC_LAT + 100);
    place = GRID + 30 - 25;
    if ($signed(stat_off) != place)
      fail($sformatf("window place %0d in the first locked frame, %0d expected", $signed(stat_off),
                     place));
    add_frame(grid + 5 * FRAME, ended(grid + 5 * FRAME, 0, p[5] + DEC_LAT + 100), 6, 1, 1, 0);
    wait_widx(p[5] + DEC_LAT + 100);
    count = n_exp;
    wait_jobs(count, 400000);
    place = GRID + 30 - 25 + 10 - 24 + 18;
    if ($signed(stat_off) != place)
      fail($sformatf("window place %0d at the end, %0d expected", $signed(stat_off), place));

    if (n_miss != 0 || n_fef != 0) fail($sformatf("%0d misses (0) %0d FEF (0)", n_miss, n_fef));
    if (n_got != n_exp) fail($sformatf("%0d jobs, expected %0d", n_got, n_exp));
    $display("FIGURE gi acquisition grid jobs checked %0d frame starts %0d", n_got, n_start);
    finish_test();
  end

endmodule
