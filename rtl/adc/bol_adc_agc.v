// ============================================================================
// bol_adc_agc.v : tuner gain loop on block power
// ============================================================================
module bol_adc_agc (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               restart,
    input  wire               freeze,
    input  wire               fast,
    input  wire        [15:0] target,
    input  wire        [ 3:0] fast_shift,
    input  wire        [ 3:0] slow_shift,
    input  wire               in_valid,
    input  wire signed [15:0] in_i,
    input  wire signed [15:0] in_q,
    output wire        [ 9:0] gain_word,
    output wire               burst
);

  // Signed operands are extended to the width of the result on purpose.
  /* verilator lint_off WIDTHEXPAND */

  localparam FAST_BLK_LOG2 = 8;
  localparam SLOW_BLK_LOG2 = 16;
  localparam POW_W = 32;
  localparam SUM_W = POW_W + SLOW_BLK_LOG2;
  localparam LOG_FRAC = 8;
  localparam LOG_W = 6 + LOG_FRAC;
  localparam GAIN_FRAC = 8;
  localparam GAIN_ACC_W = 20;
  localparam [GAIN_ACC_W-1:0] GAIN_NOM = 20'd512 << GAIN_FRAC;
  localparam [GAIN_ACC_W-1:0] GAIN_MAX = (20'd1024 << GAIN_FRAC) - 20'd1;
  localparam DEAD_WORDS = 2;
  localparam signed [GAIN_ACC_W+1:0] DEAD_BAND = DEAD_WORDS << GAIN_FRAC;
  localparam LARGE_WORDS = 96;
  localparam signed [GAIN_ACC_W+1:0] LARGE_BAND = LARGE_WORDS << GAIN_FRAC;
  localparam BURST_BLOCKS = 32;
  localparam BURST_W = 6;
  localparam WEAK_LIMIT = 64;
  localparam WEAK_W = 7;

  // ==========================================================================
  // Block power
  // ==========================================================================
  reg                             pow_valid;
  reg         [        POW_W-1:0] pow_q;
  reg         [        SUM_W-1:0] sum_q;
  reg         [SLOW_BLK_LOG2-1:0] blk_cnt_q;
  reg                             blk_fast_q;
  reg                             blk_done;
  reg                             done_fast;
  reg         [        SUM_W-1:0] blk_sum;

  wire signed [             31:0] pow_i = in_i * in_i;
  wire signed [             31:0] pow_q_part = in_q * in_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_valid <= 1'b0;
      pow_q     <= {POW_W{1'b0}};
    end else begin
      pow_valid <= in_valid;
      if (in_valid) pow_q <= $unsigned(pow_i) + $unsigned(pow_q_part);
    end
  end

  // Tracking sums 256 times longer blocks than acquisition. A change of mode
  // and both edges of freeze drop the running block, so every block is
  // measured in one mode and none mixes a FEF part with T2 samples.
  reg  [BURST_W-1:0] burst_cnt_q;
  wire               mode_fast = fast || burst;

  assign burst = (burst_cnt_q != {BURST_W{1'b0}});
  wire               blk_last = blk_fast_q ? (&blk_cnt_q[FAST_BLK_LOG2-1:0]) : (&blk_cnt_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q      <= {SUM_W{1'b0}};
      blk_cnt_q  <= {SLOW_BLK_LOG2{1'b0}};
      blk_fast_q <= 1'b1;
      blk_done   <= 1'b0;
      done_fast  <= 1'b1;
      blk_sum    <= {SUM_W{1'b0}};
    end else if (restart || freeze || (mode_fast != blk_fast_q)) begin
      sum_q      <= {SUM_W{1'b0}};
      blk_cnt_q  <= {SLOW_BLK_LOG2{1'b0}};
      blk_fast_q <= mode_fast;
      blk_done   <= 1'b0;
    end else begin
      blk_done <= 1'b0;
      if (pow_valid) begin
        if (blk_last) begin
          blk_sum   <= sum_q + {{SLOW_BLK_LOG2{1'b0}}, pow_q};
          blk_done  <= 1'b1;
          done_fast <= blk_fast_q;
          sum_q     <= {SUM_W{1'b0}};
          blk_cnt_q <= {SLOW_BLK_LOG2{1'b0}};
        end else begin
          sum_q     <= sum_q + {{SLOW_BLK_LOG2{1'b0}}, pow_q};
          blk_cnt_q <= blk_cnt_q + 1'b1;
        end
      end
    end
  end

  // target power over one block, target^2 times the block length
  reg  [SUM_W-1:0] tgt_fast_q;
  reg  [SUM_W-1:0] tgt_slow_q;
  wire [     31:0] tgt_pow = target * target;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgt_fast_q <= {SUM_W{1'b0}};
      tgt_slow_q <= {SUM_W{1'b0}};
    end else begin
      tgt_fast_q <= {{(SLOW_BLK_LOG2 - FAST_BLK_LOG2) {1'b0}}, tgt_pow, {FAST_BLK_LOG2{1'b0}}};
      tgt_slow_q <= {tgt_pow, {SLOW_BLK_LOG2{1'b0}}};
    end
  end

  // ==========================================================================
  // Piecewise-linear log2, Q6.8
  // ==========================================================================
  // Measured and target power pass the same approximation, so the loop
  // settles where the two powers are equal and the mantissa error cancels.
  reg             log_stage1;
  reg             log_stage2;
  reg             log_fast1;
  reg             log_fast2;
  reg [      5:0] lead_meas_q;
  reg [      5:0] lead_tgt_q;
  reg [SUM_W-1:0] val_meas_q;
  reg [SUM_W-1:0] val_tgt_q;
  reg [LOG_W-1:0] log_meas_q;
  reg [LOG_W-1:0] log_tgt_q;

  function [5:0] lead_one;
    input [SUM_W-1:0] value;
    integer bit_index;
    begin
      lead_one = 6'd0;
      for (bit_index = 0; bit_index < SUM_W; bit_index = bit_index + 1)
      if (value[bit_index]) lead_one = bit_index[5:0];
    end
  endfunction

  // only the mantissa bits below the leading one are kept
  /* verilator lint_off UNUSEDSIGNAL */
  function [LOG_W-1:0] log_of;
    input [5:0] lead;
    input [SUM_W-1:0] value;
    reg [SUM_W-1:0] norm;
    begin
      norm   = value << (SUM_W - 1 - lead);
      log_of = {lead, norm[SUM_W-2-:LOG_FRAC]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_stage1  <= 1'b0;
      log_stage2  <= 1'b0;
      log_fast1   <= 1'b1;
      log_fast2   <= 1'b1;
      lead_meas_q <= 6'd0;
      lead_tgt_q  <= 6'd0;
      val_meas_q  <= {SUM_W{1'b0}};
      val_tgt_q   <= {SUM_W{1'b0}};
      log_meas_q  <= {LOG_W{1'b0}};
      log_tgt_q   <= {LOG_W{1'b0}};
    end else begin
      log_stage1 <= blk_done & ~restart & ~freeze;
      log_stage2 <= log_stage1 & ~restart & ~freeze;
      if (blk_done) begin
        lead_meas_q <= lead_one(blk_sum);
        lead_tgt_q  <= lead_one(done_fast ? tgt_fast_q : tgt_slow_q);
        val_meas_q  <= blk_sum;
        val_tgt_q   <= done_fast ? tgt_fast_q : tgt_slow_q;
        log_fast1   <= done_fast;
      end
      if (log_stage1) begin
        log_fast2  <= log_fast1;
        log_meas_q <= log_of(lead_meas_q, val_meas_q);
        log_tgt_q  <= log_of(lead_tgt_q, val_tgt_q);
      end
    end
  end

  // ==========================================================================
  // Gain integrator
  // ==========================================================================
  // One word is 1/16 dB and one log2 unit of power is 3.01 dB, so the error
  // in words is 48 times the log2 error (48.16 exactly, 0.3 % of loop gain).
  // The error carries eight fraction bits, like the accumulator.
  reg         [GAIN_ACC_W-1:0] gain_acc_q;
  reg         [    WEAK_W-1:0] weak_cnt_q;

  wire signed [       LOG_W:0] log_err = $signed({1'b0, log_meas_q}) - $signed({1'b0, log_tgt_q});
  wire signed [GAIN_ACC_W+1:0] log_words = ($signed(log_err) <<< 5) + ($signed(log_err) <<< 4);

  wire        [           3:0] log_shift = log_fast2 ? fast_shift : slow_shift;

  // error in words, with the shift of its mode and half of its step
  reg                          err_valid;
  reg                          err_fast;
  reg signed  [GAIN_ACC_W+1:0] err_words;
  reg         [           3:0] err_shift;
  reg         [GAIN_ACC_W+1:0] err_half;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_fast  <= 1'b1;
      err_words <= {(GAIN_ACC_W + 2) {1'b0}};
      err_shift <= 4'd0;
      err_half  <= {(GAIN_ACC_W + 2) {1'b0}};
    end else begin
      err_valid <= log_stage2 & ~restart & ~freeze;
      if (log_stage2) begin
        err_fast <= log_fast2;
        err_words <= log_words;
        err_shift <= log_shift;
        err_half  <= (log_shift == 4'd0) ? {(GAIN_ACC_W + 2) {1'b0}} :
                     ({{(GAIN_ACC_W + 1) {1'b0}}, 1'b1} << (log_shift - 1'b1));
      end
    end
  end

  // Rounding to nearest with halves away from zero. A negative error takes
  // one less than half, which is the same as rounding its magnitude.
  wire                         err_neg = err_words[GAIN_ACC_W+1] && (err_shift != 4'd0);
  wire        [GAIN_ACC_W+1:0] err_bias = err_half - {{(GAIN_ACC_W + 1) {1'b0}}, err_neg};
  wire signed [GAIN_ACC_W+1:0] err_rounded = err_words + $signed(err_bias);
  wire signed [GAIN_ACC_W+1:0] gain_step = err_rounded >>> err_shift;

  // step and error class
  reg                          upd_valid;
  reg                          upd_fast;
  reg                          upd_dead;
  reg                          upd_hot;
  reg                          upd_low;
  reg signed  [GAIN_ACC_W+1:0] upd_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid <= 1'b0;
      upd_fast  <= 1'b1;
      upd_dead  <= 1'b0;
      upd_hot   <= 1'b0;
      upd_low   <= 1'b0;
      upd_step  <= {(GAIN_ACC_W + 2) {1'b0}};
    end else begin
      upd_valid <= err_valid & ~restart & ~freeze;
      if (err_valid) begin
        upd_fast <= err_fast;
        upd_dead <= (err_words < DEAD_BAND) && (err_words > -DEAD_BAND);
        upd_hot  <= (err_words > LARGE_BAND);
        upd_low  <= (err_words < -LARGE_BAND);
        upd_step <= gain_step;
      end
    end
  end

  wire signed [GAIN_ACC_W+1:0] gain_next = $signed({2'b00, gain_acc_q}) - upd_step;

  // While tracking, the gain holds unless the level is off by more than
  // DEAD_WORDS, because every step of the word is a level step inside an
  // OFDM symbol that the channel estimate does not follow.
  wire in_dead_band = !upd_fast && upd_dead;

  // A long block more than 6 dB low is taken for a lost signal and holds the
  // word for up to WEAK_LIMIT blocks, to avoid winding the tuner up during a
  // dropout. A long block more than 6 dB high re-enters fast blocks for
  // BURST_BLOCKS blocks, because the ADC is then clipping.
  wire track_update = upd_valid && !freeze && !upd_fast;
  wire too_hot = track_update && upd_hot;
  wire too_weak = track_update && upd_low;
  wire weak_hold = too_weak && (weak_cnt_q != WEAK_LIMIT[WEAK_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weak_cnt_q  <= {WEAK_W{1'b0}};
      burst_cnt_q <= {BURST_W{1'b0}};
    end else if (restart || fast) begin
      weak_cnt_q  <= {WEAK_W{1'b0}};
      burst_cnt_q <= {BURST_W{1'b0}};
    end else begin
      if (weak_hold) weak_cnt_q <= weak_cnt_q + 1'b1;
      else if (track_update && !too_weak) weak_cnt_q <= {WEAK_W{1'b0}};
      if (too_hot) burst_cnt_q <= BURST_BLOCKS[BURST_W-1:0];
      else if (upd_valid && !freeze && upd_fast && (burst_cnt_q != {BURST_W{1'b0}}))
        burst_cnt_q <= burst_cnt_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_acc_q <= GAIN_NOM;
    end else if (restart) begin
      gain_acc_q <= GAIN_NOM;
    end else if (upd_valid && !freeze && !in_dead_band && !too_hot && !weak_hold) begin
      if (gain_next < 0) gain_acc_q <= {GAIN_ACC_W{1'b0}};
      else if (gain_next > $signed({2'b00, GAIN_MAX})) gain_acc_q <= GAIN_MAX;
      else gain_acc_q <= gain_next[GAIN_ACC_W-1:0];
    end
  end

  assign gain_word = gain_acc_q[GAIN_FRAC+9:GAIN_FRAC];

endmodule
