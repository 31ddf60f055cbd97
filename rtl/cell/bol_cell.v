// ============================================================================
// bol_cell.v : data cell selection, tags and L1 routing
// ============================================================================
`include "bol_ports.vh"

module bol_cell #(
    parameter MAX_FFT_LOG2 = 15
) (
    input wire clk,
    input wire rst_n,

    // configuration and control
    input wire [`BOL_BANKS_W-1:0] cfg_banks,
    input wire               ctl_restart,
    input wire [        1:0] ctl_gen,
    input wire               ctl_out_en,
    input wire               gi_part_start,
    input wire [        7:0] gi_part_frm,

    // table bus
    input  wire        tbl_req,
    input  wire        tbl_we,
    input  wire [ 3:0] tbl_id,
    input  wire [14:0] tbl_addr,
    input  wire [31:0] tbl_wdata,
    output wire        tbl_ack,
    output wire [31:0] tbl_rdata,

    // equalized carriers
    input  wire                eq_valid,
    output wire                eq_ready,
    input  wire signed [ 15:0] eq_re,
    input  wire signed [ 15:0] eq_im,
    input  wire        [ 15:0] eq_csi,
    input  wire        [  2:0] eq_cls,
    input  wire signed [ 15:0] eq_k,
    input  wire                eq_first,
    input  wire                eq_last,
    // only the fields needed for the output tags are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        [`BOL_TAG_W-1:0] eq_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                eq_split,
    input  wire                eq_csi_invalid,

    // cells to the output mux
    output wire        co_valid,
    input  wire        co_ready,
    output wire [47:0] co_data,
    output wire [47:0] co_user,
    output wire        co_last,
    output wire        co_l1,

    // frame and event reports
    output reg cell_frame_done,
    output reg cell_frame_done_bank,
    output reg cell_ev_discont,
    output reg cell_part_drop
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam FIFO_DEPTH = 8;
  localparam FIFO_AW = 3;
  localparam ENTRY_W = 2 + OUT_USER_W + OUT_DATA_W;
  localparam E_LAST = OUT_USER_W + OUT_DATA_W;
  localparam E_L1 = E_LAST + 1;
  localparam CELL_LEN_W = OUT_USER_W + OUT_DATA_W;

  // ==========================================================================
  // Input beat and classifier
  // ==========================================================================
  // A beat of an older generation is taken at once and dropped, so the
  // symbols that the channel estimator releases at a restart drain through
  // the equalizer even while the output is stalled.
  wire                    in_current = (eq_tag[JT_GEN_LSB+:GEN_W] == ctl_gen);
  wire                    eq_take = eq_valid && eq_ready;
  wire                    cur_take = eq_take && in_current;
  wire                    in_bank = eq_tag[JT_BANK_LSB];
  wire        [CFG_W-1:0] in_cfg = in_bank ? cfg_banks[CFG_W+:CFG_W] : cfg_banks[0+:CFG_W];
  wire        [CLS_W-1:0] cls_out_cls;
  // the classifier's own valid and label are compared with the beat delay by
  // the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    cls_out_valid;
  wire signed [  K_W-1:0] cls_out_k;
  /* verilator lint_on UNUSEDSIGNAL */

  bol_cell_class #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2),
      .READ_PORT   (1)
  ) u_class (
      .clk          (clk),
      .rst_n        (rst_n),
      .tbl_req      (tbl_req),
      .tbl_we       (tbl_we),
      .tbl_id       (tbl_id),
      .tbl_addr     (tbl_addr),
      .tbl_wdata    (tbl_wdata),
      .tbl_ack      (tbl_ack),
      .tbl_rdata    (tbl_rdata),
      .cls_in_valid (cur_take),
      .cls_in_first (eq_first),
      .cls_in_k     (eq_k),
      .cls_in_stype (eq_tag[JT_STYPE_LSB+:STYPE_W]),
      .cls_in_bank  (in_bank),
      .cls_in_sym   (eq_tag[JT_SYM_LSB+:SYM_W]),
      .cls_in_cfg   (in_cfg),
      .cls_out_valid(cls_out_valid),
      .cls_out_cls  (cls_out_cls),
      .cls_out_k    (cls_out_k)
  );

  // ==========================================================================
  // Beat delay, matched to the classifier
  // ==========================================================================
  wire [SYM_W-1:0] in_sym = eq_tag[JT_SYM_LSB+:SYM_W];
  wire [SYM_W-1:0] in_last_sym = {{(SYM_W - CFG_NP2_W) {1'b0}}, in_cfg[CFG_NP2_LSB+:CFG_NP2_W]}
                               + in_cfg[CFG_LDATA_LSB+:CFG_LDATA_W] - 1'b1;

  reg valid_s1;
  reg first_s1;
  reg last_s1;
  reg frame_end_s1;
  reg miso_s1;
  reg split_s1;
  reg invalid_s1;
  reg [CLS_W-1:0] eq_cls_s1;
  reg signed [K_W-1:0] k_s1;
  reg [OUT_DATA_W-1:0] data_s1;
  reg [SYM_W-1:0] sym_s1;
  reg [STYPE_W-1:0] stype_s1;
  reg [FRM_W-1:0] frm_s1;
  reg disc_s1;
  reg bank_s1;
  reg full_cfg_s1;

  reg valid_s2;
  reg first_s2;
  reg last_s2;
  reg frame_end_s2;
  reg miso_s2;
  reg split_s2;
  reg invalid_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CLS_W-1:0] eq_cls_s2;
  reg signed [K_W-1:0] k_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [OUT_DATA_W-1:0] data_s2;
  reg [SYM_W-1:0] sym_s2;
  reg [STYPE_W-1:0] stype_s2;
  reg [FRM_W-1:0] frm_s2;
  reg disc_s2;
  reg bank_s2;
  reg full_cfg_s2;

  reg restart_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1   <= 1'b0;
      valid_s2   <= 1'b0;
      restart_s2 <= 1'b0;
    end else begin
      valid_s1   <= cur_take;
      valid_s2   <= valid_s1;
      restart_s2 <= ctl_restart;
    end
  end

  // The classifier keeps its own valid in step with valid_s2, so a beat that
  // was in flight at a restart is dropped here rather than cleared.
  wire beat_s2 = valid_s2 && !ctl_restart && !restart_s2;

  // payload only, no reset needed
  always @(posedge clk) begin
    if (cur_take) begin
      first_s1     <= eq_first;
      last_s1      <= eq_last;
      frame_end_s1 <= eq_last && (in_sym == in_last_sym);
      miso_s1      <= in_cfg[CFG_MISO_LSB];
      split_s1     <= eq_split;
      invalid_s1   <= eq_csi_invalid;
      eq_cls_s1    <= eq_cls;
      k_s1         <= eq_k;
      data_s1      <= {eq_csi, eq_im, eq_re};
      sym_s1       <= in_sym;
      stype_s1     <= eq_tag[JT_STYPE_LSB+:STYPE_W];
      frm_s1       <= eq_tag[JT_FRM_LSB+:FRM_W];
      disc_s1      <= eq_tag[JT_DISC_LSB];
      bank_s1      <= in_bank;
      full_cfg_s1  <= |in_cfg[CFG_LDATA_LSB+:CFG_LDATA_W];
    end
    if (valid_s1) begin
      first_s2     <= first_s1;
      last_s2      <= last_s1;
      frame_end_s2 <= frame_end_s1;
      miso_s2      <= miso_s1;
      split_s2     <= split_s1;
      invalid_s2   <= invalid_s1;
      eq_cls_s2    <= eq_cls_s1;
      k_s2         <= k_s1;
      data_s2      <= data_s1;
      sym_s2       <= sym_s1;
      stype_s2     <= stype_s1;
      frm_s2       <= frm_s1;
      disc_s2      <= disc_s1;
      bank_s2      <= bank_s1;
      full_cfg_s2  <= full_cfg_s1;
    end
  end

  // ==========================================================================
  // Cell selection and routing
  // ==========================================================================
  wire is_tdata = (stype_s2 == STYPE_TDATA);
  wire is_tps = is_tdata && (cls_out_cls == CLS_TPS);
  wire to_l1 = (stype_s2 == STYPE_P2) || is_tps;
  wire keep = (cls_out_cls == CLS_DATA) || is_tps;

  // DVB-T partial frames
  reg part_open_q;
  reg [FRM_W-1:0] part_lo_q;
  reg [FRM_W-1:0] part_hi_q;
  wire [FRM_W-1:0] part_from_lo = frm_s2 - part_lo_q;
  wire [FRM_W-1:0] part_span = part_hi_q - part_lo_q;
  wire [FRM_W-1:0] part_from_hi = frm_s2 - part_hi_q;
  wire part_hit = part_open_q && is_tdata && (part_from_lo <= part_span);
  wire part_after = part_open_q && is_tdata && (part_from_hi != {FRM_W{1'b0}})
                    && !part_from_hi[FRM_W-1];

  // first locked frame
  // Lock is declared at the start of the first locked frame, while the frame
  // counter already holds its number. Until a symbol of that frame or a later
  // one arrives, the symbols of earlier frames still in the pipeline are
  // dropped, whatever their bank, because a full configuration committed
  // during acquisition is already in their bank.
  //
  // In the cycle of the rise the number is taken from gi_part_frm directly,
  // because a symbol whose first carrier is at the classifier output in
  // that cycle would otherwise see the wait still clear and leave.
  reg out_en_seen_q;
  reg lock_wait_q;
  reg [FRM_W-1:0] lock_frm_q;
  wire lock_rise = ctl_out_en && !out_en_seen_q;
  wire [FRM_W-1:0] lock_frm = lock_rise ? gi_part_frm : lock_frm_q;
  wire [FRM_W-1:0] from_lock = frm_s2 - lock_frm;
  wire lock_reached = !(lock_wait_q || lock_rise) || !from_lock[FRM_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_en_seen_q <= 1'b0;
      lock_wait_q   <= 1'b0;
      lock_frm_q    <= {FRM_W{1'b0}};
    end else begin
      out_en_seen_q <= ctl_out_en;
      if (lock_rise) begin
        lock_wait_q <= 1'b1;
        lock_frm_q  <= gi_part_frm;
      end else if (beat_s2 && first_s2 && lock_reached) begin
        lock_wait_q <= 1'b0;
      end
    end
  end

  // Output enable is taken once per symbol, so a symbol leaves whole or not
  // at all. A symbol of the acquisition configuration (no data symbols in
  // its frame) never leaves as data, even when lock is declared while it is
  // still in the pipeline.
  reg out_en_q;
  wire out_en_cfg = ctl_out_en && full_cfg_s2 && lock_reached;
  wire out_en = first_s2 ? (out_en_cfg && !part_hit) : out_en_q;
  wire sym_start = beat_s2 && first_s2;
  wire part_drop = sym_start && out_en_cfg && part_hit;
  wire to_data_sym = (stype_s2 != STYPE_P2);
  wire to_l1_sym = (stype_s2 == STYPE_P2) || is_tdata;
  wire pass = beat_s2 && keep && (to_l1 || out_en);
  wire pass_l1 = pass && to_l1;
  wire pass_data = pass && !to_l1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_open_q <= 1'b0;
      part_lo_q   <= {FRM_W{1'b0}};
      part_hi_q   <= {FRM_W{1'b0}};
    end else if (ctl_restart) begin
      part_open_q <= 1'b0;
    end else if (gi_part_start) begin
      // a pulse while the range is open joins the frames between
      part_open_q <= 1'b1;
      part_hi_q   <= gi_part_frm;
      if (!part_open_q || (sym_start && part_after)) part_lo_q <= gi_part_frm;
    end else if (sym_start && part_after) begin
      part_open_q <= 1'b0;
    end
  end

  // discontinuity flag of each port
  // A flag whose symbol puts no cell on a port is held for the next symbol
  // that leaves on that port, so that no break is lost. A demapper-port
  // symbol dropped here is itself a break on that port.
  reg  disc_l1_pend_q;
  reg  disc_data_pend_q;
  reg  disc_l1_sym_q;
  reg  disc_data_sym_q;
  wire disc_l1_now = disc_l1_pend_q || disc_s2;
  wire disc_data_now = disc_data_pend_q || disc_s2;
  wire disc_l1 = first_s2 ? disc_l1_now : disc_l1_sym_q;
  wire disc_data = first_s2 ? disc_data_now : disc_data_sym_q;
  wire data_leaves = out_en && to_data_sym;
  wire disc_leaves = (disc_l1_now && to_l1_sym) || (disc_data_now && data_leaves);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disc_l1_pend_q   <= 1'b0;
      disc_data_pend_q <= 1'b0;
      disc_l1_sym_q    <= 1'b0;
      disc_data_sym_q  <= 1'b0;
    end else if (ctl_restart) begin
      // Set both, because the restart drops the symbols in flight on either
      // port and can cut one that has partly left.
      disc_l1_pend_q   <= 1'b1;
      disc_data_pend_q <= 1'b1;
      disc_l1_sym_q    <= 1'b0;
      disc_data_sym_q  <= 1'b0;
    end else if (sym_start) begin
      disc_l1_pend_q   <= disc_l1_now && !to_l1_sym;
      disc_data_pend_q <= to_data_sym ? !out_en : disc_data_now;
      disc_l1_sym_q    <= disc_l1_now;
      disc_data_sym_q  <= disc_data_now;
    end
  end

  reg  [CIDX_W-1:0] cidx_l1_q;
  reg  [CIDX_W-1:0] cidx_data_q;
  wire [CIDX_W-1:0] cidx_l1 = first_s2 ? {CIDX_W{1'b0}} : cidx_l1_q;
  wire [CIDX_W-1:0] cidx_data = first_s2 ? {CIDX_W{1'b0}} : cidx_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_en_q    <= 1'b0;
      cidx_l1_q   <= {CIDX_W{1'b0}};
      cidx_data_q <= {CIDX_W{1'b0}};
    end else if (beat_s2) begin
      out_en_q    <= out_en;
      cidx_l1_q   <= cidx_l1 + {{(CIDX_W - 1) {1'b0}}, pass_l1};
      cidx_data_q <= cidx_data + {{(CIDX_W - 1) {1'b0}}, pass_data};
    end
  end

  wire [OUT_USER_W-1:0] user_common = {
    {(OUT_USER_W - OU_SPLIT_LSB - 1) {1'b0}},
    split_s2,
    invalid_s2,
    miso_s2,
    1'b0,
    frm_s2,
    stype_s2,
    sym_s2,
    {CIDX_W{1'b0}}
  };
  wire [OUT_USER_W-1:0] user_disc_l1 = {
    {(OUT_USER_W - OU_DISC_LSB - 1) {1'b0}}, disc_l1, {OU_DISC_LSB{1'b0}}
  };
  wire [OUT_USER_W-1:0] user_disc_data = {
    {(OUT_USER_W - OU_DISC_LSB - 1) {1'b0}}, disc_data, {OU_DISC_LSB{1'b0}}
  };
  wire [CELL_LEN_W-1:0] cell_l1 = {
    user_common | user_disc_l1 | {{(OUT_USER_W - CIDX_W) {1'b0}}, cidx_l1}, data_s2
  };
  wire [CELL_LEN_W-1:0] cell_data = {
    user_common | user_disc_data | {{(OUT_USER_W - CIDX_W) {1'b0}}, cidx_data}, data_s2
  };

  // ==========================================================================
  // Last-cell holds
  // ==========================================================================
  // Each route keeps its newest cell back until the next cell of the route or
  // the symbol end shows whether it closes the symbol, so TLAST is exact.
  wire push_l1;
  wire push_l1_last;
  wire [CELL_LEN_W-1:0] hold_l1;
  wire hold_l1_valid;
  wire push_data;
  wire push_data_last;
  wire [CELL_LEN_W-1:0] hold_data;
  wire hold_data_valid;

  bol_cell_hold #(
      .WIDTH(CELL_LEN_W)
  ) u_hold_l1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (ctl_restart),
      .in_valid  (pass_l1),
      .in_first  (beat_s2 && first_s2),
      .in_last   (beat_s2 && last_s2),
      .in_cell   (cell_l1),
      .hold_valid(hold_l1_valid),
      .hold_cell (hold_l1),
      .push      (push_l1),
      .push_last (push_l1_last)
  );

  bol_cell_hold #(
      .WIDTH(CELL_LEN_W)
  ) u_hold_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (ctl_restart),
      .in_valid  (pass_data),
      .in_first  (beat_s2 && first_s2),
      .in_last   (beat_s2 && last_s2),
      .in_cell   (cell_data),
      .hold_valid(hold_data_valid),
      .hold_cell (hold_data),
      .push      (push_data),
      .push_last (push_data_last)
  );

  // ==========================================================================
  // Output FIFO, up to two writes a cycle
  // ==========================================================================
  reg [ENTRY_W-1:0] fifo_q[0:FIFO_DEPTH-1];
  reg [FIFO_AW-1:0] wr_ptr_q;
  reg [FIFO_AW-1:0] rd_ptr_q;
  reg [FIFO_AW:0] count_q;

  wire [ENTRY_W-1:0] entry_l1 = {1'b1, push_l1_last, hold_l1};
  wire [ENTRY_W-1:0] entry_data = {1'b0, push_data_last, hold_data};
  wire [ENTRY_W-1:0] entry_a = push_l1 ? entry_l1 : entry_data;
  wire write_a = push_l1 || push_data;
  wire write_b = push_l1 && push_data;
  wire [FIFO_AW-1:0] wr_ptr_b = wr_ptr_q + 1'b1;
  wire pop = co_valid && co_ready;
  wire [FIFO_AW:0] n_write = {{FIFO_AW{1'b0}}, write_a} + {{FIFO_AW{1'b0}}, write_b};

  always @(posedge clk) begin
    if (write_a) fifo_q[wr_ptr_q] <= entry_a;
    if (write_b) fifo_q[wr_ptr_b] <= entry_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {FIFO_AW{1'b0}};
      rd_ptr_q <= {FIFO_AW{1'b0}};
      count_q  <= {(FIFO_AW + 1) {1'b0}};
    end else if (ctl_restart) begin
      rd_ptr_q <= wr_ptr_q;
      count_q  <= {(FIFO_AW + 1) {1'b0}};
    end else begin
      wr_ptr_q <= wr_ptr_q + n_write[FIFO_AW-1:0];
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      count_q <= count_q + n_write - {{FIFO_AW{1'b0}}, pop};
    end
  end

  // Every beat in flight and every held cell becomes at most one entry, so
  // accepting only while they all fit means the FIFO never overflows.
  wire [FIFO_AW:0] in_flight = {{FIFO_AW{1'b0}}, valid_s1} + {{FIFO_AW{1'b0}}, valid_s2}
                             + {{FIFO_AW{1'b0}}, hold_l1_valid} + {{FIFO_AW{1'b0}}, hold_data_valid};
  wire eq_room = (count_q + in_flight) < FIFO_DEPTH[FIFO_AW:0];
  assign eq_ready = eq_room || (eq_valid && !in_current);

  wire [ENTRY_W-1:0] head = fifo_q[rd_ptr_q];
  // the restart empties the FIFO, and its head is not offered in that cycle
  assign co_valid = (count_q != {(FIFO_AW + 1) {1'b0}}) && !ctl_restart;
  assign co_data  = head[0+:OUT_DATA_W];
  assign co_user  = head[OUT_DATA_W+:OUT_USER_W];
  assign co_last  = head[E_LAST];
  assign co_l1    = head[E_L1];

  // ==========================================================================
  // Frame completion and discontinuity
  // ==========================================================================
  reg              frame_open_q;
  reg  [FRM_W-1:0] frame_q;
  reg              frame_bank_q;
  wire             newer_frame = beat_s2 && first_s2 && frame_open_q && (frm_s2 != frame_q);
  wire             frame_end = beat_s2 && frame_end_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q         <= 1'b0;
      frame_q              <= {FRM_W{1'b0}};
      frame_bank_q         <= 1'b0;
      cell_frame_done      <= 1'b0;
      cell_frame_done_bank <= 1'b0;
      cell_ev_discont      <= 1'b0;
      cell_part_drop       <= 1'b0;
    end else begin
      cell_frame_done <= newer_frame || frame_end;
      cell_ev_discont <= sym_start && disc_leaves;
      cell_part_drop  <= part_drop;
      if (newer_frame) cell_frame_done_bank <= frame_bank_q;
      else if (frame_end) cell_frame_done_bank <= bank_s2;
      if (ctl_restart) begin
        frame_open_q <= 1'b0;
      end else if (beat_s2 && first_s2) begin
        frame_open_q <= !frame_end;
        frame_q      <= frm_s2;
        frame_bank_q <= bank_s2;
      end else if (frame_end) begin
        frame_open_q <= 1'b0;
      end
    end
  end

endmodule
