// ============================================================================
// bol_csr.v : APB4 registers, table bus and interrupts
// ============================================================================
`include "bol_ports.vh"

module bol_csr #(
    parameter NCH          = 2,
    parameter MAX_FFT_LOG2 = 15,
    parameter ADC_W        = 12,
    parameter BANK_W       = `BOL_CFG_W,
    parameter CONTROL_W    = `BOL_CTL_W,
    parameter EVENT_W      = 16,
    parameter STATUS_W     = 512,
    parameter BIN_W        = 16,
    parameter EXPONENT_W   = 6,
    parameter TAG_W        = `BOL_TAG_W,
    parameter CELL_PART_W  = 16,
    parameter CSI_VALUE_W  = 16,
    parameter CLASS_W      = 3,
    parameter CARRIER_W    = 16,
    parameter GENERATION_W = 2
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    // Byte lanes come from pstrb and protection is not checked, so paddr[1:0]
    // and pprot are unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [23:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [31:0] prdata,
    output wire        pready,
    output reg         pslverr,

    // configuration and control
    output wire [ NCH*2*BANK_W-1:0] csr_cfg,
    output wire [          NCH-1:0] csr_cfg_cur,
    output wire [NCH*CONTROL_W-1:0] csr_ctl,
    output wire [          NCH-1:0] csr_restart,
    output wire [          NCH-1:0] csr_cfg_loaded,
    output wire [          NCH-1:0] csr_drained,
    input  wire [          NCH-1:0] gi_frame_start,
    input  wire [          NCH-1:0] ctl_acq,
    input  wire [          NCH-1:0] ctl_cfg_wait,
    input  wire [          NCH-1:0] cell_frame_done,
    input  wire [          NCH-1:0] cell_frame_done_bank,
    input  wire [          NCH-1:0] dat_room,
    input  wire [          NCH-1:0] ce_valid,
    input  wire [          NCH-1:0] ce_beat,
    input  wire [          NCH-1:0] ce_last,

    // table bus
    output reg  [   NCH-1:0] tbl_req,
    output reg               tbl_we,
    output reg  [       3:0] tbl_id,
    output reg  [      14:0] tbl_addr,
    output reg  [      31:0] tbl_wdata,
    input  wire [   NCH-1:0] tbl_ack,
    input  wire [NCH*32-1:0] tbl_rdata,

    // events and status
    input  wire [ NCH*EVENT_W-1:0] ch_ev,
    input  wire [NCH*STATUS_W-1:0] ch_stat,
    input  wire                    fft_ev_deadline,
    input  wire [             1:0] fft_ev_ch,
    // only the low word of the FFT status is mapped
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            63:0] fft_stat,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                     irq,

    // capture sources
    input wire                        fo_valid,
    input wire [           BIN_W-1:0] fo_re,
    input wire [           BIN_W-1:0] fo_im,
    input wire [      EXPONENT_W-1:0] fo_exp,
    input wire                        fo_first,
    input wire                        fo_last,
    input wire [           TAG_W-1:0] fo_tag,
    input wire [             NCH-1:0] eq_beat,
    input wire [ NCH*CELL_PART_W-1:0] eq_re,
    input wire [ NCH*CELL_PART_W-1:0] eq_im,
    input wire [ NCH*CSI_VALUE_W-1:0] eq_csi,
    input wire [     NCH*CLASS_W-1:0] eq_cls,
    input wire [   NCH*CARRIER_W-1:0] eq_k,
    input wire [             NCH-1:0] eq_first,
    input wire [             NCH-1:0] eq_last,
    input wire [       NCH*TAG_W-1:0] eq_tag,
    input wire [NCH*GENERATION_W-1:0] ctl_gen
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_TBL = 2'd1;
  localparam [1:0] S_RESP = 2'd2;
  localparam [1:0] S_CAP = 2'd3;

  localparam [14:0] G_WORD_SCRATCH = {5'd0, G_SCRATCH[11:2]};
  localparam [14:0] G_WORD_CIR_CTRL = {5'd0, G_CIR_CTRL[11:2]};
  localparam [14:0] G_WORD_CIR_STAT = {5'd0, G_CIR_STAT[11:2]};
  localparam [14:0] G_WORD_CIR_TAG = {5'd0, G_CIR_TAG[11:2]};
  localparam [14:0] G_WORD_CIR_WOFF = {5'd0, G_CIR_WOFF[11:2]};
  localparam [14:0] G_WORD_CIR_EXP2 = {5'd0, G_CIR_EXP2[11:2]};
  localparam [14:0] G_WORD_CON_CTRL = {5'd0, G_CON_CTRL[11:2]};
  localparam [14:0] G_WORD_CON_K0 = {5'd0, G_CON_K0[11:2]};
  localparam [14:0] G_WORD_CON_STAT = {5'd0, G_CON_STAT[11:2]};
  localparam [14:0] G_WORD_CON_TAG = {5'd0, G_CON_TAG[11:2]};
  localparam CAP_AW = MAX_FFT_LOG2 - 1;
  localparam WAIT_W = $clog2(TBL_WAIT_MAX);
  localparam [31:0] WAIT_LAST_FULL = TBL_WAIT_MAX - 1;
  localparam [WAIT_W-1:0] WAIT_LAST = WAIT_LAST_FULL[WAIT_W-1:0];
  localparam [NCH-1:0] CH_ALL = {NCH{1'b1}};
  localparam [3:0] NCH_W4 = NCH[3:0];

  // ==========================================================================
  // Address decode, first access cycle
  // ==========================================================================
  reg  [     1:0] state_q;
  wire            access = psel && penable && (state_q == S_IDLE);

  wire [     2:0] adr_sel = paddr[ADR_SEL_LSB+:3];
  wire [     3:0] adr_tbl = paddr[ADR_TBL_LSB+:TBL_ID_W];
  wire [    14:0] adr_word = paddr[2+:TBL_ADDR_W];

  wire            sel_chan = ({1'b0, adr_sel} < NCH_W4);
  wire            sel_global = (adr_sel == SEL_GLOBAL);
  wire            sel_bcast = (adr_sel == SEL_BCAST);
  wire            is_reg = (adr_tbl == 4'd0);
  wire [CH_W-1:0] adr_ch = adr_sel[CH_W-1:0];

  // global registers
  reg             g_err;
  reg  [    31:0] g_rdata;
  reg  [    31:0] scratch_q;
  wire [ NCH-1:0] ch_irq;
  wire [ NCH-1:0] tbl_timeout;
  wire [    31:0] cir_ctrl_rdata;
  wire [    31:0] cir_stat_rdata;
  wire [    31:0] cir_tag_rdata;
  wire [    31:0] cir_woff_rdata;
  wire [    31:0] cir_exp2_rdata;
  wire [    31:0] con_ctrl_rdata;
  wire [    31:0] con_k0_rdata;
  wire [    31:0] con_stat_rdata;
  wire [    31:0] con_tag_rdata;

  // a channel at or past NCH, or a symbol type outside 1 to 4, is refused
  wire [     3:0] cap_ch_w4 = {2'd0, pwdata[CAP_CH_LSB+:CH_W]};
  wire [     2:0] cap_type = pwdata[CON_TYPE_LSB+:STYPE_W];
  wire            cap_ch_bad = pstrb[0] && (cap_ch_w4 >= NCH_W4);
  wire            cap_type_bad = pstrb[0] && ((cap_type < STYPE_P2) || (cap_type > STYPE_TDATA));

  always @(*) begin
    g_err   = 1'b0;
    g_rdata = 32'd0;
    case (adr_word)
      15'd0: begin
        g_rdata = BOL_ID;
        g_err   = pwrite;
      end
      15'd1: begin
        g_rdata = {8'd0, ADC_W[7:0], MAX_FFT_LOG2[7:0], NCH[7:0]};
        g_err   = pwrite;
      end
      15'd2: begin
        g_rdata = {{(32 - NCH) {1'b0}}, ch_irq};
        g_err   = pwrite;
      end
      15'd3: begin
        g_rdata = fft_stat[31:0];
        g_err   = pwrite;
      end
      G_WORD_SCRATCH: g_rdata = scratch_q;
      G_WORD_CIR_EXP2: begin
        g_rdata = cir_exp2_rdata;
        g_err   = pwrite;
      end
      G_WORD_CIR_CTRL: begin
        g_rdata = cir_ctrl_rdata;
        g_err   = pwrite && cap_ch_bad;
      end
      G_WORD_CIR_STAT: begin
        g_rdata = cir_stat_rdata;
        g_err   = pwrite;
      end
      G_WORD_CIR_TAG: begin
        g_rdata = cir_tag_rdata;
        g_err   = pwrite;
      end
      G_WORD_CIR_WOFF: begin
        g_rdata = cir_woff_rdata;
        g_err   = pwrite;
      end
      G_WORD_CON_CTRL: begin
        g_rdata = con_ctrl_rdata;
        g_err   = pwrite && (cap_ch_bad || cap_type_bad);
      end
      G_WORD_CON_K0: g_rdata = con_k0_rdata;
      G_WORD_CON_STAT: begin
        g_rdata = con_stat_rdata;
        g_err   = pwrite;
      end
      G_WORD_CON_TAG: begin
        g_rdata = con_tag_rdata;
        g_err   = pwrite;
      end
      default: g_err = 1'b1;
    endcase
  end

  // channel registers
  wire [NCH*32-1:0] ch_rdata;
  wire [   NCH-1:0] ch_err;
  wire [   NCH-1:0] ch_run;
  wire [ NCH*8-1:0] ch_wbank_used;
  wire [   NCH-1:0] ch_tbl_open;
  wire [ NCH*2-1:0] ch_list_free;
  wire              ch_word_ok = (adr_word[14:7] == 8'd0);
  reg  [       3:0] ch_err_all;
  reg  [  4*32-1:0] ch_rdata_all;
  always @(*) begin
    ch_err_all               = 4'hF;
    ch_err_all[NCH-1:0]      = ch_err;
    ch_rdata_all             = {4 * 32{1'b0}};
    ch_rdata_all[NCH*32-1:0] = ch_rdata;
  end
  wire                ch_acc_err = !ch_word_ok || ch_err_all[adr_ch];

  // table legality
  reg  [TBL_ADDR_W:0] tbl_depth;
  always @(*) begin
    case (adr_tbl)
      TBL_P1_MAP: tbl_depth = 16'd32;
      TBL_S12:    tbl_depth = 16'd144;
      TBL_P1_SCR: tbl_depth = 16'd12;
      TBL_CFLAG:  tbl_depth = 16'd1 << (MAX_FFT_LOG2 - 3);
      TBL_PN:     tbl_depth = 16'd128;
      TBL_WIENER: tbl_depth = 16'd2048;
      TBL_CHFILT: tbl_depth = 16'd32;
      TBL_MER:    tbl_depth = 16'd1 << MAX_FFT_LOG2;
      TBL_CPL:    tbl_depth = 16'd1 << (MAX_FFT_LOG2 - 4);
      default:    tbl_depth = 16'd0;
    endcase
  end

  wire [NCH-1:0] tbl_target = sel_bcast ? CH_ALL : ({{(NCH - 1) {1'b0}}, 1'b1} << adr_ch);
  wire [2:0] wbank_of = adr_word[10:8];
  wire list_bank_of = adr_word[MAX_FFT_LOG2-5];
  wire tbl_post_fft = (adr_tbl == TBL_CFLAG) || (adr_tbl == TBL_PN) || (adr_tbl == TBL_WIENER);
  reg [NCH-1:0] tbl_busy;
  integer c;
  always @(*) begin
    for (c = 0; c < NCH; c = c + 1) begin
      tbl_busy[c] = (adr_tbl == TBL_CPL) ? !ch_list_free[c*2+{31'd0, list_bank_of}] :
                    ch_run[c] &&
                    !((adr_tbl == TBL_WIENER) && (!pwrite || !ch_wbank_used[c*8+{29'd0, wbank_of}])) &&
                    !((adr_tbl == TBL_MER) && !pwrite) &&
                    !(tbl_post_fft && ch_tbl_open[c]);
    end
  end

  wire tbl_err = (sel_bcast && !pwrite) ||
                 ({1'b0, adr_word} >= tbl_depth) ||
                 (pwrite && (pstrb != 4'hF)) ||
                 (pwrite && (adr_tbl == TBL_MER)) ||
                 (|(tbl_busy & tbl_target));

  // capture RAMs, read only, at the global select
  wire cir_rd_legal;
  wire con_rd_legal;
  wire acc_cir = sel_global && (adr_tbl == TBL_CIR_CAP);
  wire acc_con = sel_global && (adr_tbl == TBL_CON_CAP);
  wire cap_word_ok = (adr_word >> CAP_AW) == 15'd0;
  wire cap_err = pwrite || !cap_word_ok || (acc_cir ? !cir_rd_legal : !con_rd_legal);

  wire acc_reg_global = sel_global && is_reg;
  wire acc_reg_chan = sel_chan && is_reg;
  wire acc_tbl = (sel_chan || sel_bcast) && !is_reg;
  wire acc_cap = acc_cir || acc_con;
  wire acc_err = acc_reg_global ? g_err : acc_reg_chan ? ch_acc_err : acc_tbl ? tbl_err :
                 acc_cap ? cap_err : 1'b1;
  wire acc_ok_write = access && pwrite && !acc_err;
  wire tbl_start = access && acc_tbl && !tbl_err;
  wire cap_start = access && acc_cap && !cap_err;

  // ==========================================================================
  // Captures
  // ==========================================================================
  wire [NCH-1:0] cir_done;
  wire [NCH-1:0] con_done;
  wire [31:0] cir_rd_data;
  wire [31:0] con_rd_data;
  wire acc_global_write = acc_ok_write && acc_reg_global;
  wire acc_global_read = access && !pwrite && acc_reg_global;

  // CFG_MISO of both banks of every channel, for the MISO pair
  reg [NCH*2-1:0] bank_miso;
  always @(*) begin
    for (c = 0; c < NCH * 2; c = c + 1) begin
      bank_miso[c] = csr_cfg[c*CFG_W+CFG_MISO_LSB];
    end
  end

  bol_csr_cap_cir #(
      .NCH         (NCH),
      .MAX_FFT_LOG2(MAX_FFT_LOG2)
  ) u_cap_cir (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctrl_wr   (acc_global_write && (adr_word == G_WORD_CIR_CTRL) && pstrb[0]),
      .ctrl_wdata(pwdata[7:0]),
      .ctrl_rdata(cir_ctrl_rdata),
      .stat_rdata(cir_stat_rdata),
      .tag_rdata (cir_tag_rdata),
      .woff_rdata(cir_woff_rdata),
      .exp2_rdata(cir_exp2_rdata),
      .stat_rd   (acc_global_read && (adr_word == G_WORD_CIR_STAT)),
      .rd_word   (adr_word[CAP_AW-1:0]),
      .rd_legal  (cir_rd_legal),
      .rd_en     (cap_start && acc_cir),
      .rd_data   (cir_rd_data),
      .fo_valid  (fo_valid),
      .fo_re     (fo_re),
      .fo_im     (fo_im),
      .fo_exp    (fo_exp),
      .fo_first  (fo_first),
      .fo_last   (fo_last),
      .fo_tag    (fo_tag),
      .ctl_gen   (ctl_gen),
      .bank_miso (bank_miso),
      .cap_done  (cir_done)
  );

  bol_csr_cap_con #(
      .NCH         (NCH),
      .MAX_FFT_LOG2(MAX_FFT_LOG2)
  ) u_cap_con (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctrl_wr   (acc_global_write && (adr_word == G_WORD_CON_CTRL)),
      .ctrl_strb (pstrb),
      .ctrl_wdata(pwdata),
      .k0_wr     (acc_global_write && (adr_word == G_WORD_CON_K0)),
      .ctrl_rdata(con_ctrl_rdata),
      .k0_rdata  (con_k0_rdata),
      .stat_rdata(con_stat_rdata),
      .tag_rdata (con_tag_rdata),
      .stat_rd   (acc_global_read && (adr_word == G_WORD_CON_STAT)),
      .rd_word   (adr_word[CAP_AW-1:0]),
      .rd_legal  (con_rd_legal),
      .rd_en     (cap_start && acc_con),
      .rd_data   (con_rd_data),
      .eq_beat   (eq_beat),
      .eq_re     (eq_re),
      .eq_im     (eq_im),
      .eq_csi    (eq_csi),
      .eq_cls    (eq_cls),
      .eq_k      (eq_k),
      .eq_first  (eq_first),
      .eq_last   (eq_last),
      .eq_tag    (eq_tag),
      .ctl_gen   (ctl_gen),
      .cap_done  (con_done)
  );

  // ==========================================================================
  // Channels
  // ==========================================================================
  genvar ch;
  generate
    for (ch = 0; ch < NCH; ch = ch + 1) begin : g_ch
      bol_csr_chan #(
          .MAX_FFT_LOG2(MAX_FFT_LOG2)
      ) u_chan (
          .clk                 (clk),
          .rst_n               (rst_n),
          .acc_word            (adr_word[6:0]),
          .acc_write           (pwrite),
          .acc_wdata           (pwdata),
          .acc_strb            (pstrb),
          .acc_wr_en           (acc_ok_write && acc_reg_chan && (adr_ch == ch)),
          .acc_rdata           (ch_rdata[ch*32+:32]),
          .acc_err             (ch_err[ch]),
          .gi_frame_start      (gi_frame_start[ch]),
          .ctl_acq             (ctl_acq[ch]),
          .ctl_cfg_wait        (ctl_cfg_wait[ch]),
          .ctl_gen             (ctl_gen[ch*GEN_W+:GEN_W]),
          .cell_frame_done     (cell_frame_done[ch]),
          .cell_frame_done_bank(cell_frame_done_bank[ch]),
          .ch_ev               (ch_ev[ch*EV_W+:EV_W]),
          .fft_deadline        (fft_ev_deadline && (fft_ev_ch == ch)),
          .tbl_timeout         (tbl_timeout[ch]),
          .cap_done            ({con_done[ch], cir_done[ch]}),
          .ch_stat             (ch_stat[ch*ST_NUNIT*STAT_W+:ST_NUNIT*STAT_W]),
          .dat_room            (dat_room[ch]),
          .ce_valid            (ce_valid[ch]),
          .ce_beat             (ce_beat[ch]),
          .ce_last             (ce_last[ch]),
          .eq_beat             (eq_beat[ch]),
          .eq_last             (eq_last[ch]),
          .cfg_banks           (csr_cfg[ch*2*CFG_W+:2*CFG_W]),
          .cfg_cur             (csr_cfg_cur[ch]),
          .ctl_vec             (csr_ctl[ch*CTL_W+:CTL_W]),
          .restart             (csr_restart[ch]),
          .cfg_loaded          (csr_cfg_loaded[ch]),
          .drained             (csr_drained[ch]),
          .run                 (ch_run[ch]),
          .wbank_used          (ch_wbank_used[ch*8+:8]),
          .tbl_open            (ch_tbl_open[ch]),
          .list_free           (ch_list_free[ch*2+:2]),
          .irq_pend            (ch_irq[ch])
      );
    end
  endgenerate

  // ==========================================================================
  // Table bus
  // ==========================================================================
  reg  [WAIT_W-1:0] wait_q;
  wire [   NCH-1:0] tbl_acked = tbl_req & tbl_ack;
  wire [   NCH-1:0] tbl_left = tbl_req & ~tbl_ack;
  wire              tbl_expire = (state_q == S_TBL) && (|tbl_left) && (wait_q == WAIT_LAST);
  assign tbl_timeout = tbl_expire ? tbl_left : {NCH{1'b0}};
  reg [31:0] tbl_rsel;

  always @(*) begin
    tbl_rsel = 32'd0;
    for (c = 0; c < NCH; c = c + 1) begin
      if (tbl_acked[c]) tbl_rsel = tbl_rsel | tbl_rdata[c*32+:32];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_req   <= {NCH{1'b0}};
      tbl_we    <= 1'b0;
      tbl_id    <= 4'd0;
      tbl_addr  <= 15'd0;
      tbl_wdata <= 32'd0;
      wait_q    <= {WAIT_W{1'b0}};
    end else if (tbl_start) begin
      tbl_req   <= tbl_target;
      tbl_we    <= pwrite;
      tbl_id    <= adr_tbl;
      tbl_addr  <= adr_word;
      tbl_wdata <= pwdata;
      wait_q    <= {WAIT_W{1'b0}};
    end else if (state_q == S_TBL) begin
      tbl_req <= tbl_expire ? {NCH{1'b0}} : tbl_left;
      wait_q  <= wait_q + 1'b1;
    end
  end

  // ==========================================================================
  // Transfer state and response
  // ==========================================================================
  reg [31:0] tbl_rdata_q;
  reg        cap_con_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= S_IDLE;
      prdata      <= 32'd0;
      pslverr     <= 1'b0;
      scratch_q   <= 32'd0;
      tbl_rdata_q <= 32'd0;
      cap_con_q   <= 1'b0;
      irq         <= 1'b0;
    end else begin
      irq <= |ch_irq;
      case (state_q)
        S_IDLE: begin
          if (access) begin
            if (tbl_start) begin
              state_q     <= S_TBL;
              tbl_rdata_q <= 32'd0;
            end else if (cap_start) begin
              state_q   <= S_CAP;
              cap_con_q <= acc_con;
            end else begin
              state_q <= S_RESP;
              pslverr <= acc_err;
              prdata  <= acc_err ? 32'd0 : acc_reg_global ? g_rdata : ch_rdata_all[adr_ch*32+:32];
            end
            if (acc_ok_write && acc_reg_global && (adr_word == G_WORD_SCRATCH)) begin
              scratch_q <= (scratch_q & ~{{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}})
                         | (pwdata & {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}});
            end
          end
        end
        S_TBL: begin
          tbl_rdata_q <= tbl_rdata_q | tbl_rsel;
          if (tbl_expire) begin
            state_q <= S_RESP;
            pslverr <= 1'b1;
            prdata  <= 32'd0;
          end else if (tbl_left == {NCH{1'b0}}) begin
            state_q <= S_RESP;
            pslverr <= 1'b0;
            prdata  <= tbl_we ? 32'd0 : (tbl_rdata_q | tbl_rsel);
          end
        end
        S_CAP: begin
          state_q <= S_RESP;
          pslverr <= 1'b0;
          prdata  <= cap_con_q ? con_rd_data : cir_rd_data;
        end
        default: begin
          state_q <= S_IDLE;
          pslverr <= 1'b0;
        end
      endcase
    end
  end

  assign pready = (state_q == S_RESP);

endmodule
