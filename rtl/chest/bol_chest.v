// ============================================================================
// bol_chest.v : channel estimator and data delay of one channel
// ============================================================================
`include "bol_ports.vh"

module bol_chest #(
    parameter MAX_FFT_LOG2 = 15
) (
    input wire          clk,
    input wire          rst_n,
    input wire [   1:0] ch_id,
    // only CTL_WADV, CTL_CCEN, CTL_CCSH and CTL_NOMT of the control vector are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BOL_CTL_W-1:0] ctl_vec,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`BOL_BANKS_W-1:0] cfg_banks,
    input wire          ctl_restart,
    input wire [   1:0] ctl_gen,

    input  wire        tbl_req,
    input  wire        tbl_we,
    input  wire [ 3:0] tbl_id,
    input  wire [14:0] tbl_addr,
    input  wire [31:0] tbl_wdata,
    output wire        tbl_ack,
    output wire [31:0] tbl_rdata,
    output wire        chest_wiener_wr,

    input  wire                fo_valid,
    input  wire signed [ 15:0] fo_k,
    input  wire signed [ 15:0] fo_re,
    input  wire signed [ 15:0] fo_im,
    input  wire signed [  5:0] fo_exp,
    input  wire                fo_first,
    input  wire                fo_last,
    input  wire        [`BOL_TAG_W-1:0] fo_tag,
    input  wire                fo_drop_valid,
    input  wire        [`BOL_TAG_W-1:0] fo_drop_tag,
    output wire                dat_room,
    output wire                dat_empty,
    input  wire                dat_break,
    output wire                cir_room,

    input wire                trk_cpe_valid,
    input wire signed [ 15:0] trk_cpe,
    input wire        [`BOL_TAG_W-1:0] trk_cpe_tag,

    output wire                cir_job_valid,
    input  wire                cir_job_ready,
    input  wire                cl_ready,
    output wire        [`BOL_TAG_W-1:0] cir_job_tag,
    output wire                cl_valid,
    output wire signed [ 15:0] cl_re,
    output wire signed [ 15:0] cl_im,

    output wire                ce_valid,
    input  wire                ce_ready,
    output wire signed [ 15:0] ce_cell_re,
    output wire signed [ 15:0] ce_cell_im,
    output wire signed [ 15:0] ce_h_re,
    output wire signed [ 15:0] ce_h_im,
    output wire signed [ 15:0] ce_h2_re,
    output wire signed [ 15:0] ce_h2_im,
    output wire signed [  5:0] ce_exp_cell,
    output wire signed [  5:0] ce_exp_h,
    output wire        [  2:0] ce_cls,
    output wire signed [ 15:0] ce_ref,
    output wire signed [ 15:0] ce_k,
    output wire                ce_first,
    output wire                ce_last,
    output wire        [`BOL_TAG_W-1:0] ce_tag,
    output wire                ce_gap,
    output wire        [ 63:0] chest_stat,

    input  wire        [ 15:0] rsmp_phase,
    input  wire        [ 31:0] rsmp_freq,
    output wire                chest_img_valid,
    output wire                chest_img_use,
    output wire        [  3:0] chest_img_log2,
    output wire signed [ 15:0] chest_img_re,
    output wire signed [ 15:0] chest_img_im
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam K_MAX = (MAX_FFT_LOG2 >= 15) ? 27841 : (MAX_FFT_LOG2 == 14) ? 13921 : 6913;
  localparam DD_AW = $clog2(K_MAX);
  localparam DD_W = 36;
  localparam PM_DEPTH = (K_MAX + 2) / 3;
  localparam PM_AW = $clog2(PM_DEPTH);
  localparam NSLOT = 4;
  localparam TAPS = 8;
  localparam IDX_W = SYM_W + 1;
  localparam META_W = PH_W + WOFF_W + EXP_W;
  localparam RING = 32;

  // The CIR taps go to bol_trk and the capture, which take every unload beat
  assign cir_room = 1'b1;

  // ==========================================================================
  // Configuration banks
  // ==========================================================================
  // The datapath takes a registered copy, so that no path from the port runs
  // through the column, unload, CIR and control logic. A bank is static while
  // any job that names it is in the unit. The table port checks the port itself.
  reg [2*CFG_W-1:0] cfg_banks_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cfg_banks_q <= {(2 * CFG_W) {1'b0}};
    else cfg_banks_q <= cfg_banks;
  end

  // ==========================================================================
  // Nets
  // ==========================================================================
  wire [8*16-1:0] recip;
  wire recip_ready;
  wire ctrl_room;
  wire ctrl_empty;
  wire cls_tbl_ack;
  wire [31:0] cls_tbl_rdata;
  wire pn_rd;
  wire [6:0] pn_addr;
  wire [31:0] pn_word;
  wire ul_start;
  wire ul_end;
  wire ul_probe_start;
  wire ul_probe_end;
  wire [JT_W-1:0] ul_tag;
  wire signed [EXP_W-1:0] ul_exp;
  wire [1:0] ul_slot;
  wire ul_dd_we;
  wire [DD_AW-1:0] ul_dd_addr;
  wire [DD_W-1:0] ul_dd_wdata;
  wire ul_pm_we;
  wire [1:0] ul_pm_bank;
  wire [PM_AW-1:0] ul_pm_addr;
  wire [31:0] ul_pm_wdata;

  wire eq_idle;
  wire eq_done;
  wire eq_start;
  wire [1:0] eq_slot;
  wire [JT_W-1:0] eq_tag;
  wire signed [EXP_W-1:0] eq_exp;
  wire signed [IDX_W-1:0] eq_index;
  wire signed [IDX_W-1:0] eq_low;
  wire eq_wrap;
  wire [4:0] eq_base;
  wire signed [IDX_W-1:0] eq_high;
  wire eq_p2_ok;
  wire eq_fc_ok;
  wire eq_gap;

  // held over the pass, so it is valid from the first beat of the symbol
  assign ce_gap = eq_gap;
  wire [PH_W-1:0] eq_cpe;
  wire [WOFF_W-1:0] eq_woff;
  wire [RING*META_W-1:0] meta_ring;
  wire [META_W-1:0] meta_p2;
  wire [META_W-1:0] meta_fc;
  wire [CFG_W-1:0] eq_cfg = eq_tag[JT_BANK_LSB] ? cfg_banks_q[CFG_W+:CFG_W] : cfg_banks_q[0+:CFG_W];
  wire [CFG_W-1:0] ul_cfg = ul_tag[JT_BANK_LSB] ? cfg_banks_q[CFG_W+:CFG_W] : cfg_banks_q[0+:CFG_W];

  wire col_rd;
  wire cir_rd;
  wire [PM_AW-1:0] cir_rd_addr;
  wire cir_pending;
  wire signed [IDX_W-1:0] cir_index;
  wire cir_hold;
  wire [PM_AW-1:0] col_rd_addr;
  wire [31:0] pm_rdata[0:2];
  wire col_valid;
  wire col_pop;
  wire signed [15:0] col_re;
  wire signed [15:0] col_im;
  wire col_last;
  wire col_push;
  wire signed [15:0] col_push_re;
  wire signed [15:0] col_push_im;
  wire col_push_last;

  wire eq_dd_rd;
  wire [DD_AW-1:0] eq_dd_addr;
  wire [DD_W-1:0] dd_rdata[0:NSLOT-1];
  wire img_dd_rd;
  wire [DD_AW-1:0] img_dd_addr;
  wire eq_w_rd;
  wire [7:0] eq_w_addr;
  wire [TAPS*16-1:0] w_rdata;
  wire pe_we;
  wire pe_bank;
  wire wb_we;
  wire [PM_AW-1:0] wb_addr;
  wire [31:0] wb_wdata;
  wire [PM_AW-1:0] pe_addr;
  wire [31:0] pe_wdata;
  wire fix_valid;
  wire signed [15:0] fix_k;
  wire signed [15:0] fix_re;
  wire signed [15:0] fix_im;
  wire signed [5:0] fix_exp;
  wire fix_first;
  wire fix_last;
  wire [JT_W-1:0] fix_tag;
  wire fix_drop_valid;
  wire [JT_W-1:0] fix_drop_tag;
  wire fix_restart;
  wire [1:0] fix_gen;

  // ==========================================================================
  // Amplitude reciprocals
  // ==========================================================================
  bol_chest_recip u_recip (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_banks  (cfg_banks_q),
      .recip      (recip),
      .recip_ready(recip_ready)
  );

  // ==========================================================================
  // Unload pass
  // ==========================================================================
  bol_chest_unload #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2),
      .DD_AW       (DD_AW),
      .PM_AW       (PM_AW)
  ) u_unload (
      .clk          (clk),
      .rst_n        (rst_n),
      .ch_id        (ch_id),
      .ctl_gen      (fix_gen),
      .ctl_restart  (fix_restart),
      .cfg_banks    (cfg_banks_q),
      .tbl_req      (tbl_req),
      .tbl_we       (tbl_we),
      .tbl_id       (tbl_id),
      .tbl_addr     (tbl_addr),
      .tbl_wdata    (tbl_wdata),
      .cls_tbl_ack  (cls_tbl_ack),
      .cls_tbl_rdata(cls_tbl_rdata),
      .fo_valid     (fix_valid),
      .fo_k         (fix_k),
      .fo_re        (fix_re),
      .fo_im        (fix_im),
      .fo_exp       (fix_exp),
      .fo_first     (fix_first),
      .fo_last      (fix_last),
      .fo_tag       (fix_tag),
      .recip        (recip),
      .pn_rd        (pn_rd),
      .pn_addr      (pn_addr),
      .pn_word      (pn_word),
      .ul_start     (ul_start),
      .ul_end       (ul_end),
      .ul_probe_start(ul_probe_start),
      .ul_probe_end (ul_probe_end),
      .ul_tag       (ul_tag),
      .ul_exp       (ul_exp),
      .dd_we        (ul_dd_we),
      .dd_addr      (ul_dd_addr),
      .dd_wdata     (ul_dd_wdata),
      .pm_we        (ul_pm_we),
      .pm_bank      (ul_pm_bank),
      .pm_addr      (ul_pm_addr),
      .pm_wdata     (ul_pm_wdata)
  );

  // ==========================================================================
  // Slots, release and room
  // ==========================================================================
  bol_chest_ctrl u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .ch_id        (ch_id),
      .ctl_gen      (fix_gen),
      .ctl_restart  (fix_restart),
      .cfg_banks    (cfg_banks_q),
      .ul_start     (ul_start),
      .ul_end       (ul_end),
      .ul_tag       (ul_tag),
      .ul_exp       (ul_exp),
      .ul_slot      (ul_slot),
      .trk_cpe_valid(trk_cpe_valid),
      .trk_cpe      (trk_cpe),
      .trk_cpe_tag  (trk_cpe_tag),
      .fo_drop_valid(fix_drop_valid),
      .fo_drop_tag  (fix_drop_tag),
      .eq_idle      (eq_idle),
      .eq_done      (eq_done),
      .cir_pending  (cir_pending),
      .cir_index    (cir_index),
      .cir_hold     (cir_hold),
      .eq_start     (eq_start),
      .eq_slot      (eq_slot),
      .eq_tag       (eq_tag),
      .eq_exp       (eq_exp),
      .eq_index     (eq_index),
      .eq_low       (eq_low),
      .eq_wrap      (eq_wrap),
      .eq_base      (eq_base),
      .eq_high      (eq_high),
      .eq_p2_ok     (eq_p2_ok),
      .eq_fc_ok     (eq_fc_ok),
      .eq_gap       (eq_gap),
      .eq_cpe       (eq_cpe),
      .eq_woff      (eq_woff),
      .meta_ring    (meta_ring),
      .meta_p2      (meta_p2),
      .meta_fc      (meta_fc),
      .dat_room     (ctrl_room),
      .dat_empty    (ctrl_empty),
      .dat_break    (dat_break)
  );

  // no data job until the amplitude reciprocals are valid after a reset
  assign dat_room  = ctrl_room && recip_ready;
  assign dat_empty = ctrl_empty && recip_ready;

  // ==========================================================================
  // Column producer and equalization pass
  // ==========================================================================
  wire pm_busy = ul_pm_we || pe_we || wb_we;

  bol_chest_col #(
      .PM_AW(PM_AW)
  ) u_col (
      .clk          (clk),
      .rst_n        (rst_n),
      .eq_start     (eq_start),
      .replay       (1'b0),
      .eq_cfg       (eq_cfg),
      .eq_tag       (eq_tag),
      .eq_exp       (eq_exp),
      .eq_index     (eq_index),
      .eq_low       (eq_low),
      .eq_wrap      (eq_wrap),
      .eq_base      (eq_base),
      .eq_high      (eq_high),
      .eq_p2_ok     (eq_p2_ok),
      .eq_fc_ok     (eq_fc_ok),
      .eq_cpe       (eq_cpe),
      .eq_woff      (eq_woff),
      .meta_ring    (meta_ring),
      .meta_p2      (meta_p2),
      .meta_fc      (meta_fc),
      .pm_busy      (pm_busy),
      .pm_rd        (col_rd),
      .pm_rd_addr   (col_rd_addr),
      .pm_rdata0    (pm_rdata[0]),
      .pm_rdata1    (pm_rdata[1]),
      .pm_rdata2    (pm_rdata[2]),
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

  bol_chest_eq #(
      .DD_AW(DD_AW),
      .PM_AW(PM_AW)
  ) u_eq (
      .clk        (clk),
      .rst_n      (rst_n),
      .eq_start   (eq_start),
      .eq_cfg     (eq_cfg),
      .eq_centre  (ctl_vec[CTL_WADV_LSB+:13]),
      .eq_tag     (eq_tag),
      .eq_exp     (eq_exp),
      .eq_idle    (eq_idle),
      .eq_done    (eq_done),
      .col_valid  (col_valid),
      .col_pop    (col_pop),
      .col_re     (col_re),
      .col_im     (col_im),
      .col_last   (col_last),
      .dd_rd      (eq_dd_rd),
      .dd_rd_addr (eq_dd_addr),
      .dd_rdata   (dd_rdata[eq_slot]),
      .w_rd       (eq_w_rd),
      .w_rd_addr  (eq_w_addr),
      .w_rdata    (w_rdata),
      .pe_we      (pe_we),
      .pe_bank    (pe_bank),
      .pe_addr    (pe_addr),
      .pe_wdata   (pe_wdata),
      .ce_valid   (ce_valid),
      .ce_ready   (ce_ready),
      .ce_cell_re (ce_cell_re),
      .ce_cell_im (ce_cell_im),
      .ce_h_re    (ce_h_re),
      .ce_h_im    (ce_h_im),
      .ce_h2_re   (ce_h2_re),
      .ce_h2_im   (ce_h2_im),
      .ce_exp_cell(ce_exp_cell),
      .ce_exp_h   (ce_exp_h),
      .ce_cls     (ce_cls),
      .ce_ref     (ce_ref),
      .ce_k       (ce_k),
      .ce_first   (ce_first),
      .ce_last    (ce_last),
      .ce_tag     (ce_tag)
  );

  // ==========================================================================
  // Impulse-response source, below the pass in pilot-memory priority
  // ==========================================================================
  bol_chest_cir #(
      .PM_AW(PM_AW)
  ) u_cir (
      .clk          (clk),
      .rst_n        (rst_n),
      .ch_id        (ch_id),
      .ctl_gen      (ctl_gen),
      .ctl_restart  (ctl_restart),
      .eq_start     (eq_start),
      .eq_done      (eq_done),
      .eq_cfg       (eq_cfg),
      .eq_tag       (eq_tag),
      .eq_exp       (eq_exp),
      .eq_index     (eq_index),
      .eq_low       (eq_low),
      .eq_wrap      (eq_wrap),
      .eq_base      (eq_base),
      .eq_high      (eq_high),
      .eq_p2_ok     (eq_p2_ok),
      .eq_fc_ok     (eq_fc_ok),
      .eq_gap       (eq_gap),
      .eq_cpe       (eq_cpe),
      .eq_woff      (eq_woff),
      .meta_ring    (meta_ring),
      .meta_p2      (meta_p2),
      .meta_fc      (meta_fc),
      .ul_probe_start(ul_probe_start),
      .ul_probe_end (ul_probe_end),
      .ul_tag       (ul_tag),
      .ul_cfg       (ul_cfg),
      .pm_busy      (pm_busy || col_rd),
      .pm_rd        (cir_rd),
      .pm_rd_addr   (cir_rd_addr),
      .pm_rdata0    (pm_rdata[0]),
      .pm_rdata1    (pm_rdata[1]),
      .pm_rdata2    (pm_rdata[2]),
      .cir_job_valid(cir_job_valid),
      .cir_job_ready(cir_job_ready),
      .cir_job_tag  (cir_job_tag),
      .cl_ready     (cl_ready),
      .cl_valid     (cl_valid),
      .cl_re        (cl_re),
      .cl_im        (cl_im),
      .cir_pending  (cir_pending),
      .cir_index    (cir_index),
      .cir_hold     (cir_hold)
  );

  // ==========================================================================
  // Data delay, one RAM a slot
  // ==========================================================================
  genvar slot;
  generate
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin : g_slot
      wire slot_write = ul_dd_we && (ul_slot == slot);
      wire slot_read = eq_dd_rd && (eq_slot == slot);
      wire slot_image = img_dd_rd && (eq_slot == slot);
      bol_ram_sp #(
          .DEPTH(K_MAX),
          .WIDTH(DD_W)
      ) u_delay (
          .clk  (clk),
          .ce   (slot_write || slot_read || slot_image),
          .we   (slot_write),
          .addr (slot_write ? ul_dd_addr : (slot_read ? eq_dd_addr : img_dd_addr)),
          .wdata(ul_dd_wdata),
          .rdata(dd_rdata[slot])
      );
    end
  endgenerate

  // ==========================================================================
  // Image measurement on the slot being equalized, in the cycles that
  // neither the pass nor the unload takes
  // ==========================================================================
  bol_chest_image #(
      .DD_AW(DD_AW)
  ) u_image (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_restart(ctl_restart),
      .ctl_gen    (ctl_gen),
      .eq_start   (eq_start),
      .eq_done    (eq_done),
      .eq_cfg     (eq_cfg),
      .eq_tag     (eq_tag),
      .dd_busy    (eq_dd_rd || (ul_dd_we && (ul_slot == eq_slot))),
      .dd_rd      (img_dd_rd),
      .dd_rd_addr (img_dd_addr),
      .dd_rdata   (dd_rdata[eq_slot]),
      .rot_phase  (rsmp_phase),
      .rot_freq   (rsmp_freq),
      .rate_step  (ctl_vec[CTL_NOMT_LSB+:FRQ_W]),
      .img_valid  (chest_img_valid),
      .img_use    (chest_img_use),
      .img_log2   (chest_img_log2),
      .img_re     (chest_img_re),
      .img_im     (chest_img_im)
  );

  // ==========================================================================
  // Pilot memory: banks 0 and 1 hold two observations a column (causal mode:
  // the recursive estimate and the raw observations), bank 2 the P2 and
  // frame-closing pilots
  // ==========================================================================
  genvar bank;
  generate
    for (bank = 0; bank < 3; bank = bank + 1) begin : g_bank
      wire unload_write = ul_pm_we && (ul_pm_bank == bank);
      wire update_write = wb_we && (bank == 0) && !unload_write;
      wire estimate_write = pe_we && (bank == (pe_bank ? 1 : 0)) && !unload_write;
      wire bank_write = unload_write || update_write || estimate_write;
      wire [PM_AW-1:0] write_addr = unload_write ? ul_pm_addr : update_write ? wb_addr : pe_addr;
      wire [31:0] write_data = unload_write ? ul_pm_wdata : update_write ? wb_wdata : pe_wdata;
      bol_ram_sp #(
          .DEPTH(PM_DEPTH),
          .WIDTH(32)
      ) u_pilot (
          .clk  (clk),
          .ce   (bank_write || col_rd || cir_rd),
          .we   (bank_write),
          .addr (bank_write ? write_addr : col_rd ? col_rd_addr : cir_rd_addr),
          .wdata(write_data),
          .rdata(pm_rdata[bank])
      );
    end
  endgenerate

  // ==========================================================================
  // Table port: TBL_PN and TBL_WIENER
  // ==========================================================================
  // The datapath reads the Wiener banks at most one cycle in four and the
  // sign table once a symbol, so a table access waits at most one cycle.
  // bol_csr refuses with pslverr every write that the rules of the table bus
  // forbid, the acquisition window included, so a write that arrives here is
  // always performed. The Wiener write strobe goes to bol_eq, which takes a
  // noise factor only with its coefficient.
  wire tbl_is_pn = (tbl_id == TBL_PN);
  wire tbl_is_wiener = (tbl_id == TBL_WIENER);
  reg tbl_ack_q;
  reg tbl_hold_q;
  reg tbl_pn_q;
  reg [2:0] tbl_tap_q;

  wire tbl_pn_go = tbl_req && tbl_is_pn && !tbl_ack_q && !tbl_hold_q && !pn_rd;
  wire tbl_w_go = tbl_req && tbl_is_wiener && !tbl_ack_q && !tbl_hold_q && !eq_w_rd;
  wire tbl_pn_write = tbl_pn_go && tbl_we;
  wire tbl_w_write = tbl_w_go && tbl_we;

  assign chest_wiener_wr = tbl_w_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_ack_q  <= 1'b0;
      tbl_hold_q <= 1'b0;
      tbl_pn_q   <= 1'b0;
      tbl_tap_q  <= 3'd0;
    end else begin
      tbl_ack_q <= tbl_pn_go || tbl_w_go;
      if (tbl_pn_go || tbl_w_go) begin
        tbl_pn_q  <= tbl_pn_go;
        tbl_tap_q <= tbl_addr[2:0];
      end
      // a request that stays high after its ack is not served twice
      if (tbl_ack_q) tbl_hold_q <= 1'b1;
      else if (!tbl_req) tbl_hold_q <= 1'b0;
    end
  end

  bol_ram_sp #(
      .DEPTH(128),
      .WIDTH(32)
  ) u_pn (
      .clk  (clk),
      .ce   (pn_rd || tbl_pn_go),
      .we   (tbl_pn_write),
      .addr (tbl_pn_go ? tbl_addr[6:0] : pn_addr),
      .wdata(tbl_wdata),
      .rdata(pn_word)
  );

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      wire tap_write = tbl_w_write && (tbl_addr[2:0] == tap);
      bol_ram_sp #(
          .DEPTH(256),
          .WIDTH(16)
      ) u_wiener (
          .clk  (clk),
          .ce   (eq_w_rd || (tbl_w_go && !tbl_we) || tap_write),
          .we   (tap_write),
          .addr (tbl_w_go ? tbl_addr[10:3] : eq_w_addr),
          .wdata(tbl_wdata[15:0]),
          .rdata(w_rdata[tap*16+:16])
      );
    end
  endgenerate

  wire [15:0] tbl_w_word = w_rdata[tbl_tap_q*16+:16];
  wire [31:0] tbl_own_rdata = !tbl_ack_q ? 32'd0 : tbl_pn_q ? pn_word
                            : {{16{tbl_w_word[15]}}, tbl_w_word};

  assign tbl_ack   = tbl_ack_q | cls_tbl_ack;
  assign tbl_rdata = tbl_own_rdata | cls_tbl_rdata;

  // ==========================================================================
  // Centre-carrier line, measured on the pass and removed on the unload
  // ==========================================================================
  bol_chest_centre #(
      .DD_AW(DD_AW)
  ) u_centre (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_restart   (ctl_restart),
      .ctl_gen       (ctl_gen),
      .cc_en         (ctl_vec[CTL_CCEN_LSB]),
      .cc_shift      (ctl_vec[CTL_CCSH_LSB+:4]),
      .cc_advance    (ctl_vec[CTL_WADV_LSB+:13]),
      .cfg_banks     (cfg_banks_q),
      .fo_valid      (fo_valid),
      .fo_k          (fo_k),
      .fo_re         (fo_re),
      .fo_im         (fo_im),
      .fo_exp        (fo_exp),
      .fo_first      (fo_first),
      .fo_last       (fo_last),
      .fo_tag        (fo_tag),
      .fo_drop_valid (fo_drop_valid),
      .fo_drop_tag   (fo_drop_tag),
      .fix_valid     (fix_valid),
      .fix_k         (fix_k),
      .fix_re        (fix_re),
      .fix_im        (fix_im),
      .fix_exp       (fix_exp),
      .fix_first     (fix_first),
      .fix_last      (fix_last),
      .fix_tag       (fix_tag),
      .fix_drop_valid(fix_drop_valid),
      .fix_drop_tag  (fix_drop_tag),
      .fix_restart   (fix_restart),
      .fix_gen       (fix_gen),
      .ul_dd_we      (ul_dd_we),
      .ul_dd_addr    (ul_dd_addr),
      .ul_slot       (ul_slot),
      .eq_start      (eq_start),
      .eq_cfg        (eq_cfg),
      .eq_tag        (eq_tag),
      .eq_slot       (eq_slot),
      .col_push      (col_push),
      .col_push_re   (col_push_re),
      .col_push_im   (col_push_im),
      .ce_valid      (ce_valid),
      .ce_ready      (ce_ready),
      .ce_cell_re    (ce_cell_re),
      .ce_cell_im    (ce_cell_im),
      .ce_exp_cell   (ce_exp_cell),
      .ce_cls        (ce_cls),
      .ce_ref        (ce_ref),
      .ce_k          (ce_k)
  );

  // ==========================================================================
  // Delay spread from the frequency correlation of data-symbol columns
  // ==========================================================================
  wire [STYPE_W-1:0] eq_stype = eq_tag[JT_STYPE_LSB+:STYPE_W];

  wire eq_miso = eq_cfg[CFG_MISO_LSB];

  bol_chest_spread u_spread (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (eq_start),
      .enable     ((eq_stype == STYPE_DATA) || (eq_stype == STYPE_TDATA)),
      .miso       (eq_miso),
      .push       (col_push),
      .push_re    (col_push_re),
      .push_im    (col_push_im),
      .push_last  (col_push_last),
      .spread_stat(chest_stat)
  );

endmodule
