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
  localparam N = 1 << LOG2;
  localparam G = 128;
  localparam NG = N + G;
  localparam WADV = 16;
  localparam CPS = 16'h2100;
  localparam CPRNG = 8;
  localparam KTOT = 853;
  localparam NP2 = 1;
  localparam LDATA = 2;
  localparam P1_LEN = 2048;
  localparam FRAME = P1_LEN + (NP2 + LDATA) * NG;
  localparam STEP_CYC = 33;
  localparam WATCHDOG = 3_000_000;
  localparam MAXJ = 128;

  // P1 detector latencies at 33 cycles a sample, from the P1 start
  localparam DET_LAT = 4790;
  localparam DEC_LAT = DET_LAT + 61600 / STEP_CYC;

  // gate deadline of the unit specification
  localparam P1_DECIDE = 10240;

  `include "dv/unit/gi/tb_gi_common.svh"

  reg [CTL_W-1:0] ctl_vec = '0;
  reg [CFG_W-1:0] cfg_vec = '0;
  reg             cfg_bank = 1'b0;
  reg             ctl_win_en = 1'b0;
  reg [     31:0] widx = 32'hFFFF_F000;
  reg p1_det_valid = 0, p1_dec_valid = 0;
  reg [31:0] p1_det_sidx = 0, p1_dec_sidx = 0;
  reg             found_valid = 0;
  wire            job_valid;
  reg             job_ready = 1'b0;
  wire [JT_W-1:0] job_tag;
  wire frame_start, ev_p1_miss, ev_fef;
  wire [7:0] stat_frm;
  wire [11:0] stat_sym;
  wire [15:0] stat_off;
  wire [2:0] stat_state;
  wire stat_locked;

  bol_gi_win #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2),
      .TAG_W       (JT_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ch_id        (2'd1),
      .ctl_vec      (ctl_vec),
      .cfg_vec      (cfg_vec),
      .cfg_bank     (cfg_bank),
      .ctl_restart  (1'b0),
      .ctl_gen      (2'd1),
      .ctl_win_en   (ctl_win_en),
      .ctl_frq_load (1'b0),
      .widx         (widx),
      .p1_det_valid (p1_det_valid),
      .p1_det_sidx  (p1_det_sidx),
      .p1_dec_valid (p1_dec_valid),
      .p1_dec_ok    (1'b1),
      .p1_dec_s2    (4'b0110),
      .p1_dec_fef   (1'b0),
      .p1_dec_sidx  (p1_dec_sidx),
      .found_valid  (found_valid),
      .found_len    (13'(G)),
      .found_log2   (4'(LOG2)),
      .found_sidx   (32'd0),
      .trk_win_valid(1'b0),
      .trk_win_off  (16'sd0),
      .sp_valid     (1'b0),
      .sp_phase     (2'd0),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_tag      (job_tag),
      .frame_start  (frame_start),
      .ev_p1_miss   (ev_p1_miss),
      .ev_fef       (ev_fef),
      .stat_frm     (stat_frm),
      .stat_sym     (stat_sym),
      .stat_off     (stat_off),
      .stat_state   (stat_state),
      .stat_locked  (stat_locked),
      .stat_align   ()
  );

  // job request holds with its tag until taken
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_valid && !job_ready |=> job_valid && $stable(
      job_tag
  ));

  integer seed = 11;

  // sample index
  integer step = 0;
  always @(posedge clk) begin
    if (step == STEP_CYC - 1) begin
      step <= 0;
      widx <= widx + 1;
    end else begin
      step <= step + 1;
    end
  end

  // backpressure
  always @(posedge clk) job_ready <= ($unsigned($random(seed)) % 3) != 0;

  // ==========================================================================
  // Expected jobs
  // ==========================================================================
  reg [31:0] exp_base[0:MAXJ-1];
  reg [ 7:0] exp_frm [0:MAXJ-1];
  reg [11:0] exp_sym [0:MAXJ-1];
  reg        exp_bank[0:MAXJ-1];
  reg        exp_disc[0:MAXJ-1];
  integer n_exp = 0, n_got = 0;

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

  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready) begin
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

  // ==========================================================================
  // P1 detector model
  // ==========================================================================
  // Each P1 is detected and decoded at its measured latencies. The P1
  // positions are queued, and both results are given in position order.
  reg [31:0] p1_pos[0:15];
  integer n_p1 = 0, n_det = 0, n_dec = 0;

  always @(posedge clk) begin
    p1_det_valid <= 1'b0;
    p1_dec_valid <= 1'b0;
    if (n_det < n_p1 && $signed(widx - (p1_pos[n_det] + DET_LAT)) >= 0) begin
      p1_det_valid <= 1'b1;
      p1_det_sidx  <= p1_pos[n_det];
      n_det = n_det + 1;
    end else if (n_dec < n_det && $signed(widx - (p1_pos[n_dec] + DEC_LAT)) >= 0) begin
      p1_dec_valid <= 1'b1;
      p1_dec_sidx  <= p1_pos[n_dec];
      n_dec = n_dec + 1;
    end
  end

  task automatic send_p1(input [31:0] sidx);
    p1_pos[n_p1] = sidx;
    n_p1 = n_p1 + 1;
  endtask

  task automatic wait_widx(input [31:0] target);
    while ($signed(widx - target) < 0) @(posedge clk);
    #0.1;
  endtask

  task automatic wait_jobs(input integer count, input integer limit);
    integer n;
    n = 0;
    while (n_got < count && n < limit) begin
      @(posedge clk);
      n = n + 1;
    end
    #0.1;
    if (n_got < count) begin
      errors = errors + 1;
      $display("ERROR t=%0d only %0d of %0d jobs", cycle, n_got, count);
    end
  endtask

  // window end of symbol k of a frame starting at f
  function automatic [31:0] wend(input [31:0] f, input integer k);
    wend = f + k * NG + G - WADV + N;
  endfunction

  // symbols of a frame starting at f whose window ends before sample s
  function automatic integer ended(input [31:0] f, input [31:0] s);
    integer k;
    ended = 0;
    for (k = 0; k < 64; k = k + 1) if ($signed(s - wend(f, k)) > 0) ended = k + 1;
  endfunction

  // ==========================================================================
  // Scenario
  // ==========================================================================
  reg [31:0] p[0:9];
  reg [31:0] f, e;
  integer i, count, n_held, echo_delay;
  initial begin
    ctl_vec[CTL_WADV_LSB+:13]  = WADV;
    ctl_vec[CTL_CPS_LSB+:16]   = CPS;
    ctl_vec[CTL_CPRNG_LSB+:7]  = CPRNG;
    cfg_vec[CFG_NP2_LSB+:4]    = NP2;
    cfg_vec[CFG_KTOT_LSB+:15]  = KTOT;
    cfg_vec[CFG_LDATA_LSB+:12] = 0;
    cfg_vec[CFG_LOG2_LSB+:4]   = LOG2;
    cfg_vec[CFG_GI_LSB+:13]    = G;

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #0.1;
    found_valid = 1'b1;
    @(posedge clk);
    #0.1;
    found_valid = 1'b0;
    ctl_win_en = 1'b1;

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
      count = ended(f, p[i+1] + DET_LAT);
      add_frame(f, 0, count, i + 1, 1'b0, i == 0);
      if (ended(f, p[i+1] + DEC_LAT) > count) n_held = n_held + 1;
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
    wait_widx(e + G + P1_DECIDE + 20);
    wait_jobs(n_exp, 400000);
    if (n_miss != 1 || $signed(
            miss_widx - (e + G + P1_DECIDE)
        ) < 0 || $signed(
            miss_widx - (e + G + P1_DECIDE)
        ) > 2) begin
      errors = errors + 1;
      $display("ERROR %0d misses, gate closed at e + %0d, expected e + %0d", n_miss,
               $signed(miss_widx - e), G + P1_DECIDE);
    end

    if (n_got != n_exp) begin
      errors = errors + 1;
      $display("ERROR %0d jobs, expected %0d", n_got, n_exp);
    end
    $display("FIGURE gi P1 latency jobs checked %0d misses %0d, echo P1s at %0d samples", n_got,
             n_miss, echo_delay);
    finish_test();
  end

endmodule
