// ============================================================================
// tb_fv_csr_banks.sv : random stimulus for the configuration bank assertions
// ============================================================================
module tb_fv_csr_banks;

  parameter NCH = 2;
  parameter ACCESSES = 6000;

  `include "bol_regs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                 psel = 1'b0;
  logic                 penable = 1'b0;
  logic                 pwrite = 1'b0;
  logic [         23:0] paddr = '0;
  logic [         31:0] pwdata = '0;
  logic [          3:0] pstrb = '0;
  wire  [         31:0] prdata;
  wire                  pready;
  wire                  pslverr;
  logic [      NCH-1:0] gi_frame_start = '0;
  logic [      NCH-1:0] ctl_acq = '0;
  logic [      NCH-1:0] cell_frame_done = '0;
  logic [      NCH-1:0] ctl_cfg_wait = '0;
  logic [      NCH-1:0] dat_room = '0;
  logic [      NCH-1:0] cell_frame_done_bank = '0;
  wire  [NCH*2*CFG_W-1:0] csr_cfg;
  wire  [      NCH-1:0] csr_cfg_cur;
  wire  [NCH*CTL_W-1:0] csr_ctl;
  wire  [      NCH-1:0] csr_restart;
  wire  [      NCH-1:0] csr_cfg_loaded;
  wire  [      NCH-1:0] tbl_req;
  wire                  tbl_we;
  wire  [          3:0] tbl_id;
  wire  [         14:0] tbl_addr;
  wire  [         31:0] tbl_wdata;
  wire                  irq;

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
      .ce_valid            ('0),
      .ce_beat             ('0),
      .ce_last             ('0),
      .tbl_req             (tbl_req),
      .tbl_we              (tbl_we),
      .tbl_id              (tbl_id),
      .tbl_addr            (tbl_addr),
      .tbl_wdata           (tbl_wdata),
      .tbl_ack             (tbl_req),
      .tbl_rdata           ('0),
      .ch_ev               ('0),
      .ch_stat             ('0),
      .fft_ev_deadline     (1'b0),
      .fft_ev_ch           (2'd0),
      .fft_stat            (64'd0),
      .irq                 (irq),
      .fo_valid            (1'b0),
      .fo_re               ('0),
      .fo_im               ('0),
      .fo_exp              ('0),
      .fo_first            (1'b0),
      .fo_last             (1'b0),
      .fo_tag              ('0),
      .eq_beat             ('0),
      .eq_re               ('0),
      .eq_im               ('0),
      .eq_csi              ('0),
      .eq_cls              ('0),
      .eq_k                ('0),
      .eq_first            ('0),
      .eq_last             ('0),
      .eq_tag              ('0),
      .ctl_gen             ('0)
  );

  // ==========================================================================
  // Frame events
  // ==========================================================================
  int loads = 0;
  int refusals = 0;

  always @(posedge clk) begin
    for (int c = 0; c < NCH; c++) begin
      gi_frame_start[c]       <= ($urandom_range(99) < 3);
      cell_frame_done[c]      <= ($urandom_range(99) < 3);
      cell_frame_done_bank[c] <= $urandom_range(1);
      if ($urandom_range(999) < 5) ctl_acq[c] <= ~ctl_acq[c];
      if ($urandom_range(999) < 5) ctl_cfg_wait[c] <= ~ctl_cfg_wait[c] && ctl_acq[c];
      dat_room[c] <= ($urandom_range(99) < 50);
      if (csr_cfg_loaded[c]) loads++;
    end
  end

  // ==========================================================================
  // APB writes to pending registers and commits
  // ==========================================================================
  task automatic apb_write(input logic [23:0] addr, input logic [31:0] data);
    @(posedge clk);
    psel    <= 1'b1;
    pwrite  <= 1'b1;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    if (pslverr) refusals++;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int n = 0; n < ACCESSES; n++) begin
      automatic logic [2:0] ch = 3'($urandom_range(NCH - 1));
      automatic logic [14:0] word = ($urandom_range(99) < 20) ? 15'd17 : 15'($urandom_range(11));
      automatic logic [31:0] data = $urandom;
      if (word == 15'd0) data[4:0] = 5'd10 + 5'($urandom_range(5));
      if (word == 15'd17) data = 32'd1;
      apb_write({ch, 4'd0, word, 2'd0}, data);
    end
    $display("loads %0d, refused writes %0d", loads, refusals);
    if (loads > 20 && refusals > 20) $display("TEST PASSED");
    else $error("stimulus too weak");
    $finish;
  end

endmodule
