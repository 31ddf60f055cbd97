// ============================================================================
// tb_fft.sv : bol_fft unit testbench
// ============================================================================
// The job list, ring contents and impulse response samples come from
// run.py. Every unload beat, accept, launch, drop and deadline event is
// written to the log that run.py checks against numpy.fft.
module tb_fft;

  parameter NCH = 4;
  parameter MAX_FFT_LOG2 = 15;

  `include "bol_defs.vh"

  localparam MAX_FFT = 1 << MAX_FFT_LOG2;
  localparam RING_LEN = 2 * MAX_FFT;
  localparam MAX_JOBS = 4096;
  localparam NQ = 3 * NCH;

  // ==========================================================================
  // Clock, reset and options
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  string  job_file;
  string  log_file;
  string  ring_prefix;
  string  cl_prefix;
  int     ring_from_file;
  int     gnt_pct;
  int     cl_pct;
  int     room_pct;
  longint max_cycles;
  longint reset_at;
  longint flush_at;
  longint flush_at2;
  int     flush_ch;
  int     log_fd;
  longint cycle = 0;
  longint widx0;

  initial begin
    if (!$value$plusargs("jobs=%s", job_file)) job_file = "jobs.txt";
    if (!$value$plusargs("log=%s", log_file)) log_file = "fft.log";
    ring_from_file = $value$plusargs("ring=%s", ring_prefix);
    if (!$value$plusargs("cl=%s", cl_prefix)) cl_prefix = "";
    if (!$value$plusargs("gnt_pct=%d", gnt_pct)) gnt_pct = 100;
    if (!$value$plusargs("cl_pct=%d", cl_pct)) cl_pct = 100;
    if (!$value$plusargs("room_pct=%d", room_pct)) room_pct = 100;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 5000000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("flush_at=%d", flush_at)) flush_at = -1;
    if (!$value$plusargs("flush_ch=%d", flush_ch)) flush_ch = 0;
    if (!$value$plusargs("flush_at2=%d", flush_at2)) flush_at2 = -1;
    if (!$value$plusargs("widx0=%d", widx0)) widx0 = 100000;
    log_fd = $fopen(log_file, "w");
  end

  // ==========================================================================
  // Sample sources
  // ==========================================================================
  function automatic logic [31:0] mix(input logic [31:0] key);
    logic [31:0] v;
    v = key * 32'h9E3779B1;
    v = v ^ (v >> 15);
    v = v * 32'h85EBCA6B;
    v = v ^ (v >> 13);
    return v;
  endfunction

  logic [RING_W-1:0] ring_mem[ NCH*RING_LEN];
  logic [      31:0] cl_mem  [NCH*4*MAX_FFT];

  initial begin
    string path;
    if (ring_from_file) begin
      for (int c = 0; c < NCH; c++) begin
        path = $sformatf("%s_c%0d.hex", ring_prefix, c);
        $readmemh(path, ring_mem, c * RING_LEN, (c + 1) * RING_LEN - 1);
      end
    end
    if (cl_prefix != "") begin
      for (int c = 0; c < NCH; c++) begin
        path = $sformatf("%s_c%0d.hex", cl_prefix, c);
        $readmemh(path, cl_mem, c * 4 * MAX_FFT, (c + 1) * 4 * MAX_FFT - 1);
      end
    end
  end

  function automatic logic [RING_W-1:0] ring_sample(input int c, input logic [31:0] sidx);
    logic [31:0] v;
    if (ring_from_file) return ring_mem[c*RING_LEN+int'(sidx%RING_LEN)];
    v = mix(sidx ^ (c << 28));
    return v[RING_W-1:0];
  endfunction

  function automatic logic [31:0] cl_sample(input int c, input int n);
    if (cl_prefix != "") return cl_mem[c*4*MAX_FFT+n%(4*MAX_FFT)];
    return mix(32'h5A5A5A5A ^ (c << 24) ^ n);
  endfunction

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic        [         NCH-1:0] p1_job_valid;
  logic        [         NCH-1:0] p1_job_ready;
  logic        [    NCH*JT_W-1:0] p1_job_tag;
  logic        [         NCH-1:0] dat_job_valid;
  logic        [         NCH-1:0] dat_job_ready;
  logic        [    NCH*JT_W-1:0] dat_job_tag;
  logic        [         NCH-1:0] cir_job_valid;
  logic        [         NCH-1:0] cir_job_ready;
  logic        [    NCH*JT_W-1:0] cir_job_tag;
  logic        [         NCH-1:0] p1_room;
  logic        [         NCH-1:0] dat_room;
  logic        [         NCH-1:0] cir_room;
  logic        [         NCH-1:0] ch_flush = '0;
  logic        [         NCH-1:0] rr_req;
  logic        [  NCH*SIDX_W-1:0] rr_sidx;
  logic        [         NCH-1:0] rr_gnt;
  logic        [         NCH-1:0] rr_valid;
  logic        [NCH*4*RING_W-1:0] rr_data;
  logic        [  NCH*SIDX_W-1:0] ring_widx;
  logic        [         NCH-1:0] cl_ready;
  logic        [         NCH-1:0] cl_valid;
  logic        [   NCH*FFT_W-1:0] cl_re;
  logic        [   NCH*FFT_W-1:0] cl_im;
  logic                           fo_valid;
  logic signed [         K_W-1:0] fo_k;
  logic signed [       FFT_W-1:0] fo_re;
  logic signed [       FFT_W-1:0] fo_im;
  logic signed [       EXP_W-1:0] fo_exp;
  logic                           fo_first;
  logic                           fo_last;
  logic        [        JT_W-1:0] fo_tag;
  logic                           fo_drop_valid;
  logic        [        JT_W-1:0] fo_drop_tag;
  logic                           fft_ev_deadline;
  logic        [        CH_W-1:0] fft_ev_ch;
  logic        [      STAT_W-1:0] fft_stat;

  bol_fft #(
      .NCH         (NCH),
      .MAX_FFT_LOG2(MAX_FFT_LOG2)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .p1_job_valid   (p1_job_valid),
      .p1_job_ready   (p1_job_ready),
      .p1_job_tag     (p1_job_tag),
      .dat_job_valid  (dat_job_valid),
      .dat_job_ready  (dat_job_ready),
      .dat_job_tag    (dat_job_tag),
      .cir_job_valid  (cir_job_valid),
      .cir_job_ready  (cir_job_ready),
      .cir_job_tag    (cir_job_tag),
      .p1_room        (p1_room),
      .dat_room       (dat_room),
      .dat_empty      (dat_room),
      .dat_break      (),
      .cir_room       (cir_room),
      .ch_flush       (ch_flush),
      .rr_req         (rr_req),
      .rr_sidx        (rr_sidx),
      .rr_gnt         (rr_gnt),
      .rr_valid       (rr_valid),
      .rr_data        (rr_data),
      .ring_widx      (ring_widx),
      .cl_ready       (cl_ready),
      .cl_valid       (cl_valid),
      .cl_re          (cl_re),
      .cl_im          (cl_im),
      .fo_valid       (fo_valid),
      .fo_k           (fo_k),
      .fo_re          (fo_re),
      .fo_im          (fo_im),
      .fo_exp         (fo_exp),
      .fo_first       (fo_first),
      .fo_last        (fo_last),
      .fo_tag         (fo_tag),
      .fo_drop_valid  (fo_drop_valid),
      .fo_drop_tag    (fo_drop_tag),
      .fft_ev_deadline(fft_ev_deadline),
      .fft_ev_ch      (fft_ev_ch),
      .fft_stat       (fft_stat)
  );

  // ==========================================================================
  // Job list
  // ==========================================================================
  // one job a line: cycle ch kind log2 wstart budget bin0 nout k0 frac sym
  int                n_jobs;
  longint            job_cycle      [MAX_JOBS];
  int                job_ch         [MAX_JOBS];
  int                job_kind       [MAX_JOBS];
  logic   [JT_W-1:0] job_tag        [MAX_JOBS];
  longint            last_job_cycle;

  initial begin
    int fd;
    int fields;
    longint cyc;
    int ch, kind, log2n, nout, k0, frac, sym;
    longint wstart, budget, bin0;
    logic [JT_W-1:0] tag;
    n_jobs = 0;
    last_job_cycle = 0;
    fd = $fopen(job_file, "r");
    if (fd == 0) $fatal(1, "cannot open job list %s", job_file);
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d\n",
          cyc,
          ch,
          kind,
          log2n,
          wstart,
          budget,
          bin0,
          nout,
          k0,
          frac,
          sym
      );
      if (fields != 11) break;
      tag = '0;
      tag[JT_CH_LSB+:CH_W] = ch[CH_W-1:0];
      tag[JT_KIND_LSB+:KIND_W] = kind[KIND_W-1:0];
      tag[JT_LOG2_LSB+:4] = log2n[3:0];
      tag[JT_SYM_LSB+:SYM_W] = sym[SYM_W-1:0];
      tag[JT_FRM_LSB+:FRM_W] = sym[SYM_W+:FRM_W];
      tag[JT_WSTART_LSB+:SIDX_W] = wstart[SIDX_W-1:0];
      tag[JT_BUDGET_LSB+:BUDGET_W] = budget[BUDGET_W-1:0];
      tag[JT_FRAC_LSB+:PH_W] = frac[PH_W-1:0];
      tag[JT_BIN0_LSB+:16] = bin0[15:0];
      tag[JT_NOUT_LSB+:16] = nout[15:0];
      tag[JT_K0_LSB+:K_W] = k0[K_W-1:0];
      job_cycle[n_jobs] = cyc;
      job_ch[n_jobs] = ch;
      job_kind[n_jobs] = kind;
      job_tag[n_jobs] = tag;
      if (cyc > last_job_cycle) last_job_cycle = cyc;
      n_jobs++;
    end
    $fclose(fd);
    $display("tb_fft: %0d jobs", n_jobs);
  end

  // job number carried in the frame and symbol fields
  function automatic int sym_of(input logic [JT_W-1:0] tag);
    return {tag[JT_FRM_LSB+:FRM_W], tag[JT_SYM_LSB+:SYM_W]};
  endfunction

  // ==========================================================================
  // Requesters, one queue per channel and kind
  // ==========================================================================
  int                 q_next       [NQ];
  int                 accepted = 0;
  logic [     NQ-1:0] q_valid;
  logic [NQ*JT_W-1:0] q_tag;
  logic [     NQ-1:0] q_ready;

  function automatic int next_job(input int q, input int from);
    for (int j = from; j < n_jobs; j++) begin
      if (job_kind[j] * NCH + job_ch[j] == q) return j;
    end
    return n_jobs;
  endfunction

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      q_valid[q] = rst_n && (cycle > 1) && (q_next[q] < n_jobs) && (job_cycle[q_next[q]] <= cycle);
      q_tag[q*JT_W+:JT_W] = (q_next[q] < n_jobs) ? job_tag[q_next[q]] : '0;
    end
  end

  assign {cir_job_valid, dat_job_valid, p1_job_valid} = q_valid;
  assign {cir_job_tag, dat_job_tag, p1_job_tag} = q_tag;
  assign q_ready = {cir_job_ready, dat_job_ready, p1_job_ready};

  // ==========================================================================
  // Ring model
  // ==========================================================================
  logic [SIDX_W-1:0] widx           [NCH];
  logic [SIDX_W-1:0] widx_prev      [NCH];
  logic [SIDX_W-1:0] rd_sidx_d1     [NCH];
  logic [SIDX_W-1:0] rd_sidx_d2     [NCH];
  logic [   NCH-1:0] rd_v_d1 = '0;
  logic [   NCH-1:0] rd_v_d2 = '0;
  logic [   NCH-1:0] gnt_roll = '1;
  logic [   NCH-1:0] cl_roll = '1;
  logic [   NCH-1:0] room_roll = '1;
  int                cl_count       [NCH];

  always_comb begin
    for (int c = 0; c < NCH; c++) begin
      ring_widx[c*SIDX_W+:SIDX_W] = widx[c];
      rr_gnt[c] = rr_req[c] && gnt_roll[c] && (widx[c] == widx_prev[c]);
      rr_valid[c] = rd_v_d2[c];
      for (int j = 0; j < 4; j++) begin
        rr_data[(c*4+j)*RING_W+:RING_W] = ring_sample(c, rd_sidx_d2[c] + j);
      end
      cl_valid[c] = cl_roll[c];
      {cl_im[c*FFT_W+:FFT_W], cl_re[c*FFT_W+:FFT_W]} = cl_sample(c, cl_count[c]);
    end
  end

  assign p1_room  = room_roll;
  assign dat_room = room_roll;
  assign cir_room = room_roll;

  // file rings hold still; generated rings advance at 12 MS/s
  always @(posedge clk) begin
    for (int c = 0; c < NCH; c++) begin
      if (cycle == 0) begin
        widx[c]      <= 32'(widx0);
        widx_prev[c] <= 32'(widx0);
        cl_count[c]  <= 0;
      end else begin
        widx_prev[c] <= widx[c];
      end
      if ((cycle != 0) && !ring_from_file) widx[c] <= 32'(((cycle + 1) * 3) / 100 + widx0);
      rd_v_d1[c] <= rr_gnt[c];
      rd_v_d2[c] <= rd_v_d1[c];
      rd_sidx_d1[c] <= rr_sidx[c*SIDX_W+:SIDX_W];
      rd_sidx_d2[c] <= rd_sidx_d1[c];
      gnt_roll[c] <= ($urandom % 100) < gnt_pct;
      cl_roll[c] <= ($urandom % 100) < cl_pct;
      room_roll[c] <= ($urandom % 100) < room_pct;
      if (cl_valid[c] && cl_ready[c] && (cycle != 0)) cl_count[c] <= cl_count[c] + 1;
    end
  end

  // ==========================================================================
  // Run control
  // ==========================================================================
  int idle_cycles = 0;
  int late_events = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 0) begin
      for (int q = 0; q < NQ; q++) q_next[q] <= next_job(q, 0);
    end
    if (cycle == 3) rst_n <= 1'b1;

    // accepts
    accepted <= accepted + $countones(q_valid & q_ready);
    for (int q = 0; q < NQ; q++) begin
      if (q_valid[q] && q_ready[q]) begin
        $fdisplay(log_fd, "A %0d %0d %0d %0d", q % NCH, q / NCH, sym_of(job_tag[q_next[q]]), cycle);
        q_next[q] <= next_job(q, q_next[q] + 1);
      end
    end

    // launches, with the source position of impulse response jobs
    if (dut.launch_valid) begin
      $fdisplay(log_fd, "G %0d %0d %0d %0d %0d", dut.launch_tag[JT_CH_LSB+:CH_W],
                dut.launch_tag[JT_KIND_LSB+:KIND_W], sym_of(dut.launch_tag), cycle,
                cl_count[dut.launch_tag[JT_CH_LSB+:CH_W]]);
    end

    // unload beats
    if (fo_valid) begin
      $fdisplay(log_fd, "O %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", fo_tag[JT_CH_LSB+:CH_W],
                fo_tag[JT_KIND_LSB+:KIND_W], sym_of(fo_tag), fo_k, fo_re, fo_im, fo_exp, fo_first,
                fo_last, cycle);
    end
    if (fo_drop_valid) begin
      $fdisplay(log_fd, "D %0d %0d %0d %0d", fo_drop_tag[JT_CH_LSB+:CH_W],
                fo_drop_tag[JT_KIND_LSB+:KIND_W], sym_of(fo_drop_tag), cycle);
    end
    if (fft_ev_deadline) begin
      late_events <= late_events + 1;
      $fdisplay(log_fd, "L %0d %0d", fft_ev_ch, cycle);
    end

    // flush and reset in mid-job
    ch_flush <= ((cycle + 1 == flush_at) || (cycle + 1 == flush_at2)) ? NCH'(1 << flush_ch) : '0;
    if ((cycle == flush_at) || (cycle == flush_at2)) begin
      $fdisplay(log_fd, "F %0d %0d", flush_ch, cycle);
    end
    if (cycle == reset_at) begin
      rst_n <= 1'b0;
      $fdisplay(log_fd, "R %0d", cycle);
    end
    if (cycle == reset_at + 3) rst_n <= 1'b1;

    // end of run: every job offered and the engine idle
    if (rst_n && (cycle > last_job_cycle) && (fft_stat[55:48] == 8'd0) &&
        (q_valid == '0) && (cycle > reset_at + 8)) begin
      idle_cycles <= idle_cycles + 1;
    end else begin
      idle_cycles <= 0;
    end
    if (idle_cycles == 64) begin
      $fdisplay(log_fd, "E %0d %0d %0d %0d %0d", cycle, fft_stat[15:0], fft_stat[31:16],
                fft_stat[47:32], late_events);
      $fclose(log_fd);
      $display("tb_fft: finished at cycle %0d, %0d jobs accepted", cycle, accepted);
      $finish;
    end
    if (cycle == max_cycles) begin
      $fclose(log_fd);
      $error("tb_fft: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

endmodule
