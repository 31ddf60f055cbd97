// ============================================================================
// tb_gi_win_harness.svh : window unit instance and stimulus ports
// ============================================================================
// Included after tb_gi_common.svh. The testbench sets MAX_FFT_LOG2, LOG2, G,
// WADV, CPS, KTOT, NP2, LDATA and the backpressure seed.

  // ==========================================================================
  // Frame constants
  // ==========================================================================
  localparam MAX_FFT = 1 << MAX_FFT_LOG2;
  localparam N = 1 << LOG2;
  localparam NG = N + G;
  localparam NSYM = NP2 + LDATA;
  localparam P1_LEN = 2048;
  localparam FRAME = P1_LEN + NSYM * NG;
  localparam CPRNG = 8;

  // gate deadline of the unit specification
  localparam GATE_CLOSE = 10240;

  localparam [3:0] S2_1K = 4'b0110;
  localparam [3:0] S2_2K = 4'b0000;
  localparam [3:0] S2_32K = 4'b1010;
  localparam [3:0] S2_FEF = 4'b1111;

  // ==========================================================================
  // Window unit
  // ==========================================================================
  reg        [       1:0] ch_id = 2'd2;
  reg        [       1:0] ctl_gen = 2'd3;
  reg        [CTL_W-1:0] ctl_vec = '0;
  reg        [CFG_W-1:0] cfg_vec = '0;
  reg                    cfg_bank = 1'b0;
  reg                    ctl_win_en = 1'b0;
  reg                    ctl_restart = 1'b0;
  reg        [     31:0] widx = 32'hFFFF_8000;
  reg p1_det_valid = 0, p1_dec_valid = 0, p1_dec_ok = 0, p1_dec_fef = 0;
  reg [31:0] p1_det_sidx = 0, p1_dec_sidx = 0;
  reg        [      3:0] p1_dec_s2 = 0;
  reg                    found_valid = 0;
  // guard-interval grid, unused unless a testbench links it to a P1
  reg        [     31:0] found_sidx = 32'd0;
  reg signed [     15:0] found_moff = 16'sd0;
  reg                    found_p1_ok = 1'b0;
  reg        [     31:0] found_p1 = 32'd0;
  reg                    trk_win_valid = 0;
  reg signed [     15:0] trk_win_off = 0;
  reg        [      7:0] trk_win_frame = 8'd0;
  reg                    trk_probe_done = 1'b0;
  wire                   job_valid;
  reg                    job_ready = 1'b0;
  wire       [ JT_W-1:0] job_tag;
  wire frame_start, ev_p1_miss, ev_fef, fef_ok;
  wire [7:0] stat_frm;
  wire [11:0] stat_sym;
  wire [15:0] stat_off;
  wire [2:0] stat_state;
  wire stat_locked;

  bol_gi_win #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2),
      .TAG_W       (JT_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ch_id        (ch_id),
      .ctl_vec      (ctl_vec),
      .cfg_vec      (cfg_vec),
      .cfg_bank     (cfg_bank),
      .ctl_restart  (ctl_restart),
      .ctl_gen      (ctl_gen),
      .ctl_win_en   (ctl_win_en),
      .ctl_frq_load (1'b0),
      .widx         (widx),
      .p1_det_valid (p1_det_valid),
      .p1_det_sidx  (p1_det_sidx),
      .p1_dec_valid (p1_dec_valid),
      .p1_dec_ok    (p1_dec_ok),
      .p1_dec_s2    (p1_dec_s2),
      .p1_dec_fef   (p1_dec_fef),
      .p1_dec_sidx  (p1_dec_sidx),
      .found_valid  (found_valid),
      .found_len    (13'(G)),
      .found_log2   (4'(LOG2)),
      .found_sidx   (found_sidx),
      .found_moff   (found_moff),
      .found_p1_ok  (found_p1_ok),
      .found_p1     (found_p1),
      .trk_win_valid(trk_win_valid),
      .trk_win_off  (trk_win_off),
      .trk_win_frame(trk_win_frame),
      .trk_probe_done(trk_probe_done),
      .sp_valid     (1'b0),
      .sp_phase     (2'd0),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_tag      (job_tag),
      .frame_start  (frame_start),
      .ev_p1_miss   (ev_p1_miss),
      .ev_fef       (ev_fef),
      .fef_ok       (fef_ok),
      .stat_frm     (stat_frm),
      .stat_sym     (stat_sym),
      .stat_off     (stat_off),
      .stat_state   (stat_state),
      .stat_locked  (stat_locked),
      .stat_align   ()
  );

  // job request holds with its tag until taken
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_valid && !job_ready |=> job_valid && $stable(
      job_tag
  ));

  // backpressure, ready about two cycles in three, none while the port is held
  reg port_held = 1'b0;
  always @(posedge clk) job_ready <= (($unsigned($random(seed)) % 3) != 0) && !port_held;

  // ==========================================================================
  // Window probes
  // ==========================================================================
  // The tracking model answers every probe probe_lat cycles after it is
  // taken, unless probe_answer is low. The next job after a probe must be
  // the P2 job of the same frame and symbol, unless a restart or a frame
  // start comes first.
  wire           job_is_probe = (job_tag[JT_STYPE_LSB+:STYPE_W] == STYPE_PROBE);
  reg            probe_answer = 1'b1;
  integer        probe_lat = 400;
  integer        probe_due = -1;
  integer        n_probe = 0;
  reg            probe_open = 1'b0;
  reg            probe_auto = 1'b0;
  reg     [ 7:0] probe_frm = 8'd0;
  reg     [11:0] probe_sym = 12'd0;

  always @(posedge clk) begin
    if (probe_auto) begin
      trk_probe_done <= 1'b0;
      probe_auto = 1'b0;
    end
    if (rst_n && (ctl_restart || frame_start)) begin
      probe_open = 1'b0;
      probe_due  = -1;
    end
    if (rst_n && job_valid && job_ready && job_is_probe) begin
      if (probe_open) fail("second probe before the job of the first");
      if (job_tag[JT_DISC_LSB]) fail("probe carries JT_DISC");
      n_probe   = n_probe + 1;
      probe_open = 1'b1;
      probe_frm = job_tag[JT_FRM_LSB+:FRM_W];
      probe_sym = job_tag[JT_SYM_LSB+:SYM_W];
      if (probe_answer) probe_due = cycle + probe_lat;
    end else if (rst_n && job_valid && job_ready && probe_open) begin
      if (job_tag[JT_FRM_LSB+:FRM_W] != probe_frm || job_tag[JT_SYM_LSB+:SYM_W] != probe_sym
          || job_tag[JT_STYPE_LSB+:STYPE_W] != STYPE_P2)
        fail($sformatf("job frame %0d symbol %0d type %0d after the probe of frame %0d symbol %0d",
                       job_tag[JT_FRM_LSB+:FRM_W], job_tag[JT_SYM_LSB+:SYM_W],
                       job_tag[JT_STYPE_LSB+:STYPE_W], probe_frm, probe_sym));
      probe_open = 1'b0;
    end
    if (cycle == probe_due) begin
      trk_probe_done <= 1'b1;
      trk_win_frame  <= probe_frm;
      probe_auto = 1'b1;
      probe_due  = -1;
    end
  end

  // ==========================================================================
  // Start and job count
  // ==========================================================================
  integer n_exp = 0, n_got = 0;

  // acquisition configuration, reset, guard found and windows on
  task automatic start_windows();
    ctl_vec[CTL_WADV_LSB+:13]  = WADV;
    ctl_vec[CTL_CPS_LSB+:16]   = CPS;
    ctl_vec[CTL_CPRNG_LSB+:7]  = CPRNG;
    cfg_vec[CFG_NP2_LSB+:4]    = NP2;
    cfg_vec[CFG_KTOT_LSB+:15]  = KTOT;
    cfg_vec[CFG_LDATA_LSB+:12] = 0;
    cfg_vec[CFG_LOG2_LSB+:4]   = LOG2;
    cfg_vec[CFG_GI_LSB+:13]    = G;

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #0.1;
    found_valid = 1'b1;
    @(posedge clk);
    #0.1;
    found_valid = 1'b0;
    ctl_win_en = 1'b1;
  endtask

  // full frame configuration, committed to bank 1
  task automatic load_config(input integer fef_interval, input integer fef_length);
    cfg_vec[CFG_LDATA_LSB+:12]  = LDATA;
    cfg_vec[CFG_FC_LSB]         = 1'b1;
    cfg_vec[CFG_FEFINT_LSB+:8]  = fef_interval;
    cfg_vec[CFG_FEFLEN_LSB+:24] = fef_length;
    cfg_bank                    = 1'b1;
  endtask

  task automatic wait_jobs(input integer count, input integer limit);
    integer n;
    n = 0;
    while (n_got < count && n < limit) begin
      @(posedge clk);
      n = n + 1;
    end
    #0.1;
    if (n_got < count) begin
      errors = errors + 1;
      $display("ERROR t=%0d only %0d of %0d jobs", cycle, n_got, count);
    end
  endtask
