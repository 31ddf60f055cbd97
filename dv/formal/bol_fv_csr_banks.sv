// ============================================================================
// bol_fv_csr_banks.sv : proof harness for the configuration banks
// ============================================================================
module bol_fv_csr_banks #(
    parameter NCH = 2
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 psel,
    input wire                 penable,
    input wire                 pwrite,
    input wire [         23:0] paddr,
    input wire [         31:0] pwdata,
    input wire [          3:0] pstrb,
    input wire [          2:0] pprot,
    input wire [      NCH-1:0] gi_frame_start,
    input wire [      NCH-1:0] ctl_acq,
    input wire [      NCH-1:0] ctl_cfg_wait,
    input wire [    NCH*2-1:0] ctl_gen,
    input wire [      NCH-1:0] dat_room,
    input wire [      NCH-1:0] ce_valid,
    input wire [      NCH-1:0] ce_beat,
    input wire [      NCH-1:0] ce_last,
    input wire [      NCH-1:0] eq_beat,
    input wire [      NCH-1:0] eq_last,
    input wire [      NCH-1:0] cell_frame_done,
    input wire [      NCH-1:0] cell_frame_done_bank,
    input wire [      NCH-1:0] tbl_ack,
    input wire [   NCH*32-1:0] tbl_rdata,
    input wire [   NCH*16-1:0] ch_ev,
    input wire [NCH*8*64-1:0] ch_stat,
    input wire                 fft_ev_deadline,
    input wire [          1:0] fft_ev_ch,
    input wire [         63:0] fft_stat
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  wire [           31:0] prdata;
  wire                   pready;
  wire                   pslverr;
  wire [NCH*2*CFG_W-1:0] csr_cfg;
  wire [        NCH-1:0] csr_cfg_cur;
  wire [    NCH*CTL_W-1:0] csr_ctl;
  wire [        NCH-1:0] csr_restart;
  wire [        NCH-1:0] csr_cfg_loaded;
  wire [        NCH-1:0] tbl_req;
  wire                   tbl_we;
  wire [            3:0] tbl_id;
  wire [           14:0] tbl_addr;
  wire [           31:0] tbl_wdata;
  wire                   irq;

  bol_csr #(
      .NCH(NCH)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .csr_cfg             (csr_cfg),
      .csr_cfg_cur         (csr_cfg_cur),
      .csr_ctl             (csr_ctl),
      .csr_restart         (csr_restart),
      .csr_cfg_loaded      (csr_cfg_loaded),
      .gi_frame_start      (gi_frame_start),
      .ctl_acq             (ctl_acq),
      .ctl_cfg_wait        (ctl_cfg_wait),
      .cell_frame_done     (cell_frame_done),
      .cell_frame_done_bank(cell_frame_done_bank),
      .dat_room            (dat_room),
      .ce_valid            (ce_valid),
      .ce_beat             (ce_beat),
      .ce_last             (ce_last),
      .tbl_req             (tbl_req),
      .tbl_we              (tbl_we),
      .tbl_id              (tbl_id),
      .tbl_addr            (tbl_addr),
      .tbl_wdata           (tbl_wdata),
      .tbl_ack             (tbl_ack),
      .tbl_rdata           (tbl_rdata),
      .ch_ev               (ch_ev),
      .ch_stat             (ch_stat),
      .fft_ev_deadline     (fft_ev_deadline),
      .fft_ev_ch           (fft_ev_ch),
      .fft_stat            (fft_stat),
      .irq                 (irq),
      .fo_valid            (1'b0),
      .fo_re               ('0),
      .fo_im               ('0),
      .fo_exp              ('0),
      .fo_first            (1'b0),
      .fo_last             (1'b0),
      .fo_tag              ('0),
      .eq_beat             (eq_beat),
      .eq_re               ('0),
      .eq_im               ('0),
      .eq_csi              ('0),
      .eq_cls              ('0),
      .eq_k                ('0),
      .eq_first            ('0),
      .eq_last             (eq_last),
      .eq_tag              ('0),
      .ctl_gen             (ctl_gen)
  );

  // ==========================================================================
  // Start in reset
  // ==========================================================================
  reg init_q = 1'b1;
  reg rst_n_q;
  always @(posedge clk) begin
    init_q  <= 1'b0;
    rst_n_q <= rst_n;
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
  end

  // pending-register write while a commit is outstanding, first access cycle
  wire access = psel && penable && (dut.state_q == 2'd0);
  wire [2:0] adr_sel = paddr[ADR_SEL_LSB+:3];
  wire cfg_write = access && pwrite && (paddr[ADR_TBL_LSB+:TBL_ID_W] == 4'd0) &&
       (paddr[16:2] <= 15'd11);

  reg refused_due_q;
  wire [NCH-1:0] commit_now;

  // ==========================================================================
  // Per channel
  // ==========================================================================
  genvar ch;
  generate
    for (ch = 0; ch < NCH; ch = ch + 1) begin : g_ch
      wire [CFG_W-1:0] bank0 = csr_cfg[(2*ch)*CFG_W+:CFG_W];
      wire [CFG_W-1:0] bank1 = csr_cfg[(2*ch+1)*CFG_W+:CFG_W];
      wire cur = csr_cfg_cur[ch];
      wire [CFG_W-1:0] bank_cur = cur ? bank1 : bank0;
      wire [CFG_W-1:0] bank_other = cur ? bank0 : bank1;

      // occupancy and pending copy as the channel state word shows them
      wire other_busy = dut.g_ch[ch].u_chan.other_busy_q;
      wire commit = dut.g_ch[ch].u_chan.commit_q;
      wire [CFG_W-1:0] pend = dut.g_ch[ch].u_chan.pend_q;
      wire start = gi_frame_start[ch] || ctl_acq[ch];

      assign commit_now[ch] = commit;

      reg             cur_q;
      reg [CFG_W-1:0] bank_cur_q;
      reg [CFG_W-1:0] bank_other_q;
      reg [CFG_W-1:0] pend_q;
      reg             other_busy_q;
      reg             commit_q;
      reg             start_q;

      always @(posedge clk) begin
        cur_q        <= cur;
        bank_cur_q   <= bank_cur;
        bank_other_q <= bank_other;
        pend_q       <= pend;
        other_busy_q <= other_busy;
        commit_q     <= commit;
        start_q      <= start;
      end

      // the bank that was current last cycle, and the other one, as they are now
      wire [CFG_W-1:0] was_cur_now = cur_q ? bank1 : bank0;
      wire [CFG_W-1:0] was_other_now = cur_q ? bank0 : bank1;
      wire switched = (cur != cur_q);

      always @(*) begin
        if (!init_q && rst_n && rst_n_q) begin
          // a bank in use never changes
          current_stable : assert (was_cur_now == bank_cur_q);
          if (other_busy_q) busy_stable : assert (was_other_now == bank_other_q);

          // a committed pending copy is frozen and loads as one set
          if (commit_q) pending_frozen : assert (pend == pend_q);
          if (was_other_now != bank_other_q) begin
            load_whole : assert (was_other_now == pend_q);
            load_switches : assert (switched);
          end

          // exclusive ownership: a switch only to a free bank holding a commit
          if (switched) begin
            switch_loaded : assert (csr_cfg_loaded[ch]);
            switch_committed : assert (commit_q);
            switch_free : assert (!other_busy_q);
            switch_copy : assert (bank_cur == pend_q);
          end
          if (csr_cfg_loaded[ch]) loaded_switch : assert (switched);

          loaded_back : cover (switched && (cur == 1'b0));

          // a committed copy loads at the first start with a free bank
          if (commit_q && !other_busy_q && start_q) load_progress : assert (switched);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Refused write
  // ==========================================================================
  // A pending-register write to a channel with a commit outstanding gets
  // pslverr in the response cycle.
  always @(posedge clk) begin
    refused_due_q <= rst_n && cfg_write && ({1'b0, adr_sel} < NCH) &&
                     commit_now[adr_sel[CH_W-1:0]];
  end

  always @(*) begin
    if (!init_q && rst_n && rst_n_q && refused_due_q) begin
      refused : assert (pready && pslverr);
      refused_seen : cover (pready && pslverr);
    end
  end

endmodule
