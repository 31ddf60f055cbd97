// ============================================================================
// tb_gi_win_catch_late_32k.sv : catch-up that keeps a closed 32K P2
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_win_catch_late_32k;

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam MAX_FFT_LOG2 = 15;
  localparam LOG2 = 15;
  localparam G = 256;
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

  // samples by which the P2 window has ended when the windows are enabled
  localparam LATE = 4096;

  // ==========================================================================
  // Scenario
  // ==========================================================================
  // Windows are enabled after the P2 window of the reference frame has
  // closed, with its start N + LATE samples back and well inside the reach
  // of the overrun check. The P2 is the only symbol of a 32K frame that
  // reaches the L1 port, so it must be requested and carry JT_DISC. A
  // catch-up that skips it moves the flag to a data symbol of the
  // acquisition configuration, which leaves on no port.
  reg [31:0] p, f;

  initial begin
    start_windows();
    ctl_win_en = 1'b0;
    cfg_vec[CFG_LDATA_LSB+:12] = LDATA;
    cfg_vec[CFG_FC_LSB]        = 1'b1;

    p = widx + 100;
    decode(p, 1, 0, S2_32K);
    f = p + P1_LEN;
    wait_widx(f + G - WADV + N + LATE);
    ctl_win_en = 1'b1;
    add_frame(f, NSYM, 1, 1'b0, 1'b1, 1'b1);
    wait_jobs(n_exp, 200_000);

    if (n_got != n_exp) fail($sformatf("%0d jobs, expected %0d", n_got, n_exp));
    $display("FIGURE gi catch-up 32K P2 jobs checked %0d oldest start %0d samples back", n_got,
             max_age);
    finish_test();
  end

endmodule
