// ============================================================================
// bol_chest_unload.v : unload pass, pilot estimates and cell capture
// ============================================================================
`include "bol_ports.vh"

module bol_chest_unload #(
    parameter MAX_FFT_LOG2 = 15,
    parameter DD_AW        = 15,
    parameter PM_AW        = 14
) (
    input wire         clk,
    input wire         rst_n,
    input wire [  1:0] ch_id,
    input wire [  1:0] ctl_gen,
    input wire         ctl_restart,
    input wire [`BOL_BANKS_W-1:0] cfg_banks,

    input  wire        tbl_req,
    input  wire        tbl_we,
    input  wire [ 3:0] tbl_id,
    input  wire [14:0] tbl_addr,
    input  wire [31:0] tbl_wdata,
    output wire        cls_tbl_ack,
    output wire [31:0] cls_tbl_rdata,

    input wire                fo_valid,
    input wire signed [ 15:0] fo_k,
    input wire signed [ 15:0] fo_re,
    input wire signed [ 15:0] fo_im,
    input wire signed [  5:0] fo_exp,
    input wire                fo_first,
    input wire                fo_last,
    input wire        [`BOL_TAG_W-1:0] fo_tag,

    input wire [127:0] recip,

    output wire        pn_rd,
    output wire [ 6:0] pn_addr,
    input  wire [31:0] pn_word,

    output reg                ul_start,
    output reg                ul_end,
    output reg                ul_probe_start,
    output reg                ul_probe_end,
    output reg        [`BOL_TAG_W-1:0] ul_tag,
    output reg signed [  5:0] ul_exp,

    output reg             dd_we,
    output reg [DD_AW-1:0] dd_addr,
    output reg [     35:0] dd_wdata,

    output reg             pm_we,
    output reg [      1:0] pm_bank,
    output reg [PM_AW-1:0] pm_addr,
    output reg [     31:0] pm_wdata
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam DD_W = 36;

  // ==========================================================================
  // Beat selection
  // ==========================================================================
  wire unload_hit = fo_valid && (fo_tag[JT_CH_LSB+:CH_W] == ch_id)
                  && (fo_tag[JT_KIND_LSB+:KIND_W] == KIND_DATA)
                  && (fo_tag[JT_GEN_LSB+:GEN_W] == ctl_gen) && !ctl_restart;
  wire unload_first = unload_hit && fo_first;
  wire [CFG_W-1:0] fo_cfg = fo_tag[JT_BANK_LSB] ? cfg_banks[CFG_W+:CFG_W] : cfg_banks[0+:CFG_W];
  wire [SYM_W-1:0] fo_sym = fo_tag[JT_SYM_LSB+:SYM_W];
  // A window probe is unloaded as the P2 symbol of its window
  wire fo_probe = (fo_tag[JT_STYPE_LSB+:STYPE_W] == STYPE_PROBE);
  wire [STYPE_W-1:0] fo_stype = fo_probe ? STYPE_P2 : fo_tag[JT_STYPE_LSB+:STYPE_W];

  assign pn_rd   = unload_first;
  assign pn_addr = fo_sym[11:5];

  // ==========================================================================
  // Carrier classifier
  // ==========================================================================
  wire                    cls_valid_s2;
  wire        [CLS_W-1:0] cls_s2;
  wire signed [  K_W-1:0] k_s2;

  bol_cell_class #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2),
      .READ_PORT   (0)
  ) u_class (
      .clk          (clk),
      .rst_n        (rst_n),
      .tbl_req      (tbl_req),
      .tbl_we       (tbl_we),
      .tbl_id       (tbl_id),
      .tbl_addr     (tbl_addr),
      .tbl_wdata    (tbl_wdata),
      .tbl_ack      (cls_tbl_ack),
      .tbl_rdata    (cls_tbl_rdata),
      .cls_in_valid (unload_hit),
      .cls_in_first (fo_first),
      .cls_in_k     (fo_k),
      .cls_in_stype (fo_stype),
      .cls_in_bank  (fo_tag[JT_BANK_LSB]),
      .cls_in_sym   (fo_sym),
      .cls_in_cfg   (fo_cfg),
      .cls_out_valid(cls_valid_s2),
      .cls_out_cls  (cls_s2),
      .cls_out_k    (k_s2)
  );

  // ==========================================================================
  // Symbol fields
  // ==========================================================================
  reg                          active_q;
  reg                          probe_q;
  reg  [          STYPE_W-1:0] stype_q;
  reg  [         CFG_DX_W-1:0] dx_q;
  reg  [       CFG_P2DX_W-1:0] p2dx_q;
  reg  [CFG_DX_W+CFG_DY_W-1:0] period_q;
  reg  [CFG_DX_W+CFG_DY_W-1:0] sp_phase_q;
  reg  [       CFG_KTOT_W-1:0] ktot_q;
  reg  [       CFG_SEED_W-1:0] seed_q;
  reg                          group_odd_q;
  reg                          bank_sel_q;
  reg  [                  4:0] pn_bit_sel_q;
  reg                          pn_bit_q;
  reg                          pn_pending_q;

  wire [         CFG_DY_W-1:0] fo_dy = fo_cfg[CFG_DY_LSB+:CFG_DY_W];
  wire [         CFG_DX_W-1:0] fo_dx = fo_cfg[CFG_DX_LSB+:CFG_DX_W];
  wire [        CFG_NP2_W-1:0] fo_np2 = fo_cfg[CFG_NP2_LSB+:CFG_NP2_W];
  wire [                  4:0] fo_data_index = fo_sym[4:0] - fo_np2;
  wire [         CFG_DY_W-1:0] fo_sym_phase = fo_sym[CFG_DY_W-1:0] & (fo_dy - 1'b1);
  reg                          fo_group_odd;

  always @(*) begin
    case (fo_dy)
      5'd1: fo_group_odd = fo_data_index[0];
      5'd2: fo_group_odd = fo_data_index[1];
      5'd4: fo_group_odd = fo_data_index[2];
      5'd8: fo_group_odd = fo_data_index[3];
      default: fo_group_odd = fo_data_index[4];
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      probe_q      <= 1'b0;
      stype_q      <= STYPE_P1;
      dx_q         <= {CFG_DX_W{1'b0}};
      p2dx_q       <= {CFG_P2DX_W{1'b0}};
      period_q     <= {(CFG_DX_W + CFG_DY_W) {1'b0}};
      sp_phase_q   <= {(CFG_DX_W + CFG_DY_W) {1'b0}};
      ktot_q       <= {CFG_KTOT_W{1'b0}};
      seed_q       <= {CFG_SEED_W{1'b0}};
      group_odd_q  <= 1'b0;
      bank_sel_q   <= 1'b0;
      pn_bit_sel_q <= 5'd0;
      pn_bit_q     <= 1'b0;
      pn_pending_q <= 1'b0;
      ul_tag       <= {JT_W{1'b0}};
      ul_exp       <= {EXP_W{1'b0}};
      ul_start     <= 1'b0;

      ul_probe_start <= 1'b0;
    end else begin
      ul_start       <= unload_first && !fo_probe;
      ul_probe_start <= unload_first && fo_probe;

      pn_pending_q <= unload_first;
      if (pn_pending_q) pn_bit_q <= pn_word[pn_bit_sel_q];
      if (unload_first) begin
        active_q     <= 1'b1;
        probe_q      <= fo_probe;
        stype_q      <= fo_stype;
        dx_q         <= fo_dx;
        p2dx_q       <= fo_cfg[CFG_P2DX_LSB+:CFG_P2DX_W];
        period_q     <= fo_dx * fo_dy;
        sp_phase_q   <= {{CFG_DY_W{1'b0}}, fo_dx} * {{CFG_DX_W{1'b0}}, fo_sym_phase};
        ktot_q       <= fo_cfg[CFG_KTOT_LSB+:CFG_KTOT_W];
        seed_q       <= fo_cfg[CFG_SEED_LSB+:CFG_SEED_W];
        // causal mode keeps the raw observations in bank 1 and its
        // recursive estimate in bank 0
        group_odd_q  <= fo_group_odd || fo_cfg[CFG_CAUSAL_LSB];
        bank_sel_q   <= fo_tag[JT_BANK_LSB];
        pn_bit_sel_q <= fo_sym[4:0];
        ul_tag       <= fo_tag;
        ul_exp       <= fo_exp;
      end else if (ctl_restart || ul_end || ul_probe_end) begin
        active_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Cells aligned with the classifier
  // ==========================================================================
  reg signed [FFT_W-1:0] re_s1;
  reg signed [FFT_W-1:0] im_s1;
  reg                    last_s1;
  reg signed [FFT_W-1:0] re_s2;
  reg signed [FFT_W-1:0] im_s2;
  reg                    last_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_s1   <= {FFT_W{1'b0}};
      im_s1   <= {FFT_W{1'b0}};
      last_s1 <= 1'b0;
      re_s2   <= {FFT_W{1'b0}};
      im_s2   <= {FFT_W{1'b0}};
      last_s2 <= 1'b0;
    end else begin
      re_s1   <= fo_re;
      im_s1   <= fo_im;
      last_s1 <= unload_hit && fo_last;
      re_s2   <= re_s1;
      im_s2   <= im_s1;
      last_s2 <= last_s1;
    end
  end

  // ==========================================================================
  // Position counters
  // ==========================================================================
  // Each counter holds k modulo its period for the previous carrier and is
  // forced to zero at k = 0, so the CP-check margin does not disturb it.
  reg [CFG_DX_W+CFG_DY_W-1:0] sp_count_q;
  reg [CFG_DX_W-1:0] dx_count_q;
  reg [PM_AW-1:0] dx_col_q;
  reg [CFG_P2DX_W-1:0] p2_count_q;
  reg [PM_AW-1:0] p2_col_q;
  reg [CFG_SEED_W-1:0] prbs_q;

  wire valid_s2 = cls_valid_s2 && active_q;
  wire at_zero = (k_s2 == 0);
  wire in_band = !k_s2[K_W-1] && (k_s2 < $signed({1'b0, ktot_q}));

  wire [CFG_DX_W+CFG_DY_W-1:0] sp_count = at_zero ? {(CFG_DX_W + CFG_DY_W) {1'b0}}
      : (sp_count_q == period_q - 1'b1) ? {(CFG_DX_W + CFG_DY_W) {1'b0}} : sp_count_q + 1'b1;
  wire dx_wrap = (dx_count_q == dx_q - 1'b1);
  wire [CFG_DX_W-1:0] dx_count = at_zero ? {CFG_DX_W{1'b0}}
      : dx_wrap ? {CFG_DX_W{1'b0}} : dx_count_q + 1'b1;
  wire [PM_AW-1:0] dx_col = at_zero ? {PM_AW{1'b0}} : dx_wrap ? dx_col_q + 1'b1 : dx_col_q;
  wire p2_wrap = (p2_count_q == p2dx_q - 1'b1);
  wire [CFG_P2DX_W-1:0] p2_count = at_zero ? {CFG_P2DX_W{1'b0}}
      : p2_wrap ? {CFG_P2DX_W{1'b0}} : p2_count_q + 1'b1;
  wire [PM_AW-1:0] p2_col = at_zero ? {PM_AW{1'b0}} : p2_wrap ? p2_col_q + 1'b1 : p2_col_q;

  // reference sequence, x^11 + x^2 + 1, one step a carrier
  wire [CFG_SEED_W-1:0] prbs = at_zero ? seed_q : prbs_q;
  wire ref_bit = prbs[CFG_SEED_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_count_q <= {(CFG_DX_W + CFG_DY_W) {1'b0}};
      dx_count_q <= {CFG_DX_W{1'b0}};
      dx_col_q   <= {PM_AW{1'b0}};
      p2_count_q <= {CFG_P2DX_W{1'b0}};
      p2_col_q   <= {PM_AW{1'b0}};
      prbs_q     <= {CFG_SEED_W{1'b0}};
    end else if (valid_s2 && !k_s2[K_W-1]) begin
      sp_count_q <= sp_count;
      dx_count_q <= dx_count;
      dx_col_q   <= dx_col;
      p2_count_q <= p2_count;
      p2_col_q   <= p2_col;
      prbs_q     <= {prbs[CFG_SEED_W-2:0], prbs[CFG_SEED_W-1] ^ prbs[1]};
    end
  end

  // ==========================================================================
  // Observation select
  // ==========================================================================
  reg             obs_s2;
  reg [PM_AW-1:0] col_s2;
  reg [      1:0] bank_s2;
  reg [      1:0] amp_sel_s2;

  always @(*) begin
    obs_s2     = 1'b0;
    col_s2     = dx_col;
    bank_s2    = {1'b0, group_odd_q};
    amp_sel_s2 = 2'd0;
    case (stype_q)
      STYPE_P2: begin
        obs_s2     = (cls_s2 == CLS_P2P) && (p2_count == 0);
        col_s2     = p2_col;
        bank_s2    = 2'd2;
        amp_sel_s2 = 2'd2;
      end
      STYPE_FC: begin
        obs_s2     = (cls_s2 == CLS_P2P) && (dx_count == 0);
        bank_s2    = 2'd2;
        amp_sel_s2 = 2'd3;
      end
      STYPE_DATA, STYPE_TDATA: begin
        obs_s2 = (cls_s2 == CLS_SP) && (sp_count == sp_phase_q);
      end
      default: obs_s2 = 1'b0;
    endcase
    if (cls_s2 == CLS_CP) amp_sel_s2 = 2'd1;
  end

  // ==========================================================================
  // Cell write and estimate
  // ==========================================================================
  // The estimate is Y * sign / A, with 1/A as unsigned Q1.15.
  reg                     obs_s3;
  reg                     sign_s3;
  reg        [ PM_AW-1:0] col_s3;
  reg        [       1:0] bank_s3;
  reg                     last_s3;
  reg signed [FFT_W+16:0] re_prod_s3;
  reg signed [FFT_W+16:0] im_prod_s3;

  wire       [      15:0] recip_sel = recip[{bank_sel_q, amp_sel_s2}*16+:16];
  wire                    sign_s2 = ref_bit ^ pn_bit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_we      <= 1'b0;
      dd_addr    <= {DD_AW{1'b0}};
      dd_wdata   <= {DD_W{1'b0}};
      obs_s3     <= 1'b0;
      sign_s3    <= 1'b0;
      col_s3     <= {PM_AW{1'b0}};
      bank_s3    <= 2'd0;
      last_s3    <= 1'b0;
      re_prod_s3 <= {(FFT_W + 17) {1'b0}};
      im_prod_s3 <= {(FFT_W + 17) {1'b0}};
    end else begin
      // a probe leaves the data delay alone
      dd_we   <= valid_s2 && in_band && !probe_q;
      obs_s3  <= valid_s2 && in_band && obs_s2;
      last_s3 <= last_s2 && active_q;
      if (valid_s2 && in_band) begin
        dd_addr    <= k_s2[DD_AW-1:0];
        dd_wdata   <= {sign_s2, cls_s2, im_s2, re_s2};
        sign_s3    <= sign_s2;
        col_s3     <= col_s2;
        bank_s3    <= bank_s2;
        re_prod_s3 <= re_s2 * $signed({1'b0, recip_sel});
        im_prod_s3 <= im_s2 * $signed({1'b0, recip_sel});
      end
    end
  end

  // Round first, then apply the sign and saturate a stage later. A 16-bit cell
  // times a 17-bit reciprocal fits 18 bits after the shift, so the upper bits
  // of the rounding sum are sign copies.
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [FFT_W+1:0] round_q15;
    input signed [FFT_W+16:0] value;
    reg signed [FFT_W+16:0] scaled;
    begin
      scaled    = (value + 33'sd16384) >>> 15;
      round_q15 = scaled[FFT_W+1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function signed [15:0] sign_saturate;
    input signed [FFT_W+1:0] value;
    input negate;
    reg signed [FFT_W+1:0] signed_value;
    begin
      signed_value = negate ? -value : value;
      if (signed_value > 32767) sign_saturate = 16'sd32767;
      else if (signed_value < -32768) sign_saturate = -16'sd32768;
      else sign_saturate = signed_value[15:0];
    end
  endfunction

  reg                    obs_s4;
  reg                    sign_s4;
  reg        [PM_AW-1:0] col_s4;
  reg        [      1:0] bank_s4;
  reg                    last_s4;
  reg signed [FFT_W+1:0] re_s4;
  reg signed [FFT_W+1:0] im_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_s4  <= 1'b0;
      sign_s4 <= 1'b0;
      col_s4  <= {PM_AW{1'b0}};
      bank_s4 <= 2'd0;
      last_s4 <= 1'b0;
      re_s4   <= {(FFT_W + 2) {1'b0}};
      im_s4   <= {(FFT_W + 2) {1'b0}};
    end else begin
      obs_s4  <= obs_s3;
      last_s4 <= last_s3 && !ctl_restart;
      if (obs_s3) begin
        sign_s4 <= sign_s3;
        col_s4  <= col_s3;
        bank_s4 <= bank_s3;
        re_s4   <= round_q15(re_prod_s3);
        im_s4   <= round_q15(im_prod_s3);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_we    <= 1'b0;
      pm_bank  <= 2'd0;
      pm_addr  <= {PM_AW{1'b0}};
      pm_wdata <= 32'd0;
      ul_end   <= 1'b0;

      ul_probe_end <= 1'b0;
    end else begin
      pm_we        <= obs_s4;
      ul_end       <= last_s4 && !ctl_restart && !probe_q;
      ul_probe_end <= last_s4 && !ctl_restart && probe_q;
      if (obs_s4) begin
        pm_bank  <= bank_s4;
        pm_addr  <= col_s4;
        pm_wdata <= {sign_saturate(im_s4, sign_s4), sign_saturate(re_s4, sign_s4)};
      end
    end
  end

endmodule
