// ============================================================================
// tb_gi_win_fef_32k.sv : 32K T2 P1s after short FEF parts
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_win_fef_32k;

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam MAX_FFT_LOG2 = 15;
  localparam LOG2 = 15;
  localparam G = 256;
  localparam WADV = 16;
  localparam CPS = 16'h2200;
  localparam KTOT = 27841;
  localparam NP2 = 1;
  localparam LDATA = 2;
  localparam FEFLEN = 8940;
  localparam STEP_CYC = 2;
  localparam WATCHDOG = 3_000_000;
  localparam MAXJ = 64;

  integer seed = 17;

  `include "dv/unit/gi/tb_gi_common.svh"
  `include "dv/unit/gi/tb_gi_win_harness.svh"
  `include "dv/unit/gi/tb_gi_win_common.svh"
  `include "dv/unit/gi/tb_gi_win_jobs.svh"

  // ==========================================================================
  // Scenario
  // ==========================================================================
  // 32K frames, guard 1/128, with a FEF part of 8,940 samples after every
  // second T2 frame, far shorter than N + N_G. The T2 P1 after each FEF part
  // must start a frame, in acquisition and at the gate alike. A failed
  // decode 3,000 samples before a T2 P1 must not drop that P1 either.
  integer win_base = 0;
  reg [31:0] p, f, e;

  // detection and decode at their usual distances from the P1 start
  task automatic p1_at(input [31:0] sidx, input bit ok, input bit fef);
    wait_widx(sidx + 4810);
    detect(sidx);
    wait_widx(sidx + 8600);
    decode(sidx, ok, fef, fef ? S2_FEF : S2_32K);
  endtask

  initial begin
    start_windows();

    // acquisition frame 1 ends in a FEF P1, which stops the windows
    p = widx + 100;
    decode(p, 1, 0, S2_32K);
    f = p + P1_LEN;
    add_frame(f, NSYM, 1, 0, 0, 1);
    p = f + NSYM * NG;
    p1_at(p, 1, 1);

    // the T2 P1 after the FEF part starts acquisition frame 2
    p = p + FEFLEN;
    p1_at(p, 1, 0);
    f = p + P1_LEN;
    add_frame(f, NSYM, 2, 0, 0, 1);
    wait_widx(f + NG);
    load_config(2, FEFLEN);

    // frame 3, locked
    p = f + NSYM * NG;
    p1_at(p, 1, 0);
    f = p + P1_LEN;
    add_frame(f, NSYM, 3, 1, 1, 0);

    // frame 3 ends in the FEF slot whose P1 the gate takes
    e = f + NSYM * NG;
    p1_at(e + 3, 1, 1);
    win_base = win_base + 3;

    // the T2 P1 after the FEF part is taken by its gate
    p = e + 3 + FEFLEN;
    p1_at(p, 1, 0);
    f = p + P1_LEN;
    add_frame(f - win_base, NSYM, 4, 1, 1, 1);

    // a failed decode 3,000 samples before the next T2 P1
    e = f + NSYM * NG;
    wait_widx(e + 1000);
    detect(e - 3000);
    wait_widx(e + 1500);
    decode(e - 3000, 0, 0, S2_FEF);
    p1_at(e, 1, 0);
    f = e + P1_LEN;
    add_frame(f - win_base, NSYM, 5, 1, 1, 0);
    wait_jobs(n_exp, 400000);

    if (n_miss != 0 || n_fef != 2)
      fail($sformatf("events: %0d misses (0) %0d FEF (2)", n_miss, n_fef));
    if (!fef_ok) fail("FEF phase not confirmed");
    if (n_got != n_exp) fail($sformatf("%0d jobs, expected %0d", n_got, n_exp));
    $display("FIGURE gi FEF 32K jobs checked %0d frame starts %0d misses %0d FEF %0d", n_got,
             n_start, n_miss, n_fef);
    finish_test();
  end

endmodule
