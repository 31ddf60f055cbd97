// ============================================================================
// bol_gi_metric_corr.v : guard-interval correlation and metric pipeline
// ============================================================================
module bol_gi_metric_corr #(
    parameter NHYP  = 8,
    parameter HW    = 3,
    parameter ACC_W = 40,
    parameter Q_W   = 12,
    parameter CNT_W = 17
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         ctl_restart,
    input  wire                         ctl_gi_en,
    output wire                         en_rise,
    // hypotheses
    input  wire        [      NHYP-1:0] hyp_act,
    input  wire        [NHYP*CNT_W-1:0] hyp_n_vec,
    input  wire        [NHYP*CNT_W-1:0] hyp_ng_vec,
    input  wire        [   NHYP*13-1:0] hyp_len_vec,
    input  wire        [  NHYP*Q_W-1:0] hyp_rho_vec,
    input  wire        [      NHYP-1:0] hyp_clr,
    // samples
    input  wire                         in_valid,
    input  wire signed [          11:0] in_i,
    input  wire signed [          11:0] in_q,
    input  wire        [          31:0] in_sidx,
    output wire                         busy,
    // ring reads
    output wire                         mr_req,
    output wire        [          31:0] mr_sidx,
    input  wire                         mr_gnt,
    input  wire                         mr_valid,
    input  wire        [          23:0] mr_data,
    // sums taken, clears the hypothesis
    output wire                         sum_valid,
    output wire        [        HW-1:0] sum_h,
    // metric
    output wire                         met_valid,
    output wire                         met_full,
    output wire        [        HW-1:0] met_h,
    output wire        [          31:0] met_sidx,
    output wire        [     ACC_W-1:0] met_mag,
    output wire        [     ACC_W-1:0] met_e,
    output wire signed [       ACC_W:0] met_m,
    output wire        [3*ACC_W+HW+33:0] corr_vec
);

  localparam M_W = ACC_W + 1;
  localparam FILL_W = 17;

  // ==========================================================================
  // Hypothesis fields
  // ==========================================================================
  wire [CNT_W-1:0] hyp_n  [0:NHYP-1];
  wire [CNT_W-1:0] hyp_ng [0:NHYP-1];
  wire [     12:0] hyp_len[0:NHYP-1];
  wire [  Q_W-1:0] hyp_rho[0:NHYP-1];

  genvar g;
  generate
    for (g = 0; g < NHYP; g = g + 1) begin : g_hyp
      assign hyp_n[g]   = hyp_n_vec[CNT_W*g+:CNT_W];
      assign hyp_ng[g]  = hyp_ng_vec[CNT_W*g+:CNT_W];
      assign hyp_len[g] = hyp_len_vec[13*g+:13];
      assign hyp_rho[g] = hyp_rho_vec[Q_W*g+:Q_W];
    end
  endgenerate

  // ==========================================================================
  // Sliding-sum state
  // ==========================================================================
  reg signed [ACC_W-1:0] acc_re_q[0:NHYP-1];
  reg signed [ACC_W-1:0] acc_im_q[0:NHYP-1];
  reg [ACC_W-1:0] acc_e_q[0:NHYP-1];
  reg [12:0] fill_q[0:NHYP-1];

  reg en_q;
  reg [FILL_W-1:0] fill_ring_q;

  assign en_rise = ctl_gi_en && !en_q;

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
  wire h_ready = hyp_act[sh] && ({{(FILL_W - CNT_W) {1'b0}}, hyp_ng[sh]} <= x_fill_q);
  wire [31:0] delay_n = {15'd0, hyp_n[sh]};
  wire [31:0] delay_l = {19'd0, hyp_len[sh]};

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
  // C2 terms and the entry of the hypothesis
  // ==========================================================================
  reg          c2_valid_q;
  reg [HW-1:0] c2_h_q;
  reg [  31:0] c2_sidx_q;
  reg signed [24:0] in_re_q, in_im_q;
  reg [24:0] in_e_q;
  reg signed [25:0] step_re_q, step_im_q, step_e_q;
  reg signed [ACC_W-1:0] c2_base_re_q, c2_base_im_q;
  reg [ACC_W-1:0] c2_base_e_q;
  reg [12:0] c2_fill_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c2_valid_q <= 1'b0;
    else c2_valid_q <= c1_valid_q && !ctl_restart;
  end

  // leaving term taken from the new one, for a full window
  wire signed [25:0] step_re1 = {{2{p_xa_ii[23]}}, p_xa_ii} + {{2{p_xa_qq[23]}}, p_xa_qq} -
                                {{2{p_bc_ii[23]}}, p_bc_ii} - {{2{p_bc_qq[23]}}, p_bc_qq};
  wire signed [25:0] step_im1 = {{2{p_xa_qi[23]}}, p_xa_qi} - {{2{p_xa_iq[23]}}, p_xa_iq} -
                                {{2{p_bc_qi[23]}}, p_bc_qi} + {{2{p_bc_iq[23]}}, p_bc_iq};
  wire signed [25:0] step_e1 = {2'b0, p_xx} + {2'b0, p_aa} - {2'b0, p_bb} - {2'b0, p_cc};

  // The entry is read one stage ahead of its update. Returns that complete a
  // hypothesis are at least three cycles apart, so no update of the entry
  // falls between the read and its use, and only the fill clear is applied.
  always @(posedge clk) begin
    c2_h_q       <= c1_h_q;
    c2_sidx_q    <= c1_sidx_q;
    in_re_q      <= {p_xa_ii[23], p_xa_ii} + {p_xa_qq[23], p_xa_qq};
    in_im_q      <= {p_xa_qi[23], p_xa_qi} - {p_xa_iq[23], p_xa_iq};
    in_e_q       <= {1'b0, p_xx} + {1'b0, p_aa};
    step_re_q    <= step_re1;
    step_im_q    <= step_im1;
    step_e_q     <= step_e1;
    c2_base_re_q <= acc_re_q[c1_h_q];
    c2_base_im_q <= acc_im_q[c1_h_q];
    c2_base_e_q  <= acc_e_q[c1_h_q];
    c2_fill_q    <= (en_rise || ctl_restart) ? 13'd0 : fill_q[c1_h_q];
  end

  // ==========================================================================
  // C3 sliding sums
  // ==========================================================================
  // Both sums are formed from the registered entry and the fill picks one,
  // which keeps the hypothesis select out of the adders.
  wire [HW-1:0] h3 = c2_h_q;
  wire clr3 = hyp_clr[h3];
  wire [12:0] fill3 = clr3 ? 13'd0 : c2_fill_q;
  wire full3 = (fill3 == hyp_len[h3]);
  wire signed [ACC_W-1:0] in_re3 = {{(ACC_W - 25) {in_re_q[24]}}, in_re_q};
  wire signed [ACC_W-1:0] in_im3 = {{(ACC_W - 25) {in_im_q[24]}}, in_im_q};
  wire [ACC_W-1:0] in_e3 = {{(ACC_W - 25) {1'b0}}, in_e_q};
  wire signed [ACC_W-1:0] step_re3 = {{(ACC_W - 26) {step_re_q[25]}}, step_re_q};
  wire signed [ACC_W-1:0] step_im3 = {{(ACC_W - 26) {step_im_q[25]}}, step_im_q};
  wire [ACC_W-1:0] step_e3 = {{(ACC_W - 26) {step_e_q[25]}}, step_e_q};
  wire signed [ACC_W-1:0] grow_re3 = c2_base_re_q + in_re3;
  wire signed [ACC_W-1:0] grow_im3 = c2_base_im_q + in_im3;
  wire [ACC_W-1:0] grow_e3 = c2_base_e_q + in_e3;
  wire signed [ACC_W-1:0] slide_re3 = c2_base_re_q + step_re3;
  wire signed [ACC_W-1:0] slide_im3 = c2_base_im_q + step_im3;
  wire [ACC_W-1:0] slide_e3 = c2_base_e_q + step_e3;
  wire signed [ACC_W-1:0] full_re3 = clr3 ? step_re3 : slide_re3;
  wire signed [ACC_W-1:0] full_im3 = clr3 ? step_im3 : slide_im3;
  wire [ACC_W-1:0] full_e3 = clr3 ? step_e3 : slide_e3;
  wire signed [ACC_W-1:0] part_re3 = clr3 ? in_re3 : grow_re3;
  wire signed [ACC_W-1:0] part_im3 = clr3 ? in_im3 : grow_im3;
  wire [ACC_W-1:0] part_e3 = clr3 ? in_e3 : grow_e3;
  wire signed [ACC_W-1:0] new_re3 = full3 ? full_re3 : part_re3;
  wire signed [ACC_W-1:0] new_im3 = full3 ? full_im3 : part_im3;
  wire [ACC_W-1:0] new_e3 = full3 ? full_e3 : part_e3;
  wire [12:0] new_fill3 = full3 ? fill3 : fill3 + 1'b1;

  reg c3_valid_q;
  reg c3_full_q;
  reg [HW-1:0] c3_h_q;
  reg [31:0] c3_sidx_q;
  reg signed [ACC_W-1:0] c3_re_q, c3_im_q;
  reg [ACC_W-1:0] c3_e_q;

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
        c3_full_q    <= (new_fill3 == hyp_len[h3]);
      end
      if (en_rise || ctl_restart) begin
        for (hi = 0; hi < NHYP; hi = hi + 1) fill_q[hi] <= 13'd0;
      end
    end
  end

  always @(posedge clk) begin
    c3_h_q    <= h3;
    c3_sidx_q <= c2_sidx_q;
    c3_re_q   <= new_re3;
    c3_im_q   <= new_im3;
    c3_e_q    <= new_e3;
  end

  // ==========================================================================
  // C3A absolute values
  // ==========================================================================
  // The sums leave C3 signed and are folded here, because the hypothesis
  // select, the three-input add and the negation do not fit one cycle.
  reg          c3a_valid_q;
  reg          c3a_full_q;
  reg [HW-1:0] c3a_h_q;
  reg [  31:0] c3a_sidx_q;
  reg [ACC_W-1:0] c3a_ax_q, c3a_ay_q, c3a_e_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c3a_valid_q <= 1'b0;
    else c3a_valid_q <= c3_valid_q && !ctl_restart && !en_rise;
  end

  always @(posedge clk) begin
    c3a_full_q <= c3_full_q;
    c3a_h_q    <= c3_h_q;
    c3a_sidx_q <= c3_sidx_q;
    c3a_ax_q   <= c3_re_q[ACC_W-1] ? -c3_re_q : c3_re_q;
    c3a_ay_q   <= c3_im_q[ACC_W-1] ? -c3_im_q : c3_im_q;
    c3a_e_q    <= c3_e_q;
  end

  // ==========================================================================
  // C4 ordering and weight products
  // ==========================================================================
  wire [Q_W-1:0] rho4 = hyp_rho[c3a_h_q];

  reg            c4_valid_q;
  reg            c4_full_q;
  reg  [ HW-1:0] c4_h_q;
  reg  [   31:0] c4_sidx_q;
  reg [ACC_W-1:0] c4_hi_q, c4_lo_q, c4_e_q;
  reg [Q_W+19:0] c4_wlo_q;
  reg [Q_W+19:0] c4_whi_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c4_valid_q <= 1'b0;
    else c4_valid_q <= c3a_valid_q && !ctl_restart && !en_rise;
  end

  always @(posedge clk) begin
    c4_full_q <= c3a_full_q;
    c4_h_q    <= c3a_h_q;
    c4_sidx_q <= c3a_sidx_q;
    c4_hi_q   <= (c3a_ax_q > c3a_ay_q) ? c3a_ax_q : c3a_ay_q;
    c4_lo_q   <= (c3a_ax_q > c3a_ay_q) ? c3a_ay_q : c3a_ax_q;
    c4_e_q    <= c3a_e_q;
    c4_wlo_q  <= rho4 * c3a_e_q[19:0];
    c4_whi_q  <= rho4 * c3a_e_q[39:20];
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
  // Outputs
  // ==========================================================================
  assign sum_valid = c2_valid_q;
  assign sum_h     = c2_h_q;

  assign met_valid = c6_valid_q;
  assign met_full  = c6_full_q;
  assign met_h     = c6_h_q;
  assign met_sidx  = c6_sidx_q;
  assign met_mag   = c6_mag_q;
  assign met_e     = c6_e_q;
  assign met_m     = c6_m_q;
  assign corr_vec  = {c3_valid_q, c3_full_q, c3_h_q, c3_sidx_q, c3_e_q, c3_im_q, c3_re_q};

  // the low product bits are the rounded-off part of the weight
  wire unused_bits = &{1'b0, rho_e5[12:0]};

endmodule
