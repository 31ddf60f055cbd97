// ============================================================================
// tb_gi_win_catch_32k.sv : catch-up from an old reference on a 32K build
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_win_catch_32k;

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

  integer seed = 19;

  `include "dv/unit/gi/tb_gi_common.svh"
  `include "dv/unit/gi/tb_gi_win_harness.svh"
  `include "dv/unit/gi/tb_gi_win_common.svh"
  `include "dv/unit/gi/tb_gi_win_jobs.svh"
  `include "dv/unit/gi/tb_gi_win_reach.svh"

  // ==========================================================================
  // Scenario
  // ==========================================================================
  // Windows are enabled long after the reference P1, when window 1 of the
  // frame ended 40 samples short of MAX_FFT before the write index, so it
  // started beyond the reach of the overrun check. Every window requested
  // must start within that reach when its job is taken. Windows that
  // started more than MAX_FFT back are skipped, so window 2 is the first
  // one requested and carries JT_DISC.
  reg [31:0] p, f;
  integer first_fresh;

  initial begin
    start_windows();
    ctl_win_en = 1'b0;
    cfg_vec[CFG_LDATA_LSB+:12] = LDATA;
    cfg_vec[CFG_FC_LSB]        = 1'b1;

    p = widx + 100;
    decode(p, 1, 0, S2_32K);
    f = p + P1_LEN;
    wait_widx(f + NG + G - WADV + N + MAX_FFT - 40);
    ctl_win_en  = 1'b1;
    first_fresh = 2;
    add_symbols(f, first_fresh, NSYM - first_fresh, 1, 1'b0, 1'b1, 1'b1);
    wait_jobs(n_exp, 200_000);

    if (n_got != n_exp) fail($sformatf("%0d jobs, expected %0d", n_got, n_exp));
    $display("FIGURE gi catch-up 32K jobs checked %0d oldest start %0d samples back", n_got,
             max_age);
    finish_test();
  end

endmodule
