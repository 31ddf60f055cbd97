// ============================================================================
// tb_gi_win_fef.sv : flywheel FEF phase before and after its confirmation
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_win_fef;

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam MAX_FFT_LOG2 = 13;
  localparam LOG2 = 10;
  localparam G = 128;
  localparam WADV = 16;
  localparam CPS = 16'h2200;
  localparam KTOT = 853;
  localparam NP2 = 2;
  localparam LDATA = 3;
  localparam FEFLEN = 20000;
  localparam STEP_CYC = 5;
  localparam WATCHDOG = 3_000_000;
  localparam MAXJ = 256;

  integer seed = 5;

  `include "dv/unit/gi/tb_gi_common.svh"
  `include "dv/unit/gi/tb_gi_win_harness.svh"
  `include "dv/unit/gi/tb_gi_win_common.svh"
  `include "dv/unit/gi/tb_gi_win_jobs.svh"

  // ==========================================================================
  // Scenario
  // ==========================================================================
  // FEF parts follow every second T2 frame. The acquisition sees no FEF P1, so
  // the flywheel starts from a guessed phase that is one frame late.
  reg [31:0] p, f, e;
  integer starts;

  // window base moved by every P1 that a gate takes, by its distance from
  // the gate centre
  integer win_base = 0;
  initial begin
    start_windows();

    // acquisition frame 1, the full configuration loads mid-frame
    p = widx + 100;
    decode(p, 1, 0, S2_1K);
    f = p + P1_LEN;
    add_frame(f, 3, 1, 0, 0, 1);
    wait_widx(f + NG);
    load_config(2, FEFLEN);
    wait_widx(f + 2 * NG + G - WADV + N + 50);
    p = f + 3 * NG + 600;
    detect(p);
    wait_widx(f + 3 * NG + G - WADV + N + 200);
    decode(p, 1, 0, S2_1K);

    // frame 2, locked, the first the flywheel counts
    f = p + P1_LEN;
    add_frame(f, 5, 2, 1, 1, 0);

    // Its gate is a FEF slot that the guessed count takes for a T2 slot, and
    // the FEF P1 is missed. No window may be released into the FEF part.
    e = f + 5 * NG;
    wait_widx(e + G + GATE_CLOSE + 10);
    if (n_miss != 1 || n_fef != 0) fail("unconfirmed gate: one miss and no FEF event");
    if (fef_ok) fail("phase confirmed without a FEF P1");
    starts = n_start;

    // A FEF P1 decoded outside any gate, inside the FEF part, confirms nothing
    decode(e + 12000, 1, 1, S2_1K);
    wait_widx(e + FEFLEN - 100);
    if (fef_ok) fail("phase confirmed by a FEF P1 outside a gate");
    if (n_start != starts) fail("frame started inside the FEF part");

    // frame 3 starts from the next decoded T2 P1, after the FEF part
    p = e + FEFLEN;
    wait_widx(p + P1_LEN + 100);
    decode(p, 1, 0, S2_1K);
    f = p + P1_LEN;
    add_frame(f, 5, 3, 1, 1, 1);

    // frame 3 ends in a T2 slot with its P1 in the gate
    e = f + 5 * NG;
    wait_widx(e + P1_LEN + 100);
    decode(e + 4, 1, 0, S2_1K);
    win_base = win_base + 4;
    f = e + 4 + P1_LEN;
    add_frame(f - win_base, 5, 4, 1, 1, 0);

    // frame 4 ends in the FEF slot, whose P1 the gate takes: phase confirmed
    e = f + 5 * NG;
    wait_widx(e + P1_LEN + 100);
    if (fef_ok) fail("phase confirmed before the FEF P1 in a gate");
    decode(e - 6, 1, 1, S2_1K);
    wait_widx(e + P1_LEN + 200);
    if (!fef_ok) fail("FEF P1 in a gate does not confirm the phase");
    e = e - 6 + FEFLEN;
    wait_widx(e + P1_LEN + 100);
    decode(e + 2, 1, 0, S2_1K);
    win_base = win_base - 6 + 2;
    f = e + 2 + P1_LEN;
    add_frame(f - win_base, 5, 5, 1, 1, 1);

    // frame 5 ends in a T2 slot with its P1 in the gate
    e = f + 5 * NG;
    wait_widx(e + P1_LEN + 100);
    decode(e, 1, 0, S2_1K);
    f = e + P1_LEN;
    add_frame(f - win_base, 5, 6, 1, 1, 0);

    // frame 6 ends in the FEF slot with its P1 missed: the flywheel rides
    // through the FEF part to the T2 gate at e + CFG_FEFLEN
    e = f + 5 * NG;
    wait_widx(e + G + GATE_CLOSE + 10);
    if (n_miss != 2 || n_fef != 2) fail("confirmed FEF slot: miss and FEF events");
    e = e + FEFLEN;
    wait_widx(e + P1_LEN + 100);
    decode(e + 9, 1, 0, S2_1K);
    win_base = win_base + 9;
    f = e + 9 + P1_LEN;
    add_frame(f - win_base, 5, 7, 1, 1, 1);
    wait_jobs(n_exp, 400000);
    if (!fef_ok) fail("phase lost without a restart");

    if (n_got != n_exp) fail($sformatf("%0d jobs, expected %0d", n_got, n_exp));
    $display("FIGURE gi FEF phase jobs checked %0d frame starts %0d misses %0d FEF %0d", n_got,
             n_start, n_miss, n_fef);
    finish_test();
  end

endmodule
