// ============================================================================
// bol_eq.v : equalizer, noise variance, CSI and MER
// ============================================================================
module bol_eq #(
    parameter MAX_FFT_LOG2 = 15
) (
    input wire          clk,
    input wire          rst_n,
    // only CTL_NVSH and CTL_MERN are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [1023:0] ctl_vec,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ 767:0] cfg_banks,
    input wire          ctl_restart,

    input  wire        tbl_req,
    input  wire        tbl_we,
    input  wire [ 3:0] tbl_id,
    input  wire [14:0] tbl_addr,
    input  wire [31:0] tbl_wdata,
    output wire        tbl_ack,
    output wire [31:0] tbl_rdata,
    input  wire        chest_wiener_wr,

    input  wire                ce_valid,
    output wire                ce_ready,
    input  wire signed [ 15:0] ce_cell_re,
    input  wire signed [ 15:0] ce_cell_im,
    input  wire signed [ 15:0] ce_h_re,
    input  wire signed [ 15:0] ce_h_im,
    input  wire signed [ 15:0] ce_h2_re,
    input  wire signed [ 15:0] ce_h2_im,
    input  wire signed [  5:0] ce_exp_cell,
    input  wire signed [  5:0] ce_exp_h,
    input  wire        [  2:0] ce_cls,
    input  wire signed [ 15:0] ce_ref,
    input  wire signed [ 15:0] ce_k,
    input  wire                ce_first,
    input  wire                ce_last,
    input  wire        [183:0] ce_tag,

    output wire                eq_valid,
    input  wire                eq_ready,
    output wire signed [ 15:0] eq_re,
    output wire signed [ 15:0] eq_im,
    output wire        [ 15:0] eq_csi,
    output wire        [  2:0] eq_cls,
    output wire signed [ 15:0] eq_k,
    output wire                eq_first,
    output wire                eq_last,
    output wire        [183:0] eq_tag,
    output wire        [ 63:0] eq_stat
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam P_W = 32;
  localparam Z_W = 34;
  localparam ZS_W = 21;
  localparam RES_W = 20;
  localparam FIFO_DEPTH = 8;
  localparam FIFO_AW = 3;
  localparam CNT_W = FIFO_AW + 1;
  localparam PAR_CNT_W = 5;
  localparam ACCEPT_GAP = 2'd2;
  localparam OUT_STAGE = 18;
  localparam [1:0] SIGN_PLUS = 2'd1;
  localparam [1:0] SIGN_MINUS = 2'd2;

  // beat fields carried down the pipeline
  localparam IF_K = 0;
  localparam IF_CLS = IF_K + K_W;
  localparam IF_FIRST = IF_CLS + CLS_W;
  localparam IF_LAST = IF_FIRST + 1;
  localparam IF_PAR = IF_LAST + 1;
  localparam IF_EC = IF_PAR + 1;
  localparam IF_EH = IF_EC + EXP_W;
  localparam IF_REF = IF_EH + EXP_W;
  localparam IF_CONST = IF_REF + FFT_W;
  localparam IF_COUNT = IF_CONST + CFG_CONST_W;
  localparam INFO_W = IF_COUNT + 1;

  // the MER table is read only, and only the noise factors of Wiener writes
  // are taken
  wire unused_ok = &{1'b0, tbl_wdata[15:0]};

  // ==========================================================================
  // Input acceptance
  // ==========================================================================
  reg [PAR_CNT_W-1:0] par_count_q[0:1];
  reg par_q;
  reg [JT_W-1:0] tag_q[0:1];

  wire fifo_pop;
  wire head_par;
  wire pair_ready;
  wire par_next = ce_first ? ~par_q : par_q;
  wire par_free = !ce_first || (par_count_q[~par_q] == {PAR_CNT_W{1'b0}});
  assign ce_ready = pair_ready && par_free;
  wire accept = ce_valid && ce_ready;

  // symbol fields from the tag and the configuration bank
  // only CFG_CONST, CFG_MISO, CFG_WBANK, CFG_DX, CFG_P2DX, CFG_KTOT and CFG_LDATA are
  // read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CFG_W-1:0] cfg_sym = ce_tag[JT_BANK_LSB] ? cfg_banks[CFG_W+:CFG_W] : cfg_banks[0+:CFG_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [STYPE_W-1:0] stype = ce_tag[JT_STYPE_LSB+:STYPE_W];
  wire miso_pair = cfg_sym[CFG_MISO_LSB] && (ce_cls == CLS_DATA);

  // P2 symbols use the Wiener bank above CFG_WBANK. Frame-closing symbols and
  // the data symbols of the acquisition configuration (CFG_LDATA zero), whose
  // pilot pattern is not yet known, leave the noise estimate alone.
  wire sym_p2 = (stype == STYPE_P2);
  wire sym_known = (cfg_sym[CFG_LDATA_LSB+:CFG_LDATA_W] != {CFG_LDATA_W{1'b0}});
  wire sym_update = sym_p2 || (((stype == STYPE_DATA) || (stype == STYPE_TDATA)) && sym_known);

  // Symbols of the acquisition configuration are never delivered by bol_cell,
  // and their cells are not yet synchronized, so they stay out of the MER
  // table and do not advance its period.
  wire mer_count = ((stype == STYPE_DATA) || (stype == STYPE_FC) || (stype == STYPE_TDATA))
                 && sym_known;
  wire [CFG_WBANK_W-1:0] sym_wbank = cfg_sym[CFG_WBANK_LSB+:CFG_WBANK_W] + {{(CFG_WBANK_W - 1) {1'b0}}, sym_p2};

  // Continual pilots within three columns of the band edges are left out of
  // the noise estimate, because the interpolator repeats the edge columns there.
  wire [CFG_DX_W-1:0] sym_spacing = sym_p2
      ? {{(CFG_DX_W - CFG_P2DX_W) {1'b0}}, cfg_sym[CFG_P2DX_LSB+:CFG_P2DX_W]}
      : cfg_sym[CFG_DX_LSB+:CFG_DX_W];
  wire [K_W-1:0] spacing_wide = {{(K_W - CFG_DX_W) {1'b0}}, sym_spacing};
  wire [K_W-1:0] sym_edge_low = spacing_wide + (spacing_wide << 1);
  wire [K_W-1:0] sym_edge_high = {{(K_W - CFG_KTOT_W) {1'b0}}, cfg_sym[CFG_KTOT_LSB+:CFG_KTOT_W]}
                               - {{(K_W - 1) {1'b0}}, 1'b1} - (spacing_wide << 2);

  always @(posedge clk) begin
    if (accept && ce_first) tag_q[par_next] <= ce_tag;
  end

  // ==========================================================================
  // Input queue and Alamouti pairs
  // ==========================================================================
  wire pair_valid;
  wire inject;
  wire [INFO_W-1:0] pair_info;
  wire [31:0] pair_y, pair_h, pair_yp, pair_h2p;
  wire [1:0] pair_sign;

  bol_eq_pair #(
      .INFO_W(INFO_W)
  ) u_pair (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ce_valid && par_free),
      .in_ready(pair_ready),
      .in_info({
        mer_count,
        cfg_sym[CFG_CONST_LSB+:CFG_CONST_W],
        ce_ref,
        ce_exp_h,
        ce_exp_cell,
        par_next,
        ce_last,
        ce_first,
        ce_cls,
        ce_k
      }),
      .in_first(ce_first),
      .in_last(ce_last),
      .in_pair(miso_pair),
      .in_y({ce_cell_im, ce_cell_re}),
      .in_h({ce_h_im, ce_h_re}),
      .in_h2({ce_h2_im, ce_h2_re}),
      .out_valid(pair_valid),
      .out_take(inject),
      .out_info(pair_info),
      .out_y(pair_y),
      .out_h(pair_h),
      .out_yp(pair_yp),
      .out_h2p(pair_h2p),
      .out_sign(pair_sign)
  );

  // ==========================================================================
  // Injection into the pipeline
  // ==========================================================================
  // One beat at most every three cycles, so the MER read-modify-write keeps
  // a free RAM cycle for the table bus and the noise update has two cycles.
  reg [1:0] gap_q;
  reg [CNT_W-1:0] occupancy_q;
  assign inject = pair_valid && (gap_q == 2'd0) && (occupancy_q < FIFO_DEPTH);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q          <= 2'd0;
      occupancy_q    <= {CNT_W{1'b0}};
      par_count_q[0] <= {PAR_CNT_W{1'b0}};
      par_count_q[1] <= {PAR_CNT_W{1'b0}};
      par_q          <= 1'b0;
    end else begin
      gap_q <= inject ? ACCEPT_GAP : (gap_q != 2'd0) ? gap_q - 2'd1 : 2'd0;
      occupancy_q <= occupancy_q + {{(CNT_W - 1) {1'b0}}, inject}
                   - {{(CNT_W - 1) {1'b0}}, fifo_pop};
      if (accept) par_q <= par_next;
      par_count_q[0] <= par_count_q[0] + {{(PAR_CNT_W - 1) {1'b0}}, accept && !par_next}
                      - {{(PAR_CNT_W - 1) {1'b0}}, fifo_pop && !head_par};
      par_count_q[1] <= par_count_q[1] + {{(PAR_CNT_W - 1) {1'b0}}, accept && par_next}
                      - {{(PAR_CNT_W - 1) {1'b0}}, fifo_pop && head_par};
    end
  end

  // ==========================================================================
  // s0: input register
  // ==========================================================================
  reg [OUT_STAGE:0] v_q;
  reg [ INFO_W-1:0] info_q[0:OUT_STAGE];
  reg signed [FFT_W-1:0] y_re_s0, y_im_s0, h_re_s0, h_im_s0;
  reg signed [FFT_W-1:0] yp_re_s0, yp_im_s0, h2_re_s0, h2_im_s0;
  reg [1:0] sign_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_q <= {(OUT_STAGE + 1) {1'b0}};
    else v_q <= {v_q[OUT_STAGE-1:0], inject};
  end

  always @(posedge clk) begin
    if (inject) begin
      y_re_s0  <= pair_y[15:0];
      y_im_s0  <= pair_y[31:16];
      h_re_s0  <= pair_h[15:0];
      h_im_s0  <= pair_h[31:16];
      yp_re_s0 <= pair_yp[15:0];
      yp_im_s0 <= pair_yp[31:16];
      h2_re_s0 <= pair_h2p[15:0];
      h2_im_s0 <= pair_h2p[31:16];
      sign_s0  <= pair_sign;
    end
    info_q[0] <= pair_info;
  end

  genvar stage;
  generate
    for (stage = 1; stage <= OUT_STAGE; stage = stage + 1) begin : g_info
      always @(posedge clk) info_q[stage] <= info_q[stage-1];
    end
  endgenerate

  // ==========================================================================
  // s1: products
  // ==========================================================================
  wire signed [FFT_W-1:0] ref_s0 = info_q[0][IF_REF+:FFT_W];
  reg signed [2*FFT_W-1:0] hr2_s1, hi2_s1, a_s1, b_s1, c_s1, d_s1, hrr_s1, hir_s1;
  reg signed [2*FFT_W-1:0] gr2_s1, gi2_s1, e1_s1, e2_s1, f1_s1, f2_s1;
  reg [1:0] sign_s1;
  reg signed [FFT_W-1:0] y_re_s1, y_im_s1;

  always @(posedge clk) begin
    hr2_s1  <= h_re_s0 * h_re_s0;
    hi2_s1  <= h_im_s0 * h_im_s0;
    a_s1    <= y_re_s0 * h_re_s0;
    b_s1    <= y_im_s0 * h_im_s0;
    c_s1    <= y_im_s0 * h_re_s0;
    d_s1    <= y_re_s0 * h_im_s0;
    hrr_s1  <= h_re_s0 * ref_s0;
    gr2_s1  <= h2_re_s0 * h2_re_s0;
    gi2_s1  <= h2_im_s0 * h2_im_s0;
    e1_s1   <= h2_re_s0 * yp_re_s0;
    e2_s1   <= h2_im_s0 * yp_im_s0;
    f1_s1   <= h2_im_s0 * yp_re_s0;
    f2_s1   <= h2_re_s0 * yp_im_s0;
    sign_s1 <= sign_s0;
    hir_s1  <= h_im_s0 * ref_s0;
    y_re_s1 <= y_re_s0;
    y_im_s1 <= y_im_s0;
  end

  // ==========================================================================
  // s2: |H|^2, Y conj(H), H ref
  // ==========================================================================
  wire signed [EXP_W-1:0] ec_s1 = info_q[1][IF_EC+:EXP_W];
  wire signed [EXP_W-1:0] eh_s1 = info_q[1][IF_EH+:EXP_W];
  reg [P_W-1:0] p_s2;
  reg signed [Z_W-1:0] zr_s2, zi_s2;
  reg signed [2*FFT_W-1:0] hq_re_s2, hq_im_s2;
  reg signed [7:0] nsh_s2;
  reg signed [FFT_W-1:0] y_re_s2, y_im_s2;

  // |H|^2 + |H2'|^2 reaches 2^32 only with four full-scale parts
  wire [P_W+1:0] p_sum = {2'd0, hr2_s1[P_W-1:0]} + {2'd0, hi2_s1[P_W-1:0]}
                       + {2'd0, gr2_s1[P_W-1:0]} + {2'd0, gi2_s1[P_W-1:0]};
  wire signed [Z_W-1:0] z_re_siso = {{2{a_s1[2*FFT_W-1]}}, a_s1} + {{2{b_s1[2*FFT_W-1]}}, b_s1};
  wire signed [Z_W-1:0] z_im_siso = {{2{c_s1[2*FFT_W-1]}}, c_s1} - {{2{d_s1[2*FFT_W-1]}}, d_s1};
  wire signed [Z_W-1:0] z_re_pair = {{2{e1_s1[2*FFT_W-1]}}, e1_s1} + {{2{e2_s1[2*FFT_W-1]}}, e2_s1};
  wire signed [Z_W-1:0] z_im_pair = {{2{f1_s1[2*FFT_W-1]}}, f1_s1} - {{2{f2_s1[2*FFT_W-1]}}, f2_s1};

  always @(posedge clk) begin
    p_s2 <= (|p_sum[P_W+1:P_W]) ? {P_W{1'b1}} : p_sum[P_W-1:0];
    // Alamouti: A adds H2' conj(Y'), B subtracts it
    case (sign_s1)
      SIGN_PLUS: begin
        zr_s2 <= z_re_siso + z_re_pair;
        zi_s2 <= z_im_siso + z_im_pair;
      end
      SIGN_MINUS: begin
        zr_s2 <= z_re_siso - z_re_pair;
        zi_s2 <= z_im_siso - z_im_pair;
      end
      default: begin
        zr_s2 <= z_re_siso;
        zi_s2 <= z_im_siso;
      end
    endcase
    hq_re_s2 <= hrr_s1;
    hq_im_s2 <= hir_s1;
    nsh_s2   <= 8'sd14 + {{2{ec_s1[EXP_W-1]}}, ec_s1} - {{2{eh_s1[EXP_W-1]}}, eh_s1};
    y_re_s2  <= y_re_s1;
    y_im_s2  <= y_im_s1;
  end

  // ==========================================================================
  // s3: H ref in cell units
  // ==========================================================================
  function signed [RES_W-1:0] align;
    input signed [2*FFT_W-1:0] value;
    input signed [7:0] shift;
    reg signed [55:0] wide;
    reg [5:0] amount;
    reg [5:0] negated;
    begin
      negated = 6'd0 - shift[5:0];
      if (shift >= 0) begin
        amount = (shift > 8'sd40) ? 6'd40 : shift[5:0];
        wide = ($signed({{24{value[2*FFT_W-1]}}, value}) + ((56'sd1 <<< amount) >>> 1)) >>> amount;
      end else begin
        amount = (shift < -8'sd16) ? 6'd16 : negated;
        wide   = $signed({{24{value[2*FFT_W-1]}}, value}) <<< amount;
      end
      if (wide > $signed({{(56 - RES_W + 1) {1'b0}}, {(RES_W - 1) {1'b1}}}))
        align = {1'b0, {(RES_W - 1) {1'b1}}};
      else if (wide < -$signed({{(56 - RES_W + 1) {1'b0}}, {(RES_W - 1) {1'b1}}}))
        align = {1'b1, {(RES_W - 2) {1'b0}}, 1'b1};
      else align = wide[RES_W-1:0];
    end
  endfunction

  reg signed [RES_W-1:0] hq_re_s3, hq_im_s3;
  reg signed [FFT_W-1:0] y_re_s3, y_im_s3;

  always @(posedge clk) begin
    hq_re_s3 <= align(hq_re_s2, nsh_s2);
    hq_im_s3 <= align(hq_im_s2, nsh_s2);
    y_re_s3  <= y_re_s2;
    y_im_s3  <= y_im_s2;
  end

  // ==========================================================================
  // Reciprocal of |H|^2
  // ==========================================================================
  wire p_zero_s9;
  wire [4:0] p_msb_s9;
  wire [17:0] p_mant_s9;
  wire [17:0] p_recip_s9;

  bol_eq_recip #(
      .IN_W(P_W)
  ) u_recip_h (
      .clk  (clk),
      .x    (p_s2),
      .zero (p_zero_s9),
      .msb  (p_msb_s9),
      .mant (p_mant_s9),
      .recip(p_recip_s9)
  );

  // ==========================================================================
  // s3 to s9: Y conj(H) delay
  // ==========================================================================
  reg signed [Z_W-1:0] zr_q[3:9];
  reg signed [Z_W-1:0] zi_q[3:9];

  always @(posedge clk) begin
    zr_q[3] <= zr_s2;
    zi_q[3] <= zi_s2;
  end

  generate
    for (stage = 4; stage <= 9; stage = stage + 1) begin : g_zdelay
      always @(posedge clk) begin
        zr_q[stage] <= zr_q[stage-1];
        zi_q[stage] <= zi_q[stage-1];
      end
    end
  endgenerate

  // ==========================================================================
  // s10: Y conj(H) scaled to the reciprocal
  // ==========================================================================
  wire signed [EXP_W-1:0] ec_s9 = info_q[9][IF_EC+:EXP_W];
  wire signed [EXP_W-1:0] eh_s9 = info_q[9][IF_EH+:EXP_W];
  wire [4:0] zshift = (p_msb_s9 > 5'd15) ? p_msb_s9 - 5'd15 : 5'd0;
  wire [4:0] msb_lim = (p_msb_s9 > 5'd15) ? 5'd15 : p_msb_s9;

  function signed [ZS_W-1:0] zscale;
    input signed [Z_W-1:0] value;
    input [4:0] shift;
    reg signed [Z_W:0] wide;
    reg signed [Z_W:0] half;
    begin
      half = $signed({{Z_W{1'b0}}, 1'b1} << shift) >>> 1;
      wide = ($signed({value[Z_W-1], value}) + half) >>> shift;
      if (wide > $signed({{(Z_W - ZS_W + 2) {1'b0}}, {(ZS_W - 1) {1'b1}}}))
        zscale = {1'b0, {(ZS_W - 1) {1'b1}}};
      else if (wide < -$signed({{(Z_W - ZS_W + 2) {1'b0}}, {(ZS_W - 1) {1'b1}}}))
        zscale = {1'b1, {(ZS_W - 2) {1'b0}}, 1'b1};
      else zscale = wide[ZS_W-1:0];
    end
  endfunction

  reg signed [ZS_W-1:0] zs_re_s10, zs_im_s10;
  reg [17:0] recip_s10;
  reg signed [7:0] xshift_s10;
  reg p_zero_q[10:15];
  reg [4:0] p_msb_q[10:14];
  reg [17:0] p_mant_q[10:14];

  always @(posedge clk) begin
    zs_re_s10 <= zscale(zr_q[9], zshift);
    zs_im_s10 <= zscale(zi_q[9], zshift);
    recip_s10 <= p_recip_s9;
    xshift_s10 <= 8'sd5 + $signed(
        {3'd0, msb_lim}
    ) + {{2{eh_s9[EXP_W-1]}}, eh_s9} - {{2{ec_s9[EXP_W-1]}}, ec_s9};
    p_zero_q[10] <= p_zero_s9;
    p_msb_q[10] <= p_msb_s9;
    p_mant_q[10] <= p_mant_s9;
  end

  generate
    for (stage = 11; stage <= 14; stage = stage + 1) begin : g_pdelay
      always @(posedge clk) begin
        p_zero_q[stage] <= p_zero_q[stage-1];
        p_msb_q[stage]  <= p_msb_q[stage-1];
        p_mant_q[stage] <= p_mant_q[stage-1];
      end
    end
  endgenerate

  always @(posedge clk) p_zero_q[15] <= p_zero_q[14];

  // ==========================================================================
  // s11: times the reciprocal
  // ==========================================================================
  reg signed [ZS_W+18:0] xr_s11, xi_s11;
  reg signed  [ 7:0] xshift_s11;
  wire signed [18:0] recip_signed = {1'b0, recip_s10};

  always @(posedge clk) begin
    xr_s11     <= zs_re_s10 * recip_signed;
    xi_s11     <= zs_im_s10 * recip_signed;
    xshift_s11 <= xshift_s10;
  end

  // ==========================================================================
  // s12: equalized cell, Q3.12
  // ==========================================================================
  localparam X_W = ZS_W + 19;

  function signed [CELL_W-1:0] cell_round;
    input signed [X_W-1:0] value;
    input signed [7:0] shift;
    reg signed [X_W+16:0] wide;
    reg [5:0] amount;
    reg [5:0] negated;
    reg signed [X_W+16:0] half;
    begin
      negated = 6'd0 - shift[5:0];
      if (shift >= 0) begin
        amount = (shift > 8'sd45) ? 6'd45 : shift[5:0];
        half   = $signed({{(X_W + 16) {1'b0}}, 1'b1} << amount) >>> 1;
        wide   = ($signed({{17{value[X_W-1]}}, value}) + half) >>> amount;
      end else begin
        amount = (shift < -8'sd16) ? 6'd16 : negated;
        wide   = $signed({{17{value[X_W-1]}}, value}) <<< amount;
      end
      if (wide > $signed({{(X_W + 17 - CELL_W + 1) {1'b0}}, {(CELL_W - 1) {1'b1}}}))
        cell_round = {1'b0, {(CELL_W - 1) {1'b1}}};
      else if (wide < -$signed({{(X_W + 17 - CELL_W + 1) {1'b0}}, {(CELL_W - 1) {1'b1}}}))
        cell_round = {1'b1, {(CELL_W - 2) {1'b0}}, 1'b1};
      else cell_round = wide[CELL_W-1:0];
    end
  endfunction

  reg signed [CELL_W-1:0] x_re_q[12:OUT_STAGE];
  reg signed [CELL_W-1:0] x_im_q[12:OUT_STAGE];

  always @(posedge clk) begin
    x_re_q[12] <= p_zero_q[11] ? {CELL_W{1'b0}} : cell_round(xr_s11, xshift_s11);
    x_im_q[12] <= p_zero_q[11] ? {CELL_W{1'b0}} : cell_round(xi_s11, xshift_s11);
  end

  generate
    for (stage = 13; stage <= OUT_STAGE; stage = stage + 1) begin : g_xdelay
      always @(posedge clk) begin
        x_re_q[stage] <= x_re_q[stage-1];
        x_im_q[stage] <= x_im_q[stage-1];
      end
    end
  endgenerate

  // ==========================================================================
  // Noise variance and CSI
  // ==========================================================================
  reg [ 3:0] nv_shift;
  reg [15:0] mer_symbols;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nv_shift    <= 4'd0;
      mer_symbols <= 16'd0;
    end else begin
      nv_shift    <= ctl_vec[CTL_NVSH_LSB+:4];
      mer_symbols <= ctl_vec[CTL_MERN_LSB+:16];
    end
  end

  wire [CSI_W-1:0] csi_s18;
  wire [15:0] nv_stat_mant;
  wire signed [7:0] nv_stat_exp;

  bol_eq_nv u_nv (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_restart   (ctl_restart),
      .nv_shift      (nv_shift),
      .wiener_wr     (chest_wiener_wr),
      .tbl_addr      (tbl_addr[10:0]),
      .tbl_wdata_high(tbl_wdata[31:16]),
      .sym_start     (accept && ce_first),
      .sym_parity    (par_next),
      .sym_wbank     (sym_wbank),
      .sym_p2        (sym_p2),
      .sym_update    (sym_update),
      .sym_edge_low  (sym_edge_low),
      .sym_edge_high (sym_edge_high),
      .y_re_s3       (y_re_s3),
      .y_im_s3       (y_im_s3),
      .hq_re_s3      (hq_re_s3),
      .hq_im_s3      (hq_im_s3),
      .cls_s3        (info_q[3][IF_CLS+:CLS_W]),
      .parity_s3     (info_q[3][IF_PAR]),
      .k_s3          (info_q[3][IF_K+:K_W]),
      .parity_s6     (info_q[6][IF_PAR]),
      .valid_s6      (v_q[6]),
      .valid_s7      (v_q[7]),
      .valid_s14     (v_q[14]),
      .first_s6      (info_q[6][IF_FIRST]),
      .first_s14     (info_q[14][IF_FIRST]),
      .ec_s5         (info_q[5][IF_EC+:EXP_W]),
      .ec_s6         (info_q[6][IF_EC+:EXP_W]),
      .ec_s14        (info_q[14][IF_EC+:EXP_W]),
      .eh_s14        (info_q[14][IF_EH+:EXP_W]),
      .p_mant_s14    (p_mant_q[14]),
      .p_msb_s14     (p_msb_q[14]),
      .p_zero_s15    (p_zero_q[15]),
      .csi_s18       (csi_s18),
      .nv_stat_mant  (nv_stat_mant),
      .nv_stat_exp   (nv_stat_exp)
  );

  // ==========================================================================
  // MER
  // ==========================================================================
  wire [ 7:0] mer_period;
  wire [31:0] mer_sym_sum;

  bol_eq_mer #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2)
  ) u_mer (
      .clk        (clk),
      .rst_n      (rst_n),
      .mer_clear  (ctl_restart),
      .mer_symbols(mer_symbols),
      .in_valid   (v_q[12]),
      .in_re      (x_re_q[12]),
      .in_im      (x_im_q[12]),
      .in_cls     (info_q[12][IF_CLS+:CLS_W]),
      .in_ref     (info_q[12][IF_REF+:FFT_W]),
      .in_k       (info_q[12][IF_K+:K_W]),
      .in_first   (info_q[12][IF_FIRST]),
      .in_last    (info_q[12][IF_LAST]),
      .in_count   (info_q[12][IF_COUNT]),
      .in_const   (info_q[12][IF_CONST+:CFG_CONST_W]),
      .tbl_req    (tbl_req),
      .tbl_we     (tbl_we),
      .tbl_id     (tbl_id),
      .tbl_addr   (tbl_addr),
      .tbl_ack    (tbl_ack),
      .tbl_rdata  (tbl_rdata),
      .mer_period (mer_period),
      .mer_sym_sum(mer_sym_sum)
  );

  assign eq_stat = {mer_sym_sum, mer_period, nv_stat_exp, nv_stat_mant};

  // ==========================================================================
  // Output FIFO
  // ==========================================================================
  localparam ENTRY_W = 2 * CELL_W + CSI_W + CLS_W + K_W + 3;

  reg [ENTRY_W-1:0] fifo_mem[0:FIFO_DEPTH-1];
  reg [FIFO_AW:0] wr_ptr_q, rd_ptr_q;
  wire [INFO_W-1:0] info_out = info_q[OUT_STAGE];
  wire fifo_push = v_q[OUT_STAGE];
  wire [ENTRY_W-1:0] fifo_in = {
    info_out[IF_PAR],
    info_out[IF_LAST],
    info_out[IF_FIRST],
    info_out[IF_K+:K_W],
    info_out[IF_CLS+:CLS_W],
    csi_s18,
    x_im_q[OUT_STAGE],
    x_re_q[OUT_STAGE]
  };
  wire [ENTRY_W-1:0] fifo_head = fifo_mem[rd_ptr_q[FIFO_AW-1:0]];

  assign eq_valid = (wr_ptr_q != rd_ptr_q);
  assign fifo_pop = eq_valid && eq_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {(FIFO_AW + 1) {1'b0}};
      rd_ptr_q <= {(FIFO_AW + 1) {1'b0}};
    end else begin
      if (fifo_push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (fifo_pop) rd_ptr_q <= rd_ptr_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fifo_push) fifo_mem[wr_ptr_q[FIFO_AW-1:0]] <= fifo_in;
  end

  assign eq_re    = fifo_head[0+:CELL_W];
  assign eq_im    = fifo_head[CELL_W+:CELL_W];
  assign eq_csi   = fifo_head[2*CELL_W+:CSI_W];
  assign eq_cls   = fifo_head[2*CELL_W+CSI_W+:CLS_W];
  assign eq_k     = fifo_head[2*CELL_W+CSI_W+CLS_W+:K_W];
  assign eq_first = fifo_head[ENTRY_W-3];
  assign eq_last  = fifo_head[ENTRY_W-2];
  assign head_par = fifo_head[ENTRY_W-1];
  assign eq_tag   = tag_q[head_par];

endmodule
