// ============================================================================
// bol_eq_nv.v : pilot residuals, noise variance and CSI
// ============================================================================
module bol_eq_nv (
    input wire       clk,
    input wire       rst_n,
    input wire       ctl_restart,
    input wire [3:0] nv_shift,

    // pilot residual inputs at s3
    input wire signed [15:0] y_re_s3,
    input wire signed [15:0] y_im_s3,
    input wire signed [19:0] hq_re_s3,
    input wire signed [19:0] hq_im_s3,
    input wire        [ 2:0] cls_s3,

    // symbol boundaries and exponents
    input wire              valid_s5,
    input wire              valid_s6,
    input wire              valid_s14,
    input wire              first_s5,
    input wire              first_s14,
    input wire signed [5:0] ec_s4,
    input wire signed [5:0] ec_s5,
    input wire signed [5:0] ec_s14,
    input wire signed [5:0] eh_s14,

    // |H|^2 from its reciprocal
    input wire [17:0] p_mant_s14,
    input wire [ 4:0] p_msb_s14,
    input wire        p_zero_s15,

    output reg        [15:0] csi_s17,
    output reg        [15:0] nv_stat_mant,
    output reg signed [ 7:0] nv_stat_exp
);

  `include "bol_defs.vh"

  localparam RES_W = 20;
  localparam RSQ_W = 36;
  localparam NV_FRAC = 16;
  localparam NV_W = RSQ_W + NV_FRAC;

  // ==========================================================================
  // s4 to s6: pilot residual power
  // ==========================================================================
  wire pilot_s3 = (cls_s3 == CLS_SP) || (cls_s3 == CLS_CP) || (cls_s3 == CLS_P2P);
  reg signed [RES_W:0] res_re_s4, res_im_s4;
  reg pilot_s4;
  reg [2*RES_W+1:0] rr_s5, ri_s5;
  reg pilot_s5;
  reg [RSQ_W-1:0] rsq_s6;
  reg pilot_s6;

  wire [2*RES_W+2:0] rsq_sum = {1'b0, rr_s5} + {1'b0, ri_s5};
  wire signed [2*RES_W+1:0] rr_full = res_re_s4 * res_re_s4;
  wire signed [2*RES_W+1:0] ri_full = res_im_s4 * res_im_s4;

  always @(posedge clk) begin
    res_re_s4 <= $signed({{(RES_W - FFT_W + 1) {y_re_s3[FFT_W-1]}}, y_re_s3}) - hq_re_s3;
    res_im_s4 <= $signed({{(RES_W - FFT_W + 1) {y_im_s3[FFT_W-1]}}, y_im_s3}) - hq_im_s3;
    pilot_s4  <= pilot_s3;
    rr_s5     <= rr_full;
    ri_s5     <= ri_full;
    pilot_s5  <= pilot_s4;
    rsq_s6    <= (|rsq_sum[2*RES_W+2:RSQ_W]) ? {RSQ_W{1'b1}} : rsq_sum[RSQ_W-1:0];
    pilot_s6  <= pilot_s5;
  end

  // ==========================================================================
  // Noise variance
  // ==========================================================================
  // nv_q is sigma^2 in squared cell units of the symbol at s6, with NV_FRAC
  // fraction bits. The first beat of a symbol rescales it to its own cell
  // exponent while in s5, and a pilot writes its update while in s7. The two
  // never meet because beats are at least three cycles apart.
  reg [NV_W-1:0] nv_q;
  reg [NV_W-1:0] nv_sym_q;
  reg nv_init_q;
  reg signed [EXP_W-1:0] ec_prev_q;
  reg signed [NV_W:0] nv_diff_s7;
  // the update wraps modulo 2^NV_W, so its sign bit is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [NV_W:0] nv_step = nv_diff_s7 >>> nv_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  reg pilot_s7;
  reg load_s7;
  reg signed [EXP_W:0] ec_step;

  // the exponent step is formed a stage ahead of the rescale
  always @(posedge clk) ec_step <= ec_s4 - ec_prev_q;
  wire [NV_W-1:0] nv_rescaled;

  function [NV_W-1:0] rescale;
    input [NV_W-1:0] value;
    input signed [EXP_W:0] step;
    reg [7:0] amount;
    reg [2*NV_W-1:0] wide;
    reg [EXP_W:0] step_neg;
    begin
      step_neg = -step;
      if (step >= 0) begin
        amount  = {1'b0, step[EXP_W-1:0], 1'b0};
        rescale = (amount >= NV_W) ? {NV_W{1'b0}} : value >> amount;
      end else begin
        amount = {step_neg, 1'b0};
        wide = {{NV_W{1'b0}}, value} << ((amount >= NV_W) ? NV_W : amount);
        rescale = (|wide[2*NV_W-1:NV_W]) ? {NV_W{1'b1}} : wide[NV_W-1:0];
      end
    end
  endfunction

  assign nv_rescaled = rescale(nv_q, ec_step);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nv_q      <= {NV_W{1'b0}};
      nv_sym_q  <= {NV_W{1'b0}};
      nv_init_q <= 1'b1;
      ec_prev_q <= {EXP_W{1'b0}};
      pilot_s7  <= 1'b0;
      load_s7   <= 1'b0;
    end else if (ctl_restart) begin
      nv_q      <= {NV_W{1'b0}};
      nv_sym_q  <= {NV_W{1'b0}};
      nv_init_q <= 1'b1;
      pilot_s7  <= 1'b0;
      load_s7   <= 1'b0;
    end else begin
      if (valid_s5 && first_s5) begin
        ec_prev_q <= ec_s5;
        if (!nv_init_q) begin
          nv_q     <= nv_rescaled;
          nv_sym_q <= nv_rescaled;
        end
      end
      pilot_s7 <= valid_s6 && pilot_s6;
      load_s7  <= valid_s6 && pilot_s6 && nv_init_q;
      if (pilot_s7) begin
        nv_init_q <= 1'b0;
        if (load_s7) nv_q <= nv_diff_s7[NV_W-1:0];
        else nv_q <= nv_q + nv_step[NV_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (nv_init_q || !pilot_s6) nv_diff_s7 <= {1'b0, rsq_s6, {NV_FRAC{1'b0}}};
    else nv_diff_s7 <= $signed({1'b0, rsq_s6, {NV_FRAC{1'b0}}}) - $signed({1'b0, nv_q});
  end

  // ==========================================================================
  // Reciprocal of sigma^2
  // ==========================================================================
  wire nv_zero_s14;
  wire [5:0] nv_msb_s14;
  // the status word keeps the top 16 mantissa bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [17:0] nv_mant_s14;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [17:0] nv_recip_s14;

  bol_eq_recip #(
      .IN_W(NV_W)
  ) u_recip_nv (
      .clk  (clk),
      .x    (nv_sym_q),
      .zero (nv_zero_s14),
      .msb  (nv_msb_s14),
      .mant (nv_mant_s14),
      .recip(nv_recip_s14)
  );

  // ==========================================================================
  // s15 to s17: CSI, unsigned Q12.4
  // ==========================================================================
  reg [35:0] csi_prod_s15;
  reg signed [8:0] csi_shift_s15;
  reg nv_zero_s15;

  always @(posedge clk) begin
    csi_prod_s15 <= p_mant_s14 * nv_recip_s14;
    csi_shift_s15 <= 9'sd14 + $signed(
        {3'd0, nv_msb_s14}
    ) - $signed(
        {4'd0, p_msb_s14}
    ) - 9'sd2 * ({{3{eh_s14[EXP_W-1]}}, eh_s14} - {{3{ec_s14[EXP_W-1]}}, ec_s14});
    nv_zero_s15 <= nv_zero_s14;
  end

  wire [36:0] csi_rounded = ({1'b0, csi_prod_s15} + ((37'd1 << csi_shift_s15[5:0]) >> 1))
                          >> csi_shift_s15[5:0];

  // the shift and the saturation take one stage each
  reg [36:0] csi_rounded_s16;
  reg csi_full_s16, csi_none_s16;

  always @(posedge clk) begin
    csi_rounded_s16 <= csi_rounded;
    csi_full_s16    <= nv_zero_s15 || (csi_shift_s15 < 0);
    csi_none_s16    <= p_zero_s15 || (csi_shift_s15 > 9'sd37);
  end

  always @(posedge clk) begin
    if (csi_none_s16) csi_s17 <= {CSI_W{1'b0}};
    else if (csi_full_s16 || (|csi_rounded_s16[36:CSI_W])) csi_s17 <= {CSI_W{1'b1}};
    else csi_s17 <= csi_rounded_s16[CSI_W-1:0];
  end

  // ==========================================================================
  // Noise variance report
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nv_stat_mant <= 16'd0;
      nv_stat_exp  <= 8'sd0;
    end else if (valid_s14 && first_s14) begin
      nv_stat_mant <= nv_zero_s14 ? 16'd0 : nv_mant_s14[17:2];
      nv_stat_exp  <= $signed({2'd0, nv_msb_s14}) - 8'sd31 + 8'sd2 * ec_s14;
    end
  end

endmodule
