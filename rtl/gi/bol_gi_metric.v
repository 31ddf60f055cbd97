// ============================================================================
// bol_gi_metric.v : guard-interval metric over host hypotheses
// ============================================================================
module bol_gi_metric (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire        [32*32-1:0] ctl_vec,
    input  wire                    cfg_dvbt,
    input  wire                    ctl_restart,
    input  wire                    ctl_gi_en,
    input  wire        [      3:0] t2_log2,
    // samples
    input  wire                    in_valid,
    input  wire signed [     11:0] in_i,
    input  wire signed [     11:0] in_q,
    input  wire        [     31:0] in_sidx,
    output wire                    busy,
    // ring reads
    output wire                    mr_req,
    output wire        [     31:0] mr_sidx,
    input  wire                    mr_gnt,
    input  wire                    mr_valid,
    input  wire        [     23:0] mr_data,
    // result
    output reg                     found_valid,
    output reg         [     12:0] found_len,
    output reg         [      3:0] found_log2,
    output reg         [     31:0] found_sidx,
    output reg         [     15:0] stat_peak,
    output reg         [      2:0] stat_hyp,
    output reg                     stat_found
);

  // the shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  `include "bol_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NHYP = 8;
  localparam HW = 3;
  localparam ACC_W = 40;
  localparam M_W = ACC_W + 1;
  localparam Q_W = 12;
  localparam FILL_W = 17;
  localparam CNT_W = 17;
  localparam DIV_STEPS = 13;
  localparam [Q_W-1:0] RHO_ONE = {Q_W{1'b1}};

  // ==========================================================================
  // Hypotheses
  // ==========================================================================
  wire [      3:0] gin = ctl_vec[CTL_GIN_LSB+:4];
  wire [  Q_W-1:0] githr = ctl_vec[CTL_GITHR_LSB+:Q_W];
  wire [      3:0] giavg = ctl_vec[CTL_GIAVG_LSB+:4];

  wire [      3:0] hyp_log2                            [0:NHYP-1];
  wire [     12:0] hyp_gi                              [0:NHYP-1];
  wire [CNT_W-1:0] hyp_n                               [0:NHYP-1];
  wire [CNT_W-1:0] hyp_ng                              [0:NHYP-1];
  wire [     12:0] hyp_lmin                            [0:NHYP-1];
  wire [     12:0] hyp_step                            [0:NHYP-1];

  genvar g;
  generate
    for (g = 0; g < NHYP; g = g + 1) begin : g_hyp
      assign hyp_log2[g] = ctl_vec[CTL_GIHYP_LSB+32*g+13+:4];
      assign hyp_gi[g]   = ctl_vec[CTL_GIHYP_LSB+32*g+:13];
      assign hyp_n[g]    = {{(CNT_W - 1) {1'b0}}, 1'b1} << hyp_log2[g];
      assign hyp_ng[g]   = hyp_n[g] + {4'd0, hyp_gi[g]};
      assign hyp_lmin[g] = (hyp_gi[g] < 13'd4) ? 13'd1 : {2'd0, hyp_gi[g][12:2]};
      assign hyp_step[g] = (hyp_gi[g] < 13'd8) ? 13'd1 : {3'd0, hyp_gi[g][12:3]};
    end
  endgenerate

  // ==========================================================================
  // Per-hypothesis state
  // ==========================================================================
  reg [NHYP-1:0] act_q;
  reg signed [ACC_W-1:0] acc_re_q[0:NHYP-1];
  reg signed [ACC_W-1:0] acc_im_q[0:NHYP-1];
  reg [ACC_W-1:0] acc_e_q[0:NHYP-1];
  reg [12:0] fill_q[0:NHYP-1];
  reg [12:0] len_q[0:NHYP-1];
  reg [Q_W-1:0] rho_q[0:NHYP-1];
  reg [CNT_W-1:0] per_q[0:NHYP-1];
  reg signed [M_W-1:0] pk_m_q[0:NHYP-1];
  reg [ACC_W-1:0] pk_mag_q[0:NHYP-1];
  reg [ACC_W-1:0] pk_e_q[0:NHYP-1];
  reg [31:0] pk_sidx_q[0:NHYP-1];
  reg [NHYP-1:0] pk_seen_q;
  reg [NHYP-1:0] per_ok_q;
  reg [NHYP-1:0] clr_q;
  reg [NHYP-1:0] ev_req_q;
  reg [ACC_W-1:0] ev_mag_q[0:NHYP-1];
  reg [ACC_W-1:0] ev_e_q[0:NHYP-1];
  reg [31:0] ev_sidx_q[0:NHYP-1];
  reg [31:0] prev_sidx_q[0:NHYP-1];
  reg [NHYP-1:0] prev_ok_q;
  reg [1:0] hits_q[0:NHYP-1];
  reg [7:0] nev_q[0:NHYP-1];

  reg en_q;
  reg done_q;
  reg [FILL_W-1:0] fill_ring_q;

  wire en_rise = ctl_gi_en && !en_q;

  // fields of other units; the low product bits are the rounded-off part
  // of the weight, the top bits of the differences are sign copies
  wire unused_bits;

  // ==========================================================================
  // Read sequencer
  // ==========================================================================
  reg seq_q;
  reg [HW:0] seq_h_q;
  reg [1:0] seq_k_q;
  reg signed [11:0] x_i_q;
  reg signed [11:0] x_q_q;
  reg [31:0] x_sidx_q;
  reg [FILL_W-1:0] x_fill_q;

  wire [HW-1:0] sh = seq_h_q[HW-1:0];
  wire h_ready = act_q[sh] && ({{(FILL_W - CNT_W) {1'b0}}, hyp_ng[sh]} <= x_fill_q);
  wire [31:0] delay_n = {15'd0, hyp_n[sh]};
  wire [31:0] delay_l = {19'd0, len_q[sh]};

  reg [31:0] rd_addr;
  always @(*) begin
    case (seq_k_q)
      2'd0:    rd_addr = x_sidx_q - delay_n;
      2'd1:    rd_addr = x_sidx_q - delay_l;
      default: rd_addr = x_sidx_q - delay_l - delay_n;
    endcase
  end

  assign mr_req  = seq_q && !seq_h_q[HW] && h_ready;
  assign mr_sidx = rd_addr;

  // every read leaves with its hypothesis and slot and returns two cycles later
  reg [HW+2:0] tag_p1_q;
  reg [HW+2:0] tag_p2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q       <= 1'b0;
      seq_h_q     <= {(HW + 1) {1'b0}};
      seq_k_q     <= 2'd0;
      x_i_q       <= 12'sd0;
      x_q_q       <= 12'sd0;
      x_sidx_q    <= 32'd0;
      x_fill_q    <= {FILL_W{1'b0}};
      fill_ring_q <= {FILL_W{1'b0}};
      en_q        <= 1'b0;
      tag_p1_q    <= {(HW + 3) {1'b0}};
      tag_p2_q    <= {(HW + 3) {1'b0}};
    end else begin
      en_q <= ctl_gi_en && !ctl_restart;

      if (ctl_restart) fill_ring_q <= {FILL_W{1'b0}};
      else if (in_valid && (fill_ring_q != {FILL_W{1'b1}})) fill_ring_q <= fill_ring_q + 1'b1;

      if (in_valid && en_q && !ctl_restart && !seq_q) begin
        seq_q    <= 1'b1;
        seq_h_q  <= {(HW + 1) {1'b0}};
        seq_k_q  <= 2'd0;
        x_i_q    <= in_i;
        x_q_q    <= in_q;
        x_sidx_q <= in_sidx;
        x_fill_q <= fill_ring_q;
      end else if (seq_q) begin
        if (seq_h_q[HW]) begin
          seq_q <= 1'b0;
        end else if (!h_ready) begin
          seq_h_q <= seq_h_q + 1'b1;
          seq_k_q <= 2'd0;
        end else if (mr_gnt) begin
          if (seq_k_q == 2'd2) begin
            seq_k_q <= 2'd0;
            seq_h_q <= seq_h_q + 1'b1;
          end else begin
            seq_k_q <= seq_k_q + 1'b1;
          end
        end
      end

      tag_p1_q <= {mr_gnt, sh, seq_k_q};
      tag_p2_q <= tag_p1_q;
    end
  end

  // the pipeline behind the reads holds its own copy of the sample
  assign busy = seq_q;

  // ==========================================================================
  // Return collection
  // ==========================================================================
  reg signed [11:0] ra_i_q, ra_q_q, rb_i_q, rb_q_q;
  reg signed [11:0] c0_xi_q, c0_xq_q;
  reg        [  31:0] c0_sidx_q;
  reg signed [  11:0] xs_i_q     [0:1];
  reg signed [  11:0] xs_q_q     [0:1];
  reg        [  31:0] xs_sidx_q  [0:1];
  reg                 c0_valid_q;
  reg        [HW-1:0] c0_h_q;
  reg signed [11:0] c0_ai_q, c0_aq_q, c0_bi_q, c0_bq_q, c0_ci_q, c0_cq_q;
  wire        [ 1:0] ret_k = tag_p2_q[1:0];
  wire               ret_hit = mr_valid && tag_p2_q[HW+2];

  wire signed [11:0] ret_i = mr_data[11:0];
  wire signed [11:0] ret_q = mr_data[23:12];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c0_valid_q <= 1'b0;
      c0_h_q     <= {HW{1'b0}};
    end else begin
      c0_valid_q <= ret_hit && (ret_k == 2'd2) && !ctl_restart;
      if (ret_hit) c0_h_q <= tag_p2_q[HW+1:2];
    end
  end

  // sample copies follow the reads, so a new sample can start while the
  // previous one is still in the arithmetic
  always @(posedge clk) begin
    xs_i_q[0]    <= x_i_q;
    xs_q_q[0]    <= x_q_q;
    xs_sidx_q[0] <= x_sidx_q;
    xs_i_q[1]    <= xs_i_q[0];
    xs_q_q[1]    <= xs_q_q[0];
    xs_sidx_q[1] <= xs_sidx_q[0];
    if (ret_hit) begin
      case (ret_k)
        2'd0: begin
          ra_i_q <= ret_i;
          ra_q_q <= ret_q;
        end
        2'd1: begin
          rb_i_q <= ret_i;
          rb_q_q <= ret_q;
        end
        default: begin
          c0_ai_q   <= ra_i_q;
          c0_aq_q   <= ra_q_q;
          c0_bi_q   <= rb_i_q;
          c0_bq_q   <= rb_q_q;
          c0_ci_q   <= ret_i;
          c0_cq_q   <= ret_q;
          c0_xi_q   <= xs_i_q[1];
          c0_xq_q   <= xs_q_q[1];
          c0_sidx_q <= xs_sidx_q[1];
        end
      endcase
    end
  end

  // ==========================================================================
  // C1 products
  // ==========================================================================
  reg          c1_valid_q;
  reg [HW-1:0] c1_h_q;
  reg [  31:0] c1_sidx_q;
  reg signed [23:0] p_xa_ii, p_xa_qq, p_xa_qi, p_xa_iq;
  reg signed [23:0] p_bc_ii, p_bc_qq, p_bc_qi, p_bc_iq;
  reg [23:0] p_xx, p_aa, p_bb, p_cc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c1_valid_q <= 1'b0;
    else c1_valid_q <= c0_valid_q && !ctl_restart;
  end

  wire signed [23:0] sq_xi = c0_xi_q * c0_xi_q;
  wire signed [23:0] sq_xq = c0_xq_q * c0_xq_q;
  wire signed [23:0] sq_ai = c0_ai_q * c0_ai_q;
  wire signed [23:0] sq_aq = c0_aq_q * c0_aq_q;
  wire signed [23:0] sq_bi = c0_bi_q * c0_bi_q;
  wire signed [23:0] sq_bq = c0_bq_q * c0_bq_q;
  wire signed [23:0] sq_ci = c0_ci_q * c0_ci_q;
  wire signed [23:0] sq_cq = c0_cq_q * c0_cq_q;

  always @(posedge clk) begin
    c1_h_q    <= c0_h_q;
    c1_sidx_q <= c0_sidx_q;
    p_xa_ii   <= c0_xi_q * c0_ai_q;
    p_xa_qq   <= c0_xq_q * c0_aq_q;
    p_xa_qi   <= c0_xq_q * c0_ai_q;
    p_xa_iq   <= c0_xi_q * c0_aq_q;
    p_bc_ii   <= c0_bi_q * c0_ci_q;
    p_bc_qq   <= c0_bq_q * c0_cq_q;
    p_bc_qi   <= c0_bq_q * c0_ci_q;
    p_bc_iq   <= c0_bi_q * c0_cq_q;
    p_xx      <= $unsigned(sq_xi) + $unsigned(sq_xq);
    p_aa      <= $unsigned(sq_ai) + $unsigned(sq_aq);
    p_bb      <= $unsigned(sq_bi) + $unsigned(sq_bq);
    p_cc      <= $unsigned(sq_ci) + $unsigned(sq_cq);
  end

  // ==========================================================================
  // C2 terms
  // ==========================================================================
  reg          c2_valid_q;
  reg [HW-1:0] c2_h_q;
  reg [  31:0] c2_sidx_q;
  reg signed [24:0] in_re_q, in_im_q, out_re_q, out_im_q;
  reg [24:0] in_e_q, out_e_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c2_valid_q <= 1'b0;
    else c2_valid_q <= c1_valid_q && !ctl_restart;
  end

  always @(posedge clk) begin
    c2_h_q    <= c1_h_q;
    c2_sidx_q <= c1_sidx_q;
    in_re_q   <= {p_xa_ii[23], p_xa_ii} + {p_xa_qq[23], p_xa_qq};
    in_im_q   <= {p_xa_qi[23], p_xa_qi} - {p_xa_iq[23], p_xa_iq};
    out_re_q  <= {p_bc_ii[23], p_bc_ii} + {p_bc_qq[23], p_bc_qq};
    out_im_q  <= {p_bc_qi[23], p_bc_qi} - {p_bc_iq[23], p_bc_iq};
    in_e_q    <= {1'b0, p_xx} + {1'b0, p_aa};
    out_e_q   <= {1'b0, p_bb} + {1'b0, p_cc};
  end

  // ==========================================================================
  // C3 sliding sums
  // ==========================================================================
  wire [HW-1:0] h3 = c2_h_q;
  wire clr3 = clr_q[h3];
  wire [12:0] fill3 = clr3 ? 13'd0 : fill_q[h3];
  wire full3 = (fill3 == len_q[h3]);
  wire signed [ACC_W-1:0] base_re3 = clr3 ? {ACC_W{1'b0}} : acc_re_q[h3];
  wire signed [ACC_W-1:0] base_im3 = clr3 ? {ACC_W{1'b0}} : acc_im_q[h3];
  wire [ACC_W-1:0] base_e3 = clr3 ? {ACC_W{1'b0}} : acc_e_q[h3];
  wire signed [ACC_W-1:0] sub_re3 = full3 ? {{(ACC_W - 25) {out_re_q[24]}}, out_re_q} : {ACC_W{1'b0}};
  wire signed [ACC_W-1:0] sub_im3 = full3 ? {{(ACC_W - 25) {out_im_q[24]}}, out_im_q} : {ACC_W{1'b0}};
  wire [ACC_W-1:0] sub_e3 = full3 ? {{(ACC_W - 25) {1'b0}}, out_e_q} : {ACC_W{1'b0}};
  wire signed [ACC_W-1:0] new_re3 = base_re3 + {{(ACC_W - 25) {in_re_q[24]}}, in_re_q} - sub_re3;
  wire signed [ACC_W-1:0] new_im3 = base_im3 + {{(ACC_W - 25) {in_im_q[24]}}, in_im_q} - sub_im3;
  wire [ACC_W-1:0] new_e3 = base_e3 + {{(ACC_W - 25) {1'b0}}, in_e_q} - sub_e3;
  wire [12:0] new_fill3 = full3 ? fill3 : fill3 + 1'b1;

  reg c3_valid_q;
  reg c3_full_q;
  reg [HW-1:0] c3_h_q;
  reg [31:0] c3_sidx_q;
  reg [ACC_W-1:0] c3_ax_q, c3_ay_q, c3_e_q;

  integer hi;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c3_valid_q <= 1'b0;
      c3_full_q  <= 1'b0;
      for (hi = 0; hi < NHYP; hi = hi + 1) begin
        acc_re_q[hi] <= {ACC_W{1'b0}};
        acc_im_q[hi] <= {ACC_W{1'b0}};
        acc_e_q[hi]  <= {ACC_W{1'b0}};
        fill_q[hi]   <= 13'd0;
      end
    end else begin
      c3_valid_q <= c2_valid_q && !ctl_restart && !en_rise;
      if (c2_valid_q) begin
        acc_re_q[h3] <= new_re3;
        acc_im_q[h3] <= new_im3;
        acc_e_q[h3]  <= new_e3;
        fill_q[h3]   <= new_fill3;
        c3_full_q    <= (new_fill3 == len_q[h3]);
      end
      if (en_rise || ctl_restart) begin
        for (hi = 0; hi < NHYP; hi = hi + 1) fill_q[hi] <= 13'd0;
      end
    end
  end

  always @(posedge clk) begin
    c3_h_q    <= h3;
    c3_sidx_q <= c2_sidx_q;
    c3_ax_q   <= new_re3[ACC_W-1] ? -new_re3 : new_re3;
    c3_ay_q   <= new_im3[ACC_W-1] ? -new_im3 : new_im3;
    c3_e_q    <= new_e3;
  end

  // ==========================================================================
  // C4 ordering and weight products
  // ==========================================================================
  wire [Q_W-1:0] rho4 = rho_q[c3_h_q];

  reg            c4_valid_q;
  reg            c4_full_q;
  reg  [ HW-1:0] c4_h_q;
  reg  [   31:0] c4_sidx_q;
  reg [ACC_W-1:0] c4_hi_q, c4_lo_q, c4_e_q;
  reg [Q_W+19:0] c4_wlo_q;
  reg [Q_W+19:0] c4_whi_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c4_valid_q <= 1'b0;
    else c4_valid_q <= c3_valid_q && !ctl_restart && !en_rise;
  end

  always @(posedge clk) begin
    c4_full_q <= c3_full_q;
    c4_h_q    <= c3_h_q;
    c4_sidx_q <= c3_sidx_q;
    c4_hi_q   <= (c3_ax_q > c3_ay_q) ? c3_ax_q : c3_ay_q;
    c4_lo_q   <= (c3_ax_q > c3_ay_q) ? c3_ay_q : c3_ax_q;
    c4_e_q    <= c3_e_q;
    c4_wlo_q  <= rho4 * c3_e_q[19:0];
    c4_whi_q  <= rho4 * c3_e_q[39:20];
  end

  // ==========================================================================
  // C5 magnitude and weight
  // ==========================================================================
  // |P| ~ max(hi, 7/8 hi + 1/2 lo), within 3 % of the true magnitude;
  // the choice is made on lo/2 > hi/8 so that it runs beside the adder
  wire [    ACC_W-1:0] alt5 = c4_hi_q - (c4_hi_q >> 3) + (c4_lo_q >> 1);
  wire                 use_alt5 = (c4_lo_q >> 1) > (c4_hi_q >> 3);
  // weight = rho * E / 2 with rho in Q0.12
  wire [Q_W+ACC_W-1:0] rho_e5 = {c4_whi_q, 20'd0} + {20'd0, c4_wlo_q};

  reg                  c5_valid_q;
  reg                  c5_full_q;
  reg  [       HW-1:0] c5_h_q;
  reg  [         31:0] c5_sidx_q;
  reg [ACC_W-1:0] c5_mag_q, c5_e_q, c5_w_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c5_valid_q <= 1'b0;
    else c5_valid_q <= c4_valid_q && !ctl_restart && !en_rise;
  end

  always @(posedge clk) begin
    c5_full_q <= c4_full_q;
    c5_h_q    <= c4_h_q;
    c5_sidx_q <= c4_sidx_q;
    c5_mag_q  <= use_alt5 ? alt5 : c4_hi_q;
    c5_e_q    <= c4_e_q;
    c5_w_q    <= {1'b0, rho_e5[Q_W+ACC_W-1:13]};
  end

  // ==========================================================================
  // C6 metric
  // ==========================================================================
  reg          c6_valid_q;
  reg          c6_full_q;
  reg [HW-1:0] c6_h_q;
  reg [  31:0] c6_sidx_q;
  reg [ACC_W-1:0] c6_mag_q, c6_e_q;
  reg signed [M_W-1:0] c6_m_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c6_valid_q <= 1'b0;
    else c6_valid_q <= c5_valid_q && !ctl_restart && !en_rise;
  end

  always @(posedge clk) begin
    c6_full_q <= c5_full_q;
    c6_h_q    <= c5_h_q;
    c6_sidx_q <= c5_sidx_q;
    c6_mag_q  <= c5_mag_q;
    c6_e_q    <= c5_e_q;
    c6_m_q    <= $signed({1'b0, c5_mag_q}) - $signed({1'b0, c5_w_q});
  end

  // ==========================================================================
  // C7 peak and period
  // ==========================================================================
  wire [HW-1:0] h6 = c6_h_q;
  wire          per_end6 = (per_q[h6] == hyp_ng[h6] - 1'b1);
  wire          better6 = c6_full_q && (!pk_seen_q[h6] || (c6_m_q > pk_m_q[h6]));

  // ==========================================================================
  // Period evaluation
  // ==========================================================================
  localparam [1:0] EV_IDLE = 2'd0;
  localparam [1:0] EV_DIV = 2'd1;
  localparam [1:0] EV_POST = 2'd2;
  localparam [1:0] EV_FIN = 2'd3;

  reg        [          1:0] ev_st_q;
  reg        [       HW-1:0] ev_h_q;
  reg        [          3:0] ev_cnt_q;
  reg        [      ACC_W:0] ev_rem_q;
  reg        [DIV_STEPS-1:0] ev_quo_q;
  reg                        ev_sat_q;
  reg                        ev_zero_q;
  reg signed [         31:0] ev_delta_q;
  reg        [      Q_W-1:0] ev_q_q;
  reg        [      Q_W-1:0] rho_new_q;
  reg                        ev_cons_q;

  // lowest pending hypothesis
  reg        [       HW-1:0] ev_pick;
  reg                        ev_any;
  integer                    pi;
  always @(*) begin
    ev_pick = {HW{1'b0}};
    ev_any  = 1'b0;
    for (pi = NHYP - 1; pi >= 0; pi = pi - 1) begin
      if (ev_req_q[pi]) begin
        ev_pick = pi[HW-1:0];
        ev_any  = 1'b1;
      end
    end
  end

  wire [ACC_W:0] ev_den = {1'b0, ev_e_q[ev_h_q]};
  wire [ACC_W:0] ev_shift = {ev_rem_q[ACC_W-1:0], 1'b0};
  wire ev_ge = (ev_shift >= ev_den);
  wire [Q_W-1:0]     ev_q = ev_zero_q ? {Q_W{1'b0}}
                          : (ev_sat_q || ev_quo_q[DIV_STEPS-1]) ? RHO_ONE : ev_quo_q[Q_W-1:0];

  // growing average, log2 of the evaluations seen, up to the host limit
  wire [7:0] nev = nev_q[ev_h_q];
  wire [3:0]         nev_msb = nev[7] ? 4'd7 : nev[6] ? 4'd6 : nev[5] ? 4'd5 : nev[4] ? 4'd4
                             : nev[3] ? 4'd3 : nev[2] ? 4'd2 : nev[1] ? 4'd1 : 4'd0;
  wire [3:0] avg_sh = (nev_msb < giavg) ? nev_msb : giavg;
  wire signed [Q_W+1:0] rho_diff = $signed({2'd0, ev_q}) - $signed({2'd0, rho_q[ev_h_q]});
  wire signed [Q_W+1:0] rho_step = rho_diff >>> avg_sh;
  wire [Q_W-1:0] rho_new = (nev == 8'd0) ? ev_q : rho_q[ev_h_q] + rho_step[Q_W-1:0];

  wire [HW-1:0] eh = ev_h_q;
  wire signed [32:0] ev_delta = $signed(
      {1'b0, ev_sidx_q[eh]}
  ) - $signed(
      {1'b0, prev_sidx_q[eh]}
  ) - $signed(
      {16'd0, hyp_ng[eh]}
  );
  wire [12:0] ev_tol = {2'd0, hyp_gi[eh][12:2]};
  wire ev_cons = prev_ok_q[eh] && (ev_delta_q <= $signed(
      {19'd0, ev_tol}
  )) && (ev_delta_q >= -$signed(
      {19'd0, ev_tol}
  ));
  wire ev_hit = ev_cons_q && (ev_q_q >= githr);
  wire ev_shrink = (rho_new_q < githr) && (len_q[eh] > hyp_lmin[eh]);
  wire [12:0]        len_dn = (len_q[eh] > hyp_lmin[eh] + hyp_step[eh]) ? len_q[eh] - hyp_step[eh]
                                                                      : hyp_lmin[eh];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q       <= {NHYP{1'b0}};
      pk_seen_q   <= {NHYP{1'b0}};
      per_ok_q    <= {NHYP{1'b0}};
      clr_q       <= {NHYP{1'b0}};
      ev_req_q    <= {NHYP{1'b0}};
      prev_ok_q   <= {NHYP{1'b0}};
      done_q      <= 1'b0;
      ev_st_q     <= EV_IDLE;
      ev_h_q      <= {HW{1'b0}};
      ev_cnt_q    <= 4'd0;
      ev_rem_q    <= {(ACC_W + 1) {1'b0}};
      ev_quo_q    <= {DIV_STEPS{1'b0}};
      ev_sat_q    <= 1'b0;
      ev_zero_q   <= 1'b0;
      ev_delta_q  <= 32'sd0;
      ev_q_q      <= {Q_W{1'b0}};
      rho_new_q   <= {Q_W{1'b0}};
      ev_cons_q   <= 1'b0;
      found_valid <= 1'b0;
      found_len   <= 13'd0;
      found_log2  <= 4'd0;
      found_sidx  <= 32'd0;
      stat_peak   <= 16'd0;
      stat_hyp    <= 3'd0;
      stat_found  <= 1'b0;
      for (hi = 0; hi < NHYP; hi = hi + 1) begin
        len_q[hi]       <= 13'd0;
        rho_q[hi]       <= RHO_ONE;
        per_q[hi]       <= {CNT_W{1'b0}};
        pk_m_q[hi]      <= {M_W{1'b0}};
        pk_mag_q[hi]    <= {ACC_W{1'b0}};
        pk_e_q[hi]      <= {ACC_W{1'b0}};
        pk_sidx_q[hi]   <= 32'd0;
        ev_mag_q[hi]    <= {ACC_W{1'b0}};
        ev_e_q[hi]      <= {ACC_W{1'b0}};
        ev_sidx_q[hi]   <= 32'd0;
        prev_sidx_q[hi] <= 32'd0;
        hits_q[hi]      <= 2'd0;
        nev_q[hi]       <= 8'd0;
      end
    end else if (ctl_restart || en_rise) begin
      pk_seen_q   <= {NHYP{1'b0}};
      per_ok_q    <= {NHYP{1'b1}};
      clr_q       <= {NHYP{1'b1}};
      ev_req_q    <= {NHYP{1'b0}};
      prev_ok_q   <= {NHYP{1'b0}};
      done_q      <= 1'b0;
      ev_st_q     <= EV_IDLE;
      found_valid <= 1'b0;
      stat_found  <= 1'b0;
      for (hi = 0; hi < NHYP; hi = hi + 1) begin
        act_q[hi] <= (hi < gin) && (hyp_gi[hi] != 13'd0) && (cfg_dvbt || (hyp_log2[hi] == t2_log2));
        len_q[hi] <= hyp_gi[hi];
        rho_q[hi] <= RHO_ONE;
        per_q[hi] <= {CNT_W{1'b0}};
        hits_q[hi] <= 2'd0;
        nev_q[hi] <= 8'd0;
      end
    end else begin
      found_valid <= 1'b0;

      // clear taken by the sums
      if (c2_valid_q) clr_q[h3] <= 1'b0;

      // peak and period
      if (c6_valid_q) begin
        if (per_end6) begin
          per_q[h6]     <= {CNT_W{1'b0}};
          pk_seen_q[h6] <= 1'b0;
          per_ok_q[h6]  <= 1'b1;
          if (per_ok_q[h6] && c6_full_q) begin
            ev_req_q[h6]  <= 1'b1;
            ev_mag_q[h6]  <= better6 ? c6_mag_q : pk_mag_q[h6];
            ev_e_q[h6]    <= better6 ? c6_e_q : pk_e_q[h6];
            ev_sidx_q[h6] <= better6 ? c6_sidx_q : pk_sidx_q[h6];
          end
        end else begin
          per_q[h6] <= per_q[h6] + 1'b1;
          if (!c6_full_q) per_ok_q[h6] <= 1'b0;
          if (better6) begin
            pk_seen_q[h6] <= 1'b1;
            pk_m_q[h6]    <= c6_m_q;
            pk_mag_q[h6]  <= c6_mag_q;
            pk_e_q[h6]    <= c6_e_q;
            pk_sidx_q[h6] <= c6_sidx_q;
          end
        end
      end

      // evaluation
      case (ev_st_q)
        EV_IDLE: begin
          if (ev_any) begin
            ev_st_q <= EV_DIV;
            ev_h_q <= ev_pick;
            ev_cnt_q <= 4'd0;
            ev_rem_q <= {1'b0, ev_mag_q[ev_pick]};
            ev_quo_q <= {DIV_STEPS{1'b0}};
            ev_sat_q <= ({ev_mag_q[ev_pick], 1'b0} >= {1'b0, ev_e_q[ev_pick]});
            ev_zero_q <= (ev_e_q[ev_pick] == {ACC_W{1'b0}});
          end
        end
        EV_DIV: begin
          ev_rem_q   <= ev_ge ? ev_shift - ev_den : ev_shift;
          ev_quo_q   <= {ev_quo_q[DIV_STEPS-2:0], ev_ge};
          ev_cnt_q   <= ev_cnt_q + 1'b1;
          ev_delta_q <= ev_delta[31:0];
          if (ev_cnt_q == DIV_STEPS - 1) ev_st_q <= EV_POST;
        end
        EV_POST: begin
          ev_st_q   <= EV_FIN;
          ev_q_q    <= ev_q;
          rho_new_q <= rho_new;
          ev_cons_q <= ev_cons;
        end
        default: begin
          ev_st_q         <= EV_IDLE;
          ev_req_q[eh]    <= 1'b0;
          rho_q[eh]       <= rho_new_q;
          nev_q[eh]       <= (nev == 8'hFF) ? nev : nev + 1'b1;
          prev_sidx_q[eh] <= ev_sidx_q[eh];
          if (ev_shrink) begin
            len_q[eh]     <= len_dn;
            clr_q[eh]     <= 1'b1;
            prev_ok_q[eh] <= 1'b0;
            hits_q[eh]    <= 2'd0;
          end else begin
            prev_ok_q[eh] <= 1'b1;
            hits_q[eh]    <= ev_hit ? ((hits_q[eh] == 2'd3) ? 2'd3 : hits_q[eh] + 1'b1) : 2'd0;
          end
          if (!ev_shrink && ev_hit && (hits_q[eh] == 2'd1) && !done_q) begin
            done_q      <= 1'b1;
            found_valid <= 1'b1;
            found_len   <= hyp_gi[eh];
            found_log2  <= hyp_log2[eh];
            found_sidx  <= ev_sidx_q[eh] + {19'd0, hyp_gi[eh]} - {19'd0, len_q[eh]} + 32'd1;
            stat_peak   <= {4'd0, ev_q_q};
            stat_hyp    <= eh;
            stat_found  <= 1'b1;
          end
        end
      endcase
    end
  end

  assign unused_bits = &{1'b0, ctl_vec, rho_e5[12:0], ev_rem_q[ACC_W], rho_step[Q_W+1:Q_W],
                         ev_delta[32]};

endmodule
