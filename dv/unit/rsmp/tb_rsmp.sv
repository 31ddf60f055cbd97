// ============================================================================
// tb_rsmp.sv : bol_rsmp testbench, file stimulus and table bus
// ============================================================================
`timescale 1ps / 1ps

module tb_rsmp;

`include "bol_defs.vh"
`include "bol_regs.vh"

  localparam CORE_HALF = 1250;
  localparam NCOEF = 32;

  // ==========================================================================
  // Settings
  // ==========================================================================
  string       stim_path;
  string       out_path;
  string       cordic_path;
  string       coef_path;
  reg   [47:0] nomf;
  reg   [47:0] nomt;
  reg   [47:0] frq_off;
  integer      ready_pct;
  integer      trk_at;
  integer      tim_at;
  integer      restart_at;
  integer      off_at;
  integer      off_value;
  integer      off_log2;
  reg   [47:0] nomt_write;
  integer      trk_frq_new;
  integer      trk_tim_new;
  integer      n_in;

  initial begin
    if (!$value$plusargs("STIM=%s", stim_path)) stim_path = "";
    if (!$value$plusargs("OUT=%s", out_path)) out_path = "";
    if (!$value$plusargs("CORDIC_OUT=%s", cordic_path)) cordic_path = "";
    if (!$value$plusargs("COEF=%s", coef_path)) coef_path = "";
    if (!$value$plusargs("NOMF=%h", nomf)) nomf = 48'd0;
    if (!$value$plusargs("NOMT=%h", nomt)) nomt = 48'h2A0000000000;
    if (!$value$plusargs("FRQ_OFF=%h", frq_off)) frq_off = 48'd0;
    if (!$value$plusargs("READY_PCT=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("TRK_AT=%d", trk_at)) trk_at = -1;
    if (!$value$plusargs("TIM_AT=%d", tim_at)) tim_at = -1;
    if (!$value$plusargs("RESTART_AT=%d", restart_at)) restart_at = -1;
    if (!$value$plusargs("OFF_AT=%d", off_at)) off_at = -1;
    if (!$value$plusargs("OFF=%d", off_value)) off_value = 0;
    if (!$value$plusargs("OFF_LOG2=%d", off_log2)) off_log2 = 15;
    if (!$value$plusargs("NOMT_WRITE=%h", nomt_write)) nomt_write = 48'd0;
    if (!$value$plusargs("TRK_FRQ=%d", trk_frq_new)) trk_frq_new = 0;
    if (!$value$plusargs("TRK_TIM=%d", trk_tim_new)) trk_tim_new = 0;
  end

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================
  reg  clk = 1'b0;
  reg  rst_in_n = 1'b1;
  wire rst_n;

  always #(CORE_HALF) clk = ~clk;

  bol_rst_sync u_core_rst (
      .clk      (clk),
      .rst_n_in (rst_in_n),
      .rst_n_out(rst_n)
  );

  reg  [CTL_W-1:0]  ctl_vec;
  reg               ctl_restart = 1'b0;
  reg signed [47:0] trk_frq = 48'sd0;
  reg signed [47:0] trk_tim = 48'sd0;
  reg               gi_found_valid = 1'b0;
  reg               tbl_req = 1'b0;
  reg               tbl_we = 1'b0;
  reg  [3:0]        tbl_id = 4'd0;
  reg  [14:0]       tbl_addr = 15'd0;
  reg  [31:0]       tbl_wdata = 32'd0;
  wire              tbl_ack;
  wire [31:0]       tbl_rdata;
  reg               in_valid = 1'b0;
  wire              in_ready;
  reg signed [15:0] in_i = 16'sd0;
  reg signed [15:0] in_q = 16'sd0;
  wire              out_valid;
  reg               out_ready = 1'b1;
  wire signed [11:0] out_i;
  wire signed [11:0] out_q;
  wire [31:0]       out_sidx;
  wire [63:0]       stat;

  always @(*) begin
    ctl_vec = {CTL_W{1'b0}};
    ctl_vec[CTL_NOMF_LSB+:48] = nomf;
    ctl_vec[CTL_NOMT_LSB+:48] = nomt;
  end

  // carrier phase for the image measurement, not checked here
  wire [15:0] phase_top;

  bol_rsmp dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_vec       (ctl_vec),
      .ctl_restart   (ctl_restart),
      .ctl_frq_off   (frq_off),
      .trk_frq       (trk_frq),
      .trk_tim       (trk_tim),
      .gi_found_valid(gi_found_valid),
      .gi_found_off  (off_value[9:0]),
      .gi_found_log2 (off_log2[3:0]),
      .tbl_req       (tbl_req),
      .tbl_we        (tbl_we),
      .tbl_id        (tbl_id),
      .tbl_addr      (tbl_addr),
      .tbl_wdata     (tbl_wdata),
      .tbl_ack       (tbl_ack),
      .tbl_rdata     (tbl_rdata),
      .in_valid      (in_valid),
      .in_ready      (in_ready),
      .in_i          (in_i),
      .in_q          (in_q),
      .rsmp_valid    (out_valid),
      .rsmp_ready    (out_ready),
      .rsmp_i        (out_i),
      .rsmp_q        (out_q),
      .rsmp_sidx     (out_sidx),
      .rsmp_stat     (stat),
      .rsmp_phase    (phase_top)
  );

  // ==========================================================================
  // Watchdog and errors
  // ==========================================================================
  integer cycles = 0;
  integer watchdog_cycles = 1000000;
  integer errors = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog_cycles) $fatal(1, "watchdog: %0d cycles, TEST FAILED", cycles);
  end

  // ==========================================================================
  // Table bus
  // ==========================================================================
  task automatic tbl_access(input reg write, input reg [3:0] id, input integer addr,
                            input reg [31:0] data, output reg [31:0] rdata, output reg acked);
    integer wait_count;
    begin
      @(posedge clk);
      tbl_req   <= 1'b1;
      tbl_we    <= write;
      tbl_id    <= id;
      tbl_addr  <= addr[14:0];
      tbl_wdata <= data;
      acked = 1'b0;
      rdata = 32'd0;
      for (wait_count = 0; wait_count <= TBL_WAIT_MAX && !acked; wait_count = wait_count + 1) begin
        @(posedge clk);
        if (tbl_ack) begin
          acked = 1'b1;
          rdata = tbl_rdata;
        end else if (tbl_rdata != 32'd0) begin
          $error("table read data without an acknowledge");
          errors = errors + 1;
        end
      end
      tbl_req <= 1'b0;
    end
  endtask

  // ==========================================================================
  // Input at 24 MS/s, one sample each 50/3 cycles
  // ==========================================================================
  integer stim_fd = 0;
  integer out_fd = 0;
  integer cordic_fd = 0;
  integer taken = 0;
  integer farrow_taken = 0;
  integer scan_ok;
  integer value_i;
  integer value_q;
  integer out_count = 0;
  integer last_sidx = -1;
  reg     feeding = 1'b0;
  reg     input_done = 1'b0;

  always @(posedge clk) begin
    if (in_valid && in_ready) taken = taken + 1;
    if (dut.u_farrow.accept) farrow_taken = farrow_taken + 1;
    if (rst_n && dut.cordic_valid && dut.filt_ready && cordic_fd != 0)
      $fwrite(cordic_fd, "%0d %0d\n", dut.cordic_i, dut.cordic_q);
  end

  always @(posedge clk) begin
    out_ready <= ($urandom_range(99) < ready_pct);
    if (rst_n && out_valid && out_ready) begin
      out_count <= out_count + 1;
      if (last_sidx >= 0 && out_sidx != last_sidx + 1) begin
        $error("sample index %0d after %0d", out_sidx, last_sidx);
        errors = errors + 1;
      end
      last_sidx = out_sidx;
      if (out_fd != 0) $fwrite(out_fd, "%0d %0d %0d\n", out_sidx, out_i, out_q);
    end
  end

  task automatic feed;
    integer index;
    integer next_cycle;
    integer base_cycle;
    begin
      index = 0;
      base_cycle = cycles + 17;
      next_cycle = base_cycle;
      while (!$feof(stim_fd)) begin
        scan_ok = $fscanf(stim_fd, "%d %d\n", value_i, value_q);
        if (scan_ok != 2) break;
        while (cycles < next_cycle) @(posedge clk);
        if (index == trk_at) trk_frq <= trk_frq_new;
        if (index == restart_at) begin
          ctl_restart <= 1'b1;
          @(posedge clk);
          ctl_restart <= 1'b0;
          repeat (8) @(posedge clk);
          $display("STEP RESTART %0d", dut.tim_step_q);
        end
        if (index == off_at && $test$plusargs("SWEEP")) start_sweep();
        if (index == off_at) begin
          gi_found_valid <= 1'b1;
          @(posedge clk);
          gi_found_valid <= 1'b0;
          repeat (16) @(posedge clk);
          $display("STEP OFF %0d", dut.tim_step_q);
        end
        @(posedge clk);
        in_valid <= 1'b1;
        in_i     <= value_i[15:0];
        in_q     <= value_q[15:0];
        @(posedge clk);
        while (!in_ready) @(posedge clk);
        in_valid <= 1'b0;
        index = index + 1;
        next_cycle = base_cycle + (index * 50) / 3;
      end
      n_in = index;
    end
  endtask

  // ==========================================================================
  // Restart against the start multiply
  // ==========================================================================
  // For each delay d, a guard is found in cycle c and the channel restarts in
  // cycle c + d. The step is sampled for 40 cycles from c. A CTL_NOMT write
  // four cycles into a multiply follows the sweep.
  localparam SWEEP_LAST = 12;
  localparam SWEEP_CYCLES = 40;

  task automatic start_sweep;
    integer    delay;
    integer    cycle;
    integer    start_cycles;
    reg [47:0] start_step;
    reg [47:0] nomt_old;
    begin
      for (delay = 0; delay <= SWEEP_LAST; delay = delay + 1) begin
        start_cycles = 0;
        start_step   = nomt;
        gi_found_valid <= 1'b1;
        ctl_restart    <= (delay == 0);
        for (cycle = 1; cycle <= SWEEP_CYCLES; cycle = cycle + 1) begin
          @(posedge clk);
          gi_found_valid <= 1'b0;
          ctl_restart    <= (cycle == delay);
          if (dut.tim_step_q != nomt) begin
            start_cycles = start_cycles + 1;
            start_step   = dut.tim_step_q;
          end
        end
        $display("SWEEP %0d %0d %0d %0d", delay, start_cycles, start_step, dut.tim_step_q);
      end

      // CTL_NOMT written during the multiply
      nomt_old = nomt;
      gi_found_valid <= 1'b1;
      for (cycle = 1; cycle <= SWEEP_CYCLES; cycle = cycle + 1) begin
        @(posedge clk);
        gi_found_valid <= 1'b0;
        if (cycle == 4) nomt <= nomt_write;
      end
      $display("STEP NOMT_WRITE %0d", dut.tim_step_q);
      ctl_restart <= 1'b1;
      nomt        <= nomt_old;
      @(posedge clk);
      ctl_restart <= 1'b0;
      repeat (8) @(posedge clk);
      $display("STEP SWEEP_END %0d", dut.tim_step_q);
    end
  endtask

  // timing correction applied after exactly tim_at filter outputs
  initial begin
    wait (tim_at >= 0);
    wait (farrow_taken == tim_at);
    trk_tim <= trk_tim_new;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  integer    coef_fd;
  integer    coef_value;
  integer    index;
  reg [31:0] coef_table [0:NCOEF-1];
  reg [31:0] rdata;
  reg        acked;

  initial begin
    // an edge on the reset, so flops start from reset and not from their
    // initial random state
    #1;
    rst_in_n = 1'b0;
    #2;
    if (out_path != "") out_fd = $fopen(out_path, "w");
    if (cordic_path != "") cordic_fd = $fopen(cordic_path, "w");
    stim_fd = $fopen(stim_path, "r");
    if (stim_fd == 0) $fatal(1, "cannot open stimulus %s", stim_path);
    repeat (5) @(posedge clk);
    rst_in_n = 1'b1;
    @(posedge rst_n);

    // table: load, read back, foreign id
    if (coef_path != "") begin
      coef_fd = $fopen(coef_path, "r");
      for (index = 0; index < NCOEF; index = index + 1) begin
        scan_ok = $fscanf(coef_fd, "%d\n", coef_value);
        coef_table[index] = coef_value;
        tbl_access(1'b1, TBL_CHFILT, index, coef_value, rdata, acked);
        if (!acked) begin
          $error("no acknowledge for table write %0d", index);
          errors = errors + 1;
        end
      end
      for (index = 0; index < NCOEF; index = index + 1) begin
        tbl_access(1'b0, TBL_CHFILT, index, 32'd0, rdata, acked);
        if (!acked || rdata[15:0] != coef_table[index][15:0] ||
            rdata[31:16] != {16{coef_table[index][15]}}) begin
          $error("table word %0d read %h", index, rdata);
          errors = errors + 1;
        end
      end
    end
    tbl_access(1'b0, TBL_CFLAG, 3, 32'd0, rdata, acked);
    if (acked) begin
      $error("acknowledge for a table of another unit");
      errors = errors + 1;
    end

    watchdog_cycles = cycles + 200000000;
    feed();
    repeat (400) @(posedge clk);
    if (out_fd != 0) $fclose(out_fd);
    if (cordic_fd != 0) $fclose(cordic_fd);
    $display("INPUTS %0d OUTPUTS %0d FILTERED %0d", n_in, out_count, farrow_taken);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("SIM DONE");
    $finish;
  end

endmodule
