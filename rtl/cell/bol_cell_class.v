// ============================================================================
// bol_cell_class.v : carrier classifier with its carrier flag table
// ============================================================================
`include "bol_ports.vh"

module bol_cell_class #(
    parameter MAX_FFT_LOG2 = 15,
    parameter READ_PORT    = 0
) (
    input wire clk,
    input wire rst_n,

    // table bus
    input  wire        tbl_req,
    input  wire        tbl_we,
    input  wire [ 3:0] tbl_id,
    // upper address bits are not needed at this table size
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [14:0] tbl_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] tbl_wdata,
    output wire        tbl_ack,
    output wire [31:0] tbl_rdata,

    // carriers in
    input wire                cls_in_valid,
    input wire                cls_in_first,
    input wire signed [ 15:0] cls_in_k,
    input wire        [  2:0] cls_in_stype,
    input wire                cls_in_bank,
    // only the low symbol bits and the fields of the classifier are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        [ 11:0] cls_in_sym,
    input wire        [`BOL_CFG_W-1:0] cls_in_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // class out
    output reg               cls_out_valid,
    output reg        [ 2:0] cls_out_cls,
    output reg signed [15:0] cls_out_k
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam FLAG_DEPTH = 1 << (MAX_FFT_LOG2 - 3);
  localparam FLAG_AW = MAX_FFT_LOG2 - 3;
  localparam CPL_DEPTH = 1 << (MAX_FFT_LOG2 - 5);
  localparam CPL_AW = MAX_FFT_LOG2 - 5;
  localparam PERIOD_W = CFG_DX_W + CFG_DY_W;

  // ==========================================================================
  // Table port
  // ==========================================================================
  wire tbl_hit = tbl_req && (tbl_id == TBL_CFLAG);
  wire list_hit = tbl_req && (tbl_id == TBL_CPL);
  wire list_bank = tbl_addr[CPL_AW];
  reg  tbl_ack_q;
  reg  ack_list_q;
  reg  ack_bank_q;
  // The answering copy waits for a cell beat that is reading the flag RAM, so
  // a beat still draining when the channel stops keeps its flags. The other
  // copies write at once because the request ends with the answering copy's
  // acknowledge, and every copy must take the write.
  reg  valid_s1;
  wire beat_busy = cls_in_valid || valid_s1;
  wire tbl_start = tbl_hit && !tbl_ack_q && !beat_busy;
  wire tbl_write = (READ_PORT != 0) ? (tbl_start && tbl_we) : (tbl_hit && tbl_we);
  wire tbl_read = (READ_PORT != 0) && tbl_start && !tbl_we;
  wire tbl_take = tbl_write || tbl_read;

  // The register block admits a list access only for a free bank, which no
  // symbol reads, so a list access never waits for the walk.
  wire list_start = list_hit && !tbl_ack_q;
  wire list_write = list_start && tbl_we;
  wire list_read = (READ_PORT != 0) && list_start && !tbl_we;
  wire list_take = list_write || list_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_ack_q  <= 1'b0;
      ack_list_q <= 1'b0;
      ack_bank_q <= 1'b0;
    end else begin
      tbl_ack_q  <= (READ_PORT != 0) && (tbl_start || list_start);
      ack_list_q <= list_start;
      ack_bank_q <= list_bank;
    end
  end

  wire [31:0] flag_word;

  // list words of both banks, the answered one by the bank of the request
  wire [CPL_W-1:0] list_word[0:1];
  wire [CPL_W-1:0] list_answer = ack_bank_q ? list_word[1] : list_word[0];

  assign tbl_ack = tbl_ack_q;
  assign tbl_rdata = !tbl_ack_q ? 32'd0
                   : ack_list_q ? {{(32 - CPL_W){1'b0}}, list_answer}
                   : flag_word;

  // ==========================================================================
  // Carrier flag table
  // ==========================================================================
  wire [FLAG_AW-1:0] flag_addr = tbl_take ? tbl_addr[FLAG_AW-1:0] : cls_in_k[FLAG_AW+2:3];

  bol_ram_sp #(
      .DEPTH(FLAG_DEPTH),
      .WIDTH(32)
  ) u_flags (
      .clk  (clk),
      .ce   (tbl_take || cls_in_valid),
      .we   (tbl_write),
      .addr (flag_addr),
      .wdata(tbl_wdata),
      .rdata(flag_word)
  );

  // ==========================================================================
  // Continual-pilot lists, one RAM a configuration bank
  // ==========================================================================
  // The walk reads entry 0 of the symbol's list at its first beat and the
  // next entry in the cycle in which a beat in s1 reaches the current one,
  // so the entry at the RAM output always belongs to the beat entering s1.
  reg  [CPL_AW:0] walk_index_q;
  wire            walk_advance;
  reg             walk_bank_q;
  wire            walk_first = cls_in_valid && cls_in_first;
  wire            walk_bank = walk_first ? cls_in_bank : walk_bank_q;
  wire            walk_read = walk_first || walk_advance;
  wire [CPL_AW:0] walk_addr = walk_first ? {(CPL_AW + 1) {1'b0}} : walk_index_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_bank_q <= 1'b0;
    else if (walk_first) walk_bank_q <= cls_in_bank;
  end

  // Written bits, cleared by reset only. A list whose entry 0 was never
  // written reads as empty, because the RAM itself is not reset.
  reg [1:0] list_valid_q;

  wire list_entry0 = list_write && (tbl_addr[CPL_AW-1:0] == {CPL_AW{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) list_valid_q <= 2'b00;
    else if (list_entry0) list_valid_q[list_bank] <= 1'b1;
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_list
      wire table_here = list_take && (list_bank == bank);
      wire walk_here = walk_read && (walk_bank == bank) && !walk_addr[CPL_AW];

      bol_ram_sp #(
          .DEPTH(CPL_DEPTH),
          .WIDTH(CPL_W)
      ) u_list (
          .clk  (clk),
          .ce   (table_here || walk_here),
          .we   (table_here && tbl_we),
          .addr (table_here ? tbl_addr[CPL_AW-1:0] : walk_addr[CPL_AW-1:0]),
          .wdata(tbl_wdata[CPL_W-1:0]),
          .rdata(list_word[bank])
      );
    end
  endgenerate

  // pointer of the entry at the RAM output, past the end once the list ran out
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_index_q <= {(CPL_AW + 1) {1'b0}};
    else if (walk_read) walk_index_q <= walk_addr;
  end

  wire [CPL_W-1:0] entry = walk_bank_q ? list_word[1] : list_word[0];
  wire entry_live = list_valid_q[walk_bank_q] && !walk_index_q[CPL_AW] && !entry[CPL_END_BIT];
  wire signed [K_W-1:0] entry_k = $signed({{(K_W - CPL_END_BIT) {1'b0}}, entry[CPL_END_BIT-1:0]});

  // ==========================================================================
  // Stage 1: symbol fields and carrier position
  // ==========================================================================
  reg signed [K_W-1:0] k_s1;
  reg [STYPE_W-1:0] stype_s1;
  reg [CFG_DX_W-1:0] dx_s1;
  reg [PERIOD_W-1:0] period_s1;
  reg [PERIOD_W-1:0] sp_phase_s1;
  reg [CFG_P2DX_W-1:0] p2dx_s1;
  reg [CFG_KTOT_W-1:0] ktot_s1;
  reg rt_en_s1;
  reg list_on_s1;

  wire [CFG_DX_W-1:0] cfg_dx = cls_in_cfg[CFG_DX_LSB+:CFG_DX_W];
  wire [CFG_DY_W-1:0] cfg_dy = cls_in_cfg[CFG_DY_LSB+:CFG_DY_W];
  wire [CFG_DY_W-1:0] sym_mod_dy = cls_in_sym[CFG_DY_W-1:0] & (cfg_dy - 1'b1);

  // The data-type windows of a T2 acquisition bank come before the pilot
  // pattern is known, so they have no continual pilots.
  wire cfg_ldata = (cls_in_cfg[CFG_LDATA_LSB+:CFG_LDATA_W] != {CFG_LDATA_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1    <= 1'b0;
      k_s1        <= {K_W{1'b0}};
      stype_s1    <= STYPE_P1;
      dx_s1       <= {CFG_DX_W{1'b0}};
      period_s1   <= {PERIOD_W{1'b0}};
      sp_phase_s1 <= {PERIOD_W{1'b0}};
      p2dx_s1     <= {CFG_P2DX_W{1'b0}};
      ktot_s1     <= {CFG_KTOT_W{1'b0}};
      rt_en_s1    <= 1'b0;
      list_on_s1  <= 1'b0;
    end else begin
      valid_s1 <= cls_in_valid;
      if (cls_in_valid) begin
        k_s1 <= cls_in_k;
      end
      if (cls_in_valid && cls_in_first) begin
        stype_s1    <= cls_in_stype;
        dx_s1       <= cfg_dx;
        period_s1   <= cfg_dx * cfg_dy;
        sp_phase_s1 <= cfg_dx * sym_mod_dy;
        p2dx_s1     <= cls_in_cfg[CFG_P2DX_LSB+:CFG_P2DX_W];
        ktot_s1     <= cls_in_cfg[CFG_KTOT_LSB+:CFG_KTOT_W];
        rt_en_s1    <= cls_in_cfg[CFG_RT_LSB];
        list_on_s1  <= cfg_ldata;
      end
    end
  end

  // ==========================================================================
  // Position counters
  // ==========================================================================
  // The counters hold k modulo each period for the previous beat. They are
  // forced to zero at k = 0, so a symbol that starts at a negative label (the
  // CP-check margin) still lands on the right phase.
  reg [PERIOD_W-1:0] sp_count_q;
  reg [CFG_DX_W-1:0] dx_count_q;
  reg [CFG_P2DX_W-1:0] p2_count_q;

  wire at_or_below_zero = (k_s1 <= 0);
  wire [  PERIOD_W-1:0] sp_count = at_or_below_zero ? {PERIOD_W{1'b0}}
                                 : (sp_count_q == period_s1 - 1'b1) ? {PERIOD_W{1'b0}}
                                 : sp_count_q + 1'b1;
  wire [  CFG_DX_W-1:0] dx_count = at_or_below_zero ? {CFG_DX_W{1'b0}}
                                 : (dx_count_q == dx_s1 - 1'b1) ? {CFG_DX_W{1'b0}}
                                 : dx_count_q + 1'b1;
  wire [CFG_P2DX_W-1:0] p2_count = at_or_below_zero ? {CFG_P2DX_W{1'b0}}
                                 : (p2_count_q == p2dx_s1 - 1'b1) ? {CFG_P2DX_W{1'b0}}
                                 : p2_count_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_count_q <= {PERIOD_W{1'b0}};
      dx_count_q <= {CFG_DX_W{1'b0}};
      p2_count_q <= {CFG_P2DX_W{1'b0}};
    end else if (valid_s1) begin
      sp_count_q <= sp_count;
      dx_count_q <= dx_count;
      p2_count_q <= p2_count;
    end
  end

  // ==========================================================================
  // Class decision
  // ==========================================================================
  wire [      3:0] flags = flag_word[{k_s1[2:0], 2'b00}+:4];
  wire             in_band = !k_s1[K_W-1] && (k_s1 < $signed({1'b0, ktot_s1}));
  wire             edge_carrier = (k_s1 == 0) || (k_s1 == $signed({1'b0, ktot_s1}) - 1);
  wire             is_cp = entry_live && (k_s1 == entry_k);
  wire             is_rt = flags[CF_RT] && rt_en_s1;
  wire             is_tps = flags[CF_TPS];
  reg  [CLS_W-1:0] cls_s1;

  // an entry below the label, from a list out of order, is passed as well
  assign walk_advance = valid_s1 && entry_live && (k_s1 >= entry_k);

  always @(*) begin
    cls_s1 = CLS_NULL;
    if (in_band) begin
      case (stype_s1)
        STYPE_P2: begin
          if (edge_carrier || (p2_count == 0)) cls_s1 = CLS_P2P;
          else if (is_rt) cls_s1 = CLS_RT;
          else cls_s1 = CLS_DATA;
        end
        STYPE_FC: begin
          if (edge_carrier || (dx_count == 0)) cls_s1 = CLS_P2P;
          else if (is_rt) cls_s1 = CLS_RT;
          else cls_s1 = CLS_DATA;
        end
        STYPE_DATA: begin
          if (edge_carrier || (sp_count == sp_phase_s1)) cls_s1 = CLS_SP;
          else if (is_cp && list_on_s1) cls_s1 = CLS_CP;
          else if (is_rt) cls_s1 = CLS_RT;
          else cls_s1 = CLS_DATA;
        end
        STYPE_TDATA: begin
          if (edge_carrier || (sp_count == sp_phase_s1)) cls_s1 = CLS_SP;
          else if (is_cp) cls_s1 = CLS_CP;
          else if (is_tps) cls_s1 = CLS_TPS;
          else cls_s1 = CLS_DATA;
        end
        default: cls_s1 = CLS_NULL;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_out_valid <= 1'b0;
      cls_out_cls   <= CLS_NULL;
      cls_out_k     <= {K_W{1'b0}};
    end else begin
      cls_out_valid <= valid_s1;
      if (valid_s1) begin
        cls_out_cls <= cls_s1;
        cls_out_k   <= k_s1;
      end
    end
  end

endmodule
