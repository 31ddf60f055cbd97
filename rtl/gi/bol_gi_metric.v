// ============================================================================
// bol_gi_metric.v : guard-interval metric over host hypotheses
// ============================================================================
`include "bol_ports.vh"

module bol_gi_metric (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire        [`BOL_CTL_W-1:0] ctl_vec,
    input  wire                    cfg_dvbt,
    input  wire                    ctl_restart,
    input  wire                    ctl_gi_en,
    input  wire        [      3:0] t2_log2,
    // P1 detections
    input  wire                    p1_det_valid,
    input  wire        [     31:0] p1_det_sidx,
    // decoded T2 P1s
    input  wire                    p1_dec_valid,
    input  wire        [      3:0] p1_dec_log2,
    input  wire        [     31:0] p1_dec_sidx,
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
    output reg  signed [      9:0] found_off,
    output reg  signed [     15:0] found_moff,
    output reg                     found_p1_ok,
    output reg         [     31:0] found_p1,
    output reg         [     15:0] stat_peak,
    output reg         [      2:0] stat_hyp,
    output reg                     stat_found,
    output wire        [`BOL_GIC_W-1:0] gi_corr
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
  localparam CNT_W = 17;
  localparam DIV_STEPS = 13;
  localparam [Q_W-1:0] RHO_ONE = {Q_W{1'b1}};
  localparam RUN_W = 4;
  localparam [RUN_W-1:0] GI_RUN = 4'd12;
  localparam [1:0] MISS_MAX = 2'd2;
  localparam [31:0] P1_LEN = 32'd2048;
  localparam [31:0] P1_WAIT = 32'd8192;
  localparam [12:0] LAG_GI_MIN = 13'd64;

  localparam DRIFT_W = 18;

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
  wire [      1:0] hyp_span                            [0:NHYP-1];

  genvar g;
  generate
    for (g = 0; g < NHYP; g = g + 1) begin : g_hyp
      assign hyp_log2[g] = ctl_vec[CTL_GIHYP_LSB+32*g+13+:4];
      assign hyp_gi[g]   = ctl_vec[CTL_GIHYP_LSB+32*g+:13];
      assign hyp_n[g]    = {{(CNT_W - 1) {1'b0}}, 1'b1} << hyp_log2[g];
      assign hyp_ng[g]   = hyp_n[g] + {4'd0, hyp_gi[g]};
      assign hyp_lmin[g] = (hyp_gi[g] < 13'd4) ? 13'd1 : {2'd0, hyp_gi[g][12:2]};
      assign hyp_step[g] = (hyp_gi[g] < 13'd8) ? 13'd1 : {3'd0, hyp_gi[g][12:3]};
      // lags N-2 to N+2 at 32K and N-1 to N+1 at 16K
      assign hyp_span[g] = (hyp_gi[g] < LAG_GI_MIN) ? 2'd0
                         : (hyp_log2[g] == 4'd15) ? 2'd2
                         : (hyp_log2[g] == 4'd14) ? 2'd1 : 2'd0;
    end
  endgenerate

  // ==========================================================================
  // Per-hypothesis state
  // ==========================================================================
  reg        [      NHYP-1:0] act_q;
  reg        [          12:0] len_q       [0:NHYP-1];
  reg        [       Q_W-1:0] rho_q       [0:NHYP-1];
  reg        [     CNT_W-1:0] per_q       [0:NHYP-1];
  reg signed [       M_W-1:0] pk_m_q      [0:NHYP-1];
  reg        [     ACC_W-1:0] pk_mag_q    [0:NHYP-1];
  reg        [     ACC_W-1:0] pk_e_q      [0:NHYP-1];
  reg        [          31:0] pk_sidx_q   [0:NHYP-1];
  reg signed [           2:0] pk_lag_q    [0:NHYP-1];
  reg        [     ACC_W-1:0] pk_nbd_q    [0:NHYP-1];
  reg        [      NHYP-1:0] pk_up_q;
  reg        [      NHYP-1:0] pk_seen_q;
  reg        [      NHYP-1:0] per_ok_q;
  reg        [      NHYP-1:0] clr_q;
  reg        [      NHYP-1:0] ev_req_q;
  reg        [     ACC_W-1:0] ev_mag_q    [0:NHYP-1];
  reg        [     ACC_W-1:0] ev_e_q      [0:NHYP-1];
  reg        [          31:0] ev_sidx_q   [0:NHYP-1];
  reg signed [           2:0] ev_lag_q    [0:NHYP-1];
  reg        [     ACC_W-1:0] ev_nbd_q    [0:NHYP-1];
  reg        [      NHYP-1:0] ev_up_q;
  reg        [      NHYP-1:0] ev_cut_q;
  reg        [          31:0] pred_q      [0:NHYP-1];
  reg        [      NHYP-1:0] anch_q;
  reg        [      NHYP-1:0] cut_q;
  reg        [      NHYP-1:0] defer_q;
  reg        [     RUN_W-1:0] hits_q      [0:NHYP-1];
  reg        [           1:0] miss_q      [0:NHYP-1];
  reg        [           7:0] nev_q       [0:NHYP-1];
  reg        [      NHYP-1:0] pend_q;
  reg        [          31:0] pend_sidx_q [0:NHYP-1];
  reg signed [   DRIFT_W-1:0] run_lo_q    [0:NHYP-1];
  reg signed [   DRIFT_W-1:0] run_hi_q    [0:NHYP-1];
  reg signed [   DRIFT_W-1:0] drift_q     [0:NHYP-1];
  reg signed [   DRIFT_W-1:0] defer_dev_q [0:NHYP-1];

  reg                         done_q;
  reg                         p2_en_q;
  reg        [           3:0] set_log2_q;
  reg                         det_seen_q;
  reg        [          31:0] det_sidx_q;
  reg                         det_prev_seen_q;
  reg        [          31:0] det_prev_sidx_q;

  // fields of other units; the top bits of the differences are sign copies
  wire                        unused_bits;

  // ==========================================================================
  // Correlation and metric pipeline
  // ==========================================================================
  wire       [NHYP*CNT_W-1:0] hyp_n_vec;
  wire       [NHYP*CNT_W-1:0] hyp_ng_vec;
  wire       [   NHYP*13-1:0] hyp_len_vec;
  wire       [  NHYP*Q_W-1:0] hyp_rho_vec;
  wire       [    NHYP*2-1:0] hyp_span_vec;

  generate
    for (g = 0; g < NHYP; g = g + 1) begin : g_vec
      assign hyp_n_vec[CNT_W*g+:CNT_W]  = hyp_n[g];
      assign hyp_ng_vec[CNT_W*g+:CNT_W] = hyp_ng[g];
      assign hyp_len_vec[13*g+:13]      = len_q[g];
      assign hyp_rho_vec[Q_W*g+:Q_W]    = rho_q[g];
      assign hyp_span_vec[2*g+:2]       = hyp_span[g];
    end
  endgenerate

  wire                    en_rise;
  wire                    sum_valid;
  wire        [   HW-1:0] sum_h;
  wire                    met_valid;
  wire                    met_full;
  wire        [   HW-1:0] met_h;
  wire        [     31:0] met_sidx;
  wire        [ACC_W-1:0] met_mag;
  wire        [ACC_W-1:0] met_e;
  wire signed [  M_W-1:0] met_m;
  wire signed [      2:0] met_lag;
  wire        [  ACC_W-1:0] met_nbd;
  wire                      met_up;

  bol_gi_metric_corr #(
      .NHYP (NHYP),
      .HW   (HW),
      .ACC_W(ACC_W),
      .Q_W  (Q_W),
      .CNT_W(CNT_W)
  ) u_corr (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_restart(ctl_restart),
      .ctl_gi_en  (ctl_gi_en),
      .en_rise    (en_rise),
      .hyp_act    (act_q),
      .hyp_n_vec  (hyp_n_vec),
      .hyp_ng_vec (hyp_ng_vec),
      .hyp_len_vec(hyp_len_vec),
      .hyp_rho_vec(hyp_rho_vec),
      .hyp_clr    (clr_q),
      .hyp_span_vec(hyp_span_vec),
      .in_valid   (in_valid),
      .in_i       (in_i),
      .in_q       (in_q),
      .in_sidx    (in_sidx),
      .busy       (busy),
      .mr_req     (mr_req),
      .mr_sidx    (mr_sidx),
      .mr_gnt     (mr_gnt),
      .mr_valid   (mr_valid),
      .mr_data    (mr_data),
      .sum_valid  (sum_valid),
      .sum_h      (sum_h),
      .met_valid  (met_valid),
      .met_full   (met_full),
      .met_h      (met_h),
      .met_sidx   (met_sidx),
      .met_mag    (met_mag),
      .met_e      (met_e),
      .met_m      (met_m),
      .met_lag    (met_lag),
      .met_nbd    (met_nbd),
      .met_up     (met_up),
      .corr_vec   (gi_corr)
  );

  // ==========================================================================
  // Decision on the P2 guard at 16K and 32K
  // ==========================================================================
  wire          p2_hold;
  wire          p2_found;
  wire [HW-1:0] p2_h;
  wire [ Q_W-1:0] p2_q;
  wire [    31:0] p2_sidx;
  wire signed [9:0] p2_off;
  wire [NHYP*13-1:0] hyp_gi_vec;

  generate
    for (g = 0; g < NHYP; g = g + 1) begin : g_gi_vec
      assign hyp_gi_vec[13*g+:13] = hyp_gi[g];
    end
  endgenerate

  bol_gi_metric_p2 #(
      .NHYP (NHYP),
      .HW   (HW),
      .ACC_W(ACC_W),
      .Q_W  (Q_W)
  ) u_p2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ctl_restart || en_rise),
      .enable     (p2_en_q),
      .ctl_gi_en  (ctl_gi_en),
      .githr      (githr),
      .hyp_act    (act_q),
      .set_log2   (set_log2_q),
      .hyp_gi_vec (hyp_gi_vec),
      .hyp_len_vec(hyp_len_vec),
      .dec_valid  (p1_dec_valid),
      .dec_log2   (p1_dec_log2),
      .dec_sidx   (p1_dec_sidx),
      .in_valid   (in_valid),
      .in_sidx    (in_sidx),
      .met_valid  (met_valid),
      .met_full   (met_full),
      .met_h      (met_h),
      .met_sidx   (met_sidx),
      .met_mag    (met_mag),
      .met_e      (met_e),
      .met_lag    (met_lag),
      .met_nbd    (met_nbd),
      .met_up     (met_up),
      .hold       (p2_hold),
      .found_valid(p2_found),
      .found_h    (p2_h),
      .found_q    (p2_q),
      .found_sidx (p2_sidx),
      .found_off  (p2_off)
  );

  // ==========================================================================
  // C7 peak and period
  // ==========================================================================
  wire [HW-1:0] h6 = met_h;
  wire          per_end6 = (per_q[h6] == hyp_ng[h6] - 1'b1);
  wire          better6 = met_full && (!pk_seen_q[h6] || (met_m > pk_m_q[h6]));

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
  reg signed [         32:0] ev_delta_q;
  reg signed [         32:0] ev_carry_q;
  reg signed [         32:0] ev_back_q;
  reg signed [         32:0] ev_ahead_q;
  reg        [      Q_W-1:0] ev_q_q;
  reg        [      Q_W-1:0] rho_new_q;
  reg                        ev_cons_q;
  reg                        ev_jump_q;
  reg                        ev_same_q;
  reg                        ev_skip_q;
  reg                        ev_near_q;
  reg                        ev_in_back_q;
  reg                        ev_in_ahead_q;
  reg                        ev_in_carry_q;
  reg                        ev_now_ok_q;
  reg                        ev_pend_ok_q;
  reg                        ev_stale_q;
  reg        [      ACC_W:0] ev_frem_q;
  reg        [      ACC_W:0] ev_fden_q;
  reg        [DIV_STEPS-1:0] ev_fquo_q;
  reg        [         12:0] ev_ctol_q;

  // The peak of a shortened filter can lie anywhere on a plateau of N_G - L
  // samples, so the carry window widens by that much, up to N_G / 2. It is
  // formed when the evaluation starts to keep the subtraction off the window
  // tests.
  wire [  12:0] pick_plat;
  wire [  12:0] pick_ctol;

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

  assign pick_plat = hyp_gi[ev_pick] - len_q[ev_pick];
  assign pick_ctol = (pick_plat > {2'd0, hyp_gi[ev_pick][12:2]})
                   ? {1'd0, hyp_gi[ev_pick][12:1]}
                   : {2'd0, hyp_gi[ev_pick][12:2]} + pick_plat;

  wire [ACC_W:0] ev_den = {1'b0, ev_e_q[ev_h_q]};
  wire [ACC_W:0] ev_shift = {ev_rem_q[ACC_W-1:0], 1'b0};
  wire ev_ge = (ev_shift >= ev_den);

  // fine offset from the best lag, nbd / (mag + nbd) in Q0.13, at most 1/2
  wire [ACC_W:0] ev_fshift = {ev_frem_q[ACC_W-1:0], 1'b0};
  wire ev_fge = (ev_fden_q != {(ACC_W + 1) {1'b0}}) && (ev_fshift >= ev_fden_q);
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

  // lag and fine offset of the peak in 1/128 sample
  wire [6:0] ev_frac = ev_fquo_q[DIV_STEPS-1:DIV_STEPS-7];
  wire signed [9:0] ev_fine = ev_up_q[eh] ? $signed({3'd0, ev_frac}) : -$signed({3'd0, ev_frac});
  wire signed [9:0] ev_off = $signed({ev_lag_q[eh], 7'd0}) + ev_fine;

  // distance of the peak from the run's prediction, and the same less a P1
  wire [31:0] ev_dist = ev_sidx_q[eh] - pred_q[eh];
  wire signed [32:0] ev_delta = $signed({ev_dist[31], ev_dist});
  wire signed [32:0] ev_ng = $signed({16'd0, hyp_ng[eh]});
  wire signed [32:0] ev_carry = ev_delta - $signed(P1_LEN);
  wire [12:0] ev_tol = {2'd0, hyp_gi[eh][12:2]} + {1'd0, hyp_gi[eh][12:1]};
  wire signed [32:0] tol_s = $signed({20'd0, ev_tol});
  wire signed [32:0] ctol_s = $signed({20'd0, ev_ctol_q});
  wire signed [32:0] jump0 = ev_carry_q;
  wire signed [32:0] jump1 = ev_carry_q + ev_ng;
  wire signed [32:0] jump2 = ev_carry_q + (ev_ng <<< 1);
  wire ev_near = anch_q[eh] && (ev_delta_q <= tol_s) && (ev_delta_q >= -tol_s);
  wire ev_back = anch_q[eh] && (ev_back_q <= tol_s) && (ev_back_q >= -tol_s);
  wire ev_ahead = anch_q[eh] && (ev_ahead_q <= tol_s) && (ev_ahead_q >= -tol_s);
  wire ev_in_carry = !cfg_dvbt && anch_q[eh] && (
      ((jump0 <= ctol_s) && (jump0 >= -ctol_s)) ||
      ((jump1 <= ctol_s) && (jump1 >= -ctol_s)) ||
      ((jump2 <= ctol_s) && (jump2 >= -ctol_s)));

  // P1 confirmation of a carry, from the last detected P1 start
  wire [31:0] det_lo = P1_LEN + {16'd0, hyp_n[eh][CNT_W-1:1]};
  wire [31:0] det_hi = P1_LEN + {13'd0, hyp_n[eh], 2'd0};
  wire [31:0] now_dist = ev_sidx_q[eh] - det_sidx_q;
  wire [31:0] pend_dist = pend_sidx_q[eh] - det_sidx_q;
  wire [31:0] pend_age = ev_sidx_q[eh] - pend_sidx_q[eh];
  wire now_ok = det_seen_q && (now_dist >= det_lo) && (now_dist <= det_hi);
  wire pend_ok = det_seen_q && (pend_dist >= det_lo) && (pend_dist <= det_hi);
  wire pend_open = pend_q[eh] && !ev_pend_ok_q;

  // From a guard of 2,731 samples the tolerance reaches the carry window. A
  // carry that a P1 confirms then wins, because a peak kept on the old grid
  // is 4,096 samples off after the next P1 and breaks every run.
  // The window tests are registered during the division, two steps after
  // the distances they compare, to keep them off the decision path.
  wire ev_take = ev_in_carry_q && ev_now_ok_q && !pend_open;
  wire ev_cons = ev_near_q && !ev_take;
  wire ev_same = ev_in_back_q && !ev_take;
  wire ev_skip = ev_in_ahead_q && !ev_take;
  wire ev_jump = ev_in_carry_q && (!(ev_near_q || ev_in_back_q || ev_in_ahead_q) || ev_take);

  // A peak at the position already counted is the same symbol seen again
  // across a period boundary, and it is ignored. If the grid was set on the
  // last sample of a period, that peak was still rising and cut, so the
  // anchor moves to the later one.
  wire ev_expire = pend_open && ev_stale_q;
  wire ev_hit = (ev_cons_q || ev_jump_q || ev_skip_q) && (ev_q_q >= githr) && !ev_expire;
  wire ev_pass = ev_same_q && !ev_expire;
  wire ev_regrid = ev_pass && cut_q[eh] && (ev_q_q >= githr);
  wire ev_forgive = anch_q[eh] && !ev_hit && !ev_pass && (miss_q[eh] != MISS_MAX) && !ev_expire;
  wire ev_broken = anch_q[eh] && !ev_hit && !ev_pass && ((miss_q[eh] == MISS_MAX) || ev_expire);
  wire pend_next = ev_jump_q ? !ev_now_ok_q : pend_open;
  // The filter length stays at the guard until the P2 decision is made. A
  // high peak holds it against a low average, because after a FEF part the
  // average trails the returning symbols and a clear there loses them.
  wire ev_low = (rho_new_q < githr) && (ev_q_q < githr);
  wire ev_shrink = (ev_low || ev_broken) && (len_q[eh] > hyp_lmin[eh]) && !p2_hold;
  wire [12:0]        len_dn = (len_q[eh] > hyp_lmin[eh] + hyp_step[eh]) ? len_q[eh] - hyp_step[eh]
                                                                      : hyp_lmin[eh];
  wire [31:0] pred_anchor = ev_sidx_q[eh] + {15'd0, hyp_ng[eh]};
  wire [CNT_W:0] pred_adv = ev_skip_q ? {hyp_ng[eh], 1'b0} : {1'b0, hyp_ng[eh]};
  wire [31:0] pred_step = ev_jump_q ? pred_anchor : pred_q[eh] + {14'd0, pred_adv};

  // ==========================================================================
  // Middle timing of the run
  // ==========================================================================
  // Each peak is placed on the nominal grid of the anchor, which a carry
  // moves by 2,048 less whole periods. The prediction follows the carried
  // peak instead, so the drift keeps the distance between the two grids.
  // Under an echo the peak wanders over the plateau between the paths, and
  // the middle of the earliest and latest peak of the anchor and the first
  // 12 hits lies near their midpoint.
  wire in_jump0 = (jump0 <= ctol_s) && (jump0 >= -ctol_s);
  wire in_jump1 = (jump1 <= ctol_s) && (jump1 >= -ctol_s);
  wire signed [DRIFT_W-1:0] jump_sel = in_jump0 ? jump0[DRIFT_W-1:0]
                                     : in_jump1 ? jump1[DRIFT_W-1:0] : jump2[DRIFT_W-1:0];
  // The place of the peak on the nominal grid is registered in the step
  // before the decision, which keeps the host guard off the set update.
  wire signed [DRIFT_W-1:0] drift_jump = drift_q[eh] + jump_sel;
  wire signed [DRIFT_W-1:0] hit_dist = ev_skip ? ev_ahead_q[DRIFT_W-1:0] : ev_delta_q[DRIFT_W-1:0];
  wire signed [DRIFT_W-1:0] dev_post = (ev_jump && !pend_open) ? drift_jump
                                                                : hit_dist + drift_q[eh];
  reg signed  [DRIFT_W-1:0] drift_jump_q;
  reg signed  [DRIFT_W-1:0] ev_dev_q;
  wire signed [DRIFT_W-1:0] ev_dev = ev_dev_q;
  wire signed [DRIFT_W-1:0] drift_next = ev_jump_q ? drift_jump_q : drift_q[eh];

  // A peak moved to its uncut position carries the grid with it. On a run
  // start it becomes the anchor, and after a carry the drift takes up the move.
  wire signed [DRIFT_W-1:0] regrid_dev = ev_back_q[DRIFT_W-1:0] + drift_q[eh];
  wire regrid_start = (hits_q[eh] == {RUN_W{1'b0}});

  // A hit cut at the period end enters the set only at the next evaluation,
  // as itself or as the uncut peak of the same symbol that replaces it. The
  // set is registered with that entry before the evaluation ends.
  wire fold_same = ev_same && !(pend_open && ev_stale_q) && (ev_q >= githr);
  wire signed [DRIFT_W-1:0] fold_dev = fold_same ? regrid_dev : defer_dev_q[eh];
  wire signed [DRIFT_W-1:0] fold_lo = (defer_q[eh] && (fold_dev < run_lo_q[eh])) ? fold_dev
                                    : run_lo_q[eh];
  wire signed [DRIFT_W-1:0] fold_hi = (defer_q[eh] && (fold_dev > run_hi_q[eh])) ? fold_dev
                                    : run_hi_q[eh];
  reg signed  [DRIFT_W-1:0] set_lo_q;
  reg signed  [DRIFT_W-1:0] set_hi_q;
  wire signed [DRIFT_W-1:0] run_lo_next = (ev_dev < set_lo_q) ? ev_dev : set_lo_q;
  wire signed [DRIFT_W-1:0] run_hi_next = (ev_dev > set_hi_q) ? ev_dev : set_hi_q;
  wire cut_carry = ev_jump_q && ev_cut_q[eh];
  wire cut_hit = ev_cut_q[eh];

  // The grid is linked to the last P1 that starts before the run's last
  // peak. One that starts after it is detected before a long period ends.
  wire [31:0] det_lead = ev_sidx_q[eh] - det_sidx_q;
  wire link_prev = det_lead[31];
  wire [12:0] len_short = hyp_gi[eh] - len_q[eh];

  reg                      moff_go_q;
  reg signed [DRIFT_W-1:0] mid_lo_q;
  reg signed [DRIFT_W-1:0] mid_hi_q;
  reg signed [DRIFT_W-1:0] last_dev_q;
  reg        [       12:0] trim_q;

  // The peaks of a shortened filter spread over the part of the guard that
  // it does not fill, so the grid is taken at the middle of that spread
  // rather than at its start as gi_found_sidx is.
  wire signed [DRIFT_W+1:0] mid_sum = {{2{mid_lo_q[DRIFT_W-1]}}, mid_lo_q}
                                    + {{2{mid_hi_q[DRIFT_W-1]}}, mid_hi_q} + 20'sd1;
  wire signed [DRIFT_W+1:0] moff_full = {mid_sum[DRIFT_W+1], mid_sum[DRIFT_W+1:1]}
                                      - {{2{last_dev_q[DRIFT_W-1]}}, last_dev_q}
                                      - $signed({{(DRIFT_W - 11) {1'b0}}, trim_q});
  wire moff_high = (moff_full > $signed(20'sd32767));
  wire moff_low = (moff_full < -$signed(20'sd32768));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_moff <= 16'sd0;
    end else if (ctl_restart || en_rise) begin
      found_moff <= 16'sd0;
    end else if (moff_go_q) begin
      found_moff <= moff_high ? 16'sh7FFF : moff_low ? 16'sh8000 : moff_full[15:0];
    end
  end

  integer hi;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q        <= {NHYP{1'b0}};
      pk_seen_q    <= {NHYP{1'b0}};
      per_ok_q     <= {NHYP{1'b0}};
      clr_q        <= {NHYP{1'b0}};
      ev_req_q     <= {NHYP{1'b0}};
      anch_q       <= {NHYP{1'b0}};
      cut_q        <= {NHYP{1'b0}};
      defer_q      <= {NHYP{1'b0}};
      pend_q       <= {NHYP{1'b0}};
      moff_go_q    <= 1'b0;
      set_lo_q     <= {DRIFT_W{1'b0}};
      set_hi_q     <= {DRIFT_W{1'b0}};
      drift_jump_q <= {DRIFT_W{1'b0}};
      ev_dev_q     <= {DRIFT_W{1'b0}};
      mid_lo_q     <= {DRIFT_W{1'b0}};
      mid_hi_q     <= {DRIFT_W{1'b0}};
      last_dev_q   <= {DRIFT_W{1'b0}};
      trim_q       <= 13'd0;
      found_p1_ok  <= 1'b0;
      found_p1     <= 32'd0;
      done_q       <= 1'b0;
      p2_en_q      <= 1'b0;
      set_log2_q   <= 4'd0;
      det_seen_q   <= 1'b0;
      det_sidx_q   <= 32'd0;
      det_prev_seen_q <= 1'b0;
      det_prev_sidx_q <= 32'd0;
      ev_st_q      <= EV_IDLE;
      ev_h_q       <= {HW{1'b0}};
      ev_cnt_q     <= 4'd0;
      ev_rem_q     <= {(ACC_W + 1) {1'b0}};
      ev_quo_q     <= {DIV_STEPS{1'b0}};
      ev_sat_q     <= 1'b0;
      ev_zero_q    <= 1'b0;
      ev_delta_q   <= 33'sd0;
      ev_carry_q   <= 33'sd0;
      ev_back_q    <= 33'sd0;
      ev_ahead_q   <= 33'sd0;
      ev_q_q       <= {Q_W{1'b0}};
      rho_new_q    <= {Q_W{1'b0}};
      ev_cons_q    <= 1'b0;
      ev_jump_q    <= 1'b0;
      ev_same_q    <= 1'b0;
      ev_skip_q    <= 1'b0;
      ev_near_q     <= 1'b0;
      ev_in_back_q  <= 1'b0;
      ev_in_ahead_q <= 1'b0;
      ev_in_carry_q <= 1'b0;
      ev_now_ok_q  <= 1'b0;
      ev_pend_ok_q <= 1'b0;
      ev_stale_q   <= 1'b0;
      found_valid  <= 1'b0;
      found_len    <= 13'd0;
      found_log2   <= 4'd0;
      found_sidx   <= 32'd0;
      found_off    <= 10'sd0;
      pk_up_q      <= {NHYP{1'b0}};
      ev_up_q      <= {NHYP{1'b0}};
      ev_cut_q     <= {NHYP{1'b0}};
      ev_frem_q    <= {(ACC_W + 1) {1'b0}};
      ev_fden_q    <= {(ACC_W + 1) {1'b0}};
      ev_fquo_q    <= {DIV_STEPS{1'b0}};
      ev_ctol_q    <= 13'd0;
      stat_peak    <= 16'd0;
      stat_hyp     <= 3'd0;
      stat_found   <= 1'b0;
      for (hi = 0; hi < NHYP; hi = hi + 1) begin
        len_q[hi]       <= 13'd0;
        rho_q[hi]       <= RHO_ONE;
        per_q[hi]       <= {CNT_W{1'b0}};
        pk_m_q[hi]      <= {M_W{1'b0}};
        pk_mag_q[hi]    <= {ACC_W{1'b0}};
        pk_e_q[hi]      <= {ACC_W{1'b0}};
        pk_sidx_q[hi]   <= 32'd0;
        pk_lag_q[hi]    <= 3'sd0;
        pk_nbd_q[hi]    <= {ACC_W{1'b0}};
        ev_mag_q[hi]    <= {ACC_W{1'b0}};
        ev_e_q[hi]      <= {ACC_W{1'b0}};
        ev_sidx_q[hi]   <= 32'd0;
        ev_lag_q[hi]    <= 3'sd0;
        ev_nbd_q[hi]    <= {ACC_W{1'b0}};
        pred_q[hi]      <= 32'd0;
        hits_q[hi]      <= {RUN_W{1'b0}};
        miss_q[hi]      <= 2'd0;
        nev_q[hi]       <= 8'd0;
        pend_sidx_q[hi] <= 32'd0;
        run_lo_q[hi]    <= {DRIFT_W{1'b0}};
        run_hi_q[hi]    <= {DRIFT_W{1'b0}};
        drift_q[hi]     <= {DRIFT_W{1'b0}};
        defer_dev_q[hi] <= {DRIFT_W{1'b0}};
      end
    end else if (ctl_restart || en_rise) begin
      moff_go_q   <= 1'b0;
      found_p1_ok <= 1'b0;
      pk_seen_q   <= {NHYP{1'b0}};
      per_ok_q    <= {NHYP{1'b1}};
      clr_q       <= {NHYP{1'b1}};
      ev_req_q    <= {NHYP{1'b0}};
      anch_q      <= {NHYP{1'b0}};
      cut_q       <= {NHYP{1'b0}};
      defer_q     <= {NHYP{1'b0}};
      pend_q      <= {NHYP{1'b0}};
      done_q      <= 1'b0;
      p2_en_q     <= !cfg_dvbt && (t2_log2 >= 4'd14);
      set_log2_q  <= t2_log2;
      ev_st_q     <= EV_IDLE;
      found_valid <= 1'b0;
      stat_found  <= 1'b0;
      for (hi = 0; hi < NHYP; hi = hi + 1) begin
        act_q[hi] <= (hi < gin) && (hyp_gi[hi] != 13'd0) && (cfg_dvbt || (hyp_log2[hi] == t2_log2));
        len_q[hi] <= hyp_gi[hi];
        rho_q[hi] <= RHO_ONE;
        per_q[hi] <= {CNT_W{1'b0}};
        hits_q[hi] <= {RUN_W{1'b0}};
        miss_q[hi] <= 2'd0;
        nev_q[hi] <= 8'd0;
      end
    end else begin
      found_valid <= 1'b0;
      moff_go_q   <= 1'b0;

      // last P1 detection
      if (p1_det_valid) begin
        det_seen_q      <= 1'b1;
        det_sidx_q      <= p1_det_sidx;
        det_prev_seen_q <= det_seen_q;
        det_prev_sidx_q <= det_sidx_q;
      end

      // clear taken by the sums
      if (sum_valid) clr_q[sum_h] <= 1'b0;

      // peak and period
      if (met_valid) begin
        if (per_end6) begin
          per_q[h6]     <= {CNT_W{1'b0}};
          pk_seen_q[h6] <= 1'b0;
          per_ok_q[h6]  <= 1'b1;
          if (per_ok_q[h6] && met_full) begin
            ev_req_q[h6]  <= 1'b1;
            ev_mag_q[h6]  <= better6 ? met_mag : pk_mag_q[h6];
            ev_e_q[h6]    <= better6 ? met_e : pk_e_q[h6];
            ev_sidx_q[h6] <= better6 ? met_sidx : pk_sidx_q[h6];
            ev_lag_q[h6]  <= better6 ? met_lag : pk_lag_q[h6];
            ev_nbd_q[h6]  <= better6 ? met_nbd : pk_nbd_q[h6];
            ev_up_q[h6]   <= better6 ? met_up : pk_up_q[h6];
            ev_cut_q[h6]  <= better6;
          end
        end else begin
          per_q[h6] <= per_q[h6] + 1'b1;
          if (!met_full) per_ok_q[h6] <= 1'b0;
          if (better6) begin
            pk_seen_q[h6] <= 1'b1;
            pk_m_q[h6]    <= met_m;
            pk_mag_q[h6]  <= met_mag;
            pk_e_q[h6]    <= met_e;
            pk_sidx_q[h6] <= met_sidx;
            pk_lag_q[h6]  <= met_lag;
            pk_nbd_q[h6]  <= met_nbd;
            pk_up_q[h6]   <= met_up;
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
            ev_frem_q <= {1'b0, ev_nbd_q[ev_pick]};
            ev_fden_q <= {1'b0, ev_mag_q[ev_pick]} + {1'b0, ev_nbd_q[ev_pick]};
            ev_fquo_q <= {DIV_STEPS{1'b0}};
            ev_ctol_q <= pick_ctol;
          end
        end
        EV_DIV: begin
          ev_rem_q <= ev_ge ? ev_shift - ev_den : ev_shift;
          ev_quo_q <= {ev_quo_q[DIV_STEPS-2:0], ev_ge};
          ev_frem_q <= ev_fge ? ev_fshift - ev_fden_q : ev_fshift;
          ev_fquo_q <= {ev_fquo_q[DIV_STEPS-2:0], ev_fge};
          ev_cnt_q <= ev_cnt_q + 1'b1;
          ev_delta_q <= ev_delta;
          ev_carry_q <= ev_carry;
          // valid from the second step, when the distance has settled
          ev_back_q <= ev_delta_q + ev_ng;
          ev_ahead_q <= ev_delta_q - ev_ng;
          ev_near_q <= ev_near;
          ev_in_back_q <= ev_back;
          ev_in_ahead_q <= ev_ahead;
          ev_in_carry_q <= ev_in_carry;
          ev_now_ok_q <= now_ok;
          ev_pend_ok_q <= pend_ok;
          ev_stale_q <= (pend_age >= P1_WAIT);
          if (ev_cnt_q == DIV_STEPS - 1) ev_st_q <= EV_POST;
        end
        EV_POST: begin
          ev_st_q   <= EV_FIN;
          ev_q_q    <= ev_q;
          rho_new_q <= rho_new;
          ev_cons_q <= ev_cons;
          ev_jump_q <= ev_jump && !pend_open;
          ev_same_q <= ev_same;
          ev_skip_q <= ev_skip;
          set_lo_q  <= fold_lo;
          set_hi_q  <= fold_hi;
          drift_jump_q <= drift_jump;
          ev_dev_q  <= dev_post;
        end
        default: begin
          ev_st_q      <= EV_IDLE;
          ev_req_q[eh] <= 1'b0;
          rho_q[eh]    <= rho_new_q;
          nev_q[eh]    <= (nev == 8'hFF) ? nev : nev + 1'b1;
          pend_q[eh]   <= pend_open;
          cut_q[eh]    <= 1'b0;
          defer_q[eh]  <= 1'b0;
          if (ev_shrink) begin
            len_q[eh]  <= len_dn;
            clr_q[eh]  <= 1'b1;
            anch_q[eh] <= 1'b0;
            hits_q[eh] <= {RUN_W{1'b0}};
            pend_q[eh] <= 1'b0;
          end else if (ev_hit) begin
            pred_q[eh]  <= pred_step;
            drift_q[eh] <= drift_next;
            if ((hits_q[eh] != GI_RUN) && !cut_hit) begin
              run_lo_q[eh] <= run_lo_next;
              run_hi_q[eh] <= run_hi_next;
            end else begin
              run_lo_q[eh] <= set_lo_q;
              run_hi_q[eh] <= set_hi_q;
            end
            hits_q[eh]  <= (hits_q[eh] == GI_RUN) ? GI_RUN : hits_q[eh] + 1'b1;
            miss_q[eh]  <= 2'd0;
            pend_q[eh]  <= pend_next;
            cut_q[eh]   <= cut_carry;
            defer_q[eh] <= cut_hit && (hits_q[eh] != GI_RUN);
            defer_dev_q[eh] <= ev_dev;
            if (ev_jump_q) pend_sidx_q[eh] <= ev_sidx_q[eh];
          end else if (ev_pass) begin
            if (ev_regrid) begin
              pred_q[eh] <= pred_anchor;
              if (regrid_start) begin
                drift_q[eh]  <= {DRIFT_W{1'b0}};
                run_lo_q[eh] <= {DRIFT_W{1'b0}};
                run_hi_q[eh] <= {DRIFT_W{1'b0}};
              end else begin
                drift_q[eh]  <= regrid_dev;
                run_lo_q[eh] <= set_lo_q;
                run_hi_q[eh] <= set_hi_q;
              end
            end else begin
              run_lo_q[eh] <= set_lo_q;
              run_hi_q[eh] <= set_hi_q;
            end
          end else if (ev_forgive) begin
            pred_q[eh]   <= pred_q[eh] + {15'd0, hyp_ng[eh]};
            miss_q[eh]   <= miss_q[eh] + 1'b1;
            run_lo_q[eh] <= set_lo_q;
            run_hi_q[eh] <= set_hi_q;
          end else begin
            anch_q[eh]   <= (ev_q_q >= githr);
            cut_q[eh]    <= (ev_q_q >= githr) && ev_cut_q[eh];
            pred_q[eh]   <= pred_anchor;
            run_lo_q[eh] <= {DRIFT_W{1'b0}};
            run_hi_q[eh] <= {DRIFT_W{1'b0}};
            drift_q[eh]  <= {DRIFT_W{1'b0}};
            hits_q[eh]   <= {RUN_W{1'b0}};
            miss_q[eh]   <= 2'd0;
            pend_q[eh]   <= 1'b0;
          end

          // a run whose carry no P1 has confirmed yet is not found
          if (!ev_shrink && ev_hit && (hits_q[eh] >= GI_RUN - 1'b1) && !pend_next && !done_q) begin
            done_q      <= 1'b1;
            found_valid <= 1'b1;
            found_len   <= hyp_gi[eh];
            found_log2  <= hyp_log2[eh];
            found_sidx  <= ev_sidx_q[eh] + {19'd0, hyp_gi[eh]} - {19'd0, len_q[eh]} + 32'd1;
            found_off   <= ev_off;
            found_p1_ok <= link_prev ? det_prev_seen_q : det_seen_q;
            found_p1    <= link_prev ? det_prev_sidx_q : det_sidx_q;
            moff_go_q   <= 1'b1;
            mid_lo_q    <= (hits_q[eh] != GI_RUN) ? run_lo_next : set_lo_q;
            mid_hi_q    <= (hits_q[eh] != GI_RUN) ? run_hi_next : set_hi_q;
            last_dev_q  <= ev_dev;
            trim_q      <= len_short - {1'b0, len_short[12:1]};
            stat_peak   <= {4'd0, ev_q_q};
            stat_hyp    <= eh;
            stat_found  <= 1'b1;
          end
        end
      endcase

      // the P2 decision wins over a run found in the same cycle
      if (p2_found && !done_q) begin
        done_q      <= 1'b1;
        found_valid <= 1'b1;
        found_len   <= hyp_gi[p2_h];
        found_log2  <= hyp_log2[p2_h];
        found_sidx  <= p2_sidx;
        found_off   <= p2_off;
        found_p1_ok <= det_seen_q;
        found_p1    <= det_sidx_q;
        moff_go_q   <= 1'b0;
        stat_peak   <= {4'd0, p2_q};
        stat_hyp    <= p2_h;
        stat_found  <= 1'b1;
      end
    end
  end

  assign unused_bits = &{1'b0, ctl_vec, ev_rem_q[ACC_W], rho_step[Q_W+1:Q_W], ev_frem_q[ACC_W],
                         det_lead[30:0],
                         ev_fquo_q[DIV_STEPS-8:0]};

endmodule
