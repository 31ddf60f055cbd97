// ============================================================================
// tb_gi_ring_rot.sv : transform read rotation against a model
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_ring_rot;

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam MAX_FFT_LOG2 = 13;
  localparam RING = 2 << MAX_FFT_LOG2;
  localparam WATCHDOG = 4_000_000;
  localparam LAT = RING_RR_LAT;
  localparam integer DISARM = RING + 64;
  localparam integer REACH = 1 << (MAX_FFT_LOG2 + 2);
  localparam real TWO_PI = 6.283185307179586;
  // float model: half a phase step on a full-scale sample, and the roundings
  localparam integer FLOAT_TOL = 3;

  `include "dv/unit/gi/tb_gi_common.svh"

  reg  [CTL_W-1:0] ctl_vec = '0;
  reg  [CFG_W-1:0] cfg_vec = '0;
  reg              ctl_gi_en = 1'b0;
  reg              ctl_restart = 1'b0;
  reg              smp_valid = 1'b0;
  wire             smp_ready;
  reg  [     31:0] smp_sidx;
  reg              rr_req = 1'b0;
  reg  [     31:0] rr_sidx = 0;
  reg              rr_p1 = 1'b0;
  reg              rot_wait = 1'b0;
  reg              rot_valid = 1'b0;
  reg  [     31:0] rot_sidx = 0;
  reg signed [15:0] rot_step = 0;
  reg  [      3:0] rot_log2 = 0;
  wire rr_gnt, rr_valid;
  wire [95:0] rr_data;
  wire [31:0] gi_widx;
  wire gi_job_valid, gi_found_valid, gi_frame_start, gi_ev_p1_miss, gi_ev_fef;
  wire [JT_W-1:0] gi_job_tag;
  wire [    12:0] gi_found_len;
  wire [     3:0] gi_found_log2;
  wire [    31:0] gi_found_sidx;
  wire signed [9:0] gi_found_off;
  wire [    63:0] gi_stat;

  // sample value as a function of its index
  function automatic [23:0] smp_val(input [31:0] s);
    reg [31:0] h;
    h = s * 32'h9E37_79B1;
    smp_val = h[31:8];
  endfunction

  wire [23:0] smp_word = smp_val(smp_sidx);

  bol_gi #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ch_id         (2'd1),
      .ctl_vec       (ctl_vec),
      .cfg_vec       (cfg_vec),
      .cfg_bank      (1'b0),
      .ctl_restart   (ctl_restart),
      .ctl_gen       (2'd0),
      .ctl_gi_en     (ctl_gi_en),
      .ctl_win_en    (1'b0),
      .ctl_frq_load  (1'b0),
      .smp_valid     (smp_valid),
      .smp_ready     (smp_ready),
      .smp_i         (smp_word[11:0]),
      .smp_q         (smp_word[23:12]),
      .smp_sidx      (smp_sidx),
      .p1_det_valid  (1'b0),
      .p1_det_sidx   (32'd0),
      .p1_dec_valid  (1'b0),
      .p1_dec_ok     (1'b0),
      .p1_dec_s2     (4'd0),
      .p1_dec_fef    (1'b0),
      .p1_dec_sidx   (32'd0),
      .trk_win_valid (1'b0),
      .trk_win_off   (16'sd0),
      .trk_probe_done(1'b0),
      .trk_rot_wait  (rot_wait),
      .trk_rot_valid (rot_valid),
      .trk_rot_sidx  (rot_sidx),
      .trk_rot_step  (rot_step),
      .trk_rot_log2  (rot_log2),
      .fo_valid      (1'b0),
      .fo_k          (16'sd0),
      .fo_re         (16'sd0),
      .fo_im         (16'sd0),
      .fo_last       (1'b0),
      .fo_tag        ('0),
      .gi_job_valid  (gi_job_valid),
      .gi_job_ready  (1'b1),
      .gi_job_tag    (gi_job_tag),
      .rr_req        (rr_req),
      .rr_sidx       (rr_sidx),
      .rr_p1         (rr_p1),
      .rr_gnt        (rr_gnt),
      .rr_valid      (rr_valid),
      .rr_data       (rr_data),
      .gi_widx       (gi_widx),
      .gi_found_valid(gi_found_valid),
      .gi_found_len  (gi_found_len),
      .gi_found_log2 (gi_found_log2),
      .gi_found_sidx (gi_found_sidx),
      .gi_found_off  (gi_found_off),
      .gi_frame_start(gi_frame_start),
      .gi_ev_p1_miss (gi_ev_p1_miss),
      .gi_ev_fef     (gi_ev_fef),
      .gi_stat       (gi_stat)
  );

  integer written = 0;
  integer checks = 0, rotated = 0, p1_reads = 0, wait_grants = 0, float_worst = 0;
  integer seed = 23;
  integer wrap_reads = 0;
  real sig_pow = 0.0, err_pow = 0.0;

  // ==========================================================================
  // Sample source, one beat every 33 to 40 cycles
  // ==========================================================================
  // A preset moves the write index between beats, and a fast source refills
  // the ring after it while the metric and the reader are off.
  integer gap = 0;
  reg fast = 1'b0;
  reg jump = 1'b0;
  reg [31:0] jump_to;

  always @(posedge clk) begin
    if (smp_valid && smp_ready) begin
      smp_valid <= 1'b0;
      smp_sidx  <= smp_sidx + 1;
      written   <= written + 1;
      gap       <= fast ? 0 : 32 + $unsigned($random(seed)) % 8;
    end else if (jump && !smp_valid) begin
      smp_sidx <= jump_to;
      jump     <= 1'b0;
    end else if (gap > 0) begin
      gap <= gap - 1;
    end else if (rst_n) begin
      smp_valid <= 1'b1;
    end
  end

  // ==========================================================================
  // Model of the step: ramp of step (s_step - s) / N turns on older samples,
  // until the writes pass the disarm point
  // ==========================================================================
  reg               m_on = 1'b0;
  reg               m_armed = 1'b0;
  reg        [31:0] m_sidx;
  reg signed [15:0] m_step;
  reg        [ 3:0] m_log2;

  always @(posedge clk) begin
    if (ctl_restart) begin
      m_on    <= 1'b0;
      m_armed <= 1'b0;
    end else if (rot_valid && !m_on) begin
      m_on    <= 1'b1;
      m_armed <= 1'b1;
      m_sidx  <= rot_sidx;
      m_step  <= rot_step;
      m_log2  <= rot_log2;
    end else if ($signed(gi_widx - m_sidx) > DISARM) begin
      m_armed <= 1'b0;
    end
  end

  function automatic integer quarter(input integer i);
    quarter = $rtoi($floor($sin(TWO_PI * i / 4096.0) * 16384.0 + 0.5));
  endfunction

  function automatic integer sin_tab(input integer ph);
    integer mag;
    mag = quarter(((ph / 1024) % 2) ? 1024 - (ph % 1024) : ph % 1024);
    sin_tab = (ph >= 2048) ? -mag : mag;
  endfunction

  function automatic integer sat12(input integer v);
    sat12 = (v > 2047) ? 2047 : (v < -2048) ? -2048 : v;
  endfunction

  // floor division by 2^k of a signed value
  function automatic longint shr(input longint v, input integer k);
    shr = v >>> k;
  endfunction

  // bit-exact: phase rounded to 4,096 steps a turn, Q1.14 table, rounded
  // products, saturation to 12 bits
  function automatic [23:0] rot_exact(input [23:0] v, input integer d, input integer step,
                                      input integer log2n);
    longint p;
    integer ph, c, s, re, im, yr, yi;
    p  = (longint'(step) <<< (15 - log2n)) * longint'(d) + (longint'(1) <<< 18);
    ph = int'(shr(p, 19) & 4095);
    s  = sin_tab(ph);
    c  = sin_tab((ph + 1024) % 4096);
    re = $signed(v[11:0]);
    im = $signed(v[23:12]);
    yr = sat12(int'(shr(longint'(re) * c - longint'(im) * s + 8192, 14)));
    yi = sat12(int'(shr(longint'(re) * s + longint'(im) * c + 8192, 14)));
    rot_exact = {yi[11:0], yr[11:0]};
  endfunction

  // float: v exp(j 2 pi step d / (2^16 N))
  function automatic integer float_err(input [23:0] v, input [23:0] got, input integer d,
                                       input integer step, input integer log2n);
    real a, re, im, yr, yi, er, ei;
    a  = TWO_PI * step * d / 65536.0 / (2.0 ** log2n);
    re = $signed(v[11:0]);
    im = $signed(v[23:12]);
    yr = re * $cos(a) - im * $sin(a);
    yi = re * $sin(a) + im * $cos(a);
    yr = (yr > 2047.0) ? 2047.0 : (yr < -2048.0) ? -2048.0 : yr;
    yi = (yi > 2047.0) ? 2047.0 : (yi < -2048.0) ? -2048.0 : yi;
    er = $signed(got[11:0]) - yr;
    ei = $signed(got[23:12]) - yi;
    sig_pow = sig_pow + yr * yr + yi * yi;
    err_pow = err_pow + er * er + ei * ei;
    er = (er < 0) ? -er : er;
    ei = (ei < 0) ? -ei : ei;
    float_err = $rtoi($ceil((er > ei) ? er : ei));
  endfunction

  // ==========================================================================
  // Transform reader: expected data RING_RR_LAT cycles behind each grant
  // ==========================================================================
  reg     [31:0] exp_sidx[1:LAT];
  reg            exp_val [1:LAT];
  reg            exp_p1  [1:LAT];
  reg            exp_on  [1:LAT];
  reg     [31:0] exp_idx [1:LAT];
  integer        exp_step[1:LAT];
  integer        exp_log2[1:LAT];
  integer        j, d, err;
  reg     [23:0] want, v;

  always @(posedge clk) begin
    if (rr_gnt && rot_wait) wait_grants <= wait_grants + 1;
    exp_val[1]  <= rr_gnt && rst_n;
    exp_sidx[1] <= rr_sidx;
    exp_p1[1]   <= rr_p1;
    // the step state seen by the read is the one after its grant cycle
    exp_val[2]  <= exp_val[1];
    exp_sidx[2] <= exp_sidx[1];
    exp_p1[2]   <= exp_p1[1];
    exp_on[2]   <= m_armed;
    exp_idx[2]  <= m_sidx;
    exp_step[2] <= m_step;
    exp_log2[2] <= m_log2;
    for (j = 3; j <= LAT; j = j + 1) begin
      exp_val[j]  <= exp_val[j-1];
      exp_sidx[j] <= exp_sidx[j-1];
      exp_p1[j]   <= exp_p1[j-1];
      exp_on[j]   <= exp_on[j-1];
      exp_idx[j]  <= exp_idx[j-1];
      exp_step[j] <= exp_step[j-1];
      exp_log2[j] <= exp_log2[j-1];
    end
    if (!rst_n) begin
      for (j = 1; j <= LAT; j = j + 1) exp_val[j] <= 1'b0;
    end
    if (rst_n && exp_val[LAT]) begin
      if (!rr_valid) fail($sformatf("no data %0d cycles after grant", LAT));
      else begin
        if (exp_p1[LAT]) p1_reads = p1_reads + 1;
        for (j = 0; j < 4; j = j + 1) begin
          v = smp_val(exp_sidx[LAT] + j);
          d = $signed(exp_idx[LAT] - (exp_sidx[LAT] + j));
          if (exp_on[LAT] && !exp_p1[LAT] && d > 0 && d < REACH) begin
            want = rot_exact(v, d, exp_step[LAT], exp_log2[LAT]);
            err = float_err(v, rr_data[24*j+:24], d, exp_step[LAT], exp_log2[LAT]);
            if (err > float_worst) float_worst = err;
            if (err > FLOAT_TOL)
              fail($sformatf("sample %h: %0d LSB from the float rotation", exp_sidx[LAT] + j, err));
            rotated = rotated + 1;
          end else begin
            want = v;
          end
          if (rr_data[24*j+:24] !== want)
            fail($sformatf("sample %h of read %h: %h expected %h (distance %0d)",
                           exp_sidx[LAT] + j, exp_sidx[LAT], rr_data[24*j+:24], want, d));
        end
        checks = checks + 1;
        if (wrap_phase) wrap_reads = wrap_reads + 1;
      end
    end
    if (rst_n && rr_valid && !exp_val[LAT]) fail("data without a grant");
  end

  // requests: held target granted, one in eight a P1 read
  task automatic new_request();
    integer back;
    back   = 8 + $unsigned($random(seed)) % (RING - 4096);
    rr_sidx = smp_sidx - back;
    rr_p1   = ($unsigned($random(seed)) % 8) == 0;
    rr_req  = ($unsigned($random(seed)) % 4) != 0;
  endtask

  reg reader_on = 1'b0;
  reg wrap_phase = 1'b0;
  always @(posedge clk) begin
    #0.1;
    if (reader_on) begin
      if (rr_gnt || !rr_req) new_request();
    end else begin
      rr_req = 1'b0;
    end
  end

  task automatic pulse_step(input [31:0] sidx, input signed [15:0] step, input [3:0] log2n);
    @(posedge clk);
    #0.2;
    rot_wait = 1'b1;
    repeat (150) @(posedge clk);
    #0.2;
    rot_wait  = 1'b0;
    rot_valid = 1'b1;
    rot_sidx  = sidx;
    rot_step  = step;
    rot_log2  = log2n;
    @(posedge clk);
    #0.2;
    rot_valid = 1'b0;
  endtask

  task automatic run_for(input integer samples);
    integer target;
    target = written + samples;
    wait (written >= target);
  endtask

  task automatic restart_pulse();
    @(posedge clk);
    #0.2;
    ctl_restart = 1'b1;
    @(posedge clk);
    #0.2;
    ctl_restart = 1'b0;
  endtask

  // move the write index to sidx and refill the ring behind it
  task automatic preset_writes(input [31:0] sidx, input integer samples);
    reader_on = 1'b0;
    ctl_gi_en = 1'b0;
    repeat (LAT + 4) @(posedge clk);
    #0.2;
    jump_to = sidx;
    jump = 1'b1;
    fast = 1'b1;
    wait (!jump);
    run_for(samples);
    fast = 1'b0;
    repeat (4) @(posedge clk);
    #0.2;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  integer h, rot_before, wrap_2e31, wrap_2e32;
  reg [31:0] step_at;
  initial begin
    smp_sidx = 32'hFFFF_E000;
    ctl_vec[CTL_GIN_LSB+:4] = 4;
    ctl_vec[CTL_GITHR_LSB+:12] = 12'd3000;
    ctl_vec[CTL_GIAVG_LSB+:4] = 2;
    for (h = 0; h < 4; h = h + 1)
    ctl_vec[CTL_GIHYP_LSB+32*h+:17] = {4'd10 + h[3:0] % 2, 13'd32 << h};
    cfg_vec[CFG_DVBT_LSB] = 1'b1;

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (written >= RING + 100);
    ctl_gi_en = 1'b1;
    reader_on = 1'b1;
    run_for(1000);

    // 8K, +0.37 carrier, step index inside the read range
    pulse_step(smp_sidx - 3000, 16'sd24248, 4'd13);
    run_for(6000);

    // restart clears the step
    @(posedge clk);
    #0.2;
    ctl_restart = 1'b1;
    @(posedge clk);
    #0.2;
    ctl_restart = 1'b0;
    run_for(1500);

    // 1K, half a carrier down, step index ahead of every read
    pulse_step(smp_sidx + 700, -16'sd32768, 4'd10);
    run_for(4000);

    // 32K scaling, with the step index just behind the writes
    restart_pulse();
    pulse_step(smp_sidx + 64, 16'sd9001, 4'd15);
    run_for(4000);

    // restart in the cycle of the pulse: the pulse is dropped, and the next
    // acquisition's step is taken
    @(posedge clk);
    #0.2;
    rot_wait = 1'b1;
    repeat (150) @(posedge clk);
    #0.2;
    rot_wait    = 1'b0;
    rot_valid   = 1'b1;
    rot_sidx    = smp_sidx - 2000;
    rot_step    = 16'sd20000;
    rot_log2    = 4'd11;
    ctl_restart = 1'b1;
    @(posedge clk);
    #0.2;
    rot_valid   = 1'b0;
    ctl_restart = 1'b0;
    if (dut.u_rot.on_q) fail("step taken in the cycle of a restart");
    run_for(1500);
    rot_before = rotated;
    pulse_step(smp_sidx - 2000, 16'sd20000, 4'd11);
    run_for(1500);
    if (rotated == rot_before) fail("step after a restart in the pulse cycle not taken");

    // 8K step, then the writes preset 2^31 samples past it while still
    // armed: the reach bound alone keeps those reads unrotated
    restart_pulse();
    step_at = smp_sidx + 64;
    pulse_step(step_at, 16'sd24248, 4'd13);
    run_for(2000);
    preset_writes(step_at + 32'h8000_0040, RING + 100);
    if (!dut.u_rot.armed_q) fail("rotation disarmed by a preset 2^31 past the step");
    wrap_phase = 1'b1;
    reader_on  = 1'b1;
    run_for(1500);
    wrap_phase = 1'b0;
    if (wrap_reads < 100) fail($sformatf("too few reads 2^31 past the step: %0d", wrap_reads));
    wrap_2e31 = wrap_reads;

    // writes preset past the disarm point, then to just below the step index
    // modulo 2^32, where every distance lies within the reach
    preset_writes(step_at + DISARM + 100, 16);
    if (dut.u_rot.armed_q) fail("rotation still armed past the disarm point");
    preset_writes(step_at - RING - 1000, RING + 100);
    wrap_phase = 1'b1;
    reader_on  = 1'b1;
    run_for(1500);
    wrap_phase = 1'b0;
    wrap_2e32 = wrap_reads - wrap_2e31;
    if (wrap_2e32 < 100) fail($sformatf("too few reads 2^32 past the step: %0d", wrap_2e32));

    reader_on = 1'b0;
    ctl_gi_en = 1'b0;
    repeat (20) @(posedge clk);

    if (wait_grants != 0) fail($sformatf("%0d grants while the step was formed", wait_grants));
    if (rotated < 20000) fail($sformatf("too few rotated samples checked: %0d", rotated));
    if (checks < 5000) fail($sformatf("too few reads checked: %0d", checks));
    if (p1_reads < 500) fail($sformatf("too few P1 reads checked: %0d", p1_reads));
    $display("FIGURE gi ring rotation reads checked %0d, rotated samples %0d, P1 reads %0d",
             checks, rotated, p1_reads);
    $display("FIGURE gi ring rotation unrotated reads past the disarm point %0d near 2^31, %0d near 2^32",
             wrap_2e31, wrap_2e32);
    $display("FIGURE gi ring rotation largest error against the float rotation %0d LSB (limit %0d)",
             float_worst, FLOAT_TOL);
    $display("FIGURE gi ring rotation signal to error against the float rotation %.1f dB",
             10.0 * $log10(sig_pow / err_pow));
    finish_test();
  end

endmodule
