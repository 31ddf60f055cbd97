// ============================================================================
// bol_gi_win.v : frame flywheel, symbol windows and data jobs
// ============================================================================
`include "bol_ports.vh"

module bol_gi_win #(
    parameter MAX_FFT_LOG2 = 15,
    parameter TAG_W        = `BOL_TAG_W
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire        [      1:0] ch_id,
    input  wire        [`BOL_CTL_W-1:0] ctl_vec,
    input  wire        [`BOL_CFG_W-1:0] cfg_vec,
    input  wire                    cfg_bank,
    input  wire                    ctl_restart,
    input  wire        [      1:0] ctl_gen,
    input  wire                    ctl_win_en,
    input  wire                    ctl_frq_load,
    input  wire        [     31:0] widx,
    input  wire                    p1_det_valid,
    input  wire        [     31:0] p1_det_sidx,
    input  wire                    p1_dec_valid,
    input  wire                    p1_dec_ok,
    input  wire        [      3:0] p1_dec_s2,
    input  wire                    p1_dec_fef,
    input  wire        [     31:0] p1_dec_sidx,
    input  wire                    found_valid,
    input  wire        [     12:0] found_len,
    input  wire        [      3:0] found_log2,
    input  wire        [     31:0] found_sidx,
    input  wire signed [     15:0] found_moff,
    input  wire                    found_p1_ok,
    input  wire        [     31:0] found_p1,
    input  wire                    trk_win_valid,
    input  wire signed [     15:0] trk_win_off,
    input  wire        [      7:0] trk_win_frame,
    input  wire                    trk_probe_done,
    input  wire                    sp_valid,
    input  wire        [      1:0] sp_phase,
    output reg                     job_valid,
    input  wire                    job_ready,
    output reg         [TAG_W-1:0] job_tag,
    output reg                     frame_start,
    output reg                     part_start,
    output reg                     ev_p1_miss,
    output reg                     ev_fef,
    output reg                     fef_ok,
    output wire                    p1_slip,
    output wire        [      7:0] stat_frm,
    output wire        [     11:0] stat_sym,
    output wire        [     15:0] stat_off,
    output wire        [      2:0] stat_state,
    output wire                    stat_locked,
    output wire        [      3:0] stat_align,
    output wire                    sp_ok
);

  // the shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  `include "bol_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Frame states
  // ==========================================================================
  localparam FS_W = 3;
  localparam [FS_W-1:0] F_IDLE = 3'd0;
  localparam [FS_W-1:0] F_START = 3'd1;
  localparam [FS_W-1:0] F_RUN = 3'd2;
  localparam [FS_W-1:0] F_GATE = 3'd3;
  localparam [FS_W-1:0] F_WAIT = 3'd4;

  localparam P1_LEN = 2048;

  // Samples from a P1 start by which its decode has arrived: detection 4,810,
  // FFT job at its 2,048-sample budget and decode 57,023 cycles at 33 cycles
  // a sample, with 1,654 samples of margin. When the gate closes, the held
  // window of a 1K symbol started 8,192 + CTL_WADV samples ago, so its
  // samples are still in the ring even with an 8K MAX_FFT.
  localparam P1_DECIDE = 10240;
  localparam MAX_FFT = 1 << MAX_FFT_LOG2;

  // Oldest window start that a catch-up still requests: the reach of the
  // overrun check in bol_fft (2 MAX_FFT less its margin of 64) less MAX_FFT / 2
  // for the wait of the load behind the data and CIR jobs of three other
  // channels, about 15,000 samples at 32K and 12 MS/s.
  localparam DROP_REACH = 2 * MAX_FFT - 64;
  localparam CATCH_REACH = DROP_REACH - MAX_FFT / 2;
  localparam BUDGET_MAX = (1 << BUDGET_W) - 1;

  // ==========================================================================
  // Live fields
  // ==========================================================================
  wire [         12:0] wadv = ctl_vec[CTL_WADV_LSB+:13];
  wire [CTL_CPS_W-1:0] cps = ctl_vec[CTL_CPS_LSB+:CTL_CPS_W];
  wire [          6:0] cprng = ctl_vec[CTL_CPRNG_LSB+:7];
  wire                 cfg_dvbt = cfg_vec[CFG_DVBT_LSB];

  // ==========================================================================
  // State
  // ==========================================================================
  reg         [    FS_W-1:0] fs_q;
  reg         [         2:0] start_cnt_q;
  reg         [        31:0] start_f_q;

  // frame reference for acquisition
  wire                       ref_valid_q;
  wire        [        31:0] ref_sidx_q;
  wire        [         3:0] ref_log2_q;
  wire        [        12:0] ref_gi_q;

  // frame parameters, latched at frame start
  reg                        lk_locked_q;
  reg                        lk_dvbt_q;
  reg                        lk_bank_q;
  reg         [         3:0] lk_log2_q;
  reg         [        12:0] lk_gi_q;
  reg         [         4:0] lk_np2_q;
  reg         [        11:0] lk_ldata_q;
  reg                        lk_fc_q;
  reg         [         7:0] lk_fefint_q;
  reg         [        23:0] lk_feflen_q;
  reg         [        14:0] lk_ktot_q;
  reg         [        12:0] nsym_q;
  reg         [        16:0] ng_q;
  reg signed  [        16:0] lead_q;
  reg signed  [        17:0] lead_end_q;
  reg         [        15:0] bin0_q;
  reg         [        15:0] nout_q;
  reg         [        15:0] k0_q;
  reg         [        32:0] budget_prod_q;
  reg         [BUDGET_W-1:0] budget_q;

  // symbol counting
  reg         [        31:0] sym_start_q;
  reg         [        11:0] sym_q;
  reg         [         7:0] frm_q;
  reg         [         1:0] pipe_q;
  wire signed [        15:0] off_q;
  reg signed  [        17:0] place_q;
  reg signed  [        15:0] place_off_q;
  reg signed  [        15:0] stat_place_q;
  reg         [        31:0] wstart_q;
  reg         [        31:0] wend_q;
  reg signed  [        15:0] woff_q;
  reg                        closed_q;
  reg                        stale_q;
  reg                        blocked_q;
  reg                        disc_q;

  // windows of a frame started from an old reference, not yet caught up
  reg                        catch_q;

  // window before the offset from P1 took effect
  wire                       early_q;

  // window probe of a T2 acquisition frame
  reg                        probe_arm_q;
  reg                        probe_first_q;
  reg                        probe_wait_q;
  reg                        probe_late_q;
  wire                       probe_release;

  // decoded P1 held back until the probed frame's closed windows are out
  reg                        defer_q;
  reg         [        31:0] defer_sidx_q;

  // P1 gate
  reg         [        31:0] gate_e_q;
  reg         [        31:0] gate_end_q;
  reg                        gate_fef_q;
  reg         [         7:0] t2cnt_q;
  reg         [         1:0] gate_pipe_q;
  reg                        gate_closed_q;
  reg signed  [        32:0] gate_diff_q;

  // FEF phase learned during acquisition
  wire                       acq_fef_seen_q;
  wire        [         7:0] acq_t2cnt_q;
  wire        [        31:0] acq_fef_sidx_q;
  wire        [        31:0] acq_t2_sidx_q;
  reg                        was_acq_q;
  reg signed  [        32:0] fef_gap_q;
  reg                        fef_cand_q;

  // P1 events
  wire                       dec_arrive;
  wire                       dec_pend_q;
  wire                       dec_ok_q;
  wire                       dec_fef_q;
  wire        [         3:0] dec_log2_q;
  wire        [        31:0] dec_sidx_q;
  wire                       det_q;
  wire        [        31:0] det_sidx_q;

  // window base across locked P1s
  wire                       base_busy;
  wire                       base_moved;
  wire signed [        16:0] base_q;
  wire                       base_hold = base_busy || base_moved;
  wire                       base_apply;
  wire signed [        15:0] base_apply_off;

  // guard-interval grid linked to the frame timing of one P1
  wire                       link_busy;
  wire                       link_valid;
  wire        [        31:0] link_sidx;
  wire signed [        15:0] link_base;

  // pilot phase
  wire                       sp_pend_q;
  wire        [         1:0] sp_phase_q;
  wire                       here_q;
  wire                       part_q;

  wire                       job_fire = job_valid && job_ready;
  wire                       job_probe = (job_tag[JT_STYPE_LSB+:STYPE_W] == STYPE_PROBE);

  // fields of other units, S2 bit 0 and the rounded-off budget bits
  wire                       unused_inputs = &{1'b0, ctl_vec, p1_dec_s2[0], budget_prod_q[7:0]};

  // ==========================================================================
  // Window pipeline
  // ==========================================================================
  wire        [        31:0] sym_lead = sym_start_q + {{15{lead_q[16]}}, lead_q};
  wire        [        31:0] sym_lead_end = sym_start_q + {{14{lead_end_q[17]}}, lead_end_q};
  wire signed [        31:0] close_diff = $signed(widx - wend_q);
  wire signed [        31:0] start_age = $signed(widx - wstart_q);
  wire signed [        31:0] det_diff = $signed(wend_q - det_sidx_q);
  wire signed [        31:0] defer_diff = $signed(wend_q - defer_sidx_q);
  wire                       pipe_ok = (pipe_q == 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_q     <= 18'sd0;
      place_off_q <= 16'sd0;
      wstart_q    <= 32'd0;
      wend_q      <= 32'd0;
      woff_q      <= 16'sd0;
      closed_q    <= 1'b0;
      stale_q     <= 1'b0;
      blocked_q   <= 1'b0;
    end else begin
      place_q     <= {{2{off_q[15]}}, off_q} - {base_q[16], base_q};
      place_off_q <= off_q;
      wstart_q    <= sym_lead + {{14{place_q[17]}}, place_q};
      wend_q      <= sym_lead_end + {{14{place_q[17]}}, place_q};
      woff_q      <= place_off_q;
      closed_q    <= (close_diff >= 0);
      // The start bound binds only from MAX_FFT / 2 points on. It keeps the P2
      // window that a P2 guard decision at MAX_FFT has just passed, and drops
      // a window that the overrun check could no longer load.
      stale_q     <= (close_diff > MAX_FFT) || (start_age > CATCH_REACH);
      blocked_q   <= !lk_locked_q && ((det_q && (det_diff > 0)) || (defer_q && (defer_diff > 0)));
    end
  end

  // window place for the status, saturated
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stat_place_q <= 16'sd0;
    else if (place_q > 18'sd32767) stat_place_q <= 16'sh7FFF;
    else if (place_q < -18'sd32768) stat_place_q <= 16'sh8000;
    else stat_place_q <= place_q[15:0];
  end

  // ==========================================================================
  // Decisions
  // ==========================================================================
  wire gate_in = (gate_diff_q >= -$signed(
      {20'd0, lk_gi_q}
  )) && (gate_diff_q <= $signed(
      {20'd0, lk_gi_q}
  ));
  wire gate_good = dec_ok_q && !dec_fef_q && (dec_log2_q == lk_log2_q);
  wire gate_later = (gate_diff_q > $signed({20'd0, lk_gi_q}));
  wire frame_end_t2 = lk_locked_q && !lk_dvbt_q && ({1'b0, sym_q} == nsym_q);
  wire al_busy;
  wire al_aligned;
  wire al_zero;
  wire al_refused;
  wire al_part;
  wire al_cut;
  wire [11:0] al_pos;
  wire dvbt_align = lk_dvbt_q && al_aligned && al_zero && !here_q;
  wire phase_now = lk_dvbt_q && !al_aligned && sp_pend_q;
  // A decoded P1 that arrives while a probe waits starts its frame only once
  // the windows of the probed frame that end before it have been requested.
  wire dec_defer = dec_ok_q && (probe_wait_q || (defer_q && closed_q && !blocked_q));
  wire acq_dec = !lk_locked_q && dec_pend_q && !dec_defer;

  wire run_step = (fs_q == F_RUN) && pipe_ok && !job_valid && !al_busy && !link_busy;
  wire gate_step = (fs_q == F_GATE) && (gate_pipe_q == 2'd0);
  wire phase_guess = (lk_fefint_q != 8'd0) && !fef_ok;

  // The first P1 decoded in an acquisition frame, T2 or FEF, is checked
  // against the symbol grid of the P1 that started the frame, while the
  // detection of that P1 is held. A FEF part starts where the next T2 P1
  // would, so its P1 is on the same grid. One failed decode in between also
  // allows the grid 2,048 samples on, and a second voids the check.
  reg [1:0] chk_fail_q;
  wire timing_ok;
  wire chk_busy;
  wire chk_reanchor;
  // no window while a refutation could still clear the offset
  wire chk_hold = chk_busy || chk_reanchor;
  wire chk_go = run_step && acq_dec && !timing_ok && !frame_end_t2 && !dvbt_align && !al_part
                && !phase_now && dec_ok_q && !lk_dvbt_q && (chk_fail_q != 2'd2) && det_q
                && (det_sidx_q == dec_sidx_q);

  reg [FS_W-1:0] fs_d;
  reg go_start;
  reg [31:0] go_f;
  reg advance;
  reg issue;
  reg skip;
  reg enter_gate;
  reg fef_cancel;
  reg park;
  reg dec_take;
  reg miss;
  reg gate_t2_start;
  reg phase_take;

  always @(*) begin
    fs_d          = fs_q;
    go_start      = 1'b0;
    go_f          = sym_start_q;
    advance       = 1'b0;
    issue         = 1'b0;
    skip          = 1'b0;
    enter_gate    = 1'b0;
    fef_cancel    = 1'b0;
    park          = 1'b0;
    dec_take      = 1'b0;
    miss          = 1'b0;
    gate_t2_start = 1'b0;
    phase_take    = 1'b0;
    case (fs_q)
      F_IDLE, F_WAIT: begin
        // no frame starts before its place on the grid is known
        if (dec_pend_q && !link_busy) begin
          dec_take = 1'b1;
          if (dec_ok_q && !dec_fef_q && ctl_win_en && !cfg_dvbt) begin
            go_start = 1'b1;
            go_f     = dec_sidx_q + P1_LEN;
          end
        end else if ((fs_q == F_IDLE) && ctl_win_en && ref_valid_q && !link_busy) begin
          go_start = 1'b1;
          go_f     = ref_sidx_q;
        end
      end
      F_RUN: begin
        if (run_step) begin
          if (frame_end_t2) begin
            enter_gate = 1'b1;
          end else if (dvbt_align || al_part) begin
            go_start = 1'b1;
          end else if (phase_now) begin
            phase_take = 1'b1;
          end else if (acq_dec) begin
            dec_take = 1'b1;
            if (dec_ok_q && !dec_fef_q && !lk_dvbt_q) begin
              go_start = 1'b1;
              go_f     = dec_sidx_q + P1_LEN;
            end else if (dec_ok_q && dec_fef_q) begin
              fef_cancel = 1'b1;
            end
          end else if (closed_q && !blocked_q && !chk_hold && !base_hold && !probe_wait_q) begin
            // A late window is still requested, so that bol_fft drops it as
            // an overrun if its samples are gone. Only the catch-up after an
            // old reference is skipped, because no port held those windows.
            if ((stale_q && catch_q) || early_q) skip = 1'b1;
            else issue = 1'b1;
          end
        end
        // a probe leaves the symbol to be requested again
        if (job_fire && !job_probe) advance = 1'b1;
      end
      F_GATE: begin
        // a decode of a P1 beyond the gate waits for the gate that follows
        if (gate_step) begin
          if (dec_pend_q && !gate_later) begin
            dec_take = 1'b1;
            if (gate_in && gate_good) begin
              go_start      = 1'b1;
              go_f          = dec_sidx_q + P1_LEN;
              gate_t2_start = 1'b1;
            end else if (gate_in && dec_ok_q && dec_fef_q) begin
              fef_cancel = 1'b1;
            end
          end else if (gate_closed_q) begin
            miss = 1'b1;
            // Without a confirmed FEF phase the slot may be a FEF part, so
            // no window is released and the next decoded T2 P1 starts a frame.
            if (phase_guess) begin
              park = 1'b1;
            end else if (gate_fef_q) begin
              fef_cancel = 1'b1;
            end else begin
              go_start      = 1'b1;
              go_f          = gate_e_q + P1_LEN;
              gate_t2_start = 1'b1;
            end
          end
        end
      end
      default: ;
    endcase

    if (go_start) fs_d = F_START;
    else if (enter_gate) fs_d = F_GATE;
    else if ((fef_cancel && (fs_q == F_RUN)) || park) fs_d = F_WAIT;
    else if ((fs_q == F_START) && (start_cnt_q == 3'd4)) fs_d = F_RUN;

    if (!ctl_win_en && (fs_q != F_IDLE) && !job_valid) fs_d = F_IDLE;
  end

  // ==========================================================================
  // Frame timing
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_q          <= F_IDLE;
      start_cnt_q   <= 3'd0;
      start_f_q     <= 32'd0;
      sym_start_q   <= 32'd0;
      sym_q         <= 12'd0;
      frm_q         <= 8'd0;
      pipe_q        <= 2'd3;
      disc_q        <= 1'b1;
      catch_q       <= 1'b0;
      gate_e_q      <= 32'd0;
      gate_end_q    <= 32'd0;
      gate_fef_q    <= 1'b0;
      t2cnt_q       <= 8'd0;
      gate_pipe_q   <= 2'd3;
      gate_closed_q <= 1'b0;
      gate_diff_q   <= 33'sd0;
      frame_start   <= 1'b0;
      part_start    <= 1'b0;
      ev_p1_miss    <= 1'b0;
      ev_fef        <= 1'b0;
      fef_ok        <= 1'b0;
      chk_fail_q    <= 2'd2;
    end else if (ctl_restart) begin
      fs_q          <= F_IDLE;
      start_cnt_q   <= 3'd0;
      sym_q         <= 12'd0;
      pipe_q        <= 2'd3;
      disc_q        <= 1'b1;
      catch_q       <= 1'b0;
      t2cnt_q       <= 8'd0;
      gate_pipe_q   <= 2'd3;
      gate_closed_q <= 1'b0;
      frame_start   <= 1'b0;
      part_start    <= 1'b0;
      ev_p1_miss    <= 1'b0;
      ev_fef        <= 1'b0;
      fef_ok        <= 1'b0;
      chk_fail_q    <= 2'd2;
    end else begin
      fs_q        <= fs_d;
      // a partial frame loads no bank and declares no lock
      frame_start <= go_start && !al_part;
      // stat_frm holds the partial frame's number while this is high
      part_start  <= go_start && al_part;
      ev_p1_miss  <= miss;
      ev_fef      <= fef_cancel;

      // failed decodes in the frame, for the timing check
      if (go_start) chk_fail_q <= 2'd0;
      else if (dec_take && !dec_ok_q && (chk_fail_q != 2'd2)) chk_fail_q <= chk_fail_q + 1'b1;

      // FEF phase confirmed by a FEF P1 that a gate took, or by a T2 P1 in
      // the first gate after an acquisition FEF P1 that the configuration
      // placed
      if (fef_cancel && dec_take && (fs_q == F_GATE)) fef_ok <= 1'b1;
      if (gate_t2_start && dec_take && fef_cand_q) fef_ok <= 1'b1;

      // frame start sequence
      if (go_start) begin
        start_cnt_q <= 3'd0;
        start_f_q   <= go_f;
        frm_q       <= frm_q + 1'b1;
      end else if (fs_q == F_START) begin
        start_cnt_q <= start_cnt_q + 1'b1;
      end

      if (gate_t2_start) t2cnt_q <= (gate_fef_q || (t2cnt_q == 8'hFF)) ? 8'd1 : t2cnt_q + 1'b1;
      else if ((fs_q == F_START) && (start_cnt_q == 3'd2) && !lk_locked_q)
        t2cnt_q <= acq_fef_seen_q ? acq_t2cnt_q : 8'd1;

      // symbol count
      if ((fs_q == F_START) && (start_cnt_q == 3'd4)) begin
        sym_start_q <= start_f_q;
        sym_q       <= part_q ? al_pos : 12'd0;
        pipe_q      <= 2'd3;
      end else if (advance || skip) begin
        sym_start_q <= sym_start_q + {15'd0, ng_q};
        sym_q       <= sym_q + 1'b1;
        pipe_q      <= 2'd3;
      end else if (phase_take) begin
        sym_q <= sym_q + {10'd0, sp_phase_q};
      end else if (base_apply || chk_reanchor || base_moved || probe_release) begin
        pipe_q <= 2'd3;
      end else if (!pipe_ok) begin
        pipe_q <= pipe_q - 1'b1;
      end

      // discontinuity, cleared by the first accepted job that is not a probe
      if (skip || fef_cancel || park || (phase_take && (sp_phase_q != 2'd0)) || (go_start && al_part)
          || al_cut)
        disc_q <= 1'b1;
      else if (job_fire && !job_probe) disc_q <= 1'b0;

      // catch-up from the reference that a start from idle takes
      if (go_start) catch_q <= (fs_q == F_IDLE);
      else if (issue) catch_q <= 1'b0;

      // P1 gate
      if (enter_gate) begin
        gate_e_q   <= sym_start_q;
        gate_fef_q <= (lk_fefint_q != 8'd0) && (t2cnt_q >= lk_fefint_q);
      end else if (fef_cancel && (fs_q == F_GATE)) begin
        gate_e_q   <= (dec_take ? dec_sidx_q : gate_e_q) + {8'd0, lk_feflen_q};
        gate_fef_q <= 1'b0;
        t2cnt_q    <= 8'd0;
      end
      gate_end_q    <= gate_e_q + {19'd0, lk_gi_q} + P1_DECIDE;
      gate_diff_q   <= $signed({dec_sidx_q[31], dec_sidx_q}) - $signed({gate_e_q[31], gate_e_q});
      gate_closed_q <= ($signed(widx - gate_end_q) >= 0);
      // the gate compares run two cycles behind any change of their inputs
      if (enter_gate || fef_cancel || dec_take || dec_arrive) gate_pipe_q <= 2'd3;
      else if (gate_pipe_q != 2'd0) gate_pipe_q <= gate_pipe_q - 1'b1;
    end
  end

  // ==========================================================================
  // Frame parameters
  // ==========================================================================
  wire latch_now = (fs_q == F_START) && (start_cnt_q == 3'd2);
  wire derive_now = (fs_q == F_START) && (start_cnt_q == 3'd3);
  wire [CFG_LDATA_W-1:0] cfg_ldata = cfg_vec[CFG_LDATA_LSB+:CFG_LDATA_W];
  wire [16:0] n_samples = 17'd1 << lk_log2_q;
  wire [15:0] half_k = {2'd0, lk_ktot_q[14:1]} - {15'd0, ~lk_ktot_q[0]};
  wire [15:0] bin0_raw = 16'd0 - half_k - {9'd0, cprng};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_locked_q   <= 1'b0;
      lk_dvbt_q     <= 1'b0;
      lk_bank_q     <= 1'b0;
      lk_log2_q     <= 4'd10;
      lk_gi_q       <= 13'd0;
      lk_np2_q      <= 5'd0;
      lk_ldata_q    <= 12'd0;
      lk_fc_q       <= 1'b0;
      lk_fefint_q   <= 8'd0;
      lk_feflen_q   <= 24'd0;
      lk_ktot_q     <= 15'd0;
      nsym_q        <= 13'd0;
      ng_q          <= 17'd0;
      lead_q        <= 17'sd0;
      lead_end_q    <= 18'sd0;
      bin0_q        <= 16'd0;
      nout_q        <= 16'd0;
      k0_q          <= 16'd0;
      budget_prod_q <= 33'd0;
      budget_q      <= {BUDGET_W{1'b0}};
    end else begin
      if (ctl_restart) begin
        lk_locked_q <= 1'b0;
        lk_dvbt_q   <= 1'b0;
      end else if (latch_now) begin
        lk_dvbt_q   <= cfg_dvbt;
        lk_locked_q <= (cfg_ldata != {CFG_LDATA_W{1'b0}}) && (!cfg_dvbt || (al_aligned && !part_q));
        lk_bank_q   <= cfg_bank;
        lk_np2_q    <= cfg_vec[CFG_NP2_LSB+:CFG_NP2_W];
        lk_ldata_q  <= cfg_ldata;
        lk_fc_q     <= cfg_vec[CFG_FC_LSB];
        lk_fefint_q <= cfg_vec[CFG_FEFINT_LSB+:CFG_FEFINT_W];
        lk_feflen_q <= cfg_vec[CFG_FEFLEN_LSB+:CFG_FEFLEN_W];
        lk_ktot_q   <= cfg_vec[CFG_KTOT_LSB+:CFG_KTOT_W];
        if (cfg_ldata != {CFG_LDATA_W{1'b0}}) begin
          lk_log2_q <= cfg_vec[CFG_LOG2_LSB+:CFG_LOG2_W];
          lk_gi_q   <= cfg_vec[CFG_GI_LSB+:CFG_GI_W];
        end else begin
          lk_log2_q <= ref_log2_q;
          lk_gi_q   <= ref_gi_q;
        end
      end

      if (derive_now) begin
        nsym_q <= {8'd0, lk_np2_q} + {1'b0, lk_ldata_q};
        ng_q <= n_samples + {4'd0, lk_gi_q};
        lead_q <= $signed({4'd0, lk_gi_q}) - $signed({4'd0, wadv});
        lead_end_q <= $signed({5'd0, lk_gi_q}) - $signed({5'd0, wadv}) + $signed({1'b0, n_samples});
        bin0_q <= bin0_raw & (n_samples[15:0] - 16'd1);
        nout_q <= {1'b0, lk_ktot_q} + {8'd0, cprng, 1'b0};
        k0_q <= 16'd0 - {9'd0, cprng};
        budget_prod_q <= {16'd0, n_samples + {4'd0, lk_gi_q}} * {17'd0, cps};
      end
      if ((fs_q == F_START) && (start_cnt_q == 3'd4)) begin
        budget_q <= (budget_prod_q[32:8] > BUDGET_MAX) ? BUDGET_MAX[BUDGET_W-1:0]
                                                       : budget_prod_q[8+:BUDGET_W];
      end
    end
  end

  // ==========================================================================
  // FEF phase from an acquisition FEF P1
  // ==========================================================================
  // The first locked frame can take its FEF phase from the last FEF P1 of the
  // acquisition when it starts at the first T2 P1 after it and that P1 lies
  // CFG_FEFLEN after the FEF P1 within the guard. The gate of the frame then
  // confirms the frame length before gi_fef_ok rises.
  wire signed [32:0] gap_tol = $signed({20'd0, lk_gi_q});
  wire [31:0] start_p1 = start_f_q - P1_LEN;
  wire [31:0] fef_span = acq_t2_sidx_q - acq_fef_sidx_q;
  wire fef_match = was_acq_q && lk_locked_q && !lk_dvbt_q && (lk_fefint_q != 8'd0)
                   && acq_fef_seen_q && (acq_t2cnt_q == 8'd1) && (start_p1 == acq_t2_sidx_q)
                   && (fef_gap_q >= -gap_tol) && (fef_gap_q <= gap_tol);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      was_acq_q  <= 1'b0;
      fef_gap_q  <= 33'sd0;
      fef_cand_q <= 1'b0;
    end else if (ctl_restart) begin
      was_acq_q  <= 1'b0;
      fef_cand_q <= 1'b0;
    end else begin
      if (latch_now) was_acq_q <= !lk_locked_q;
      fef_gap_q <= $signed({fef_span[31], fef_span}) - $signed({9'd0, lk_feflen_q});
      if (go_start) fef_cand_q <= 1'b0;
      else if ((fs_q == F_START) && (start_cnt_q == 3'd4)) fef_cand_q <= fef_match;
    end
  end

  // ==========================================================================
  // P1 events, acquisition reference and FEF phase
  // ==========================================================================
  bol_gi_p1ev u_p1ev (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_restart  (ctl_restart),
      .cfg_dvbt     (cfg_dvbt),
      .locked       (lk_locked_q),
      .widx         (widx),
      .p1_det_valid (p1_det_valid),
      .p1_det_sidx  (p1_det_sidx),
      .p1_dec_valid (p1_dec_valid),
      .p1_dec_ok    (p1_dec_ok),
      .p1_dec_s2    (p1_dec_s2[3:1]),
      .p1_dec_fef   (p1_dec_fef),
      .p1_dec_sidx  (p1_dec_sidx),
      .found_valid  (found_valid),
      .found_len    (found_len),
      .found_log2   (found_log2),
      .found_sidx   (found_sidx),
      .trk_win_valid(base_apply),
      .trk_win_off  (base_apply_off),
      .off_clear    (chk_reanchor),
      .ctl_frq_load (ctl_frq_load),
      .wstart       (wstart_q),
      .issue        (issue),
      .dec_take     (dec_take),
      .dec_arrive   (dec_arrive),
      .dec_pend     (dec_pend_q),
      .dec_ok       (dec_ok_q),
      .dec_fef      (dec_fef_q),
      .dec_log2     (dec_log2_q),
      .dec_sidx     (dec_sidx_q),
      .det          (det_q),
      .det_sidx     (det_sidx_q),
      .ref_valid    (ref_valid_q),
      .ref_sidx     (ref_sidx_q),
      .ref_log2     (ref_log2_q),
      .ref_gi       (ref_gi_q),
      .off          (off_q),
      .acq_fef_seen (acq_fef_seen_q),
      .acq_t2cnt    (acq_t2cnt_q),
      .acq_fef_sidx (acq_fef_sidx_q),
      .acq_t2_sidx  (acq_t2_sidx_q),
      .early        (early_q)
  );

  // ==========================================================================
  // Acquisition P1 timing check
  // ==========================================================================
  bol_gi_p1chk u_p1chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_restart(ctl_restart),
      .start      (chk_go),
      .diff       ($signed(dec_sidx_q - sym_start_q)),
      .shift      (chk_fail_q == 2'd1),
      .period     (ng_q),
      .tol        (lk_gi_q),
      .busy       (chk_busy),
      .reanchor   (chk_reanchor),
      .slip       (p1_slip),
      .ok         (timing_ok)
  );

  // ==========================================================================
  // Guard-interval grid in T2 acquisition
  // ==========================================================================
  // The P1 timing lies anywhere between the paths of an echo, while the middle
  // guard-interval timing lies near their midpoint. The grid is linked to
  // the P1 detected last before it, and the frame of that P1 takes the link
  // as its base. The base rule then carries it across the later P1s.
  reg found_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) found_q <= 1'b0;
    else found_q <= found_valid && !ctl_restart;
  end

  wire [16:0] found_period = ({16'd0, 1'b1} << found_log2) + {4'd0, found_len};

  bol_gi_link u_link (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_restart(ctl_restart),
      .start      (found_q && found_p1_ok && !cfg_dvbt),
      .grid       (found_sidx + {{16{found_moff[15]}}, found_moff}),
      .p1_sidx    (found_p1),
      .period     (found_period),
      .busy       (link_busy),
      .valid      (link_valid),
      .sidx       (link_sidx),
      .base       (link_base)
  );

  // ==========================================================================
  // Window base across locked P1s
  // ==========================================================================
  // A locked frame starts at its own P1, and the base takes up the distance
  // of that P1 from the grid of the frame before, so the window stays where
  // the tracking unit placed it. A gate gives that distance directly, and the
  // first locked frame reduces it on the acquisition grid.
  wire link_hit = link_valid && !cfg_dvbt && (go_f == link_sidx + P1_LEN)
                  && ((fs_q == F_IDLE) || (fs_q == F_WAIT) || (fs_q == F_RUN));
  wire base_start = (dec_take && (((fs_q == F_RUN) && go_start)
                                  || ((fs_q == F_GATE) && (gate_t2_start || fef_cancel))))
                    || (go_start && link_hit);
  wire signed [31:0] base_diff = (fs_q == F_GATE) ? gate_diff_q[31:0] : $signed(
      dec_sidx_q - sym_start_q
  );

  bol_gi_base u_base (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_restart(ctl_restart),
      .clear      (chk_reanchor),
      .clear_frame(frm_q + {7'd0, (fs_q == F_IDLE) || (fs_q == F_WAIT)}),
      .abort      (go_start || fef_cancel || park || (fs_q == F_IDLE)),
      .start      (base_start),
      .diff       (base_diff),
      .link       (link_hit),
      .acq        (fs_q == F_RUN),
      .link_base  (link_base),
      .period     (ng_q),
      .tol        (lk_gi_q),
      .take       ((fs_q == F_RUN) || (fs_q == F_GATE)),
      .locked     (lk_locked_q),
      .off        (off_q),
      .frame      (frm_q),
      .req_valid  (trk_win_valid),
      .req_off    (trk_win_off),
      .req_frame  (trk_win_frame),
      .apply      (base_apply),
      .apply_off  (base_apply_off),
      .busy       (base_busy),
      .moved      (base_moved),
      .base       (base_q)
  );

  // ==========================================================================
  // Window probe
  // ==========================================================================
  // The first window requested in a probed T2 frame, when it is a P2
  // symbol, goes out as a probe for its impulse response and is requested
  // again once the tracking unit has placed the window from it. The wait
  // also ends where the window start nears the reach of the overrun check,
  // so that the real job can still be loaded.
  wire        [31:0] probe_wstart = job_tag[JT_WSTART_LSB+:SIDX_W];
  wire signed [31:0] probe_age = $signed(widx - probe_wstart);
  wire probe_now = probe_arm_q && (probe_first_q || !lk_locked_q) && !lk_dvbt_q
                   && (sym_q < {7'd0, lk_np2_q});
  wire probe_done = trk_probe_done && (trk_win_frame == job_tag[JT_FRM_LSB+:FRM_W]);
  assign probe_release = probe_wait_q && (probe_done || probe_late_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_arm_q   <= 1'b0;
      probe_first_q <= 1'b0;
      probe_wait_q  <= 1'b0;
      probe_late_q  <= 1'b0;
      defer_q       <= 1'b0;
      defer_sidx_q  <= 32'd0;
    end else if (ctl_restart) begin
      probe_arm_q   <= 1'b0;
      probe_first_q <= 1'b0;
      probe_wait_q  <= 1'b0;
      probe_late_q  <= 1'b0;
      defer_q       <= 1'b0;
    end else begin
      // a frame that a gate starts is never probed, and the first frame from
      // the idle state is probed whatever its bank
      if (go_start) begin
        probe_arm_q   <= (fs_q != F_GATE);
        probe_first_q <= (fs_q == F_IDLE);
      end else if (issue) begin
        probe_arm_q <= 1'b0;
      end

      // only the idle state ends a wait early, since decodes are deferred
      if ((fs_d != F_RUN) || probe_release) probe_wait_q <= 1'b0;
      else if (job_fire && job_probe) probe_wait_q <= 1'b1;

      probe_late_q <= (probe_age > CATCH_REACH);

      // the first deferred P1 bounds the windows still requested
      if (dec_take || (fs_q == F_IDLE)) begin
        defer_q <= 1'b0;
      end else if (probe_wait_q && dec_pend_q && dec_ok_q && !lk_locked_q && !defer_q) begin
        defer_q      <= 1'b1;
        defer_sidx_q <= dec_sidx_q;
      end
    end
  end

  // ==========================================================================
  // Job
  // ==========================================================================
  wire [2:0] stype = probe_now ? STYPE_PROBE
                   : lk_dvbt_q ? STYPE_TDATA
                   : (sym_q < {7'd0, lk_np2_q}) ? STYPE_P2
                   : (lk_locked_q && lk_fc_q && ({1'b0, sym_q} == nsym_q - 1'b1)) ? STYPE_FC
                   : STYPE_DATA;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
      job_tag   <= {TAG_W{1'b0}};
    end else if (ctl_restart) begin
      job_valid <= 1'b0;
    end else if (issue) begin
      job_valid                        <= 1'b1;
      job_tag[JT_CH_LSB+:CH_W]         <= ch_id;
      job_tag[JT_KIND_LSB+:KIND_W]     <= KIND_DATA;
      job_tag[JT_LOG2_LSB+:4]          <= lk_log2_q;
      job_tag[JT_FRM_LSB+:FRM_W]       <= frm_q;
      job_tag[JT_SYM_LSB+:SYM_W]       <= sym_q;
      job_tag[JT_STYPE_LSB+:STYPE_W]   <= stype;
      job_tag[JT_BANK_LSB]             <= lk_bank_q;
      job_tag[JT_WSTART_LSB+:SIDX_W]   <= wstart_q;
      job_tag[JT_WOFF_LSB+:WOFF_W]     <= woff_q;
      job_tag[JT_GI_LSB+:GI_LEN_W]     <= lk_gi_q;
      job_tag[JT_DISC_LSB]             <= disc_q && !probe_now;
      job_tag[JT_FRAC_LSB+:PH_W]       <= {PH_W{1'b0}};
      job_tag[JT_BUDGET_LSB+:BUDGET_W] <= probe_now ? {2'b00, budget_q[BUDGET_W-1:2]} : budget_q;
      job_tag[JT_GEN_LSB+:GEN_W]       <= ctl_gen;
      job_tag[JT_BIN0_LSB+:16]         <= bin0_q;
      job_tag[JT_NOUT_LSB+:16]         <= nout_q;
      job_tag[JT_K0_LSB+:K_W]          <= k0_q;
      job_tag[JT_NOPHASE_LSB]          <= lk_dvbt_q && !sp_ok;
    end else if (job_fire) begin
      job_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  assign stat_frm    = frm_q;
  assign stat_sym    = sym_q;
  // the window's place against the frame's own P1 timing, not the offset
  assign stat_off    = stat_place_q;
  assign stat_state  = fs_q;
  assign stat_locked = lk_locked_q;
  assign stat_align  = {sp_phase_q, al_refused, al_aligned};

  // ==========================================================================
  // DVB-T pilot phase and frame alignment
  // ==========================================================================
  bol_gi_align u_align (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_vec    (ctl_vec),
      .ctl_restart(ctl_restart),
      .cfg_dvbt   (cfg_dvbt),
      .cfg_ldata  (cfg_ldata),
      .quiet      ((fs_q == F_RUN) && !job_valid),
      .step       (advance || skip),
      .frame_go   (go_start),
      .frm        (frm_q),
      .sym        (sym_q),
      .renum      (phase_take && (sp_phase_q != 2'd0)),
      .renum_sym  (sym_q + {10'd0, sp_phase_q}),
      .busy       (al_busy),
      .aligned    (al_aligned),
      .at_zero    (al_zero),
      .part       (al_part),
      .cut        (al_cut),
      .pos_q      (al_pos),
      .refused    (al_refused),
      .sp_valid   (sp_valid),
      .sp_phase   (sp_phase),
      .phase_take (phase_take),
      .sp_pend    (sp_pend_q),
      .sp_held    (sp_phase_q),
      .sp_ok      (sp_ok),
      .here       (here_q),
      .part_go    (part_q)
  );

endmodule
