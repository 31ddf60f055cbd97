// ============================================================================
// bol_csr.v : APB4 registers, table bus and interrupts
// ============================================================================
module bol_csr #(
    parameter NCH          = 2,
    parameter MAX_FFT_LOG2 = 15,
    parameter ADC_W        = 12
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
    output wire [NCH*2*32*12-1:0] csr_cfg,
    output wire [        NCH-1:0] csr_cfg_cur,
    output wire [  NCH*32*32-1:0] csr_ctl,
    output wire [        NCH-1:0] csr_restart,
    output wire [        NCH-1:0] csr_cfg_loaded,
    input  wire [        NCH-1:0] gi_frame_start,
    input  wire [        NCH-1:0] ctl_acq,
    input  wire [        NCH-1:0] ctl_cfg_wait,
    input  wire [        NCH-1:0] cell_frame_done,
    input  wire [        NCH-1:0] cell_frame_done_bank,

    // table bus
    output reg  [   NCH-1:0] tbl_req,
    output reg               tbl_we,
    output reg  [       3:0] tbl_id,
    output reg  [      14:0] tbl_addr,
    output reg  [      31:0] tbl_wdata,
    input  wire [   NCH-1:0] tbl_ack,
    input  wire [NCH*32-1:0] tbl_rdata,

    // events and status
    input  wire [  NCH*16-1:0] ch_ev,
    input  wire [NCH*8*64-1:0] ch_stat,
    input  wire                fft_ev_deadline,
    input  wire [         1:0] fft_ev_ch,
    // only the low word of the FFT status is mapped
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        63:0] fft_stat,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                 irq
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_TBL = 2'd1;
  localparam [1:0] S_RESP = 2'd2;

  localparam [14:0] G_WORD_SCRATCH = {5'd0, G_SCRATCH[11:2]};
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
      default: g_err = 1'b1;
    endcase
  end

  // channel registers
  wire [NCH*32-1:0] ch_rdata;
  wire [   NCH-1:0] ch_err;
  wire [   NCH-1:0] ch_run;
  wire [ NCH*8-1:0] ch_wbank_used;
  wire [   NCH-1:0] ch_tbl_open;
  wire              ch_word_ok = (adr_word[14:7] == 8'd0);
  reg  [       3:0] ch_err_all;
  always @(*) begin
    ch_err_all          = 4'hF;
    ch_err_all[NCH-1:0] = ch_err;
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
      default:    tbl_depth = 16'd0;
    endcase
  end

  wire    [NCH-1:0] tbl_target = sel_bcast ? CH_ALL : ({{(NCH - 1) {1'b0}}, 1'b1} << adr_ch);
  wire    [    2:0] wbank_of = adr_word[10:8];
  wire              tbl_post_fft = (adr_tbl == TBL_CFLAG) || (adr_tbl == TBL_PN) ||
                                   (adr_tbl == TBL_WIENER);
  reg     [NCH-1:0] tbl_busy;
  integer           c;
  always @(*) begin
    for (c = 0; c < NCH; c = c + 1) begin
      tbl_busy[c] = ch_run[c] &&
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

  wire acc_reg_global = sel_global && is_reg;
  wire acc_reg_chan = sel_chan && is_reg;
  wire acc_tbl = (sel_chan || sel_bcast) && !is_reg;
  wire acc_err = acc_reg_global ? g_err : acc_reg_chan ? ch_acc_err : acc_tbl ? tbl_err : 1'b1;
  wire acc_ok_write = access && pwrite && !acc_err;
  wire tbl_start = access && acc_tbl && !tbl_err;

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
          .cell_frame_done     (cell_frame_done[ch]),
          .cell_frame_done_bank(cell_frame_done_bank[ch]),
          .ch_ev               (ch_ev[ch*EV_W+:EV_W]),
          .fft_deadline        (fft_ev_deadline && (fft_ev_ch == ch)),
          .tbl_timeout         (tbl_timeout[ch]),
          .ch_stat             (ch_stat[ch*ST_NUNIT*STAT_W+:ST_NUNIT*STAT_W]),
          .cfg_banks           (csr_cfg[ch*2*CFG_W+:2*CFG_W]),
          .cfg_cur             (csr_cfg_cur[ch]),
          .ctl_vec             (csr_ctl[ch*CTL_W+:CTL_W]),
          .restart             (csr_restart[ch]),
          .cfg_loaded          (csr_cfg_loaded[ch]),
          .run                 (ch_run[ch]),
          .wbank_used          (ch_wbank_used[ch*8+:8]),
          .tbl_open            (ch_tbl_open[ch]),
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= S_IDLE;
      prdata      <= 32'd0;
      pslverr     <= 1'b0;
      scratch_q   <= 32'd0;
      tbl_rdata_q <= 32'd0;
      irq         <= 1'b0;
    end else begin
      irq <= |ch_irq;
      case (state_q)
        S_IDLE: begin
          if (access) begin
            if (tbl_start) begin
              state_q     <= S_TBL;
              tbl_rdata_q <= 32'd0;
            end else begin
              state_q <= S_RESP;
              pslverr <= acc_err;
              prdata  <= acc_err ? 32'd0 : acc_reg_global ? g_rdata : ch_rdata[adr_ch*32+:32];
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
        default: begin
          state_q <= S_IDLE;
          pslverr <= 1'b0;
        end
      endcase
    end
  end

  assign pready = (state_q == S_RESP);

endmodule
