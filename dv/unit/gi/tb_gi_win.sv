// ============================================================================
// tb_gi_win.sv : frame flywheel, windows and job sequence testbench
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_win;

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
  localparam FEFLEN = 5000;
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
  reg [31:0] p, f, e;
  integer frm;

  // A locked P1 inside its gate moves the window base by its distance from
  // the gate centre, so the windows keep their place across the P1.
  integer win_base = 0;
  initial begin
    start_windows();

    // acquisition frame 1: four windows, the fifth overlaps a detected P1
    p = widx + 100;
    decode(p, 1, 0, S2_1K);
    f = p + P1_LEN;
    add_frame(f, 4, 1, 0, 0, 1);
    wait_widx(f + 3 * NG + G - WADV + N + 50);
    p = f + 4 * NG + 600;
    detect(p);
    wait_widx(f + 4 * NG + G - WADV + N + 200);
    decode(p, 1, 0, S2_1K);

    // acquisition frame 2: the full configuration loads at once mid-frame
    f = p + P1_LEN;
    add_frame(f, 3, 2, 0, 0, 0);
    wait_widx(f + NG);
    load_config(2, FEFLEN);
    wait_widx(f + 2 * NG + G - WADV + N + 50);
    p = f + 3 * NG + 600;
    detect(p);
    wait_widx(f + 3 * NG + G - WADV + N + 200);
    decode(p, 1, 0, S2_1K);

    // frame 3, locked: five symbols, then a T2 slot with a decoded P1
    f = p + P1_LEN;
    add_frame(f, 5, 3, 1, 1, 0);
    wait_widx(f + NG);
    set_offset(5);
    e = f + 5 * NG;
    wait_widx(e + P1_LEN + 100);
    decode(e + 7, 1, 0, S2_1K);

    // frame 4: the next gate is a FEF slot with a decoded FEF P1
    win_base = win_base + 7;
    f = e + 7 + P1_LEN;
    add_frame(f - win_base, 5, 4, 1, 1, 0);
    wait_widx(f + 2 * NG);
    set_offset(5);
    e = f + 5 * NG;
    wait_widx(e + P1_LEN + 100);
    decode(e + 3, 1, 1, S2_1K);

    // T2 slot after the FEF part: missed, held windows released at gate close
    win_base = win_base + 3;
    e = e + 3 + FEFLEN;
    f = e + P1_LEN;
    add_frame(f - win_base, 5, 5, 1, 1, 1);
    wait_widx(e + G + GATE_CLOSE + 10);

    // frame 5 ends in a T2 slot with a P1 of another size: a miss
    e = f + 5 * NG;
    wait_widx(e + P1_LEN + 100);
    decode(e + 10, 1, 0, S2_2K);
    f = e + P1_LEN;
    add_frame(f - win_base, 5, 6, 1, 1, 0);
    wait_widx(f + NG);
    set_offset(-3);

    // frame 6 ends in a FEF slot with nothing: a miss, cancelled to the next T2 gate
    e = f + 5 * NG;
    wait_widx(e + G + GATE_CLOSE + 10);
    e = e + FEFLEN;
    wait_widx(e + P1_LEN + 100);
    decode(e - 20, 1, 0, S2_1K);
    win_base = win_base - 20;
    f = e - 20 + P1_LEN;
    add_frame(f - win_base, 5, 7, 1, 1, 1);
    wait_jobs(n_exp, 200000);

    if (n_miss != 3 || n_fef != 2) begin
      errors = errors + 1;
      $display("ERROR events: %0d misses (3) %0d FEF (2)", n_miss, n_fef);
    end

    // reset with a request pending, a decode in the first cycle after reset
    wait (job_valid == 1'b0);
    e = f + 5 * NG;
    wait_widx(e - 300);
    @(posedge clk);
    #0.1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n        = 1'b1;
    p            = widx + 10;
    p1_dec_sidx  = p;
    p1_dec_ok    = 1'b1;
    p1_dec_fef   = 1'b0;
    p1_dec_s2    = S2_1K;
    p1_dec_valid = 1'b1;
    @(posedge clk);
    #0.1;
    p1_dec_valid = 1'b0;
    n_off = 1;
    f = p + P1_LEN;
    exp_idle = 1'b1;
    add_frame(f, 5, 1, 1, 1, 1);
    wait_jobs(n_exp, 200000);

    if (n_got != n_exp) begin
      errors = errors + 1;
      $display("ERROR %0d jobs, expected %0d", n_got, n_exp);
    end
    $display("FIGURE gi windows jobs checked %0d frame starts %0d", n_got, n_start);
    finish_test();
  end

endmodule
