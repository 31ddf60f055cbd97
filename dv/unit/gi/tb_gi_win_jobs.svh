// ============================================================================
// tb_gi_win_jobs.svh : job scoreboard of the window testbenches
// ============================================================================
// Included after tb_gi_win_harness.svh. The testbench sets MAXJ.

  // ==========================================================================
  // Expected jobs
  // ==========================================================================
  reg [31:0] exp_base[0:MAXJ-1];
  reg [ 7:0] exp_frm [0:MAXJ-1];
  reg [11:0] exp_sym [0:MAXJ-1];
  reg [ 2:0] exp_type[0:MAXJ-1];
  reg        exp_bank[0:MAXJ-1];
  reg        exp_disc[0:MAXJ-1];
  reg        exp_probe[0:MAXJ-1];

  // expected jobs are DVB-T symbols while this is set
  reg        exp_dvbt = 1'b0;

  // the next frame added starts from the idle state, and is probed whatever
  // its bank; set again by a testbench that resets, restarts or disables the
  // windows
  reg        exp_idle = 1'b1;

  // symbols first to first + count - 1 of a frame at f
  task automatic add_symbols(input [31:0] f, input integer first, input integer count,
                             input integer frm, input bit bank, input bit locked, input bit disc);
    integer k;
    for (k = first; k < first + count; k = k + 1) begin
      exp_base[n_exp] = f + k * NG + G - WADV;
      exp_frm[n_exp] = frm;
      exp_sym[n_exp] = k;
      exp_type[n_exp] = exp_dvbt ? STYPE_TDATA
                      : (k < NP2) ? STYPE_P2
                      : (locked && k == NP2 + LDATA - 1) ? STYPE_FC : STYPE_DATA;
      exp_bank[n_exp] = bank;
      exp_disc[n_exp] = disc && (k == first);
      // the first job of a T2 acquisition frame, or of the first frame from
      // the idle state, is probed when it is a P2 job
      exp_probe[n_exp] = !exp_dvbt && (!locked || exp_idle) && (k == first) && (k < NP2)
                         && ((n_exp == 0) || (exp_frm[n_exp-1] != frm));
      n_exp = n_exp + 1;
    end
    exp_idle = 1'b0;
  endtask

  task automatic add_frame(input [31:0] f, input integer count, input integer frm, input bit bank,
                           input bit locked, input bit disc);
    add_symbols(f, 0, count, frm, bank, locked, disc);
  endtask

  // frame of the last job taken, for the requests of the tracking model
  reg [7:0] last_frm = 8'd0;

  // offsets as set, with the cycle they were set
  integer off_val[0:15];
  integer off_cyc[0:15];
  integer n_off = 1;
  initial begin
    off_val[0] = 0;
    off_cyc[0] = 0;
  end

  task automatic set_offset(input integer value);
    @(posedge clk);
    #0.1;
    trk_win_off = value;
    trk_win_frame = last_frm;
    trk_win_valid = 1'b1;
    off_val[n_off] = value;
    off_cyc[n_off] = cycle;
    n_off = n_off + 1;
    @(posedge clk);
    #0.1;
    trk_win_valid = 1'b0;
  endtask

  // the offset in force a few cycles before the request rose
  integer rise_cyc;
  reg     job_valid_q = 1'b0;
  always @(posedge clk) job_valid_q <= job_valid;

  function automatic bit offset_ok(input integer woff);
    integer i;
    offset_ok = 0;
    for (i = 0; i < n_off; i = i + 1) begin
      if (off_cyc[i] <= rise_cyc && (i == n_off - 1 || off_cyc[i+1] + 6 > rise_cyc))
        if (off_val[i] == woff) offset_ok = 1;
    end
  endfunction

  // The rise cycle is taken in the checker's own process, because a second
  // process at the same edge may run after the check in some simulators.
  // A probe is checked against the job that it stands before, with its own
  // type and no JT_DISC, and does not advance the list.
  integer woff, k0;
  reg [2:0] exp_st;
  reg exp_d;
  reg probe_seen = 1'b0;
  always @(posedge clk) begin
    if (job_valid && !job_valid_q) rise_cyc = cycle;
    if (rst_n && job_valid && job_ready) begin
      woff = $signed(job_tag[JT_WOFF_LSB+:WOFF_W]);
      last_frm = job_tag[JT_FRM_LSB+:FRM_W];
      if (n_got >= n_exp) begin
        errors = errors + 1;
        $display("ERROR t=%0d unexpected job frame %0d symbol %0d type %0d", cycle,
                 job_tag[JT_FRM_LSB+:FRM_W], job_tag[JT_SYM_LSB+:SYM_W],
                 job_tag[JT_STYPE_LSB+:STYPE_W]);
      end else if (job_is_probe && (!exp_probe[n_got] || probe_seen)) begin
        errors = errors + 1;
        $display("ERROR t=%0d job %0d: unexpected probe frame %0d symbol %0d", cycle, n_got,
                 job_tag[JT_FRM_LSB+:FRM_W], job_tag[JT_SYM_LSB+:SYM_W]);
      end else if (!job_is_probe && exp_probe[n_got] && !probe_seen) begin
        errors = errors + 1;
        $display("ERROR t=%0d job %0d: frame %0d symbol %0d with no probe before it", cycle, n_got,
                 job_tag[JT_FRM_LSB+:FRM_W], job_tag[JT_SYM_LSB+:SYM_W]);
      end else begin
        exp_st = job_is_probe ? STYPE_PROBE : exp_type[n_got];
        exp_d  = exp_disc[n_got] && !job_is_probe;
        if (job_tag[JT_FRM_LSB+:FRM_W] != exp_frm[n_got] || job_tag[JT_SYM_LSB+:SYM_W] != exp_sym[n_got]
            || job_tag[JT_STYPE_LSB+:STYPE_W] != exp_st
            || job_tag[JT_BANK_LSB] != exp_bank[n_got] || job_tag[JT_DISC_LSB] != exp_d
            || job_tag[JT_WSTART_LSB+:SIDX_W] != exp_base[n_got] + woff) begin
          errors = errors + 1;
          $display(
              "ERROR t=%0d job %0d: frm %0d sym %0d type %0d bank %0d disc %0d wstart %h woff %0d",
              cycle, n_got, job_tag[JT_FRM_LSB+:FRM_W], job_tag[JT_SYM_LSB+:SYM_W],
              job_tag[JT_STYPE_LSB+:STYPE_W], job_tag[JT_BANK_LSB], job_tag[JT_DISC_LSB],
              job_tag[JT_WSTART_LSB+:SIDX_W], woff);
          $display("      expected frm %0d sym %0d type %0d bank %0d disc %0d wstart %h + woff",
                   exp_frm[n_got], exp_sym[n_got], exp_st, exp_bank[n_got], exp_d,
                   exp_base[n_got]);
        end
        if (!offset_ok(woff)) begin
          errors = errors + 1;
          $display("ERROR t=%0d job %0d offset %0d not the one set", cycle, n_got, woff);
        end
      end
      // fields fixed by the configuration
      k0 = -CPRNG;
      if (job_tag[JT_CH_LSB+:CH_W] != ch_id || job_tag[JT_KIND_LSB+:KIND_W] != KIND_DATA
          || job_tag[JT_LOG2_LSB+:4] != LOG2 || job_tag[JT_GI_LSB+:GI_LEN_W] != G
          || job_tag[JT_GEN_LSB+:GEN_W] != ctl_gen
          || job_tag[JT_BUDGET_LSB+:BUDGET_W] != (job_is_probe ? (NG * CPS) >> 10 : (NG * CPS) >> 8)
          || job_tag[JT_BIN0_LSB+:16] != ((-(KTOT - 1) / 2 - CPRNG) & (N - 1))
          || job_tag[JT_NOUT_LSB+:16] != KTOT + 2 * CPRNG
          || job_tag[JT_K0_LSB+:K_W] != k0[15:0]) begin
        errors = errors + 1;
        $display("ERROR t=%0d job %0d fixed fields: budget %0d bin0 %0d nout %0d k0 %0d", cycle,
                 n_got, job_tag[JT_BUDGET_LSB+:BUDGET_W], job_tag[JT_BIN0_LSB+:16],
                 job_tag[JT_NOUT_LSB+:16], $signed(job_tag[JT_K0_LSB+:K_W]));
      end
      if (job_is_probe) begin
        probe_seen = 1'b1;
      end else begin
        probe_seen = 1'b0;
        n_got = n_got + 1;
      end
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  integer n_miss = 0, n_fef = 0, n_start = 0;
  integer last_start = -100;
  always @(posedge clk) begin
    if (rst_n) begin
      if (ev_p1_miss) n_miss = n_miss + 1;
      if (ev_fef) n_fef = n_fef + 1;
      if (frame_start) begin
        n_start = n_start + 1;
        last_start = cycle;
      end
    end
  end

