// ============================================================================
// tb_adc_img.sv : IQ loop driven by a stand-in image measurement
// ============================================================================
`timescale 1ps / 1ps

module tb_adc_img;

  localparam CORE_HALF_PS = 1250;
  localparam real PART_RMS = 5792.6;
  localparam PATTERN_LEN = 64;

  // ==========================================================================
  // Settings
  // ==========================================================================
  string  log_path;
  integer block;
  integer latency;
  integer blind_blocks;
  integer image_blocks;
  integer gate_blocks;
  integer iq_sh;
  integer log2n;
  real    imb_gain;
  real    imb_phase;
  real    pattern_amp;
  real    turn;

  initial begin
    if (!$value$plusargs("LOG=%s", log_path)) log_path = "adc_img.txt";
    if (!$value$plusargs("BLOCK=%d", block)) block = 4096;
    if (!$value$plusargs("LATENCY=%d", latency)) latency = 3;
    if (!$value$plusargs("BLIND=%d", blind_blocks)) blind_blocks = 120;
    if (!$value$plusargs("IMAGE=%d", image_blocks)) image_blocks = 200;
    if (!$value$plusargs("GATE=%d", gate_blocks)) gate_blocks = 8;
    if (!$value$plusargs("IQ_SH=%d", iq_sh)) iq_sh = 0;
    if (!$value$plusargs("LOG2N=%d", log2n)) log2n = 10;
    if (!$value$plusargs("IMB_GAIN=%f", imb_gain)) imb_gain = 0.012;
    if (!$value$plusargs("IMB_PHASE=%f", imb_phase)) imb_phase = 0.009;
    if (!$value$plusargs("PATTERN=%f", pattern_amp)) pattern_amp = 0.25;
    if (!$value$plusargs("TURN=%f", turn)) turn = 0.0;
  end

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  initial forever #(CORE_HALF_PS) clk = ~clk;

  reg                in_valid = 1'b0;
  reg signed  [15:0] in_i = 16'sd0;
  reg signed  [15:0] in_q = 16'sd0;
  reg                lock = 1'b0;
  reg                restart = 1'b0;
  reg                img_valid = 1'b0;
  reg                img_use = 1'b0;
  reg signed  [15:0] img_re = 16'sd0;
  reg signed  [15:0] img_im = 16'sd0;
  wire               img_mode;
  wire               img_step_valid;
  wire signed [45:0] img_gain_step;
  wire signed [45:0] img_phase_step;
  wire        [ 4:0] img_shift;
  wire               dc_valid;
  wire signed [15:0] dc_i;
  wire signed [15:0] dc_q;
  wire               out_valid;
  wire signed [15:0] out_i;
  wire signed [15:0] out_q;
  wire signed [15:0] dc_est_i;
  wire signed [15:0] dc_est_q;
  wire signed [17:0] iq_gain;
  wire signed [17:0] iq_phase;

  bol_adc_iqimg #(
      .ACC_W(46),
      .FRAC (40)
  ) u_iqimg (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (1'b1),
      .freeze    (1'b0),
      .lock      (lock),
      .restart   (restart),
      .shift_cfg (iq_sh[3:0]),
      .img_valid (img_valid),
      .img_use   (img_use),
      .img_log2  (log2n[3:0]),
      .img_re    (img_re),
      .img_im    (img_im),
      .mode_q    (img_mode),
      .step_valid(img_step_valid),
      .gain_step (img_gain_step),
      .phase_step(img_phase_step),
      .shift_q   (img_shift)
  );

  bol_adc_corr u_corr (
      .clk           (clk),
      .rst_n         (rst_n),
      .freeze        (1'b0),
      .acquire       (1'b0),
      .lock          (lock),
      .dc_en         (1'b0),
      .dc_shift      (4'd0),
      .iq_en         (1'b1),
      .iq_shift      (iq_sh[3:0]),
      .in_valid      (in_valid),
      .in_i          (in_i),
      .in_q          (in_q),
      .img_mode      (img_mode),
      .img_step_valid(img_step_valid),
      .img_gain_step (img_gain_step),
      .img_phase_step(img_phase_step),
      .dc_valid      (dc_valid),
      .dc_i          (dc_i),
      .dc_q          (dc_q),
      .out_valid     (out_valid),
      .out_i         (out_i),
      .out_q         (out_q),
      .dc_est_i      (dc_est_i),
      .dc_est_q      (dc_est_q),
      .iq_gain       (iq_gain),
      .iq_phase      (iq_phase)
  );

  // ==========================================================================
  // Signal: proper noise plus a fixed real pattern, both imbalanced
  // ==========================================================================
  // The pattern stands for the pilots: it is the same in every period, so
  // it biases E[s^2], and the stand-in measurement leaves it out as the
  // measurement after the transform leaves the pilots out.
  real pattern[0:PATTERN_LEN-1];
  integer seed = 7;

  function automatic real gauss();
    real sum;
    sum = 0.0;
    for (int n = 0; n < 4; n++) sum += ($urandom % 65536) / 65536.0 - 0.5;
    return sum * 1.7320508;
  endfunction

  function automatic integer clip16(input real value);
    if (value > 32767.0) return 32767;
    if (value < -32768.0) return -32768;
    return $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
  endfunction

  // ADC imbalance: Q = (1 + e) (Q cos t + I sin t)
  function automatic real imb_q(input real part_i, input real part_q);
    return (1.0 + imb_gain) * (part_q * $cos(imb_phase) + part_i * $sin(imb_phase));
  endfunction

  // ==========================================================================
  // Stand-in measurement of the data part after the correction
  // ==========================================================================
  real    cross_re;
  real    cross_im;
  real    power;
  real    pend_re[0:15];
  real    pend_im[0:15];
  integer pend_count = 0;
  integer fd;
  integer blocks_done = 0;
  integer phase_id = 0;
  real    last_image_db = 0.0;
  real    blind_image_db = 0.0;
  real    image_image_db = 0.0;

  task automatic measure(input real data_i, input real data_q);
    real g;
    real p;
    real s_i;
    real s_q;
    g = iq_gain / 65536.0;
    p = iq_phase / 65536.0;
    s_i = data_i;
    s_q = g * imb_q(data_i, data_q) - p * data_i;
    cross_re += s_i * s_i - s_q * s_q;
    cross_im += 2.0 * s_i * s_q;
    power += s_i * s_i + s_q * s_q;
  endtask

  // image of the front end after the correction, from the coefficients:
  // s = I + j (a Q + b I) = x (1 + a + j b) / 2 + conj(x) (1 - a + j b) / 2
  function automatic real true_image_db();
    real g;
    real p;
    real a;
    real b;
    g = iq_gain / 65536.0;
    p = iq_phase / 65536.0;
    a = g * (1.0 + imb_gain) * $cos(imb_phase);
    b = g * (1.0 + imb_gain) * $sin(imb_phase) - p;
    return 10.0 * $log10(((1.0 - a) * (1.0 - a) + b * b) / ((1.0 + a) * (1.0 + a) + b * b));
  endfunction

  task automatic report(input bit use_flag);
    integer re_word;
    integer im_word;
    @(negedge clk);
    re_word = clip16(pend_re[0] * 32768.0);
    im_word = clip16(pend_im[0] * 32768.0);
    img_valid = 1'b1;
    img_use = use_flag;
    img_re = re_word[15:0];
    img_im = im_word[15:0];
    @(negedge clk);
    img_valid = 1'b0;
    $fdisplay(fd, "R %0d %0d %0d %0d %0d %0d %0d %0d", phase_id, lock, use_flag, re_word, im_word,
              img_mode, img_shift, img_step_valid);
    $fdisplay(fd, "S %0d %0d", img_gain_step, img_phase_step);
  endtask

  task automatic run_blocks(input integer count, input integer mode);
    real data_i;
    real data_q;
    real pat;
    real image;
    for (int b = 0; b < count; b++) begin
      cross_re = 0.0;
      cross_im = 0.0;
      power = 0.0;
      for (int n = 0; n < block; n++) begin
        @(negedge clk);
        data_i = gauss() * PART_RMS;
        data_q = gauss() * PART_RMS;
        pat = pattern[n % PATTERN_LEN];
        in_valid = 1'b1;
        in_i = clip16(data_i + pat);
        in_q = clip16(imb_q(data_i + pat, data_q));
        measure(data_i, data_q);
      end
      @(negedge clk);
      in_valid = 1'b0;
      // reports leave after the latency of the pairs' passes
      for (int k = 0; k < 15; k++) begin
        pend_re[k] = pend_re[k+1];
        pend_im[k] = pend_im[k+1];
      end
      // a turn error of the report, in radians, as a stale derotator phase gives
      pend_re[latency-1] = (cross_re * $cos(turn) - cross_im * $sin(turn)) / power;
      pend_im[latency-1] = (cross_re * $sin(turn) + cross_im * $cos(turn)) / power;
      image = true_image_db();
      last_image_db = image;
      $fdisplay(fd, "B %0d %0d %f %0d %0d %0d", phase_id, blocks_done, image, iq_gain, iq_phase,
                img_mode);
      blocks_done++;
      if (pend_count < latency) pend_count++;
      else if (mode == 1) report(1'b1);
      else if (mode == 2) report(1'b0);
    end
  endtask

  initial begin
    for (int n = 0; n < PATTERN_LEN; n++)
      pattern[n] = (($urandom % 2) ? 1.0 : -1.0) * pattern_amp * PART_RMS;
    for (int k = 0; k < 16; k++) begin
      pend_re[k] = 0.0;
      pend_im[k] = 0.0;
    end
    fd = $fopen(log_path, "w");
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // blind loop: converges to the pattern's bias
    phase_id = 0;
    run_blocks(blind_blocks, 0);
    blind_image_db = last_image_db;

    // reports outside lock are ignored
    phase_id = 1;
    pend_count = 0;
    run_blocks(latency + 4, 1);

    // lock: the image mode takes over
    phase_id = 2;
    lock = 1'b1;
    pend_count = 0;
    run_blocks(image_blocks, 1);
    image_image_db = last_image_db;

    // a report that fails the gate returns the loop to the blind error
    phase_id = 3;
    pend_count = 0;
    run_blocks(gate_blocks, 2);

    // restart in the image mode
    phase_id = 4;
    pend_count = 0;
    run_blocks(latency + 2, 1);
    @(negedge clk);
    restart = 1'b1;
    @(negedge clk);
    restart = 1'b0;
    $fdisplay(fd, "M %0d", img_mode);

    $fdisplay(fd, "FIGURES %f %f", blind_image_db, image_image_db);
    $fclose(fd);
    $display("SIM DONE");
    $finish;
  end

endmodule
