// ============================================================================
// bol_trk_cpe.v : CP products, slope and common-phase sums
// ============================================================================
module bol_trk_cpe #(
    parameter MAX_FFT_LOG2 = 15
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire        [ 7:0] cp_dist,
    input  wire               in_valid,
    input  wire               in_first,
    input  wire               in_last,
    input  wire signed [15:0] in_k,
    input  wire signed [15:0] in_re,
    input  wire signed [15:0] in_im,
    input  wire               in_cp,
    input  wire        [31:0] in_w_rot,
    input  wire               in_prev_ok,
    input  wire               in_keep,
    output reg                done,
    output reg                fin_prev_ok,
    output reg                fin_over,
    output reg         [10:0] fin_ncp,
    output reg         [26:0] fin_ksum,
    output reg signed  [39:0] fin_s_re,
    output reg signed  [39:0] fin_s_im,
    output reg signed  [55:0] fin_c_re,
    output reg signed  [55:0] fin_c_im,
    output reg         [31:0] fin_dist,
    output reg         [23:0] fin_weight,
    output reg         [39:0] fin_pden
);

  localparam CP_MAX = 1 << (MAX_FFT_LOG2 - 5);
  localparam CP_AW = MAX_FFT_LOG2 - 5;
  localparam ZQ_W = 22;
  localparam ZQ_SH = 10;
  localparam ROT_W = 25;
  localparam BLK_W = 18;
  localparam BLK_SH = 4;
  localparam POS_W = 8;
  localparam CNT_W = CP_AW + 1;
  localparam PSUM_W = CNT_W + POS_W;
  localparam WSUM_W = 2 * CNT_W;
  localparam DIST_W = WSUM_W + POS_W + 1;

  // ==========================================================================
  // c0: CP value memory, previous symbol in the other bank
  // ==========================================================================
  reg [CP_AW:0] idx_q;
  reg [CP_AW:0] prev_ncp_q;
  reg wr_bank_q;
  reg [31:0] w_rot_q;
  reg prev_ok_q;
  reg [31:0] ph_q;
  reg [26:0] ksum_q;
  reg over_q;

  wire [CP_AW:0] idx_cur = in_first ? {(CP_AW + 1) {1'b0}} : idx_q;
  // a kept symbol writes nothing and leaves both banks for the next pair
  wire wr_bank = (in_first && !in_keep) ? ~wr_bank_q : wr_bank_q;
  wire [31:0] w_rot = in_first ? in_w_rot : w_rot_q;
  wire prev_ok = in_first ? in_prev_ok : prev_ok_q;
  wire [31:0] ph_cur = (in_k <= 0) ? 32'd0 : ph_q + w_rot;
  wire [26:0] ksum_cur = in_first ? 27'd0 : ksum_q;
  wire over_cur = in_first ? 1'b0 : over_q;
  wire cp_take = in_valid && in_cp && !idx_cur[CP_AW];
  wire cp_read = cp_take && prev_ok && (idx_cur < prev_ncp_q);
  wire [CP_AW:0] idx_next = idx_cur + {{CP_AW{1'b0}}, cp_take};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx_q      <= {(CP_AW + 1) {1'b0}};
      prev_ncp_q <= {(CP_AW + 1) {1'b0}};
      wr_bank_q  <= 1'b0;
      w_rot_q    <= 32'd0;
      prev_ok_q  <= 1'b0;
      ph_q       <= 32'd0;
      ksum_q     <= 27'd0;
      over_q     <= 1'b0;
      fin_ncp    <= 11'd0;
      fin_ksum   <= 27'd0;
      fin_over   <= 1'b0;
    end else if (clear) begin
      idx_q      <= {(CP_AW + 1) {1'b0}};
      prev_ncp_q <= {(CP_AW + 1) {1'b0}};
    end else if (in_valid) begin
      idx_q     <= idx_next;
      wr_bank_q <= wr_bank;
      w_rot_q   <= w_rot;
      prev_ok_q <= prev_ok;
      ph_q      <= ph_cur;
      ksum_q    <= ksum_cur + (cp_take ? {11'd0, in_k} : 27'd0);
      over_q    <= over_cur || (in_cp && idx_cur[CP_AW]);
      if (in_last) begin
        if (!in_keep) prev_ncp_q <= idx_next;
        fin_ncp  <= {{(10 - CP_AW) {1'b0}}, idx_next};
        fin_ksum <= ksum_cur + (cp_take ? {11'd0, in_k} : 27'd0);
        fin_over <= over_cur || (in_cp && idx_cur[CP_AW]);
      end
    end
  end

  wire [31:0] bank_rdata[0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire is_wr = (wr_bank == bank);
      bol_ram_sp #(
          .DEPTH(CP_MAX),
          .WIDTH(32)
      ) u_cp (
          .clk  (clk),
          .ce   (is_wr ? cp_take : cp_read),
          .we   (is_wr),
          .addr (idx_cur[CP_AW-1:0]),
          .wdata({in_im, in_re}),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // ==========================================================================
  // c1: previous value, derotation phase
  // ==========================================================================
  reg v_c1, first_c1, last_c1, cp_c1, read_c1, rd_bank_c1;
  reg signed [15:0] k_c1, re_c1, im_c1;
  reg [12:0] ph_c1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_c1 <= 1'b0;
    else v_c1 <= in_valid && !clear;
  end

  always @(posedge clk) begin
    first_c1   <= in_first;
    last_c1    <= in_last;
    cp_c1      <= cp_take;
    read_c1    <= cp_read;
    rd_bank_c1 <= ~wr_bank;
    k_c1       <= in_k;
    re_c1      <= in_re;
    im_c1      <= in_im;
    ph_c1      <= ph_cur[31:19];
  end

  wire [31:0] prev_word = bank_rdata[rd_bank_c1];
  wire signed [15:0] pr_c1 = read_c1 ? prev_word[15:0] : 16'sd0;
  wire signed [15:0] pi_c1 = read_c1 ? prev_word[31:16] : 16'sd0;

  // derotation by -phase, phase rounded to 2 pi / 4096
  wire [11:0] ph_idx = ph_c1[12:1] + {11'd0, ph_c1[0]};
  wire [11:0] cos_idx = ph_idx + 12'd1024;
  wire [14:0] sin_mag, cos_mag;

  bol_sine u_sin (
      .sine_idx(ph_idx[10] ? 11'd1024 - {1'b0, ph_idx[9:0]} : {1'b0, ph_idx[9:0]}),
      .sine    (sin_mag)
  );

  bol_sine u_cos (
      .sine_idx(cos_idx[10] ? 11'd1024 - {1'b0, cos_idx[9:0]} : {1'b0, cos_idx[9:0]}),
      .sine    (cos_mag)
  );

  wire signed [15:0] sin_c1 = ph_idx[11] ? -$signed({1'b0, sin_mag}) : $signed({1'b0, sin_mag});
  wire signed [15:0] cos_c1 = cos_idx[11] ? -$signed({1'b0, cos_mag}) : $signed({1'b0, cos_mag});

  // ==========================================================================
  // c2: products with the previous symbol
  // ==========================================================================
  reg v_c2, first_c2, last_c2, cp_c2;
  reg signed [15:0] k_c2;
  reg signed [31:0] a_c2, b_c2, c_c2, d_c2;
  reg [30:0] e_c2, f_c2, g_c2, h_c2;
  reg signed [15:0] cos_c2, sin_c2;
  // squares of 16-bit values fit in 31 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [31:0] e_full = re_c1 * re_c1;
  wire signed [31:0] f_full = im_c1 * im_c1;
  wire signed [31:0] g_full = pr_c1 * pr_c1;
  wire signed [31:0] h_full = pi_c1 * pi_c1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_c2 <= 1'b0;
    else v_c2 <= v_c1 && !clear;
  end

  always @(posedge clk) begin
    first_c2 <= first_c1;
    last_c2  <= last_c1;
    cp_c2    <= cp_c1 && read_c1;
    k_c2     <= k_c1;
    a_c2     <= re_c1 * pr_c1;
    b_c2     <= im_c1 * pi_c1;
    c_c2     <= im_c1 * pr_c1;
    d_c2     <= re_c1 * pi_c1;
    e_c2     <= e_full[30:0];
    f_c2     <= f_full[30:0];
    g_c2     <= g_full[30:0];
    h_c2     <= h_full[30:0];
    cos_c2   <= cos_c1;
    sin_c2   <= sin_c1;
  end

  // ==========================================================================
  // c3, c4: Y conj(Yprev), scaled
  // ==========================================================================
  reg v_c3, first_c3, last_c3, cp_c3;
  reg signed [15:0] k_c3;
  reg signed [32:0] zr_c3, zi_c3;
  // the CP power is kept at 2^-11, half the scale of the products
  /* verilator lint_off UNUSEDSIGNAL */
  reg [32:0] pw_c3;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [15:0] cos_c3, sin_c3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_c3 <= 1'b0;
    else v_c3 <= v_c2 && !clear;
  end

  always @(posedge clk) begin
    first_c3 <= first_c2;
    last_c3  <= last_c2;
    cp_c3    <= cp_c2;
    k_c3     <= k_c2;
    zr_c3    <= a_c2 + b_c2;
    zi_c3    <= c_c2 - d_c2;
    pw_c3    <= {2'd0, e_c2} + {2'd0, f_c2} + {2'd0, g_c2} + {2'd0, h_c2};
    cos_c3   <= cos_c2;
    sin_c3   <= sin_c2;
  end

  function signed [ZQ_W-1:0] zq_of;
    input signed [32:0] value;
    reg signed [32:0] rounded;
    begin
      rounded = (value + 33'sd512) >>> ZQ_SH;
      if (rounded > $signed({12'd0, {(ZQ_W - 1) {1'b1}}})) zq_of = {1'b0, {(ZQ_W - 1) {1'b1}}};
      else if (rounded < -$signed({12'd0, {(ZQ_W - 1) {1'b1}}}))
        zq_of = {1'b1, {(ZQ_W - 2) {1'b0}}, 1'b1};
      else zq_of = rounded[ZQ_W-1:0];
    end
  endfunction

  reg v_c4, first_c4, last_c4, cp_c4;
  reg signed [15:0] k_c4;
  reg signed [ZQ_W-1:0] zr_c4, zi_c4;
  reg [21:0] pd_c4;
  reg signed [15:0] cos_c4, sin_c4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_c4 <= 1'b0;
    else v_c4 <= v_c3 && !clear;
  end

  always @(posedge clk) begin
    first_c4 <= first_c3;
    last_c4  <= last_c3;
    cp_c4    <= cp_c3;
    k_c4     <= k_c3;
    zr_c4    <= zq_of(zr_c3);
    zi_c4    <= zq_of(zi_c3);
    pd_c4    <= pw_c3[32:11];
    cos_c4   <= cos_c3;
    sin_c4   <= sin_c3;
  end

  // ==========================================================================
  // c5, c6: derotation
  // ==========================================================================
  reg v_c5, first_c5, last_c5, cp_c5;
  reg signed [15:0] k_c5;
  reg signed [ZQ_W+15:0] rc_c5, is_c5, ic_c5, rs_c5;
  reg [21:0] pd_c5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_c5 <= 1'b0;
    else v_c5 <= v_c4 && !clear;
  end

  always @(posedge clk) begin
    first_c5 <= first_c4;
    last_c5  <= last_c4;
    cp_c5    <= cp_c4;
    k_c5     <= k_c4;
    rc_c5    <= zr_c4 * cos_c4;
    is_c5    <= zi_c4 * sin_c4;
    ic_c5    <= zi_c4 * cos_c4;
    rs_c5    <= zr_c4 * sin_c4;
    pd_c5    <= pd_c4;
  end

  // rounded shift by the Q1.14 sine scale
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ZQ_W+16:0] rot_re_full = rc_c5 + is_c5 + 39'sd8192;
  wire signed [ZQ_W+16:0] rot_im_full = ic_c5 - rs_c5 + 39'sd8192;
  /* verilator lint_on UNUSEDSIGNAL */

  reg v_c6, first_c6, last_c6, cp_c6;
  reg signed [15:0] k_c6;
  reg signed [ROT_W-1:0] rot_re_c6, rot_im_c6;
  reg [21:0] pd_c6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_c6 <= 1'b0;
    else v_c6 <= v_c5 && !clear;
  end

  always @(posedge clk) begin
    first_c6  <= first_c5;
    last_c6   <= last_c5;
    cp_c6     <= cp_c5;
    k_c6      <= k_c5;
    rot_re_c6 <= rot_re_full[14+:ROT_W];
    rot_im_c6 <= rot_im_full[14+:ROT_W];
    pd_c6     <= pd_c5;
  end

  // ==========================================================================
  // c7: common-phase sum and block sums
  // ==========================================================================
  function signed [BLK_W-1:0] blk_of;
    input signed [39:0] value;
    reg signed [39:0] shifted;
    begin
      shifted = value >>> BLK_SH;
      if (shifted > $signed({23'd0, {(BLK_W - 1) {1'b1}}})) blk_of = {1'b0, {(BLK_W - 1) {1'b1}}};
      else if (shifted < -$signed({23'd0, {(BLK_W - 1) {1'b1}}}))
        blk_of = {1'b1, {(BLK_W - 2) {1'b0}}, 1'b1};
      else blk_of = shifted[BLK_W-1:0];
    end
  endfunction

  reg signed [39:0] s_re_q, s_im_q;
  reg signed [39:0] blk_re_q, blk_im_q;
  reg signed [BLK_W-1:0] prev_re_q, prev_im_q;
  reg [39:0] pden_q;
  reg [ 7:0] blk_pos_q;
  reg [CNT_W-1:0] blk_cnt_q, prev_cnt_q;
  reg [PSUM_W-1:0] blk_psum_q, prev_psum_q;

  wire signed [ROT_W-1:0] con_re = cp_c6 ? rot_re_c6 : {ROT_W{1'b0}};
  wire signed [ROT_W-1:0] con_im = cp_c6 ? rot_im_c6 : {ROT_W{1'b0}};
  wire signed [39:0] con_re_ext = {{(40 - ROT_W) {con_re[ROT_W-1]}}, con_re};
  wire signed [39:0] con_im_ext = {{(40 - ROT_W) {con_im[ROT_W-1]}}, con_im};
  wire [7:0] blk_last = (cp_dist <= 8'd1) ? 8'd0 : cp_dist - 8'd1;
  wire [7:0] blk_pos = (k_c6 <= 0) ? 8'd0 : (blk_pos_q == blk_last) ? 8'd0 : blk_pos_q + 8'd1;
  wire boundary = (k_c6 > 0) && (blk_pos == 8'd0);
  wire signed [39:0] s_re_base = first_c6 ? 40'sd0 : s_re_q;
  wire signed [39:0] s_im_base = first_c6 ? 40'sd0 : s_im_q;
  wire signed [39:0] s_re_next = s_re_base + con_re_ext;
  wire signed [39:0] s_im_next = s_im_base + con_im_ext;
  wire [39:0] pden_next = (first_c6 ? 40'd0 : pden_q) + (cp_c6 ? {18'd0, pd_c6} : 40'd0);
  wire signed [39:0] blk_re_base = (first_c6 || boundary) ? 40'sd0 : blk_re_q;
  wire signed [39:0] blk_im_base = (first_c6 || boundary) ? 40'sd0 : blk_im_q;
  wire signed [BLK_W-1:0] prev_re_next = first_c6 ? {BLK_W{1'b0}} : boundary ? blk_of(
      blk_re_q
  ) : prev_re_q;
  wire signed [BLK_W-1:0] prev_im_next = first_c6 ? {BLK_W{1'b0}} : boundary ? blk_of(
      blk_im_q
  ) : prev_im_q;

  // product count and position sum of the block, and of the block before
  wire [CNT_W-1:0] blk_cnt_base = (first_c6 || boundary) ? {CNT_W{1'b0}} : blk_cnt_q;
  wire [PSUM_W-1:0] blk_psum_base = (first_c6 || boundary) ? {PSUM_W{1'b0}} : blk_psum_q;
  wire [CNT_W-1:0] prev_cnt_next = first_c6 ? {CNT_W{1'b0}} : boundary ? blk_cnt_q : prev_cnt_q;
  wire [PSUM_W-1:0] prev_psum_next = first_c6 ? {PSUM_W{1'b0}} : boundary ? blk_psum_q : prev_psum_q;
  wire [POS_W:0] blk_len = (cp_dist <= 8'd1) ? 9'd1 : {1'b0, cp_dist};

  reg v_c7, first_c7, last_c7, cp_c7;
  reg signed [ROT_W-1:0] con_re_c7, con_im_c7;
  reg signed [BLK_W-1:0] prev_re_c7, prev_im_c7;
  reg [CNT_W-1:0] prev_cnt_c7;
  reg [PSUM_W-1:0] prev_psum_c7;
  reg [POS_W:0] lead_c7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_c7        <= 1'b0;
      s_re_q      <= 40'sd0;
      s_im_q      <= 40'sd0;
      blk_re_q    <= 40'sd0;
      blk_im_q    <= 40'sd0;
      prev_re_q   <= {BLK_W{1'b0}};
      prev_im_q   <= {BLK_W{1'b0}};
      pden_q      <= 40'd0;
      blk_pos_q   <= 8'd0;
      blk_cnt_q   <= {CNT_W{1'b0}};
      blk_psum_q  <= {PSUM_W{1'b0}};
      prev_cnt_q  <= {CNT_W{1'b0}};
      prev_psum_q <= {PSUM_W{1'b0}};
      fin_s_re    <= 40'sd0;
      fin_s_im    <= 40'sd0;
      fin_pden    <= 40'd0;
    end else begin
      v_c7 <= v_c6 && !clear;
      if (v_c6) begin
        s_re_q      <= s_re_next;
        s_im_q      <= s_im_next;
        blk_re_q    <= blk_re_base + con_re_ext;
        blk_im_q    <= blk_im_base + con_im_ext;
        prev_re_q   <= prev_re_next;
        prev_im_q   <= prev_im_next;
        pden_q      <= pden_next;
        blk_pos_q   <= blk_pos;
        blk_cnt_q   <= blk_cnt_base + {{(CNT_W - 1) {1'b0}}, cp_c6};
        blk_psum_q  <= blk_psum_base + (cp_c6 ? {{CNT_W{1'b0}}, blk_pos} : {PSUM_W{1'b0}});
        prev_cnt_q  <= prev_cnt_next;
        prev_psum_q <= prev_psum_next;
        if (last_c6) begin
          fin_s_re <= s_re_next;
          fin_s_im <= s_im_next;
          fin_pden <= pden_next;
        end
      end
    end
  end

  always @(posedge clk) begin
    first_c7     <= first_c6;
    last_c7      <= last_c6;
    cp_c7        <= cp_c6;
    con_re_c7    <= con_re;
    con_im_c7    <= con_im;
    prev_re_c7   <= prev_re_next;
    prev_im_c7   <= prev_im_next;
    prev_cnt_c7  <= prev_cnt_next;
    prev_psum_c7 <= prev_psum_next;
    lead_c7      <= {1'b0, blk_pos} + blk_len;
  end

  // ==========================================================================
  // c8, c9: slope sum, each CP against the previous block
  // ==========================================================================
  reg v_c8, first_c8, last_c8;
  reg signed [ROT_W+BLK_W-1:0] pp_c8, qq_c8, qp_c8, pq_c8;
  reg [CNT_W+POS_W:0] lead_sum_c8;
  reg [PSUM_W-1:0] lag_sum_c8;
  reg [CNT_W-1:0] weight_c8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_c8 <= 1'b0;
    else v_c8 <= v_c7 && !clear;
  end

  always @(posedge clk) begin
    first_c8    <= first_c7;
    last_c8     <= last_c7;
    pp_c8       <= con_re_c7 * prev_re_c7;
    qq_c8       <= con_im_c7 * prev_im_c7;
    qp_c8       <= con_im_c7 * prev_re_c7;
    pq_c8       <= con_re_c7 * prev_im_c7;
    lead_sum_c8 <= cp_c7 ? prev_cnt_c7 * lead_c7 : {(CNT_W + POS_W + 1) {1'b0}};
    lag_sum_c8  <= cp_c7 ? prev_psum_c7 : {PSUM_W{1'b0}};
    weight_c8   <= cp_c7 ? prev_cnt_c7 : {CNT_W{1'b0}};
  end

  // Each product is weighted in C by the sum of the block before it, so the
  // slope arg(C) spans the mean distance from a product to the CP centroid of
  // the block before, weighted by that block's count. A partial last block
  // or an uneven list leaves this mean off CTL_CPDIST (243 carriers on the
  // P2 pilots at 1K), so it is summed here and the slope divided by it.
  reg [DIST_W-1:0] dist_q;
  reg [WSUM_W-1:0] weight_sum_q;
  wire [DIST_W-1:0] dist_next = (first_c8 ? {DIST_W{1'b0}} : dist_q)
                              + {{(DIST_W - CNT_W - POS_W - 1) {1'b0}}, lead_sum_c8}
                              - {{(DIST_W - PSUM_W) {1'b0}}, lag_sum_c8};
  wire [WSUM_W-1:0] weight_sum_next = (first_c8 ? {WSUM_W{1'b0}} : weight_sum_q)
                                    + {{(WSUM_W - CNT_W) {1'b0}}, weight_c8};

  reg signed [55:0] c_re_q, c_im_q;
  localparam PROD_W = ROT_W + BLK_W;
  wire signed [55:0] pp_ext = {{(56 - PROD_W) {pp_c8[PROD_W-1]}}, pp_c8};
  wire signed [55:0] qq_ext = {{(56 - PROD_W) {qq_c8[PROD_W-1]}}, qq_c8};
  wire signed [55:0] qp_ext = {{(56 - PROD_W) {qp_c8[PROD_W-1]}}, qp_c8};
  wire signed [55:0] pq_ext = {{(56 - PROD_W) {pq_c8[PROD_W-1]}}, pq_c8};
  wire signed [55:0] c_re_next = (first_c8 ? 56'sd0 : c_re_q) + pp_ext + qq_ext;
  wire signed [55:0] c_im_next = (first_c8 ? 56'sd0 : c_im_q) + qp_ext - pq_ext;
  reg prev_ok_fin_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_re_q        <= 56'sd0;
      c_im_q        <= 56'sd0;
      fin_c_re      <= 56'sd0;
      fin_c_im      <= 56'sd0;
      done          <= 1'b0;
      fin_prev_ok   <= 1'b0;
      prev_ok_fin_q <= 1'b0;
      dist_q        <= {DIST_W{1'b0}};
      weight_sum_q  <= {WSUM_W{1'b0}};
      fin_dist      <= 32'd0;
      fin_weight    <= 24'd0;
    end else begin
      done <= v_c8 && last_c8 && !clear;
      if (in_valid && in_last) prev_ok_fin_q <= prev_ok;
      if (v_c8) begin
        c_re_q       <= c_re_next;
        c_im_q       <= c_im_next;
        dist_q       <= dist_next;
        weight_sum_q <= weight_sum_next;
        if (last_c8) begin
          fin_c_re    <= c_re_next;
          fin_c_im    <= c_im_next;
          fin_dist    <= {{(32 - DIST_W) {1'b0}}, dist_next};
          fin_weight  <= {{(24 - WSUM_W) {1'b0}}, weight_sum_next};
          fin_prev_ok <= prev_ok_fin_q;
        end
      end
    end
  end

endmodule
