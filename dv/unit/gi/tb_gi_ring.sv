// ============================================================================
// tb_gi_ring.sv : sample ring write and read port testbench
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_ring;

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam MAX_FFT_LOG2 = 13;
  localparam RING = 2 << MAX_FFT_LOG2;
  localparam N_SAMPLES = 40000;
  localparam WATCHDOG = 3_000_000;

  `include "dv/unit/gi/tb_gi_common.svh"

  reg  [CTL_W-1:0] ctl_vec = '0;
  reg  [CFG_W-1:0] cfg_vec = '0;
  reg              ctl_gi_en = 1'b0;
  reg              smp_valid = 1'b0;
  wire             smp_ready;
  reg  [     31:0] smp_sidx;
  reg              rr_req = 1'b0;
  reg  [     31:0] rr_sidx = 0;
  wire rr_gnt, rr_valid;
  wire [95:0] rr_data;
  wire [31:0] gi_widx;
  wire gi_job_valid, gi_found_valid, gi_frame_start, gi_ev_p1_miss, gi_ev_fef;
  wire [JT_W-1:0] gi_job_tag;
  wire [    12:0] gi_found_len;
  wire [     3:0] gi_found_log2;
  wire [    31:0] gi_found_sidx;
  wire signed [9:0] gi_found_off;
  wire [    63:0] gi_stat;

  // sample value as a function of its index
  function automatic [23:0] smp_val(input [31:0] s);
    reg [31:0] h;
    h = s * 32'h9E37_79B1;
    smp_val = h[31:8];
  endfunction

  wire [23:0] smp_word = smp_val(smp_sidx);

  bol_gi #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ch_id         (2'd1),
      .ctl_vec       (ctl_vec),
      .cfg_vec       (cfg_vec),
      .cfg_bank      (1'b0),
      .ctl_restart   (1'b0),
      .ctl_gen       (2'd0),
      .ctl_gi_en     (ctl_gi_en),
      .ctl_win_en    (1'b0),
      .ctl_frq_load  (1'b0),
      .smp_valid     (smp_valid),
      .smp_ready     (smp_ready),
      .smp_i         (smp_word[11:0]),
      .smp_q         (smp_word[23:12]),
      .smp_sidx      (smp_sidx),
      .p1_det_valid  (1'b0),
      .p1_det_sidx   (32'd0),
      .p1_dec_valid  (1'b0),
      .p1_dec_ok     (1'b0),
      .p1_dec_s2     (4'd0),
      .p1_dec_fef    (1'b0),
      .p1_dec_sidx   (32'd0),
      .trk_win_valid (1'b0),
      .trk_win_off   (16'sd0),
      .trk_probe_done(1'b0),
      .trk_rot_wait  (1'b0),
      .trk_rot_valid (1'b0),
      .trk_rot_sidx  (32'd0),
      .trk_rot_step  (16'sd0),
      .trk_rot_log2  (4'd0),
      .fo_valid      (1'b0),
      .fo_k          (16'sd0),
      .fo_re         (16'sd0),
      .fo_im         (16'sd0),
      .fo_last       (1'b0),
      .fo_tag        ('0),
      .gi_job_valid  (gi_job_valid),
      .gi_job_ready  (1'b1),
      .gi_job_tag    (gi_job_tag),
      .rr_req        (rr_req),
      .rr_sidx       (rr_sidx),
      .rr_p1         (1'b0),
      .rr_gnt        (rr_gnt),
      .rr_valid      (rr_valid),
      .rr_data       (rr_data),
      .gi_widx       (gi_widx),
      .gi_found_valid(gi_found_valid),
      .gi_found_len  (gi_found_len),
      .gi_found_log2 (gi_found_log2),
      .gi_found_sidx (gi_found_sidx),
      .gi_found_off  (gi_found_off),
      .gi_frame_start(gi_frame_start),
      .gi_ev_p1_miss (gi_ev_p1_miss),
      .gi_ev_fef     (gi_ev_fef),
      .gi_stat       (gi_stat)
  );

  integer written = 0;
  integer grants = 0, checks = 0, write_cycles = 0, metric_grants = 0, req_cycles = 0;
  integer seed = 11;

  // ==========================================================================
  // Sample source, one beat every 33 to 40 cycles
  // ==========================================================================
  integer gap = 0;
  always @(posedge clk) begin
    if (smp_valid && smp_ready) begin
      smp_valid <= 1'b0;
      smp_sidx  <= smp_sidx + 1;
      written   <= written + 1;
      gap       <= 32 + $unsigned($random(seed)) % 8;
    end else if (gap > 0) begin
      gap <= gap - 1;
    end else if (rst_n) begin
      smp_valid <= 1'b1;
    end
  end

  // ==========================================================================
  // Transform reader model
  // ==========================================================================
  // expected data, RING_RR_LAT cycles behind each grant
  localparam LAT = RING_RR_LAT;
  reg     [31:0] exp_sidx[1:LAT];
  reg            exp_val [1:LAT];
  integer        j;

  always @(posedge clk) begin
    if (dut.wr_valid_q) write_cycles <= write_cycles + 1;
    if (dut.mr_gnt) metric_grants <= metric_grants + 1;
    if (rr_req) req_cycles <= req_cycles + 1;
    exp_val[1]  <= rr_gnt && rst_n;
    exp_sidx[1] <= rr_sidx;
    for (j = 2; j <= LAT; j = j + 1) begin
      exp_val[j]  <= exp_val[j-1];
      exp_sidx[j] <= exp_sidx[j-1];
    end
    if (!rst_n) begin
      for (j = 1; j <= LAT; j = j + 1) exp_val[j] <= 1'b0;
    end
    if (rst_n && exp_val[LAT]) begin
      if (!rr_valid) begin
        errors = errors + 1;
        $display("ERROR t=%0d no data %0d cycles after grant", cycle, LAT);
      end else begin
        for (j = 0; j < 4; j = j + 1) begin
          if (rr_data[24*j+:24] !== smp_val(exp_sidx[LAT] + j)) begin
            errors = errors + 1;
            $display("ERROR t=%0d sample %0d of read %h: %h expected %h", cycle, j, exp_sidx[LAT],
                     rr_data[24*j+:24], smp_val(exp_sidx[LAT] + j));
          end
        end
        checks = checks + 1;
      end
    end
    if (rst_n && rr_valid && !exp_val[LAT]) begin
      errors = errors + 1;
      $display("ERROR t=%0d data without a grant", cycle);
    end
  end

  // requests: held until granted, next one possibly in the following cycle
  integer back;
  task automatic new_request();
    back    = 8 + $unsigned($random(seed)) % (RING - 4096);
    rr_sidx = smp_sidx - back;
    rr_req  = ($unsigned($random(seed)) % 4) != 0;
  endtask

  reg reader_on = 1'b0;
  always @(posedge clk) begin
    #0.1;
    if (reader_on) begin
      if (rr_gnt || !rr_req) begin
        grants = grants + (rr_gnt ? 1 : 0);
        new_request();
      end
    end else begin
      rr_req = 1'b0;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  integer h;
  initial begin
    smp_sidx = 32'hFFFF_C000;
    // four hypotheses keep the metric reading
    ctl_vec[CTL_GIN_LSB+:4] = 4;
    ctl_vec[CTL_GITHR_LSB+:12] = 12'd3000;
    ctl_vec[CTL_GIAVG_LSB+:4] = 2;
    for (h = 0; h < 4; h = h + 1)
    ctl_vec[CTL_GIHYP_LSB+32*h+:17] = {4'd10 + h[3:0] % 2, 13'd32 << h};
    cfg_vec[CFG_DVBT_LSB] = 1'b1;

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    // fill the ring before reading
    wait (written >= RING + 100);
    ctl_gi_en = 1'b1;
    reader_on = 1'b1;
    wait (written >= RING + 8000);

    // reset in mid-traffic, a read request in the first cycle after it
    @(posedge clk);
    #0.2;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.2;
    rr_sidx = smp_sidx - 100;
    rr_req  = 1'b1;
    rst_n   = 1'b1;
    wait (written >= RING + 8000 + 20000);
    reader_on = 1'b0;
    ctl_gi_en = 1'b0;
    repeat (10) @(posedge clk);

    if (checks < 1000) begin
      errors = errors + 1;
      $display("ERROR too few reads checked: %0d", checks);
    end
    $display("FIGURE gi ring reads checked %0d", checks);
    $display("FIGURE gi ring transform grant share %0.3f of request cycles with the metric on",
             1.0 * grants / req_cycles);
    $display("FIGURE gi ring write cycles %0d metric reads %0d", write_cycles, metric_grants);
    finish_test();
  end

endmodule
