// ============================================================================
// tb_p1.sv : bol_p1 unit testbench with a behavioural 1K transform
// ============================================================================
`timescale 1ns / 1ps

module tb_p1;

  // the shared include files define more names than the testbench uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  `include "bol_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int MAX_SAMPLES = 1 << 20;
  localparam int MAX_FRAMES = 1 << 14;
  localparam int FFT_N = 1024;
  localparam logic [1:0] CH = 2'd1;
  localparam int WAIT_AFTER_FRAME = 160000;

  string        stim_path;
  string        frame_path;
  string        table_dir;
  string        restart_path;
  int           sample_count;
  int           stim_fd;
  int           loaded_count;
  int           frame_wait;
  int           frame_count;
  int           sample_gap;
  int           reset_frame;
  int           restart_frame;
  int           disable_frame;
  int           job_delay_max;
  int           unload_delay_max;
  int           cycle_limit;
  int           seed;
  int           p1_lim;

  logic  [11:0] stim_i           [0:MAX_SAMPLES-1];
  logic  [11:0] stim_q           [0:MAX_SAMPLES-1];
  int           frame_end        [0:MAX_FRAMES-1];
  int           restart_at       [0:MAX_FRAMES-1];
  int           restart_total;
  int           restart_next;

  // --------------------------------------------------------------------------
  // Clock, reset and the unit
  // --------------------------------------------------------------------------
  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  always #1.25 clk = ~clk;

  logic        [1023:0] ctl_vec = '0;
  logic                 ctl_restart = 1'b0;
  logic        [   1:0] ctl_gen = 2'd1;
  logic                 ctl_p1_en = 1'b0;
  logic                 tbl_req = 1'b0;
  logic                 tbl_we = 1'b0;
  logic        [   3:0] tbl_id = '0;
  logic        [  14:0] tbl_addr = '0;
  logic        [  31:0] tbl_wdata = '0;
  wire                  tbl_ack;
  wire         [  31:0] tbl_rdata;
  logic                 smp_valid = 1'b0;
  wire                  smp_ready;
  logic signed [  11:0] smp_i = '0;
  logic signed [  11:0] smp_q = '0;
  logic        [  31:0] smp_sidx = '0;

  // AGC burst mode over one range of sample indices, none by default
  longint               burst_lo = -1;
  longint               burst_hi = -1;
  wire                  adc_agc_burst = (longint'(smp_sidx) >= burst_lo) && (longint'(smp_sidx) < burst_hi);
  wire                  p1_job_valid;
  logic                 p1_job_ready = 1'b0;
  wire         [ 183:0] p1_job_tag;
  wire                  p1_room;
  logic                 fo_valid = 1'b0;
  logic signed [  15:0] fo_k = '0;
  logic signed [  15:0] fo_re = '0;
  logic signed [  15:0] fo_im = '0;
  logic signed [   5:0] fo_exp = '0;
  logic                 fo_first = 1'b0;
  logic                 fo_last = 1'b0;
  logic        [ 183:0] fo_tag = '0;
  wire                  p1_det_valid;
  wire         [  31:0] p1_det_sidx;
  wire                  p1_dec_valid;
  wire                  p1_dec_ok;
  wire         [   2:0] p1_dec_s1;
  wire         [   3:0] p1_dec_s2;
  wire                  p1_dec_fef;
  wire signed  [   7:0] p1_dec_int;
  wire signed  [  15:0] p1_dec_frac;
  wire         [  31:0] p1_dec_sidx;
  wire         [  63:0] p1_stat;

  bol_p1 dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ch_id       (CH),
      .ctl_vec     (ctl_vec),
      .ctl_restart (ctl_restart),
      .ctl_gen     (ctl_gen),
      .ctl_p1_en   (ctl_p1_en),
      .adc_agc_burst(adc_agc_burst),
      .tbl_req     (tbl_req),
      .tbl_we      (tbl_we),
      .tbl_id      (tbl_id),
      .tbl_addr    (tbl_addr),
      .tbl_wdata   (tbl_wdata),
      .tbl_ack     (tbl_ack),
      .tbl_rdata   (tbl_rdata),
      .smp_valid   (smp_valid),
      .smp_ready   (smp_ready),
      .smp_i       (smp_i),
      .smp_q       (smp_q),
      .smp_sidx    (smp_sidx),
      .p1_job_valid(p1_job_valid),
      .p1_job_ready(p1_job_ready),
      .p1_job_tag  (p1_job_tag),
      .p1_room     (p1_room),
      .fo_valid    (fo_valid),
      .fo_k        (fo_k),
      .fo_re       (fo_re),
      .fo_im       (fo_im),
      .fo_exp      (fo_exp),
      .fo_first    (fo_first),
      .fo_last     (fo_last),
      .fo_tag      (fo_tag),
      .p1_det_valid(p1_det_valid),
      .p1_det_sidx (p1_det_sidx),
      .p1_dec_valid(p1_dec_valid),
      .p1_dec_ok   (p1_dec_ok),
      .p1_dec_s1   (p1_dec_s1),
      .p1_dec_s2   (p1_dec_s2),
      .p1_dec_fef  (p1_dec_fef),
      .p1_dec_int  (p1_dec_int),
      .p1_dec_frac (p1_dec_frac),
      .p1_dec_sidx (p1_dec_sidx),
      .p1_stat     (p1_stat)
  );

  // --------------------------------------------------------------------------
  // Cycle watchdog
  // --------------------------------------------------------------------------
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $display("ERROR watchdog: %0d cycles without finishing", cycle);
      $fatal(1, "watchdog");
    end
  end

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  int det_count = 0;
  int dec_count = 0;
  always @(posedge clk) begin
    if (rst_n && p1_det_valid) begin
      $display("P1DET %0d", p1_det_sidx);
      det_count <= det_count + 1;
    end
    if (rst_n && p1_dec_valid) begin
      $display("P1DEC %0d %0d %0d %0d %0d %0d %0d %0d", p1_dec_ok, p1_dec_s1, p1_dec_s2,
               p1_dec_fef, p1_dec_int, p1_dec_frac, p1_dec_sidx, cycle);
      dec_count <= dec_count + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Table bus
  // --------------------------------------------------------------------------
  logic [31:0] map_words[ 0:31];
  logic [31:0] s12_words[0:143];
  logic [31:0] scr_words[ 0:11];

  task automatic tbl_access(input logic we, input logic [3:0] id, input int addr,
                            input logic [31:0] wdata, output logic [31:0] rdata);
    int waited;
    tbl_req   <= 1'b1;
    tbl_we    <= we;
    tbl_id    <= id;
    tbl_addr  <= addr[14:0];
    tbl_wdata <= wdata;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 100) $fatal(1, "table bus: no acknowledge");
    end while (!tbl_ack);
    rdata = tbl_rdata;
    tbl_req <= 1'b0;
    @(posedge clk);
  endtask

  task automatic load_tables(input bit check);
    logic [31:0] rdata;
    int errors;
    errors = 0;
    for (int w = 0; w < 32; w++) tbl_access(1'b1, TBL_P1_MAP, w, map_words[w], rdata);
    for (int w = 0; w < 144; w++) tbl_access(1'b1, TBL_S12, w, s12_words[w], rdata);
    for (int w = 0; w < 12; w++) tbl_access(1'b1, TBL_P1_SCR, w, scr_words[w], rdata);
    if (check) begin
      for (int w = 0; w < 32; w++) begin
        tbl_access(1'b0, TBL_P1_MAP, w, 32'd0, rdata);
        if (rdata !== map_words[w]) errors++;
      end
      for (int w = 0; w < 144; w++) begin
        tbl_access(1'b0, TBL_S12, w, 32'd0, rdata);
        if (rdata !== s12_words[w]) errors++;
      end
      for (int w = 0; w < 12; w++) begin
        tbl_access(1'b0, TBL_P1_SCR, w, 32'd0, rdata);
        if (rdata !== scr_words[w]) errors++;
      end
      // a table this unit does not own is left to its owner
      tbl_req  <= 1'b1;
      tbl_we   <= 1'b0;
      tbl_id   <= TBL_CFLAG;
      tbl_addr <= '0;
      repeat (8) begin
        @(posedge clk);
        if (tbl_ack || tbl_rdata !== 32'd0) errors++;
      end
      tbl_req <= 1'b0;
      @(posedge clk);
      if (errors != 0) $fatal(1, "table readback: %0d mismatches", errors);
      $display("TABLE readback 188 words compared, 0 mismatches");
    end
  endtask

  // --------------------------------------------------------------------------
  // Behavioural 1K transform standing in for the shared engine
  // --------------------------------------------------------------------------
  real fft_re[0:FFT_N-1];
  real fft_im[0:FFT_N-1];
  logic [183:0] job_tag_q;
  logic job_pending = 1'b0;

  task automatic fft_1k();
    int  j;
    int  m;
    real ang;
    real wr;
    real wi;
    real tr;
    real ti;
    real ur;
    real ui;
    j = 0;
    for (int i = 0; i < FFT_N - 1; i++) begin
      if (i < j) begin
        tr = fft_re[i];
        fft_re[i] = fft_re[j];
        fft_re[j] = tr;
        ti = fft_im[i];
        fft_im[i] = fft_im[j];
        fft_im[j] = ti;
      end
      m = FFT_N >> 1;
      while (m >= 1 && j >= m) begin
        j -= m;
        m >>= 1;
      end
      j += m;
    end
    for (int len = 2; len <= FFT_N; len <<= 1) begin
      for (int start = 0; start < FFT_N; start += len) begin
        for (int k = 0; k < len / 2; k++) begin
          ang = -2.0 * 3.14159265358979323846 * k / len;
          wr = $cos(ang);
          wi = $sin(ang);
          ur = fft_re[start+k];
          ui = fft_im[start+k];
          tr = fft_re[start+k+len/2] * wr - fft_im[start+k+len/2] * wi;
          ti = fft_re[start+k+len/2] * wi + fft_im[start+k+len/2] * wr;
          fft_re[start+k] = ur + tr;
          fft_im[start+k] = ui + ti;
          fft_re[start+k+len/2] = ur - tr;
          fft_im[start+k+len/2] = ui - ti;
        end
      end
    end
  endtask

  task automatic run_job(input logic [183:0] tag, input logic [1:0] gen, input logic [1:0] ch);
    int wstart;
    int frac;
    int exponent;
    real peak;
    real ang;
    real si;
    real sq;
    real scale;
    logic [183:0] out_tag;
    wstart = tag[JT_WSTART_LSB+:32];
    frac   = $signed(tag[JT_FRAC_LSB+:16]);
    for (int n = 0; n < FFT_N; n++) begin
      si = $signed(stim_i[(wstart+n)%MAX_SAMPLES]);
      sq = $signed(stim_q[(wstart+n)%MAX_SAMPLES]);
      ang = -2.0 * 3.14159265358979323846 * frac * n / (1024.0 * 32768.0);
      fft_re[n] = si * $cos(ang) - sq * $sin(ang);
      fft_im[n] = si * $sin(ang) + sq * $cos(ang);
    end
    fft_1k();
    peak = 0.0;
    for (int n = 0; n < FFT_N; n++) begin
      if (fft_re[n] > peak) peak = fft_re[n];
      if (-fft_re[n] > peak) peak = -fft_re[n];
      if (fft_im[n] > peak) peak = fft_im[n];
      if (-fft_im[n] > peak) peak = -fft_im[n];
    end
    exponent = 0;
    while (peak / (2.0 ** exponent) >= 32767.0) exponent++;
    scale = 2.0 ** exponent;
    out_tag = tag;
    out_tag[JT_GEN_LSB+:2] = gen;
    out_tag[JT_CH_LSB+:2] = ch;
    for (int b = 0; b < FFT_N; b++) begin
      int bin;
      bin = (512 + b) % FFT_N;
      fo_valid <= 1'b1;
      fo_k     <= 16'(b - 512);
      fo_re    <= 16'($rtoi(fft_re[bin] / scale + (fft_re[bin] >= 0 ? 0.5 : -0.5)));
      fo_im    <= 16'($rtoi(fft_im[bin] / scale + (fft_im[bin] >= 0 ? 0.5 : -0.5)));
      fo_exp   <= 6'(exponent);
      fo_first <= b == 0;
      fo_last  <= b == FFT_N - 1;
      fo_tag   <= out_tag;
      @(posedge clk);
    end
    fo_valid <= 1'b0;
    fo_first <= 1'b0;
    fo_last  <= 1'b0;
    if (gen == ctl_gen && ch == CH) $display("P1UNLOAD %0d", cycle);
  endtask

  // job acceptance with a random delay
  initial begin
    int delay;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (p1_job_valid && !p1_job_ready && !job_pending) begin
        delay = $urandom_range(job_delay_max, 0);
        repeat (delay) @(posedge clk);
        if (p1_job_valid) begin
          p1_job_ready <= 1'b1;
          job_tag_q    <= p1_job_tag;
          job_pending  <= 1'b1;
          @(posedge clk);
          p1_job_ready <= 1'b0;
        end
      end
    end
  end

  // unload once the destination has room, after a beat of another generation
  initial begin
    int delay;
    forever begin
      @(posedge clk);
      if (job_pending) begin
        delay = $urandom_range(unload_delay_max, 0);
        repeat (delay) @(posedge clk);
        run_job(job_tag_q, ctl_gen + 2'd1, CH);
        run_job(job_tag_q, ctl_gen, CH + 2'd1);
        while (!p1_room) @(posedge clk);
        run_job(job_tag_q, ctl_gen, CH);
        job_pending <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sample stream
  // --------------------------------------------------------------------------
  // The stimulus is read as it is sent into a ring of MAX_SAMPLES words, so
  // a stream of any length fits. A job reads part A back from the ring.
  task automatic fetch_sample(input int index);
    int code;
    int value_i;
    int value_q;
    while (loaded_count <= index) begin
      code = $fscanf(stim_fd, "%h %h\n", value_i, value_q);
      if (code != 2) $fatal(1, "stimulus ends at sample %0d", loaded_count);
      stim_i[loaded_count%MAX_SAMPLES] = value_i[11:0];
      stim_q[loaded_count%MAX_SAMPLES] = value_q[11:0];
      loaded_count++;
    end
  endtask

  task automatic send_sample(input int index);
    fetch_sample(index);
    smp_valid <= 1'b1;
    smp_i     <= stim_i[index%MAX_SAMPLES];
    smp_q     <= stim_q[index%MAX_SAMPLES];
    smp_sidx  <= index;
    @(posedge clk);
    smp_valid <= 1'b0;
    repeat (sample_gap - 1) @(posedge clk);
  endtask

  initial begin
    int fd;
    int code;
    int frame;
    int next_sample;
    int mid;
    int decoded_before;
    int waited;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "+stim missing");
    if (!$value$plusargs("frames=%s", frame_path)) $fatal(1, "+frames missing");
    if (!$value$plusargs("tables=%s", table_dir)) $fatal(1, "+tables missing");
    if (!$value$plusargs("nframes=%d", frame_count)) $fatal(1, "+nframes missing");
    if (!$value$plusargs("gap=%d", sample_gap)) sample_gap = 33;
    if (!$value$plusargs("reset_frame=%d", reset_frame)) reset_frame = -1;
    if (!$value$plusargs("restart_frame=%d", restart_frame)) restart_frame = -1;
    if (!$value$plusargs("disable_frame=%d", disable_frame)) disable_frame = -1;
    if (!$value$plusargs("job_delay=%d", job_delay_max)) job_delay_max = 40;
    if (!$value$plusargs("unload_delay=%d", unload_delay_max)) unload_delay_max = 2000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("burst_lo=%d", burst_lo)) burst_lo = -1;
    if (!$value$plusargs("burst_hi=%d", burst_hi)) burst_hi = -1;
    if (!$value$plusargs("frame_wait=%d", frame_wait)) frame_wait = WAIT_AFTER_FRAME;
    void'($urandom(seed));

    $readmemh({table_dir, "/p1_map.hex"}, map_words);
    $readmemh({table_dir, "/s12.hex"}, s12_words);
    $readmemh({table_dir, "/p1_scr.hex"}, scr_words);

    stim_fd = $fopen(stim_path, "r");
    if (stim_fd == 0) $fatal(1, "cannot open %s", stim_path);
    loaded_count = 0;
    if (frame_count > MAX_FRAMES) $fatal(1, "%0d frames, at most %0d", frame_count, MAX_FRAMES);
    fd = $fopen(frame_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", frame_path);
    for (int f = 0; f < frame_count; f++) begin
      code = $fscanf(fd, "%d\n", frame_end[f]);
      if (code != 1) $fatal(1, "frame file ends at frame %0d", f);
    end
    $fclose(fd);

    // restarts at listed sample indices, in increasing order
    restart_total = 0;
    restart_next  = 0;
    if ($value$plusargs("restarts=%s", restart_path)) begin
      fd = $fopen(restart_path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", restart_path);
      while (restart_total < MAX_FRAMES && $fscanf(fd, "%d\n", restart_at[restart_total]) == 1)
        restart_total++;
      $fclose(fd);
    end

    // the last frame ends with the stream
    sample_count = frame_end[frame_count-1];
    cycle_limit = sample_count * sample_gap + frame_count * (frame_wait + 20000) + 200000;
    $display("TB %0d samples, %0d frames", sample_count, frame_count);

    // control fields: threshold 0.05, fraction 1/2, limit 4x, quality 0.1
    ctl_vec[CTL_P1THR_LSB+:16] = 16'd1638;
    ctl_vec[CTL_P1FRAC_LSB+:8] = 8'd128;
    ctl_vec[CTL_P1LIM_LSB+:8]  = 8'd64;
    if ($value$plusargs("p1lim=%d", p1_lim)) ctl_vec[CTL_P1LIM_LSB+:8] = p1_lim[7:0];
    ctl_vec[CTL_P1Q_LSB+:16]   = 16'd3277;
    ctl_vec[CTL_CPS_LSB+:16]   = 16'd33 << 8;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_tables(1'b1);
    ctl_p1_en <= 1'b1;

    next_sample = 0;
    for (frame = 0; frame < frame_count; frame++) begin
      mid = (next_sample + frame_end[frame]) / 2;
      decoded_before = dec_count;
      while (next_sample < frame_end[frame]) begin
        if (frame == restart_frame && next_sample == mid + 900) begin
          ctl_restart <= 1'b1;
          ctl_gen     <= ctl_gen + 2'd1;
          @(posedge clk);
          ctl_restart <= 1'b0;
          $display("TB restart at sample %0d", next_sample);
        end
        if (restart_next < restart_total && next_sample == restart_at[restart_next]) begin
          ctl_restart <= 1'b1;
          ctl_gen     <= ctl_gen + 2'd1;
          @(posedge clk);
          ctl_restart <= 1'b0;
          restart_next++;
          $display("TB restart at sample %0d", next_sample);
        end
        if (frame == disable_frame && next_sample == mid) begin
          ctl_p1_en <= 1'b0;
          $display("TB disable at sample %0d", next_sample);
        end
        if (frame == reset_frame && next_sample == mid) begin
          // reset in mid-traffic, a sample and a table write in the first cycle after it
          rst_n <= 1'b0;
          repeat (3) @(posedge clk);
          rst_n     <= 1'b1;
          fetch_sample(next_sample);
          smp_valid <= 1'b1;
          smp_i     <= stim_i[next_sample%MAX_SAMPLES];
          smp_q     <= stim_q[next_sample%MAX_SAMPLES];
          smp_sidx  <= next_sample;
          tbl_req   <= 1'b1;
          tbl_we    <= 1'b1;
          tbl_id    <= TBL_P1_MAP;
          tbl_addr  <= 15'd0;
          tbl_wdata <= map_words[0];
          @(posedge clk);
          smp_valid <= 1'b0;
          while (!tbl_ack) @(posedge clk);
          tbl_req <= 1'b0;
          @(posedge clk);
          next_sample++;
          load_tables(1'b0);
          $display("TB reset at sample %0d", next_sample);
        end
        send_sample(next_sample);
        next_sample++;
      end
      if (frame == disable_frame) begin
        ctl_p1_en <= 1'b1;
      end
      waited = 0;
      while (dec_count == decoded_before && waited < frame_wait) begin
        @(posedge clk);
        waited++;
      end
      $display("TB frame %0d done", frame);
    end
    $fclose(stim_fd);
    $display("TB STAT %016h", p1_stat);
    $display("TB DONE det %0d dec %0d", det_count, dec_count);
    $finish;
  end

endmodule
