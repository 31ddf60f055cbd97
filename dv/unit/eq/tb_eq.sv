// ============================================================================
// tb_eq.sv : equalizer testbench, stimulus and results through files
// ============================================================================
module tb_eq;

`include "bol_defs.vh"
`include "bol_regs.vh"

  localparam MAX_BEATS = 65536;
  localparam WATCHDOG = 4000000;

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  reg  [CTL_W-1:0]       ctl_vec;
  reg  [2*CFG_W-1:0]     cfg_banks;
  reg                    ctl_restart = 1'b0;
  reg  [GEN_W-1:0]       ctl_gen = '0;
  reg                    tbl_req = 1'b0;
  reg                    tbl_we = 1'b0;
  reg  [TBL_ID_W-1:0]    tbl_id = TBL_MER;
  reg  [TBL_ADDR_W-1:0]  tbl_addr = '0;
  reg  [31:0]            tbl_wdata = '0;
  wire                   tbl_ack;
  wire [31:0]            tbl_rdata;
  reg                    chest_wiener_wr = 1'b0;

  reg                    ce_valid = 1'b0;
  wire                   ce_ready;
  reg  [176:0]           beat;
  reg  [JT_W-1:0]        ce_tag;
  reg                    ce_gap;

  wire                   eq_valid;
  reg                    eq_ready = 1'b0;
  wire signed [15:0]     eq_re, eq_im;
  wire [15:0]            eq_csi;
  wire [2:0]             eq_cls;
  wire signed [15:0]     eq_k;
  wire                   eq_first, eq_last;
  wire [JT_W-1:0]        eq_tag;
  wire                   eq_split;
  wire                   eq_csi_invalid;
  wire [63:0]            eq_stat;

  bol_eq #(
      .MAX_FFT_LOG2(15)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_vec    (ctl_vec),
      .cfg_banks  (cfg_banks),
      .ctl_restart(ctl_restart),
      .ctl_gen    (ctl_gen),
      .ctl_out_en (1'b1),
      .tbl_req    (tbl_req),
      .tbl_we     (tbl_we),
      .tbl_id     (tbl_id),
      .tbl_addr   (tbl_addr),
      .tbl_wdata  (tbl_wdata),
      .tbl_ack    (tbl_ack),
      .tbl_rdata  (tbl_rdata),
      .chest_wiener_wr(chest_wiener_wr),
      .ce_valid   (ce_valid),
      .ce_ready   (ce_ready),
      .ce_cell_re (beat[15:0]),
      .ce_cell_im (beat[31:16]),
      .ce_h_re    (beat[47:32]),
      .ce_h_im    (beat[63:48]),
      .ce_h2_re   (beat[143:128]),
      .ce_h2_im   (beat[159:144]),
      .ce_exp_cell(beat[106:101]),
      .ce_exp_h   (beat[112:107]),
      .ce_cls     (beat[98:96]),
      .ce_ref     (beat[79:64]),
      .ce_k       (beat[95:80]),
      .ce_first   (beat[99]),
      .ce_last    (beat[100]),
      .ce_tag     (ce_tag),
      .ce_gap     (ce_gap),
      .eq_valid   (eq_valid),
      .eq_ready   (eq_ready),
      .eq_re      (eq_re),
      .eq_im      (eq_im),
      .eq_csi     (eq_csi),
      .eq_cls     (eq_cls),
      .eq_k       (eq_k),
      .eq_first   (eq_first),
      .eq_last    (eq_last),
      .eq_tag     (eq_tag),
      .eq_split   (eq_split),
      .eq_csi_invalid(eq_csi_invalid),
      .eq_stat    (eq_stat)
  );

  // ==========================================================================
  // Settings
  // ==========================================================================
  reg [176:0] stim[0:MAX_BEATS-1];
  integer n_beats, k_total, constel, nvsh, mern, seed, valid_pct, ready_pct, miso;
  integer read_gap, causal, factor_causal, nf_data, drain, dy, gap_sym;
  integer wbank, factor_data, factor_p2, factor_written, spacing, p2_spacing;
  integer out_fd;
  string stim_path, out_path;
  integer cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog: %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================
  integer beat_index = 0;
  integer beat_limit = 0;
  reg [GEN_W-1:0] drive_gen = '0;
  reg driving = 1'b0;
  reg random_valid = 1'b1;

  function [JT_W-1:0] make_tag(input [176:0] value, input [GEN_W-1:0] gen);
    reg [JT_W-1:0] tag;
    begin
      tag = '0;
      tag[JT_KIND_LSB+:KIND_W] = KIND_DATA;
      tag[JT_STYPE_LSB+:STYPE_W] = value[116:114];
      tag[JT_SYM_LSB+:SYM_W] = value[127:117];
      tag[JT_BANK_LSB] = value[113];
      tag[JT_WOFF_LSB+:WOFF_W] = value[175:160];
      tag[JT_NOPHASE_LSB] = value[176];
      tag[JT_GEN_LSB+:GEN_W] = gen;
      make_tag = tag;
    end
  endfunction

  always @(*) begin
    beat   = stim[beat_index];
    ce_tag = make_tag(stim[beat_index], drive_gen);
    // the estimator's mark of a column without observation, for one symbol
    ce_gap = (gap_sym >= 0) && (stim[beat_index][127:117] == gap_sym[10:0]);
  end

  always @(posedge clk) begin
    if (ce_valid && ce_ready) beat_index <= beat_index + 1;
  end

  always @(posedge clk) begin
    if (!driving) ce_valid <= 1'b0;
    else if (ce_valid && !ce_ready) ce_valid <= 1'b1;
    else begin
      if ((ce_valid && ce_ready ? beat_index + 1 : beat_index) >= beat_limit) ce_valid <= 1'b0;
      else ce_valid <= !random_valid || ($urandom % 100 < valid_pct);
    end
  end

  reg random_ready = 1'b1;
  always @(posedge clk) eq_ready <= !random_ready || ($urandom % 100 < ready_pct);

  // ==========================================================================
  // Output log
  // ==========================================================================
  integer n_out = 0;
  reg logging = 1'b0;
  reg log_current = 1'b0;
  reg [GEN_W-1:0] log_gen = '0;
  wire log_beat = logging && (!log_current || (eq_tag[JT_GEN_LSB+:GEN_W] == log_gen));
  always @(posedge clk) begin
    if (rst_n && eq_valid && eq_ready) begin
      if (log_beat)
        $fwrite(out_fd, "O %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", eq_k, eq_re, eq_im, eq_csi,
                eq_cls, eq_first, eq_last, eq_tag[JT_SYM_LSB+:SYM_W], eq_split, eq_csi_invalid);
      if (log_beat && eq_first) $fwrite(out_fd, "V %0d\n", stat_exp);
      n_out <= n_out + 1;
    end
  end

  // ==========================================================================
  // Table reads
  // ==========================================================================
  reg reader_on = 1'b0;
  integer wait_cycles;

  task automatic table_read(input integer addr, output reg [31:0] data);
    begin
      tbl_req  <= 1'b1;
      tbl_we   <= 1'b0;
      tbl_id   <= TBL_MER;
      tbl_addr <= addr[TBL_ADDR_W-1:0];
      @(posedge clk);
      wait_cycles = 0;
      while (!tbl_ack) begin
        @(posedge clk);
        wait_cycles = wait_cycles + 1;
      end
      data = tbl_rdata;
      tbl_req <= 1'b0;
      @(posedge clk);
    end
  endtask

  // Each carrier read in traffic sits between two reads of the period word,
  // which tell the period it belongs to.
  localparam PERIOD_WORD = (1 << 15) - 1;
  integer max_wait = 0;
  always @(posedge clk) begin : reader
    reg [31:0] data, period_before, period_after;
    integer addr, swaps_before;
    if (reader_on && !tbl_req) begin
      addr = $urandom % k_total;
      table_read(PERIOD_WORD, period_before);
      if (wait_cycles > max_wait) max_wait = wait_cycles;
      swaps_before = swap_reads;
      table_read(addr, data);
      if (wait_cycles > max_wait) max_wait = wait_cycles;
      table_read(PERIOD_WORD, period_after);
      if (wait_cycles > max_wait) max_wait = wait_cycles;
      if (logging)
        $fwrite(out_fd, "R %0d %0d %0d %0d %0d\n", addr, data, period_before, period_after,
                swap_reads != swaps_before);
      repeat ($urandom % (read_gap + 1)) @(posedge clk);
    end
  end

  // carrier reads whose RAM cycle is the cycle of a set swap
  integer swap_reads = 0;
  always @(posedge clk) begin
    if (logging && u_dut.u_mer.swap_m5 && u_dut.u_mer.tbl_read) swap_reads <= swap_reads + 1;
  end

  // ==========================================================================
  // Noise factors, written as bol_chest takes Wiener words
  // ==========================================================================
  // The equalizer acknowledges no Wiener access. Each write is held for two
  // cycles, and the write strobe of bol_chest is raised in the first of them
  // when the owner performs the write.
  task automatic wiener_write(input integer addr, input integer high, input bit performed);
    begin
      @(posedge clk);
      tbl_req         <= 1'b1;
      tbl_we          <= 1'b1;
      tbl_id          <= TBL_WIENER;
      tbl_addr        <= addr[TBL_ADDR_W-1:0];
      tbl_wdata       <= {high[15:0], 16'h1234};
      chest_wiener_wr <= performed;
      @(posedge clk);
      chest_wiener_wr <= 1'b0;
      @(posedge clk);
      tbl_req <= 1'b0;
      tbl_we  <= 1'b0;
      tbl_id  <= TBL_MER;
      @(posedge clk);
    end
  endtask

  // Every other bank gets a factor that the float model would reject, so a
  // wrong bank selection fails the CSI check. The banks in use first get such
  // a factor too, and the right one is written with CTL_RUN set, as in the
  // acquisition window, which the equalizer must take on the strobe alone.
  // A request without the strobe must change nothing.
  task automatic load_factors;
    integer bank;
    begin
      for (bank = 0; bank < 8; bank = bank + 1) begin
        wiener_write(bank * 256, 16'h1000 + bank, 1'b1);
        wiener_write(bank * 256 + 1, 16'h1100 + bank, 1'b1);
        wiener_write(bank * 256 + 2, 16'h1200 + bank, 1'b1);
      end
      ctl_vec[CTL_RUN_LSB] = 1'b1;
      wiener_write(wbank * 256, factor_written, 1'b1);
      wiener_write(((wbank + 1) % 8) * 256 + 1, factor_p2, 1'b1);
      wiener_write(wbank * 256 + 2, factor_causal, 1'b1);
      wiener_write(wbank * 256, 16'h0100, 1'b0);
      wiener_write(wbank * 256 + 2, 16'h0100, 1'b0);
      wiener_write(((wbank + 1) % 8) * 256 + 1, 16'h0100, 1'b0);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  task automatic run_stream(input bit log_it);
    begin
      beat_index = 0;
      beat_limit = n_beats;
      n_out = 0;
      logging = log_it;
      driving = 1'b1;
      while (n_out < n_beats) @(posedge clk);
      driving = 1'b0;
      logging = 1'b0;
    end
  endtask

  integer start_cycle, accepted, i, restart_nonzero;
  wire signed [7:0] stat_exp = eq_stat[23:16];
  reg [31:0] word;

  initial begin
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "no +out");
    if (!$value$plusargs("beats=%d", n_beats)) $fatal(1, "no +beats");
    if (!$value$plusargs("ktot=%d", k_total)) $fatal(1, "no +ktot");
    if (!$value$plusargs("const=%d", constel)) constel = 2;
    if (!$value$plusargs("nvsh=%d", nvsh)) nvsh = 6;
    if (!$value$plusargs("miso=%d", miso)) miso = 0;
    if (!$value$plusargs("mern=%d", mern)) mern = 1000;
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 70;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 60;
    if (!$value$plusargs("wbank=%d", wbank)) wbank = 0;
    if (!$value$plusargs("read_gap=%d", read_gap)) read_gap = 39;
    if (!$value$plusargs("causal=%d", causal)) causal = 0;
    if (!$value$plusargs("factor_causal=%d", factor_causal)) factor_causal = 32768;
    if (!$value$plusargs("dy=%d", dy)) dy = 2;
    if (!$value$plusargs("nf_data=%d", nf_data)) nf_data = 0;
    if (!$value$plusargs("dx=%d", spacing)) spacing = 12;
    if (!$value$plusargs("p2dx=%d", p2_spacing)) p2_spacing = 6;
    if (!$value$plusargs("factor_data=%d", factor_data)) factor_data = 32768;
    if (!$value$plusargs("factor_p2=%d", factor_p2)) factor_p2 = 32768;
    if (!$value$plusargs("factor_written=%d", factor_written)) factor_written = factor_data;
    if (!$value$plusargs("drain=%d", drain)) drain = 0;
    if (!$value$plusargs("gap_sym=%d", gap_sym)) gap_sym = -1;
    $readmemh(stim_path, stim);
    out_fd = $fopen(out_path, "w");

    ctl_vec = '0;
    ctl_vec[CTL_NVSH_LSB+:4] = nvsh[3:0];
    ctl_vec[CTL_MERN_LSB+:16] = mern[15:0];
    cfg_banks = '0;
    cfg_banks[CFG_CONST_LSB+:CFG_CONST_W] = constel[1:0];
    cfg_banks[CFG_W+CFG_CONST_LSB+:CFG_CONST_W] = constel[1:0];
    cfg_banks[CFG_MISO_LSB] = miso[0];
    cfg_banks[CFG_W+CFG_MISO_LSB] = miso[0];
    cfg_banks[CFG_NFDATA_LSB+:CFG_NF_W] = nf_data[CFG_NF_W-1:0];
    cfg_banks[CFG_W+CFG_NFDATA_LSB+:CFG_NF_W] = nf_data[CFG_NF_W-1:0];
    cfg_banks[CFG_CAUSAL_LSB] = (causal != 0);
    cfg_banks[CFG_W+CFG_CAUSAL_LSB] = (causal != 0);
    cfg_banks[CFG_ALPHA_LSB+:CFG_ALPHA_W] = causal[CFG_ALPHA_W-1:0];
    cfg_banks[CFG_W+CFG_ALPHA_LSB+:CFG_ALPHA_W] = causal[CFG_ALPHA_W-1:0];
    cfg_banks[CFG_WBANK_LSB+:CFG_WBANK_W] = wbank[CFG_WBANK_W-1:0];
    cfg_banks[CFG_W+CFG_WBANK_LSB+:CFG_WBANK_W] = wbank[CFG_WBANK_W-1:0];
    cfg_banks[CFG_DY_LSB+:CFG_DY_W] = dy[CFG_DY_W-1:0];
    cfg_banks[CFG_W+CFG_DY_LSB+:CFG_DY_W] = dy[CFG_DY_W-1:0];
    cfg_banks[CFG_DX_LSB+:CFG_DX_W] = spacing[CFG_DX_W-1:0];
    cfg_banks[CFG_W+CFG_DX_LSB+:CFG_DX_W] = spacing[CFG_DX_W-1:0];
    cfg_banks[CFG_KTOT_LSB+:CFG_KTOT_W] = k_total[CFG_KTOT_W-1:0];
    cfg_banks[CFG_P2DX_LSB+:CFG_P2DX_W] = p2_spacing[CFG_P2DX_W-1:0];
    cfg_banks[CFG_LDATA_LSB+:CFG_LDATA_W] = 12'd16;
    cfg_banks[CFG_W+CFG_LDATA_LSB+:CFG_LDATA_W] = 12'd16;
    cfg_banks[CFG_W+CFG_P2DX_LSB+:CFG_P2DX_W] = p2_spacing[CFG_P2DX_W-1:0];
    cfg_banks[CFG_W+CFG_KTOT_LSB+:CFG_KTOT_W] = k_total[CFG_KTOT_W-1:0];

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    load_factors();

    // stream A: random valid, random ready, table reads in traffic
    $fwrite(out_fd, "P A\n");
    reader_on = 1'b1;
    run_stream(1'b1);
    reader_on = 1'b0;
    while (tbl_req) @(posedge clk);
    repeat (40) @(posedge clk);
    for (i = 0; i < k_total; i = i + 1) begin
      table_read(i, word);
      $fwrite(out_fd, "M %0d %0d\n", i, word);
    end
    table_read(PERIOD_WORD, word);
    $fwrite(out_fd, "Q %0d\n", word);
    $fwrite(out_fd, "S %0d %0d %0d %0d\n", eq_stat[15:0], stat_exp,
            eq_stat[31:24], eq_stat[63:32]);

    // a restart clears the complete MER set: the period word and every
    // carrier read zero until the next period completes
    @(posedge clk);
    ctl_restart <= 1'b1;
    @(posedge clk);
    ctl_restart <= 1'b0;
    @(posedge clk);
    table_read(PERIOD_WORD, word);
    restart_nonzero = (word != 0);
    for (i = 0; i < k_total; i = i + 7) begin
      table_read(i, word);
      if (word != 0) restart_nonzero = restart_nonzero + 1;
    end
    $fwrite(out_fd, "Z %0d\n", restart_nonzero);

    // stream B, cut by a reset in mid-traffic
    driving = 1'b1;
    beat_index = 0;
    beat_limit = n_beats;
    reader_on = 1'b1;
    while (beat_index < n_beats / 2) @(posedge clk);
    reader_on = 1'b0;
    while (tbl_req) @(posedge clk);
    #1 rst_n = 1'b0;
    driving = 1'b0;
    ce_valid = 1'b0;
    tbl_req = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // stream C: starts in the first cycle after reset, always valid and ready
    $fwrite(out_fd, "P C\n");
    random_valid = 1'b0;
    random_ready = 1'b0;
    beat_index = 0;
    ce_valid = 1'b1;
    eq_ready = 1'b1;
    tbl_req = 1'b1;
    tbl_we = 1'b0;
    tbl_addr = '0;
    start_cycle = cycle;
    fork
      run_stream(1'b1);
      begin
        @(posedge clk);
        while (!tbl_ack) @(posedge clk);
        tbl_req <= 1'b0;
      end
    join
    accepted = cycle - start_cycle;
    $fwrite(out_fd, "T %0d %0d\n", n_beats, accepted);
    repeat (40) @(posedge clk);
    for (i = 0; i < k_total; i = i + 1) begin
      table_read(i, word);
      $fwrite(out_fd, "N %0d %0d\n", i, word);
    end
    table_read(PERIOD_WORD, word);
    $fwrite(out_fd, "Q %0d\n", word);
    $fwrite(out_fd, "W %0d\n", max_wait);
    $fwrite(out_fd, "X %0d\n", swap_reads);

    // Stream D: a restart while symbols of the old generation are still
    // being equalized. The first symbols are sent again with the old
    // generation, the restart comes in the middle of symbol 1, and the old
    // generation runs on to the end of symbol 2 as the channel estimator
    // releases it in the drain. The new generation then sends the whole
    // stimulus and must leave as stream A did from reset.
    if (drain != 0) begin
      #1 rst_n = 1'b0;
      tbl_req = 1'b0;
      repeat (3) @(posedge clk);
      #1 rst_n = 1'b1;
      $fwrite(out_fd, "P D\n");
      random_valid = 1'b1;
      random_ready = 1'b1;
      ctl_gen = '0;
      log_gen = 1;
      @(negedge clk);
      drive_gen = '0;
      beat_index = 0;
      beat_limit = 3 * k_total;
      n_out = 0;
      logging = 1'b1;
      log_current = 1'b1;
      driving = 1'b1;
      while (beat_index < k_total + k_total / 2) @(posedge clk);
      ctl_restart <= 1'b1;
      ctl_gen <= ctl_gen + 1'b1;
      @(posedge clk);
      ctl_restart <= 1'b0;
      while (beat_index < beat_limit) @(posedge clk);
      @(negedge clk);
      drive_gen = ctl_gen;
      beat_index = 0;
      beat_limit = n_beats;
      while (n_out < 3 * k_total + n_beats) @(posedge clk);
      driving = 1'b0;
      logging = 1'b0;
      log_current = 1'b0;
      repeat (40) @(posedge clk);
      for (i = 0; i < k_total; i = i + 1) begin
        table_read(i, word);
        $fwrite(out_fd, "E %0d %0d\n", i, word);
      end
      table_read(PERIOD_WORD, word);
      $fwrite(out_fd, "F %0d\n", word);
    end
    $fclose(out_fd);
    $display("tb_eq: stream done, %0d cycles", cycle);
    $finish;
  end

endmodule
