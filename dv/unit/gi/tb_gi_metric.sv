// ============================================================================
// tb_gi_metric.sv : guard-interval metric testbench, NumPy stimulus
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_metric;

  `include "bol_defs.vh"
  `include "bol_regs.vh"

`ifndef TB_GI_MAX_FFT_LOG2
  `define TB_GI_MAX_FFT_LOG2 13
`endif
`ifndef TB_GI_WATCHDOG
  `define TB_GI_WATCHDOG 8_000_000
`endif

  localparam MAX_FFT_LOG2 = `TB_GI_MAX_FFT_LOG2;
  localparam MAX_SAMPLES = 1 << 20;
  localparam MAX_DETS = 64;
  localparam WATCHDOG = `TB_GI_WATCHDOG;

  `include "dv/unit/gi/tb_gi_common.svh"

  reg  [CTL_W-1:0] ctl_vec = '0;
  reg  [CFG_W-1:0] cfg_vec = '0;
  reg              ctl_gi_en = 1'b0;
  reg              smp_valid = 1'b0;
  wire             smp_ready;
  reg  [     31:0] smp_sidx;
  reg  [     23:0] stim                [0:MAX_SAMPLES-1];
  reg              p1_dec_valid = 1'b0;
  reg  [      3:0] p1_dec_s2 = 4'd0;
  reg  [     31:0] p1_dec_sidx = 32'd0;
  reg              p1_det_valid = 1'b0;
  reg  [     31:0] p1_det_sidx = 32'd0;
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
  integer n_samples, en_at, det_at = -1, index = 0;
  integer gap_len = 47;

  // P1 detections, in arrival order
  integer det_count = 0, det_next = 0;
  integer det_at_list[0:MAX_DETS-1];
  reg [31:0] det_start_list[0:MAX_DETS-1];

  // decoded P1s, in arrival order
  integer dec_count = 0, dec_next = 0;
  integer dec_at_list[0:MAX_DETS-1];
  reg [31:0] dec_start_list[0:MAX_DETS-1];
  reg dec_pulse = 1'b0;

  wire [23:0] smp_word = stim[index];

  bol_gi #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ch_id         (2'd0),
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
      .p1_det_valid  (p1_det_valid),
      .p1_det_sidx   (p1_det_sidx),
      .p1_dec_valid  (p1_dec_valid || dec_pulse),
      .p1_dec_ok     (1'b1),
      .p1_dec_s2     (p1_dec_s2),
      .p1_dec_fef    (1'b0),
      .p1_dec_sidx   (p1_dec_sidx),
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
      .rr_req        (1'b0),
      .rr_sidx       (32'd0),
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

  // ==========================================================================
  // Source
  // ==========================================================================
  integer gap = 0;
  always @(posedge clk) begin
    if (smp_valid && smp_ready) begin
      smp_valid <= 1'b0;
      smp_sidx  <= smp_sidx + 1;
      index     <= index + 1;
      gap       <= gap_len;
      if (index + 1 == en_at) ctl_gi_en <= 1'b1;
      p1_det_valid <= (index + 1 == det_at);
      if ((det_next < det_count) && (index + 1 == det_at_list[det_next])) begin
        p1_det_valid <= 1'b1;
        p1_det_sidx  <= det_start_list[det_next];
        det_next     <= det_next + 1;
      end
      dec_pulse <= 1'b0;
      if ((dec_next < dec_count) && (index + 1 == dec_at_list[dec_next])) begin
        dec_pulse   <= 1'b1;
        p1_dec_sidx <= dec_start_list[dec_next];
        dec_next    <= dec_next + 1;
      end
    end else if (gap > 0) begin
      p1_det_valid <= 1'b0;
      dec_pulse <= 1'b0;
      gap <= gap - 1;
    end else if (rst_n && index < n_samples) begin
      smp_valid <= 1'b1;
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================
  reg started = 1'b0;
  reg run_late = 1'b0;
  reg [2:0] run_h = 3'd0;
  reg signed [GIC_SUM_W-1:0] corr_re;
  reg signed [GIC_SUM_W-1:0] corr_im;
  reg        [GIC_SUM_W-1:0] corr_e;
  always @(posedge clk) begin
    if (rst_n && !started && dut.u_metric.u_corr.seq_q) begin
      started = 1'b1;
      $display("START %0d", dut.u_metric.u_corr.x_sidx_q);
    end

    // every 97th full beat of the guard correlation to tracking
    // Copy the sums into sized variables before printing them. Verilator
    // hands $display a $signed() field of a wide vector with the next
    // field's bits still above it, which corrupts every positive sum.
    corr_re = dut.gi_corr[GIC_RE_LSB+:GIC_SUM_W];
    corr_im = dut.gi_corr[GIC_IM_LSB+:GIC_SUM_W];
    corr_e  = dut.gi_corr[GIC_E_LSB+:GIC_SUM_W];
    if (rst_n && dut.gi_corr[GIC_VALID_BIT] && dut.gi_corr[GIC_FULL_BIT]
        && (dut.gi_corr[GIC_SIDX_LSB+:SIDX_W] % 97 == 0)) begin
      $display("CORR %0d %0d %0d %0d %0d", dut.gi_corr[GIC_HYP_LSB+:GIC_HYP_W],
               dut.gi_corr[GIC_SIDX_LSB+:SIDX_W], corr_re, corr_im, corr_e);
    end
    if (rst_n && dut.u_metric.ev_st_q == 2'd3) begin
      $display("EVAL %0d %0d %0d %0d %0d %0d", dut.u_metric.ev_h_q, dut.u_metric.ev_q_q,
               dut.u_metric.ev_sidx_q[dut.u_metric.ev_h_q],
               dut.u_metric.len_q[dut.u_metric.ev_h_q], dut.u_metric.rho_new_q,
               dut.u_metric.ev_lag_q[dut.u_metric.ev_h_q]);
    end
    // run state before and after each evaluation
    if (rst_n && run_late) begin
      $display("RUNAFTER %0d %0d %0d %0d", run_h, dut.u_metric.hits_q[run_h],
               dut.u_metric.miss_q[run_h], dut.u_metric.pred_q[run_h]);
    end
    run_late = 1'b0;
    if (rst_n && dut.u_metric.ev_st_q == 2'd3) begin
      run_h = dut.u_metric.ev_h_q;
      run_late = 1'b1;
      $display("RUNEV %0d %0d %0d %0d %0d %0d %0d %0d", run_h, dut.u_metric.ev_jump_q,
               dut.u_metric.ev_hit, dut.u_metric.ev_pass, dut.u_metric.ev_shrink,
               dut.u_metric.hits_q[run_h], dut.u_metric.miss_q[run_h], dut.u_metric.pred_q[run_h]);
    end
    if (rst_n && dut.u_metric.u_p2.st_q == 3'd3) begin
      $display("SEG %0d %0d %0d", dut.u_metric.u_p2.cur_h_q, dut.u_metric.u_p2.cur_tail_q,
               dut.u_metric.u_p2.seg_q);
    end
    if (rst_n && dut.u_metric.u_p2.found_valid) begin
      $display("P2FOUND %0d", dut.u_metric.u_p2.found_h);
    end
    if (rst_n && gi_found_valid) begin
      $display("FOUND %0d %0d %0d %0d %0d %0d", gi_found_len, gi_found_log2, gi_found_sidx,
               gi_stat[18:16], gi_stat[11:0], gi_found_off);
    end
    // the middle grid settles the cycle after the guard is found
    if (rst_n && found_late[1]) begin
      $display("GRID %0d %0d %0d", $signed(dut.u_metric.found_moff), dut.u_metric.found_p1_ok,
               dut.u_metric.found_p1);
    end
  end

  reg [1:0] found_late = 2'd0;
  always @(posedge clk) found_late <= {found_late[0], rst_n && gi_found_valid};

  // ==========================================================================
  // Sequence
  // ==========================================================================
  reg [1023:0] stim_path;
  reg [1023:0] det_path;
  integer v, h, det_file, det_read;
  initial begin
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim");
    if (!$value$plusargs("n=%d", n_samples)) $fatal(1, "no +n");
    if (!$value$plusargs("en_at=%d", en_at)) $fatal(1, "no +en_at");
    $readmemh(stim_path, stim, 0, n_samples - 1);
    if ($value$plusargs("det_at=%d", v)) det_at = v;
    if ($value$plusargs("det_start=%d", v)) p1_det_sidx = v;
    if ($value$plusargs("gap=%d", v)) gap_len = v;
    if ($value$plusargs("dets=%s", det_path)) begin
      det_file = $fopen(det_path, "r");
      if (det_file == 0) $fatal(1, "cannot open +dets");
      det_read = 2;
      while (det_read == 2 && det_count < MAX_DETS) begin
        det_read = $fscanf(det_file, "%d %d\n", det_at_list[det_count], det_start_list[det_count]);
        if (det_read == 2) det_count = det_count + 1;
      end
      $fclose(det_file);
    end
    if ($value$plusargs("decs=%s", det_path)) begin
      det_file = $fopen(det_path, "r");
      if (det_file == 0) $fatal(1, "cannot open +decs");
      det_read = 2;
      while (det_read == 2 && dec_count < MAX_DETS) begin
        det_read = $fscanf(det_file, "%d %d\n", dec_at_list[dec_count], dec_start_list[dec_count]);
        if (det_read == 2) dec_count = dec_count + 1;
      end
      $fclose(det_file);
    end
    if (!$value$plusargs("sidx0=%d", v)) v = 0;
    smp_sidx = v;
    if ($value$plusargs("gin=%d", v)) ctl_vec[CTL_GIN_LSB+:4] = v;
    if ($value$plusargs("thr=%d", v)) ctl_vec[CTL_GITHR_LSB+:12] = v;
    if ($value$plusargs("avg=%d", v)) ctl_vec[CTL_GIAVG_LSB+:4] = v;
    if ($value$plusargs("dvbt=%d", v)) cfg_vec[CFG_DVBT_LSB] = v;
    if ($value$plusargs("hyp0=%d", v)) ctl_vec[CTL_GIHYP_LSB+32*0+:17] = v;
    if ($value$plusargs("hyp1=%d", v)) ctl_vec[CTL_GIHYP_LSB+32*1+:17] = v;
    if ($value$plusargs("hyp2=%d", v)) ctl_vec[CTL_GIHYP_LSB+32*2+:17] = v;
    if ($value$plusargs("hyp3=%d", v)) ctl_vec[CTL_GIHYP_LSB+32*3+:17] = v;
    if ($value$plusargs("hyp4=%d", v)) ctl_vec[CTL_GIHYP_LSB+32*4+:17] = v;
    if ($value$plusargs("hyp5=%d", v)) ctl_vec[CTL_GIHYP_LSB+32*5+:17] = v;
    if ($value$plusargs("hyp6=%d", v)) ctl_vec[CTL_GIHYP_LSB+32*6+:17] = v;
    if ($value$plusargs("hyp7=%d", v)) ctl_vec[CTL_GIHYP_LSB+32*7+:17] = v;

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    // T2: the FFT size comes from S2 of a decoded P1
    if ($value$plusargs("s2=%d", v)) begin
      @(posedge clk);
      #0.1;
      p1_dec_s2 = v;
      p1_dec_valid = 1'b1;
      @(posedge clk);
      #0.1;
      p1_dec_valid = 1'b0;
    end
    wait (index >= n_samples);
    repeat (200) @(posedge clk);
    $display("DONE");
    $finish;
  end

endmodule
