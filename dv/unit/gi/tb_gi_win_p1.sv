// ============================================================================
// tb_gi_win_p1.sv : P1 hold and gate with measured P1 latencies
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_win_p1;

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam MAX_FFT_LOG2 = 13;
  localparam LOG2 = 10;
  localparam G = 128;
  localparam WADV = 16;
  localparam CPS = 16'h2100;
  localparam KTOT = 853;
  localparam NP2 = 1;
  localparam LDATA = 2;
  localparam STEP_CYC = 33;
  localparam WATCHDOG = 3_000_000;
  localparam MAXJ = 128;

  // P1 detector latencies at 33 cycles a sample, from the P1 start
  localparam DET_LAT = 4790;
  localparam DEC_LAT = DET_LAT + 61600 / STEP_CYC;

  integer seed = 11;

  `include "dv/unit/gi/tb_gi_common.svh"
  `include "dv/unit/gi/tb_gi_win_harness.svh"
  `include "dv/unit/gi/tb_gi_win_common.svh"

  // ==========================================================================
  // Expected jobs
  // ==========================================================================
  reg [31:0] exp_base[0:MAXJ-1];
  reg [ 7:0] exp_frm [0:MAXJ-1];
  reg [11:0] exp_sym [0:MAXJ-1];
  reg        exp_bank[0:MAXJ-1];
  reg        exp_disc[0:MAXJ-1];

  task automatic add_frame(input [31:0] f, input integer first, input integer count,
                           input integer frm, input bit bank, input bit disc);
    integer k;
    for (k = first; k < first + count; k = k + 1) begin
      exp_base[n_exp] = f + k * NG + G - WADV;
      exp_frm[n_exp]  = frm;
      exp_sym[n_exp]  = k;
      exp_bank[n_exp] = bank;
      exp_disc[n_exp] = disc && (k == 0);
      n_exp           = n_exp + 1;
    end
  endtask

  // probes are paired with their jobs by the harness and counted at the end
  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready && !job_is_probe) begin
      if (n_got >= n_exp) begin
        errors = errors + 1;
        $display("ERROR t=%0d unexpected job frame %0d symbol %0d wstart %h", cycle,
                 job_tag[JT_FRM_LSB+:FRM_W], job_tag[JT_SYM_LSB+:SYM_W],
                 job_tag[JT_WSTART_LSB+:SIDX_W]);
      end else if (job_tag[JT_FRM_LSB+:FRM_W] != exp_frm[n_got]
                   || job_tag[JT_SYM_LSB+:SYM_W] != exp_sym[n_got]
                   || job_tag[JT_STYPE_LSB+:STYPE_W] != ((exp_sym[n_got] < NP2) ? STYPE_P2
                                                                                : STYPE_DATA)
                   || job_tag[JT_BANK_LSB] != exp_bank[n_got]
                   || job_tag[JT_DISC_LSB] != exp_disc[n_got]
                   || job_tag[JT_WSTART_LSB+:SIDX_W] != exp_base[n_got]
                   || job_tag[JT_LOG2_LSB+:4] != LOG2 || job_tag[JT_GI_LSB+:GI_LEN_W] != G) begin
        errors = errors + 1;
        $display("ERROR t=%0d job %0d: frm %0d sym %0d type %0d bank %0d disc %0d wstart %h",
                 cycle, n_got, job_tag[JT_FRM_LSB+:FRM_W], job_tag[JT_SYM_LSB+:SYM_W],
                 job_tag[JT_STYPE_LSB+:STYPE_W], job_tag[JT_BANK_LSB], job_tag[JT_DISC_LSB],
                 job_tag[JT_WSTART_LSB+:SIDX_W]);
        $display("      expected frm %0d sym %0d bank %0d disc %0d wstart %h", exp_frm[n_got],
                 exp_sym[n_got], exp_bank[n_got], exp_disc[n_got], exp_base[n_got]);
      end
      n_got = n_got + 1;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  integer n_miss = 0;
  reg [31:0] miss_widx = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (ev_p1_miss) begin
        n_miss = n_miss + 1;
        miss_widx = widx;
      end
      if (ev_fef) begin
        errors = errors + 1;
        $display("ERROR t=%0d FEF event with no FEF", cycle);
      end
    end
  end

  `include "dv/unit/gi/tb_gi_win_p1det.svh"

  // ==========================================================================
  // Scenario
  // ==========================================================================
  reg [31:0] p[0:9];
  reg [31:0] f, e;
  integer i, count, n_held, echo_delay;
  initial begin
    // channel 1 at generation 1, from 4,096 samples before the index wraps
    ch_id   = 2'd1;
    ctl_gen = 2'd1;
    widx    = 32'hFFFF_F000;
    start_windows();

    // P1 positions: three acquisition frames, then on time, +40, -60 and on
    // time at lock, then a missed P1
    p[0] = widx + 100;
    p[1] = p[0] + FRAME;
    p[2] = p[1] + FRAME;
    p[3] = p[2] + FRAME;
    p[4] = p[3] + FRAME + 40;
    p[5] = p[4] + FRAME - 60;
    p[6] = p[5] + FRAME;
    // with +echo=D every P1 is detected and decoded a second time D samples
    // later, as a 0 dB echo past the guard is, and the jobs must not change
    if (!$value$plusargs("echo=%d", echo_delay)) echo_delay = 0;
    for (i = 0; i <= 6; i = i + 1) begin
      send_p1(p[i]);
      if (echo_delay != 0) send_p1(p[i] + echo_delay);
    end

    // acquisition: each frame runs until the next decode, and a window that
    // reaches past a detected P1 is held and then dropped by the decode
    n_held = 0;
    for (i = 0; i < 2; i = i + 1) begin
      f = p[i] + P1_LEN;
      count = ended(f, 0, p[i+1] + DET_LAT);
      add_frame(f, 0, count, i + 1, 1'b0, i == 0);
      if (ended(f, 0, p[i+1] + DEC_LAT) > count) n_held = n_held + 1;
    end
    if (n_held != 2) begin
      errors = errors + 1;
      $display("ERROR scenario holds %0d windows, 2 intended", n_held);
    end
    wait_widx(p[2] + DET_LAT + 10);
    cfg_vec[CFG_LDATA_LSB+:12] = LDATA;
    cfg_bank                   = 1'b1;

    // lock: frames from p[2] to p[6], each P1 inside its gate, with the
    // windows kept on the grid of p[2]
    for (i = 2; i <= 6; i = i + 1)
      add_frame(p[2] + P1_LEN + (i - 2) * FRAME, 0, NP2 + LDATA, i + 1, 1'b1, 1'b0);
    wait_widx(p[6] + DEC_LAT + 10);
    wait_jobs(n_exp, 400000);
    if (n_miss != 0) begin
      errors = errors + 1;
      $display("ERROR %0d P1 misses with every P1 inside its gate", n_miss);
    end

    // no P1 in the next slot: the gate closes at its deadline and the held
    // windows follow the flywheel
    e = p[6] + FRAME;
    add_frame(p[2] + P1_LEN + 5 * FRAME, 0, NP2 + LDATA, 8, 1'b1, 1'b0);
    wait_widx(e + G + GATE_CLOSE + 20);
    wait_jobs(n_exp, 400000);
    if (n_miss != 1 || $signed(
            miss_widx - (e + G + GATE_CLOSE)
        ) < 0 || $signed(
            miss_widx - (e + G + GATE_CLOSE)
        ) > 2) begin
      errors = errors + 1;
      $display("ERROR %0d misses, gate closed at e + %0d, expected e + %0d", n_miss,
               $signed(miss_widx - e), G + GATE_CLOSE);
    end

    if (n_got != n_exp) begin
      errors = errors + 1;
      $display("ERROR %0d jobs, expected %0d", n_got, n_exp);
    end
    // one probe in each of the two acquisition frames
    if (n_probe != 2) fail($sformatf("%0d probes, expected 2", n_probe));
    $display("FIGURE gi P1 latency jobs checked %0d misses %0d, echo P1s at %0d samples", n_got,
             n_miss, echo_delay);
    finish_test();
  end

endmodule
