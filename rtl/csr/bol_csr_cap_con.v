// ============================================================================
// bol_csr_cap_con.v : constellation capture RAM
// ============================================================================
`include "bol_ports.vh"

module bol_csr_cap_con #(
    parameter NCH          = 2,
    parameter MAX_FFT_LOG2 = 15,
    parameter CELL_PART_W  = 16,
    parameter CSI_VALUE_W  = 16,
    parameter CLASS_W      = 3,
    parameter CARRIER_W    = 16,
    parameter TAG_W        = `BOL_TAG_W,
    parameter GENERATION_W = 2
) (
    input wire clk,
    input wire rst_n,

    // control registers
    input  wire        ctrl_wr,
    input  wire [ 3:0] ctrl_strb,
    input  wire [31:0] ctrl_wdata,
    input  wire        k0_wr,
    output wire [31:0] ctrl_rdata,
    output wire [31:0] k0_rdata,
    output wire [31:0] stat_rdata,
    output wire [31:0] tag_rdata,
    input  wire        stat_rd,

    // APB read port, two words a cell
    input  wire [MAX_FFT_LOG2-2:0] rd_word,
    output wire                    rd_legal,
    input  wire                    rd_en,
    output wire [            31:0] rd_data,

    // equalized cells of every channel
    input wire [             NCH-1:0] eq_beat,
    input wire [ NCH*CELL_PART_W-1:0] eq_re,
    input wire [ NCH*CELL_PART_W-1:0] eq_im,
    input wire [ NCH*CSI_VALUE_W-1:0] eq_csi,
    input wire [     NCH*CLASS_W-1:0] eq_cls,
    input wire [   NCH*CARRIER_W-1:0] eq_k,
    input wire [             NCH-1:0] eq_first,
    input wire [             NCH-1:0] eq_last,
    // only the frame, symbol, type and generation fields of the tags are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [       NCH*TAG_W-1:0] eq_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [NCH*GENERATION_W-1:0] ctl_gen,

    output reg [NCH-1:0] cap_done
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam AW = MAX_FFT_LOG2 - 2;
  localparam DEPTH = 1 << AW;
  localparam CNT_W = AW + 1;
  localparam [31:0] DEPTH_FULL = DEPTH;
  localparam [CNT_W-1:0] CNT_FULL = DEPTH_FULL[CNT_W-1:0];
  localparam ENTRY_W = 4 * 16;

  // ==========================================================================
  // Control
  // ==========================================================================
  reg                   armed_q;
  reg                   cont_q;
  reg  [      CH_W-1:0] ch_q;
  reg  [   STYPE_W-1:0] type_q;
  reg                   all_q;
  reg  [     FRM_W-1:0] want_frm_q;
  reg  [     SYM_W-1:0] want_sym_q;
  reg                   match_frm_q;
  reg                   match_sym_q;
  reg  [CFG_CIDX_W-1:0] k0_q;

  wire                  ctrl_byte0 = ctrl_wr && ctrl_strb[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cont_q      <= 1'b0;
      ch_q        <= {CH_W{1'b0}};
      type_q      <= STYPE_DATA;
      all_q       <= 1'b0;
      want_frm_q  <= {FRM_W{1'b0}};
      want_sym_q  <= {SYM_W{1'b0}};
      match_frm_q <= 1'b0;
      match_sym_q <= 1'b0;
      k0_q        <= {CFG_CIDX_W{1'b0}};
    end else begin
      if (ctrl_byte0) begin
        cont_q <= ctrl_wdata[CAP_CONT_LSB];
        ch_q   <= ctrl_wdata[CAP_CH_LSB+:CH_W];
        type_q <= ctrl_wdata[CON_TYPE_LSB+:STYPE_W];
        all_q  <= ctrl_wdata[CON_ALL_LSB];
      end
      if (ctrl_wr && ctrl_strb[1]) want_frm_q <= ctrl_wdata[CON_FRM_LSB+:FRM_W];
      if (ctrl_wr && ctrl_strb[2]) want_sym_q[7:0] <= ctrl_wdata[CON_SYM_LSB+:8];
      if (ctrl_wr && ctrl_strb[3]) begin
        want_sym_q[SYM_W-1:8] <= ctrl_wdata[CON_SYM_LSB+8+:SYM_W-8];
        match_frm_q           <= ctrl_wdata[CON_MFRM_LSB];
        match_sym_q           <= ctrl_wdata[CON_MSYM_LSB];
      end
      if (k0_wr && ctrl_strb[0]) k0_q[7:0] <= ctrl_wdata[7:0];
      if (k0_wr && ctrl_strb[1]) k0_q[CFG_CIDX_W-1:8] <= ctrl_wdata[CFG_CIDX_W-1:8];
    end
  end

  // ==========================================================================
  // Selected channel, registered
  // ==========================================================================
  reg                   in_v_q;
  reg     [ CELL_W-1:0] in_re_q;
  reg     [ CELL_W-1:0] in_im_q;
  reg     [  CSI_W-1:0] in_csi_q;
  reg     [  CLS_W-1:0] in_cls_q;
  reg     [    K_W-1:0] in_k_q;
  reg                   in_first_q;
  reg                   in_last_q;
  reg     [  FRM_W-1:0] in_frm;
  reg     [  SYM_W-1:0] in_sym;
  reg     [STYPE_W-1:0] in_stype;
  reg     [  GEN_W-1:0] in_gen;

  // channel mux as AND-OR, so no select reaches past NCH
  reg                   sel_beat;
  reg     [ CELL_W-1:0] sel_re;
  reg     [ CELL_W-1:0] sel_im;
  reg     [  CSI_W-1:0] sel_csi;
  reg     [  CLS_W-1:0] sel_cls;
  reg     [    K_W-1:0] sel_k;
  reg                   sel_first;
  reg                   sel_last;
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [   JT_W-1:0] sel_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [  GEN_W-1:0] gen_now;
  integer               c;

  always @(*) begin
    sel_beat  = 1'b0;
    sel_re    = {CELL_W{1'b0}};
    sel_im    = {CELL_W{1'b0}};
    sel_csi   = {CSI_W{1'b0}};
    sel_cls   = {CLS_W{1'b0}};
    sel_k     = {K_W{1'b0}};
    sel_first = 1'b0;
    sel_last  = 1'b0;
    sel_tag   = {JT_W{1'b0}};
    gen_now   = {GEN_W{1'b0}};
    for (c = 0; c < NCH; c = c + 1) begin
      if (ch_q == c[CH_W-1:0]) begin
        sel_beat  = eq_beat[c];
        sel_re    = eq_re[c*CELL_W+:CELL_W];
        sel_im    = eq_im[c*CELL_W+:CELL_W];
        sel_csi   = eq_csi[c*CSI_W+:CSI_W];
        sel_cls   = eq_cls[c*CLS_W+:CLS_W];
        sel_k     = eq_k[c*K_W+:K_W];
        sel_first = eq_first[c];
        sel_last  = eq_last[c];
        sel_tag   = eq_tag[c*JT_W+:JT_W];
        gen_now   = ctl_gen[c*GEN_W+:GEN_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_v_q     <= 1'b0;
      in_re_q    <= {CELL_W{1'b0}};
      in_im_q    <= {CELL_W{1'b0}};
      in_csi_q   <= {CSI_W{1'b0}};
      in_cls_q   <= {CLS_W{1'b0}};
      in_k_q     <= {K_W{1'b0}};
      in_first_q <= 1'b0;
      in_last_q  <= 1'b0;
      in_frm     <= {FRM_W{1'b0}};
      in_sym     <= {SYM_W{1'b0}};
      in_stype   <= {STYPE_W{1'b0}};
      in_gen     <= {GEN_W{1'b0}};
    end else begin
      in_v_q     <= sel_beat;
      in_re_q    <= sel_re;
      in_im_q    <= sel_im;
      in_csi_q   <= sel_csi;
      in_cls_q   <= sel_cls;
      in_k_q     <= sel_k;
      in_first_q <= sel_first;
      in_last_q  <= sel_last;
      in_frm     <= sel_tag[JT_FRM_LSB+:FRM_W];
      in_sym     <= sel_tag[JT_SYM_LSB+:SYM_W];
      in_stype   <= sel_tag[JT_STYPE_LSB+:STYPE_W];
      in_gen     <= sel_tag[JT_GEN_LSB+:GEN_W];
    end
  end

  // ==========================================================================
  // Capture decision
  // ==========================================================================
  reg busy_q;
  reg done_q;
  reg cut_q;
  reg [CNT_W-1:0] count_q;
  reg [7:0] seq_q;
  reg [GEN_W-1:0] gen_q;

  wire symbol_ok = (in_stype == type_q) && (in_gen == gen_now) &&
                   (!match_frm_q || (in_frm == want_frm_q)) &&
                   (!match_sym_q || (in_sym == want_sym_q));

  // A control write wins over a beat in its cycle. The read check takes the
  // start before that term, which keeps it free of the write decode.
  // A byte-0 write in the cycle the first beat is on the equalizer bus also
  // cancels the start, because that beat was selected with the old channel.
  reg ctrl_byte0_q;
  wire start_any = armed_q && in_v_q && in_first_q && symbol_ok;
  wire start = start_any && !ctrl_byte0 && !ctrl_byte0_q;

  // the first carrier is taken at the start, so a later K0 write waits for
  // the next capture
  reg [CFG_CIDX_W-1:0] k0_run_q;
  wire [CFG_CIDX_W-1:0] k0_use = start ? k0_q : k0_run_q;
  wire cell_ok = (all_q || (in_cls_q == CLS_DATA)) &&
                 (in_k_q >= {{(K_W - CFG_CIDX_W) {1'b0}}, k0_use});
  wire beat = (start || (busy_q && in_v_q)) && !ctrl_byte0;
  wire abandon = busy_q && (gen_q != gen_now) && !start;
  wire [CNT_W-1:0] count_base = start ? {CNT_W{1'b0}} : count_q;
  wire keep = beat && cell_ok;
  wire store = keep && (count_base != CNT_FULL);
  wire finish = beat && in_last_q;

  // ==========================================================================
  // Write stage
  // ==========================================================================
  reg wr_v_q;
  reg [AW-1:0] wr_addr_q;
  reg [ENTRY_W-1:0] wr_data_q;
  reg fin_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_v_q    <= 1'b0;
      wr_addr_q <= {AW{1'b0}};
      wr_data_q <= {ENTRY_W{1'b0}};
      fin_q     <= 1'b0;
    end else begin
      wr_v_q    <= store;
      wr_addr_q <= count_base[AW-1:0];
      wr_data_q <= {in_k_q, in_csi_q, in_im_q, in_re_q};
      fin_q     <= finish && !abandon;
    end
  end

  // ==========================================================================
  // Capture state
  // ==========================================================================
  reg [  FRM_W-1:0] frm_q;
  reg [  SYM_W-1:0] sym_q;
  reg [STYPE_W-1:0] stype_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q  <= 1'b0;
      ctrl_byte0_q <= 1'b0;
      k0_run_q <= {CFG_CIDX_W{1'b0}};
      busy_q   <= 1'b0;
      done_q   <= 1'b0;
      cut_q    <= 1'b0;
      count_q  <= {CNT_W{1'b0}};
      seq_q    <= 8'd0;
      gen_q    <= {GEN_W{1'b0}};
      frm_q    <= {FRM_W{1'b0}};
      sym_q    <= {SYM_W{1'b0}};
      stype_q  <= {STYPE_W{1'b0}};
      cap_done <= {NCH{1'b0}};
    end else begin
      cap_done <= {NCH{1'b0}};
      ctrl_byte0_q <= ctrl_byte0;
      if (start) k0_run_q <= k0_q;
      if (ctrl_byte0) begin
        armed_q <= ctrl_wdata[CAP_ARM_LSB];
        busy_q  <= 1'b0;
      end else begin
        if (start) begin
          busy_q  <= 1'b1;
          done_q  <= 1'b0;
          cut_q   <= 1'b0;
          gen_q   <= gen_now;
          frm_q   <= in_frm;
          sym_q   <= in_sym;
          stype_q <= in_stype;
        end
        if (start || store) count_q <= count_base + {{(CNT_W - 1) {1'b0}}, store};
        if (keep && !store) cut_q <= 1'b1;
        if (abandon) begin
          busy_q <= 1'b0;
        end else if (finish) begin
          busy_q  <= 1'b0;
          armed_q <= cont_q;
        end
      end

      // The last cell is written in the cycle of fin_q, so reads open after it.
      if (fin_q) begin
        done_q   <= 1'b1;
        seq_q    <= seq_q + 1'b1;
        cap_done <= {{(NCH - 1) {1'b0}}, 1'b1} << ch_q;
      end
    end
  end

  // ==========================================================================
  // RAM
  // ==========================================================================
  wire [     AW-1:0] ram_addr = wr_v_q ? wr_addr_q : rd_word[AW:1];
  wire [ENTRY_W-1:0] ram_rdata;
  reg                half_q;

  bol_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk  (clk),
      .ce   (wr_v_q || rd_en),
      .we   (wr_v_q),
      .addr (ram_addr),
      .wdata(wr_data_q),
      .rdata(ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) half_q <= 1'b0;
    else if (rd_en) half_q <= rd_word[0];
  end

  assign rd_data = half_q ? ram_rdata[32+:32] : ram_rdata[0+:32];

  // ==========================================================================
  // Registers
  // ==========================================================================
  assign rd_legal = done_q && !start_any && ({1'b0, rd_word[AW:1]} < count_q);

  assign ctrl_rdata = {
    2'd0, match_sym_q, match_frm_q, want_sym_q, want_frm_q, all_q, type_q, ch_q, cont_q, armed_q
  };
  assign k0_rdata = {{(32 - CFG_CIDX_W) {1'b0}}, k0_q};
  // set by every capture start, cleared by a status read; a start in the
  // cycle of the read wins, so the next read still shows it
  reg ovw_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ovw_q <= 1'b0;
    else if (start) ovw_q <= 1'b1;
    else if (stat_rd) ovw_q <= 1'b0;
  end

  // BUSY reads 1 until DONE is set, so a finished capture never reads as an
  // abandoned one
  wire busy_shown = busy_q || fin_q;

  assign stat_rdata = {
    {(16 - CNT_W) {1'b0}}, count_q, seq_q, 3'd0, ovw_q, cut_q, done_q, busy_shown, armed_q
  };
  assign tag_rdata = {9'd0, stype_q, sym_q, frm_q};

endmodule
