// ============================================================================
// bol_trk_gifrac.v : fractional offset from the guard correlation
// ============================================================================
`include "bol_ports.vh"

module bol_trk_gifrac (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    restart,
    // the guard hypotheses are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        [`BOL_CTL_W-1:0] ctl_vec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        [`BOL_GIC_W-1:0] gi_corr,
    output reg                     gif_valid,
    output reg  signed [     31:0] gif_re,
    output reg  signed [     31:0] gif_im
);

  // the shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  `include "bol_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ACC_W = 56;
  localparam IN_SH = 4;
  localparam OUT_MSB = 29;
  localparam MSB_W = 6;

  localparam HYP_STRIDE = 32;
  localparam HYP_USED = GI_LEN_W + 4;

  // ==========================================================================
  // Correlator beat
  // ==========================================================================
  wire in_valid = gi_corr[GIC_VALID_BIT];
  wire in_full = gi_corr[GIC_FULL_BIT];
  wire [31:0] in_sidx = gi_corr[GIC_SIDX_LSB+:32];
  wire [GIC_HYP_W-1:0] in_hyp = gi_corr[GIC_HYP_LSB+:GIC_HYP_W];
  wire [GIC_SUM_W-1:0] in_e = gi_corr[GIC_E_LSB+:GIC_SUM_W];
  wire signed [GIC_SUM_W-1:0] in_im = gi_corr[GIC_IM_LSB+:GIC_SUM_W];
  wire signed [GIC_SUM_W-1:0] in_re = gi_corr[GIC_RE_LSB+:GIC_SUM_W];

  // ==========================================================================
  // Stage 1: start index, skip and folded parts
  // ==========================================================================
  reg base_seen_q;
  reg [31:0] base_q;
  reg qual_q;
  reg [GIC_SUM_W-1:0] fold_re_q;
  reg [GIC_SUM_W-1:0] fold_im_q;
  reg [GIC_SUM_W-1:0] quarter_q;
  reg signed [GIC_SUM_W-1:0] pass_re_q;
  reg signed [GIC_SUM_W-1:0] pass_im_q;

  wire [31:0] age = in_sidx - base_q;

  // Sums whose delayed samples are older than the guard state can hold the
  // frequency word of P1 search, so the first N + N_G samples of the beat's
  // own hypothesis are left out.
  wire [HYP_USED-1:0] hyp_word = ctl_vec[CTL_GIHYP_LSB+HYP_STRIDE*in_hyp+:HYP_USED];
  wire [3:0] hyp_log2 = hyp_word[GI_LEN_W+:4];
  wire [31:0] hyp_skip = (32'd1 << hyp_log2) + {{(32 - GI_LEN_W) {1'b0}}, hyp_word[GI_LEN_W-1:0]};
  wire in_qual = in_valid && in_full && base_seen_q && (age >= hyp_skip)
               && (in_e != {GIC_SUM_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_seen_q <= 1'b0;
      base_q      <= 32'd0;
      qual_q      <= 1'b0;
    end else if (restart) begin
      base_seen_q <= 1'b0;
      qual_q      <= 1'b0;
    end else begin
      if (in_valid && !base_seen_q) begin
        base_seen_q <= 1'b1;
        base_q      <= in_sidx;
      end
      qual_q <= in_qual;
    end
  end

  always @(posedge clk) begin
    fold_re_q <= in_re[GIC_SUM_W-1] ? -in_re : in_re;
    fold_im_q <= in_im[GIC_SUM_W-1] ? -in_im : in_im;
    quarter_q <= in_e >> 2;
    pass_re_q <= in_re;
    pass_im_q <= in_im;
  end

  // ==========================================================================
  // Stage 2: larger and smaller part
  // ==========================================================================
  reg qual2_q;
  reg [GIC_SUM_W-1:0] hi_q;
  reg [GIC_SUM_W-1:0] lo_q;
  reg [GIC_SUM_W-1:0] quarter2_q;
  reg signed [GIC_SUM_W-1:0] pass2_re_q;
  reg signed [GIC_SUM_W-1:0] pass2_im_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) qual2_q <= 1'b0;
    else qual2_q <= qual_q && !restart;
  end

  always @(posedge clk) begin
    hi_q       <= (fold_re_q > fold_im_q) ? fold_re_q : fold_im_q;
    lo_q       <= (fold_re_q > fold_im_q) ? fold_im_q : fold_re_q;
    quarter2_q <= quarter_q;
    pass2_re_q <= pass_re_q;
    pass2_im_q <= pass_im_q;
  end

  // ==========================================================================
  // Stage 3: magnitude gate
  // ==========================================================================
  reg take_q;
  reg signed [GIC_SUM_W-1:0] take_re_q;
  reg signed [GIC_SUM_W-1:0] take_im_q;

  // |P| ~ max(hi, 7/8 hi + 1/2 lo), within 3 % of the true magnitude. A sum
  // is taken where its normalized correlation reaches about 1/2, which only
  // windows inside a guard reach, whatever the angle of the residual.
  wire [GIC_SUM_W-1:0] mag_alt = hi_q - (hi_q >> 3) + (lo_q >> 1);
  wire mag_use_alt = (lo_q >> 1) > (hi_q >> 3);
  wire [GIC_SUM_W-1:0] mag = mag_use_alt ? mag_alt : hi_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) take_q <= 1'b0;
    else take_q <= qual2_q && !restart && (mag >= quarter2_q);
  end

  always @(posedge clk) begin
    take_re_q <= pass2_re_q;
    take_im_q <= pass2_im_q;
  end

  // ==========================================================================
  // Stage 2: accumulation
  // ==========================================================================
  reg signed [ACC_W-1:0] acc_re_q;
  reg signed [ACC_W-1:0] acc_im_q;
  reg any_q;
  reg hold_q;

  wire signed [ACC_W-1:0] wide_re = {{(ACC_W - GIC_SUM_W) {take_re_q[GIC_SUM_W-1]}}, take_re_q};
  wire signed [ACC_W-1:0] wide_im = {{(ACC_W - GIC_SUM_W) {take_im_q[GIC_SUM_W-1]}}, take_im_q};
  wire signed [ACC_W-1:0] add_re = wide_re >>> IN_SH;
  wire signed [ACC_W-1:0] add_im = wide_im >>> IN_SH;

  // The sums stop growing near a quarter of the range, where the angle is
  // long settled, so they never wrap.
  wire near_top = (acc_re_q[ACC_W-1:ACC_W-3] != {3{acc_re_q[ACC_W-1]}})
               || (acc_im_q[ACC_W-1:ACC_W-3] != {3{acc_im_q[ACC_W-1]}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re_q <= {ACC_W{1'b0}};
      acc_im_q <= {ACC_W{1'b0}};
      any_q    <= 1'b0;
      hold_q   <= 1'b0;
    end else if (restart) begin
      acc_re_q <= {ACC_W{1'b0}};
      acc_im_q <= {ACC_W{1'b0}};
      any_q    <= 1'b0;
      hold_q   <= 1'b0;
    end else if (take_q && !hold_q) begin
      acc_re_q <= acc_re_q + add_re;
      acc_im_q <= acc_im_q + add_im;
      any_q    <= 1'b1;
      hold_q   <= near_top;
    end
  end

  // ==========================================================================
  // Stages 3 and 4: normalization for the CORDIC
  // ==========================================================================
  function [MSB_W-1:0] msb_of;
    input [ACC_W-1:0] value;
    integer bit_index;
    begin
      msb_of = {MSB_W{1'b0}};
      for (bit_index = 0; bit_index < ACC_W; bit_index = bit_index + 1)
      if (value[bit_index]) msb_of = bit_index[MSB_W-1:0];
    end
  endfunction

  wire [ACC_W-1:0] mag_re = acc_re_q[ACC_W-1] ? ~acc_re_q : acc_re_q;
  wire [ACC_W-1:0] mag_im = acc_im_q[ACC_W-1] ? ~acc_im_q : acc_im_q;

  reg [MSB_W-1:0] norm_sh_q;
  reg signed [ACC_W-1:0] norm_re_q;
  reg signed [ACC_W-1:0] norm_im_q;
  reg norm_any_q;

  wire [MSB_W-1:0] top_bit = msb_of(mag_re | mag_im);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_sh_q  <= {MSB_W{1'b0}};
      norm_any_q <= 1'b0;
      gif_valid  <= 1'b0;
    end else begin
      norm_sh_q  <= (top_bit > OUT_MSB[MSB_W-1:0]) ? top_bit - OUT_MSB[MSB_W-1:0] : {MSB_W{1'b0}};
      norm_any_q <= any_q && !restart;
      gif_valid  <= norm_any_q && !restart;
    end
  end

  always @(posedge clk) begin
    norm_re_q <= acc_re_q;
    norm_im_q <= acc_im_q;
  end

  // the shifted sums lie below 2^30, the upper bits are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ACC_W-1:0] out_re = norm_re_q >>> norm_sh_q;
  wire signed [ACC_W-1:0] out_im = norm_im_q >>> norm_sh_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    gif_re <= out_re[31:0];
    gif_im <= out_im[31:0];
  end

endmodule
