// ============================================================================
// tb_csr.sv : register block testbench
// ============================================================================
module tb_csr;

`include "bol_defs.vh"
`include "bol_regs.vh"

  localparam NCH = 2;
  localparam MAXL = 15;
  localparam WATCHDOG = 1500000;
  localparam IRQ_ALL = 32'h0007_FFFF;
  localparam CIR_DEPTH = 1 << (MAXL - 1);
  localparam CON_DEPTH = 1 << (MAXL - 2);

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;
  always #1.25 clk = ~clk;

  logic                        psel = 0, penable = 0, pwrite = 0;
  logic [23:0]                 paddr = 0;
  logic [31:0]                 pwdata = 0;
  logic [3:0]                  pstrb = 0;
  wire  [31:0]                 prdata;
  wire                         pready, pslverr;
  wire  [NCH*2*CFG_W-1:0]      csr_cfg;
  wire  [NCH-1:0]              csr_cfg_cur, csr_restart, csr_cfg_loaded;
  wire  [NCH*CTL_W-1:0]        csr_ctl;
  logic [NCH-1:0]              gi_frame_start = 0, ctl_acq = 0, ctl_cfg_wait = 0;
  logic [NCH-1:0]              cell_frame_done = 0, cell_frame_done_bank = 0;
  logic [NCH-1:0]              dat_room = '1, ce_valid = 0, ce_beat = 0, ce_last = 0;
  wire  [NCH-1:0]              tbl_req;
  wire                         tbl_we;
  wire  [3:0]                  tbl_id;
  wire  [14:0]                 tbl_addr;
  wire  [31:0]                 tbl_wdata;
  logic [NCH-1:0]              tbl_ack = 0;
  logic [NCH*32-1:0]           tbl_rdata = 0;
  logic [NCH*EV_W-1:0]         ch_ev = 0;
  logic [NCH*ST_NUNIT*STAT_W-1:0] ch_stat = 0;
  logic                        fft_ev_deadline = 0;
  logic [1:0]                  fft_ev_ch = 0;
  logic [63:0]                 fft_stat = 0;
  wire                         irq;

  // capture sources
  logic                        fo_valid = 0, fo_first = 0, fo_last = 0;
  logic [FFT_W-1:0]            fo_re = 0, fo_im = 0;
  logic [EXP_W-1:0]            fo_exp = 0;
  logic [JT_W-1:0]             fo_tag = 0;
  logic [NCH-1:0]              eq_beat = 0, eq_first = 0, eq_last = 0;
  logic [NCH*CELL_W-1:0]       eq_re = 0, eq_im = 0;
  logic [NCH*CSI_W-1:0]        eq_csi = 0;
  logic [NCH*CLS_W-1:0]        eq_cls = 0;
  logic [NCH*K_W-1:0]          eq_k = 0;
  logic [NCH*JT_W-1:0]         eq_tag = 0;
  logic [NCH*GEN_W-1:0]        ctl_gen = 0;

  bol_csr #(
      .NCH         (NCH),
      .MAX_FFT_LOG2(MAXL),
      .ADC_W       (12)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (3'd0),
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
      .fo_valid            (fo_valid),
      .fo_re               (fo_re),
      .fo_im               (fo_im),
      .fo_exp              (fo_exp),
      .fo_first            (fo_first),
      .fo_last             (fo_last),
      .fo_tag              (fo_tag),
      .eq_beat             (eq_beat),
      .eq_re               (eq_re),
      .eq_im               (eq_im),
      .eq_csi              (eq_csi),
      .eq_cls              (eq_cls),
      .eq_k                (eq_k),
      .eq_first            (eq_first),
      .eq_last             (eq_last),
      .eq_tag              (eq_tag),
      .ctl_gen             (ctl_gen)
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int restart_seen[NCH];
  int loaded_seen[NCH];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
    for (int c = 0; c < NCH; c++) begin
      if (csr_restart[c]) restart_seen[c]++;
      if (csr_cfg_loaded[c]) loaded_seen[c]++;
    end
  end

  // Capture status in every cycle: BUSY may fall with DONE low only after a
  // control write or a restart of the captured channel, so a finished
  // capture never reads as an abandoned one.
  int cap_ends[2];
  int cap_gaps[2];
  logic [2:0] cap_stat_q[2];
  bit cap_cause_q[2];

  always @(posedge clk) begin
    logic [2:0] stat_now[2];
    bit cause_now[2];
    stat_now[0]  = dut.u_cap_cir.stat_rdata[2:0];
    stat_now[1]  = dut.u_cap_con.stat_rdata[2:0];
    cause_now[0] = dut.u_cap_cir.ctrl_wr || dut.u_cap_cir.abandon;
    cause_now[1] = dut.u_cap_con.ctrl_byte0 || dut.u_cap_con.abandon;
    for (int cap = 0; cap < 2; cap++) begin
      if (rst_n === 1'b1 && cap_stat_q[cap][1] && !stat_now[cap][1]) begin
        if (stat_now[cap][2]) cap_ends[cap]++;
        else if (!cap_cause_q[cap]) begin
          cap_gaps[cap]++;
          errors++;
          $error("capture %0d: BUSY fell without DONE or an abandon, status %b", cap,
                 stat_now[cap]);
        end
      end
      cap_stat_q[cap]  <= (rst_n === 1'b1) ? stat_now[cap] : 3'd0;
      cap_cause_q[cap] <= cause_now[cap];
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // ==========================================================================
  // Table owners, one per channel, with a RAM per table and a set delay
  // ==========================================================================
  int owner_delay[NCH];
  bit owner_random[NCH];
  logic [31:0] owner_mem[NCH][int];
  int owner_writes[NCH];

  for (genvar c = 0; c < NCH; c++) begin : g_owner
    int count = 0;
    bit done = 0;
    int target = 0;
    always @(posedge clk) begin
      tbl_ack[c] <= 1'b0;
      tbl_rdata[c*32+:32] <= 32'd0;
      if (!tbl_req[c] || !rst_n) begin
        count <= 0;
        done  <= 0;
        target <= owner_random[c] ? $urandom_range(0, 12) : owner_delay[c];
      end else if (!done) begin
        if (count >= target && target >= 0) begin
          tbl_ack[c] <= 1'b1;
          done <= 1;
          if (tbl_we) begin
            owner_mem[c][{tbl_id, tbl_addr}] = tbl_wdata;
            owner_writes[c]++;
          end else begin
            tbl_rdata[c*32+:32] <= owner_mem[c].exists({tbl_id, tbl_addr}) ?
                                   owner_mem[c][{tbl_id, tbl_addr}] : 32'hDEAD_0000 + tbl_addr;
          end
        end
        count <= count + 1;
      end
    end
  end

  // ==========================================================================
  // APB master
  // ==========================================================================
  int gap_max = 3;

  // Inputs change at the falling edge and outputs are sampled there, so the
  // testbench never races the design in either simulator.
  task automatic apb(input bit wr, input logic [23:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     output int access_cycles);
    repeat ($urandom_range(0, gap_max)) @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = wr;
    paddr   = addr;
    pwdata  = data;
    pstrb   = wr ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    access_cycles = 1;
    @(negedge clk);
    while (!pready) begin
      access_cycles++;
      if (access_cycles > 200) begin
        $error("APB transfer never completed");
        $finish;
      end
      @(negedge clk);
    end
    access_cycles++;
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  function automatic logic [23:0] reg_addr(int sel, logic [11:0] offset);
    return {sel[2:0], 4'd0, 5'd0, offset};
  endfunction

  function automatic logic [23:0] tbl_address(int sel, logic [3:0] id, int word);
    return {sel[2:0], id, word[14:0], 2'b00};
  endfunction

  task automatic wr(input logic [23:0] addr, input logic [31:0] data, input bit expect_err = 0,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] rd;
    bit err;
    int n;
    apb(1, addr, data, strb, rd, err, n);
    check(err == expect_err, $sformatf("write %06h = %08h: pslverr %0d, expected %0d", addr, data,
                                       err, expect_err));
    if (addr[20:17] == 0) check(n == 2, $sformatf("write %06h took %0d access cycles", addr, n));
  endtask

  task automatic rd_check(input logic [23:0] addr, input logic [31:0] expect_data,
                          input bit expect_err = 0, input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] rd;
    bit err;
    int n;
    apb(0, addr, 0, 0, rd, err, n);
    check(err == expect_err, $sformatf("read %06h: pslverr %0d, expected %0d", addr, err,
                                       expect_err));
    if (!expect_err)
      check((rd & mask) == (expect_data & mask),
            $sformatf("read %06h = %08h, expected %08h", addr, rd, expect_data));
    if (addr[20:17] == 0) check(n == 2, $sformatf("read %06h took %0d access cycles", addr, n));
  endtask

  task automatic rd_value(input logic [23:0] addr, output logic [31:0] value);
    bit err;
    int n;
    apb(0, addr, 0, 0, value, err, n);
    check(!err, $sformatf("read %06h: unexpected pslverr", addr));
  endtask

  // ==========================================================================
  // Register specification
  // ==========================================================================
  typedef enum {
    RO,
    RW,
    W1,
    W1C,
    WC,
    NONE
  } access_t;

  function automatic logic [31:0] field(int lsb, int width);
    return ((64'd1 << width) - 1) << (lsb % 32);
  endfunction

  // access, writable mask and reset value of a channel register
  function automatic void chan_spec(input logic [11:0] offset, output access_t acc,
                                    output logic [31:0] mask, output logic [31:0] reset);
    int n;
    acc = NONE;
    mask = 0;
    reset = 0;
    if (offset < 12'h030) begin
      acc = RW;
      case (offset)
        C_CFG_MODE:
        mask = field(CFG_DVBT_LSB, 1) | field(CFG_LOG2_LSB, CFG_LOG2_W) | field(CFG_EXT_LSB, 1) |
               field(CFG_MISO_LSB, 1) | field(CFG_CONST_LSB, CFG_CONST_W) |
               field(CFG_CAUSAL_LSB, 1) | field(CFG_WBANK_LSB, CFG_WBANK_W) |
               field(CFG_ALPHA_LSB, CFG_ALPHA_W) | field(CFG_FC_LSB, 1) | field(CFG_RT_LSB, 1);
        C_CFG_GUARD: mask = field(CFG_GI_LSB, CFG_GI_W);
        C_CFG_PILOT:
        mask = field(CFG_DX_LSB, CFG_DX_W) | field(CFG_DY_LSB, CFG_DY_W) |
               field(CFG_P2DX_LSB, CFG_P2DX_W);
        C_CFG_FRAME:
        mask = field(CFG_LDATA_LSB, CFG_LDATA_W) | field(CFG_NP2_LSB, CFG_NP2_W) |
               field(CFG_FEFINT_LSB, CFG_FEFINT_W);
        C_CFG_KTOT: mask = field(CFG_KTOT_LSB, CFG_KTOT_W);
        C_CFG_FEF: mask = field(CFG_FEFLEN_LSB, CFG_FEFLEN_W);
        C_CFG_AMP0: mask = field(CFG_ASP_LSB, CFG_AMP_W) | field(CFG_ACP_LSB, CFG_AMP_W);
        C_CFG_AMP1: mask = field(CFG_AP2_LSB, CFG_AMP_W) | field(CFG_AFC_LSB, CFG_AMP_W);
        C_CFG_SEED: mask = field(CFG_SEED_LSB, CFG_SEED_W);
        C_CFG_CELLS: mask = field(CFG_CDATA_LSB, CFG_CIDX_W) | field(CFG_CFC_LSB, CFG_CIDX_W);
        C_CFG_P2: mask = field(CFG_CP2_LSB, CFG_CIDX_W);
        C_CFG_NOISE: mask = field(CFG_NFDATA_LSB, CFG_NF_W) | field(CFG_NFP2_LSB, CFG_NF_W);
        default: mask = 0;
      endcase
      if (offset == C_CFG_MODE) reset = 10 << CFG_LOG2_LSB;
      if (offset == C_CFG_PILOT) reset = (3 << (CFG_DX_LSB % 32)) | (4 << (CFG_DY_LSB % 32));
      return;
    end
    case (offset)
      C_CTRL: begin
        acc  = RW;
        mask = 32'h1;
      end
      C_COMMIT: acc = W1;
      C_NOMF_LO, C_NOMT_LO, C_P1SP_LO: begin
        acc  = RW;
        mask = 32'hFFFF_FFFF;
      end
      C_NOMF_HI, C_NOMT_HI, C_P1SP_HI: begin
        acc  = RW;
        mask = 32'h0000_FFFF;
      end
      C_CPS: begin
        acc  = RW;
        mask = field(CTL_CPS_LSB, CTL_CPS_W);
      end
      C_AGC: begin
        acc  = RW;
        mask = field(CTL_AGC_TGT_LSB, 16) | field(CTL_AGC_FAST_LSB, 4) | field(CTL_AGC_SLOW_LSB, 4);
      end
      C_FELOOP: begin
        acc  = RW;
        mask = field(CTL_DC_SH_LSB, 4) | field(CTL_IQ_SH_LSB, 4) | field(CTL_IQ_EN_LSB, 1) |
               field(CTL_DC_EN_LSB, 1);
      end
      C_P1DET: begin
        acc  = RW;
        mask = field(CTL_P1THR_LSB, 16) | field(CTL_P1FRAC_LSB, 8) | field(CTL_P1LIM_LSB, 8);
      end
      C_P1DEC: begin
        acc  = RW;
        mask = field(CTL_P1Q_LSB, 16);
      end
      C_GICFG: begin
        acc  = RW;
        mask = field(CTL_GIN_LSB, 4) | field(CTL_GITHR_LSB, 12) | field(CTL_GIAVG_LSB, 4);
      end
      C_WIN: begin
        acc  = RW;
        mask = field(CTL_WADV_LSB, 13) | field(CTL_CCEN_LSB, 1) | field(CTL_CCSH_LSB, 4);
      end
      C_TRK0: begin
        acc  = RW;
        mask = field(CTL_FLL_KP_LSB, CTL_SH_W) | field(CTL_FLL_KI_LSB, CTL_SH_W) |
               field(CTL_SCO_KP_LSB, CTL_SH_W) | field(CTL_SCO_KI_LSB, CTL_SH_W) |
               field(CTL_CPRNG_LSB, 7);
      end
      C_TRK1: begin
        acc  = RW;
        mask = field(CTL_CPDIST_LSB, 8) | field(CTL_CPCOL_LSB, 8);
      end
      C_TOUT: begin
        acc  = RW;
        mask = field(CTL_TOUT_P1_LSB, 16) | field(CTL_TOUT_LOCK_LSB, 16);
      end
      C_LOSS: begin
        acc  = RW;
        mask = field(CTL_LOSS_LSB, 8);
      end
      C_MERCFG: begin
        acc  = RW;
        mask = field(CTL_MERN_LSB, 16);
      end
      C_EQCFG: begin
        acc  = RW;
        mask = field(CTL_NVSH_LSB, 4);
      end
      C_IRQEN: begin
        acc  = RW;
        mask = IRQ_ALL;
      end
      C_IRQST: begin
        acc  = W1C;
        mask = IRQ_ALL;
      end
      C_TALIGN: begin
        acc  = RW;
        mask = 32'h7FFF_FFFF;
      end
      C_ST_STATE: acc = RO;
      default: begin
        if (offset >= C_GIHYP0 && offset <= C_GIHYP0 + 28) begin
          acc  = RW;
          mask = 32'h0001_FFFF;
        end else if (offset >= C_ST_EVCNT && offset < C_ST_EVCNT + 32) acc = WC;
        else if (offset >= C_ST_UNIT && offset < C_ST_UNIT + 64) acc = RO;
      end
    endcase
  endfunction

  function automatic bit is_legal(logic [11:0] offset, logic [31:0] v);
    int dy = v[(CFG_DY_LSB%32)+:CFG_DY_W];
    int dx = v[(CFG_DX_LSB%32)+:CFG_DX_W];
    int log2 = v[CFG_LOG2_LSB+:CFG_LOG2_W];
    int np2 = v[(CFG_NP2_LSB%32)+:CFG_NP2_W];
    int ldata = v[(CFG_LDATA_LSB%32)+:CFG_LDATA_W];
    case (offset)
      C_CFG_MODE: return log2 >= 10 && log2 <= MAXL;
      C_CFG_FRAME: return np2 <= 16 && np2 + ldata <= 4096;
      C_CFG_PILOT: return dx >= 1 && dx <= 32 && dy inside {1, 2, 4, 8, 16};
      C_GICFG: return v[(CTL_GIN_LSB%32)+:4] <= 8;
      C_TRK0: return v[(CTL_CPRNG_LSB%32)+:7] <= 64;
      default: return 1;
    endcase
  endfunction

  // legal random value for a register
  function automatic logic [31:0] legal_value(logic [11:0] offset, logic [31:0] raw);
    logic [31:0] v = raw;
    if (offset == C_CFG_MODE) v[CFG_LOG2_LSB+:CFG_LOG2_W] = 10 + raw[31:29] % (MAXL - 9);
    if (offset == C_CFG_PILOT) begin
      v[(CFG_DX_LSB%32)+:CFG_DX_W] = 1 + raw[31:27];
      v[(CFG_DY_LSB%32)+:CFG_DY_W] = 1 << (raw[26:24] % 5);
    end
    if (offset == C_CFG_FRAME) begin
      v[(CFG_NP2_LSB%32)+:CFG_NP2_W] = raw[16:12] % 17;
      v[(CFG_LDATA_LSB%32)+:CFG_LDATA_W] = raw[11:0] % 4081;
    end
    if (offset == C_GICFG) v[(CTL_GIN_LSB%32)+:4] = raw[31:28] % 9;
    if (offset == C_TRK0) v[(CTL_CPRNG_LSB%32)+:7] = raw[31:25] % 65;
    return v;
  endfunction

  // ==========================================================================
  // Helpers for the bank tests
  // ==========================================================================
  function automatic logic [CFG_W-1:0] bank_of(int c, int b);
    return csr_cfg[(c*2+b)*CFG_W+:CFG_W];
  endfunction

  task automatic frame_start(input int c);
    @(negedge clk);
    gi_frame_start[c] = 1'b1;
    @(negedge clk);
    gi_frame_start[c] = 1'b0;
  endtask

  task automatic frame_done(input int c, input bit bank);
    @(negedge clk);
    cell_frame_done[c]      = 1'b1;
    cell_frame_done_bank[c] = bank;
    @(negedge clk);
    cell_frame_done[c] = 1'b0;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  logic [31:0] model_reg[NCH][logic [11:0]];
  logic [11:0] cap_ro[6] = '{G_CIR_STAT, G_CIR_TAG, G_CIR_WOFF, G_CIR_EXP2, G_CON_STAT, G_CON_TAG};
  logic [31:0] scratch_model;

  task automatic test_reset_values();
    access_t acc;
    logic [31:0] mask, reset_value;
    rd_check(reg_addr(4, G_ID), BOL_ID);
    rd_check(reg_addr(4, G_PARAM), {8'd0, 8'd12, 8'(MAXL), 8'(NCH)});
    rd_check(reg_addr(4, G_IRQ), 0);
    rd_check(reg_addr(4, G_FFT_STAT), fft_stat[31:0]);
    rd_check(reg_addr(4, G_SCRATCH), 0);
    rd_check(reg_addr(4, G_CIR_CTRL), 0);
    rd_check(reg_addr(4, G_CIR_STAT), 0);
    rd_check(reg_addr(4, G_CIR_TAG), 0);
    rd_check(reg_addr(4, G_CIR_WOFF), 0);
    rd_check(reg_addr(4, G_CIR_EXP2), 0);
    rd_check(reg_addr(4, G_CON_CTRL), STYPE_DATA << CON_TYPE_LSB);
    rd_check(reg_addr(4, G_CON_K0), 0);
    rd_check(reg_addr(4, G_CON_STAT), 0);
    rd_check(reg_addr(4, G_CON_TAG), 0);
    for (int c = 0; c < NCH; c++) begin
      for (int off = 0; off < 12'h180; off += 4) begin
        chan_spec(off[11:0], acc, mask, reset_value);
        if (acc == NONE) rd_check(reg_addr(c, off[11:0]), 0, 1);
        else if (off == C_ST_STATE) rd_check(reg_addr(c, off[11:0]), 32'h0000_0200);
        else if (off >= C_ST_UNIT)
          rd_check(reg_addr(c, off[11:0]), ch_stat[(c*ST_NUNIT*2+(off-C_ST_UNIT)/4)*32+:32]);
        else rd_check(reg_addr(c, off[11:0]), reset_value);
        model_reg[c][off[11:0]] = reset_value;
      end
      check(csr_cfg_cur[c] == 0, "current bank after reset");
      check(bank_of(c, 0) == bank_of(c, 1), "banks after reset");
      check(bank_of(c, 0)[31:0] == (10 << CFG_LOG2_LSB), "bank 0 mode after reset");
    end
  endtask

  task automatic test_access_types();
    access_t acc;
    logic [31:0] mask, reset_value, value, expect_value;
    logic [3:0] strb;
    for (int c = 0; c < NCH; c++) begin
      for (int off = 0; off < 12'h180; off += 4) begin
        chan_spec(off[11:0], acc, mask, reset_value);
        value = $urandom();
        case (acc)
          RW: begin
            if (off == C_CTRL) value = value & ~32'h3;
            value = legal_value(off[11:0], value);
            strb  = 4'hF;
            if ($urandom_range(0, 2) == 0) strb = 4'($urandom_range(1, 15));
            expect_value = ((model_reg[c][off[11:0]] & ~{{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}},
                                                         {8{strb[0]}}}) |
                            (value & {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}}))
                           & mask;
            // a partial write may leave an illegal merged value, which is refused
            if (!is_legal(off[11:0], expect_value)) begin
              wr(reg_addr(c, off[11:0]), value, 1, strb);
              expect_value = model_reg[c][off[11:0]];
            end else wr(reg_addr(c, off[11:0]), value, 0, strb);
            // every accepted write toggles the alignment request's sequence bit
            if (off == C_TALIGN)
              expect_value[31] = !model_reg[c][off[11:0]][31];
            model_reg[c][off[11:0]] = expect_value;
            rd_check(reg_addr(c, off[11:0]), expect_value);
            if (off >= CTL_BASE && off != C_IRQEN && off != C_IRQST)
              check(csr_ctl[c*CTL_W+((off-CTL_BASE)/4)*32+:32] == expect_value,
                    $sformatf("control vector word %03h", off));
          end
          RO: begin
            rd_value(reg_addr(c, off[11:0]), expect_value);
            wr(reg_addr(c, off[11:0]), value, 1);
            rd_check(reg_addr(c, off[11:0]), expect_value);
          end
          NONE: wr(reg_addr(c, off[11:0]), value, 1);
          default: ;
        endcase
      end
      // restart pulse from C_CTRL bit 1, not stored
      restart_seen[c] = 0;
      wr(reg_addr(c, C_CTRL), 32'h2);
      repeat (2) @(negedge clk);
      check(restart_seen[c] == 1, "restart pulse");
      rd_check(reg_addr(c, C_CTRL), 0);
      restart_seen[c] = 0;
      wr(reg_addr(c, C_CTRL), 32'h2, 0, 4'hE);
      repeat (2) @(negedge clk);
      check(restart_seen[c] == 0, "restart with byte 0 masked");
    end
    // global block
    wr(reg_addr(4, G_SCRATCH), 32'h1234_5678);
    wr(reg_addr(4, G_SCRATCH), 32'hAABB_CCDD, 0, 4'b0101);
    rd_check(reg_addr(4, G_SCRATCH), 32'h12BB_56DD);
    wr(reg_addr(4, G_ID), 0, 1);
    wr(reg_addr(4, G_PARAM), 0, 1);
    wr(reg_addr(4, G_IRQ), 0, 1);
    wr(reg_addr(4, G_FFT_STAT), 0, 1);
    rd_check(reg_addr(4, G_ID), BOL_ID);
    rd_check(reg_addr(4, G_CIR_EXP2), 0);
    rd_check(reg_addr(4, 12'h018), 0, 1);
    wr(reg_addr(4, 12'h018), 0, 1);
    rd_check(reg_addr(4, 12'h01C), 0, 1);
    rd_check(reg_addr(4, 12'h040), 0, 1);
    // capture registers
    foreach (cap_ro[i]) wr(reg_addr(4, cap_ro[i]), 0, 1);
    wr(reg_addr(4, G_CON_K0), 32'hFFFF_FFFF);
    rd_check(reg_addr(4, G_CON_K0), 32'h0000_7FFF);
    wr(reg_addr(4, G_CON_K0), 32'h0000_0000, 0, 4'h2);
    rd_check(reg_addr(4, G_CON_K0), 32'h0000_00FF);
    wr(reg_addr(4, G_CON_K0), 0);
  endtask

  task automatic test_bad_values();
    logic [31:0] prior;
    int c = 1;
    rd_value(reg_addr(c, C_CFG_MODE), prior);
    wr(reg_addr(c, C_CFG_MODE), 9 << CFG_LOG2_LSB, 1);
    wr(reg_addr(c, C_CFG_MODE), (MAXL + 1) << CFG_LOG2_LSB, 1);
    wr(reg_addr(c, C_CFG_MODE), 0, 1);
    rd_check(reg_addr(c, C_CFG_MODE), prior);
    rd_value(reg_addr(c, C_CFG_PILOT), prior);
    wr(reg_addr(c, C_CFG_PILOT), 33 | (4 << 6), 1);
    wr(reg_addr(c, C_CFG_PILOT), 0 | (4 << 6), 1);
    wr(reg_addr(c, C_CFG_PILOT), 3 | (3 << 6), 1);
    wr(reg_addr(c, C_CFG_PILOT), 3 | (0 << 6), 1);
    wr(reg_addr(c, C_CFG_PILOT), 3 | (17 << 6), 1);
    rd_check(reg_addr(c, C_CFG_PILOT), prior);
    wr(reg_addr(c, C_CFG_PILOT), 32 | (16 << 6));
    wr(reg_addr(c, C_CFG_PILOT), prior);
    // sixteen P2 symbols fit, seventeen and a frame past 4,096 symbols do not
    rd_value(reg_addr(c, C_CFG_FRAME), prior);
    wr(reg_addr(c, C_CFG_FRAME), (17 << (CFG_NP2_LSB % 32)) | 60, 1);
    wr(reg_addr(c, C_CFG_FRAME), (31 << (CFG_NP2_LSB % 32)) | 60, 1);
    wr(reg_addr(c, C_CFG_FRAME), (16 << (CFG_NP2_LSB % 32)) | 4081, 1);
    rd_check(reg_addr(c, C_CFG_FRAME), prior);
    wr(reg_addr(c, C_CFG_FRAME), (255 << (CFG_FEFINT_LSB % 32)) | (16 << (CFG_NP2_LSB % 32)) | 4080);
    rd_check(reg_addr(c, C_CFG_FRAME), 32'hFF01_0FF0);
    wr(reg_addr(c, C_CFG_FRAME), prior);
    wr(reg_addr(c, C_GICFG), 9, 1);
    wr(reg_addr(c, C_TRK0), 65 << 20, 1);
    // selects and broadcast
    rd_check(reg_addr(2, C_CTRL), 0, 1);
    wr(reg_addr(3, C_CTRL), 1, 1);
    rd_check(reg_addr(5, 0), 0, 1);
    rd_check(reg_addr(6, 0), 0, 1);
    wr(reg_addr(7, C_CTRL), 1, 1);
    rd_check(reg_addr(7, C_CTRL), 0, 1);
    rd_check(tbl_address(7, TBL_PN, 0), 0, 1);
    rd_check(tbl_address(4, TBL_PN, 0), 0, 1);
    rd_check({3'd0, 4'd0, 15'h0400, 2'b00}, 0, 1);
  endtask

  task automatic test_banks();
    logic [CFG_W-1:0] b0, b1;
    logic [31:0] rd;
    bit err;
    int n;
    int c = 0;
    // commit, lock, load at the frame start into the free bank
    wr(reg_addr(c, C_CFG_KTOT), 1705);
    wr(reg_addr(c, C_COMMIT), 1);
    rd_check(reg_addr(c, C_COMMIT), 1);
    wr(reg_addr(c, C_CFG_KTOT), 999, 1);
    rd_check(reg_addr(c, C_CFG_KTOT), 1705);
    b0 = bank_of(c, 0);
    loaded_seen[c] = 0;
    frame_start(c);
    repeat (2) @(negedge clk);
    check(csr_cfg_cur[c] == 1, "switch to bank 1");
    check(loaded_seen[c] == 1, "loaded pulse");
    check(bank_of(c, 1)[CFG_KTOT_LSB+:CFG_KTOT_W] == 1705, "bank 1 holds the commit");
    check(bank_of(c, 0) == b0, "bank 0 untouched");
    rd_check(reg_addr(c, C_COMMIT), 0);
    rd_check(reg_addr(c, C_ST_STATE), 32'h0000_0700);

    // no free bank: the load waits for a frame start after the release
    wr(reg_addr(c, C_CFG_KTOT), 6817);
    wr(reg_addr(c, C_COMMIT), 1);
    loaded_seen[c] = 0;
    frame_start(c);
    repeat (2) @(negedge clk);
    check(csr_cfg_cur[c] == 1 && loaded_seen[c] == 0, "no load without a free bank");
    check(bank_of(c, 0) == b0, "busy bank untouched");
    frame_done(c, 0);
    repeat (2) @(negedge clk);
    check(csr_cfg_cur[c] == 1 && loaded_seen[c] == 0, "release alone does not load");
    rd_check(reg_addr(c, C_ST_STATE), 32'h0000_0D00);
    frame_start(c);
    repeat (2) @(negedge clk);
    check(csr_cfg_cur[c] == 0 && loaded_seen[c] == 1, "load after release");
    check(bank_of(c, 0)[CFG_KTOT_LSB+:CFG_KTOT_W] == 6817, "bank 0 holds the second commit");

    // a pending write in the cycle of the load is refused, the load copies
    // the committed value
    frame_done(c, 0);
    wr(reg_addr(c, C_CFG_KTOT), 3409);
    wr(reg_addr(c, C_COMMIT), 1);
    repeat ($urandom_range(0, 3)) @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = reg_addr(c, C_CFG_KTOT);
    pwdata  = 32'd111;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    gi_frame_start[c] = 1'b1;
    @(negedge clk);
    gi_frame_start[c] = 1'b0;
    check(pready && pslverr, "pending write in the load cycle refused");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    check(bank_of(c, 1)[CFG_KTOT_LSB+:CFG_KTOT_W] == 3409, "load took the committed value");
    rd_check(reg_addr(c, C_CFG_KTOT), 3409);
    rd_check(reg_addr(c, C_COMMIT), 0);

    // acquisition: after a restart the other bank is freed once the older
    // symbols have drained, and a commit then loads at once
    wr(reg_addr(c, C_CFG_KTOT), 853);
    wr(reg_addr(c, C_COMMIT), 1);
    repeat (5) @(negedge clk);
    check(csr_cfg_cur[c] == 1, "no load while the other bank is busy");
    loaded_seen[c] = 0;
    dat_room[c] = 1'b0;
    @(negedge clk);
    ctl_acq[c] = 1'b1;
    repeat (6) @(negedge clk);
    check(csr_cfg_cur[c] == 1 && loaded_seen[c] == 0, "no release while the estimator holds symbols");
    dat_room[c] = 1'b1;
    ce_valid[c] = 1'b1;
    repeat (3) @(negedge clk);
    check(csr_cfg_cur[c] == 1 && loaded_seen[c] == 0, "no release while cells leave the estimator");
    ce_beat[c] = 1'b1;
    ce_last[c] = 1'b1;
    @(negedge clk);
    ce_valid[c] = 1'b0;
    ce_beat[c]  = 1'b0;
    ce_last[c]  = 1'b0;
    repeat (4) @(negedge clk);
    check(csr_cfg_cur[c] == 1 && loaded_seen[c] == 0, "no release while a symbol is equalized");
    eq_beat[c] = 1'b1;
    eq_last[c] = 1'b1;
    @(negedge clk);
    eq_beat[c] = 1'b0;
    eq_last[c] = 1'b0;
    repeat (4) @(negedge clk);
    check(csr_cfg_cur[c] == 0 && loaded_seen[c] == 1, "load at once after the drain");
    check(bank_of(c, 0)[CFG_KTOT_LSB+:CFG_KTOT_W] == 853, "acquisition load");
    // no symbol is left, so the bank left by the load is free at once
    wr(reg_addr(c, C_CFG_KTOT), 1000);
    wr(reg_addr(c, C_COMMIT), 1);
    repeat (3) @(negedge clk);
    check(csr_cfg_cur[c] == 1 && bank_of(c, 1)[CFG_KTOT_LSB+:CFG_KTOT_W] == 1000,
          "second acquisition load with nothing in flight");
    ctl_acq[c] = 1'b0;
    frame_done(c, 1);
    // the other channel never moved
    check(csr_cfg_cur[1] == 0, "channel 1 bank unchanged");
  endtask

  task automatic test_tables();
    int wbank_a, wbank_b, wbank_free;
    logic [31:0] rd, data;
    bit err;
    int n;
    // stopped channel, random owner delays
    owner_random[0] = 1;
    owner_random[1] = 1;
    for (int i = 0; i < 40; i++) begin
      int c = $urandom_range(0, NCH - 1);
      logic [3:0] id = 4'($urandom_range(1, 7));
      int word = $urandom_range(0, 11);
      data = $urandom();
      apb(1, tbl_address(c, id, word), data, 4'hF, rd, err, n);
      check(!err, "table write");
      apb(0, tbl_address(c, id, word), 0, 0, rd, err, n);
      check(!err && rd == data, $sformatf("table read back %08h, expected %08h", rd, data));
    end
    // broadcast write reaches every channel
    data = 32'hB0CA_57ED;
    apb(1, tbl_address(7, TBL_PN, 5), data, 4'hF, rd, err, n);
    check(!err, "broadcast write");
    for (int c = 0; c < NCH; c++)
      check(owner_mem[c][{TBL_PN, 15'd5}] == data, "broadcast write on every channel");
    // one channel slow: the broadcast waits for both
    owner_random[1] = 0;
    owner_delay[1] = 30;
    apb(1, tbl_address(7, TBL_PN, 6), data, 4'hF, rd, err, n);
    check(!err && n >= 30, $sformatf("broadcast waits for the slow channel, %0d cycles", n));
    // bounds: an ack in the last allowed cycle passes, one later fails (an
    // owner delay of d acknowledges in request cycle d + 2)
    owner_random[0] = 0;
    owner_delay[0] = TBL_WAIT_MAX - 2;
    apb(0, tbl_address(0, TBL_PN, 5), 0, 0, rd, err, n);
    check(!err && rd == data, $sformatf("ack in the last cycle, %0d cycles", n));
    owner_delay[0] = TBL_WAIT_MAX - 1;
    apb(0, tbl_address(0, TBL_PN, 5), 0, 0, rd, err, n);
    check(err, "ack after the bound gives pslverr");
    check(n == TBL_WAIT_MAX + 2, $sformatf("expired access took %0d cycles", n));
    owner_delay[0] = -1;
    apb(1, tbl_address(0, TBL_PN, 7), 1, 4'hF, rd, err, n);
    check(err, "owner that never answers");
    rd_check(reg_addr(0, C_ST_STATE), 32'h0002_0000, 0, 32'hFFFF_0000);
    rd_check(reg_addr(0, C_IRQST), 32'h0001_0000, 0, 32'h0001_0000);
    wr(reg_addr(0, C_IRQST), 32'h0001_0000);
    owner_random[0] = 1;
    owner_random[1] = 1;
    // refused accesses
    rd_check(tbl_address(0, TBL_CIR_CAP, 0), 0, 1);
    rd_check(tbl_address(0, TBL_CON_CAP, 0), 0, 1);
    rd_check(tbl_address(0, 4'd12, 0), 0, 1);
    rd_check(tbl_address(0, TBL_P1_MAP, 32), 0, 1);
    rd_check(tbl_address(0, TBL_S12, 144), 0, 1);
    rd_check(tbl_address(0, TBL_P1_SCR, 12), 0, 1);
    rd_check(tbl_address(0, TBL_PN, 128), 0, 1);
    rd_check(tbl_address(0, TBL_WIENER, 2048), 0, 1);
    rd_check(tbl_address(0, TBL_CHFILT, 32), 0, 1);
    rd_check(tbl_address(0, TBL_CFLAG, 1 << (MAXL - 3)), 0, 1);
    wr(tbl_address(0, TBL_PN, 1), 1, 1, 4'h7);
    wr(tbl_address(0, TBL_MER, 1), 1, 1);
    owner_writes[0] = 0;
    // running channel: only free Wiener banks and MER reads
    wr(reg_addr(0, C_CFG_MODE), (10 << CFG_LOG2_LSB) | (5 << CFG_WBANK_LSB));
    wr(reg_addr(0, C_CTRL), 1);
    wr(tbl_address(0, TBL_P1_MAP, 1), 1, 1);
    rd_check(tbl_address(0, TBL_CFLAG, 1), 0, 1);
    wr(tbl_address(7, TBL_PN, 1), 1, 1);
    wr(tbl_address(0, TBL_MER, 1), 1, 1);
    wbank_a = bank_of(0, 0)[CFG_WBANK_LSB+:CFG_WBANK_W];
    wbank_b = bank_of(0, 1)[CFG_WBANK_LSB+:CFG_WBANK_W];
    wbank_free = 0;
    // a P2 symbol reads the bank after the selected one, so that bank is in use too
    while (wbank_free == 5 || wbank_free == 6 || wbank_free == wbank_a ||
           wbank_free == (wbank_a + 1) % 8 || wbank_free == wbank_b ||
           wbank_free == (wbank_b + 1) % 8)
      wbank_free++;
    wr(tbl_address(0, TBL_WIENER, 5 * 256 + 3), 1, 1);
    wr(tbl_address(0, TBL_WIENER, wbank_a * 256 + 3), 1, 1);
    wr(tbl_address(0, TBL_WIENER, wbank_b * 256 + 3), 1, 1);
    check(owner_writes[0] == 0, "refused table writes reach no owner");
    apb(0, tbl_address(0, TBL_WIENER, 5 * 256 + 3), 0, 0, rd, err, n);
    check(!err, "read of a selected Wiener bank while running");
    apb(0, tbl_address(0, TBL_MER, 100), 0, 0, rd, err, n);
    check(!err, "MER read while running");
    wr(tbl_address(0, TBL_WIENER, wbank_free * 256 + 3), 32'h0000_1234);
    rd_check(tbl_address(0, TBL_WIENER, wbank_free * 256 + 3), 32'h0000_1234);
    wr(tbl_address(1, TBL_P1_MAP, 1), 1);
    wr(reg_addr(0, C_CTRL), 0);
    wr(tbl_address(0, TBL_P1_MAP, 1), 1);
  endtask

  // Tables of a running channel while it waits for its acquisition
  // configuration
  task automatic test_acq_tables();
    logic [31:0] rd;
    bit err;
    int n;
    int c = 0;
    int writes;
    owner_random[0] = 1;
    owner_random[1] = 1;
    wr(reg_addr(c, C_CFG_MODE), (10 << CFG_LOG2_LSB) | (2 << CFG_WBANK_LSB));
    wr(reg_addr(c, C_CTRL), 1);
    wr(reg_addr(1, C_CTRL), 1);
    @(negedge clk);
    ctl_acq[c] = 1'b1;
    repeat (2) @(negedge clk);
    wr(reg_addr(c, C_COMMIT), 1);
    repeat (2) @(negedge clk);
    rd_check(reg_addr(c, C_COMMIT), 0);

    // closed before the control unit waits for the configuration
    wr(tbl_address(c, TBL_CFLAG, 3), 32'h1111_0001, 1);
    rd_check(reg_addr(c, C_ST_STATE), 0, 0, 32'h0000_2000);

    // open: post-FFT tables only, any Wiener bank, reads too
    @(negedge clk);
    ctl_cfg_wait[c] = 1'b1;
    @(negedge clk);
    rd_check(reg_addr(c, C_ST_STATE), 32'h0000_3000, 0, 32'h0000_3000);
    writes = owner_writes[c];
    wr(tbl_address(c, TBL_CFLAG, 3), 32'h1111_0001);
    wr(tbl_address(c, TBL_CFLAG, (1 << (MAXL - 3)) - 1), 32'h2222_0002);
    wr(tbl_address(c, TBL_PN, 9), 32'h3333_0003);
    wr(tbl_address(c, TBL_WIENER, 2 * 256 + 7), 32'h0000_4444);
    wr(tbl_address(c, TBL_WIENER, 3 * 256 + 7), 32'h0000_5555);
    check(owner_writes[c] == writes + 5, "window writes reach the owner");
    rd_check(tbl_address(c, TBL_CFLAG, 3), 32'h1111_0001);
    rd_check(tbl_address(c, TBL_PN, 9), 32'h3333_0003);
    rd_check(tbl_address(c, TBL_WIENER, 2 * 256 + 7), 32'h0000_4444);
    wr(tbl_address(c, TBL_P1_MAP, 1), 1, 1);
    wr(tbl_address(c, TBL_S12, 1), 1, 1);
    wr(tbl_address(c, TBL_P1_SCR, 1), 1, 1);
    wr(tbl_address(c, TBL_CHFILT, 1), 1, 1);
    wr(tbl_address(c, TBL_MER, 1), 1, 1);
    rd_check(tbl_address(c, TBL_P1_MAP, 1), 0, 1);
    // a broadcast needs every running channel in its window
    wr(tbl_address(7, TBL_CFLAG, 4), 32'h6666_0006, 1);
    wr(reg_addr(1, C_CTRL), 0);
    wr(tbl_address(7, TBL_CFLAG, 4), 32'h6666_0006);
    check(owner_mem[0][{TBL_CFLAG, 15'd4}] == 32'h6666_0006 &&
          owner_mem[1][{TBL_CFLAG, 15'd4}] == 32'h6666_0006, "broadcast in the window");
    check(owner_writes[c] == writes + 6, "refused window writes reach no owner");

    // in the window every Wiener bank may be written, the selected ones too,
    // because no symbol of the channel is left to read them
    wr(reg_addr(c, C_CFG_MODE), (10 << CFG_LOG2_LSB) | (6 << CFG_WBANK_LSB));
    for (int b = 0; b < 8; b++) wr(tbl_address(c, TBL_WIENER, b * 256 + 9), 32'h0000_0100 + b);
    for (int b = 0; b < 8; b++)
      check(owner_mem[c][{TBL_WIENER, 15'(b * 256 + 9)}] == 32'h0000_0100 + b,
            $sformatf("window write of Wiener bank %0d", b));
    writes = owner_writes[c];

    // a C_COMMIT write of 0 commits nothing and leaves the window open
    wr(reg_addr(c, C_COMMIT), 0);
    repeat (2) @(negedge clk);
    rd_check(reg_addr(c, C_COMMIT), 0);
    rd_check(reg_addr(c, C_ST_STATE), 32'h0000_3000, 0, 32'h0000_3000);

    // the window commit loads at once and closes the window
    loaded_seen[c] = 0;
    wr(reg_addr(c, C_COMMIT), 1);
    repeat (2) @(negedge clk);
    check(loaded_seen[c] == 1, "window commit loads at once");
    rd_check(reg_addr(c, C_COMMIT), 0);

    // after the load, until the control unit leaves its waiting states
    wr(tbl_address(c, TBL_CFLAG, 3), 32'h9999_0009, 1);
    wr(tbl_address(c, TBL_PN, 9), 32'h9999_0009, 1);
    rd_check(reg_addr(c, C_ST_STATE), 0, 0, 32'h0000_2000);
    @(negedge clk);
    ctl_cfg_wait[c] = 1'b0;
    @(negedge clk);
    wr(tbl_address(c, TBL_CFLAG, 3), 32'hAAAA_000A, 1);
    check(owner_writes[c] == writes && owner_mem[c][{TBL_CFLAG, 15'd3}] == 32'h1111_0001,
          "no write after the window");

    // a new acquisition with older symbols downstream: the window opens only
    // once the estimator is empty and the last carrier reached the cell mapper
    ctl_gen[c*GEN_W+:GEN_W] = ctl_gen[c*GEN_W+:GEN_W] + 1;
    dat_room[c] = 1'b0;
    ce_valid[c] = 1'b1;
    repeat (3) @(negedge clk);
    ctl_cfg_wait[c] = 1'b1;
    repeat (2) @(negedge clk);
    rd_check(reg_addr(c, C_ST_STATE), 32'h0000_1000, 0, 32'h0000_3000);
    wr(tbl_address(c, TBL_CFLAG, 3), 32'hCCCC_000C, 1);
    dat_room[c] = 1'b1;
    ce_beat[c] = 1'b1;
    ce_last[c] = 1'b1;
    @(negedge clk);
    ce_valid[c] = 1'b0;
    ce_beat[c]  = 1'b0;
    ce_last[c]  = 1'b0;
    repeat (2) @(negedge clk);
    rd_check(reg_addr(c, C_ST_STATE), 32'h0000_1000, 0, 32'h0000_3000);
    wr(tbl_address(c, TBL_WIENER, 6 * 256 + 9), 32'h0000_0DDD, 1);
    eq_beat[c] = 1'b1;
    @(negedge clk);
    eq_last[c] = 1'b1;
    @(negedge clk);
    eq_beat[c] = 1'b0;
    eq_last[c] = 1'b0;
    @(negedge clk);
    rd_check(reg_addr(c, C_ST_STATE), 32'h0000_3000, 0, 32'h0000_3000);
    check(owner_writes[c] == writes, "no window write while older symbols remain");
    wr(tbl_address(c, TBL_CFLAG, 3), 32'hBBBB_000B);
    rd_check(tbl_address(c, TBL_CFLAG, 3), 32'hBBBB_000B);
    @(negedge clk);
    ctl_cfg_wait[c] = 1'b0;

    // a commit outstanding when the wait begins keeps the window closed; it
    // loads once a bank is free and a table access in that cycle is refused
    dat_room[c] = 1'b0;
    ctl_gen[c*GEN_W+:GEN_W] = ctl_gen[c*GEN_W+:GEN_W] + 1;
    wr(reg_addr(c, C_COMMIT), 1);
    repeat (2) @(negedge clk);
    rd_check(reg_addr(c, C_ST_STATE), 32'h0000_0000, 0, 32'h0000_0800);
    wr(reg_addr(c, C_COMMIT), 1);
    repeat (2) @(negedge clk);
    rd_check(reg_addr(c, C_COMMIT), 1);
    ctl_cfg_wait[c] = 1'b1;
    repeat (2) @(negedge clk);
    rd_check(reg_addr(c, C_ST_STATE), 32'h0000_1800, 0, 32'h0000_3800);
    wr(tbl_address(c, TBL_CFLAG, 3), 32'h7777_0007, 1);
    loaded_seen[c] = 0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = tbl_address(c, TBL_CFLAG, 3);
    pwdata  = 32'h8888_0008;
    pstrb   = 4'hF;
    dat_room[c] = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check(csr_cfg_loaded[c], "load in the first access cycle");
    check(pready && pslverr, "table write in the load cycle refused");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    rd_check(reg_addr(c, C_COMMIT), 0);
    rd_check(reg_addr(c, C_ST_STATE), 32'h0000_1000, 0, 32'h0000_3800);
    check(owner_mem[c][{TBL_CFLAG, 15'd3}] == 32'hBBBB_000B, "no write around the late load");
    @(negedge clk);
    ctl_cfg_wait[c] = 1'b0;
    ctl_acq[c] = 1'b0;
    frame_done(c, 0);
    wr(reg_addr(c, C_CTRL), 0);
    wr(reg_addr(c, C_CFG_MODE), 10 << CFG_LOG2_LSB);
  endtask

  // Bank release in acquisition with the sequences of the control unit
  task automatic test_acq_release();
    int c = 1;
    wr(reg_addr(c, C_CFG_MODE), 11 << CFG_LOG2_LSB);
    // the older bank busy from a frame that never reported its end
    wr(reg_addr(c, C_COMMIT), 1);
    frame_start(c);
    repeat (2) @(negedge clk);
    rd_check(reg_addr(c, C_ST_STATE), 32'h0000_0700, 0, 32'h0000_0700);

    // a commit while the channel is stopped loads at the restart, and the
    // window commit after the P1 decision loads too
    wr(reg_addr(c, C_CFG_KTOT), 1705);
    wr(reg_addr(c, C_COMMIT), 1);
    wr(reg_addr(c, C_CTRL), 1);
    loaded_seen[c] = 0;
    ctl_gen[c*GEN_W+:GEN_W] = ctl_gen[c*GEN_W+:GEN_W] + 1;
    ctl_acq[c] = 1'b1;
    repeat (4) @(negedge clk);
    check(loaded_seen[c] == 1, "commit made while stopped loads at the restart");
    repeat (20) @(negedge clk);
    ctl_cfg_wait[c] = 1'b1;
    repeat (2) @(negedge clk);
    rd_check(reg_addr(c, C_ST_STATE), 32'h0000_3000, 0, 32'h0000_3000);
    wr(tbl_address(c, TBL_CFLAG, 1), 32'h0000_0001);
    wr(reg_addr(c, C_COMMIT), 1);
    repeat (2) @(negedge clk);
    check(loaded_seen[c] == 2, "window commit loads after a commit made while stopped");
    repeat (2) @(negedge clk);
    ctl_cfg_wait[c] = 1'b0;

    // a restart that keeps ctl_acq high, with symbols of the first
    // acquisition still downstream: the next window commit loads
    @(negedge clk);
    dat_room[c] = 1'b0;
    ctl_gen[c*GEN_W+:GEN_W] = ctl_gen[c*GEN_W+:GEN_W] + 1;
    repeat (50) @(negedge clk);
    ctl_cfg_wait[c] = 1'b1;
    repeat (4) @(negedge clk);
    rd_check(reg_addr(c, C_ST_STATE), 32'h0000_1000, 0, 32'h0000_3000);
    dat_room[c] = 1'b1;
    repeat (2) @(negedge clk);
    rd_check(reg_addr(c, C_ST_STATE), 32'h0000_3000, 0, 32'h0000_3000);
    wr(reg_addr(c, C_COMMIT), 1);
    repeat (2) @(negedge clk);
    check(loaded_seen[c] == 3, "window commit of the second acquisition loads");
    rd_check(reg_addr(c, C_COMMIT), 0);
    repeat (2) @(negedge clk);
    ctl_cfg_wait[c] = 1'b0;

    // the full configuration then loads at the next frame start
    wr(reg_addr(c, C_COMMIT), 1);
    ctl_acq[c] = 1'b0;
    frame_start(c);
    repeat (2) @(negedge clk);
    check(loaded_seen[c] == 4, "full configuration loads at the frame start");
    frame_done(c, csr_cfg_cur[c]);

    // a load that lands up to two cycles before ctl_cfg_wait rises reaches the
    // control unit in P1_OFFSET and keeps the window closed, one earlier does not
    ctl_gen[c*GEN_W+:GEN_W] = ctl_gen[c*GEN_W+:GEN_W] + 1;
    ctl_acq[c] = 1'b1;
    for (int d = 0; d < 3; d++) begin
      repeat (4) @(negedge clk);
      fork
        wr(reg_addr(c, C_COMMIT), 1);
        begin
          while (!csr_cfg_loaded[c]) @(negedge clk);
          repeat (d) @(negedge clk);
          ctl_cfg_wait[c] = 1'b1;
        end
      join
      repeat (3) @(negedge clk);
      rd_check(reg_addr(c, C_ST_STATE), (d < 2) ? 32'h0000_1000 : 32'h0000_3000, 0,
               32'h0000_3000);
      ctl_cfg_wait[c] = 1'b0;
      @(negedge clk);
    end
    ctl_acq[c] = 1'b0;
    frame_done(c, csr_cfg_cur[c]);
    wr(reg_addr(c, C_CTRL), 0);
    wr(reg_addr(c, C_CFG_MODE), 10 << CFG_LOG2_LSB);
  endtask

  task automatic test_interrupts();
    logic [31:0] value;
    int c = 1;
    wr(reg_addr(c, C_IRQST), IRQ_ALL);
    for (int w = 0; w < 8; w++) wr(reg_addr(c, C_ST_EVCNT + 4 * w), 0);
    wr(reg_addr(c, C_IRQEN), 0);
    // events raise sticky status and counters
    for (int e = 0; e < EV_W; e++) begin
      repeat (e + 1) begin
        @(negedge clk);
        ch_ev[c*EV_W+e] = 1'b1;
        @(negedge clk);
        ch_ev[c*EV_W+e] = 1'b0;
      end
    end
    @(negedge clk);
    fft_ev_deadline = 1'b1;
    fft_ev_ch = 2'(c);
    @(negedge clk);
    fft_ev_deadline = 1'b0;
    rd_check(reg_addr(c, C_IRQST), 32'h0000_FFFF);
    rd_check(reg_addr(0, C_IRQST), 32'h0000_0000, 0, 32'h0000_FFFF);
    for (int w = 0; w < 8; w++)
      rd_check(reg_addr(c, C_ST_EVCNT + 4 * w),
               {16'(2 * w + 2 + (2 * w + 1 == EV_DEADLINE)), 16'(2 * w + 1 + (2 * w == EV_DEADLINE))});
    check(!irq, "no interrupt while disabled");
    wr(reg_addr(c, C_IRQEN), 32'h0000_0010);
    repeat (2) @(negedge clk);
    check(irq, "interrupt raised");
    rd_check(reg_addr(4, G_IRQ), 1 << c);
    wr(reg_addr(c, C_IRQST), 32'h0000_FFEF);
    check(irq, "interrupt held by its own bit");
    wr(reg_addr(c, C_IRQST), 32'h0000_0010);
    repeat (2) @(negedge clk);
    check(!irq, "interrupt cleared");
    rd_check(reg_addr(c, C_IRQST), 0);
    // clear on write by half
    wr(reg_addr(c, C_ST_EVCNT), 0, 0, 4'b0011);
    rd_check(reg_addr(c, C_ST_EVCNT), 32'h0002_0000);
    // saturation
    @(negedge clk);
    ch_ev[c*EV_W+EV_LOCK] = 1'b1;
    repeat (70000) @(negedge clk);
    ch_ev[c*EV_W+EV_LOCK] = 1'b0;
    rd_value(reg_addr(c, C_ST_EVCNT + 4), value);
    check(value[31:16] == 16'hFFFF, "event counter saturates");
    wr(reg_addr(c, C_IRQST), IRQ_ALL);
  endtask

  // ==========================================================================
  // Captures: stimulus and the model of their specification
  // ==========================================================================
  typedef struct {
    int kind;
    int ch;
    int gen;
    int log2n;
    int frm;
    int sym;
    int woff;
    int exp;
    int k0;
    int bank;
  } job_t;

  // expected capture state
  typedef struct {
    bit armed;
    bit cont;
    int ch;
    bit done;
    bit cut;
    int count;
    int seq;
    bit ovw;
    logic [31:0] tag;
    logic [31:0] woff;
    logic [31:0] exp2;
    logic [31:0] words[$];
  } cap_model_t;

  cap_model_t cir_m;
  cap_model_t con_m;
  bit cir_busy = 0;
  bit cir_odd = 0;
  bit con_busy = 0;
  int con_type = STYPE_DATA;
  bit con_all = 0;
  int con_frm = 0;
  int con_sym = 0;
  bit con_mfrm = 0;
  bit con_msym = 0;
  int con_k0 = 0;
  int cap_irq[NCH][2];

  // done pulses at each channel's interrupt status input
  for (genvar c = 0; c < NCH; c++) begin : g_cap_irq
    always @(posedge clk) begin
      if (rst_n === 1'b1 && dut.g_ch[c].u_chan.cap_done[0]) cap_irq[c][0]++;
      if (rst_n === 1'b1 && dut.g_ch[c].u_chan.cap_done[1]) cap_irq[c][1]++;
    end
  end

  function automatic logic [JT_W-1:0] make_tag(job_t j, int stype);
    logic [JT_W-1:0] t = '0;
    for (int b = 0; b < JT_W; b += 32) t[b+:32] = $urandom();
    t[JT_KIND_LSB+:KIND_W] = j.kind;
    t[JT_CH_LSB+:CH_W]     = j.ch;
    t[JT_GEN_LSB+:GEN_W]   = j.gen;
    t[JT_LOG2_LSB+:4]      = j.log2n;
    t[JT_FRM_LSB+:FRM_W]   = j.frm;
    t[JT_SYM_LSB+:SYM_W]   = j.sym;
    t[JT_WOFF_LSB+:WOFF_W] = j.woff;
    t[JT_STYPE_LSB+:STYPE_W] = stype;
    t[JT_K0_LSB+:K_W]      = j.k0;
    t[JT_BANK_LSB]         = j.bank;
    return t;
  endfunction

  // the bank of each channel with CFG_MISO clear and set, from cir_bank_modes
  int mode_bank[NCH][2];

  // the even job of a MISO pair when miso is set, labelled from 0
  function automatic job_t cir_job(int ch, int log2n, bit miso = 0);
    job_t j;
    j.kind  = KIND_CIR;
    j.ch    = ch;
    j.gen   = ctl_gen[ch*GEN_W+:GEN_W];
    j.log2n = log2n;
    j.frm   = $urandom_range(0, 255);
    j.sym   = $urandom_range(0, 4095);
    j.woff  = $urandom_range(0, 65535);
    j.exp   = $urandom_range(0, 63);
    j.k0    = 0;
    j.bank  = mode_bank[ch][miso];
    return j;
  endfunction

  // the odd job of a pair: same symbol, labels from M2, its own exponent
  function automatic job_t cir_odd_job(job_t even);
    job_t j = even;
    j.k0  = 1 << even.log2n;
    j.exp = $urandom_range(0, 63);
    return j;
  endfunction

  // Model of a CIR capture at the first beat of a job, from the interface
  // specification: the armed capture takes a job of its channel's current
  // generation whose first label is 0, and after the even job of a MISO pair
  // the next CIR job of the channel. It stores the first CIR_DEPTH taps.
  function automatic bit cir_current(job_t j);
    return j.kind == KIND_CIR && j.ch == cir_m.ch && j.gen == ctl_gen[cir_m.ch*GEN_W+:GEN_W];
  endfunction

  function automatic bit cir_takes(job_t j);
    return cir_m.armed && cir_current(j) && j.k0 == 0;
  endfunction

  // One job on the transform output bus. A job of more than 1,024 bins
  // gives way to a 1,024-bin P1 job of the other channel after its first
  // block, as a preemption does.
  task automatic send_job(job_t j, input int gap_max = 0, input bit preempt = 0,
                          input int abort_at = -1);
    int n = 1 << j.log2n;
    bit odd = cir_busy && cir_odd && cir_current(j);
    bit take = odd || cir_takes(j);
    bit miso = 0;
    logic [JT_W-1:0] tag = make_tag(j, STYPE_CIR);
    if (take) cir_busy = 1;
    if (take && !odd) begin
      miso        = bank_of(j.ch, j.bank)[CFG_MISO_LSB];
      cir_m.ovw   = 1;
      cir_m.done  = 0;
      cir_m.cut   = 0;
      cir_m.count = 0;
      cir_m.words.delete();
      cir_m.tag   = {8'(signed'(6'(j.exp))), 4'(j.log2n), 12'(j.sym), 8'(j.frm)};
      cir_m.woff  = {{16{j.woff[15]}}, 16'(j.woff)};
      cir_m.exp2  = 0;
    end
    if (odd) cir_m.exp2 = {24'd0, 8'(signed'(6'(j.exp)))};
    for (int k = 0; k < n; k++) begin
      logic [31:0] word = $urandom();
      if (k == abort_at) begin
        // the channel restarts: its generation steps and the unload stops
        @(negedge clk);
        fo_valid = 0;
        ctl_gen[j.ch*GEN_W+:GEN_W] = ctl_gen[j.ch*GEN_W+:GEN_W] + 1;
        if (take) cir_busy = 0;
        if (take) cir_odd = 0;
        return;
      end
      if (preempt && k == 1024) begin
        job_t other = j;
        other.kind = KIND_P1;
        other.ch = (j.ch + 1) % NCH;
        other.log2n = 10;
        send_job(other);
      end
      repeat ($urandom_range(0, gap_max)) begin
        @(negedge clk);
        fo_valid = 0;
        fo_re    = $urandom();
        fo_first = $urandom();
        fo_last  = $urandom();
      end
      @(negedge clk);
      // a disarm abandons the capture
      if (take && !cir_busy) take = 0;
      fo_valid = 1;
      fo_tag   = tag;
      fo_exp   = j.exp;
      fo_re    = word[15:0];
      fo_im    = word[31:16];
      fo_first = (k == 0);
      fo_last  = (k == n - 1);
      if (take) begin
        if (cir_m.count < CIR_DEPTH) begin
          cir_m.words.push_back(word);
          cir_m.count++;
        end else cir_m.cut = 1;
      end
    end
    @(negedge clk);
    fo_valid = 0;
    fo_first = 0;
    fo_last  = 0;
    if (take && miso) begin
      cir_odd = 1;
    end else if (take) begin
      cir_busy   = 0;
      cir_odd    = 0;
      cir_m.done = 1;
      cir_m.seq  = (cir_m.seq + 1) % 256;
      cir_m.armed = cir_m.cont;
    end
  endtask

  task automatic cir_arm(bit arm, bit cont, int ch);
    wr(reg_addr(4, G_CIR_CTRL), {28'd0, 2'(ch), cont, arm});
    cir_m.armed = arm;
    cir_m.cont  = cont;
    cir_m.ch    = ch;
    cir_busy    = 0;
    cir_odd     = 0;
  endtask

  function automatic logic [31:0] cap_stat(cap_model_t m, bit busy);
    return {16'(m.count), 8'(m.seq), 3'd0, m.ovw, m.cut, m.done, busy, m.armed};
  endfunction

  // a status read clears the overwritten flag of the capture
  task automatic cir_stat_check();
    rd_check(reg_addr(4, G_CIR_STAT), cap_stat(cir_m, 0));
    cir_m.ovw = 0;
  endtask

  task automatic con_stat_check();
    rd_check(reg_addr(4, G_CON_STAT), cap_stat(con_m, 0));
    con_m.ovw = 0;
  endtask

  // Status, tags and every listed word against the model. Every read goes
  // through one call, because the compiled simulator copies a task into each
  // place that calls it.
  task automatic cir_compare(input int words_to_read = -1);
    int n = cir_m.count;
    int reads = (words_to_read < 0 || words_to_read >= n) ? n : words_to_read;
    logic [31:0] rd;
    bit err;
    int cycles;
    repeat (3) @(negedge clk);
    cir_stat_check();
    if (cir_m.done) begin
      apb(0, tbl_address(4, TBL_CIR_CAP, 0), 0, 0, rd, err, cycles);
      check(!err && cycles == 3, $sformatf("capture read took %0d access cycles", cycles));
    end
    // -3 to -1 the tag, offset and EXP2, then the words, then the one past them
    for (int i = -3; i <= reads; i++) begin
      logic [23:0] addr;
      logic [31:0] want = 0;
      bit refused = 0;
      int w;
      if (!cir_m.done) begin
        if (i != 0) continue;
        addr = tbl_address(4, TBL_CIR_CAP, 0);
        refused = 1;
      end else if (i < 0) begin
        addr = reg_addr(4, (i == -3) ? G_CIR_TAG : (i == -2) ? G_CIR_WOFF : G_CIR_EXP2);
        want = (i == -3) ? cir_m.tag : (i == -2) ? cir_m.woff : cir_m.exp2;
      end else if (i == reads) begin
        if (n >= CIR_DEPTH) continue;
        addr = tbl_address(4, TBL_CIR_CAP, n);
        refused = 1;
      end else begin
        w = (reads == n || i < 8) ? i : (i < 16) ? n - 1 - (i - 8) : $urandom_range(0, n - 1);
        addr = tbl_address(4, TBL_CIR_CAP, w);
        want = cir_m.words[w];
      end
      rd_check(addr, want, refused);
    end
  endtask

  // Load the free bank of channel c with the other CFG_MISO, so that the
  // channel has a SISO and a MISO bank for the capture jobs to name.
  task automatic cir_bank_modes(input int c);
    logic [31:0] mode;
    if (bank_of(c, 0)[CFG_MISO_LSB] != bank_of(c, 1)[CFG_MISO_LSB]) begin
      for (int b = 0; b < 2; b++) mode_bank[c][bank_of(c, b)[CFG_MISO_LSB]] = b;
      return;
    end
    rd_value(reg_addr(c, C_COMMIT), mode);
    if (mode[0]) begin
      frame_done(c, !csr_cfg_cur[c]);
      frame_start(c);
    end
    rd_value(reg_addr(c, C_CFG_MODE), mode);
    mode[CFG_MISO_LSB] = !bank_of(c, 0)[CFG_MISO_LSB];
    wr(reg_addr(c, C_CFG_MODE), mode);
    model_reg[c][C_CFG_MODE] = mode;
    wr(reg_addr(c, C_COMMIT), 1);
    frame_done(c, !csr_cfg_cur[c]);
    frame_start(c);
    repeat (2) @(negedge clk);
    frame_done(c, !csr_cfg_cur[c]);
    check(bank_of(c, 0)[CFG_MISO_LSB] != bank_of(c, 1)[CFG_MISO_LSB],
          $sformatf("channel %0d has a SISO and a MISO bank", c));
    for (int b = 0; b < 2; b++) mode_bank[c][bank_of(c, b)[CFG_MISO_LSB]] = b;
  endtask

  // A MISO pair: the even job, a gap with a job of the other channel and
  // idle cycles, then the odd job.
  task automatic send_pair(job_t even, input int gap_max = 0);
    job_t jobs[3] = '{even, cir_job((even.ch + 1) % NCH, 9), cir_odd_job(even)};
    foreach (jobs[i]) begin
      if (i == 1) repeat ($urandom_range(1, 20)) @(negedge clk);
      send_job(jobs[i], (i == 1) ? 0 : gap_max);
    end
  endtask

  task automatic test_cir_miso();
    job_t j;
    logic [31:0] rd;
    bit err;
    int n;
    int irq0;
    for (int c = 0; c < NCH; c++) wr(reg_addr(c, C_IRQST), IRQ_ALL);

    // one-shot pair on channel 1, with the interrupt after the odd job
    irq0 = cap_irq[1][0];
    cir_arm(1, 0, 1);
    j = cir_job(1, 9, 1);
    send_job(j, 2);
    repeat (3) @(negedge clk);
    check(cir_busy && cir_odd && cir_m.count == 512, "model waits for the odd job");
    rd_check(reg_addr(4, G_CIR_STAT), cap_stat(cir_m, 1));
    cir_m.ovw = 0;
    rd_check(tbl_address(4, TBL_CIR_CAP, 0), 0, 1);
    rd_check(reg_addr(4, G_CIR_EXP2), 0);
    check(cap_irq[1][0] == irq0, "no done pulse after the even job");
    send_job(cir_job(0, 9));
    j = cir_odd_job(j);
    j.exp = 62;
    send_job(j, 2);
    check(!cir_busy && cir_m.done && cir_m.count == 1024, "model took the pair");
    cir_compare();
    check(cap_irq[1][0] == irq0 + 1, "one done pulse for the pair");
    rd_check(reg_addr(4, G_CIR_EXP2), 32'h0000_00FE);
    wr(reg_addr(4, G_CIR_EXP2), 0, 1);
    // one-shot: the next pair passes by
    send_pair(cir_job(1, 9, 1));
    cir_compare(24);

    // continuous on channel 0: a SISO job, a pair, a SISO job, EXP2 back to 0
    n = cir_m.seq;
    cir_arm(1, 1, 0);
    send_job(cir_job(0, 10));
    cir_compare(24);
    send_pair(cir_job(0, 10, 1), 1);
    cir_compare();
    send_job(cir_job(0, 9));
    cir_compare(24);
    rd_check(reg_addr(4, G_CIR_EXP2), 0);
    check(cir_m.seq == (n + 3) % 256, "a pair counts as one capture");

    // armed between the two jobs: the odd job, labelled from M2, is not
    // taken and the capture waits for the next pair
    cir_arm(0, 0, 0);
    j = cir_job(0, 9, 1);
    send_job(j);
    cir_arm(1, 0, 0);
    send_job(cir_odd_job(j));
    check(!cir_busy && cir_m.armed, "model leaves the odd job alone");
    cir_compare(24);
    send_pair(cir_job(0, 9, 1));
    cir_compare();

    // a byte-0 write between the two jobs abandons the pair and re-arms
    cir_arm(1, 0, 0);
    j = cir_job(0, 10, 1);
    send_job(j);
    cir_arm(1, 0, 0);
    cir_m.done = 0;
    send_job(cir_odd_job(j));
    cir_compare();
    send_pair(cir_job(0, 10, 1));
    cir_compare(40);

    // a restart between the two jobs abandons the capture, which stays
    // armed with the even job's words counted; the odd job of the old
    // generation and a stray odd job of the new one pass by
    cir_arm(1, 0, 1);
    j = cir_job(1, 10, 1);
    send_job(j);
    @(negedge clk);
    ctl_gen[1*GEN_W+:GEN_W] = ctl_gen[1*GEN_W+:GEN_W] + 1;
    cir_busy = 0;
    cir_odd  = 0;
    cir_m.done = 0;
    send_job(cir_odd_job(j));
    j = cir_job(1, 10, 1);
    send_job(cir_odd_job(j));
    cir_compare();
    check(cir_m.count == 1024 && cir_m.armed, "abandoned pair keeps its count");
    send_pair(cir_job(1, 10, 1), 1);
    cir_compare(40);
    // a restart inside the odd job
    cir_arm(1, 0, 1);
    j = cir_job(1, 9, 1);
    send_job(j);
    send_job(cir_odd_job(cir_job(1, 9, 1)), 0, 0, 100);
    cir_m.done = 0;
    cir_m.count = 612;
    cir_compare();
    send_pair(cir_job(1, 9, 1));
    cir_compare();

    // a read whose first access cycle carries the first bin of the odd job
    cir_arm(1, 0, 1);
    j = cir_job(1, 9, 1);
    send_job(j);
    @(negedge clk);
    fork
      send_job(cir_odd_job(j));
      begin
        psel    = 1'b1;
        penable = 1'b0;
        pwrite  = 1'b0;
        paddr   = reg_addr(4, G_CIR_EXP2);
        pstrb   = 4'h0;
        @(negedge clk);
        penable = 1'b1;
        check(fo_valid && fo_first, "first odd bin in the first access cycle");
        @(negedge clk);
        check(pready && !pslverr && prdata == 0, "EXP2 before the odd job's first bin");
        @(negedge clk);
        psel    = 1'b0;
        penable = 1'b0;
      end
    join
    cir_compare(24);

    // the pair at the size that fills the RAM, then one past it: the odd
    // job is dropped whole and sets CUT, DONE still follows its last word
    cir_arm(1, 0, 0);
    send_pair(cir_job(0, MAXL - 2, 1));
    check(!cir_m.cut && cir_m.count == CIR_DEPTH, "pair fills the RAM");
    cir_compare(64);
    rd_check(tbl_address(4, TBL_CIR_CAP, CIR_DEPTH / 2), cir_m.words[CIR_DEPTH/2]);
    rd_check(tbl_address(4, TBL_CIR_CAP, CIR_DEPTH - 1), cir_m.words[CIR_DEPTH-1]);
    cir_arm(1, 0, 0);
    irq0 = cap_irq[0][0];
    j = cir_job(0, MAXL - 1, 1);
    send_job(j);
    repeat (3) @(negedge clk);
    check(cap_irq[0][0] == irq0, "no done pulse with the RAM full after the even job");
    rd_check(reg_addr(4, G_CIR_STAT), cap_stat(cir_m, 1));
    cir_m.ovw = 0;
    send_job(cir_odd_job(j));
    check(cir_m.cut && cir_m.count == CIR_DEPTH, "model drops the odd job");
    cir_compare(64);
    check(cap_irq[0][0] == irq0 + 1, "done pulse after the dropped odd job");
    rd_check(tbl_address(4, TBL_CIR_CAP, CIR_DEPTH - 1), cir_m.words[CIR_DEPTH-1]);
    for (int c = 0; c < NCH; c++) wr(reg_addr(c, C_IRQST), IRQ_ALL);
  endtask

  task automatic test_cir_capture();
    job_t j;
    logic [31:0] rd;
    bit err;
    int n;
    int irq0;
    for (int c = 0; c < NCH; c++) wr(reg_addr(c, C_IRQST), IRQ_ALL);
    for (int c = 0; c < NCH; c++) cir_bank_modes(c);
    cir_m.seq = 0;
    cir_m.done = 0;
    cir_m.count = 0;
    // nothing captured yet
    rd_check(tbl_address(4, TBL_CIR_CAP, 0), 0, 1);
    rd_check(tbl_address(4, TBL_CIR_CAP, CIR_DEPTH), 0, 1);
    // a channel past NCH is refused
    wr(reg_addr(4, G_CIR_CTRL), 32'h0000_0009, 1);
    rd_check(reg_addr(4, G_CIR_CTRL), 0);

    // one-shot on channel 1: other kinds, channels and generations pass by
    cir_arm(1, 0, 1);
    cir_stat_check();
    j = cir_job(1, 9);
    j.kind = KIND_DATA;
    send_job(j);
    send_job(cir_job(0, 9));
    j = cir_job(1, 9);
    j.gen = j.gen + 1;
    send_job(j);
    cir_stat_check();
    irq0 = cap_irq[1][0];
    wr(reg_addr(1, C_IRQEN), 1 << 17);
    check(!irq, "no interrupt before the CIR capture");
    send_job(cir_job(1, 9), 3);
    cir_compare();
    check(irq, "CIR capture interrupt");
    rd_check(reg_addr(4, G_IRQ), 2);
    rd_check(reg_addr(1, C_IRQST), 32'h0002_0000);
    wr(reg_addr(1, C_IRQST), 1 << 17);
    wr(reg_addr(1, C_IRQEN), 0);
    repeat (2) @(negedge clk);
    check(!irq, "CIR capture interrupt cleared");
    check(cap_irq[1][0] == irq0 + 1 && cap_irq[0][0] == 0, "CIR done event on channel 1");
    rd_check(reg_addr(1, C_IRQST), 32'h0000_0000, 0, 32'h0006_0000);
    rd_check(reg_addr(0, C_IRQST), 32'h0000_0000, 0, 32'h0006_0000);
    wr(tbl_address(4, TBL_CIR_CAP, 0), 1, 1);
    rd_check(tbl_address(1, TBL_CIR_CAP, 0), 0, 1);
    rd_check(tbl_address(1, TBL_CON_CAP, 0), 0, 1);
    // one-shot takes no second job
    send_job(cir_job(1, 10));
    cir_compare(20);

    // continuous on channel 0, a preempted 2K job and its successor
    cir_arm(1, 1, 0);
    send_job(cir_job(0, 11), 0, 1);
    cir_compare(40);
    send_job(cir_job(0, 10), 1);
    cir_compare();
    check(cir_m.seq == 3, "three captures completed");

    // a read whose first access cycle carries the first bin of a new job
    @(negedge clk);
    fork
      send_job(cir_job(0, 9));
      begin
        psel    = 1'b1;
        penable = 1'b0;
        pwrite  = 1'b0;
        paddr   = tbl_address(4, TBL_CIR_CAP, 3);
        pstrb   = 4'h0;
        @(negedge clk);
        penable = 1'b1;
        check(fo_valid && fo_first, "first bin in the first access cycle");
        @(negedge clk);
        while (!pready) @(negedge clk);
        check(pslverr && prdata == 0, "CIR read in the cycle a capture starts refused");
        @(negedge clk);
        psel    = 1'b0;
        penable = 1'b0;
      end
    join
    cir_compare();

    // a read while a capture runs is refused and the capture goes on
    fork
      send_job(cir_job(0, 12), 0);
      begin
        repeat (200) @(negedge clk);
        apb(0, tbl_address(4, TBL_CIR_CAP, 5), 0, 0, rd, err, n);
        check(err && rd == 0, "CIR read while running refused");
        apb(0, reg_addr(4, G_CIR_STAT), 0, 0, rd, err, n);
        cir_m.ovw = 0;
        check(!err && rd[CAP_BUSY_LSB] && !rd[CAP_DONE_LSB], "CIR busy while running");
      end
    join
    cir_compare(40);

    // a restart of the channel abandons the capture, which stays armed
    send_job(cir_job(0, 11), 0, 0, 700);
    cir_m.done = 0;
    cir_m.count = 700;
    cir_stat_check();
    rd_check(tbl_address(4, TBL_CIR_CAP, 0), 0, 1);
    send_job(cir_job(0, 9));
    cir_compare();

    // disarm in the middle of a job
    fork
      send_job(cir_job(0, 11));
      begin
        repeat (300) @(negedge clk);
        cir_arm(0, 1, 0);
      end
    join
    repeat (3) @(negedge clk);
    apb(0, reg_addr(4, G_CIR_STAT), 0, 0, rd, err, n);
    cir_m.ovw = 0;
    check(!err && rd[3:0] == 4'b0000, $sformatf("CIR disarmed in a job, status %08h", rd));
    rd_check(tbl_address(4, TBL_CIR_CAP, 0), 0, 1);

    // a job past the RAM keeps its first CIR_DEPTH taps
    cir_arm(1, 0, 1);
    send_job(cir_job(1, MAXL));
    check(cir_m.cut && cir_m.count == CIR_DEPTH, "model truncates");
    cir_compare(64);
    rd_check(tbl_address(4, TBL_CIR_CAP, CIR_DEPTH - 1), cir_m.words[CIR_DEPTH-1]);
    rd_check(tbl_address(4, TBL_CIR_CAP, CIR_DEPTH), 0, 1);
    for (int c = 0; c < NCH; c++) wr(reg_addr(c, C_IRQST), IRQ_ALL);
  endtask

  // ==========================================================================
  // Constellation capture
  // ==========================================================================
  function automatic bit con_takes(int ch, int stype, int gen, int frm, int sym);
    return con_m.armed && ch == con_m.ch && stype == con_type &&
           gen == ctl_gen[ch*GEN_W+:GEN_W] && (!con_mfrm || frm == con_frm) &&
           (!con_msym || sym == con_sym);
  endfunction

  // One symbol of equalized cells per listed channel, all sent together,
  // carriers 0 to ncar - 1 with random classes and gaps.
  task automatic send_symbols(input int chs[$], input int stype, input int frm, input int sym,
                              input int ncar, input int gap_pct = 30, input int abort_at = -1);
    int k[NCH];
    int left;
    bit take[NCH];
    logic [JT_W-1:0] tag[NCH];
    foreach (chs[i]) begin
      job_t j;
      int c = chs[i];
      j.ch = c;
      j.kind = KIND_DATA;
      j.gen = ctl_gen[c*GEN_W+:GEN_W];
      j.log2n = 10;
      j.frm = frm;
      j.sym = sym;
      j.woff = 0;
      tag[c] = make_tag(j, stype);
      k[c] = 0;
      take[c] = con_takes(c, stype, j.gen, frm, sym);
      if (take[c]) con_busy = 1;
      if (take[c]) begin
        con_m.ovw   = 1;
        con_m.done  = 0;
        con_m.cut   = 0;
        con_m.count = 0;
        con_m.words.delete();
        con_m.tag   = {9'd0, 3'(stype), 12'(sym), 8'(frm)};
      end
    end
    left = chs.size();
    while (left > 0) begin
      @(negedge clk);
      eq_beat  = 0;
      eq_first = 0;
      eq_last  = 0;
      foreach (chs[i]) begin
        int c = chs[i];
        if (k[c] < ncar && $urandom_range(0, 99) >= gap_pct) begin
          int cls = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 6) : CLS_DATA;
          logic [47:0] value = {$urandom(), $urandom()};
          if (take[c] && !con_busy) take[c] = 0;
          if (c == chs[0] && k[c] == abort_at) begin
            ctl_gen[c*GEN_W+:GEN_W] = ctl_gen[c*GEN_W+:GEN_W] + 1;
            if (take[c]) con_busy = 0;
            k[c] = ncar;
            left--;
            continue;
          end
          eq_beat[c]  = 1;
          eq_first[c] = (k[c] == 0);
          eq_last[c]  = (k[c] == ncar - 1);
          eq_re[c*CELL_W+:CELL_W] = value[15:0];
          eq_im[c*CELL_W+:CELL_W] = value[31:16];
          eq_csi[c*CSI_W+:CSI_W]  = value[47:32];
          eq_cls[c*CLS_W+:CLS_W]  = cls;
          eq_k[c*K_W+:K_W]        = k[c];
          eq_tag[c*JT_W+:JT_W]    = tag[c];
          if (take[c] && (con_all || cls == CLS_DATA) && k[c] >= con_k0) begin
            if (con_m.count < CON_DEPTH) begin
              con_m.words.push_back(value[31:0]);
              con_m.words.push_back({16'(k[c]), value[47:32]});
              con_m.count++;
            end else con_m.cut = 1;
          end
          k[c]++;
          if (k[c] == ncar) begin
            left--;
            if (take[c]) begin
              con_busy    = 0;
              con_m.done  = 1;
              con_m.seq   = (con_m.seq + 1) % 256;
              con_m.armed = con_m.cont;
            end
          end
        end else if (k[c] < ncar) begin
          // a stalled beat shows random payload
          eq_re[c*CELL_W+:CELL_W] = $urandom();
          eq_first[c] = $urandom();
          eq_last[c]  = $urandom();
        end
      end
    end
    @(negedge clk);
    eq_beat  = 0;
    eq_first = 0;
    eq_last  = 0;
  endtask

  task automatic con_arm(bit arm, bit cont, int ch, int stype, bit all = 0, bit mfrm = 0,
                         int frm = 0, bit msym = 0, int sym = 0);
    wr(reg_addr(4, G_CON_CTRL), {2'd0, msym, mfrm, 12'(sym), 8'(frm), all, 3'(stype), 2'(ch),
                                 cont, arm});
    con_m.armed = arm;
    con_m.cont  = cont;
    con_busy    = 0;
    con_m.ch    = ch;
    con_type    = stype;
    con_all     = all;
    con_mfrm    = mfrm;
    con_frm     = frm;
    con_msym    = msym;
    con_sym     = sym;
  endtask

  // A control write whose first access cycle is off cycles after the cycle
  // in which the first carrier of a closing symbol of channel 0 is on the bus
  task automatic con_write_at(input int off, input logic [11:0] offset, input logic [31:0] data,
                              input logic [3:0] strb, input int frm, input int sym);
    @(negedge clk);
    if (off < 0) begin
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b1;
      paddr   = reg_addr(4, offset);
      pwdata  = data;
      pstrb   = strb;
    end
    fork
      send_symbols('{0}, STYPE_FC, frm, sym, 40, 0);
      begin
        if (off >= 0) begin
          repeat (off) @(negedge clk);
          psel    = 1'b1;
          penable = 1'b0;
          pwrite  = 1'b1;
          paddr   = reg_addr(4, offset);
          pwdata  = data;
          pstrb   = strb;
          @(negedge clk);
        end
        penable = 1'b1;
        @(negedge clk);
        while (!pready) @(negedge clk);
        check(!pslverr, "control write accepted");
        @(negedge clk);
        psel    = 1'b0;
        penable = 1'b0;
      end
    join
  endtask

  task automatic con_compare(input int cells_to_read = -1);
    int n = con_m.count;
    repeat (4) @(negedge clk);
    con_stat_check();
    if (!con_m.done) begin
      rd_check(tbl_address(4, TBL_CON_CAP, 0), 0, 1);
      return;
    end
    rd_check(reg_addr(4, G_CON_TAG), con_m.tag);
    for (int i = 0; i < n; i++) begin
      int entry = (cells_to_read < 0 || i < 8) ? i : $urandom_range(0, n - 1);
      if (cells_to_read >= 0 && i >= cells_to_read) break;
      rd_check(tbl_address(4, TBL_CON_CAP, 2 * entry), con_m.words[2*entry]);
      rd_check(tbl_address(4, TBL_CON_CAP, 2 * entry + 1), con_m.words[2*entry+1]);
    end
    if (n < CON_DEPTH) rd_check(tbl_address(4, TBL_CON_CAP, 2 * n), 0, 1);
  endtask

  task automatic test_con_capture();
    logic [31:0] rd;
    bit err;
    int n;
    int irq1;
    int seq_before;
    logic [31:0] ctrl_word;
    con_m.seq = 0;
    con_m.done = 0;
    con_m.count = 0;
    rd_check(tbl_address(4, TBL_CON_CAP, 0), 0, 1);
    // bad channel and symbol types are refused
    wr(reg_addr(4, G_CON_CTRL), 32'h0000_0028, 1);
    wr(reg_addr(4, G_CON_CTRL), 32'h0000_0001, 1);
    wr(reg_addr(4, G_CON_CTRL), 32'h0000_0051, 1);
    rd_check(reg_addr(4, G_CON_CTRL), STYPE_DATA << CON_TYPE_LSB);

    // data cells of the next data symbol of channel 1, both channels busy
    con_arm(1, 0, 1, STYPE_DATA);
    send_symbols('{0, 1}, STYPE_P2, 3, 0, 300);
    con_stat_check();
    irq1 = cap_irq[1][1];
    wr(reg_addr(1, C_IRQEN), 1 << 18);
    check(!irq, "no interrupt before the constellation capture");
    send_symbols('{1, 0}, STYPE_DATA, 3, 4, 853);
    con_compare();
    check(irq, "constellation capture interrupt");
    rd_check(reg_addr(4, G_IRQ), 2);
    rd_check(reg_addr(1, C_IRQST), 32'h0004_0000);
    wr(reg_addr(1, C_IRQST), 1 << 18);
    wr(reg_addr(1, C_IRQEN), 0);
    repeat (2) @(negedge clk);
    check(!irq, "constellation capture interrupt cleared");
    check(cap_irq[1][1] == irq1 + 1 && cap_irq[0][1] == 0, "constellation done on channel 1");
    rd_check(reg_addr(1, C_IRQST), 32'h0000_0000, 0, 32'h0006_0000);
    rd_check(reg_addr(0, C_IRQST), 32'h0000_0000, 0, 32'h0006_0000);
    wr(tbl_address(4, TBL_CON_CAP, 0), 1, 1);
    send_symbols('{1}, STYPE_DATA, 3, 5, 200);
    con_compare(10);

    // a chosen frame and symbol, every carrier from carrier 100 on
    con_k0 = 100;
    wr(reg_addr(4, G_CON_K0), con_k0);
    con_arm(1, 0, 0, STYPE_P2, 1, 1, 7, 1, 1);
    seq_before = con_m.seq;
    send_symbols('{0}, STYPE_P2, 6, 1, 300);
    send_symbols('{0}, STYPE_P2, 7, 0, 300);
    send_symbols('{0}, STYPE_DATA, 7, 1, 300);
    check(con_m.seq == seq_before, "model waits for frame 7 symbol 1");
    con_stat_check();
    send_symbols('{0}, STYPE_P2, 7, 1, 400);
    con_compare();
    con_k0 = 0;
    wr(reg_addr(4, G_CON_K0), 0);

    // continuous on the closing symbols of channel 0, frame match only
    con_arm(1, 1, 0, STYPE_FC, 0, 1, 9);
    send_symbols('{0}, STYPE_FC, 9, 20, 250);
    con_compare();
    // a read whose first access cycle is the start, one cycle after the
    // first carrier because the capture registers its input
    @(negedge clk);
    fork
      send_symbols('{0}, STYPE_FC, 9, 19, 100, 0);
      begin
        psel    = 1'b1;
        penable = 1'b0;
        pwrite  = 1'b0;
        paddr   = tbl_address(4, TBL_CON_CAP, 1);
        pstrb   = 4'h0;
        @(negedge clk);
        check(eq_beat[0] && eq_first[0], "first carrier one cycle before the access");
        @(negedge clk);
        penable = 1'b1;
        @(negedge clk);
        while (!pready) @(negedge clk);
        check(pslverr && prdata == 0, "constellation read in the cycle a capture starts refused");
        @(negedge clk);
        psel    = 1'b0;
        penable = 1'b0;
      end
    join
    con_compare();
    send_symbols('{0}, STYPE_FC, 8, 21, 250);
    send_symbols('{0}, STYPE_FC, 9, 22, 260, 0);
    con_compare();

    // a byte-0 write in the cycle of the first carrier or the next one
    // cancels the start, one cycle earlier it does not
    ctrl_word = {2'd0, 1'b0, 1'b1, 12'd0, 8'd9, 1'b0, 3'(STYPE_FC), 2'd0, 1'b1, 1'b1};
    for (int off = -1; off <= 1; off++) begin
      seq_before = con_m.seq;
      if (off >= 0) con_m.armed = 0;
      con_write_at(off, G_CON_CTRL, ctrl_word, 4'hF, 9, 23 + off);
      con_m.armed = 1;
      if (off >= 0) check(con_m.seq == seq_before, "model skips the symbol");
      else check(con_m.seq == seq_before + 1, "model takes the symbol");
      // a status read in the cycles after the last carrier shows DONE not yet set
      repeat (4) @(negedge clk);
      con_stat_check();
    end
    send_symbols('{0}, STYPE_FC, 9, 30, 120, 0);
    con_compare();

    // a K0 write while a capture runs applies to the next capture only
    con_write_at(3, G_CON_K0, 32'd50, 4'hF, 9, 31);
    con_compare();
    con_k0 = 50;
    send_symbols('{0}, STYPE_FC, 9, 32, 120, 0);
    con_compare();
    con_k0 = 0;
    wr(reg_addr(4, G_CON_K0), 0);

    // the overwritten bit: a STAT read clears it, every start sets it, so
    // 256 captures between two reads no longer pass the SEQ check
    con_stat_check();
    con_stat_check();
    seq_before = con_m.seq;
    for (int i = 0; i < 256; i++) send_symbols('{0}, STYPE_FC, 9, i % 16, 6, 0);
    check(con_m.seq == seq_before && con_m.ovw, "model wraps SEQ with the bit set");
    repeat (3) @(negedge clk);
    apb(0, reg_addr(4, G_CON_STAT), 0, 0, rd, err, n);
    check(!err && rd[15:8] == 8'(seq_before) && rd[CAP_DONE_LSB] && rd[4],
          $sformatf("SEQ wrapped, overwritten bit set, status %08h", rd));
    con_m.ovw = 0;
    con_stat_check();

    // a read while a capture runs is refused
    con_arm(1, 0, 1, STYPE_TDATA);
    fork
      send_symbols('{1}, STYPE_TDATA, 1, 2, 1500);
      begin
        repeat (300) @(negedge clk);
        apb(0, tbl_address(4, TBL_CON_CAP, 1), 0, 0, rd, err, n);
        check(err && rd == 0, "constellation read while running refused");
      end
    join
    con_compare(50);

    // restart in the middle, then a symbol that fills the RAM
    con_arm(1, 0, 1, STYPE_DATA, 1);
    send_symbols('{1}, STYPE_DATA, 1, 3, 500, 10, 120);
    con_m.done = 0;
    con_m.count = 120;
    con_stat_check();
    send_symbols('{1}, STYPE_DATA, 1, 4, CON_DEPTH + 37, 0);
    check(con_m.cut && con_m.count == CON_DEPTH, "model fills the RAM");
    con_compare(64);
    rd_check(tbl_address(4, TBL_CON_CAP, 2 * CON_DEPTH - 1), con_m.words[2*CON_DEPTH-1]);
    rd_check(tbl_address(4, TBL_CON_CAP, 2 * CON_DEPTH), 0, 1);
    for (int c = 0; c < NCH; c++) wr(reg_addr(c, C_IRQST), IRQ_ALL);
  endtask

  // Every interrupt source alone, with only its enable set: the status bit,
  // G_IRQ and irq two cycles after the source pulse
  task automatic test_irq_sources();
    logic [31:0] rd;
    bit err;
    int n;
    int c = 0;
    owner_random[c] = 0;
    for (int b = 0; b <= 17; b++) begin
      // bit 17 stands for the FFT deadline input, which sets EV_DEADLINE
      int bit_index = (b == 17) ? EV_DEADLINE : b;
      wr(reg_addr(c, C_IRQST), IRQ_ALL);
      wr(reg_addr(c, C_IRQEN), 1 << bit_index);
      repeat (2) @(negedge clk);
      check(!irq, $sformatf("no interrupt before source %0d", b));
      if (b < EV_W || b == 17) begin
        @(negedge clk);
        if (b == 17) begin
          fft_ev_deadline = 1'b1;
          fft_ev_ch = 2'(c);
        end else ch_ev[c*EV_W+b] = 1'b1;
        @(negedge clk);
        fft_ev_deadline = 1'b0;
        ch_ev = '0;
        check(!irq, $sformatf("interrupt of source %0d one cycle after", b));
        @(negedge clk);
        check(irq, $sformatf("interrupt of source %0d two cycles after", b));
      end else begin
        owner_delay[c] = -1;
        apb(0, tbl_address(c, TBL_PN, 3), 0, 0, rd, err, n);
        check(err, "silent owner");
        owner_delay[c] = 0;
        check(irq, "interrupt of the table timeout");
      end
      rd_check(reg_addr(c, C_IRQST), 1 << bit_index);
      rd_check(reg_addr(4, G_IRQ), 1 << c);
      wr(reg_addr(c, C_IRQST), 1 << bit_index);
      repeat (2) @(negedge clk);
      check(!irq, $sformatf("interrupt of source %0d cleared", b));
      rd_check(reg_addr(4, G_IRQ), 0);
    end
    wr(reg_addr(c, C_IRQEN), 0);
    for (int w = 0; w < 8; w++) wr(reg_addr(c, C_ST_EVCNT + 4 * w), 0);
    owner_random[c] = 1;
  endtask

  task automatic test_reset_in_access();
    // core reset during a table wait and a register access in the first
    // cycle after the reset
    owner_random[0] = 0;
    owner_delay[0] = 40;
    psel    = 1'b1;
    pwrite  = 1'b0;
    penable = 1'b0;
    paddr   = tbl_address(0, TBL_PN, 5);
    @(negedge clk);
    penable = 1'b1;
    repeat (10) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(!pready && tbl_req == 0, "ready and requests low in reset");
    paddr = reg_addr(4, G_ID);
    @(negedge clk);
    check(!pready, "ready low in reset");
    rst_n = 1'b1;
    @(negedge clk);
    check(pready && !pslverr && prdata == BOL_ID, "access in the first cycle after reset");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    owner_random[0] = 1;
  endtask

  // Continual-pilot lists: only the list of a free bank, whether the channel
  // runs or not. Placed after the captures, whose checks are timed to the
  // cycle.
  task automatic test_cp_lists();
    logic [31:0] rd;
    bit err;
    int n;
    rd_check(tbl_address(0, TBL_CPL, 1 << (MAXL - 4)), 0, 1);
    for (int run = 0; run < 2; run++) begin
      wr(reg_addr(0, C_CTRL), run);
      apb(0, reg_addr(0, C_ST_STATE), 0, 0, rd, err, n);
      wr(tbl_address(0, TBL_CPL, (rd[8] << (MAXL - 5)) + 7), 32'h0000_0123, 1);
      rd_check(tbl_address(0, TBL_CPL, (rd[8] << (MAXL - 5)) + 7), 0, 1);
      if (!rd[11] && !rd[9+!rd[8]]) begin
        wr(tbl_address(0, TBL_CPL, (!rd[8] << (MAXL - 5)) + 7), 32'h0000_0123 + run);
        rd_check(tbl_address(0, TBL_CPL, (!rd[8] << (MAXL - 5)) + 7), 32'h0000_0123 + run);
      end else begin
        check(0, $sformatf("no free bank for the list check, C_ST_STATE %08h", rd));
      end
    end
    wr(reg_addr(0, C_CTRL), 0);
  endtask

  initial begin
    int seed;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int c = 0; c < NCH; c++) begin
      owner_random[c] = 1;
      owner_delay[c]  = 0;
      owner_writes[c] = 0;
    end
    for (int i = 0; i < NCH * ST_NUNIT * 2; i++) ch_stat[i*32+:32] = $urandom();
    for (int c = 0; c < NCH; c++) ch_stat[(c*ST_NUNIT+ST_CTL)*STAT_W+:8] = 8'h00;
    fft_stat = {$urandom(), $urandom()};
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    test_reset_values();
    test_access_types();
    test_bad_values();
    test_banks();
    test_tables();
    test_acq_tables();
    test_acq_release();
    test_interrupts();
    test_irq_sources();
    test_cir_capture();
    test_cir_miso();
    test_con_capture();
    test_cp_lists();
    test_reset_in_access();
    test_reset_values();

    $display("FIGURE csr capture ends with DONE: CIR %0d, constellation %0d; status gaps %0d, %0d",
             cap_ends[0], cap_ends[1], cap_gaps[0], cap_gaps[1]);
    check(cap_ends[0] > 0 && cap_ends[1] > 0, "both captures ended with DONE at least once");
    $display("FIGURE csr checks %0d, errors %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
