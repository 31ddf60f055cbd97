// ============================================================================
// tb_adc_track.sv : bol_adc loop tracking, dropouts, FEFs and restarts
// ============================================================================
`timescale 1ps / 1ps

module tb_adc_track;

  localparam CORE_HALF_PS = 1250;
  localparam FULL_SCALE = 2047 * 16;
  localparam TUNER_DELAY = 96;
  localparam PHASES = 64;
  localparam real TWO_PI = 6.283185307179586;

  // ==========================================================================
  // Settings
  // ==========================================================================
  string  mode;
  string  log_path;
  integer agc_slow_sh;
  integer dc_sh;
  integer iq_sh;
  integer return_db;
  integer fef_db;
  real    imb_gain;
  real    imb_phase;
  real    dc_off_i;
  real    dc_off_q;
  real    line_ratio;

  initial begin
    if (!$value$plusargs("MODE=%s", mode)) mode = "steps";
    if (!$value$plusargs("LOG=%s", log_path)) log_path = "";
    if (!$value$plusargs("AGC_SLOW=%d", agc_slow_sh)) agc_slow_sh = 4;
    if (!$value$plusargs("DC_SH=%d", dc_sh)) dc_sh = 2;
    if (!$value$plusargs("IQ_SH=%d", iq_sh)) iq_sh = 2;
    if (!$value$plusargs("RETURN_DB=%d", return_db)) return_db = 0;
    if (!$value$plusargs("FEF_DB=%d", fef_db)) fef_db = -100;
    if (!$value$plusargs("IMB_GAIN=%f", imb_gain)) imb_gain = 0.0;
    if (!$value$plusargs("IMB_PHASE=%f", imb_phase)) imb_phase = 0.0;
    if (!$value$plusargs("DC_I=%f", dc_off_i)) dc_off_i = 0.0;
    if (!$value$plusargs("DC_Q=%f", dc_off_q)) dc_off_q = 0.0;
    if (!$value$plusargs("LINE=%f", line_ratio)) line_ratio = 0.0;
  end

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  initial forever #(CORE_HALF_PS) clk = ~clk;

  reg                restart = 1'b0;
  reg                freeze = 1'b0;
  reg                fast = 1'b0;
  reg                lock = 1'b0;
  reg                dc_en = 1'b0;
  reg                iq_en = 1'b0;
  reg                in_valid = 1'b0;
  reg signed  [15:0] in_i = 16'sd0;
  reg signed  [15:0] in_q = 16'sd0;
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
  wire        [ 9:0] gain_word;

  bol_adc_corr u_corr (
      .clk      (clk),
      .rst_n    (rst_n),
      .freeze   (freeze),
      .acquire  (fast),
      .lock     (lock),
      .dc_en    (dc_en),
      .dc_shift (dc_sh[3:0]),
      .iq_en    (iq_en),
      .iq_shift (iq_sh[3:0]),
      .in_valid (in_valid),
      .in_i     (in_i),
      .in_q     (in_q),
      .img_mode      (1'b0),
      .img_step_valid(1'b0),
      .img_gain_step (46'sd0),
      .img_phase_step(46'sd0),
      .dc_valid (dc_valid),
      .dc_i     (dc_i),
      .dc_q     (dc_q),
      .out_valid(out_valid),
      .out_i    (out_i),
      .out_q    (out_q),
      .dc_est_i (dc_est_i),
      .dc_est_q (dc_est_q),
      .iq_gain  (iq_gain),
      .iq_phase (iq_phase)
  );

  bol_adc_agc u_agc (
      .clk       (clk),
      .rst_n     (rst_n),
      .restart   (restart),
      .freeze    (freeze),
      .fast      (fast),
      .target    (16'd8192),
      .fast_shift(4'd1),
      .slow_shift(agc_slow_sh[3:0]),
      .in_valid  (dc_valid),
      .in_i      (dc_i),
      .in_q      (dc_q),
      .gain_word (gain_word)
  );

  // ==========================================================================
  // Source, tuner and ADC
  // ==========================================================================
  // One sample per core cycle. The source is a complex tone of constant
  // envelope, so that block powers are exact, or noise when clipping must be
  // seen. Its RMS is the AGC target at the nominal word and level_db of 0.
  // A line of line_ratio times the amplitude stands for the mean of the
  // pilots on the centre carrier, which follows the level as the signal does.
  real    level_db = 0.0;
  reg     use_noise = 1'b0;
  real    tuner_amp = 1.0;
  integer word_delay[0:TUNER_DELAY-1];
  integer sample_count = 0;
  integer clipped = 0;
  integer last_clip = -1;
  integer first_clip = -1;
  integer steps = 0;
  integer log_fd = 0;
  integer phase = 0;
  integer k;
  reg     [9:0] word_seen = 10'd512;
  real    src_i;
  real    src_q;
  real    amp;
  real    adc_real_i;
  real    adc_real_q;
  integer adc_int_i;
  integer adc_int_q;
  reg     measure = 1'b0;
  real    sum_i = 0.0;
  real    sum_q = 0.0;
  integer sum_n = 0;

  function automatic real uniform_sum();
    integer draw;
    real    total;
    begin
      total = 0.0;
      for (draw = 0; draw < 4; draw = draw + 1) total = total + ($urandom_range(65535) / 65536.0 - 0.5);
      uniform_sum = total;
    end
  endfunction

  function automatic integer adc_quant(input real value, inout integer clip_flag);
    integer rounded;
    begin
      rounded = $rtoi(value >= 0.0 ? value / 16.0 + 0.5 : value / 16.0 - 0.5) * 16;
      if (rounded > FULL_SCALE) begin
        rounded   = FULL_SCALE;
        clip_flag = 1;
      end else if (rounded < -FULL_SCALE - 16) begin
        rounded   = -FULL_SCALE - 16;
        clip_flag = 1;
      end
      adc_quant = rounded;
    end
  endfunction

  initial for (k = 0; k < TUNER_DELAY; k = k + 1) word_delay[k] = 512;

  integer clip_flag;

  always @(posedge clk) begin
    if (rst_n) begin
      // tuner, TUNER_DELAY samples from the word to the gain
      for (k = TUNER_DELAY - 1; k > 0; k = k - 1) word_delay[k] = word_delay[k-1];
      word_delay[0] = gain_word;
      tuner_amp = $pow(10.0, (word_delay[TUNER_DELAY-1] - 512) / 320.0);

      amp = 8192.0 * $pow(10.0, level_db / 20.0) * tuner_amp;
      if (use_noise) begin
        // four uniforms, variance 1/3 per part, scaled to half the power
        src_i = uniform_sum() * 1.224744871 * amp;
        src_q = uniform_sum() * 1.224744871 * amp;
      end else begin
        src_i = amp * $cos(TWO_PI * phase / PHASES);
        src_q = amp * $sin(TWO_PI * phase / PHASES);
        phase = (phase + 7) % PHASES;
      end
      src_i = src_i + line_ratio * amp;
      adc_real_i = (1.0 + imb_gain) * src_i + dc_off_i * 16.0;
      adc_real_q = (1.0 - imb_gain) * ($cos(imb_phase) * src_q + $sin(imb_phase) * src_i) +
                   dc_off_q * 16.0;
      clip_flag = 0;
      adc_int_i = adc_quant(adc_real_i, clip_flag);
      adc_int_q = adc_quant(adc_real_q, clip_flag);
      if (clip_flag != 0) begin
        clipped = clipped + 1;
        if (first_clip < 0) first_clip = sample_count;
        last_clip = sample_count;
      end
      if (measure) begin
        sum_i = sum_i + adc_int_i;
        sum_q = sum_q + adc_int_q;
        sum_n = sum_n + 1;
      end
      in_valid <= 1'b1;
      in_i     <= adc_int_i[15:0];
      in_q     <= adc_int_q[15:0];
      sample_count = sample_count + 1;

      if (gain_word != word_seen) begin
        steps = steps + 1;
        if (log_fd != 0) $fwrite(log_fd, "W %0d %0d\n", sample_count, gain_word);
        word_seen = gain_word;
      end
    end
  end

  // ==========================================================================
  // Checks and sequences
  // ==========================================================================
  integer errors = 0;
  integer word_before;
  integer word_after;
  integer steps_before;
  integer dc_i_before;
  integer dc_q_before;
  integer gain_before;
  integer phase_before;
  integer dc_shift_before;
  integer iq_shift_before;
  integer index;
  real    level_error;
  real    p_error;
  real    line_move;
  real    move_bound;
  integer shift_frozen;
  integer shift_held;
  integer shift_locked;
  real    mean_i;
  real    mean_q;
  real    ripple;
  real    bound_i;
  real    bound_q;
  real    residual_i;
  real    residual_q;

  localparam TOGGLE_CHECK = 48000;

  localparam LONG = 65536;

  task automatic run_samples(input integer count);
    repeat (count) @(posedge clk);
  endtask

  task automatic check(input bit condition, input string text);
    if (!condition) begin
      $error("%s", text);
      errors = errors + 1;
    end
  endtask

  // settled level at the ADC against the target, in dB
  function automatic real level_now();
    integer word_now;
    word_now  = gain_word;
    level_now = level_db + (word_now - 512) / 16.0 +
                10.0 * $log10(((1.0 + imb_gain) ** 2 + (1.0 - imb_gain) ** 2) / 2.0);
  endfunction

  real    step_levels[0:12];
  integer step_blocks[0:12];

  // Gear law after a start, n samples later: the shift and the factor by
  // which a constant error has decayed. The start shift of 10 lasts
  // 2^12 + 1 samples and every later one 2^s + 1, the last of them the step
  // that moves the gear.
  integer law_shift;
  real    law_factor;
  integer law_end;

  task automatic gear_law(input integer samples, input integer track);
    integer left;
    integer span;
    integer shift;
    left = samples;
    law_shift = track;
    law_factor = 1.0;
    law_end = 0;
    for (shift = 10; shift < track; shift = shift + 1) begin
      span = (shift == 10) ? 4097 : (1 << shift) + 1;
      if (left > 0 && left < span) law_shift = shift;
      law_factor = law_factor * $pow(1.0 - $pow(2.0, -shift), (left < span) ? left : span);
      left = (left < span) ? 0 : left - span;
      law_end = law_end + span;
    end
    law_factor = law_factor * $pow(1.0 - $pow(2.0, -track), left);
  endtask

  initial begin
    step_levels = '{0.0, 0.2, 0.0, -0.2, 0.0, 0.5, 0.0, -0.5, 0.0, 1.0, 0.0, -3.0, 0.0};
    step_blocks = '{4, 16, 16, 16, 16, 32, 32, 32, 32, 48, 48, 64, 64};
    if (log_path != "") log_fd = $fopen(log_path, "w");
    #(CORE_HALF_PS * 7);
    rst_n = 1'b1;

    if (mode == "steps") begin
      // level steps at the tracking shift, one log line per segment
      for (index = 0; index < 13; index = index + 1) begin
        level_db = step_levels[index];
        if (log_fd != 0) $fwrite(log_fd, "L %0d %f\n", sample_count, level_db);
        run_samples(step_blocks[index] * LONG);
        if (log_fd != 0) $fwrite(log_fd, "E %0d %0d %f\n", sample_count, gain_word, level_now());
      end

    end else if (mode == "precedence") begin
      // restart in the cycle of a gain update, in fast and in slow mode
      fast     = 1'b1;
      level_db = -10.0;
      run_samples(2000);
      do @(posedge clk); while (!u_agc.upd_valid);
      #1;
      check(gain_word != 10'd512, "fast mode never moved the word");
      do @(posedge clk); while (!u_agc.log_stage1);
      #1 restart = 1'b1;
      @(posedge clk);
      #1 restart = 1'b0;
      check(gain_word == 10'd512, "restart with an update in flight left the word off nominal");
      // fast mode falls in the cycle a fast block completes: dropped
      run_samples(3000);
      do @(posedge clk);
      while (!(u_agc.blk_fast_q && u_agc.pow_valid && (u_agc.blk_cnt_q[7:0] == 8'hFE)));
      word_before = gain_word;
      #1 fast = 1'b0;
      run_samples(20);
      check(gain_word == word_before, "fast block ending as fast mode fell was applied");
      // freeze through the update: no step
      level_db = -1.5;
      do @(posedge clk); while (!(u_agc.pow_valid && u_agc.blk_last));
      #1 freeze = 1'b1;
      word_before = gain_word;
      run_samples(2 * LONG);
      check(gain_word == word_before, "word moved while frozen");
      #1 freeze = 1'b0;

    end else if (mode == "dropout") begin
      // settle on noise, drop the signal for 60 ms and return
      use_noise = 1'b1;
      run_samples(8 * LONG + 30000);
      word_before = gain_word;
      clipped = 0;
      first_clip = -1;
      level_db = -54.0;
      run_samples(2880000);
      if (log_fd != 0) $fwrite(log_fd, "D %0d %0d %0d\n", sample_count, word_before, gain_word);
      // one block that holds part of the signal may still step, by at most
      // 6 dB over 2^4, six words
      word_after = gain_word;
      check(word_after - word_before <= 6 && word_before - word_after <= 6,
            $sformatf("word moved during the dropout: %0d to %0d", word_before, gain_word));
      clipped = 0;
      first_clip = -1;
      last_clip = -1;
      steps_before = sample_count;
      level_db = return_db;
      run_samples(6 * LONG);
      level_error = level_now();
      $display("FIGURE adc dropout 60 ms, return at %0d dB: %0d samples clipped, clipping from %0d to %0d samples after the return, level %.2f dB from target 6 blocks later",
               return_db, clipped, (first_clip < 0) ? 0 : first_clip - steps_before,
               (last_clip < 0) ? 0 : last_clip - steps_before, level_error);
      check(last_clip < 0 || last_clip - steps_before < 3 * LONG,
            "clipping lasted past three long blocks after the return");
      check(level_error < 1.0 && level_error > -1.0, "level not within 1 dB after the return");
      if (return_db == 0) check(clipped == 0, "clipping after a return at the old level");

    end else if (mode == "fade") begin
      // a lasting fade of 10 dB is held for 64 long blocks, then followed
      run_samples(4 * LONG + 30000);
      word_before = gain_word;
      level_db = -10.0;
      run_samples(60 * LONG);
      word_after = gain_word;
      check(word_after - word_before <= 6, "word followed the fade within 64 blocks");
      run_samples(70 * LONG);
      level_error = level_now();
      $display("FIGURE adc fade of 10 dB: word %0d after 60 long blocks, %0d after 130, level %.2f dB from target",
               word_after, gain_word, level_error);
      check(level_error < 1.0 && level_error > -1.0, "fade not followed within 1 dB after 130 blocks");

    end else if (mode == "fef") begin
      // tracking, then FEF parts with freeze, at fef_db or silent
      dc_en = 1'b1;
      iq_en = 1'b1;
      run_samples(8 * LONG + 12345);
      for (index = 0; index < 2; index = index + 1) begin
        word_before = gain_word;
        steps_before = steps;
        freeze = 1'b1;
        level_db = (index == 0) ? fef_db : fef_db - 7.0;
        // the coefficients follow the accumulators one cycle late
        run_samples(4);
        dc_i_before = dc_est_i;
        dc_q_before = dc_est_q;
        gain_before = iq_gain;
        phase_before = iq_phase;
        dc_shift_before = u_corr.dc_shift_q;
        iq_shift_before = u_corr.iq_shift_q;
        run_samples(3 * LONG + 4321 * (index + 1));
        check(steps == steps_before, "word moved during the FEF part");
        check(dc_est_i == dc_i_before && dc_est_q == dc_q_before, "DC estimate moved while frozen");
        check(iq_gain == gain_before && iq_phase == phase_before, "IQ estimate moved while frozen");
        check(u_corr.dc_shift_q == dc_shift_before && u_corr.iq_shift_q == iq_shift_before,
              "gear moved while frozen");
        level_db = 0.0;
        freeze = 1'b0;
        run_samples(40 * LONG);
        $display("FIGURE adc fef %0d dB part %0d: %0d word steps in the 40 long blocks after it",
                 fef_db, index, steps - steps_before);
        check(steps == steps_before, "word stepped in the T2 frame after a FEF part");
      end

    end else if (mode == "gear") begin
      // gear with DC and IQ errors, then a restart with fast AGC
      dc_en = 1'b1;
      iq_en = 1'b1;
      fast = 1'b1;
      run_samples(1000);
      fast = 1'b0;
      run_samples(1 << 16);
      p_error = (iq_phase / 65536.0 - $tan(imb_phase)) / $tan(imb_phase);
      $display("FIGURE adc gear p at the end of the 2^16 hold %.5f, ideal %.5f, error %.1f %% (e^-4 is 1.8 %%)",
               iq_phase / 65536.0, $tan(imb_phase), 100.0 * p_error);
      check(p_error < 0.04 && p_error > -0.04, "p has not decayed by four time constants in the hold");
      run_samples(300000);
      check(u_corr.dc_shift_q == dc_sh + 14, "DC gear not at its tracking value");
      check(u_corr.iq_shift_q == iq_sh + 10, "IQ gear not at its tracking value");
      dc_i_before = dc_est_i;
      dc_q_before = dc_est_q;
      gain_before = iq_gain;
      phase_before = iq_phase;
      restart = 1'b1;
      fast = 1'b1;
      @(posedge clk);
      #1 restart = 1'b0;
      run_samples(4000);
      fast = 1'b0;
      run_samples(100);
      $display("FIGURE adc gear restart: DC %0d %0d to %0d %0d, g %0d to %0d, p %0d to %0d, shifts %0d %0d",
               dc_i_before, dc_q_before, dc_est_i, dc_est_q, gain_before, iq_gain, phase_before,
               iq_phase, u_corr.dc_shift_q, u_corr.iq_shift_q);
      check(u_corr.dc_shift_q == dc_sh + 14 && u_corr.iq_shift_q == iq_sh + 10,
            "restart returned the gear to acquisition");
      check(dc_est_i - dc_i_before <= 2 && dc_i_before - dc_est_i <= 2 &&
            dc_est_q - dc_q_before <= 2 && dc_q_before - dc_est_q <= 2, "restart moved the DC estimate");
      check(iq_gain - gain_before <= 16 && gain_before - iq_gain <= 16 &&
            iq_phase - phase_before <= 16 && phase_before - iq_phase <= 16,
            "restart moved the IQ estimate");
      // a cleared enable is the request that starts a loop again
      dc_en = 1'b0;
      iq_en = 1'b0;
      run_samples(4);
      check(dc_est_i == 0 && dc_est_q == 0 && iq_gain == 18'sd65536 && iq_phase == 0,
            "cleared enable kept an estimate");
      check(u_corr.dc_shift_q == 10 && u_corr.iq_shift_q == 10, "cleared enable kept the gear");
    end else if (mode == "lock") begin
      // DC gear still gearing at lock, then a level step of -6 dB in lock
      dc_en = 1'b1;
      run_samples(300000);
      dc_shift_before = u_corr.dc_shift_q;
      freeze = 1'b1;
      lock = 1'b1;
      run_samples(100);
      shift_frozen = u_corr.dc_shift_q;
      freeze = 1'b0;
      run_samples(4);
      shift_locked = u_corr.dc_shift_q;
      $display("FIGURE adc dc lock: gear %0d before lock, %0d at lock while frozen, %0d after, tracking value %0d",
               dc_shift_before, shift_frozen, shift_locked, dc_sh + 14);
      run_samples(LONG);
      dc_i_before = dc_est_i;
      level_db = -6.0;
      run_samples(4 * LONG);
      // The line falls by half, and the tracking loop may follow it by
      // 1 - (1 - 2^-s)^n of that after n samples, plus one LSB of truncation.
      line_move = line_ratio * 8192.0 * (1.0 - $pow(10.0, -6.0 / 20.0));
      move_bound = line_move * (1.0 - $pow(1.0 - $pow(2.0, -(dc_sh + 14)), 4.0 * LONG)) + 1.0;
      $display("FIGURE adc dc lock: level step -6 dB moved the DC estimate from %0d to %0d in %0d samples, line step %.1f, bound %.2f",
               dc_i_before, dc_est_i, 4 * LONG, line_move, move_bound);
      check(dc_shift_before < dc_sh + 14, "DC gear at its tracking value before lock");
      check(shift_frozen == dc_shift_before, "gear moved at lock while frozen");
      check(shift_locked == dc_sh + 14, "lock did not move the DC gear to its tracking value");
      check($itor(dc_est_i - dc_i_before) <= move_bound && $itor(dc_i_before - dc_est_i) <= move_bound,
            "DC estimate followed the level step faster than the tracking constant");
      lock = 1'b0;
      run_samples(LONG);
      check(u_corr.dc_shift_q == dc_sh + 14, "loss of lock returned the DC gear to acquisition");
    end else if (mode == "lock_toggle") begin
      // DC enable cleared and set again in lock
      dc_en = 1'b1;
      run_samples(300000);
      lock = 1'b1;
      measure = 1'b1;
      run_samples(LONG);
      measure = 1'b0;
      check(u_corr.dc_shift_q == dc_sh + 14, "lock did not move the DC gear to its tracking value");
      dc_en = 1'b0;
      run_samples(16);
      check(dc_est_i == 0 && dc_est_q == 0 && u_corr.dc_shift_q == 10,
            "cleared enable kept the estimate or the gear");
      dc_en = 1'b1;

      // 1 ms at 48 MHz after the set enable. The mean of the ADC samples over
      // the long block before the toggle holds the offset and the line, and
      // the estimate may lag the law by one LSB of truncation and the ripple
      // of the tone at the present shift.
      run_samples(TOGGLE_CHECK);
      gear_law(TOGGLE_CHECK, dc_sh + 14);
      mean_i = sum_i / sum_n;
      mean_q = sum_q / sum_n;
      ripple = 8192.0 * $pow(2.0, -law_shift) / (2.0 * $sin(TWO_PI * 7.0 / PHASES / 2.0));
      bound_i = ((mean_i < 0.0) ? -mean_i : mean_i) * law_factor + 1.0 + ripple;
      bound_q = ((mean_q < 0.0) ? -mean_q : mean_q) * law_factor + 1.0 + ripple;
      residual_i = mean_i - dc_est_i;
      residual_q = mean_q - dc_est_q;
      $display("FIGURE adc dc lock toggle CTL_DC_SH %0d: %0d samples after the set enable gear %0d (law %0d), residual DC %.2f %.2f LSB of %.1f %.1f, bound %.2f %.2f (law factor %.2e)",
               dc_sh, TOGGLE_CHECK, u_corr.dc_shift_q, law_shift, residual_i, residual_q, mean_i, mean_q,
               bound_i, bound_q, law_factor);
      check(u_corr.dc_shift_q == law_shift, "DC gear off its law after the set enable in lock");
      check(residual_i <= bound_i && -residual_i <= bound_i && residual_q <= bound_q &&
            -residual_q <= bound_q, "residual DC above the gear law after the set enable in lock");

      // the gear takes the tracking value at the end of its law, or at the
      // next rise of lock
      if (law_end < 4 * LONG) begin
        run_samples(law_end - TOGGLE_CHECK - 50);
        check(u_corr.dc_shift_q == dc_sh + 13, "DC gear at its tracking value before the law ends");
        run_samples(100);
        $display("FIGURE adc dc lock toggle: gear %0d at %0d samples, law ends at %0d",
                 u_corr.dc_shift_q, law_end + 50, law_end);
        check(u_corr.dc_shift_q == dc_sh + 14, "DC gear not at its tracking value when the law ends");
        run_samples(LONG);
        check(u_corr.dc_shift_q == dc_sh + 14, "DC gear left its tracking value");
      end else begin
        lock = 1'b0;
        run_samples(LONG);
        shift_frozen = u_corr.dc_shift_q;
        gear_law(TOGGLE_CHECK + 16 + LONG, dc_sh + 14);

        // lock returns during a freeze, so the gear holds until it falls
        freeze = 1'b1;
        run_samples(4);
        lock = 1'b1;
        run_samples(64);
        shift_held = u_corr.dc_shift_q;
        freeze = 1'b0;
        run_samples(4);
        $display("FIGURE adc dc lock toggle: gear %0d with lock low (law %0d), %0d with lock back under a freeze, %0d after the freeze",
                 shift_frozen, law_shift, shift_held, u_corr.dc_shift_q);
        check(shift_frozen == law_shift, "DC gear off its law with lock low");
        check(shift_held == law_shift, "DC gear left its law while the freeze was high");
        check(u_corr.dc_shift_q == dc_sh + 14, "end of the freeze in lock did not set the tracking value");
      end
    end else begin
      $fatal(1, "unknown mode %s", mode);
    end

    $display("FIGURE adc track %s word steps %0d samples %0d errors %0d", mode, steps, sample_count,
             errors);
    if (log_fd != 0) $fclose(log_fd);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("SIM DONE");
    $finish;
  end

endmodule
