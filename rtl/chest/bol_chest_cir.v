// ============================================================================
// bol_chest_cir.v : impulse-response job source from pilot columns
// ============================================================================
`include "bol_ports.vh"

module bol_chest_cir #(
    parameter PM_AW = 14
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire        [   1:0] ch_id,
    input wire        [   1:0] ctl_gen,
    input wire                 ctl_restart,
    input wire                 eq_start,
    input wire                 eq_done,
    input wire        [`BOL_CFG_W-1:0] eq_cfg,
    input wire        [`BOL_TAG_W-1:0] eq_tag,
    input wire signed [   5:0] eq_exp,
    input wire signed [  12:0] eq_index,
    input wire signed [  12:0] eq_low,
    input wire                 eq_wrap,
    input wire        [   4:0] eq_base,
    input wire signed [  12:0] eq_high,
    input wire                 eq_p2_ok,
    input wire                 eq_fc_ok,
    input wire                 eq_gap,
    input wire        [  15:0] eq_cpe,
    input wire        [  15:0] eq_woff,
    input wire        [1215:0] meta_ring,
    input wire        [  37:0] meta_p2,
    input wire        [  37:0] meta_fc,
    input wire                 ul_probe_start,
    input wire                 ul_probe_end,
    input wire        [`BOL_TAG_W-1:0] ul_tag,
    // only some fields of the probe's configuration vector are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        [`BOL_CFG_W-1:0] ul_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  wire             pm_busy,
    output wire             pm_rd,
    output wire [PM_AW-1:0] pm_rd_addr,
    input  wire [     31:0] pm_rdata0,
    input  wire [     31:0] pm_rdata1,
    input  wire [     31:0] pm_rdata2,

    output reg                 cir_job_valid,
    input  wire                cir_job_ready,
    output reg         [`BOL_TAG_W-1:0] cir_job_tag,
    input  wire                cl_ready,
    output wire                cl_valid,
    output wire signed [ 15:0] cl_re,
    output wire signed [ 15:0] cl_im,
    output reg                 cir_pending,
    output reg signed  [ 12:0] cir_index,
    output wire                cir_hold
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam IDX_W = SYM_W + 1;
  localparam [3:0] MIN_LOG2 = 4'd9;

  // ==========================================================================
  // Symbol taken for the impulse response
  // ==========================================================================
  // The first data symbol of the current generation that starts its pass
  // while no job is pending is taken. Its pass parameters are kept and its
  // columns are computed again once the pass is over, so a causal estimate
  // is read as that symbol left it.
  wire [STYPE_W-1:0] eq_stype = eq_tag[JT_STYPE_LSB+:STYPE_W];
  // A T2 data symbol of the acquisition configuration (CFG_LDATA zero) is
  // skipped, because its scattered-pilot pattern is not known before L1.
  wire eq_acq = (eq_cfg[CFG_LDATA_LSB+:CFG_LDATA_W] == {CFG_LDATA_W{1'b0}});
  wire eq_is_data = ((eq_stype == STYPE_DATA) && !eq_acq) || (eq_stype == STYPE_TDATA);
  // a symbol unloaded before a restart gives no impulse response
  wire eq_current = (eq_tag[JT_GEN_LSB+:GEN_W] == ctl_gen);

  // A symbol with a column that has no observation is passed over, because
  // the zero column gives its impulse response an alias that would move the
  // window. The choice waits one cycle after the start for eq_gap.
  reg eq_started_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) eq_started_q <= 1'b0;
    else eq_started_q <= eq_start && !ctl_restart;
  end

  // A window probe is always taken unless a job is pending, and it is taken
  // at the start of its unload. The P2 job of its window needs no job pending,
  // so it cannot overwrite the probe's pilots before the replay has read them.
  // The replay starts when the unload ends and reads the P2 columns alone.
  wire probe_current = (ul_tag[JT_GEN_LSB+:GEN_W] == ctl_gen);
  wire probe_take = ul_probe_start && probe_current && !cir_pending;
  wire data_take = eq_started_q && eq_is_data && eq_current && !eq_gap && !cir_pending
                 && !ul_probe_start;
  reg [JT_W-1:0] probe_replay_tag;

  always @(*) begin
    probe_replay_tag = ul_tag;
    probe_replay_tag[JT_STYPE_LSB+:STYPE_W] = STYPE_P2;
  end

  reg probe_wait_q;
  reg taken_q;
  reg running_q;
  reg [CFG_W-1:0] cfg_q;
  reg [JT_W-1:0] tag_q;
  reg signed [EXP_W-1:0] exp_q;
  reg signed [IDX_W-1:0] low_q;
  reg wrap_q;
  reg [4:0] base_q;
  reg signed [IDX_W-1:0] high_q;
  reg p2_ok_q;
  reg fc_ok_q;
  reg [PH_W-1:0] cpe_q;
  reg [WOFF_W-1:0] woff_q;
  reg [15:0] sent_q;
  reg [15:0] size_q;
  reg columns_done_q;
  reg miso_q;
  reg second_q;

  // transform size: the least power of two with (K_total - 1) < 2^j S, S the
  // column spacing (Dx, or P2DX for a probe), halved in MISO, where each
  // class holds half the columns
  wire [CFG_W-1:0] src_cfg = ul_probe_start ? ul_cfg : eq_cfg;
  wire [CFG_KTOT_W-1:0] ktot = src_cfg[CFG_KTOT_LSB+:CFG_KTOT_W];
  wire [CFG_DX_W-1:0] spacing = ul_probe_start
      ? {{(CFG_DX_W - CFG_P2DX_W) {1'b0}}, src_cfg[CFG_P2DX_LSB+:CFG_P2DX_W]}
      : src_cfg[CFG_DX_LSB+:CFG_DX_W];
  wire src_miso = src_cfg[CFG_MISO_LSB];
  wire [CFG_KTOT_W-1:0] k_last = ktot - 1'b1;
  reg [3:0] size_log2;
  integer j;

  always @(*) begin
    size_log2 = 4'd15;
    for (j = 15; j >= 0; j = j - 1) begin
      if ({6'd0, k_last} < ({15'd0, spacing} << j)) size_log2 = j[3:0];
    end
    if (src_miso && (size_log2 != 4'd0)) size_log2 = size_log2 - 4'd1;
    if (size_log2 < MIN_LOG2) size_log2 = MIN_LOG2;
  end

  // The replay starts in the cycle the pass ends, so its column queue is
  // cleared before the samples are offered. A MISO symbol replays its columns
  // a second time for the job of the odd class once the first job has loaded.
  wire replay_launch = taken_q && eq_done && !ctl_restart;
  wire probe_launch = probe_wait_q && ul_probe_end && !ctl_restart;
  wire cl_fire = cl_valid && cl_ready;
  wire all_sent = (sent_q == size_q);
  wire job_end = running_q && all_sent && columns_done_q;
  wire pair_launch = job_end && miso_q && !second_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q       <= 1'b0;
      probe_wait_q  <= 1'b0;
      running_q     <= 1'b0;
      cir_pending   <= 1'b0;
      cir_index     <= {IDX_W{1'b0}};
      cir_job_valid <= 1'b0;
      cir_job_tag   <= {JT_W{1'b0}};
      cfg_q         <= {CFG_W{1'b0}};
      tag_q         <= {JT_W{1'b0}};
      exp_q         <= {EXP_W{1'b0}};
      low_q         <= {IDX_W{1'b0}};
      wrap_q        <= 1'b0;
      base_q        <= 5'd0;
      high_q        <= {IDX_W{1'b0}};
      p2_ok_q       <= 1'b0;
      fc_ok_q       <= 1'b0;
      cpe_q         <= {PH_W{1'b0}};
      woff_q        <= {WOFF_W{1'b0}};
      sent_q        <= 16'd0;
      size_q        <= 16'd0;
      miso_q        <= 1'b0;
      second_q      <= 1'b0;
    end else if (ctl_restart) begin
      taken_q       <= 1'b0;
      probe_wait_q  <= 1'b0;
      running_q     <= 1'b0;
      cir_pending   <= 1'b0;
      cir_job_valid <= 1'b0;
      second_q      <= 1'b0;
    end else begin
      if (data_take) begin
        taken_q   <= 1'b1;
        cir_index <= eq_index;
      end
      if (probe_take) probe_wait_q <= 1'b1;
      // The replay of a probe turns each column by its own metadata, so the
      // pass fields loaded with it are not used.
      if (data_take || probe_take) begin
        cir_pending                      <= 1'b1;
        cfg_q                            <= src_cfg;
        tag_q                            <= probe_take ? probe_replay_tag : eq_tag;
        exp_q                            <= eq_exp;
        low_q                            <= eq_low;
        wrap_q                           <= eq_wrap;
        base_q                           <= eq_base;
        high_q                           <= eq_high;
        p2_ok_q                          <= eq_p2_ok;
        fc_ok_q                          <= eq_fc_ok;
        cpe_q                            <= eq_cpe;
        woff_q                           <= eq_woff;
        size_q                           <= 16'd1 << size_log2;
        miso_q                           <= src_miso;
        second_q                         <= 1'b0;
        cir_job_tag                      <= probe_take ? ul_tag : eq_tag;
        cir_job_tag[JT_CH_LSB+:CH_W]     <= ch_id;
        cir_job_tag[JT_KIND_LSB+:KIND_W] <= KIND_CIR;
        cir_job_tag[JT_LOG2_LSB+:4]      <= size_log2;
        cir_job_tag[JT_GEN_LSB+:GEN_W]   <= ctl_gen;
        cir_job_tag[JT_BIN0_LSB+:16]     <= 16'd0;
        cir_job_tag[JT_NOUT_LSB+:16]     <= 16'd1 << size_log2;
        cir_job_tag[JT_K0_LSB+:K_W]      <= {K_W{1'b0}};
      end
      if (replay_launch || probe_launch) begin
        taken_q       <= 1'b0;
        probe_wait_q  <= 1'b0;
        running_q     <= 1'b1;
        cir_job_valid <= 1'b1;
        sent_q        <= 16'd0;
      end
      if (cir_job_valid && cir_job_ready) cir_job_valid <= 1'b0;
      if (cl_fire) sent_q <= sent_q + 16'd1;

      // The odd job labels its first tap M2, so the two jobs of a pair read
      // as one run of 2 M2 taps downstream.
      if (pair_launch) begin
        second_q                    <= 1'b1;
        cir_job_valid               <= 1'b1;
        sent_q                      <= 16'd0;
        cir_job_tag[JT_K0_LSB+:K_W] <= size_q;
      end else if (job_end) begin
        running_q   <= 1'b0;
        cir_pending <= 1'b0;
        second_q    <= 1'b0;
      end
    end
  end

  // the next causal pass waits, because it would change the estimates read here
  assign cir_hold = cir_pending && cfg_q[CFG_CAUSAL_LSB];

  // ==========================================================================
  // Column replay and zero padding
  // ==========================================================================
  wire col_valid;
  wire col_pop;
  wire signed [15:0] col_re;
  wire signed [15:0] col_im;
  wire col_last;

  // Only the column queue of the replay is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire col_push;
  wire signed [15:0] col_push_re;
  wire signed [15:0] col_push_im;
  wire col_push_last;
  wire wb_we;
  wire [PM_AW-1:0] wb_addr;
  wire [31:0] wb_wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  bol_chest_col #(
      .PM_AW(PM_AW)
  ) u_replay (
      .clk          (clk),
      .rst_n        (rst_n),
      .eq_start     (replay_launch || probe_launch || pair_launch),
      .replay       (1'b1),
      .eq_cfg       (cfg_q),
      .eq_tag       (tag_q),
      .eq_exp       (exp_q),
      .eq_index     (cir_index),
      .eq_low       (low_q),
      .eq_wrap      (wrap_q),
      .eq_base      (base_q),
      .eq_high      (high_q),
      .eq_p2_ok     (p2_ok_q),
      .eq_fc_ok     (fc_ok_q),
      .eq_cpe       (cpe_q),
      .eq_woff      (woff_q),
      .meta_ring    (meta_ring),
      .meta_p2      (meta_p2),
      .meta_fc      (meta_fc),
      .pm_busy      (pm_busy),
      .pm_rd        (pm_rd),
      .pm_rd_addr   (pm_rd_addr),
      .pm_rdata0    (pm_rdata0),
      .pm_rdata1    (pm_rdata1),
      .pm_rdata2    (pm_rdata2),
      .col_valid    (col_valid),
      .col_pop      (col_pop),
      .col_re       (col_re),
      .col_im       (col_im),
      .col_last     (col_last),
      .col_push     (col_push),
      .col_push_re  (col_push_re),
      .col_push_im  (col_push_im),
      .col_push_last(col_push_last),
      .wb_we        (wb_we),
      .wb_addr      (wb_addr),
      .wb_wdata     (wb_wdata)
  );

  // MISO class filter: the even job keeps columns of even index, the odd
  // job those of odd index, and the other class is popped without a beat
  reg  odd_col_q;
  wire col_keep = !miso_q || (odd_col_q == second_q);
  wire col_skip = running_q && !columns_done_q && col_valid && !col_keep;

  assign cl_valid = running_q && !all_sent && (columns_done_q || (col_valid && col_keep));
  assign cl_re = columns_done_q ? {FFT_W{1'b0}} : col_re;
  assign cl_im = columns_done_q ? {FFT_W{1'b0}} : col_im;
  assign col_pop = (cl_fire && !columns_done_q) || col_skip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      columns_done_q <= 1'b0;
      odd_col_q      <= 1'b0;
    end else if (ctl_restart || replay_launch || probe_launch || pair_launch) begin
      columns_done_q <= 1'b0;
      odd_col_q      <= 1'b0;
    end else if (col_pop) begin
      odd_col_q <= !odd_col_q;
      if (col_last) columns_done_q <= 1'b1;
    end
  end

endmodule
