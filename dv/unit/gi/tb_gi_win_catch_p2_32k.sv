// ============================================================================
// tb_gi_win_catch_p2_32k.sv : P2 window kept after a 32K guard decision
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_win_catch_p2_32k;

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam MAX_FFT_LOG2 = 15;
  localparam LOG2 = 15;
  localparam G = 4096;
  localparam WADV = 16;
  localparam CPS = 16'h2200;
  localparam KTOT = 27841;
  localparam NP2 = 1;
  localparam LDATA = 3;
  localparam STEP_CYC = 2;
  localparam WATCHDOG = 2_000_000;
  localparam MAXJ = 16;

  integer seed = 23;

  `include "dv/unit/gi/tb_gi_common.svh"
  `include "dv/unit/gi/tb_gi_win_harness.svh"
  `include "dv/unit/gi/tb_gi_win_common.svh"
  `include "dv/unit/gi/tb_gi_win_jobs.svh"
  `include "dv/unit/gi/tb_gi_win_reach.svh"

  // windows on this many samples after the P2 window ended
  localparam ENABLE_LATE = 8000;

  // ==========================================================================
  // Scenario
  // ==========================================================================
  // An acquisition frame at 32K, guard 1/8, whose guard is decided on its P2
  // symbol. The decision and the enable of the windows come after the P2
  // window has closed, so the frame starts from its P1 as an old reference.
  // The P2 window started about N + 8,000 samples back, inside the reach of
  // the overrun check, and must be requested with JT_DISC, followed by the
  // data windows.
  reg [31:0] p, f;

  initial begin
    start_windows();
    ctl_win_en = 1'b0;

    p = widx + 100;
    decode(p, 1, 0, S2_32K);
    f = p + P1_LEN;
    wait_widx(f + G - WADV + N + ENABLE_LATE);
    ctl_win_en = 1'b1;
    add_symbols(f, 0, NSYM, 1, 1'b0, 1'b0, 1'b1);
    wait_jobs(n_exp, 400_000);

    if (n_got != n_exp) fail($sformatf("%0d jobs, expected %0d", n_got, n_exp));
    $display("FIGURE gi catch-up P2 32K jobs checked %0d oldest start %0d samples back", n_got,
             max_age);
    finish_test();
  end

endmodule
