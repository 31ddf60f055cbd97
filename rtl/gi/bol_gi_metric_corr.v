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
    input  wire        [    NHYP*2-1:0] hyp_span_vec,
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
    output wire signed [           2:0] met_lag,
    output wire        [     ACC_W-1:0] met_nbd,
    output wire                         met_up,
    output wire        [3*ACC_W+HW+33:0] corr_vec
);

  localparam M_W = ACC_W + 1;
  localparam FILL_W = 17;
  localparam NLAG = 5;
  localparam LINE = NLAG - 1;
  // The lag arrays hold eight slots, so that every 3-bit slot index is in
  // range. The three beyond the fifth lag are never written.
  localparam NSLOT = 8;
  localparam NPASS = 3;

  // ==========================================================================
  // Hypothesis fields
  // ==========================================================================
  wire [CNT_W-1:0] hyp_n   [0:NHYP-1];
  wire [CNT_W-1:0] hyp_ng  [0:NHYP-1];
  wire [     12:0] hyp_len [0:NHYP-1];
  wire [  Q_W-1:0] hyp_rho [0:NHYP-1];
  wire [      1:0] hyp_span[0:NHYP-1];

  genvar g;
  generate
    for (g = 0; g < NHYP; g = g + 1) begin : g_hyp
      assign hyp_n[g] = hyp_n_vec[CNT_W*g+:CNT_W];
      assign hyp_ng[g] = hyp_ng_vec[CNT_W*g+:CNT_W];
      assign hyp_len[g] = hyp_len_vec[13*g+:13];
      assign hyp_rho[g] = hyp_rho_vec[Q_W*g+:Q_W];
      assign hyp_span[g] = hyp_span_vec[2*g+:2];
    end
  endgenerate

  // ==========================================================================
  // Sliding-sum state
  // ==========================================================================
  // one correlation sum per lag, one energy sum per hypothesis
  reg signed [ACC_W-1:0] acc_re_q[0:NHYP*NSLOT-1];


  reg signed [ACC_W-1:0] acc_im_q[0:NHYP*NSLOT-1];
  reg [ACC_W-1:0] acc_e_q[0:NHYP-1];
  reg [12:0] fill_q[0:NHYP-1];
  reg [2:0] warm_q[0:NHYP-1];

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
  // the copy is read at the shortest lag, N less the span
  wire [31:0] delay_n = {15'd0, hyp_n[sh]} - {30'd0, hyp_span[sh]};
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
  // Return collection and lag lines
  // ==========================================================================
  // The copies at the longer lags are the reads of earlier samples, kept in a
  // line per hypothesis, so every lag costs no ring cycle.
  reg signed  [  11:0] ra_i_q;
  reg signed  [  11:0] ra_q_q;
  reg signed  [  11:0] rb_i_q;
  reg signed  [  11:0] rb_q_q;
  reg         [  23:0] a_line_q                              [0:NHYP*LINE-1];
  reg         [  23:0] c_line_q                              [0:NHYP*LINE-1];
  reg signed  [  11:0] xs_i_q                                [          0:1];
  reg signed  [  11:0] xs_q_q                                [          0:1];
  reg         [  31:0] xs_sidx_q                             [          0:1];
  reg                  c0_valid_q;
  reg         [HW-1:0] c0_h_q;
  reg         [   1:0] c0_span_q;
  reg         [  31:0] c0_sidx_q;
  reg signed  [  11:0] c0_xi_q;
  reg signed  [  11:0] c0_xq_q;
  reg signed  [  11:0] c0_bi_q;
  reg signed  [  11:0] c0_bq_q;
  reg         [  23:0] c0_a_q                                [    0:NSLOT-1];
  reg         [  23:0] c0_c_q                                [    0:NSLOT-1];

  wire        [   1:0] ret_k = tag_p2_q[1:0];
  wire        [HW-1:0] ret_h = tag_p2_q[HW+1:2];
  wire                 ret_hit = mr_valid && tag_p2_q[HW+2];
  wire                 ret_last = ret_hit && (ret_k == 2'd2);
  wire signed [  11:0] ret_i = mr_data[11:0];
  wire signed [  11:0] ret_q = mr_data[23:12];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c0_valid_q <= 1'b0;
      c0_h_q     <= {HW{1'b0}};
      c0_span_q  <= 2'd0;
    end else begin
      c0_valid_q <= ret_last && !ctl_restart;
      // held for the three passes, while the next hypothesis's reads return
      if (ret_last) begin
        c0_h_q    <= ret_h;
        c0_span_q <= hyp_span[ret_h];
      end
    end
  end

  // sample copies follow the reads, so a new sample can start while the
  // previous one is still in the arithmetic
  integer li;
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
          c0_bi_q   <= rb_i_q;
          c0_bq_q   <= rb_q_q;
          c0_xi_q   <= xs_i_q[1];
          c0_xq_q   <= xs_q_q[1];
          c0_sidx_q <= xs_sidx_q[1];
          c0_a_q[0] <= {ra_q_q, ra_i_q};
          c0_c_q[0] <= {ret_q, ret_i};
          for (li = 1; li < NLAG; li = li + 1) begin
            c0_a_q[li] <= a_line_q[ret_h*LINE+li-1];
            c0_c_q[li] <= c_line_q[ret_h*LINE+li-1];
          end
          a_line_q[ret_h*LINE] <= {ra_q_q, ra_i_q};
          c_line_q[ret_h*LINE] <= {ret_q, ret_i};
          for (li = 1; li < LINE; li = li + 1) begin
            a_line_q[ret_h*LINE+li] <= a_line_q[ret_h*LINE+li-1];
            c_line_q[ret_h*LINE+li] <= c_line_q[ret_h*LINE+li-1];
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // CP pass select
  // ==========================================================================
  // Three passes follow every collection, two lags each. The collection of
  // the next hypothesis comes three cycles later at the earliest, so the
  // collected operands hold for all three passes.
  reg           pass1_q;
  reg           pass2_q;
  wire          pass_any = c0_valid_q || pass1_q || pass2_q;
  wire [   1:0] pass_idx = c0_valid_q ? 2'd0 : pass1_q ? 2'd1 : 2'd2;
  wire [   2:0] slot0 = {pass_idx, 1'b0};
  wire [   2:0] slot1 = {pass_idx, 1'b1};
  wire [   2:0] slot1_rd = (slot1 > NLAG - 1) ? slot0 : slot1;
  wire [   2:0] span_top = {c0_span_q, 1'b0};

  reg           cp_valid_q;
  reg  [   1:0] cp_pass_q;
  reg           cp_ok0_q;
  reg           cp_ok1_q;
  reg  [HW-1:0] cp_h_q;
  reg  [   1:0] cp_span_q;
  reg  [  31:0] cp_sidx_q;
  reg signed [11:0] cp_xi_q, cp_xq_q, cp_bi_q, cp_bq_q;
  reg signed [11:0] cp_a0i_q, cp_a0q_q, cp_a1i_q, cp_a1q_q;
  reg signed [11:0] cp_c0i_q, cp_c0q_q, cp_c1i_q, cp_c1q_q;
  reg signed [11:0] cp_adi_q, cp_adq_q, cp_cdi_q, cp_cdq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass1_q    <= 1'b0;
      pass2_q    <= 1'b0;
      cp_valid_q <= 1'b0;
    end else begin
      pass1_q    <= c0_valid_q && !ctl_restart;
      pass2_q    <= pass1_q && !ctl_restart;
      cp_valid_q <= pass_any && !ctl_restart;
    end
  end

  always @(posedge clk) begin
    cp_pass_q <= pass_idx;
    cp_ok0_q  <= (slot0 <= span_top);
    cp_ok1_q  <= (slot1 <= span_top);
    cp_h_q    <= c0_h_q;
    cp_span_q <= c0_span_q;
    cp_sidx_q <= c0_sidx_q;
    cp_xi_q   <= c0_xi_q;
    cp_xq_q   <= c0_xq_q;
    cp_bi_q   <= c0_bi_q;
    cp_bq_q   <= c0_bq_q;
    cp_a0i_q  <= c0_a_q[slot0][11:0];
    cp_a0q_q  <= c0_a_q[slot0][23:12];
    cp_a1i_q  <= c0_a_q[slot1_rd][11:0];
    cp_a1q_q  <= c0_a_q[slot1_rd][23:12];
    cp_c0i_q  <= c0_c_q[slot0][11:0];
    cp_c0q_q  <= c0_c_q[slot0][23:12];
    cp_c1i_q  <= c0_c_q[slot1_rd][11:0];
    cp_c1q_q  <= c0_c_q[slot1_rd][23:12];
    cp_adi_q  <= c0_a_q[{1'b0, c0_span_q}][11:0];
    cp_adq_q  <= c0_a_q[{1'b0, c0_span_q}][23:12];
    cp_cdi_q  <= c0_c_q[{1'b0, c0_span_q}][11:0];
    cp_cdq_q  <= c0_c_q[{1'b0, c0_span_q}][23:12];
  end

  // ==========================================================================
  // C1 products
  // ==========================================================================
  reg          c1_valid_q;
  reg [HW-1:0] c1_h_q;
  reg [  31:0] c1_sidx_q;
  reg [   1:0] c1_pass_q;
  reg [   1:0] c1_span_q;
  reg          c1_ok0_q;
  reg          c1_ok1_q;
  reg signed [23:0] p_xa0_ii, p_xa0_qq, p_xa0_qi, p_xa0_iq;
  reg signed [23:0] p_xa1_ii, p_xa1_qq, p_xa1_qi, p_xa1_iq;
  reg signed [23:0] p_bc0_ii, p_bc0_qq, p_bc0_qi, p_bc0_iq;
  reg signed [23:0] p_bc1_ii, p_bc1_qq, p_bc1_qi, p_bc1_iq;
  reg [23:0] p_xx, p_aa, p_bb, p_cc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c1_valid_q <= 1'b0;
    else c1_valid_q <= cp_valid_q && !ctl_restart;
  end

  wire signed [23:0] sq_xi = cp_xi_q * cp_xi_q;
  wire signed [23:0] sq_xq = cp_xq_q * cp_xq_q;
  wire signed [23:0] sq_ai = cp_adi_q * cp_adi_q;
  wire signed [23:0] sq_aq = cp_adq_q * cp_adq_q;
  wire signed [23:0] sq_bi = cp_bi_q * cp_bi_q;
  wire signed [23:0] sq_bq = cp_bq_q * cp_bq_q;
  wire signed [23:0] sq_ci = cp_cdi_q * cp_cdi_q;
  wire signed [23:0] sq_cq = cp_cdq_q * cp_cdq_q;

  always @(posedge clk) begin
    c1_h_q    <= cp_h_q;
    c1_sidx_q <= cp_sidx_q;
    c1_pass_q <= cp_pass_q;
    c1_span_q <= cp_span_q;
    c1_ok0_q  <= cp_ok0_q;
    c1_ok1_q  <= cp_ok1_q;
    p_xa0_ii  <= cp_xi_q * cp_a0i_q;
    p_xa0_qq  <= cp_xq_q * cp_a0q_q;
    p_xa0_qi  <= cp_xq_q * cp_a0i_q;
    p_xa0_iq  <= cp_xi_q * cp_a0q_q;
    p_xa1_ii  <= cp_xi_q * cp_a1i_q;
    p_xa1_qq  <= cp_xq_q * cp_a1q_q;
    p_xa1_qi  <= cp_xq_q * cp_a1i_q;
    p_xa1_iq  <= cp_xi_q * cp_a1q_q;
    p_bc0_ii  <= cp_bi_q * cp_c0i_q;
    p_bc0_qq  <= cp_bq_q * cp_c0q_q;
    p_bc0_qi  <= cp_bq_q * cp_c0i_q;
    p_bc0_iq  <= cp_bi_q * cp_c0q_q;
    p_bc1_ii  <= cp_bi_q * cp_c1i_q;
    p_bc1_qq  <= cp_bq_q * cp_c1q_q;
    p_bc1_qi  <= cp_bq_q * cp_c1i_q;
    p_bc1_iq  <= cp_bi_q * cp_c1q_q;
    p_xx      <= $unsigned(sq_xi) + $unsigned(sq_xq);
    p_aa      <= $unsigned(sq_ai) + $unsigned(sq_aq);
    p_bb      <= $unsigned(sq_bi) + $unsigned(sq_bq);
    p_cc      <= $unsigned(sq_ci) + $unsigned(sq_cq);
  end

  // ==========================================================================
  // C2 terms and the entries of the hypothesis
  // ==========================================================================
  reg          c2_valid_q;
  reg [HW-1:0] c2_h_q;
  reg [  31:0] c2_sidx_q;
  reg [   1:0] c2_pass_q;
  reg [   1:0] c2_span_q;
  reg          c2_ok0_q;
  reg          c2_ok1_q;
  reg signed [24:0] in0_re_q, in0_im_q, in1_re_q, in1_im_q;
  reg [24:0] in_e_q;
  reg signed [25:0] step0_re_q, step0_im_q, step1_re_q, step1_im_q, step_e_q;
  reg signed [ACC_W-1:0] c2_base0_re_q, c2_base0_im_q, c2_base1_re_q, c2_base1_im_q;
  reg [ACC_W-1:0] c2_base_e_q;
  reg [12:0] c2_fill_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c2_valid_q <= 1'b0;
    else c2_valid_q <= c1_valid_q && !ctl_restart;
  end

  // leaving term taken from the new one, for a full window
  wire signed [25:0] step0_re1 = {{2{p_xa0_ii[23]}}, p_xa0_ii} + {{2{p_xa0_qq[23]}}, p_xa0_qq} -
                                 {{2{p_bc0_ii[23]}}, p_bc0_ii} - {{2{p_bc0_qq[23]}}, p_bc0_qq};
  wire signed [25:0] step0_im1 = {{2{p_xa0_qi[23]}}, p_xa0_qi} - {{2{p_xa0_iq[23]}}, p_xa0_iq} -
                                 {{2{p_bc0_qi[23]}}, p_bc0_qi} + {{2{p_bc0_iq[23]}}, p_bc0_iq};
  wire signed [25:0] step1_re1 = {{2{p_xa1_ii[23]}}, p_xa1_ii} + {{2{p_xa1_qq[23]}}, p_xa1_qq} -
                                 {{2{p_bc1_ii[23]}}, p_bc1_ii} - {{2{p_bc1_qq[23]}}, p_bc1_qq};
  wire signed [25:0] step1_im1 = {{2{p_xa1_qi[23]}}, p_xa1_qi} - {{2{p_xa1_iq[23]}}, p_xa1_iq} -
                                 {{2{p_bc1_qi[23]}}, p_bc1_qi} + {{2{p_bc1_iq[23]}}, p_bc1_iq};
  wire signed [25:0] step_e1 = {2'b0, p_xx} + {2'b0, p_aa} - {2'b0, p_bb} - {2'b0, p_cc};

  // entries of the two lags of this pass
  wire [2:0] c1_slot0 = {c1_pass_q, 1'b0};
  wire [2:0] c1_slot1 = ({c1_pass_q, 1'b1} > NLAG - 1) ? c1_slot0 : {c1_pass_q, 1'b1};
  wire [HW+2:0] c1_ent0 = {c1_h_q, c1_slot0};
  wire [HW+2:0] c1_ent1 = {c1_h_q, c1_slot1};
  wire c1_first = (c1_pass_q == 2'd0);

  // The entries are read one stage ahead of their update. Returns that
  // complete a hypothesis are at least three cycles apart, so no update of
  // an entry falls between its read and its use. The fill is taken in the
  // first pass and held, so all lags of a sample see the same window.
  always @(posedge clk) begin
    c2_h_q        <= c1_h_q;
    c2_sidx_q     <= c1_sidx_q;
    c2_pass_q     <= c1_pass_q;
    c2_span_q     <= c1_span_q;
    c2_ok0_q      <= c1_ok0_q;
    c2_ok1_q      <= c1_ok1_q;
    in0_re_q      <= {p_xa0_ii[23], p_xa0_ii} + {p_xa0_qq[23], p_xa0_qq};
    in0_im_q      <= {p_xa0_qi[23], p_xa0_qi} - {p_xa0_iq[23], p_xa0_iq};
    in1_re_q      <= {p_xa1_ii[23], p_xa1_ii} + {p_xa1_qq[23], p_xa1_qq};
    in1_im_q      <= {p_xa1_qi[23], p_xa1_qi} - {p_xa1_iq[23], p_xa1_iq};
    in_e_q        <= {1'b0, p_xx} + {1'b0, p_aa};
    step0_re_q    <= step0_re1;
    step0_im_q    <= step0_im1;
    step1_re_q    <= step1_re1;
    step1_im_q    <= step1_im1;
    step_e_q      <= step_e1;
    c2_base0_re_q <= acc_re_q[c1_ent0];
    c2_base0_im_q <= acc_im_q[c1_ent0];
    c2_base1_re_q <= acc_re_q[c1_ent1];
    c2_base1_im_q <= acc_im_q[c1_ent1];
    c2_base_e_q   <= acc_e_q[c1_h_q];
    if (c1_first) c2_fill_q <= (en_rise || ctl_restart) ? 13'd0 : fill_q[c1_h_q];
  end

  // ==========================================================================
  // C3 sliding sums
  // ==========================================================================
  // The clear, the lines' warm-up and the window state are taken in the
  // first pass and held for the other two.
  wire [HW-1:0] h3 = c2_h_q;
  wire first3 = (c2_pass_q == 2'd0);
  wire [2:0] span_top3 = {c2_span_q, 1'b0};
  reg clr_hold_q;
  reg warm_hold_q;
  reg full_hold_q;
  reg [12:0] fill_hold_q;
  wire clr3 = first3 ? hyp_clr[h3] : clr_hold_q;
  wire warm3 = first3 ? (warm_q[h3] != span_top3) : warm_hold_q;
  wire [12:0] fill3 = first3 ? (clr3 ? 13'd0 : c2_fill_q) : fill_hold_q;
  wire full3 = first3 ? (fill3 == hyp_len[h3]) : full_hold_q;

  wire signed [ACC_W-1:0] in0_re3 = {{(ACC_W - 25) {in0_re_q[24]}}, in0_re_q};
  wire signed [ACC_W-1:0] in0_im3 = {{(ACC_W - 25) {in0_im_q[24]}}, in0_im_q};
  wire signed [ACC_W-1:0] in1_re3 = {{(ACC_W - 25) {in1_re_q[24]}}, in1_re_q};
  wire signed [ACC_W-1:0] in1_im3 = {{(ACC_W - 25) {in1_im_q[24]}}, in1_im_q};
  wire [ACC_W-1:0] in_e3 = {{(ACC_W - 25) {1'b0}}, in_e_q};
  wire signed [ACC_W-1:0] step0_re3 = {{(ACC_W - 26) {step0_re_q[25]}}, step0_re_q};
  wire signed [ACC_W-1:0] step0_im3 = {{(ACC_W - 26) {step0_im_q[25]}}, step0_im_q};
  wire signed [ACC_W-1:0] step1_re3 = {{(ACC_W - 26) {step1_re_q[25]}}, step1_re_q};
  wire signed [ACC_W-1:0] step1_im3 = {{(ACC_W - 26) {step1_im_q[25]}}, step1_im_q};
  wire [ACC_W-1:0] step_e3 = {{(ACC_W - 26) {step_e_q[25]}}, step_e_q};

  // sum after this sample: the leaving term only in a full window, the
  // stored sum only without a clear, nothing while the lines fill
  function automatic signed [ACC_W-1:0] next_sum;
    input signed [ACC_W-1:0] base;
    input signed [ACC_W-1:0] grow;
    input signed [ACC_W-1:0] slide;
    input clear;
    input full;
    input warm;
    begin
      if (warm) next_sum = {ACC_W{1'b0}};
      else if (full) next_sum = clear ? slide : base + slide;
      else next_sum = clear ? grow : base + grow;
    end
  endfunction

  wire signed [ACC_W-1:0] new0_re3 = next_sum(
      c2_base0_re_q, in0_re3, step0_re3, clr3, full3, warm3
  );
  wire signed [ACC_W-1:0] new0_im3 = next_sum(
      c2_base0_im_q, in0_im3, step0_im3, clr3, full3, warm3
  );
  wire signed [ACC_W-1:0] new1_re3 = next_sum(
      c2_base1_re_q, in1_re3, step1_re3, clr3, full3, warm3
  );
  wire signed [ACC_W-1:0] new1_im3 = next_sum(
      c2_base1_im_q, in1_im3, step1_im3, clr3, full3, warm3
  );
  wire [ACC_W-1:0] new_e3 = next_sum(c2_base_e_q, in_e3, step_e3, clr3, full3, warm3);
  wire [12:0] new_fill3 = warm3 ? 13'd0 : full3 ? fill3 : fill3 + 1'b1;

  wire [2:0] slot0_3 = {c2_pass_q, 1'b0};
  wire [2:0] slot1_3 = ({c2_pass_q, 1'b1} > NLAG - 1) ? slot0_3 : {c2_pass_q, 1'b1};
  wire [HW+2:0] ent0_3 = {h3, slot0_3};
  wire [HW+2:0] ent1_3 = {h3, slot1_3};

  reg c3_valid_q;
  reg c3_full_q;
  reg [HW-1:0] c3_h_q;
  reg [31:0] c3_sidx_q;
  reg [1:0] c3_pass_q;
  reg [1:0] c3_span_q;
  reg c3_ok1_q;
  reg signed [ACC_W-1:0] c3_re0_q, c3_im0_q, c3_re1_q, c3_im1_q;
  reg [ACC_W-1:0] c3_e_q;

  integer hi;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c3_valid_q  <= 1'b0;
      c3_full_q   <= 1'b0;
      clr_hold_q  <= 1'b0;
      warm_hold_q <= 1'b0;
      full_hold_q <= 1'b0;
      fill_hold_q <= 13'd0;
      for (hi = 0; hi < NHYP; hi = hi + 1) begin
        acc_e_q[hi] <= {ACC_W{1'b0}};
        fill_q[hi]  <= 13'd0;
        warm_q[hi]  <= 3'd0;
      end
      for (hi = 0; hi < NHYP * NSLOT; hi = hi + 1) begin
        acc_re_q[hi] <= {ACC_W{1'b0}};
        acc_im_q[hi] <= {ACC_W{1'b0}};
      end
    end else begin
      c3_valid_q <= c2_valid_q && !ctl_restart && !en_rise;
      if (c2_valid_q && first3) begin
        clr_hold_q  <= clr3;
        warm_hold_q <= warm3;
        full_hold_q <= full3;
        fill_hold_q <= fill3;
        acc_e_q[h3] <= new_e3;
        fill_q[h3]  <= new_fill3;
        c3_full_q   <= (new_fill3 == hyp_len[h3]);
        if (warm3) warm_q[h3] <= warm_q[h3] + 1'b1;
      end
      if (c2_valid_q && c2_ok0_q) begin
        acc_re_q[ent0_3] <= new0_re3;
        acc_im_q[ent0_3] <= new0_im3;
      end
      if (c2_valid_q && c2_ok1_q) begin
        acc_re_q[ent1_3] <= new1_re3;
        acc_im_q[ent1_3] <= new1_im3;
      end
      if (en_rise || ctl_restart) begin
        for (hi = 0; hi < NHYP; hi = hi + 1) begin
          fill_q[hi] <= 13'd0;
          warm_q[hi] <= 3'd0;
        end
      end
    end
  end

  always @(posedge clk) begin
    c3_h_q    <= h3;
    c3_sidx_q <= c2_sidx_q;
    c3_pass_q <= c2_pass_q;
    c3_span_q <= c2_span_q;
    c3_ok1_q  <= c2_ok1_q;
    c3_re0_q  <= new0_re3;
    c3_im0_q  <= new0_im3;
    c3_re1_q  <= new1_re3;
    c3_im1_q  <= new1_im3;
    if (first3) c3_e_q <= new_e3;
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
  reg [   1:0] c3a_pass_q;
  reg [   1:0] c3a_span_q;
  reg          c3a_ok1_q;
  reg [ACC_W-1:0] c3a_ax0_q, c3a_ay0_q, c3a_ax1_q, c3a_ay1_q, c3a_e_q;
  reg signed [ACC_W-1:0] c3a_re0_q, c3a_im0_q, c3a_re1_q, c3a_im1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c3a_valid_q <= 1'b0;
    else c3a_valid_q <= c3_valid_q && !ctl_restart && !en_rise;
  end

  always @(posedge clk) begin
    c3a_full_q <= c3_full_q;
    c3a_h_q    <= c3_h_q;
    c3a_sidx_q <= c3_sidx_q;
    c3a_pass_q <= c3_pass_q;
    c3a_span_q <= c3_span_q;
    c3a_ok1_q  <= c3_ok1_q;
    c3a_ax0_q  <= c3_re0_q[ACC_W-1] ? -c3_re0_q : c3_re0_q;
    c3a_re0_q  <= c3_re0_q;
    c3a_im0_q  <= c3_im0_q;
    c3a_re1_q  <= c3_re1_q;
    c3a_im1_q  <= c3_im1_q;
    c3a_ay0_q  <= c3_im0_q[ACC_W-1] ? -c3_im0_q : c3_im0_q;
    c3a_ax1_q  <= c3_re1_q[ACC_W-1] ? -c3_re1_q : c3_re1_q;
    c3a_ay1_q  <= c3_im1_q[ACC_W-1] ? -c3_im1_q : c3_im1_q;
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
  reg  [    1:0] c4_pass_q;
  reg  [    1:0] c4_span_q;
  reg            c4_ok1_q;
  reg [ACC_W-1:0] c4_hi0_q, c4_lo0_q, c4_hi1_q, c4_lo1_q, c4_e_q;
  reg signed [ACC_W-1:0] c4_re0_q, c4_im0_q, c4_re1_q, c4_im1_q;
  reg [Q_W+19:0] c4_wlo_q;
  reg [Q_W+19:0] c4_whi_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c4_valid_q <= 1'b0;
    else c4_valid_q <= c3a_valid_q && !ctl_restart && !en_rise;
  end

  // the weight is formed in the first pass, so rho is read once a sample
  always @(posedge clk) begin
    c4_full_q <= c3a_full_q;
    c4_h_q    <= c3a_h_q;
    c4_sidx_q <= c3a_sidx_q;
    c4_pass_q <= c3a_pass_q;
    c4_span_q <= c3a_span_q;
    c4_ok1_q  <= c3a_ok1_q;
    c4_hi0_q  <= (c3a_ax0_q > c3a_ay0_q) ? c3a_ax0_q : c3a_ay0_q;
    c4_re0_q  <= c3a_re0_q;
    c4_im0_q  <= c3a_im0_q;
    c4_re1_q  <= c3a_re1_q;
    c4_im1_q  <= c3a_im1_q;
    c4_lo0_q  <= (c3a_ax0_q > c3a_ay0_q) ? c3a_ay0_q : c3a_ax0_q;
    c4_hi1_q  <= (c3a_ax1_q > c3a_ay1_q) ? c3a_ax1_q : c3a_ay1_q;
    c4_lo1_q  <= (c3a_ax1_q > c3a_ay1_q) ? c3a_ay1_q : c3a_ax1_q;
    c4_e_q    <= c3a_e_q;
    if (c3a_pass_q == 2'd0) begin
      c4_wlo_q <= rho4 * c3a_e_q[19:0];
      c4_whi_q <= rho4 * c3a_e_q[39:20];
    end
  end

  // ==========================================================================
  // C5 magnitudes and weight
  // ==========================================================================
  // |P| ~ max(hi, 7/8 hi + 1/2 lo), within 3 % of the true magnitude;
  // the choice is made on lo/2 > hi/8 so that it runs beside the adder
  wire [    ACC_W-1:0] alt0_5 = c4_hi0_q - (c4_hi0_q >> 3) + (c4_lo0_q >> 1);
  wire                 use_alt0_5 = (c4_lo0_q >> 1) > (c4_hi0_q >> 3);
  wire [    ACC_W-1:0] alt1_5 = c4_hi1_q - (c4_hi1_q >> 3) + (c4_lo1_q >> 1);
  wire                 use_alt1_5 = (c4_lo1_q >> 1) > (c4_hi1_q >> 3);
  // weight = rho * E / 2 with rho in Q0.12
  wire [Q_W+ACC_W-1:0] rho_e5 = {c4_whi_q, 20'd0} + {20'd0, c4_wlo_q};

  reg                  c5_valid_q;
  reg                  c5_full_q;
  reg  [       HW-1:0] c5_h_q;
  reg  [         31:0] c5_sidx_q;
  reg  [          1:0] c5_pass_q;
  reg  [          1:0] c5_span_q;
  reg                  c5_ok1_q;
  reg [ACC_W-1:0] c5_mag0_q, c5_mag1_q, c5_e_q, c5_w_q;
  reg signed [ACC_W-1:0] c5_re0_q, c5_im0_q, c5_re1_q, c5_im1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c5_valid_q <= 1'b0;
    else c5_valid_q <= c4_valid_q && !ctl_restart && !en_rise;
  end

  always @(posedge clk) begin
    c5_full_q <= c4_full_q;
    c5_h_q    <= c4_h_q;
    c5_sidx_q <= c4_sidx_q;
    c5_pass_q <= c4_pass_q;
    c5_span_q <= c4_span_q;
    c5_ok1_q  <= c4_ok1_q;
    c5_mag0_q <= use_alt0_5 ? alt0_5 : c4_hi0_q;
    c5_re0_q  <= c4_re0_q;
    c5_im0_q  <= c4_im0_q;
    c5_re1_q  <= c4_re1_q;
    c5_im1_q  <= c4_im1_q;
    c5_mag1_q <= use_alt1_5 ? alt1_5 : c4_hi1_q;
    c5_e_q    <= c4_e_q;
    c5_w_q    <= {1'b0, rho_e5[Q_W+ACC_W-1:13]};
  end

  // ==========================================================================
  // C6A larger lag of the pass
  // ==========================================================================
  // On equal magnitudes the shorter lag is kept, here and across passes.
  wire          take1_6a = c5_ok1_q && (c5_mag1_q > c5_mag0_q);

  reg           c6a_valid_q;
  reg           c6a_full_q;
  reg  [HW-1:0] c6a_h_q;
  reg  [  31:0] c6a_sidx_q;
  reg  [   1:0] c6a_pass_q;
  reg  [   1:0] c6a_span_q;
  reg           c6a_ok_q;
  reg           c6a_ok1_q;
  reg  [   2:0] c6a_slot_q;
  reg [ACC_W-1:0] c6a_mag_q, c6a_e_q, c6a_w_q;
  reg signed [ACC_W-1:0] c6a_re_q, c6a_im_q;
  reg [ACC_W-1:0] c6a_mag0_q, c6a_mag1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c6a_valid_q <= 1'b0;
    else c6a_valid_q <= c5_valid_q && !ctl_restart && !en_rise;
  end

  always @(posedge clk) begin
    c6a_full_q <= c5_full_q;
    c6a_h_q    <= c5_h_q;
    c6a_sidx_q <= c5_sidx_q;
    c6a_pass_q <= c5_pass_q;
    c6a_span_q <= c5_span_q;
    c6a_ok_q   <= ({c5_pass_q, 1'b0} <= {c5_span_q, 1'b0});
    c6a_ok1_q  <= c5_ok1_q;
    c6a_mag0_q <= c5_mag0_q;
    c6a_mag1_q <= c5_mag1_q;
    c6a_slot_q <= {c5_pass_q, take1_6a};
    c6a_mag_q  <= take1_6a ? c5_mag1_q : c5_mag0_q;
    c6a_re_q   <= take1_6a ? c5_re1_q : c5_re0_q;
    c6a_im_q   <= take1_6a ? c5_im1_q : c5_im0_q;
    c6a_e_q    <= c5_e_q;
    c6a_w_q    <= c5_w_q;
  end

  // ==========================================================================
  // C6B best lag of the sample
  // ==========================================================================
  reg          c6b_last_q;
  reg          c6b_full_q;
  reg [HW-1:0] c6b_h_q;
  reg [  31:0] c6b_sidx_q;
  reg [   1:0] c6b_span_q;
  reg [   2:0] c6b_slot_q;
  reg [ACC_W-1:0] c6b_mag_q, c6b_e_q, c6b_w_q;
  reg signed [ACC_W-1:0] c6b_re_q, c6b_im_q;
  // every lag's magnitude, zero for a lag outside the span
  reg [ACC_W-1:0] c6b_lag_mag_q[0:NSLOT-1];

  wire first6b = (c6a_pass_q == 2'd0);
  wire take6b = first6b || (c6a_ok_q && (c6a_mag_q > c6b_mag_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c6b_last_q <= 1'b0;
    else c6b_last_q <= c6a_valid_q && (c6a_pass_q == NPASS - 1) && !ctl_restart && !en_rise;
  end

  always @(posedge clk) begin
    if (c6a_valid_q && first6b) begin
      c6b_full_q <= c6a_full_q;
      c6b_h_q    <= c6a_h_q;
      c6b_sidx_q <= c6a_sidx_q;
      c6b_span_q <= c6a_span_q;
      c6b_e_q    <= c6a_e_q;
      c6b_w_q    <= c6a_w_q;
    end
    if (c6a_valid_q && take6b) begin
      c6b_mag_q  <= c6a_mag_q;
      c6b_slot_q <= c6a_slot_q;
      c6b_re_q   <= c6a_re_q;
      c6b_im_q   <= c6a_im_q;
    end
    if (c6a_valid_q) begin
      c6b_lag_mag_q[{c6a_pass_q, 1'b0}] <= c6a_ok_q ? c6a_mag0_q : {ACC_W{1'b0}};
      if (c6a_pass_q != NPASS - 1)
        c6b_lag_mag_q[{c6a_pass_q, 1'b1}] <= c6a_ok1_q ? c6a_mag1_q : {ACC_W{1'b0}};
    end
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
  reg signed [2:0] c6_lag_q;
  reg [ACC_W-1:0] c6_down_q, c6_upper_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c6_valid_q <= 1'b0;
    else c6_valid_q <= c6b_last_q && !ctl_restart && !en_rise;
  end

  wire signed [3:0] lag6 = $signed({1'b0, c6b_slot_q}) - $signed({2'b0, c6b_span_q});
  wire has_dn6 = (c6b_slot_q != 3'd0);
  wire has_up6 = (c6b_slot_q != NLAG - 1);
  wire [2:0] slot_dn6 = has_dn6 ? c6b_slot_q - 3'd1 : 3'd0;
  wire [2:0] slot_up6 = has_up6 ? c6b_slot_q + 3'd1 : 3'd0;

  always @(posedge clk) begin
    c6_full_q <= c6b_full_q;
    c6_h_q    <= c6b_h_q;
    c6_sidx_q <= c6b_sidx_q;
    c6_mag_q  <= c6b_mag_q;
    c6_e_q    <= c6b_e_q;
    c6_m_q    <= $signed({1'b0, c6b_mag_q}) - $signed({1'b0, c6b_w_q});
    c6_lag_q  <= lag6[2:0];
    c6_down_q <= has_dn6 ? c6b_lag_mag_q[slot_dn6] : {ACC_W{1'b0}};
    c6_upper_q <= has_up6 ? c6b_lag_mag_q[slot_up6] : {ACC_W{1'b0}};
  end

  // ==========================================================================
  // C6N larger neighbour
  // ==========================================================================
  // The larger neighbour less the smaller one gives the fine offset of the
  // copy from the best lag, so a neighbour outside the span counts zero.
  reg          c6n_valid_q;
  reg          c6n_full_q;
  reg [HW-1:0] c6n_h_q;
  reg [  31:0] c6n_sidx_q;
  reg [ACC_W-1:0] c6n_mag_q, c6n_e_q, c6n_nbd_q;
  reg signed [M_W-1:0] c6n_m_q;
  reg signed [2:0] c6n_lag_q;
  reg c6n_up_q;

  wire up6n = (c6_upper_q > c6_down_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c6n_valid_q <= 1'b0;
    else c6n_valid_q <= c6_valid_q && !ctl_restart && !en_rise;
  end

  always @(posedge clk) begin
    c6n_full_q <= c6_full_q;
    c6n_h_q    <= c6_h_q;
    c6n_sidx_q <= c6_sidx_q;
    c6n_mag_q  <= c6_mag_q;
    c6n_e_q    <= c6_e_q;
    c6n_m_q    <= c6_m_q;
    c6n_lag_q  <= c6_lag_q;
    c6n_up_q   <= up6n;
    c6n_nbd_q  <= up6n ? c6_upper_q - c6_down_q : c6_down_q - c6_upper_q;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign sum_valid = c2_valid_q && first3;
  assign sum_h     = c2_h_q;

  assign met_valid = c6n_valid_q;
  assign met_full  = c6n_full_q;
  assign met_h     = c6n_h_q;
  assign met_sidx  = c6n_sidx_q;
  assign met_mag   = c6n_mag_q;
  assign met_e     = c6n_e_q;
  assign met_m     = c6n_m_q;
  assign met_lag   = c6n_lag_q;
  assign met_nbd   = c6n_nbd_q;
  assign met_up    = c6n_up_q;

  // The tracking unit takes each sample's sum at its best lag, because at
  // 50 ppm the copy at 32K lies 1.6 samples off lag N and the lag-N sum
  // keeps about a fifth of its correlation. The energy is the lag-N one.
  assign corr_vec = {c6b_last_q, c6b_full_q, c6b_h_q, c6b_sidx_q, c6b_e_q, c6b_im_q, c6b_re_q};

  // the low product bits are the rounded-off part of the weight
  wire unused_bits = &{1'b0, rho_e5[12:0], lag6[3]};

endmodule
