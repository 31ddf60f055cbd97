// ============================================================================
// bol_eq.v : equalizer, noise variance, CSI and MER
// ============================================================================
`include "bol_ports.vh"

module bol_eq #(
    parameter MAX_FFT_LOG2 = 15
) (
    input wire          clk,
    input wire          rst_n,
    // only CTL_NVSH and CTL_MERN are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BOL_CTL_W-1:0] ctl_vec,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`BOL_BANKS_W-1:0] cfg_banks,
    input wire          ctl_restart,
    input wire [1:0]    ctl_gen,
    input wire          ctl_out_en,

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
    input  wire        [`BOL_TAG_W-1:0] ce_tag,
    input  wire                ce_gap,

    output wire                eq_valid,
    input  wire                eq_ready,
    output wire signed [ 15:0] eq_re,
    output wire signed [ 15:0] eq_im,
    output wire        [ 15:0] eq_csi,
    output wire        [  2:0] eq_cls,
    output wire signed [ 15:0] eq_k,
    output wire                eq_first,
    output wire                eq_last,
    output wire        [`BOL_TAG_W-1:0] eq_tag,
    output wire                eq_split,
    output wire                eq_csi_invalid,
    output wire        [ 63:0] eq_stat
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam RES_W = 20;
  localparam FIFO_DEPTH = 8;
  localparam FIFO_AW = 3;
  localparam CNT_W = FIFO_AW + 1;
  localparam PAR_CNT_W = 5;
  localparam ACCEPT_GAP = 2'd2;
  localparam OUT_STAGE = 18;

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
  localparam IF_SPLIT = IF_COUNT + 1;
  localparam INFO_W = IF_SPLIT + 1;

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
  // only CFG_CONST, CFG_MISO, CFG_CAUSAL, CFG_ALPHA, CFG_WBANK, CFG_DX, CFG_DY,
  // CFG_P2DX, CFG_NP2, CFG_KTOT, CFG_LDATA, CFG_NFDATA and CFG_NFP2 are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CFG_W-1:0] cfg_sym = ce_tag[JT_BANK_LSB] ? cfg_banks[CFG_W+:CFG_W] : cfg_banks[0+:CFG_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [STYPE_W-1:0] stype = ce_tag[JT_STYPE_LSB+:STYPE_W];
  wire miso_pair = cfg_sym[CFG_MISO_LSB] && (ce_cls == CLS_DATA);

  // P2 symbols use the Wiener bank above CFG_WBANK. Frame-closing symbols,
  // the data symbols of the acquisition configuration (CFG_LDATA zero), whose
  // pilot pattern is not yet known, and DVB-T symbols windowed before the
  // scattered-pilot phase was confirmed, whose estimates may rest on the
  // wrong pilots, leave the noise estimate alone.
  wire sym_p2 = (stype == STYPE_P2);
  wire sym_phase = (stype != STYPE_TDATA) || !ce_tag[JT_NOPHASE_LSB];
  wire sym_known = (cfg_sym[CFG_LDATA_LSB+:CFG_LDATA_W] != {CFG_LDATA_W{1'b0}}) && sym_phase;
  wire sym_data = (stype == STYPE_DATA) || (stype == STYPE_TDATA);
  wire sym_update = sym_p2 || (sym_data && sym_known);

  // data index within the frame, for the causal noise factor
  wire [SYM_W-1:0] sym_index = ce_tag[JT_SYM_LSB+:SYM_W]
                             - {{(SYM_W - CFG_NP2_W) {1'b0}}, cfg_sym[CFG_NP2_LSB+:CFG_NP2_W]};

  // Symbols of the acquisition configuration are never delivered by bol_cell,
  // and their cells are not yet synchronized, so they stay out of the MER
  // table and do not advance its period, as do DVB-T symbols of an
  // unconfirmed pilot phase.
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

  // Every cell of a symbol whose channel estimate has a column without
  // observation is marked CSI-invalid and leaves with a CSI of zero, so a
  // decoder that weights cells by CSI erases it. The symbol also stays out
  // of the MER table and its period, because its cells rest on a zero column.
  reg [1:0] sym_gap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sym_gap_q <= 2'b00;
    else if (accept && ce_first) sym_gap_q[par_next] <= ce_gap;
  end

  // Output enable is sampled at the first beat, as bol_cell samples it for
  // the same symbol, so a symbol held back in WAIT_L1 stays out of the MER
  // period. The noise estimate still takes it, because its pilot pattern is
  // that of the loaded configuration.
  reg sym_out_q[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_out_q[0] <= 1'b0;
      sym_out_q[1] <= 1'b0;
    end else if (accept && ce_first) begin
      sym_out_q[par_next] <= ctl_out_en;
    end
  end

  // ==========================================================================
  // Input queue and Alamouti pairs
  // ==========================================================================
  wire pair_valid;
  wire inject;
  wire [IF_SPLIT-1:0] pair_info;
  wire pair_split;
  wire [31:0] pair_y, pair_h, pair_yp, pair_h2p;
  wire [1:0] pair_sign;

  bol_eq_pair #(
      .INFO_W(IF_SPLIT)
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
      .out_sign(pair_sign),
      .out_split(pair_split)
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
  // Valid and beat fields, s0 to s18
  // ==========================================================================
  reg [OUT_STAGE:0] v_q;
  reg [ INFO_W-1:0] info_q[0:OUT_STAGE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_q <= {(OUT_STAGE + 1) {1'b0}};
    else v_q <= {v_q[OUT_STAGE-1:0], inject};
  end

  always @(posedge clk) info_q[0] <= {pair_split, pair_info};

  genvar stage;
  generate
    for (stage = 1; stage <= OUT_STAGE; stage = stage + 1) begin : g_info
      always @(posedge clk) info_q[stage] <= info_q[stage-1];
    end
  endgenerate

  // A beat of an older generation still drains through the pipeline after a
  // restart. It is compared with the channel's generation where it would
  // update the noise estimate (s7) or the MER set (s12), and left out there,
  // so the restart's cleared state belongs to the new generation alone.
  wire current_s7 = (tag_q[info_q[7][IF_PAR]][JT_GEN_LSB+:GEN_W] == ctl_gen);
  wire current_s12 = (tag_q[info_q[12][IF_PAR]][JT_GEN_LSB+:GEN_W] == ctl_gen);
  wire count_s12 = info_q[12][IF_COUNT] && current_s12 && sym_out_q[info_q[12][IF_PAR]]
                 && !sym_gap_q[info_q[12][IF_PAR]];

  // ==========================================================================
  // s0 to s18: cell datapath
  // ==========================================================================
  wire signed [FFT_W-1:0] y_re_s3, y_im_s3;
  wire signed [RES_W-1:0] hq_re_s3, hq_im_s3;
  wire [17:0] p_mant_s14;
  wire [4:0] p_msb_s14;
  wire p_zero_s15;
  wire signed [CELL_W-1:0] x_re_s12, x_im_s12;
  wire signed [CELL_W-1:0] x_re_out, x_im_out;

  bol_eq_cell #(
      .OUT_STAGE(OUT_STAGE)
  ) u_cell (
      .clk       (clk),
      .inject    (inject),
      .pair_y    (pair_y),
      .pair_h    (pair_h),
      .pair_yp   (pair_yp),
      .pair_h2p  (pair_h2p),
      .pair_sign (pair_sign),
      .ref_s0    (info_q[0][IF_REF+:FFT_W]),
      .ec_s1     (info_q[1][IF_EC+:EXP_W]),
      .eh_s1     (info_q[1][IF_EH+:EXP_W]),
      .ec_s9     (info_q[9][IF_EC+:EXP_W]),
      .eh_s9     (info_q[9][IF_EH+:EXP_W]),
      .y_re_s3   (y_re_s3),
      .y_im_s3   (y_im_s3),
      .hq_re_s3  (hq_re_s3),
      .hq_im_s3  (hq_im_s3),
      .p_mant_s14(p_mant_s14),
      .p_msb_s14 (p_msb_s14),
      .p_zero_s15(p_zero_s15),
      .x_re_s12  (x_re_s12),
      .x_im_s12  (x_im_s12),
      .x_re_out  (x_re_out),
      .x_im_out  (x_im_out)
  );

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
  wire csi_invalid_s18;
  wire [15:0] nv_stat_mant;
  wire signed [7:0] nv_stat_exp;

  bol_eq_nv u_nv (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_restart    (ctl_restart),
      .nv_shift       (nv_shift),
      .wiener_wr      (chest_wiener_wr),
      .tbl_addr       (tbl_addr[10:0]),
      .tbl_wdata_high (tbl_wdata[31:16]),
      .sym_start      (accept && ce_first),
      .sym_parity     (par_next),
      .sym_wbank      (sym_wbank),
      .sym_p2         (sym_p2),
      .sym_causal     (cfg_sym[CFG_CAUSAL_LSB]),
      .sym_nf_data    (cfg_sym[CFG_NFDATA_LSB+:CFG_NF_W]),
      .sym_nf_p2      (cfg_sym[CFG_NFP2_LSB+:CFG_NF_W]),
      .sym_transient  (cfg_sym[CFG_CAUSAL_LSB] && sym_data),
      .sym_dvbt       (stype == STYPE_TDATA),
      .sym_alpha      (cfg_sym[CFG_ALPHA_LSB+:CFG_ALPHA_W]),
      .sym_dy         (cfg_sym[CFG_DY_LSB+:CFG_DY_W]),
      .sym_index      (sym_index),
      .sym_update     (sym_update),
      .sym_gap        (sym_gap_q),
      .sym_woff       (ce_tag[JT_WOFF_LSB+:WOFF_W]),
      .sym_edge_low   (sym_edge_low),
      .sym_edge_high  (sym_edge_high),
      .y_re_s3        (y_re_s3),
      .y_im_s3        (y_im_s3),
      .hq_re_s3       (hq_re_s3),
      .hq_im_s3       (hq_im_s3),
      .cls_s3         (info_q[3][IF_CLS+:CLS_W]),
      .parity_s3      (info_q[3][IF_PAR]),
      .k_s3           (info_q[3][IF_K+:K_W]),
      .parity_s6      (info_q[6][IF_PAR]),
      .valid_s6       (v_q[6]),
      .valid_s7       (v_q[7]),
      .current_s7     (current_s7),
      .valid_s14      (v_q[14]),
      .first_s6       (info_q[6][IF_FIRST]),
      .first_s14      (info_q[14][IF_FIRST]),
      .ec_s5          (info_q[5][IF_EC+:EXP_W]),
      .ec_s6          (info_q[6][IF_EC+:EXP_W]),
      .ec_s14         (info_q[14][IF_EC+:EXP_W]),
      .eh_s14         (info_q[14][IF_EH+:EXP_W]),
      .p_mant_s14     (p_mant_s14),
      .p_msb_s14      (p_msb_s14),
      .p_zero_s15     (p_zero_s15),
      .csi_s18        (csi_s18),
      .csi_invalid_s18(csi_invalid_s18),
      .nv_stat_mant   (nv_stat_mant),
      .nv_stat_exp    (nv_stat_exp)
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
      .in_re      (x_re_s12),
      .in_im      (x_im_s12),
      .in_cls     (info_q[12][IF_CLS+:CLS_W]),
      .in_ref     (info_q[12][IF_REF+:FFT_W]),
      .in_k       (info_q[12][IF_K+:K_W]),
      .in_first   (info_q[12][IF_FIRST]),
      .in_last    (info_q[12][IF_LAST]),
      .in_count   (count_s12),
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
  localparam ENTRY_W = 2 * CELL_W + CSI_W + CLS_W + K_W + 5;

  reg [ENTRY_W-1:0] fifo_mem[0:FIFO_DEPTH-1];
  reg [FIFO_AW:0] wr_ptr_q, rd_ptr_q;
  wire [INFO_W-1:0] info_out = info_q[OUT_STAGE];
  wire fifo_push = v_q[OUT_STAGE];

  // A cell of a split pair carries the wrong formula, so it is erased like
  // the cells of a symbol with a column without observation.
  wire erase_out = sym_gap_q[info_out[IF_PAR]] || info_out[IF_SPLIT];
  wire [ENTRY_W-1:0] fifo_in = {
    csi_invalid_s18 || erase_out,
    info_out[IF_SPLIT],
    info_out[IF_PAR],
    info_out[IF_LAST],
    info_out[IF_FIRST],
    info_out[IF_K+:K_W],
    info_out[IF_CLS+:CLS_W],
    erase_out ? {CSI_W{1'b0}} : csi_s18,
    x_im_out,
    x_re_out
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

  assign eq_re          = fifo_head[0+:CELL_W];
  assign eq_im          = fifo_head[CELL_W+:CELL_W];
  assign eq_csi         = fifo_head[2*CELL_W+:CSI_W];
  assign eq_cls         = fifo_head[2*CELL_W+CSI_W+:CLS_W];
  assign eq_k           = fifo_head[2*CELL_W+CSI_W+CLS_W+:K_W];
  assign eq_first       = fifo_head[ENTRY_W-5];
  assign eq_last        = fifo_head[ENTRY_W-4];
  assign head_par       = fifo_head[ENTRY_W-3];
  assign eq_split       = fifo_head[ENTRY_W-2];
  assign eq_csi_invalid = fifo_head[ENTRY_W-1];
  assign eq_tag         = tag_q[head_par];

endmodule
