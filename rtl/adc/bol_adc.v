// ============================================================================
// bol_adc.v : ADC front end, crossing, corrections, AGC, half-band
// ============================================================================
`include "bol_ports.vh"

module bol_adc #(
    parameter ADC_W = 12
) (
    input  wire                    adc_clk,
    input  wire                    adc_rst_n,
    input  wire        [ADC_W-1:0] adc_i,
    input  wire        [ADC_W-1:0] adc_q,
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire        [`BOL_CTL_W-1:0] ctl_vec,
    input  wire                    ctl_restart,
    input  wire                    ctl_agc_fast,
    input  wire                    ctl_fe_freeze,
    input  wire                    ctl_lock,
    input  wire                    img_valid,
    input  wire                    img_use,
    input  wire        [      3:0] img_log2,
    input  wire signed [     15:0] img_re,
    input  wire signed [     15:0] img_im,
    output wire                    adc_out_valid,
    input  wire                    adc_out_ready,
    output wire signed [     15:0] adc_out_i,
    output wire signed [     15:0] adc_out_q,
    output wire        [      9:0] tuner_gain,
    output wire                    adc_sig_present,
    output wire                    adc_agc_burst,
    output reg                     adc_ev_ovf,
    output wire        [     63:0] adc_stat
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam FIFO_ADDR_W = 3;
  localparam SCALE_SH = HB_W - ADC_W;
  localparam SIG_TIMEOUT = 512;
  localparam SIG_CNT_W = 10;
  localparam OVF_CNT_W = 10;
  localparam DROP_W = 4;
  localparam OVF_PEND_W = 6;
  localparam IQ_ACC_W = 46;
  localparam IQ_FRAC = 40;

  // ==========================================================================
  // Control fields
  // ==========================================================================
  // The fields and the freeze are registered here, because each of them
  // steers a wide loop adder or multiplier in the cycle it is used.
  reg [ 3:0] ctl_dc_shift;
  reg [ 3:0] ctl_iq_shift;
  reg        ctl_dc_en;
  reg        ctl_iq_en;
  reg [15:0] ctl_agc_target;
  reg [ 3:0] ctl_agc_fast_shift;
  reg [ 3:0] ctl_agc_slow_shift;
  reg        fe_freeze_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_dc_shift       <= 4'd0;
      ctl_iq_shift       <= 4'd0;
      ctl_dc_en          <= 1'b0;
      ctl_iq_en          <= 1'b0;
      ctl_agc_target     <= 16'd0;
      ctl_agc_fast_shift <= 4'd0;
      ctl_agc_slow_shift <= 4'd0;
      fe_freeze_q        <= 1'b0;
    end else begin
      ctl_dc_shift       <= ctl_vec[CTL_DC_SH_LSB+:4];
      ctl_iq_shift       <= ctl_vec[CTL_IQ_SH_LSB+:4];
      ctl_dc_en          <= ctl_vec[CTL_DC_EN_LSB];
      ctl_iq_en          <= ctl_vec[CTL_IQ_EN_LSB];
      ctl_agc_target     <= ctl_vec[CTL_AGC_TGT_LSB+:16];
      ctl_agc_fast_shift <= ctl_vec[CTL_AGC_FAST_LSB+:4];
      ctl_agc_slow_shift <= ctl_vec[CTL_AGC_SLOW_LSB+:4];
      fe_freeze_q        <= ctl_fe_freeze;
    end
  end

  // ==========================================================================
  // Clock crossing
  // ==========================================================================
  wire               fifo_valid;
  wire [2*ADC_W-1:0] fifo_data;
  wire               fifo_arrival;
  wire               fifo_open;
  wire [ DROP_W-1:0] fifo_drops;
  wire               hb_room;
  wire               fifo_pop = fifo_valid & hb_room;

  bol_adc_fifo #(
      .DATA_W(2 * ADC_W),
      .ADDR_W(FIFO_ADDR_W),
      .DROP_W(DROP_W)
  ) u_fifo (
      .wr_clk    (adc_clk),
      .wr_rst_n  (adc_rst_n),
      .wr_data   ({adc_q, adc_i}),
      .rd_clk    (clk),
      .rd_rst_n  (rst_n),
      .rd_en     (hb_room),
      .rd_valid  (fifo_valid),
      .rd_data   (fifo_data),
      .rd_arrival(fifo_arrival),
      .rd_open   (fifo_open),
      .rd_drops  (fifo_drops)
  );

  // ADC full scale to 16-bit full scale
  reg               in_valid_s0;
  reg signed [15:0] in_i_s0;
  reg signed [15:0] in_q_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s0 <= 1'b0;
      in_i_s0     <= 16'sd0;
      in_q_s0     <= 16'sd0;
    end else begin
      in_valid_s0 <= fifo_pop;
      if (fifo_pop) begin
        in_i_s0 <= {fifo_data[ADC_W-1:0], {SCALE_SH{1'b0}}};
        in_q_s0 <= {fifo_data[2*ADC_W-1:ADC_W], {SCALE_SH{1'b0}}};
      end
    end
  end

  // ==========================================================================
  // DC and IQ correction
  // ==========================================================================
  wire               dc_valid_s1;
  wire signed [15:0] dc_i_s1;
  wire signed [15:0] dc_q_s1;
  wire               corr_valid_s3;
  wire signed [15:0] corr_i_s3;
  wire signed [15:0] corr_q_s3;
  // the status word keeps the 12 upper bits of each DC estimate
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [15:0] dc_est_i;
  wire signed [15:0] dc_est_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [17:0] iq_gain;
  wire signed [17:0] iq_phase;

  // IQ error from the image measurement after the transform
  wire                      img_mode;
  wire                      img_step_valid;
  wire signed [IQ_ACC_W-1:0] img_gain_step;
  wire signed [IQ_ACC_W-1:0] img_phase_step;
  // the gear shift is observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [       4:0] img_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  bol_adc_iqimg #(
      .ACC_W(IQ_ACC_W),
      .FRAC (IQ_FRAC)
  ) u_iqimg (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (ctl_iq_en),
      .freeze    (fe_freeze_q),
      .lock      (ctl_lock),
      .restart   (ctl_restart),
      .shift_cfg (ctl_iq_shift),
      .img_valid (img_valid),
      .img_use   (img_use),
      .img_log2  (img_log2),
      .img_re    (img_re),
      .img_im    (img_im),
      .mode_q    (img_mode),
      .step_valid(img_step_valid),
      .gain_step (img_gain_step),
      .phase_step(img_phase_step),
      .shift_q   (img_shift)
  );

  bol_adc_corr u_corr (
      .clk      (clk),
      .rst_n    (rst_n),
      .freeze   (fe_freeze_q),
      .acquire  (ctl_agc_fast),
      .lock     (ctl_lock),
      .dc_en    (ctl_dc_en),
      .dc_shift (ctl_dc_shift),
      .iq_en    (ctl_iq_en),
      .iq_shift (ctl_iq_shift),
      .in_valid (in_valid_s0),
      .in_i     (in_i_s0),
      .in_q     (in_q_s0),
      .img_mode      (img_mode),
      .img_step_valid(img_step_valid),
      .img_gain_step (img_gain_step),
      .img_phase_step(img_phase_step),
      .dc_valid (dc_valid_s1),
      .dc_i     (dc_i_s1),
      .dc_q     (dc_q_s1),
      .out_valid(corr_valid_s3),
      .out_i    (corr_i_s3),
      .out_q    (corr_q_s3),
      .dc_est_i (dc_est_i),
      .dc_est_q (dc_est_q),
      .iq_gain  (iq_gain),
      .iq_phase (iq_phase)
  );

  // ==========================================================================
  // AGC
  // ==========================================================================
  bol_adc_agc u_agc (
      .clk       (clk),
      .rst_n     (rst_n),
      .restart   (ctl_restart),
      .freeze    (fe_freeze_q),
      .fast      (ctl_agc_fast),
      .target    (ctl_agc_target),
      .fast_shift(ctl_agc_fast_shift),
      .slow_shift(ctl_agc_slow_shift),
      .in_valid  (dc_valid_s1),
      .in_i      (dc_i_s1),
      .in_q      (dc_q_s1),
      .gain_word (tuner_gain),
      .burst     (adc_agc_burst)
  );

  // ==========================================================================
  // Half-band decimator
  // ==========================================================================
  bol_adc_hb u_hb (
      .clk      (clk),
      .rst_n    (rst_n),
      .reserve  (fifo_pop),
      .room     (hb_room),
      .in_valid (corr_valid_s3),
      .in_i     (corr_i_s3),
      .in_q     (corr_q_s3),
      .out_valid(adc_out_valid),
      .out_ready(adc_out_ready),
      .out_i    (adc_out_i),
      .out_q    (adc_out_q)
  );

  // ==========================================================================
  // Signal presence and overflow
  // ==========================================================================
  // Presence falls after SIG_TIMEOUT core cycles without an arrival, and an
  // overflow holds it low for the same time because samples were lost. It
  // also falls while the FIFO is closed, because an ADC reset shorter than
  // the timeout still slips the sample stream.
  reg [SIG_CNT_W-1:0] quiet_cnt_q;
  reg [SIG_CNT_W-1:0] ovf_hold_q;
  reg [OVF_CNT_W-1:0] ovf_cnt_q;
  reg [OVF_PEND_W-1:0] ovf_pend_q;

  wire fifo_ovf = (fifo_drops != {DROP_W{1'b0}});
  wire [   OVF_CNT_W:0] ovf_cnt_sum = {1'b0, ovf_cnt_q} + {{(OVF_CNT_W + 1 - DROP_W) {1'b0}}, fifo_drops};
  wire [  OVF_PEND_W:0] ovf_due = {1'b0, ovf_pend_q} + {{(OVF_PEND_W + 1 - DROP_W) {1'b0}}, fifo_drops};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_cnt_q <= SIG_TIMEOUT[SIG_CNT_W-1:0];
      ovf_hold_q  <= {SIG_CNT_W{1'b0}};
      ovf_cnt_q   <= {OVF_CNT_W{1'b0}};
      ovf_pend_q  <= {OVF_PEND_W{1'b0}};
      adc_ev_ovf  <= 1'b0;
    end else begin
      if (!fifo_open) quiet_cnt_q <= SIG_TIMEOUT[SIG_CNT_W-1:0];
      else if (fifo_arrival) quiet_cnt_q <= {SIG_CNT_W{1'b0}};
      else if (quiet_cnt_q != SIG_TIMEOUT[SIG_CNT_W-1:0]) quiet_cnt_q <= quiet_cnt_q + 1'b1;
      if (fifo_ovf) ovf_hold_q <= SIG_TIMEOUT[SIG_CNT_W-1:0];
      else if (ovf_hold_q != {SIG_CNT_W{1'b0}}) ovf_hold_q <= ovf_hold_q - 1'b1;

      // count saturates, events leave one per cycle
      if (ovf_cnt_sum[OVF_CNT_W]) ovf_cnt_q <= {OVF_CNT_W{1'b1}};
      else ovf_cnt_q <= ovf_cnt_sum[OVF_CNT_W-1:0];
      adc_ev_ovf <= (ovf_due != {(OVF_PEND_W + 1) {1'b0}});
      if (ovf_due[OVF_PEND_W]) ovf_pend_q <= {OVF_PEND_W{1'b1}};
      else if (ovf_due != {(OVF_PEND_W + 1) {1'b0}}) ovf_pend_q <= ovf_due[OVF_PEND_W-1:0] - 1'b1;
    end
  end

  assign adc_sig_present = (quiet_cnt_q != SIG_TIMEOUT[SIG_CNT_W-1:0]) &&
                           (ovf_hold_q == {SIG_CNT_W{1'b0}});

  // ==========================================================================
  // Status word
  // ==========================================================================
  function [9:0] sat10;
    input signed [17:0] value;
    begin
      if (value > 18'sd511) sat10 = 10'h1FF;
      else if (value < -18'sd512) sat10 = 10'h200;
      else sat10 = value[9:0];
    end
  endfunction

  wire signed [17:0] iq_gain_err = iq_gain - 18'sd65536;

  assign adc_stat = {
    ovf_cnt_q,
    sat10(iq_phase >>> 4),
    sat10(iq_gain_err >>> 4),
    dc_est_q[15:4],
    dc_est_i[15:4],
    tuner_gain
  };

endmodule
