// ============================================================================
// bol_adc_corr.v : DC removal and blind IQ correction
// ============================================================================
module bol_adc_corr (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               freeze,
    input  wire               acquire,
    input  wire               lock,
    input  wire               dc_en,
    input  wire        [ 3:0] dc_shift,
    input  wire               iq_en,
    input  wire        [ 3:0] iq_shift,
    input  wire               in_valid,
    input  wire signed [15:0] in_i,
    input  wire signed [15:0] in_q,
    input  wire               img_mode,
    input  wire               img_step_valid,
    input  wire signed [45:0] img_gain_step,
    input  wire signed [45:0] img_phase_step,
    output reg                dc_valid,
    output reg signed  [15:0] dc_i,
    output reg signed  [15:0] dc_q,
    output reg                out_valid,
    output reg signed  [15:0] out_i,
    output reg signed  [15:0] out_q,
    output wire signed [15:0] dc_est_i,
    output wire signed [15:0] dc_est_q,
    output wire signed [17:0] iq_gain,
    output wire signed [17:0] iq_phase
);

  // Signed operands are extended to the width of the result on purpose.
  /* verilator lint_off WIDTHEXPAND */

  localparam SMP_MAX = 32767;
  localparam SMP_MIN = -32768;
  localparam DC_FRAC = 30;
  localparam DC_ACC_W = 16 + DC_FRAC;
  localparam DC_SH_BASE = 14;
  localparam DC_SH_ACQ = 10;
  localparam DC_SH_W = 5;
  localparam GEAR_CNT_W = 30;
  localparam HOLD_EXTRA = 2;
  localparam IQ_SH_BASE = 10;
  localparam IQ_SH_ACQ = 10;
  localparam IQ_SH_W = 5;
  localparam IQ_GEAR_CNT_W = 30;
  localparam IQ_GEAR_EXTRA = 4;
  localparam STAT_FRAC = 30;
  localparam IQ_FRAC = 40;
  localparam IQ_ACC_W = 46;
  localparam COEF_W = 18;
  localparam COEF_FRAC = 16;
  localparam [IQ_ACC_W-1:0] IQ_ONE = {{(IQ_ACC_W - IQ_FRAC - 1) {1'b0}}, 1'b1, {IQ_FRAC{1'b0}}};

  function signed [15:0] sat16;
    input signed [19:0] value;
    begin
      if (value > SMP_MAX) sat16 = SMP_MAX[15:0];
      else if (value < SMP_MIN) sat16 = SMP_MIN[15:0];
      else sat16 = value[15:0];
    end
  endfunction

  function signed [COEF_W-1:0] coef_of;
    input signed [IQ_ACC_W-1:0] acc;
    reg signed [IQ_ACC_W-1:0] shifted;
    begin
      shifted = acc >>> (IQ_FRAC - COEF_FRAC);
      if (shifted > $signed({{(IQ_ACC_W - COEF_W + 1) {1'b0}}, {(COEF_W - 1) {1'b1}}}))
        coef_of = {1'b0, {(COEF_W - 1) {1'b1}}};
      else if (shifted < $signed({{(IQ_ACC_W - COEF_W + 1) {1'b1}}, {(COEF_W - 1) {1'b0}}}))
        coef_of = {1'b1, {(COEF_W - 1) {1'b0}}};
      else coef_of = shifted[COEF_W-1:0];
    end
  endfunction

  // ==========================================================================
  // DC removal
  // ==========================================================================
  reg signed [DC_ACC_W-1:0] dc_acc_i_q;
  reg signed [DC_ACC_W-1:0] dc_acc_q_q;

  assign dc_est_i = dc_acc_i_q[DC_ACC_W-1:DC_FRAC];
  assign dc_est_q = dc_acc_q_q[DC_ACC_W-1:DC_FRAC];

  wire signed [19:0] dc_diff_i = in_i - (dc_en ? dc_est_i : 16'sd0);
  wire signed [19:0] dc_diff_q = in_q - (dc_en ? dc_est_q : 16'sd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_valid <= 1'b0;
      dc_i     <= 16'sd0;
      dc_q     <= 16'sd0;
    end else begin
      dc_valid <= in_valid;
      if (in_valid) begin
        dc_i <= sat16(dc_diff_i);
        dc_q <= sat16(dc_diff_q);
      end
    end
  end

  // The loop starts with the constant 2^-DC_SH_ACQ and holds it for four
  // time constants of samples taken while the AGC is slow. Afterwards the
  // constant halves every 2^shift samples until it reaches 2^-(dc_shift + 14),
  // so the estimate is close to a running mean until the tracking bandwidth
  // is reached. The hold lets the start value decay first, because a running
  // mean would keep it with a weight that falls only as 1/t. The estimate
  // and the gear describe the ADC, so a restart keeps them, and only a reset
  // or a cleared enable returns them to the start.
  //
  // Lock moves the gear straight to the tracking constant. A running mean
  // also takes the mean of the pilots on the centre carrier, which scales with
  // the signal level, so a level step would move the line at the centre
  // carrier faster than the centre-carrier average of bol_chest can follow.
  // An enable set while lock is high is the exception. The estimate then
  // starts from zero, and the tracking constant would leave the ADC offset
  // in place for about a second, so the gear runs its law as after reset and
  // takes the tracking value at its end or at the next rise of lock.
  wire [DC_SH_W-1:0] dc_shift_q;

  bol_adc_gear #(
      .SHIFT_W   (DC_SH_W),
      .COUNT_W   (GEAR_CNT_W),
      .SHIFT_BASE(DC_SH_BASE),
      .SHIFT_ACQ (DC_SH_ACQ),
      .SPAN_EXTRA(0),
      .HOLD_EXTRA(HOLD_EXTRA)
  ) u_dc_gear (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (dc_en),
      .freeze   (freeze),
      .acquire  (acquire),
      .settle   (lock),
      .shift_cfg(dc_shift),
      .step     (dc_valid),
      .shift_q  (dc_shift_q)
  );

  // The shifted step is registered before the add, one more sample of
  // loop delay against a time constant of at least 2^10 samples.
  reg                       dc_step_valid;
  reg signed [DC_ACC_W-1:0] dc_step_i;
  reg signed [DC_ACC_W-1:0] dc_step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_step_valid <= 1'b0;
      dc_step_i     <= {DC_ACC_W{1'b0}};
      dc_step_q     <= {DC_ACC_W{1'b0}};
    end else begin
      dc_step_valid <= dc_valid && dc_en && !freeze;
      if (dc_valid) begin
        dc_step_i <= $signed({dc_i, {DC_FRAC{1'b0}}}) >>> dc_shift_q;
        dc_step_q <= $signed({dc_q, {DC_FRAC{1'b0}}}) >>> dc_shift_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_acc_i_q <= {DC_ACC_W{1'b0}};
      dc_acc_q_q <= {DC_ACC_W{1'b0}};
    end else if (!dc_en) begin
      dc_acc_i_q <= {DC_ACC_W{1'b0}};
      dc_acc_q_q <= {DC_ACC_W{1'b0}};
    end else if (dc_step_valid && !freeze) begin
      dc_acc_i_q <= dc_acc_i_q + dc_step_i;
      dc_acc_q_q <= dc_acc_q_q + dc_step_q;
    end
  end

  // ==========================================================================
  // IQ correction, Q' = g * Q - p * I
  // ==========================================================================
  reg signed [IQ_ACC_W-1:0] gain_acc_q;
  reg signed [IQ_ACC_W-1:0] phase_acc_q;

  // coefficients registered ahead of the multipliers
  reg signed [  COEF_W-1:0] coef_gain_q;
  reg signed [  COEF_W-1:0] coef_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_gain_q  <= {2'b01, {COEF_FRAC{1'b0}}};
      coef_phase_q <= {COEF_W{1'b0}};
    end else begin
      coef_gain_q  <= coef_of(gain_acc_q);
      coef_phase_q <= coef_of(phase_acc_q);
    end
  end

  assign iq_gain  = coef_gain_q;
  assign iq_phase = coef_phase_q;

  reg               mul_valid;
  reg signed [15:0] mul_i;
  reg signed [15:0] mul_q;
  reg signed [33:0] mul_gain;
  reg signed [33:0] mul_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid <= 1'b0;
      mul_i     <= 16'sd0;
      mul_q     <= 16'sd0;
      mul_gain  <= 34'sd0;
      mul_phase <= 34'sd0;
    end else begin
      mul_valid <= dc_valid;
      if (dc_valid) begin
        mul_i     <= dc_i;
        mul_q     <= dc_q;
        mul_gain  <= dc_q * iq_gain;
        mul_phase <= dc_i * iq_phase;
      end
    end
  end

  // the fraction of the sum is dropped after rounding
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [35:0] corr_sum = mul_gain - mul_phase + (36'sd1 <<< (COEF_FRAC - 1));
  wire signed [19:0] corr_q = corr_sum[35:COEF_FRAC];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_i     <= 16'sd0;
      out_q     <= 16'sd0;
    end else begin
      out_valid <= mul_valid;
      if (mul_valid) begin
        out_i <= mul_i;
        out_q <= iq_en ? sat16(corr_q) : mul_q;
      end
    end
  end

  // ==========================================================================
  // Statistics and loops
  // ==========================================================================
  // E[I^2] - E[Q^2] drives the gain, E[IQ] drives the phase term. In the
  // image mode the measurement after the transform replaces both, and the
  // blind gear keeps counting so that it is current when the mode ends.
  reg               stat_valid;
  reg signed [32:0] stat_pow;
  reg signed [31:0] stat_cross;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_valid <= 1'b0;
      stat_pow   <= 33'sd0;
      stat_cross <= 32'sd0;
    end else begin
      stat_valid <= out_valid;
      if (out_valid) begin
        stat_pow   <= out_i * out_i - out_q * out_q;
        stat_cross <= out_i * out_q;
      end
    end
  end

  // Gear as in the DC loop, from 2^-IQ_SH_ACQ to 2^-(iq_shift + 10). Each
  // shift is held 16 times longer, because at the AGC target the error of
  // the gain loop is about 2^-4 of its coefficient error. The phase loop
  // sees 2^-5 of its own, so it integrates twice the cross product to run
  // with the same constant. The ten extra fraction bits keep the steps at
  // the largest shift unbiased.
  wire [IQ_SH_W-1:0] iq_shift_q;

  bol_adc_gear #(
      .SHIFT_W   (IQ_SH_W),
      .COUNT_W   (IQ_GEAR_CNT_W),
      .SHIFT_BASE(IQ_SH_BASE),
      .SHIFT_ACQ (IQ_SH_ACQ),
      .SPAN_EXTRA(IQ_GEAR_EXTRA),
      .HOLD_EXTRA(HOLD_EXTRA)
  ) u_iq_gear (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (iq_en),
      .freeze   (freeze),
      .acquire  (acquire),
      .settle   (1'b0),
      .shift_cfg(iq_shift),
      .step     (stat_valid),
      .shift_q  (iq_shift_q)
  );

  wire signed [IQ_ACC_W-1:0] gain_err = $signed({{(IQ_ACC_W - 33) {stat_pow[32]}}, stat_pow});
  wire signed [IQ_ACC_W-1:0] phase_err = $signed({{(IQ_ACC_W - 32) {stat_cross[31]}}, stat_cross});
  reg                        iq_step_valid;
  reg signed  [IQ_ACC_W-1:0] gain_step;
  reg signed  [IQ_ACC_W-1:0] phase_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_step_valid <= 1'b0;
      gain_step     <= {IQ_ACC_W{1'b0}};
      phase_step    <= {IQ_ACC_W{1'b0}};
    end else begin
      iq_step_valid <= stat_valid && iq_en && !freeze;
      if (stat_valid) begin
        gain_step  <= (gain_err <<< (IQ_FRAC - STAT_FRAC)) >>> iq_shift_q;
        phase_step <= (phase_err <<< (IQ_FRAC - STAT_FRAC + 1)) >>> iq_shift_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_acc_q  <= IQ_ONE;
      phase_acc_q <= {IQ_ACC_W{1'b0}};
    end else if (!iq_en) begin
      gain_acc_q  <= IQ_ONE;
      phase_acc_q <= {IQ_ACC_W{1'b0}};
    end else if (img_mode) begin
      if (img_step_valid && !freeze) begin
        gain_acc_q  <= gain_acc_q + img_gain_step;
        phase_acc_q <= phase_acc_q + img_phase_step;
      end
    end else if (iq_step_valid && !freeze) begin
      gain_acc_q  <= gain_acc_q + gain_step;
      phase_acc_q <= phase_acc_q + phase_step;
    end
  end

endmodule
