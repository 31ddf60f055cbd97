// ============================================================================
// bol_csr_chan.v : channel registers, banks and events
// ============================================================================
`include "bol_ports.vh"

module bol_csr_chan #(
    parameter MAX_FFT_LOG2 = 15
) (
    input wire clk,
    input wire rst_n,

    // register access, shared by all channels
    input  wire [ 6:0] acc_word,
    input  wire        acc_write,
    input  wire [31:0] acc_wdata,
    input  wire [ 3:0] acc_strb,
    input  wire        acc_wr_en,
    output reg  [31:0] acc_rdata,
    output reg         acc_err,

    // frame and bank events
    input wire            gi_frame_start,
    input wire            ctl_acq,
    input wire            ctl_cfg_wait,
    input wire [     1:0] ctl_gen,
    input wire            cell_frame_done,
    // Either bank value releases the non-current bank, see below; the port
    // is kept for the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire            cell_frame_done_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [    15:0] ch_ev,
    input wire            fft_deadline,
    input wire            tbl_timeout,
    input wire [     1:0] cap_done,
    input wire [8*64-1:0] ch_stat,

    // symbols downstream of the FFT
    input wire dat_room,
    input wire ce_valid,
    input wire ce_beat,
    input wire ce_last,
    input wire eq_beat,
    input wire eq_last,

    // configuration and control
    output wire [`BOL_BANKS_W-1:0] cfg_banks,
    output wire               cfg_cur,
    output wire [`BOL_CTL_W-1:0] ctl_vec,
    output reg                restart,
    output reg                cfg_loaded,
    output wire               drained,
    output wire               run,
    output wire [        7:0] wbank_used,
    output wire               tbl_open,
    output wire [        1:0] list_free,
    output wire               irq_pend
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  // ==========================================================================
  // Word map
  // ==========================================================================
  localparam [6:0] W_CFG_LAST = 7'd11;
  localparam [6:0] W_CTRL = 7'd16;
  localparam [6:0] W_COMMIT = 7'd17;
  localparam [6:0] W_EQCFG = 7'd44;
  localparam [6:0] W_IRQEN = 7'd45;
  localparam [6:0] W_IRQST = 7'd46;
  localparam [6:0] W_TALIGN = 7'd47;
  localparam [6:0] W_STATE = 7'd48;
  localparam [6:0] W_EVCNT = 7'd56;
  localparam [6:0] W_EVLAST = 7'd63;
  localparam [6:0] W_UNIT = 7'd64;
  localparam [6:0] W_UNITLAST = 7'd79;

  localparam IRQ_W = EV_W + 3;
  localparam CNT_W = 16;
  localparam [4:0] MAX_LOG2 = MAX_FFT_LOG2[4:0];
  localparam [CFG_NP2_W-1:0] NP2_MAX = 16;
  localparam [SYM_W:0] FRAME_MAX = 1 << SYM_W;

  localparam [CFG_W-1:0] CFG_RESET = {
    {(CFG_W - 96) {1'b0}}, 32'h0000_0103, 32'h0000_0000, 32'h0000_0014
  };

  // ==========================================================================
  // Field masks and legal values
  // ==========================================================================
  function [31:0] cfg_mask;
    input [3:0] index;
    begin
      case (index)
        4'd0:    cfg_mask = 32'h0007_FFFF;
        4'd1:    cfg_mask = 32'h0000_1FFF;
        4'd2:    cfg_mask = 32'h0000_7FFF;
        4'd3:    cfg_mask = 32'hFF01_FFFF;
        4'd4:    cfg_mask = 32'h0000_7FFF;
        4'd5:    cfg_mask = 32'h00FF_FFFF;
        4'd6:    cfg_mask = 32'hFFFF_FFFF;
        4'd7:    cfg_mask = 32'hFFFF_FFFF;
        4'd8:    cfg_mask = 32'h0000_07FF;
        4'd9:    cfg_mask = 32'h7FFF_7FFF;
        4'd10:   cfg_mask = 32'h0000_7FFF;
        4'd11:   cfg_mask = 32'hFFFF_FFFF;
        default: cfg_mask = 32'h0000_0000;
      endcase
    end
  endfunction

  function [31:0] ctl_mask;
    input [4:0] index;
    begin
      case (index)
        5'd0:                                                   ctl_mask = 32'h0000_0001;
        5'd3, 5'd5, 5'd7, 5'd8, 5'd12, 5'd24, 5'd27:            ctl_mask = 32'h0000_FFFF;
        5'd2, 5'd4, 5'd6, 5'd11, 5'd25:                         ctl_mask = 32'hFFFF_FFFF;
        5'd9:                                                   ctl_mask = 32'h00FF_FFFF;
        5'd10:                                                  ctl_mask = 32'h0000_03FF;
        5'd13, 5'd14, 5'd15, 5'd16, 5'd17, 5'd18, 5'd19, 5'd20: ctl_mask = 32'h0001_FFFF;
        5'd21:                                                  ctl_mask = 32'h000F_FFFF;
        5'd22:                                                  ctl_mask = 32'h00F1_1FFF;
        5'd23:                                                  ctl_mask = 32'h07FF_FFFF;
        5'd26:                                                  ctl_mask = 32'h0000_00FF;
        5'd28:                                                  ctl_mask = 32'h0000_000F;
        default:                                                ctl_mask = 32'h0000_0000;
      endcase
    end
  endfunction

  // FFT size, pilot spacings, P2 count, frame length, hypothesis count and
  // CP search range
  function cfg_legal;
    input [3:0] index;
    input [16:0] value;
    reg [4:0] log2;
    reg [5:0] dx;
    reg [4:0] dy;
    reg [CFG_NP2_W-1:0] np2;
    reg [SYM_W:0] frame_len;
    begin
      log2 = {1'b0, value[CFG_LOG2_LSB+:CFG_LOG2_W]};
      dx = value[(CFG_DX_LSB-64)+:CFG_DX_W];
      dy = value[(CFG_DY_LSB-64)+:CFG_DY_W];
      np2 = value[(CFG_NP2_LSB-96)+:CFG_NP2_W];
      frame_len = {{(SYM_W + 1 - CFG_NP2_W) {1'b0}}, np2}
                + {{(SYM_W + 1 - CFG_LDATA_W) {1'b0}}, value[(CFG_LDATA_LSB-96)+:CFG_LDATA_W]};
      case (index)
        4'd0: cfg_legal = (log2 >= 5'd10) && (log2 <= MAX_LOG2);
        4'd2:
        cfg_legal = (dx != 6'd0) && (dx <= 6'd32) && (dy != 5'd0) && ((dy & (dy - 5'd1)) == 5'd0);
        4'd3: cfg_legal = (np2 <= NP2_MAX) && (frame_len <= FRAME_MAX);
        default: cfg_legal = 1'b1;
      endcase
    end
  endfunction

  function ctl_legal;
    input [4:0] index;
    input [3:0] gin;
    input [6:0] cprng;
    begin
      case (index)
        5'd21:   ctl_legal = (gin <= 4'd8);
        5'd23:   ctl_legal = (cprng <= 7'd64);
        default: ctl_legal = 1'b1;
      endcase
    end
  endfunction

  // ==========================================================================
  // Access decode
  // ==========================================================================
  wire [31:0] acc_bytes = {{8{acc_strb[3]}}, {8{acc_strb[2]}}, {8{acc_strb[1]}}, {8{acc_strb[0]}}};
  wire [3:0] cfg_index = acc_word[3:0];
  wire [4:0] ctl_index = acc_word[4:0] - 5'd16;
  wire acc_cfg = (acc_word <= W_CFG_LAST);
  wire acc_ctl = (acc_word >= W_CTRL) && (acc_word <= W_EQCFG) && (acc_word != W_COMMIT);
  wire acc_evcnt = (acc_word >= W_EVCNT) && (acc_word <= W_EVLAST);
  wire acc_unit = (acc_word >= W_UNIT) && (acc_word <= W_UNITLAST);
  wire acc_ro = (acc_word == W_STATE) || acc_unit;
  wire acc_mapped = acc_cfg || acc_ctl || acc_evcnt || acc_ro || (acc_word == W_COMMIT) ||
                    (acc_word == W_IRQEN) || (acc_word == W_IRQST) || (acc_word == W_TALIGN);

  reg [CFG_W-1:0] pend_q;
  reg [CTL_W-1:0] ctl_q;
  reg commit_q;

  // padded to the sixteen words a 4-bit index names
  wire [16*32-1:0] pend_words = {{(16 * 32 - CFG_W) {1'b0}}, pend_q};
  wire [31:0] cfg_old = pend_words[{cfg_index, 5'd0}+:32];
  wire [31:0] cfg_new = ((cfg_old & ~acc_bytes) | (acc_wdata & acc_bytes)) & cfg_mask(cfg_index);
  wire [31:0] ctl_old = ctl_q[{ctl_index, 5'd0}+:32];
  wire [31:0] ctl_new = ((ctl_old & ~acc_bytes) | (acc_wdata & acc_bytes)) & ctl_mask(ctl_index);

  always @(*) begin
    acc_err = 1'b0;
    if (!acc_mapped) acc_err = 1'b1;
    else if (acc_write) begin
      if (acc_ro) acc_err = 1'b1;
      else if (acc_cfg) acc_err = commit_q || !cfg_legal(cfg_index, cfg_new[16:0]);
      else if (acc_ctl)
        acc_err = !ctl_legal(
          ctl_index, ctl_new[(CTL_GIN_LSB-32*21)+:4], ctl_new[(CTL_CPRNG_LSB-32*23)+:7]
        );
    end
  end

  wire wr_cfg = acc_wr_en && acc_cfg;
  wire wr_ctl = acc_wr_en && acc_ctl;
  wire wr_commit = acc_wr_en && (acc_word == W_COMMIT) && acc_strb[0] && acc_wdata[0];
  wire wr_irqen = acc_wr_en && (acc_word == W_IRQEN);
  wire wr_irqst = acc_wr_en && (acc_word == W_IRQST);
  wire wr_evcnt = acc_wr_en && acc_evcnt;
  wire wr_talign = acc_wr_en && (acc_word == W_TALIGN);

  // ==========================================================================
  // Pending copy and control registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= CFG_RESET;
    end else if (wr_cfg) begin
      pend_q[{cfg_index, 5'd0}+:32] <= cfg_new;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_q <= {CTL_W{1'b0}};
    end else if (wr_ctl) begin
      ctl_q[{ctl_index, 5'd0}+:32] <= ctl_new;
    end
  end

  // the sequence bit tells the guard-interval unit that a new request came
  reg [31:0] talign_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      talign_q <= 32'd0;
    end else if (wr_talign) begin
      talign_q <= {
        ~talign_q[31], (talign_q[30:0] & ~acc_bytes[30:0]) | (acc_wdata[30:0] & acc_bytes[30:0])
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) restart <= 1'b0;
    else restart <= acc_wr_en && (acc_word == W_CTRL) && acc_strb[0] && acc_wdata[1];
  end

  assign run = ctl_q[CTL_RUN_LSB];

  // ==========================================================================
  // Symbols downstream of the FFT
  // ==========================================================================
  // Counts the symbols that have left the channel estimator but whose last
  // carrier has not yet entered the cell mapper. With the estimator's room
  // rule after a restart (every slot free) this tells that no symbol of the
  // channel still reads a configuration bank or a post-FFT table.
  localparam FLIGHT_W = 3;
  reg  [FLIGHT_W-1:0] flight_q;
  wire                flight_in = ce_beat && ce_last;
  wire                flight_out = eq_beat && eq_last && (flight_q != {FLIGHT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flight_q <= {FLIGHT_W{1'b0}};
    else if (flight_in && !flight_out) flight_q <= flight_q + 1'b1;
    else if (flight_out && !flight_in) flight_q <= flight_q - 1'b1;
  end

  assign drained = dat_room && !ce_valid && (flight_q == {FLIGHT_W{1'b0}});

  // ==========================================================================
  // Active banks
  // ==========================================================================
  reg  [CFG_W-1:0] bank0_q;
  reg  [CFG_W-1:0] bank1_q;
  reg              cur_q;
  reg              other_busy_q;
  reg              acq_q;
  reg              wait_q;
  reg  [GEN_W-1:0] gen_q;
  reg              quiet_q;

  wire             bank_load = commit_q && !other_busy_q && (gi_frame_start || ctl_acq);

  // From a restart until the control unit waits for its configuration no
  // symbol of the new generation exists, and windows stay held until the
  // acquisition load. In that time, and while it waits, the older bank is
  // freed once the older symbols have drained.
  wire             quiet_set = (ctl_acq && !acq_q) || (ctl_gen != gen_q);
  wire             drain_free = drained && (quiet_q || ctl_cfg_wait);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank0_q <= CFG_RESET;
      bank1_q <= CFG_RESET;
    end else if (bank_load) begin
      if (cur_q) bank0_q <= pend_q;
      else bank1_q <= pend_q;
    end
  end

  // Any frame-done pulse outside a load frees the non-current bank. A done for
  // the current bank implies, because frames leave in order, that every frame
  // of the older bank has left, so it is released as well.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q        <= 1'b0;
      other_busy_q <= 1'b0;
      commit_q     <= 1'b0;
      cfg_loaded   <= 1'b0;
      acq_q        <= 1'b0;
      wait_q       <= 1'b0;
      gen_q        <= {GEN_W{1'b0}};
      quiet_q      <= 1'b0;
    end else begin
      acq_q      <= ctl_acq;
      wait_q     <= ctl_cfg_wait;
      gen_q      <= ctl_gen;
      cfg_loaded <= bank_load;
      if (quiet_set) quiet_q <= 1'b1;
      else if (ctl_cfg_wait && !wait_q) quiet_q <= 1'b0;
      if (bank_load) begin
        cur_q        <= ~cur_q;
        other_busy_q <= 1'b1;
        commit_q     <= 1'b0;
      end else begin
        if (wr_commit) commit_q <= 1'b1;
        if (drain_free || cell_frame_done) other_busy_q <= 1'b0;
      end
    end
  end

  assign cfg_banks = {bank1_q, bank0_q};
  assign cfg_cur   = cur_q;

  // ==========================================================================
  // Table window in acquisition
  // ==========================================================================
  // The post-FFT tables of a running channel open while the control unit
  // waits for the acquisition configuration and no older symbol is left to
  // read them. They close once a commit is outstanding, because the load may
  // then come in any cycle, and stay closed after the load until the control
  // unit leaves its waiting states.
  // A load up to two cycles before ctl_cfg_wait rises still reaches the
  // control unit in P1_OFFSET, where it is taken, so it counts as well.
  reg load_seen_q;
  reg loaded_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_seen_q   <= 1'b0;
      loaded_late_q <= 1'b0;
    end else begin
      loaded_late_q <= cfg_loaded;
      load_seen_q   <= ctl_cfg_wait && (load_seen_q || bank_load || cfg_loaded || loaded_late_q);
    end
  end

  assign tbl_open = ctl_cfg_wait && !commit_q && !load_seen_q && drained;

  wire [CFG_WBANK_W-1:0] wbank0 = bank0_q[CFG_WBANK_LSB+:CFG_WBANK_W];
  wire [CFG_WBANK_W-1:0] wbank1 = bank1_q[CFG_WBANK_LSB+:CFG_WBANK_W];
  wire [CFG_WBANK_W-1:0] wbankp = pend_q[CFG_WBANK_LSB+:CFG_WBANK_W];
  // P2 symbols read the bank after the one selected, so both count as used
  wire [CFG_WBANK_W-1:0] wbank0_p2 = wbank0 + 1'b1;
  wire [CFG_WBANK_W-1:0] wbank1_p2 = wbank1 + 1'b1;
  wire [CFG_WBANK_W-1:0] wbankp_p2 = wbankp + 1'b1;
  assign wbank_used = (8'd1 << wbank0) | (8'd1 << wbank1) | (8'd1 << wbankp)
                    | (8'd1 << wbank0_p2) | (8'd1 << wbank1_p2) | (8'd1 << wbankp_p2);

  // ==========================================================================
  // Event counters
  // ==========================================================================
  wire [      EV_W-1:0] ev_in = ch_ev | ({{(EV_W - 1) {1'b0}}, fft_deadline} << EV_DEADLINE);
  reg  [EV_W*CNT_W-1:0] evcnt_q;
  reg  [          15:0] tout_cnt_q;
  wire [           2:0] evcnt_word = acc_word[2:0];

  // A clear and an event in the same cycle leave the counter at zero.
  genvar ev;
  generate
    for (ev = 0; ev < EV_W; ev = ev + 1) begin : g_evcnt
      localparam [31:0] WORD_FULL = ev / 2;
      localparam [2:0] WORD = WORD_FULL[2:0];
      localparam HIGH = ev % 2;
      wire clear = wr_evcnt && (evcnt_word == WORD) &&
                   ((HIGH != 0) ? (|acc_strb[3:2]) : (|acc_strb[1:0]));
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) evcnt_q[ev*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        else if (clear) evcnt_q[ev*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        else if (ev_in[ev] && !(&evcnt_q[ev*CNT_W+:CNT_W]))
          evcnt_q[ev*CNT_W+:CNT_W] <= evcnt_q[ev*CNT_W+:CNT_W] + 1'b1;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tout_cnt_q <= 16'd0;
    else if (tbl_timeout && !(&tout_cnt_q)) tout_cnt_q <= tout_cnt_q + 1'b1;
  end

  // ==========================================================================
  // Interrupt status
  // ==========================================================================
  reg [IRQ_W-1:0] irqen_q;
  reg [IRQ_W-1:0] irqst_q;
  wire [IRQ_W-1:0] irq_set = {cap_done, tbl_timeout, ev_in};
  wire [IRQ_W-1:0] irq_clr = wr_irqst ? (acc_wdata[IRQ_W-1:0] & acc_bytes[IRQ_W-1:0]) : {IRQ_W{1'b0}};
  wire [IRQ_W-1:0] irqen_new = (irqen_q & ~acc_bytes[IRQ_W-1:0]) | (acc_wdata[IRQ_W-1:0] & acc_bytes[IRQ_W-1:0]);

  // a new event wins over a clear in the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irqen_q <= {IRQ_W{1'b0}};
      irqst_q <= {IRQ_W{1'b0}};
    end else begin
      if (wr_irqen) irqen_q <= irqen_new;
      irqst_q <= (irqst_q & ~irq_clr) | irq_set;
    end
  end

  assign irq_pend = |(irqst_q & irqen_q);

  // ==========================================================================
  // Control vector
  // ==========================================================================
  assign ctl_vec = {
    talign_q,
    {(32 - IRQ_W) {1'b0}},
    irqst_q,
    {(32 - IRQ_W) {1'b0}},
    irqen_q,
    ctl_q[29*32-1:2*32],
    31'd0,
    commit_q,
    ctl_q[31:0]
  };

  // ==========================================================================
  // Read data
  // ==========================================================================
  wire [1:0] bank_busy = cur_q ? {1'b1, other_busy_q} : {other_busy_q, 1'b1};

  // a continual-pilot list is written only for a free bank with no commit
  assign list_free = ~bank_busy & {2{!commit_q}};
  wire [31:0] state_word = {
    tout_cnt_q, 2'd0, tbl_open, ctl_acq, commit_q, bank_busy, cur_q, ch_stat[ST_CTL*STAT_W+:8]
  };
  wire [3:0] unit_word = acc_word[3:0];

  always @(*) begin
    acc_rdata = 32'd0;
    if (acc_cfg) acc_rdata = pend_words[{cfg_index, 5'd0}+:32];
    else if (acc_ctl) acc_rdata = ctl_q[{ctl_index, 5'd0}+:32];
    else if (acc_word == W_COMMIT) acc_rdata = {31'd0, commit_q};
    else if (acc_word == W_IRQEN) acc_rdata = {{(32 - IRQ_W) {1'b0}}, irqen_q};
    else if (acc_word == W_IRQST) acc_rdata = {{(32 - IRQ_W) {1'b0}}, irqst_q};
    else if (acc_word == W_TALIGN) acc_rdata = talign_q;
    else if (acc_word == W_STATE) acc_rdata = state_word;
    else if (acc_evcnt) acc_rdata = evcnt_q[{evcnt_word, 5'd0}+:32];
    else if (acc_unit) acc_rdata = ch_stat[{unit_word, 5'd0}+:32];
  end

endmodule
