// ============================================================================
// bol_ctl.v : channel acquisition and lock state machine
// ============================================================================
`include "bol_ports.vh"

module bol_ctl #(
    parameter RESTART_CYC = 64,
    parameter AGC_CYC     = 65536,
    parameter TRACK_CYC   = 65536
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire        [`BOL_CTL_W-1:0] ctl_vec,
    input  wire        [`BOL_CFG_W-1:0] cfg_vec,
    input  wire                    csr_restart,
    input  wire                    csr_cfg_loaded,
    input  wire                    csr_drained,
    input  wire                    adc_sig_present,
    input  wire                    adc_ev_ovf,
    input  wire                    smp_take,
    input  wire                    p1_det_valid,
    input  wire                    p1_dec_valid,
    input  wire                    p1_dec_ok,
    input  wire        [      2:0] p1_dec_s1,
    input  wire        [      3:0] p1_dec_s2,
    input  wire                    p1_dec_fef,
    input  wire signed [      7:0] p1_dec_int,
    input  wire signed [     15:0] p1_dec_frac,
    input  wire                    gi_found_valid,
    input  wire                    gi_frame_start,
    input  wire                    gi_ev_p1_miss,
    input  wire                    gi_ev_fef,
    input  wire                    gi_fef_ok,
    input  wire                    gi_p1_slip,
    input  wire                    gi_sp_ok,
    input  wire                    trk_cp_valid,
    input  wire                    trk_cp_ok,
    input  wire                    trk_collapse,
    input  wire                    trk_col_valid,
    input  wire                    fft_drop,
    input  wire                    fft_late,
    input  wire                    cell_discont,
    input  wire                    cell_part_drop,
    output reg                     ctl_restart,
    output reg         [      1:0] ctl_gen,
    output reg                     ctl_agc_fast,
    output reg                     ctl_fe_freeze,
    output reg                     ctl_p1_en,
    output reg                     ctl_gi_en,
    output reg                     ctl_win_en,
    output reg                     ctl_cp_en,
    output reg                     ctl_trk_en,
    output reg                     ctl_trk_freeze,
    output reg                     ctl_out_en,
    output reg                     ctl_acq,
    output reg                     ctl_cfg_wait,
    output reg         [     47:0] ctl_frq_off,
    output reg                     ctl_frq_load,
    output reg         [     15:0] ctl_ev,
    output wire        [     63:0] ctl_stat
);

  // the shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  `include "bol_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // States
  // ==========================================================================
  localparam ST_W = 4;
  localparam [ST_W-1:0] S_IDLE = 4'd0;
  localparam [ST_W-1:0] S_RESTART = 4'd1;
  localparam [ST_W-1:0] S_AGC = 4'd2;
  localparam [ST_W-1:0] S_P1_SEARCH = 4'd3;
  localparam [ST_W-1:0] S_P1_OFFSET = 4'd4;
  localparam [ST_W-1:0] S_WAIT_CFG = 4'd5;
  localparam [ST_W-1:0] S_GI = 4'd6;
  localparam [ST_W-1:0] S_WINDOWS = 4'd7;
  localparam [ST_W-1:0] S_TRACK = 4'd8;
  localparam [ST_W-1:0] S_WAIT_L1 = 4'd9;
  localparam [ST_W-1:0] S_LOCK = 4'd10;

  localparam SETTLE_W = 20;
  localparam TOUT_PRE_W = 16;
  localparam TOUT_W = 16;
  localparam MUL_STEPS = 3;

  // Symbols with valid CP products that a collapse must outlast in T2 TRACK
  // or WAIT_L1 after a decoded T2 P1 before it is a loss. It is counted in
  // symbols because at 16K and 32K the first symbol that can clear the
  // collapse ends more than 40,000 samples after the decode.
  localparam COL_HOLD_SYM = 4;
  localparam COL_HOLD_W = 3;

  // Samples after which any collapse in T2 TRACK or WAIT_L1 is a loss, above
  // the longest FEF part of 2^22 - 1 samples
  localparam COL_LONG_W = 23;

  // Failed CP sweeps in WINDOWS before the channel restarts
  localparam CP_FAIL_LIMIT = 8;
  localparam CP_FAIL_W = 4;

  // Samples in WINDOWS or WAIT_CFG before the channel restarts, one count for
  // both states. WINDOWS counts in T2 from the last CP result and in DVB-T
  // from the entry. That bound lies above one T2 frame and the longest FEF
  // part, the widest gap between two acquisition P2 symbols. In WAIT_CFG a
  // load that lands before P1_OFFSET is dropped, and with the lock timeout
  // off nothing else would end the wait. That bound lies far above the drain
  // that opens the table window and the table writes of a 32K acquisition.
  localparam WAIT_W = 23;

  // frame starts refused for the FEF phase, up to 2 x 255 + 3
  localparam PHASE_W = 10;

  // ==========================================================================
  // Control fields
  // ==========================================================================
  wire run = ctl_vec[CTL_RUN_LSB];
  wire [47:0] p1_spacing = ctl_vec[CTL_P1SP_LSB+:48];
  wire [TOUT_W-1:0] tout_p1 = ctl_vec[CTL_TOUT_P1_LSB+:TOUT_W];
  wire [TOUT_W-1:0] tout_lock = ctl_vec[CTL_TOUT_LOCK_LSB+:TOUT_W];
  wire [7:0] loss_misses = ctl_vec[CTL_LOSS_LSB+:8];
  wire dvbt = cfg_vec[CFG_DVBT_LSB];
  wire fef_on = (cfg_vec[CFG_FEFINT_LSB+:CFG_FEFINT_W] != {CFG_FEFINT_W{1'b0}});
  wire [CFG_LDATA_W-1:0] ldata = cfg_vec[CFG_LDATA_LSB+:CFG_LDATA_W];

  // fields of other units and the detection pulse, which moves no state
  wire unused_inputs = &{1'b0, ctl_vec, cfg_vec, p1_det_valid, p1_dec_s2[0]};

  // ==========================================================================
  // State register and timers
  // ==========================================================================
  reg [ST_W-1:0] state_q;
  reg [SETTLE_W-1:0] settle_q;
  reg [TOUT_PRE_W-1:0] pre_q;
  reg [TOUT_W-1:0] tout_p1_q;
  reg [TOUT_W-1:0] tout_lock_q;
  reg lock_timing_q;
  reg [7:0] miss_q;
  reg sig_q;
  reg loaded_q;
  reg [1:0] start_q;
  reg [2:0] lock_s1_q;
  reg [2:0] lock_s2_q;
  reg fef_q;
  reg [PHASE_W-1:0] phase_wait_q;
  reg [CP_FAIL_W-1:0] cp_fail_q;
  reg [WAIT_W:0] wait_q;
  reg col_arm_q;
  reg [COL_LONG_W:0] col_long_q;
  reg [7:0] restarts_q;
  reg [7:0] part_drop_q;
  reg signed [7:0] last_int_q;
  reg signed [15:0] last_frac_q;
  reg [COL_HOLD_W-1:0] col_hold_q;
  reg gen_used_q;

  // offset multiply
  reg signed [23:0] mul_a_q;
  reg [1:0] mul_step_q;
  reg mul_busy_q;
  reg signed [71:0] mul_acc_q;
  reg signed [40:0] mul_part_q;
  reg [1:0] mul_shift_q;
  reg mul_part_v_q;

  wire pre_wrap = (pre_q == {TOUT_PRE_W{1'b1}});
  wire settled = (settle_q == {SETTLE_W{1'b0}});
  wire p1_good = p1_dec_valid && p1_dec_ok;
  wire running = (state_q != S_IDLE) && (state_q != S_RESTART);
  wire sig_fall = sig_q && !adc_sig_present;

  // lock timeout counts from the end of the P1 search (T2) or AGC (DVB-T)
  wire tout_p1_hit = (state_q == S_P1_SEARCH) && pre_wrap && (tout_p1 != {TOUT_W{1'b0}})
                     && (tout_p1_q >= tout_p1 - 1'b1);
  wire tout_lock_hit = lock_timing_q && pre_wrap && (tout_lock != {TOUT_W{1'b0}})
                       && (tout_lock_q >= tout_lock - 1'b1);

  // P1 of another mode once the search has ended
  // T2_SISO and T2_MISO differ in S1 bit 0 only. A switch between them
  // arrives with the configuration bank, so it is no reason to restart.
  wire s1_t2_pair = (p1_dec_s1[2:1] == 2'b00) && (lock_s1_q[2:1] == 2'b00);
  wire s1_same = (p1_dec_s1 == lock_s1_q) || s1_t2_pair;
  wire p1_after = (state_q >= S_P1_OFFSET) && (state_q <= S_LOCK);
  wire p1_other = p1_after && !dvbt && p1_good && !p1_dec_fef
                  && (!s1_same || (p1_dec_s2[3:1] != lock_s2_q));

  wire miss_loss = (state_q == S_LOCK) && !dvbt && gi_ev_p1_miss && (loss_misses != 8'd0)
                   && (miss_q + 1'b1 >= {1'b0, loss_misses});

  // During T2 acquisition the windows run on across a FEF part until its P1
  // is decoded, or to the next T2 P1 when it is missed, so the tracking unit
  // can see a collapse there. It counts as a loss only once it outlasts a
  // decoded T2 P1 by the hold-off, or any FEF part of the standard.
  wire acq_track = (state_q == S_TRACK) || (state_q == S_WAIT_L1);
  wire col_hold_done = (col_hold_q == COL_HOLD_SYM[COL_HOLD_W-1:0]);
  wire col_long_done = col_long_q[COL_LONG_W];
  wire collapse_loss = trk_collapse && ((state_q == S_LOCK)
                       || (acq_track && (dvbt || col_hold_done || col_long_done)));

  // no windows until the next T2 P1: a FEF part, or a gate that kept its
  // windows for want of the FEF phase
  wire win_pause = gi_ev_fef || (gi_ev_p1_miss && !gi_frame_start);

  // CP check without a margin on every sweep, as near half a carrier
  wire cp_fail = (state_q == S_WINDOWS) && trk_cp_valid && !trk_cp_ok;
  wire cp_loss = cp_fail && (cp_fail_q == CP_FAIL_LIMIT[CP_FAIL_W-1:0] - 1'b1);

  // good CP result, in DVB-T with the pilot phase known
  wire cp_enter = trk_cp_valid && trk_cp_ok && (!dvbt || gi_sp_ok);

  wire wait_done = wait_q[WAIT_W];

  // windows that end no sweep, as when no T2 P1 follows a FEF P1, or in
  // DVB-T a pilot phase that is never confirmed, a good result in the last
  // cycle winning
  wire cp_wait_loss = (state_q == S_WINDOWS) && wait_done && !cp_enter;

  // WAIT_CFG with no load, a load in the last cycle winning
  wire cfg_wait_loss = (state_q == S_WAIT_CFG) && wait_done && !loaded_q;

  // a frame start that finds the frame configuration but no FEF phase
  wire l1_start = (state_q == S_WAIT_L1) && start_q[1] && (ldata != {CFG_LDATA_W{1'b0}});
  wire phase_refuse = l1_start && !dvbt && fef_on && !gi_fef_ok;
  wire [PHASE_W-1:0] phase_limit = {1'b0, cfg_vec[CFG_FEFINT_LSB+:8], 1'b0} + 10'd3;
  wire phase_loss = phase_refuse && (phase_wait_q + 1'b1 >= phase_limit);

  // acquisition windows placed from a P1 that the next P1 contradicts
  wire slip_loss = gi_p1_slip && !dvbt
                   && ((state_q == S_WINDOWS) || (state_q == S_TRACK) || (state_q == S_WAIT_L1));

  wire lock_loss = miss_loss || collapse_loss || p1_other || tout_lock_hit || cp_loss
                   || cp_wait_loss || cfg_wait_loss || phase_loss || slip_loss;
  wire do_restart = run && (csr_restart || (running && (sig_fall || lock_loss)));

  // ==========================================================================
  // Next state
  // ==========================================================================
  reg [ST_W-1:0] state_d;

  always @(*) begin
    state_d = state_q;
    case (state_q)
      S_IDLE: state_d = S_IDLE;
      S_RESTART: if (settled && adc_sig_present && csr_drained) state_d = S_AGC;
      S_AGC: if (settled) state_d = dvbt ? S_GI : S_P1_SEARCH;
      S_P1_SEARCH: if (p1_good && !p1_dec_fef) state_d = S_P1_OFFSET;
      S_P1_OFFSET: if (!mul_busy_q) state_d = S_WAIT_CFG;
      S_WAIT_CFG: if (loaded_q) state_d = dvbt ? S_WINDOWS : S_GI;
      S_GI: if (gi_found_valid) state_d = dvbt ? S_WAIT_CFG : S_WINDOWS;
      S_WINDOWS: if (cp_enter) state_d = S_TRACK;
      S_TRACK: if (settled) state_d = S_WAIT_L1;
      S_WAIT_L1:
      if (l1_start && (dvbt || !fef_on || gi_fef_ok))
        state_d = S_LOCK;
      S_LOCK: state_d = S_LOCK;
      default: state_d = S_IDLE;
    endcase
    if (!run) state_d = S_IDLE;
    else if (do_restart || (state_q == S_IDLE)) state_d = S_RESTART;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // ==========================================================================
  // Settle timer
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= {SETTLE_W{1'b0}};
    end else if (state_d != state_q) begin
      case (state_d)
        S_RESTART: settle_q <= RESTART_CYC[SETTLE_W-1:0];
        S_AGC:     settle_q <= AGC_CYC[SETTLE_W-1:0];
        S_TRACK:   settle_q <= TRACK_CYC[SETTLE_W-1:0];
        default:   settle_q <= {SETTLE_W{1'b0}};
      endcase
    end else if (!settled) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  // ==========================================================================
  // Timeouts
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_q         <= {TOUT_PRE_W{1'b0}};
      tout_p1_q     <= {TOUT_W{1'b0}};
      tout_lock_q   <= {TOUT_W{1'b0}};
      lock_timing_q <= 1'b0;
    end else begin
      if ((state_d == S_RESTART) || (state_d == S_IDLE)) pre_q <= {TOUT_PRE_W{1'b0}};
      else pre_q <= pre_q + 1'b1;

      if ((state_q != S_P1_SEARCH) || tout_p1_hit) tout_p1_q <= {TOUT_W{1'b0}};
      else if (pre_wrap && (tout_p1_q != {TOUT_W{1'b1}})) tout_p1_q <= tout_p1_q + 1'b1;

      // the wait for the FEF phase has its own bound, so each frame start
      // refused for it starts the lock timeout again
      if (!lock_timing_q || phase_refuse) tout_lock_q <= {TOUT_W{1'b0}};
      else if (pre_wrap && (tout_lock_q != {TOUT_W{1'b1}})) tout_lock_q <= tout_lock_q + 1'b1;

      if ((state_d == S_LOCK) || (state_d == S_RESTART) || (state_d == S_IDLE))
        lock_timing_q <= 1'b0;
      else if (((state_q == S_P1_SEARCH) && (state_d == S_P1_OFFSET))
               || ((state_q == S_AGC) && (state_d == S_GI)))
        lock_timing_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Offset from the P1 decode
  // ==========================================================================
  // total = int + frac / 2^15 in P1 spacings, multiplied by the 48-bit
  // spacing word one 16-bit slice per cycle; the slice product and its
  // accumulation sit in separate stages
  wire        [63:0] spacing_ext = {16'd0, p1_spacing};
  wire signed [16:0] mul_slice = {1'b0, spacing_ext[16*mul_step_q+:16]};
  wire signed [40:0] mul_part = mul_a_q * mul_slice;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_a_q      <= 24'sd0;
      mul_step_q   <= 2'd0;
      mul_busy_q   <= 1'b0;
      mul_part_q   <= 41'sd0;
      mul_shift_q  <= 2'd0;
      mul_part_v_q <= 1'b0;
      mul_acc_q    <= 72'sd0;
      ctl_frq_off  <= 48'd0;
      ctl_frq_load <= 1'b0;
    end else begin
      mul_part_v_q <= 1'b0;
      ctl_frq_load <= 1'b0;
      if (state_d == S_RESTART) begin
        mul_busy_q  <= 1'b0;
        ctl_frq_off <= 48'd0;
      end else if ((state_q == S_P1_SEARCH) && (state_d == S_P1_OFFSET)) begin
        mul_a_q <= ({{1{p1_dec_int[7]}}, p1_dec_int, 15'd0}) + {{8{p1_dec_frac[15]}}, p1_dec_frac};
        mul_step_q <= 2'd0;
        mul_busy_q <= 1'b1;
        mul_acc_q <= 72'sd0;
      end else if (mul_busy_q) begin
        mul_part_q   <= mul_part;
        mul_shift_q  <= mul_step_q;
        mul_part_v_q <= 1'b1;
        mul_step_q   <= mul_step_q + 1'b1;
        if (mul_step_q == MUL_STEPS) mul_busy_q <= 1'b0;
      end else if (state_q == S_P1_OFFSET) begin
        ctl_frq_off  <= mul_acc_q[62:15];
        ctl_frq_load <= 1'b1;
      end
      if (mul_part_v_q && (mul_shift_q != MUL_STEPS))
        mul_acc_q <= mul_acc_q + ($signed(
            {{31{mul_part_q[40]}}, mul_part_q}
        ) <<< (16 * mul_shift_q));
    end
  end

  // ==========================================================================
  // Lock bookkeeping
  // ==========================================================================
  // One bound count serves WAIT_CFG and WINDOWS, which exclude each other. It
  // starts at every state change, and in T2 WINDOWS at every CP result.
  wire wait_run = ((state_d == S_WINDOWS) && !(trk_cp_valid && !dvbt))
                  || ((state_q == S_WAIT_CFG) && (state_d == S_WAIT_CFG));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_q       <= 8'd0;
      sig_q        <= 1'b0;
      loaded_q     <= 1'b0;
      start_q      <= 2'd0;
      lock_s1_q    <= 3'd0;
      lock_s2_q    <= 3'd0;
      fef_q        <= 1'b0;
      phase_wait_q <= {PHASE_W{1'b0}};
      cp_fail_q    <= {CP_FAIL_W{1'b0}};
      wait_q       <= {(WAIT_W + 1) {1'b0}};
      restarts_q   <= 8'd0;
      part_drop_q  <= 8'd0;
      last_int_q   <= 8'sd0;
      last_frac_q  <= 16'sd0;
    end else begin
      sig_q <= adc_sig_present;
      // A load that comes while the offset is still being set up is kept. One
      // that comes during the search is dropped, as the table window allows.
      loaded_q <= (csr_cfg_loaded && (state_q != S_P1_SEARCH))
                  || (loaded_q && (state_q == S_P1_OFFSET));

      // a bank loaded at a frame start reaches cfg_vec two cycles later
      start_q <= {start_q[0], gi_frame_start};

      if ((state_q != S_LOCK) || (p1_good && !p1_dec_fef)) miss_q <= 8'd0;
      else if (gi_ev_p1_miss && (miss_q != 8'hFF)) miss_q <= miss_q + 1'b1;

      if ((state_q == S_P1_SEARCH) && (state_d == S_P1_OFFSET)) begin
        lock_s1_q   <= p1_dec_s1;
        lock_s2_q   <= p1_dec_s2[3:1];
        last_int_q  <= p1_dec_int;
        last_frac_q <= p1_dec_frac;
      end

      if ((state_d == S_RESTART) || (state_d == S_IDLE)) fef_q <= 1'b0;
      else if (win_pause) fef_q <= 1'b1;
      else if ((p1_good && !p1_dec_fef) || gi_frame_start) fef_q <= 1'b0;

      if (state_q != S_WAIT_L1) phase_wait_q <= {PHASE_W{1'b0}};
      else if (phase_refuse) phase_wait_q <= phase_wait_q + 1'b1;

      if ((state_d != S_WINDOWS) || (trk_cp_valid && trk_cp_ok)) cp_fail_q <= {CP_FAIL_W{1'b0}};
      else if (cp_fail) cp_fail_q <= cp_fail_q + 1'b1;

      // the sample of the cycle that enters WINDOWS is its first
      if (!wait_run) wait_q <= {(WAIT_W + 1) {1'b0}};
      else if (state_d != state_q) wait_q <= {{WAIT_W{1'b0}}, smp_take};
      else if (!wait_done && smp_take) wait_q <= wait_q + 1'b1;

      if ((state_d == S_RESTART) && (state_q != S_RESTART)) restarts_q <= restarts_q + 1'b1;
      if (cell_part_drop && (part_drop_q != 8'hFF)) part_drop_q <= part_drop_q + 1'b1;
    end
  end

  // ==========================================================================
  // Collapse hold-off in acquisition
  // ==========================================================================
  // The hold-off starts at a decoded T2 P1, from which the windows restart,
  // and waits for the next one whenever the windows stop.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_arm_q  <= 1'b0;
      col_hold_q <= {COL_HOLD_W{1'b0}};
      col_long_q <= {(COL_LONG_W + 1) {1'b0}};
    end else begin
      if (!acq_track || !trk_collapse || win_pause || (p1_good && p1_dec_fef)) begin
        col_arm_q  <= 1'b0;
        col_hold_q <= {COL_HOLD_W{1'b0}};
      end else if (p1_good && !col_arm_q) begin
        col_arm_q <= 1'b1;
      end else if (col_arm_q && !col_hold_done && trk_col_valid) begin
        col_hold_q <= col_hold_q + 1'b1;
      end

      if (!acq_track || !trk_collapse) col_long_q <= {(COL_LONG_W + 1) {1'b0}};
      else if (!col_long_done && smp_take) col_long_q <= col_long_q + 1'b1;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  wire after_p1 = (state_q == S_P1_OFFSET) || (state_q == S_WAIT_CFG) || (state_q == S_GI)
                  || (state_q == S_WINDOWS) || (state_q == S_TRACK) || (state_q == S_WAIT_L1)
                  || (state_q == S_LOCK);
  wire win_state = (state_q == S_WINDOWS) || (state_q == S_TRACK) || (state_q == S_WAIT_L1)
                   || (state_q == S_LOCK);

  // DVB-T keeps loading at once in WAIT_L1, because that load sets its frame
  // alignment. A T2 frame configuration waits for a frame start.
  wire acq_state = (state_q != S_IDLE) && (state_q != S_LOCK) && ((state_q != S_WAIT_L1) || dvbt);

  // ==========================================================================
  // Generation
  // ==========================================================================
  // A generation is used once RESTART has been left, because only then can
  // it make symbols. RESTART is left only with the channel drained, so an
  // unused generation and the one before it are all that a channel can hold,
  // and the two-bit generation never wraps onto a live one.
  wire restart_entry = (state_d == S_RESTART) && (state_q != S_RESTART);

  // reset counts generation 0 as used, so the first restart steps to 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gen_used_q <= 1'b1;
    else if (restart_entry) gen_used_q <= 1'b0;
    else if ((state_q == S_RESTART) && (state_d == S_AGC)) gen_used_q <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_restart    <= 1'b0;
      ctl_gen        <= 2'd0;
      ctl_agc_fast   <= 1'b0;
      ctl_fe_freeze  <= 1'b0;
      ctl_p1_en      <= 1'b0;
      ctl_gi_en      <= 1'b0;
      ctl_win_en     <= 1'b0;
      ctl_cp_en      <= 1'b0;
      ctl_trk_en     <= 1'b0;
      ctl_trk_freeze <= 1'b0;
      ctl_out_en     <= 1'b0;
      ctl_acq        <= 1'b0;
      ctl_cfg_wait   <= 1'b0;
    end else begin
      ctl_restart <= restart_entry;
      if (restart_entry && gen_used_q) ctl_gen <= ctl_gen + 1'b1;
      ctl_agc_fast   <= (state_q == S_RESTART) || (state_q == S_AGC);
      ctl_fe_freeze  <= (state_q == S_LOCK) && fef_q;
      ctl_p1_en      <= !dvbt && ((state_q == S_P1_SEARCH) || after_p1);
      ctl_gi_en      <= (state_q == S_GI);
      ctl_win_en     <= win_state;
      // The integer correction is made once, before the loops close. Later
      // windows can straddle a P1 during acquisition and would steer it
      // wrong, and loss of the CP correlation is caught by the collapse
      // detector instead.
      ctl_cp_en      <= (state_q == S_WINDOWS);
      ctl_trk_en     <= (state_q == S_TRACK) || (state_q == S_WAIT_L1) || (state_q == S_LOCK);
      ctl_trk_freeze <= fef_q && after_p1;
      ctl_out_en     <= (state_q == S_LOCK);
      ctl_acq        <= acq_state;
      ctl_cfg_wait   <= (state_q == S_P1_OFFSET) || (state_q == S_WAIT_CFG);
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  wire [EV_W-1:0] ev_d;

  // A FEF P1 decoded in the search raises no event. Firmware that commits
  // on the event then commits only after S1 and S2 are latched, and its load
  // lands in P1_OFFSET or later, where it is kept.
  wire search_fef = (state_q == S_P1_SEARCH) && p1_dec_fef;

  assign ev_d[EV_P1_FOUND] = running && (state_q != S_AGC) && p1_good && !search_fef;
  assign ev_d[EV_P1_MISS]  = gi_ev_p1_miss && (state_q == S_LOCK);
  assign ev_d[EV_GI_FOUND] = (state_q == S_GI) && gi_found_valid;
  assign ev_d[EV_LOCK]     = (state_q == S_WAIT_L1) && (state_d == S_LOCK);
  assign ev_d[EV_LOSS]     = run && running && lock_loss;
  assign ev_d[EV_TIMEOUT]  = run && (tout_p1_hit || tout_lock_hit);
  assign ev_d[EV_FEF]      = gi_ev_fef && after_p1;
  assign ev_d[EV_OVERRUN]  = fft_drop;
  assign ev_d[EV_DEADLINE] = fft_late;
  assign ev_d[EV_DISCONT]  = cell_discont;
  assign ev_d[EV_FIFO_OVF] = adc_ev_ovf;
  assign ev_d[EV_P1_BAD]   = running && (state_q != S_AGC) && p1_dec_valid && !p1_dec_ok;
  assign ev_d[EV_CFG_LOAD] = csr_cfg_loaded;
  assign ev_d[EV_CP_FOUND] = (state_q == S_WINDOWS) && trk_cp_valid && trk_cp_ok;
  assign ev_d[EV_L1_READY] = (state_q == S_TRACK) && (state_d == S_WAIT_L1);
  assign ev_d[EV_SIG_LOSS] = running && sig_fall;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_ev <= {EV_W{1'b0}};
    else ctl_ev <= ev_d;
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  assign ctl_stat = {
    part_drop_q,
    last_frac_q,
    last_int_q,
    restarts_q,
    miss_q,
    ctl_gen,
    lock_s2_q,
    lock_s1_q,
    1'b0,
    dvbt,
    fef_q,
    (state_q == S_LOCK),
    state_q
  };

endmodule
