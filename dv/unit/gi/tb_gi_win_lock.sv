// ============================================================================
// tb_gi_win_lock.sv : locked windows across P1s that wander and move
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_win_lock;

  `include "dv/unit/gi/tb_gi_win_set_1k.svh"

  integer seed = 7;

  `include "dv/unit/gi/tb_gi_common.svh"
  `include "dv/unit/gi/tb_gi_win_harness.svh"
  `include "dv/unit/gi/tb_gi_win_common.svh"
  `include "dv/unit/gi/tb_gi_win_jobs.svh"
  `include "dv/unit/gi/tb_gi_win_p1det.svh"

  // ==========================================================================
  // Scenario
  // ==========================================================================
  // The P1 timing of the locked frames steps by up to 37 samples, as the
  // detector does when the level steps by 6 dB. Every window must stay on
  // the grid continued from the acquisition, with the offset that the
  // tracking model set. A channel move that the tracking follows keeps that
  // grid, and one that it reads folded is taken from the P1. The status
  // gives the window's place against the frame's own P1 timing.
  reg [31:0] p[0:11];
  reg [31:0] grid, e;
  integer i;
  initial begin
    start_windows();
    cfg_vec[CFG_FC_LSB] = 1'b1;

    p[0] = widx + 100;
    p[1] = p[0] + FRAME - 30;
    p[2] = p[1] + FRAME + 35;
    p[3] = p[2] + FRAME - 37;
    p[4] = p[3] + FRAME + 36;
    p[5] = p[4] + FRAME;
    p[6] = p[5] + FRAME + 50;
    p[7] = p[6] + FRAME + 60;
    p[8] = p[7] + FRAME;
    for (i = 0; i <= 8; i = i + 1) send_p1(p[i]);

    // acquisition frame, offset 6 from the tracking model
    add_frame(p[0] + P1_LEN, ended(p[0] + P1_LEN, 6, p[1] + DET_LAT), 1, 0, 0, 1);
    wait_widx(p[0] + P1_LEN + NG);
    set_offset(6);

    // configuration loaded before the decode of p[1], so its frame is the
    // first locked one, 30 samples early on the acquisition grid
    wait_widx(p[1] + DET_LAT + 10);
    load_config(0, 0);
    grid = p[0] + FRAME + P1_LEN;
    for (i = 1; i <= 5; i = i + 1) add_frame(grid + (i - 1) * FRAME, NP2 + LDATA, i + 1, 1, 1, 0);
    wait_widx(p[2] + P1_LEN + 3 * NG);
    set_offset(7);

    // the channel moves 50 samples late within the frame of p[5], and the
    // tracking model follows it
    wait_widx(p[5] + P1_LEN + 4 * NG);
    set_offset(57);
    add_frame(grid + 5 * FRAME, NP2 + LDATA, 7, 1, 1, 0);

    // a move of 60 more is read folded by a job span of 85 samples, and the
    // next P1 lies further than the guard from the window: the frame of
    // p[7] is placed from its P1 timing
    wait_widx(p[6] + P1_LEN + 4 * NG);
    set_offset(32);
    add_frame(p[7] + P1_LEN - 32, NP2 + LDATA, 8, 1, 1, 0);
    add_frame(p[8] + P1_LEN - 32, NP2 + LDATA, 9, 1, 1, 0);
    wait_widx(p[7] + DEC_LAT + 100);
    if ($signed(stat_off) != 0)
      fail($sformatf("window place %0d after the P1 taken, 0 expected", $signed(stat_off)));

    // a missed P1 keeps the flywheel, and the next one 20 samples early
    // keeps the window
    e = p[8] + FRAME;
    add_frame(e + P1_LEN - 32, NP2 + LDATA, 10, 1, 1, 0);
    wait_widx(e + G + GATE_CLOSE + 10);
    send_p1(e + FRAME - 20);
    add_frame(e + FRAME + P1_LEN - 32, NP2 + LDATA, 11, 1, 1, 0);
    wait_widx(e + FRAME + DEC_LAT + 10);
    wait_jobs(n_exp, 400000);
    if ($signed(stat_off) != 20)
      fail($sformatf("window place %0d at the end, 20 expected", $signed(stat_off)));

    if (n_miss != 1 || n_fef != 0) fail($sformatf("%0d misses (1) %0d FEF (0)", n_miss, n_fef));
    if (n_got != n_exp) fail($sformatf("%0d jobs, expected %0d", n_got, n_exp));
    $display("FIGURE gi locked windows jobs checked %0d frame starts %0d", n_got, n_start);
    finish_test();
  end

endmodule
