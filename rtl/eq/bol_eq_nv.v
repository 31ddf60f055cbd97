// ============================================================================
// bol_eq_nv.v : pilot residuals, noise variance and CSI
// ============================================================================
module bol_eq_nv (
    input wire       clk,
    input wire       rst_n,
    input wire       ctl_restart,
    input wire [3:0] nv_shift,

    // Wiener words written by bol_chest, for the noise factors
    input wire        wiener_wr,
    input wire [10:0] tbl_addr,
    input wire [15:0] tbl_wdata_high,

    // symbol start at the input
    input wire        sym_start,
    input wire        sym_parity,
    input wire [ 2:0] sym_wbank,
    input wire        sym_p2,
    input wire        sym_causal,
    input wire [15:0] sym_nf_data,
    input wire [15:0] sym_nf_p2,
    input wire        sym_transient,
    input wire        sym_dvbt,
    input wire [ 3:0] sym_alpha,
    input wire [ 4:0] sym_dy,
    input wire [11:0] sym_index,
    input wire        sym_update,
    // per parity: the symbol's channel estimate has a column without observation
    input wire [ 1:0] sym_gap,
    input wire [15:0] sym_woff,
    input wire [15:0] sym_edge_low,
    input wire [15:0] sym_edge_high,

    // pilot residual inputs at s3
    input wire signed [15:0] y_re_s3,
    input wire signed [15:0] y_im_s3,
    input wire signed [19:0] hq_re_s3,
    input wire signed [19:0] hq_im_s3,
    input wire        [ 2:0] cls_s3,
    input wire               parity_s3,
    input wire signed [15:0] k_s3,
    input wire               parity_s6,

    // symbol boundaries and exponents
    input wire              valid_s6,
    input wire              valid_s7,
    input wire              current_s7,
    input wire              valid_s14,
    input wire              first_s6,
    input wire              first_s14,
    input wire signed [5:0] ec_s5,
    input wire signed [5:0] ec_s6,
    input wire signed [5:0] ec_s14,
    input wire signed [5:0] eh_s14,

    // |H|^2 from its reciprocal
    input wire [17:0] p_mant_s14,
    input wire [ 4:0] p_msb_s14,
    input wire        p_zero_s15,

    output reg        [15:0] csi_s18,
    output reg               csi_invalid_s18,
    output reg        [15:0] nv_stat_mant,
    output reg signed [ 7:0] nv_stat_exp
);

  `include "bol_defs.vh"

  localparam RES_W = 20;
  localparam RSQ_W = 36;
  localparam NV_FRAC = 16;
  localparam NV_W = RSQ_W + NV_FRAC;
  localparam FACTOR_W = 16;
  localparam NBANK = 8;

  // ==========================================================================
  // Noise factors of the Wiener banks
  // ==========================================================================
  // Bits [31:16] of words b*256 + 0, 1 and 2 hold the data, P2 and causal
  // data factors of bank b. A factor is taken in the cycle in which bol_chest
  // writes its coefficient, so the two never part. A factor above 1.0 is
  // clamped to 1.0, because a sign-extended negative coefficient would
  // otherwise double the variance.
  localparam [FACTOR_W-1:0] FACTOR_ONE = 16'h8000;

  reg [FACTOR_W-1:0] data_factor_q[0:NBANK-1];
  reg [FACTOR_W-1:0] p2_factor_q[0:NBANK-1];
  reg [FACTOR_W-1:0] causal_factor_q[0:NBANK-1];

  wire [2:0] tbl_bank = tbl_addr[10:8];
  wire factor_write = wiener_wr && (tbl_addr[7:2] == 6'd0) && (tbl_addr[1:0] != 2'd3);
  wire [FACTOR_W-1:0] factor_in = (tbl_wdata_high > FACTOR_ONE) ? FACTOR_ONE : tbl_wdata_high;

  // Table contents, so not reset, as the Wiener RAMs of bol_chest
  always @(posedge clk) begin
    if (factor_write) begin
      case (tbl_addr[1:0])
        2'd0: data_factor_q[tbl_bank] <= factor_in;
        2'd1: p2_factor_q[tbl_bank] <= factor_in;
        default: causal_factor_q[tbl_bank] <= factor_in;
      endcase
    end
  end

  // one factor and update flag per symbol parity, as for the job tag
  reg [FACTOR_W-1:0] sym_factor_q[0:1];
  reg [K_W-1:0] sym_edge_low_q[0:1];
  reg [K_W-1:0] sym_edge_high_q[0:1];
  reg sym_update_q[0:1];
  reg [WOFF_W-1:0] sym_woff_q[0:1];
  reg [3:0] sym_reach_q[0:1];

  // look-ahead of the non-causal time filter, min(Dy - 1, 3), plus two
  wire [3:0] sym_reach = sym_causal ? 4'd2 : (sym_dy > 5'd4) ? 4'd5 : {1'b0, sym_dy[2:0]} + 4'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_update_q[0] <= 1'b0;
      sym_update_q[1] <= 1'b0;
      sym_woff_q[0]   <= {WOFF_W{1'b0}};
      sym_woff_q[1]   <= {WOFF_W{1'b0}};
      sym_reach_q[0]  <= 4'd0;
      sym_reach_q[1]  <= 4'd0;
    end else if (sym_start) begin
      sym_update_q[sym_parity] <= sym_update;
      sym_woff_q[sym_parity]   <= sym_woff;
      sym_reach_q[sym_parity]  <= sym_reach;
    end
  end

  // A factor of the configuration takes precedence over the bank's.
  wire [FACTOR_W-1:0] cfg_factor = sym_p2 ? sym_nf_p2 : sym_nf_data;
  wire [FACTOR_W-1:0] bank_factor = sym_p2 ? p2_factor_q[sym_wbank]
                                  : sym_causal ? causal_factor_q[sym_wbank]
                                  : data_factor_q[sym_wbank];
  wire [FACTOR_W-1:0] cfg_factor_clamped = (cfg_factor > FACTOR_ONE) ? FACTOR_ONE : cfg_factor;
  wire [FACTOR_W-1:0] sym_factor = (cfg_factor != {FACTOR_W{1'b0}}) ? cfg_factor_clamped : bank_factor;

  always @(posedge clk) begin
    if (sym_start) begin
      sym_edge_low_q[sym_parity]  <= sym_edge_low;
      sym_edge_high_q[sym_parity] <= sym_edge_high;
    end
  end

  // The causal time filter restarts at every frame, so the factor of a
  // causal data symbol is corrected for the columns' excess noise.
  wire factor_wr;
  wire factor_parity;
  wire [FACTOR_W-1:0] factor_value;

  bol_eq_nf u_nf (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (sym_start),
      .parity       (sym_parity),
      .base_factor  (sym_factor),
      .transient    (sym_transient),
      .dvbt         (sym_dvbt),
      .alpha        (sym_alpha),
      .dy           (sym_dy),
      .data_index   (sym_index),
      .factor_wr    (factor_wr),
      .factor_parity(factor_parity),
      .factor       (factor_value)
  );

  always @(posedge clk) begin
    if (factor_wr) sym_factor_q[factor_parity] <= factor_value;
  end

  // ==========================================================================
  // s4 to s7: pilot residual power, corrected
  // ==========================================================================
  // Only continual pilots update the estimate, because they never give a
  // column, so their own noise does not enter their channel estimate.
  wire inside_s3 = (k_s3 >= $signed(
      sym_edge_low_q[parity_s3]
  )) && (k_s3 <= $signed(
      sym_edge_high_q[parity_s3]
  ));
  // A symbol whose estimate has a column without observation leaves the
  // estimate alone, because its residuals hold the estimate's error.
  wire pilot_s3 = (cls_s3 == CLS_CP) && sym_update_q[parity_s3] && !sym_gap[parity_s3] && inside_s3;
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

  // the factor is Q1.15, so the product has 15 fraction bits
  wire [RSQ_W+FACTOR_W-1:0] rsq_product = rsq_s6 * sym_factor_q[parity_s6];
  reg [NV_W-1:0] rsq_s7;
  reg pilot_s7;

  always @(posedge clk) begin
    rsq_s7   <= (rsq_product[RSQ_W+FACTOR_W-1]) ? {NV_W{1'b1}} : {rsq_product[NV_W-2:0], 1'b0};
    pilot_s7 <= pilot_s6;
  end

  // ==========================================================================
  // Noise variance
  // ==========================================================================
  // update gain
  // The n-th pilot after a restart updates with gain 2^-min(ceil(log2 n),
  // CTL_NVSH), close to 1/n, so the first symbols average their pilots about
  // evenly instead of resting on the first one.
  localparam COUNT_W = 16;
  reg [COUNT_W-1:0] nv_count_q;
  reg [4:0] gain_shift_s8;

  function [4:0] bit_length;
    input [COUNT_W-1:0] value;
    integer i;
    begin
      bit_length = 5'd0;
      for (i = 0; i < COUNT_W; i = i + 1) if (value[i]) bit_length = i[4:0] + 5'd1;
    end
  endfunction

  wire [4:0] count_shift = bit_length(nv_count_q);
  wire [4:0] gain_shift = (count_shift < {1'b0, nv_shift}) ? count_shift : {1'b0, nv_shift};

  // The CSI of a symbol stays marked until its estimate rests on 2^CTL_NVSH
  // pilots, because an average of fewer pilots spreads beyond the CSI accuracy
  // (about 1 dB standard deviation on the 18 pilots of one 1K symbol).
  wire nv_few_pilots = (count_shift <= {1'b0, nv_shift});

  // start-up restart at a window move
  // The first data symbols after lock are windowed from the P1 timing, and
  // under a strong echo their residuals lie far above the noise. The first
  // window request comes from the impulse response of the first data symbol,
  // whose pass waits for the look-ahead of the time filter, so a move within
  // that look-ahead plus two symbols that found an estimate restarts it.
  // Later moves leave the average running.
  reg [3:0] settled_symbols_q;
  reg [WOFF_W-1:0] woff_last_q;
  reg woff_seen_q;
  wire update_first_s6 = valid_s6 && first_s6 && sym_update_q[parity_s6] && !sym_gap[parity_s6];
  wire window_moved = update_first_s6 && woff_seen_q && (sym_woff_q[parity_s6] != woff_last_q);
  wire count_clear = window_moved && (settled_symbols_q < sym_reach_q[parity_s6]);

  always @(posedge clk) gain_shift_s8 <= gain_shift;

  // nv_q is sigma^2 in squared cell units of the symbol at s7, with NV_FRAC
  // fraction bits. The first beat of a symbol rescales it to its own cell
  // exponent while in s6, and a pilot writes its update while in s8. The two
  // never meet because beats are at least three cycles apart.
  reg [NV_W-1:0] nv_q;
  reg [NV_W-1:0] nv_sym_q;
  reg nv_sym_valid_q;
  reg nv_track_q;
  reg nv_few_q;
  reg nv_init_q;
  wire init_now = nv_init_q || count_clear;
  reg signed [EXP_W-1:0] ec_prev_q;
  reg signed [NV_W:0] nv_diff_s8;
  // the update wraps modulo 2^NV_W, so its sign bit is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [NV_W:0] nv_step = nv_diff_s8 >>> gain_shift_s8;
  /* verilator lint_on UNUSEDSIGNAL */
  reg update_s8;
  reg load_s8;
  reg signed [EXP_W:0] ec_step;

  // the exponent step is formed a stage ahead of the rescale
  always @(posedge clk) ec_step <= ec_s5 - ec_prev_q;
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
      nv_q              <= {NV_W{1'b0}};
      nv_sym_q          <= {NV_W{1'b0}};
      nv_sym_valid_q    <= 1'b0;
      nv_track_q        <= 1'b0;
      nv_few_q          <= 1'b1;
      nv_init_q         <= 1'b1;
      nv_count_q        <= {COUNT_W{1'b0}};
      ec_prev_q         <= {EXP_W{1'b0}};
      update_s8         <= 1'b0;
      load_s8           <= 1'b0;
      woff_last_q       <= {WOFF_W{1'b0}};
      woff_seen_q       <= 1'b0;
      settled_symbols_q <= 4'd0;
    end else if (ctl_restart) begin
      nv_q              <= {NV_W{1'b0}};
      nv_sym_q          <= {NV_W{1'b0}};
      nv_sym_valid_q    <= 1'b0;
      nv_track_q        <= 1'b0;
      nv_few_q          <= 1'b1;
      nv_init_q         <= 1'b1;
      nv_count_q        <= {COUNT_W{1'b0}};
      update_s8         <= 1'b0;
      load_s8           <= 1'b0;
      woff_last_q       <= {WOFF_W{1'b0}};
      woff_seen_q       <= 1'b0;
      settled_symbols_q <= 4'd0;
    end else begin
      if (update_first_s6) begin
        woff_last_q <= sym_woff_q[parity_s6];
        woff_seen_q <= 1'b1;
        if (!init_now && !(&settled_symbols_q)) settled_symbols_q <= settled_symbols_q + 4'd1;
      end

      if (valid_s6 && first_s6) begin
        ec_prev_q      <= ec_s6;
        nv_sym_valid_q <= !init_now;
        nv_track_q     <= init_now;
        nv_few_q       <= init_now || nv_few_pilots;
        if (!init_now) begin
          nv_q     <= nv_rescaled;
          nv_sym_q <= nv_rescaled;
        end else if (count_clear) begin
          nv_sym_q <= {NV_W{1'b0}};
        end
      end
      update_s8 <= valid_s7 && current_s7 && pilot_s7;
      load_s8   <= valid_s7 && current_s7 && pilot_s7 && nv_init_q;
      if (update_s8) begin
        nv_init_q <= 1'b0;
        if (!(&nv_count_q)) nv_count_q <= nv_count_q + 1'b1;
        if (load_s8) nv_q <= nv_diff_s8[NV_W-1:0];
        else nv_q <= nv_q + nv_step[NV_W-1:0];
        // A symbol that began with no estimate takes its own continual
        // pilots as they pass, so only the cells ahead of its first one
        // carry the nominal CSI.
        if (nv_track_q) begin
          if (load_s8) nv_sym_q <= nv_diff_s8[NV_W-1:0];
          else nv_sym_q <= nv_q + nv_step[NV_W-1:0];
        end
      end
      // a first beat and a pilot update are never in one cycle
      if (count_clear) begin
        nv_init_q  <= 1'b1;
        nv_count_q <= {COUNT_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (nv_init_q || !pilot_s7) nv_diff_s8 <= {1'b0, rsq_s7};
    else nv_diff_s8 <= $signed({1'b0, rsq_s7}) - $signed({1'b0, nv_q});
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
  // s15 to s18: CSI, binary16
  // ==========================================================================
  // The product of the two mantissas lies in (0.5, 2), so its leading one is
  // bit 34 or 33 and the binary16 exponent is 31 or 30 less the exponent
  // difference.
  localparam EXP16_W = 11;
  localparam [4:0] EXP16_MAX = 5'd30;
  localparam [15:0] CSI_MAX = 16'h7BFF;
  localparam [15:0] CSI_NOMINAL = 16'h3C00;

  // bits 34 to 22 hold the leading one, the fraction and the rounding bit
  /* verilator lint_off UNUSEDSIGNAL */
  wire [35:0] csi_product = p_mant_s14 * nv_recip_s14;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [12:0] csi_prod_s15;
  reg signed [EXP16_W-1:0] csi_diff_s15;
  reg nv_zero_s15;

  // marking flag from s7, where the reciprocal takes the estimate, to s14
  reg [6:0] track_pipe;
  reg track_s15;

  always @(posedge clk) track_pipe <= {track_pipe[5:0], nv_track_q || nv_few_q};

  always @(posedge clk) begin
    csi_prod_s15 <= csi_product[34:22];
    csi_diff_s15 <= $signed(
        {5'd0, nv_msb_s14}
    ) - $signed(
        {6'd0, p_msb_s14}
    ) - 11'sd2 * ({{5{eh_s14[EXP_W-1]}}, eh_s14} - {{5{ec_s14[EXP_W-1]}}, ec_s14});
    nv_zero_s15 <= nv_zero_s14;
    track_s15 <= track_pipe[6];
  end

  // leading one and rounding add
  wire csi_lead_s15 = csi_prod_s15[12];
  wire [10:0] csi_top_s15 = csi_lead_s15 ? csi_prod_s15[12:2] : csi_prod_s15[11:1];
  wire csi_round_s15 = csi_lead_s15 ? csi_prod_s15[1] : csi_prod_s15[0];

  reg [11:0] csi_sum_s16;
  reg signed [EXP16_W-1:0] csi_exp_s16;
  reg csi_none_s16;
  reg csi_zero_s16;
  reg csi_track_s16;

  always @(posedge clk) begin
    csi_sum_s16   <= {1'b0, csi_top_s15} + {11'd0, csi_round_s15};
    csi_exp_s16   <= (csi_lead_s15 ? 11'sd31 : 11'sd30) - csi_diff_s15;
    csi_none_s16  <= nv_zero_s15;
    csi_zero_s16  <= p_zero_s15;
    csi_track_s16 <= track_s15;
  end

  // carry out of the fraction
  reg [9:0] csi_frac_s17;
  reg signed [EXP16_W-1:0] csi_exp_s17;
  reg csi_none_s17;
  reg csi_zero_s17;
  reg csi_track_s17;

  always @(posedge clk) begin
    csi_frac_s17  <= csi_sum_s16[11] ? csi_sum_s16[10:1] : csi_sum_s16[9:0];
    csi_exp_s17   <= csi_exp_s16 + {{(EXP16_W - 1) {1'b0}}, csi_sum_s16[11]};
    csi_none_s17  <= csi_none_s16;
    csi_zero_s17  <= csi_zero_s16;
    csi_track_s17 <= csi_track_s16;
  end

  // range
  wire csi_over_s17 = (csi_exp_s17 > $signed({{(EXP16_W - 5) {1'b0}}, EXP16_MAX}));
  wire csi_under_s17 = (csi_exp_s17 <= 0);

  always @(posedge clk) begin
    csi_invalid_s18 <= csi_none_s17 || csi_track_s17 || (!csi_zero_s17 && csi_over_s17);
    // A cell with no noise estimate reads 1.0, flagged, so that a decoder
    // weighting by CSI still gives the L1 cells of acquisition frames equal
    // weight rather than none.
    if (csi_none_s17) csi_s18 <= CSI_NOMINAL;
    else if (csi_zero_s17 || csi_under_s17) csi_s18 <= {CSI_W{1'b0}};
    else if (csi_over_s17) csi_s18 <= CSI_MAX;
    else csi_s18 <= {1'b0, csi_exp_s17[4:0], csi_frac_s17};
  end

  // ==========================================================================
  // Noise variance report
  // ==========================================================================
  // An exponent of -128 marks a symbol for which no continual pilot had been
  // taken since the restart, so its CSI rests on no estimate.
  localparam signed [7:0] NV_NONE = -8'sd128;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nv_stat_mant <= 16'd0;
      nv_stat_exp  <= 8'sd0;
    end else if (valid_s14 && first_s14) begin
      nv_stat_mant <= (nv_zero_s14 || !nv_sym_valid_q) ? 16'd0 : nv_mant_s14[17:2];
      nv_stat_exp <= !nv_sym_valid_q ? NV_NONE : $signed(
          {2'd0, nv_msb_s14}
      ) - 8'sd31 + 8'sd2 * ec_s14;
    end
  end

endmodule
