// ============================================================================
// tb_gi_win_fef_s2.sv : T2 P1s after a FEF P1 whose S2 reads 32K
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_win_fef_s2;

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam MAX_FFT_LOG2 = 13;
  localparam LOG2 = 10;
  localparam G = 64;
  localparam WADV = 16;
  localparam CPS = 16'h2200;
  localparam KTOT = 853;
  localparam NP2 = 2;
  localparam LDATA = 5;
  localparam FEFLEN = 8940;
  localparam STEP_CYC = 5;
  localparam WATCHDOG = 3_000_000;
  localparam MAXJ = 256;

  integer seed = 11;

  `include "dv/unit/gi/tb_gi_common.svh"
  `include "dv/unit/gi/tb_gi_win_harness.svh"
  `include "dv/unit/gi/tb_gi_win_common.svh"
  `include "dv/unit/gi/tb_gi_win_jobs.svh"

  // ==========================================================================
  // Scenario
  // ==========================================================================
  // A FEF part follows every second T2 frame. Its P1 has S1 = 010 and S2 =
  // 1111, which would read 32K for a T2 P1, and the next T2 P1 comes 8,940
  // samples later, well inside 32K + N_G.

  // window base moved by every P1 that a gate takes, by its distance from
  // the gate centre
  integer win_base = 0;
  reg [31:0] p, f, e;

  task automatic acq_p1(input [31:0] frame, input bit fef);
    wait_widx(frame + (NSYM - 1) * NG + G - WADV + N + 50);
    p = frame + NSYM * NG;
    detect(p);
    wait_widx(frame + NSYM * NG + G - WADV + N + 200);
    decode(p, 1, fef, fef ? S2_FEF : S2_1K);
  endtask

  initial begin
    start_windows();

    // acquisition frame 1
    p = widx + 100;
    decode(p, 1, 0, S2_1K);
    f = p + P1_LEN;
    add_frame(f, NSYM, 1, 0, 0, 1);
    acq_p1(f, 0);

    // acquisition frame 2 ends in a FEF P1, which stops the windows
    f = p + P1_LEN;
    add_frame(f, NSYM, 2, 0, 0, 0);
    acq_p1(f, 1);

    // the T2 P1 after the FEF part starts acquisition frame 3
    p = p + FEFLEN;
    wait_widx(p + P1_LEN + 100);
    detect(p);
    decode(p, 1, 0, S2_1K);
    f = p + P1_LEN;
    add_frame(f, NSYM, 3, 0, 0, 1);
    wait_widx(f + NG);
    load_config(2, FEFLEN);
    acq_p1(f, 0);

    // frame 4, locked, ends in the FEF slot whose P1 the gate takes
    f = p + P1_LEN;
    add_frame(f, NSYM, 4, 1, 1, 0);
    e = f + NSYM * NG;
    wait_widx(e + P1_LEN + 100);
    decode(e + 3, 1, 1, S2_FEF);
    win_base = win_base + 3;

    // the T2 P1 after the FEF part is taken by its gate
    p = e + 3 + FEFLEN;
    wait_widx(p + P1_LEN + 100);
    decode(p, 1, 0, S2_1K);
    f = p + P1_LEN;
    add_frame(f - win_base, NSYM, 5, 1, 1, 1);

    // frame 5 ends in a T2 slot
    e = f + NSYM * NG;
    wait_widx(e + P1_LEN + 100);
    decode(e - 5, 1, 0, S2_1K);
    win_base = win_base - 5;
    f = e - 5 + P1_LEN;
    add_frame(f - win_base, NSYM, 6, 1, 1, 0);

    // frame 6 ends in the next FEF slot
    e = f + NSYM * NG;
    wait_widx(e + P1_LEN + 100);
    decode(e + 2, 1, 1, S2_FEF);
    win_base = win_base + 2;
    p = e + 2 + FEFLEN;
    wait_widx(p + P1_LEN + 100);
    decode(p, 1, 0, S2_1K);
    f = p + P1_LEN;
    add_frame(f - win_base, NSYM, 7, 1, 1, 1);

    // a failed decode 3,000 samples before the next T2 P1, with the same S2
    e = f + NSYM * NG;
    wait_widx(e - 3000 + P1_LEN + 100);
    decode(e - 3000, 0, 0, S2_FEF);
    wait_widx(e + P1_LEN + 100);
    decode(e, 1, 0, S2_1K);
    f = e + P1_LEN;
    add_frame(f - win_base, NSYM, 8, 1, 1, 0);
    wait_jobs(n_exp, 400000);

    if (n_miss != 0 || n_fef != 3)
      fail($sformatf("events: %0d misses (0) %0d FEF (3)", n_miss, n_fef));
    if (!fef_ok) fail("FEF phase not confirmed");
    if (n_got != n_exp) fail($sformatf("%0d jobs, expected %0d", n_got, n_exp));
    $display("FIGURE gi FEF S2 jobs checked %0d frame starts %0d misses %0d FEF %0d", n_got,
             n_start, n_miss, n_fef);
    finish_test();
  end

endmodule
