// ============================================================================
// tb_gi_win_hold.sv : late windows after a held job port
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_win_hold;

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
  localparam STEP_CYC = 5;
  localparam WATCHDOG = 4_000_000;
  localparam MAXJ = 256;

  // symbol times for which the port is held
  localparam HOLD_SYM = 17;

  integer seed = 13;

  `include "dv/unit/gi/tb_gi_common.svh"
  `include "dv/unit/gi/tb_gi_win_harness.svh"
  `include "dv/unit/gi/tb_gi_win_common.svh"
  `include "dv/unit/gi/tb_gi_win_jobs.svh"

  // ==========================================================================
  // Scenario
  // ==========================================================================
  // Locked 1K frames on an 8K build. The job port is held for 17 symbol
  // times from the middle of a symbol, so the windows behind the held job
  // end up to 18,500 samples before the write index, past MAX_FFT and past
  // the ring. Every one of them must still be requested, in order and with
  // no discontinuity, for the transform to load or drop.
  reg [31:0] p, f, e, hold_at, stale_f;
  integer frm, first_fresh;

  initial begin
    start_windows();
    cfg_vec[CFG_LDATA_LSB+:12] = LDATA;
    cfg_vec[CFG_FC_LSB]        = 1'b1;

    p = widx + 100;
    decode(p, 1, 0, S2_1K);
    f = p + P1_LEN;
    add_frame(f, NSYM, 1, 0, 1, 1);
    hold_at = f + NSYM * NG + P1_LEN + 3 * NG + NG / 2;

    // every later P1 on the flywheel, decoded as it would arrive
    for (frm = 2; frm <= 6; frm = frm + 1) begin
      e = f + NSYM * NG;
      wait_widx(e + P1_LEN + 100);
      decode(e, 1, 0, S2_1K);
      f = e + P1_LEN;
      add_frame(f, NSYM, frm, 0, 1, 0);
    end
    wait_jobs(n_exp, 1_000_000);
    if (n_got != n_exp) fail($sformatf("%0d jobs after the hold, expected %0d", n_got, n_exp));
    $display("FIGURE gi held port jobs checked %0d frame starts %0d misses %0d", n_got, n_start,
             n_miss);

    // Windows off, then on with a reference decoded 8,192 samples and more
    // before: the windows that ended more than MAX_FFT samples back are
    // skipped, and the first one requested carries JT_DISC. Window 3 ended
    // 300 samples short of MAX_FFT back and started 724 samples beyond it,
    // inside the reach of the overrun check, so it is requested.
    ctl_win_en = 1'b0;
    wait (stat_state == 3'd0);
    p = widx + 100;
    decode(p, 1, 0, S2_1K);
    stale_f = p + P1_LEN;
    wait_widx(stale_f + G - WADV + N + MAX_FFT + 3 * NG - 300);
    ctl_win_en  = 1'b1;
    first_fresh = 3;
    exp_idle    = 1'b1;
    add_symbols(stale_f, first_fresh, NSYM - first_fresh, 7, 1'b0, 1'b1, 1'b1);
    wait_jobs(n_exp, 200_000);

    if (n_got != n_exp) fail($sformatf("%0d jobs, expected %0d", n_got, n_exp));
    $display("FIGURE gi catch-up jobs checked %0d", n_got);
    finish_test();
  end

  // port held for HOLD_SYM symbol times from the middle of symbol 3 of frame 2
  initial begin
    wait (rst_n);
    @(posedge clk);
    #0.1;
    wait (hold_at != 0);
    wait_widx(hold_at);
    port_held = 1'b1;
    wait_widx(hold_at + HOLD_SYM * NG);
    port_held = 1'b0;
  end

endmodule
