// ============================================================================
// bol_trk_win.v : window placement from the first and last path
// ============================================================================
// Paths are the taps within WIN_THR_BINS half-octaves (12 dB) of the peak.
module bol_trk_win (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               enable,
    input  wire        [12:0] advance,
    input  wire               in_valid,
    input  wire               in_first,
    input  wire               in_last,
    // tap indices are below 2^15
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire signed [15:0] in_k,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire signed [15:0] in_re,
    input  wire signed [15:0] in_im,
    input  wire        [ 3:0] in_log2m,
    input  wire        [ 3:0] in_log2n,
    input  wire        [ 5:0] in_dx,
    input  wire               in_miso,
    input  wire signed [15:0] in_woff,
    input  wire        [ 7:0] in_frame,
    input  wire               in_probe,
    input  wire               probe_off,
    input  wire        [12:0] guard_len,
    output reg                win_valid,
    output reg signed  [15:0] win_off,
    output reg         [ 7:0] win_frame,
    output reg                probe_done
);

  localparam LEVELS = 64;
  localparam LVL_W = 6;
  localparam IDX_W = 15;
  localparam [LVL_W-1:0] WIN_THR_BINS = 6'd8;

  // ==========================================================================
  // w0: beat register
  // ==========================================================================
  reg v_w0, first_w0, last_w0;
  reg [14:0] k_w0;
  reg signed [15:0] re_w0, im_w0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_w0 <= 1'b0;
    else v_w0 <= in_valid && !clear;
  end

  // MISO pair: the odd-class job is labelled from tap M2 and continues the
  // search of the even-class job, which ends only with the pair
  wire [14:0] in_mask = (15'd1 << in_log2m) - 15'd1;
  wire in_odd_job = in_miso && in_k[in_log2m];

  always @(posedge clk) begin
    first_w0 <= in_first && !in_odd_job;
    last_w0  <= in_last && (!in_miso || in_odd_job);
    k_w0     <= in_k[14:0] & in_mask;
    re_w0    <= in_re;
    im_w0    <= in_im;
  end

  // ==========================================================================
  // w1: tap power, w2: level in half-octaves
  // ==========================================================================
  reg v_w1, first_w1, last_w1;
  reg [IDX_W-1:0] k_w1;
  reg [30:0] rr_w1, ii_w1;
  // squares of 16-bit values fit in 31 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [31:0] rr_full = re_w0 * re_w0;
  wire signed [31:0] ii_full = im_w0 * im_w0;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_w1 <= 1'b0;
    else v_w1 <= v_w0 && !clear;
  end

  always @(posedge clk) begin
    first_w1 <= first_w0;
    last_w1  <= last_w0;
    k_w1     <= k_w0;
    rr_w1    <= rr_full[30:0];
    ii_w1    <= ii_full[30:0];
  end

  function [LVL_W-1:0] level_of;
    input [31:0] value;
    integer bit_index;
    reg [4:0] msb;
    begin
      msb = 5'd0;
      for (bit_index = 1; bit_index < 32; bit_index = bit_index + 1)
      if (value[bit_index]) msb = bit_index[4:0];
      // one bit below the leading one splits each octave
      level_of = (msb == 5'd0) ? {LVL_W{1'b0}} : {msb, value[msb-5'd1]};
    end
  endfunction

  wire [31:0] power_w1 = {1'b0, rr_w1} + {1'b0, ii_w1};

  reg v_w2, first_w2, last_w2;
  reg [IDX_W-1:0] k_w2;
  reg [LVL_W-1:0] level_w2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_w2 <= 1'b0;
    else v_w2 <= v_w1 && !clear;
  end

  always @(posedge clk) begin
    first_w2 <= first_w1;
    last_w2  <= last_w1;
    k_w2     <= k_w1;
    level_w2 <= level_of(power_w1);
  end

  // ==========================================================================
  // w3: earliest and latest tap at or above every level, in each region
  // ==========================================================================
  reg [3:0] log2m_q, log2n_q;
  reg [5:0] dx_q;
  reg signed [15:0] woff_q;
  reg [7:0] frame_q;
  reg probe_q;
  reg [18:0] centre_prod_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log2m_q       <= 4'd9;
      log2n_q       <= 4'd10;
      dx_q          <= 6'd3;
      woff_q        <= 16'sd0;
      frame_q       <= 8'd0;
      probe_q       <= 1'b0;
      centre_prod_q <= 19'd0;
    end else if (in_valid && in_first) begin
      log2m_q       <= in_log2m;
      log2n_q       <= in_log2n;
      dx_q          <= in_dx;
      woff_q        <= in_woff;
      frame_q       <= in_frame;
      probe_q       <= in_probe;
      centre_prod_q <= advance * in_dx;
    end
  end

  wire [ 3:0] scale_sh = (log2n_q > log2m_q) ? log2n_q - log2m_q : 4'd0;
  wire [IDX_W:0] m_size = {{IDX_W{1'b0}}, 1'b1} << log2m_q;

  // Taps are read as delays from half a job before the centre tap to half a
  // job after it. The centre tap is advance * Dx * M / N and can lie past the
  // job, so the read range starts at lower = centre - M/2, which splits the
  // taps at lower mod M into an early and a late region a job apart.
  localparam BASE_W = 21;

  wire [18:0] centre_tap = centre_prod_q >> scale_sh;
  wire signed [BASE_W-1:0] lower = $signed({2'b00, centre_tap}) - $signed({5'd0, m_size >> 1});
  wire signed [BASE_W-1:0] job_mask = $signed({5'd0, m_size}) - $signed({{(BASE_W - 1) {1'b0}}, 1'b1});

  reg [IDX_W:0] early_start_q;
  reg signed [BASE_W-1:0] early_base_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_start_q <= {(IDX_W + 1) {1'b0}};
      early_base_q  <= {BASE_W{1'b0}};
    end else begin
      early_start_q <= lower[IDX_W:0] & job_mask[IDX_W:0];
      early_base_q  <= lower & ~job_mask;
    end
  end

  wire signed [BASE_W-1:0] late_base = early_base_q + $signed({5'd0, m_size});

  wire early_w2 = ({1'b0, k_w2} >= early_start_q);

  reg [LEVELS-1:0] seen_early_q, seen_late_q;
  reg [IDX_W-1:0] first_early_q[0:LEVELS-1];
  reg [IDX_W-1:0] first_late_q[0:LEVELS-1];
  reg [IDX_W-1:0] last_early_q[0:LEVELS-1];
  reg [IDX_W-1:0] last_late_q[0:LEVELS-1];
  reg [LVL_W-1:0] peak_q;
  reg done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q <= {LVL_W{1'b0}};
      done_q <= 1'b0;
    end else begin
      done_q <= v_w2 && last_w2 && !clear;
      if (v_w2 && (first_w2 || level_w2 > peak_q)) peak_q <= level_w2;
    end
  end

  genvar lvl;
  generate
    for (lvl = 0; lvl < LEVELS; lvl = lvl + 1) begin : g_level
      localparam [LVL_W-1:0] LEVEL = lvl;
      wire reach;
      if (lvl == 0) begin : g_floor
        assign reach = 1'b1;
      end else begin : g_above
        assign reach = (level_w2 >= LEVEL);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seen_early_q[lvl] <= 1'b0;
          seen_late_q[lvl]  <= 1'b0;
        end else if (v_w2) begin
          if (first_w2) begin
            seen_early_q[lvl] <= early_w2 && reach;
            seen_late_q[lvl]  <= !early_w2 && reach;
          end else if (reach) begin
            if (early_w2) seen_early_q[lvl] <= 1'b1;
            else seen_late_q[lvl] <= 1'b1;
          end
        end
      end

      // Taps rise within a job, so only the odd-class job of a MISO pair can
      // bring a tap below the earliest or above the latest one already kept.
      wire early_earlier = (k_w2 < first_early_q[lvl]);
      wire late_earlier = (k_w2 < first_late_q[lvl]);
      wire early_later = (k_w2 > last_early_q[lvl]);
      wire late_later = (k_w2 > last_late_q[lvl]);

      always @(posedge clk) begin
        if (v_w2 && reach) begin
          if (early_w2 && (first_w2 || !seen_early_q[lvl] || early_earlier)) first_early_q[lvl] <= k_w2;
          if (!early_w2 && (first_w2 || !seen_late_q[lvl] || late_earlier)) first_late_q[lvl] <= k_w2;
          if (early_w2 && (first_w2 || !seen_early_q[lvl] || early_later)) last_early_q[lvl] <= k_w2;
          if (!early_w2 && (first_w2 || !seen_late_q[lvl] || late_later)) last_late_q[lvl] <= k_w2;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // First and last path, midpoint in samples, then the absolute offset
  // ==========================================================================
  // Early taps come first in delay order and are the last path only when no
  // late tap reaches the level.
  wire [LVL_W-1:0] target = (peak_q > WIN_THR_BINS) ? peak_q - WIN_THR_BINS : {LVL_W{1'b0}};
  wire use_early_first = seen_early_q[target];
  wire use_early_last = !seen_late_q[target];
  wire signed [BASE_W-1:0] first_tap = use_early_first
      ? early_base_q + $signed({{(BASE_W - IDX_W) {1'b0}}, first_early_q[target]})
      : late_base + $signed({{(BASE_W - IDX_W) {1'b0}}, first_late_q[target]});
  wire signed [BASE_W-1:0] last_tap = use_early_last
      ? early_base_q + $signed({{(BASE_W - IDX_W) {1'b0}}, last_early_q[target]})
      : late_base + $signed({{(BASE_W - IDX_W) {1'b0}}, last_late_q[target]});

  reg signed [BASE_W-1:0] first_tap_q;
  reg signed [BASE_W-1:0] last_tap_q;
  reg sum_ready_q;
  wire signed [BASE_W:0] tap_sum = {first_tap_q[BASE_W-1], first_tap_q}
                                 + {last_tap_q[BASE_W-1], last_tap_q};
  wire [BASE_W:0] sum_mag = tap_sum[BASE_W] ? -tap_sum : tap_sum;

  reg div_start;
  reg neg_q;
  reg busy_q;
  wire div_done;
  // a delay is below 2^15 samples
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] div_quot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [5:0] dx_safe = (dx_q == 6'd0) ? 6'd1 : dx_q;

  // delay = (first + last) * N / (2 S M) for a tap spacing of S carriers,
  // rounded half away from zero
  bol_trk_sdiv u_div (
      .clk  (clk),
      .rst_n(rst_n),
      .start(div_start),
      .num  (({26'd0, sum_mag} << scale_sh) + {42'd0, dx_safe}),
      .den  ({25'd0, dx_safe, 1'b0}),
      .done (div_done),
      .quot (div_quot)
  );

  wire signed [17:0] delay = neg_q ? -$signed(
      {2'b0, div_quot[15:0]}
  ) : $signed(
      {2'b0, div_quot[15:0]}
  );
  wire signed [17:0] offset_full = {{2{woff_q[15]}}, woff_q} + delay - $signed({5'd0, advance});

  // A move of one sample or less is not requested, because the rounded
  // midpoint of a noisy two-path response flips by a sample from job to job.
  wire signed [17:0] move = delay - $signed({5'd0, advance});
  wire hold_move = (move >= -18'sd1) && (move <= 18'sd1);

  // A probe that makes no request is decided at the end of its taps. Either
  // way its decision is reported the cycle after it is made.
  reg busy_probe_q;
  reg probe_decided_q;
  wire search_start = done_q && enable && !busy_q && !(probe_q && probe_off);
  wire probe_skip = done_q && probe_q && !search_start;

  // A probe moves the window only by more than N_G / 16. Its response comes
  // from the P2 pilots of one symbol, whose midpoint wanders by a few samples
  // against the data responses, and a smaller move brings no path into the
  // guard.
  //
  // Fold bound of a probe: S (2 |move| + N_G) <= N. The result waits two
  // cycles for it, so that neither the magnitude nor the product follows the
  // divider output in the same cycle.
  reg check_q, bound_q;
  reg signed [17:0] move_q;
  reg [18:0] span_q;
  reg hold_q;
  reg small_q;
  reg signed [15:0] off_q;
  reg [7:0] result_frame_q;
  reg [5:0] result_dx_q;
  reg [3:0] result_log2n_q;

  wire [17:0] move_mag = move_q[17] ? -move_q : move_q;
  wire [24:0] fold_prod = result_dx_q * span_q;
  wire [15:0] n_size = 16'd1 << result_log2n_q;
  wire fold_ok = (fold_prod <= {9'd0, n_size});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_tap_q     <= {BASE_W{1'b0}};
      last_tap_q      <= {BASE_W{1'b0}};
      sum_ready_q     <= 1'b0;
      div_start       <= 1'b0;
      neg_q           <= 1'b0;
      busy_q          <= 1'b0;
      busy_probe_q    <= 1'b0;
      probe_decided_q <= 1'b0;
      probe_done      <= 1'b0;
      check_q         <= 1'b0;
      bound_q         <= 1'b0;
      move_q          <= 18'sd0;
      span_q          <= 19'd0;
      hold_q          <= 1'b0;
      small_q         <= 1'b0;
      off_q           <= 16'sd0;
      result_frame_q  <= 8'd0;
      result_dx_q     <= 6'd1;
      result_log2n_q  <= 4'd10;
      win_valid       <= 1'b0;
      win_off         <= 16'sd0;
      win_frame       <= 8'd0;
    end else begin
      sum_ready_q     <= 1'b0;
      div_start       <= 1'b0;
      win_valid       <= 1'b0;
      check_q         <= 1'b0;
      bound_q         <= 1'b0;
      probe_decided_q <= 1'b0;
      probe_done      <= probe_decided_q && !clear;
      if (clear) begin
        busy_q          <= 1'b0;
        busy_probe_q    <= 1'b0;
        probe_decided_q <= 1'b0;
      end else begin
        if (search_start) begin
          first_tap_q  <= first_tap;
          last_tap_q   <= last_tap;
          sum_ready_q  <= 1'b1;
          busy_q       <= 1'b1;
          busy_probe_q <= probe_q;
        end else if (sum_ready_q) begin
          neg_q     <= tap_sum[BASE_W];
          div_start <= 1'b1;
        end else if (busy_q && div_done) begin
          check_q        <= 1'b1;
          move_q         <= move;
          hold_q         <= hold_move;
          result_frame_q <= frame_q;
          result_dx_q    <= dx_safe;
          result_log2n_q <= log2n_q;
          if (offset_full > 18'sd32767) off_q <= 16'sh7FFF;
          else if (offset_full < -18'sd32768) off_q <= 16'sh8000;
          else off_q <= offset_full[15:0];
        end else if (check_q) begin
          bound_q <= 1'b1;
          span_q  <= {move_mag, 1'b0} + {6'd0, guard_len};
          small_q <= ({move_mag, 4'd0} <= {9'd0, guard_len});
        end else if (bound_q) begin
          busy_q          <= 1'b0;
          busy_probe_q    <= 1'b0;
          probe_decided_q <= busy_probe_q;
          win_valid       <= !hold_q && (!busy_probe_q || (fold_ok && !small_q));
          win_frame       <= result_frame_q;
          win_off         <= off_q;
        end
        if (probe_skip) begin
          probe_decided_q <= 1'b1;
          win_frame       <= frame_q;
        end
      end
    end
  end

endmodule
