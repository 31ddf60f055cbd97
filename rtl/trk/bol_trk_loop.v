// ============================================================================
// bol_trk_loop.v : symbol estimates, FLL and sampling loop
// ============================================================================
`include "bol_ports.vh"

module bol_trk_loop (
    input wire        clk,
    input wire        rst_n,
    input wire        restart,
    input wire        trk_en,
    input wire        freeze,
    input wire        cp_en,
    input wire [ 7:0] cp_col,
    input wire [ 4:0] fll_kp,
    input wire [ 4:0] fll_ki,
    input wire [ 4:0] sco_kp,
    input wire [ 4:0] sco_ki,
    input wire [47:0] spacing,
    input wire [47:0] nom_step,

    // symbol sums
    input wire                sum_valid,
    input wire                sum_prev_ok,
    input wire                sum_over,
    input wire        [ 10:0] sum_ncp,
    input wire        [ 26:0] sum_ksum,
    input wire signed [ 39:0] sum_s_re,
    input wire signed [ 39:0] sum_s_im,
    input wire signed [ 55:0] sum_c_re,
    input wire signed [ 55:0] sum_c_im,
    input wire        [ 31:0] sum_dist,
    input wire        [ 23:0] sum_weight,
    input wire        [ 39:0] sum_pden,
    input wire        [ 31:0] sym_w_rot,
    input wire        [ 31:0] sym_w_win,
    input wire                sym_pn_flip,
    input wire                sym_next,
    input wire        [ 14:0] sym_ktot,
    input wire        [`BOL_TAG_W-1:0] sym_tag,
    input wire        [ 31:0] ring_widx,
    input wire        [  3:0] cur_log2,
    input wire        [ 12:0] cur_gi,

    // integer offset
    input  wire              cp_valid,
    input  wire              cp_ok,
    input  wire signed [7:0] cp_off,
    input  wire        [1:0] cp_lean,
    output reg               cp_applied,

    // guard correlation since the guard search began, and the guard found
    input wire               gif_valid,
    input wire signed [31:0] gif_re,
    input wire signed [31:0] gif_im,
    input wire               gi_found,
    input wire        [ 3:0] gi_found_log2,
    input wire        [12:0] gi_found_len,
    input wire        [47:0] gi_spacing,

    // fractional step at the guard found, for the ring read rotation
    output wire               rot_wait,
    output reg                rot_valid,
    output reg        [ 31:0] rot_sidx,
    output reg signed [ 15:0] rot_step,
    output reg        [  3:0] rot_log2,

    output reg signed [ 31:0] w_pred,
    output reg signed [ 47:0] trk_frq,
    output reg signed [ 47:0] trk_tim,
    output reg                trk_cpe_valid,
    output reg signed [ 15:0] trk_cpe,
    output reg        [`BOL_TAG_W-1:0] trk_cpe_tag,
    output reg                trk_collapse,
    output reg                trk_col_valid,
    output wire       [ 63:0] trk_stat
);

  `include "bol_defs.vh"

  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_ATAN_C = 5'd1;
  localparam [4:0] S_DIV_W = 5'd2;
  localparam [4:0] S_DIV_CENT = 5'd3;
  localparam [4:0] S_MUL_CENT = 5'd4;
  localparam [4:0] S_ATAN_S = 5'd5;
  localparam [4:0] S_DIV_RHO = 5'd6;
  localparam [4:0] S_MUL_KC = 5'd7;
  localparam [4:0] S_MUL_F = 5'd8;
  localparam [4:0] S_MUL_T = 5'd9;
  localparam [4:0] S_UPDATE = 5'd10;
  localparam [4:0] S_OUT = 5'd11;
  localparam [4:0] S_MUL_CP = 5'd12;
  localparam [4:0] S_CP_ADD = 5'd13;
  localparam [4:0] S_PREP = 5'd14;
  localparam [4:0] S_MUL_PRED = 5'd15;
  localparam [4:0] S_DIV_GI = 5'd16;
  localparam [4:0] S_MUL_GI = 5'd17;
  localparam [4:0] S_MUL_TIM = 5'd18;
  localparam [4:0] S_GIF_ATAN = 5'd19;
  localparam [4:0] S_GIF_DIV = 5'd20;
  localparam [4:0] S_GIF_MUL = 5'd21;
  localparam [4:0] S_MUL_MOVE = 5'd22;
  localparam [4:0] S_DIV_DIST = 5'd23;
  localparam [2:0] COLLAPSE_N = 3'd4;

  // sampling pull-in averages 2^(15 - log2 N) pairs, at most 2^TIM_SH_MAX,
  // after TIM_SINGLE steps from a single pair each
  localparam TIM_SH_MAX = 5;
  localparam [1:0] TIM_SINGLE = 2'd2;
  localparam TIM_SUM_W = 48 + TIM_SH_MAX;
  localparam [7:0] TIM_RHO_MIN = 8'd192;
  localparam [3:0] GIF_LOG2_MIN = 4'd14;
  localparam signed [15:0] GIF_LEAN_MIN = 16'sd24576;
  localparam [15:0] GIF_FINE_MAX = 16'd8192;
  localparam [16:0] GIF_SIDE_MARGIN = 17'd1024;
  localparam signed [15:0] FINE_MAX = 16'sd4096;

  // ring samples still derotated with the old word after a correction, an
  // upper bound on the derotator, channel filter and Farrow delay
  localparam [31:0] LIVE_MARGIN = 32'd64;

  // ==========================================================================
  // Shared serial units
  // ==========================================================================
  reg atan_start;
  reg signed [31:0] atan_x, atan_y;
  wire atan_done;
  wire signed [15:0] atan_angle;
  wire [31:0] atan_mag;

  bol_trk_atan u_atan (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (atan_start),
      .x_in     (atan_x),
      .y_in     (atan_y),
      .done     (atan_done),
      .angle    (atan_angle),
      .magnitude(atan_mag)
  );

  reg div_start;
  reg [47:0] div_num;
  reg [31:0] div_den;
  wire div_done;
  wire [31:0] div_quot;

  bol_trk_sdiv u_div (
      .clk  (clk),
      .rst_n(rst_n),
      .start(div_start),
      .num  (div_num),
      .den  (div_den),
      .done (div_done),
      .quot (div_quot)
  );

  reg mul_start;
  reg signed [15:0] mul_a;
  reg signed [47:0] mul_b;
  wire mul_done;
  wire signed [63:0] mul_prod;

  bol_trk_smul u_mul (
      .clk  (clk),
      .rst_n(rst_n),
      .start(mul_start),
      .a    (mul_a),
      .b    (mul_b),
      .done (mul_done),
      .prod (mul_prod)
  );

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function signed [47:0] sat48;
    input signed [63:0] value;
    begin
      if (value > 64'sh7FFF_FFFF_FFFF) sat48 = 48'sh7FFF_FFFF_FFFF;
      else if (value < -64'sh8000_0000_0000) sat48 = -48'sh8000_0000_0000;
      else sat48 = value[47:0];
    end
  endfunction

  function signed [15:0] sat16;
    input signed [31:0] value;
    begin
      if (value > 32'sh7FFF) sat16 = 16'sh7FFF;
      else if (value < -32'sh8000) sat16 = -16'sh8000;
      else sat16 = value[15:0];
    end
  endfunction

  // ==========================================================================
  // Held symbol sums
  // ==========================================================================
  wire hold_ok;
  wire [10:0] hold_ncp;
  wire [26:0] hold_ksum;
  wire [31:0] hold_w_rot;
  wire [31:0] hold_w_win;
  wire hold_pn_flip;
  wire hold_next;
  wire [14:0] hold_ktot;
  wire [JT_W-1:0] hold_tag;
  wire [31:0] hold_dist;
  wire [23:0] hold_weight;
  wire signed [31:0] hold_c_re;
  wire signed [31:0] hold_c_im;
  wire signed [31:0] hold_s_re;
  wire signed [31:0] hold_s_im;
  wire [31:0] hold_rho_den;
  wire [5:0] hold_rho_sh;

  bol_trk_hold u_hold (
      .clk         (clk),
      .sum_valid   (sum_valid),
      .sum_prev_ok (sum_prev_ok),
      .sum_over    (sum_over),
      .sum_ncp     (sum_ncp),
      .sum_ksum    (sum_ksum),
      .sum_s_re    (sum_s_re),
      .sum_s_im    (sum_s_im),
      .sum_c_re    (sum_c_re),
      .sum_c_im    (sum_c_im),
      .sum_dist    (sum_dist),
      .sum_weight  (sum_weight),
      .sum_pden    (sum_pden),
      .sym_w_rot   (sym_w_rot),
      .sym_w_win   (sym_w_win),
      .sym_pn_flip (sym_pn_flip),
      .sym_next    (sym_next),
      .sym_ktot    (sym_ktot),
      .sym_tag     (sym_tag),
      .hold_ok     (hold_ok),
      .hold_ncp    (hold_ncp),
      .hold_ksum   (hold_ksum),
      .hold_w_rot  (hold_w_rot),
      .hold_w_win  (hold_w_win),
      .hold_pn_flip(hold_pn_flip),
      .hold_next   (hold_next),
      .hold_ktot   (hold_ktot),
      .hold_tag    (hold_tag),
      .hold_dist   (hold_dist),
      .hold_weight (hold_weight),
      .hold_c_re   (hold_c_re),
      .hold_c_im   (hold_c_im),
      .hold_s_re   (hold_s_re),
      .hold_s_im   (hold_s_im),
      .hold_rho_den(hold_rho_den),
      .hold_rho_sh (hold_rho_sh)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  reg pend_q;
  reg [4:0] state_q;
  reg arg_c_neg_q;
  reg [15:0] arg_c_mag_q;
  reg dist_ready_q;
  reg signed [31:0] w_res_q;
  reg signed [15:0] corr_q;
  reg [15:0] cent_q;
  reg signed [15:0] pred_corr_q;
  reg signed [15:0] phi0_q;
  reg signed [15:0] phi_q;
  reg [7:0] rho_q;
  reg signed [15:0] theta_q;
  reg signed [47:0] err_f_q;
  reg signed [47:0] err_t_q;
  reg signed [47:0] int_f_q, int_t_q;
  reg signed [47:0] prop_f_q, prop_t_q;
  reg cp_pend_q;
  reg signed [7:0] cp_off_q;
  reg [2:0] col_count_q;
  reg signed [15:0] drift_q;
  reg signed [7:0] cp_last_q;

  // windows whose samples reached the ring before the last integer correction
  reg live_gate_q;
  reg [31:0] live_sidx_q;
  reg [31:0] last_wstart_q;

  // fractional pull-in
  reg pull_arm_q;
  reg pull_skip_q;
  reg pull_now_q;
  reg [1:0] pull_lean_q;
  reg [16:0] gi_fac_q;

  // fractional step from the guard correlation
  reg gif_pend_q;
  reg gif_step_q;
  reg gif_known_q;
  reg signed [15:0] gif_frac_q;
  reg gif_early_q;
  reg gif_done_q;
  reg [3:0] found_log2_q;
  reg [12:0] found_len_q;

  // refinement of the step at the guard found from one pair
  reg fine_q;
  reg fine_done_q;

  // sampling pull-in
  reg tim_arm_q;
  reg [1:0] tim_single_q;
  reg tim_gate_q;
  reg [31:0] tim_sidx_q;
  reg tim_after_q;
  reg [TIM_SH_MAX:0] tim_cnt_q;
  reg signed [TIM_SUM_W-1:0] tim_sum_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
    end else if (restart) begin
      pend_q <= 1'b0;
    end else if (sum_valid) begin
      pend_q <= 1'b1;
    end else if (state_q == S_IDLE && pend_q) begin
      pend_q <= 1'b0;
    end
  end

  wire signed [31:0] w_total = hold_w_rot + w_res_q;
  wire signed [31:0] w_meas = w_total - hold_w_win;
  wire signed [31:0] w_pred_rot = hold_w_rot - hold_w_win;
  // A symbol windowed from the ring after an integer correction can hold
  // samples derotated before it, so its pair measures the old offset. The
  // loops and the pull-in take only pairs whose first window starts after
  // the correction reached the ring.
  wire signed [31:0] live_age = $signed(last_wstart_q - live_sidx_q);
  wire pair_live = !live_gate_q || (live_age >= 32'sd0);
  wire loop_on = trk_en && !freeze && hold_next && hold_ok && pair_live;
  // A pair whose first window started before a step of the timing
  // integrator reached the ring measures the old rate. It is kept from the
  // sampling loop and the slope prediction, which the step cleared, because
  // with a short CTL_SCO_KP its proportional term would put most of the old
  // offset back until the next step.
  wire rate_live = !tim_gate_q || tim_after_q;
  // The pull-in waits for a pair windowed at one offset. A window move of d
  // samples turns the step at the CP centroid by 2 pi d (K - 1) / (2 N) on
  // top of the offset, because the products are derotated about carrier 0
  // while the bins turn about the centre carrier.
  wire pair_still = (hold_w_win == 32'd0);
  // a pair without slope prediction can turn past a lobe of the sum at 32K,
  // which shows as a low correlation, so such a pair is passed over
  wire pull_take = pull_arm_q && !pull_skip_q && !freeze && hold_next && hold_ok && pair_live
                 && pair_still && !gif_pend_q && (rho_q >= cp_col);

  // A step of a quarter carrier or more on the other side of the CP power
  // lean is the alias of a residual near half a carrier, one step period
  // (N / (N + N_G) carriers) away.
  wire signed [15:0] pull_raw = mul_prod[31:16];
  wire pull_alias = pull_lean_q[1] && (pull_lean_q[0] ? (pull_raw <= -16'sd16384)
                                                        : (pull_raw >= 16'sd16384));
  wire signed [17:0] pull_moved = pull_lean_q[0] ? {{2{pull_raw[15]}}, pull_raw} + {1'b0, gi_fac_q}
                                                 : {{2{pull_raw[15]}}, pull_raw} - {1'b0, gi_fac_q};
  wire signed [15:0] lean_step = !pull_alias ? pull_raw
                               : (pull_moved > 18'sd32767) ? 16'sh7FFF
                               : (pull_moved < -18'sd32768) ? 16'sh8000
                               : pull_moved[15:0];

  // Where the guard correlation was measured, it settles the alias instead.
  // The integer correction drops out modulo one carrier, so the candidate
  // whose fraction lies nearer the guard-correlation angle is taken. The two
  // differ by N_G / (N + N_G) carriers there, far above its error. The step
  // is then moved onto the angle itself, which near half a carrier is far
  // less noisy than the pair, unless the two differ by 1/8 carrier or more.
  wire signed [17:0] pull_wide_raw = {{2{pull_raw[15]}}, pull_raw};
  wire signed [17:0] pull_other = pull_raw[15] ? pull_wide_raw + {1'b0, gi_fac_q}
                                               : pull_wide_raw - {1'b0, gi_fac_q};
  wire signed [15:0] gif_err_raw = pull_raw - gif_frac_q;
  wire signed [15:0] gif_err_other = pull_other[15:0] - gif_frac_q;
  wire [15:0] gif_dist_raw = gif_err_raw[15] ? -gif_err_raw : gif_err_raw;
  wire [15:0] gif_dist_other = gif_err_other[15] ? -gif_err_other : gif_err_other;
  wire pull_wide = (pull_raw >= 16'sd16384) || (pull_raw <= -16'sd16384);
  // The second candidate must lie nearer the angle by 1/64 carrier or more.
  // Their fractions differ by only N_G / (N + N_G) carriers (0.0078 at a
  // guard of 1/128), so without the margin the noise of the angle would pick
  // the side and a wrong pick steps one carrier wrong.
  wire [16:0] gif_dist_other_m = {1'b0, gif_dist_other} + GIF_SIDE_MARGIN;
  wire gif_side = pull_wide && (gif_dist_other_m < {1'b0, gif_dist_raw});
  wire signed [17:0] gif_pick = gif_side ? pull_other : pull_wide_raw;
  wire signed [15:0] gif_pick_err = gif_side ? gif_err_other : gif_err_raw;
  wire [15:0] gif_pick_dist = gif_side ? gif_dist_other : gif_dist_raw;
  wire signed [17:0] gif_fine = (gif_pick_dist < GIF_FINE_MAX) ? gif_pick - {{2{gif_pick_err[15]}}, gif_pick_err}
                                                               : gif_pick;
  wire signed [15:0] gif_fine_sat = (gif_fine > 18'sd32767) ? 16'sh7FFF
                                  : (gif_fine < -18'sd32768) ? 16'sh8000
                                  : gif_fine[15:0];

  // After the step at the guard found, the pull-in is a refinement of the
  // residual that the angle left. A step of 1/16 carrier or more cannot be
  // such a residual, so it is dropped and the FLL is left to act.
  wire fine_ok = (pull_raw < FINE_MAX) && (pull_raw > -FINE_MAX);
  wire signed [15:0] fine_step = fine_ok ? pull_raw : 16'sd0;
  wire signed [15:0] pull_step = fine_q ? fine_step : gif_known_q ? gif_fine_sat : lean_step;

  // N / (N + N_G) in Q0.16 for the pull-in, from the symbol's own tag
  wire [3:0] tag_log2 = hold_tag[JT_LOG2_LSB+:4];
  wire hold_probe = (hold_tag[JT_STYPE_LSB+:STYPE_W] == STYPE_PROBE);

  // At 16K and 32K a T2 acquisition has a single P2 symbol a frame, so no
  // pair exists before lock and the step takes the guard correlation.
  // The CP result can come before the sums of its symbol are held, so the
  // step reads the size and guard of the symbol now in the unit.
  wire gif_mode = gif_valid && (cur_log2 >= GIF_LOG2_MIN);
  wire [47:0] cur_gi_num = 48'd1 << (5'd16 + {1'b0, cur_log2});
  wire [31:0] cur_gi_den = (32'd1 << cur_log2) + {19'd0, cur_gi};

  // The step made when the guard is found reads the size and guard of that
  // guard, because no symbol has been windowed yet. It is made at every size,
  // and bol_gi rotates the samples that the ring holds from before it.
  wire gif_found_mode = gi_found && gif_valid && !gif_done_q && !freeze;
  wire [47:0] found_gi_num = 48'd1 << (5'd16 + {1'b0, found_log2_q});
  wire [31:0] found_gi_den = (32'd1 << found_log2_q) + {19'd0, found_len_q};

  // The angle at 1K to 8K is far less precise than the CPE step of a pair,
  // so the first live pair after the CP result refines the step once. At
  // 16K and 32K the angle is the better of the two and no pair comes before
  // lock.
  wire fine_arm = gif_done_q && !fine_done_q && (found_log2_q < GIF_LOG2_MIN);

  // The guard correlation gives the fraction within half a carrier. A value
  // of 3/8 carrier or more on the other side of the CP power lean belongs to
  // the neighbouring integer, so it is moved by one carrier. Below 3/8 the
  // check's best candidate is the nearest integer, while the lean at 32K can
  // still fall on the wrong side.
  wire signed [17:0] gif_wide = {{2{gif_frac_q[15]}}, gif_frac_q};
  wire gif_alias = pull_lean_q[1] && (pull_lean_q[0] ? (gif_frac_q <= -GIF_LEAN_MIN)
                                                       : (gif_frac_q >= GIF_LEAN_MIN));
  wire signed [17:0] gif_moved = pull_lean_q[0] ? gif_wide + 18'sd65536 : gif_wide - 18'sd65536;
  // the top bit is a sign copy and bit 0 lies below Q1.15
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [17:0] gif_sel = gif_alias ? gif_moved : gif_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  // Q1.15 carriers, so a moved value of up to 3/4 carrier fits
  wire signed [15:0] gif_step = gif_early_q ? gif_wide[16:1] : gif_sel[16:1];

  // Windows read after the step at the guard found are rotated by bol_gi,
  // so the CP check sees the integer alone and its result is applied as it is.
  wire signed [7:0] cp_int = cp_off;
  wire [GI_LEN_W-1:0] tag_gi = hold_tag[JT_GI_LSB+:GI_LEN_W];
  wire [47:0] gi_num = 48'd1 << (5'd16 + {1'b0, tag_log2});
  wire [31:0] gi_den = (32'd1 << tag_log2) + {{(32 - GI_LEN_W) {1'b0}}, tag_gi};

  // The sampling error of a pair is its drift over N samples, so the mean is
  // scaled by N / (N + N_G) from the frequency pull-in before it is applied.
  wire [3:0] tim_sh_raw = 4'd15 - tag_log2;
  wire [2:0] tim_sh_full = (tag_log2 >= 4'd15) ? 3'd0
                         : (tim_sh_raw > TIM_SH_MAX) ? TIM_SH_MAX[2:0] : tim_sh_raw[2:0];
  wire [2:0] tim_sh = (tim_single_q != 2'd0) ? 3'd0 : tim_sh_full;
  // An acquisition window can overlap the next P1 before its detection
  // blocks it. Such a pair shows a low correlation and is passed over, with a
  // floor of 3/4 because CTL_CPCOL sits just above the noise level.
  wire tim_rho = (rho_q >= cp_col) && (rho_q >= TIM_RHO_MIN);
  // A refinement leaves the timing alone, so its pair and the pairs while it
  // is armed are counted. A pair pull-in rearms the mean, so none are.
  wire tim_pull_free = fine_q || (!pull_arm_q && !pull_now_q);
  wire tim_take = tim_arm_q && rate_live && loop_on && tim_pull_free && tim_rho;
  wire signed [TIM_SUM_W-1:0] tim_sum_next = tim_sum_q + {{TIM_SH_MAX{err_t_q[47]}}, err_t_q};
  wire tim_last = tim_take && (tim_cnt_q + 1'b1 == ({{TIM_SH_MAX{1'b0}}, 1'b1} << tim_sh));
  // the mean of 48-bit errors fits 48 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TIM_SUM_W-1:0] tim_mean = tim_sum_next >>> tim_sh;
  /* verilator lint_on UNUSEDSIGNAL */

  // Window start against the ring index at the rate step, with the margin
  // of the live rule, compared a cycle ahead of the update. Both indices
  // hold for the whole sequencer run of a symbol.
  wire signed [31:0] tim_age = $signed(last_wstart_q - tim_sidx_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_after_q <= 1'b0;
    end else begin
      tim_after_q <= (tim_age >= $signed(LIVE_MARGIN));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= S_IDLE;
      atan_start    <= 1'b0;
      atan_x        <= 32'sd0;
      atan_y        <= 32'sd0;
      div_start     <= 1'b0;
      div_num       <= 48'd0;
      div_den       <= 32'd0;
      mul_start     <= 1'b0;
      mul_a         <= 16'sd0;
      mul_b         <= 48'sd0;
      arg_c_neg_q   <= 1'b0;
      arg_c_mag_q   <= 16'd0;
      dist_ready_q  <= 1'b0;
      w_res_q       <= 32'sd0;
      corr_q        <= 16'sd0;
      cent_q        <= 16'd0;
      pred_corr_q   <= 16'sd0;
      phi0_q        <= 16'sd0;
      phi_q         <= 16'sd0;
      rho_q         <= 8'd0;
      theta_q       <= 16'sd0;
      err_f_q       <= 48'sd0;
      err_t_q       <= 48'sd0;
      int_f_q       <= 48'sd0;
      int_t_q       <= 48'sd0;
      prop_f_q      <= 48'sd0;
      prop_t_q      <= 48'sd0;
      w_pred        <= 32'sd0;
      trk_frq       <= 48'sd0;
      trk_tim       <= 48'sd0;
      trk_cpe_valid <= 1'b0;
      trk_cpe       <= 16'sd0;
      trk_cpe_tag   <= {JT_W{1'b0}};
      trk_collapse  <= 1'b0;
      trk_col_valid <= 1'b0;
      col_count_q   <= 3'd0;
      cp_pend_q     <= 1'b0;
      cp_off_q      <= 8'sd0;
      cp_applied    <= 1'b0;
      drift_q       <= 16'sd0;
      cp_last_q     <= 8'sd0;
      live_gate_q   <= 1'b0;
      live_sidx_q   <= 32'd0;
      last_wstart_q <= 32'd0;
      pull_arm_q    <= 1'b0;
      pull_skip_q   <= 1'b0;
      pull_now_q    <= 1'b0;
      pull_lean_q   <= 2'd0;
      gi_fac_q      <= 17'd0;
      gif_pend_q    <= 1'b0;
      gif_step_q    <= 1'b0;
      gif_known_q   <= 1'b0;
      gif_frac_q    <= 16'sd0;
      gif_early_q   <= 1'b0;
      gif_done_q    <= 1'b0;
      rot_valid     <= 1'b0;
      rot_sidx      <= 32'd0;
      rot_step      <= 16'sd0;
      rot_log2      <= 4'd0;
      found_log2_q  <= 4'd0;
      found_len_q   <= 13'd0;
      fine_q        <= 1'b0;
      fine_done_q   <= 1'b0;
      tim_arm_q     <= 1'b0;
      tim_single_q  <= 2'd0;
      tim_gate_q    <= 1'b0;
      tim_sidx_q    <= 32'd0;
      tim_cnt_q     <= {(TIM_SH_MAX + 1) {1'b0}};
      tim_sum_q     <= {TIM_SUM_W{1'b0}};
    end else if (restart) begin
      state_q       <= S_IDLE;
      atan_start    <= 1'b0;
      div_start     <= 1'b0;
      mul_start     <= 1'b0;
      int_f_q       <= 48'sd0;
      int_t_q       <= 48'sd0;
      prop_f_q      <= 48'sd0;
      prop_t_q      <= 48'sd0;
      w_pred        <= 32'sd0;
      trk_frq       <= 48'sd0;
      trk_tim       <= 48'sd0;
      trk_cpe_valid <= 1'b0;
      trk_cpe       <= 16'sd0;
      trk_collapse  <= 1'b0;
      trk_col_valid <= 1'b0;
      col_count_q   <= 3'd0;
      cp_pend_q     <= 1'b0;
      cp_applied    <= 1'b0;
      live_gate_q   <= 1'b0;
      pull_arm_q    <= 1'b0;
      pull_skip_q   <= 1'b0;
      pull_now_q    <= 1'b0;
      gif_pend_q    <= 1'b0;
      gif_step_q    <= 1'b0;
      gif_known_q   <= 1'b0;
      gif_early_q   <= 1'b0;
      gif_done_q    <= 1'b0;
      rot_valid     <= 1'b0;
      fine_q        <= 1'b0;
      fine_done_q   <= 1'b0;
      tim_arm_q     <= 1'b0;
      tim_single_q  <= 2'd0;
      tim_gate_q    <= 1'b0;
      tim_cnt_q     <= {(TIM_SH_MAX + 1) {1'b0}};
      tim_sum_q     <= {TIM_SUM_W{1'b0}};
    end else begin
      atan_start    <= 1'b0;
      div_start     <= 1'b0;
      mul_start     <= 1'b0;
      trk_cpe_valid <= 1'b0;
      trk_col_valid <= 1'b0;
      cp_applied    <= 1'b0;
      rot_valid     <= 1'b0;

      // A zero CP result arms the pull-in for the pair that gave it. After an
      // integer correction the first pair may straddle the step, so it is
      // skipped.
      if (cp_valid) begin
        cp_last_q <= cp_off;
        if (cp_ok && cp_en && !freeze) pull_lean_q <= cp_lean;
        if (cp_ok && cp_int != 8'sd0 && cp_en && !freeze) begin
          cp_pend_q <= 1'b1;
          cp_off_q  <= cp_int;
        end else if (cp_ok && cp_en && !freeze && !gif_done_q) begin
          gif_pend_q  <= gif_valid;
          gif_step_q  <= gif_mode;
          pull_arm_q  <= !gif_mode;
          pull_skip_q <= 1'b0;
        end else if (cp_ok && cp_en && !freeze && fine_arm) begin
          pull_arm_q  <= 1'b1;
          pull_skip_q <= 1'b0;
          fine_q      <= 1'b1;
        end
      end

      // The fraction is removed as soon as the guard is found, before the
      // first window, so the CP check is left the integer only.
      if (gif_found_mode) begin
        gif_pend_q   <= 1'b1;
        gif_step_q   <= 1'b1;
        gif_early_q  <= 1'b1;
        found_log2_q <= gi_found_log2;
        found_len_q  <= gi_found_len;
      end

      case (state_q)
        S_IDLE: begin
          if (gif_pend_q) begin
            atan_x     <= gif_re;
            atan_y     <= gif_im;
            atan_start <= 1'b1;
            gif_pend_q <= 1'b0;
            state_q    <= S_GIF_ATAN;
          end else if (pend_q) begin
            state_q <= S_PREP;
          end else if (cp_pend_q) begin
            mul_a     <= {{8{cp_off_q[7]}}, cp_off_q};
            mul_b     <= spacing;
            mul_start <= 1'b1;
            cp_pend_q <= 1'b0;
            state_q   <= S_MUL_CP;
          end
        end

        // One cycle for the registered shift of the new sums. The mean slope
        // distance of the products in Q16 is divided out alongside the CORDIC.
        // A window probe reports its tag with the sum unchanged and touches
        // nothing else, so bol_chest sees a result for every data job.
        S_PREP: begin
          if (hold_probe) begin
            trk_cpe_valid <= 1'b1;
            trk_cpe_tag   <= hold_tag;
            state_q       <= S_IDLE;
          end else if (hold_ok) begin
            atan_x       <= hold_c_re;
            atan_y       <= hold_c_im;
            atan_start   <= 1'b1;
            div_num      <= {hold_dist, 16'd0};
            div_den      <= {8'd0, hold_weight};
            div_start    <= 1'b1;
            dist_ready_q <= 1'b0;
            state_q      <= S_ATAN_C;
          end else begin
            mul_a     <= {1'b0, (hold_ktot - 15'd1) >> 1};
            mul_b     <= {{16{hold_w_win[31]}}, hold_w_win};
            mul_start <= 1'b1;
            state_q   <= S_MUL_MOVE;
          end
        end

        // Without products the step is the window move alone. The bins turn
        // about the band centre, while bol_chest turns observations about
        // carrier 0, so the step carries -2 pi kc D / N for a move of D.
        S_MUL_MOVE: begin
          if (mul_done) begin
            phi_q   <= -mul_prod[31:16];
            state_q <= S_OUT;
          end
        end

        // slope: argument of the block-product sum over the mean distance
        S_ATAN_C: begin
          if (div_done) dist_ready_q <= 1'b1;
          if (atan_done) begin
            arg_c_neg_q <= atan_angle[15];
            arg_c_mag_q <= atan_angle[15] ? -atan_angle : atan_angle;
            state_q     <= S_DIV_DIST;
          end
        end
        S_DIV_DIST: begin
          if (div_done || dist_ready_q) begin
            div_num   <= (hold_weight == 24'd0) ? 48'd0 : {arg_c_mag_q, 32'd0};
            div_den   <= div_quot;
            div_start <= 1'b1;
            state_q   <= S_DIV_W;
          end
        end
        S_DIV_W: begin
          if (div_done) begin
            w_res_q <= arg_c_neg_q ? -$signed(
                {1'b0, div_quot[30:0]}
            ) : $signed(
                {1'b0, div_quot[30:0]}
            );
            div_num <= {21'd0, hold_ksum};
            div_den <= {21'd0, hold_ncp};
            div_start <= 1'b1;
            state_q <= S_DIV_CENT;
          end
        end

        // centroid of the CP carriers, residual slope times centroid
        S_DIV_CENT: begin
          if (div_done) begin
            cent_q    <= div_quot[15:0];
            mul_a     <= div_quot[15:0];
            mul_b     <= {{16{w_res_q[31]}}, w_res_q};
            mul_start <= 1'b1;
            state_q   <= S_MUL_CENT;
          end
        end
        S_MUL_CENT: begin
          if (mul_done) begin
            corr_q    <= mul_prod[31:16];
            mul_a     <= cent_q;
            mul_b     <= {{16{w_pred_rot[31]}}, w_pred_rot};
            mul_start <= 1'b1;
            state_q   <= S_MUL_PRED;
          end
        end

        // The CPE step is referred to the CP centroid for the drift, so the
        // slope noise is not multiplied by the distance to carrier 0. Window
        // moves stay referred to carrier 0, as the estimator expects.
        S_MUL_PRED: begin
          if (mul_done) begin
            pred_corr_q <= mul_prod[31:16];
            atan_x      <= hold_s_re;
            atan_y      <= hold_s_im;
            atan_start  <= 1'b1;
            state_q     <= S_ATAN_S;
          end
        end

        // common phase step, and the phase at carrier 0 for the FLL
        S_ATAN_S: begin
          if (atan_done) begin
            phi_q     <= atan_angle + pred_corr_q + (hold_pn_flip ? 16'sh8000 : 16'sd0);
            phi0_q    <= atan_angle - corr_q + (hold_pn_flip ? 16'sh8000 : 16'sd0);
            div_num   <= {8'd0, atan_mag, 8'd0} >> hold_rho_sh;
            div_den   <= hold_rho_den;
            div_start <= 1'b1;
            state_q   <= S_DIV_RHO;
          end
        end
        S_DIV_RHO: begin
          if (div_done) begin
            rho_q     <= (div_quot > 32'd255) ? 8'd255 : div_quot[7:0];
            mul_a     <= {1'b0, (hold_ktot - 15'd1) >> 1};
            mul_b     <= {{16{w_total[31]}}, w_total};
            mul_start <= 1'b1;
            state_q   <= S_MUL_KC;
          end
        end

        // phase step at the band centre drives the FLL
        S_MUL_KC: begin
          if (mul_done) begin
            theta_q    <= phi0_q + mul_prod[31:16];
            pull_now_q <= pull_take;
            if (pull_take) begin
              div_num   <= gi_num;
              div_den   <= gi_den;
              div_start <= 1'b1;
              state_q   <= S_DIV_GI;
            end else begin
              mul_a     <= phi0_q + mul_prod[31:16];
              mul_b     <= spacing;
              mul_start <= 1'b1;
              state_q   <= S_MUL_F;
            end
          end
        end

        // The pull-in takes the CPE step at the CP centroid, not the
        // band-centre phase, whose measured slope times the centroid offset
        // (232 carriers at 32K) is too noisy with a short CTL_CPDIST. The
        // step is scaled to N samples from N + N_G.
        S_DIV_GI: begin
          if (div_done) begin
            gi_fac_q  <= div_quot[16:0];
            mul_a     <= phi_q;
            mul_b     <= {16'd0, div_quot};
            mul_start <= 1'b1;
            state_q   <= S_MUL_GI;
          end
        end
        S_MUL_GI: begin
          if (mul_done) begin
            mul_a     <= pull_step;
            mul_b     <= spacing;
            mul_start <= 1'b1;
            state_q   <= S_MUL_F;
          end
        end
        S_MUL_F: begin
          if (mul_done) begin
            err_f_q   <= mul_prod[63:16];
            mul_a     <= sat16(w_meas >>> 4);
            mul_b     <= nom_step;
            mul_start <= 1'b1;
            drift_q   <= sat16(w_meas >>> 4);
            state_q   <= S_MUL_T;
          end
        end
        S_MUL_T: begin
          if (mul_done) begin
            err_t_q <= -$signed({{12{mul_prod[63]}}, mul_prod[63:28]});
            state_q <= S_UPDATE;
          end
        end

        S_UPDATE: begin
          if (pull_now_q) begin
            int_f_q    <= int_f_q + err_f_q;
            prop_f_q   <= 48'sd0;
            pull_arm_q  <= 1'b0;
            pull_now_q  <= 1'b0;
            fine_q      <= 1'b0;
            fine_done_q <= fine_done_q || fine_q;
          end else if (loop_on) begin
            int_f_q  <= int_f_q + (err_f_q >>> fll_ki);
            prop_f_q <= err_f_q >>> fll_kp;
            if (rate_live) prop_t_q <= err_t_q >>> sco_kp;
            // the step that this pair ends takes its error in full
            if (rate_live && !tim_last) int_t_q <= int_t_q + (err_t_q >>> sco_ki);
          end
          if (pull_arm_q && pull_skip_q && hold_next && hold_ok) pull_skip_q <= 1'b0;
          // The prediction keeps the drift range of the status word, about
          // 100 ppm, so a symbol without signal cannot throw it further. A
          // pair taken before a frequency step had the old offset and its
          // slope is not kept, because at 0.4 carriers the CP products of a
          // 32K pair saturate it.
          if (pull_now_q) w_pred <= 32'sd0;
          else if (hold_next && hold_ok && rate_live) w_pred <= {{12{drift_q[15]}}, drift_q, 4'd0};

          // sampling pull-in, armed by the frequency pull-in but not by a
          // refinement, which leaves the timing of the step unchanged
          if (pull_now_q && !fine_q) begin
            tim_arm_q    <= 1'b1;
            tim_single_q <= TIM_SINGLE;
            tim_gate_q   <= 1'b0;
            tim_cnt_q    <= {(TIM_SH_MAX + 1) {1'b0}};
            tim_sum_q    <= {TIM_SUM_W{1'b0}};
          end else if (tim_take) begin
            tim_cnt_q <= tim_cnt_q + 1'b1;
            tim_sum_q <= tim_sum_next;
          end
          if (tim_last) begin
            mul_a     <= {1'b0, gi_fac_q[15:1]};
            mul_b     <= tim_mean[47:0];
            mul_start <= 1'b1;
            state_q   <= S_MUL_TIM;
          end else begin
            state_q <= S_OUT;
          end
        end

        // The mean replaces the slow integral path. The slope prediction of
        // the old rate is dropped with it, because at 32K it would turn the
        // next pair by about 10 rad across the band. The steps from one pair
        // are followed by the full count on the residual. A pair whose first
        // window started before the new rate reached the ring straddles the
        // step and is passed over.
        S_MUL_TIM: begin
          if (mul_done) begin
            int_t_q      <= int_t_q + $signed(mul_prod[62:15]);
            prop_t_q     <= 48'sd0;
            w_pred       <= 32'sd0;
            tim_arm_q    <= (tim_single_q != 2'd0);
            tim_single_q <= tim_single_q - {1'b0, (tim_single_q != 2'd0)};
            tim_gate_q   <= 1'b1;
            tim_sidx_q   <= ring_widx;
            tim_cnt_q    <= {(TIM_SH_MAX + 1) {1'b0}};
            tim_sum_q    <= {TIM_SUM_W{1'b0}};
            state_q      <= S_OUT;
          end
        end

        S_OUT: begin
          trk_cpe_valid <= 1'b1;
          trk_cpe       <= trk_cpe + phi_q;
          trk_cpe_tag   <= hold_tag;
          last_wstart_q <= hold_tag[JT_WSTART_LSB+:SIDX_W];
          trk_frq       <= sat48({{16{int_f_q[47]}}, int_f_q} + {{16{prop_f_q[47]}}, prop_f_q});
          trk_tim       <= sat48({{16{int_t_q[47]}}, int_t_q} + {{16{prop_t_q[47]}}, prop_t_q});
          trk_col_valid <= hold_ok;
          if (hold_ok) begin
            if (rho_q < cp_col) begin
              if (col_count_q != COLLAPSE_N) col_count_q <= col_count_q + 3'd1;
              trk_collapse <= (col_count_q + 3'd1 >= COLLAPSE_N);
            end else begin
              col_count_q  <= 3'd0;
              trk_collapse <= 1'b0;
            end
          end
          state_q <= S_IDLE;
        end

        // integer offset found by the CP check
        S_MUL_CP: begin
          if (mul_done) begin
            int_f_q     <= int_f_q + mul_prod[47:0];
            w_pred      <= 32'sd0;
            cp_applied  <= 1'b1;
            live_gate_q <= 1'b1;
            live_sidx_q <= ring_widx + LIVE_MARGIN;
            pull_arm_q  <= (!gif_mode && !gif_done_q) || fine_arm;
            pull_skip_q <= 1'b1;
            fine_q      <= fine_arm;
            gif_pend_q  <= gif_valid && !gif_done_q;
            gif_step_q  <= gif_mode && !gif_done_q;
            state_q     <= S_CP_ADD;
          end
        end

        // Fractional step from the guard correlation at 16K and 32K, made
        // when the guard is found, or after the CP check where no beat had
        // been taken by then. It also arms the sampling pull-in, as the step
        // from a pair does. At the other sizes the angle only settles the
        // alias.
        S_GIF_ATAN: begin
          if (atan_done) begin
            gif_frac_q  <= atan_angle;
            gif_known_q <= 1'b1;
            div_num     <= gif_early_q ? found_gi_num : cur_gi_num;
            div_den     <= gif_early_q ? found_gi_den : cur_gi_den;
            div_start   <= gif_step_q;
            state_q     <= gif_step_q ? S_GIF_DIV : S_IDLE;
          end
        end
        S_GIF_DIV: begin
          if (div_done) begin
            gi_fac_q  <= div_quot[16:0];
            mul_a     <= gif_step;
            mul_b     <= gif_early_q ? gi_spacing : spacing;
            mul_start <= 1'b1;
            state_q   <= S_GIF_MUL;
          end
        end
        S_GIF_MUL: begin
          if (mul_done) begin
            int_f_q      <= int_f_q + mul_prod[62:15];
            prop_f_q     <= 48'sd0;
            w_pred       <= 32'sd0;
            pull_arm_q   <= 1'b0;
            pull_skip_q  <= 1'b0;
            tim_arm_q    <= 1'b1;
            tim_single_q <= TIM_SINGLE;
            tim_gate_q   <= 1'b0;
            tim_cnt_q    <= {(TIM_SH_MAX + 1) {1'b0}};
            tim_sum_q    <= {TIM_SUM_W{1'b0}};
            if (gif_early_q) begin
              gif_early_q <= 1'b0;
              gif_done_q  <= 1'b1;
              rot_valid   <= 1'b1;
              rot_sidx    <= ring_widx + LIVE_MARGIN;
              rot_step    <= {gif_step[14:0], 1'b0};
              rot_log2    <= found_log2_q;
            end
            state_q <= S_CP_ADD;
          end
        end
        S_CP_ADD: begin
          trk_frq <= sat48({{16{int_f_q[47]}}, int_f_q} + {{16{prop_f_q[47]}}, prop_f_q});
          state_q <= S_IDLE;
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  assign trk_stat = {cp_last_q, rho_q, theta_q, drift_q, phi_q};
  assign rot_wait = gif_early_q;

endmodule
