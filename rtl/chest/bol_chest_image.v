// ============================================================================
// bol_chest_image.v : image measurement on mirror pairs of data cells
// ============================================================================
`include "bol_ports.vh"

module bol_chest_image #(
    parameter DD_AW = 15
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        ctl_restart,
    input  wire       [           1:0] ctl_gen,
    input  wire                        eq_start,
    input  wire                        eq_done,
    // only some fields of the configuration vector and tag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire       [`BOL_CFG_W-1:0] eq_cfg,
    input  wire       [`BOL_TAG_W-1:0] eq_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        dd_busy,
    output wire                        dd_rd,
    output wire       [     DD_AW-1:0] dd_rd_addr,
    // the pilot sign of a cell is not used, and twice the phase drops its
    // top bit
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire       [          35:0] dd_rdata,
    input  wire       [          15:0] rot_phase,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire       [          31:0] rot_freq,
    // only the upper 16 bits of CTL_NOMT set the rate shift
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire       [          47:0] rate_step,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                         img_valid,
    output reg                         img_use,
    output reg        [           3:0] img_log2,
    output reg signed [          15:0] img_re,
    output reg signed [          15:0] img_im
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam ACC_W = 48;
  localparam REM_W = ACC_W + 2;
  localparam QUO_W = 16;
  localparam DIV_CNT_W = 5;
  localparam ROT_USER_W = 5;
  localparam [4:0] GATE_BASE = 5'd23;
  localparam [CFG_LOG2_W-1:0] LOG2_1K = 4'd10;
  localparam RATE_SHIFT_W = 2;
  // upper 16 bits of CTL_NOMT (unsigned Q4.12) at the 8 MHz elementary rate,
  // 24 MHz / (64/7 MHz), and at its halvings
  localparam [15:0] STEP_8MHZ = 16'h2A00;
  localparam [15:0] STEP_4MHZ = 16'h5400;
  localparam [15:0] STEP_2MHZ = 16'hA800;

  // ==========================================================================
  // Symbol fields, taken in the cycle after eq_start
  // ==========================================================================
  wire [STYPE_W-1:0] stype = eq_tag[JT_STYPE_LSB+:STYPE_W];
  wire [GEN_W-1:0] tag_gen = eq_tag[JT_GEN_LSB+:GEN_W];
  wire [CFG_KTOT_W-1:0] ktot = eq_cfg[CFG_KTOT_LSB+:CFG_KTOT_W];
  wire [CFG_LOG2_W-1:0] log2n = eq_cfg[CFG_LOG2_LSB+:CFG_LOG2_W];
  // The data-type windows of a T2 acquisition bank (CFG_LDATA zero) have no
  // continual pilots in their classes, and the fixed products of those
  // pilots would bias the measurement, so such symbols are not measured.
  wire full_bank = (eq_cfg[CFG_LDATA_LSB+:CFG_LDATA_W] != {CFG_LDATA_W{1'b0}});
  wire measured = ((stype == STYPE_DATA) && full_bank || (stype == STYPE_TDATA))
      && (tag_gen == ctl_gen) && (ktot > {{(CFG_KTOT_W - 2) {1'b0}}, 2'd2});

  reg start_q;
  reg walk_q;
  reg [CFG_KTOT_W-1:0] low_q;
  reg [CFG_KTOT_W-1:0] high_q;
  reg [CFG_KTOT_W-1:0] half_q;
  reg [CFG_LOG2_W-1:0] log2n_q;
  reg mirror_q;
  reg [4:0] gate_shift_q;

  // ==========================================================================
  // Pair walk in the cycles the pass leaves free
  // ==========================================================================
  // Carrier k is read first and its mirror ktot - 1 - k second. The pass
  // reads the slot at most once in four cycles, so the walk of ktot - 1
  // reads ends well inside the pass.
  wire walk_rd = walk_q && !dd_busy;
  wire pair_last = (low_q == half_q - 1'b1);

  assign dd_rd = walk_rd;
  assign dd_rd_addr = mirror_q ? high_q[DD_AW-1:0] : low_q[DD_AW-1:0];

  reg abort;

  // ==========================================================================
  // Gate shift of the symbol
  // ==========================================================================
  // The turn error over D symbol periods is 4 pi f D N (1 + G) / f_s, so the
  // frequency gate is narrowed by one bit for every doubling of CTL_NOMT over
  // its 8 MHz value, rounded up, and by one more bit at 1K, whose reports lag
  // by up to eight symbols against five at the larger sizes.
  // Only the upper 16 bits are compared, so that a CTL_NOMT rounded up by a
  // few LSBs at 8 MHz does not halve the gate. The bound grows by 0.01 %.
  wire [15:0] rate_top = rate_step[47:32];
  reg [RATE_SHIFT_W-1:0] rate_shift_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rate_shift_q <= {RATE_SHIFT_W{1'b0}};
    else if (rate_top > STEP_2MHZ) rate_shift_q <= 2'd3;
    else if (rate_top > STEP_4MHZ) rate_shift_q <= 2'd2;
    else if (rate_top > STEP_8MHZ) rate_shift_q <= 2'd1;
    else rate_shift_q <= 2'd0;
  end

  wire delay_shift = (log2n == LOG2_1K);
  wire [4:0] gate_shift = GATE_BASE - {1'b0, log2n} - {3'b000, rate_shift_q}
      - {4'd0, delay_shift};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q      <= 1'b0;
      walk_q       <= 1'b0;
      low_q        <= {CFG_KTOT_W{1'b0}};
      high_q       <= {CFG_KTOT_W{1'b0}};
      half_q       <= {CFG_KTOT_W{1'b0}};
      log2n_q      <= {CFG_LOG2_W{1'b0}};
      mirror_q     <= 1'b0;
      gate_shift_q <= GATE_BASE;
    end else begin
      start_q <= eq_start && !ctl_restart;
      if (abort) begin
        walk_q   <= 1'b0;
        mirror_q <= 1'b0;
      end else if (start_q) begin
        walk_q       <= measured;
        low_q        <= {CFG_KTOT_W{1'b0}};
        high_q       <= ktot - 1'b1;
        half_q       <= (ktot - 1'b1) >> 1;
        log2n_q      <= log2n;
        mirror_q     <= 1'b0;
        gate_shift_q <= gate_shift;
      end else if (walk_rd) begin
        mirror_q <= !mirror_q;
        if (mirror_q) begin
          low_q  <= low_q + 1'b1;
          high_q <= high_q - 1'b1;
          walk_q <= !pair_last;
        end
      end
    end
  end

  // ==========================================================================
  // Cells back from the slot
  // ==========================================================================
  reg                rd_q;
  reg                rd_mirror_q;
  reg                rd_last_q;

  wire signed [15:0] cell_re = dd_rdata[15:0];
  wire signed [15:0] cell_im = dd_rdata[31:16];
  wire               cell_data = (dd_rdata[34:32] == CLS_DATA);

  reg signed  [15:0] first_re_q;
  reg signed  [15:0] first_im_q;
  reg                first_data_q;
  reg         [32:0] first_pow_q;

  // power of each cell as it arrives
  wire signed [31:0] pow_re = cell_re * cell_re;
  wire signed [31:0] pow_im = cell_im * cell_im;
  wire        [32:0] pow_cell = {1'b0, pow_re} + {1'b0, pow_im};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q         <= 1'b0;
      rd_mirror_q  <= 1'b0;
      rd_last_q    <= 1'b0;
      first_re_q   <= 16'sd0;
      first_im_q   <= 16'sd0;
      first_data_q <= 1'b0;
      first_pow_q  <= 33'd0;
    end else begin
      rd_q        <= walk_rd && !abort;
      rd_mirror_q <= mirror_q;
      rd_last_q   <= mirror_q && pair_last;
      if (rd_q && !rd_mirror_q) begin
        first_re_q   <= cell_re;
        first_im_q   <= cell_im;
        first_data_q <= cell_data;
        first_pow_q  <= pow_cell;
      end
    end
  end

  // ==========================================================================
  // Products of a pair
  // ==========================================================================
  reg               pair_q;
  reg               pair_end_q;
  reg signed [31:0] cross_rr_q;
  reg signed [31:0] cross_ii_q;
  reg signed [31:0] cross_ri_q;
  reg signed [31:0] cross_ir_q;
  reg        [33:0] pow_pair_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q     <= 1'b0;
      pair_end_q <= 1'b0;
      cross_rr_q <= 32'sd0;
      cross_ii_q <= 32'sd0;
      cross_ri_q <= 32'sd0;
      cross_ir_q <= 32'sd0;
      pow_pair_q <= 34'd0;
    end else begin
      pair_q     <= rd_q && rd_mirror_q && first_data_q && cell_data && !abort;
      pair_end_q <= rd_q && rd_last_q && !abort;
      if (rd_q && rd_mirror_q) begin
        cross_rr_q <= first_re_q * cell_re;
        cross_ii_q <= first_im_q * cell_im;
        cross_ri_q <= first_re_q * cell_im;
        cross_ir_q <= first_im_q * cell_re;
        pow_pair_q <= {1'b0, first_pow_q} + {1'b0, pow_cell};
      end
    end
  end

  // ==========================================================================
  // Sums over the symbol
  // ==========================================================================
  // The cross products are summed at twice their weight, so that the
  // quotient of the sums is 2 C / P, the E[s^2] / E[|s|^2] of the blind loop.
  reg signed  [ACC_W-1:0] sum_re_q;
  reg signed  [ACC_W-1:0] sum_im_q;
  reg         [ACC_W-1:0] sum_pow_q;
  reg                     sum_end_q;

  wire signed [     32:0] cross_re = cross_rr_q - cross_ii_q;
  wire signed [     32:0] cross_im = cross_ri_q + cross_ir_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_re_q  <= {ACC_W{1'b0}};
      sum_im_q  <= {ACC_W{1'b0}};
      sum_pow_q <= {ACC_W{1'b0}};
      sum_end_q <= 1'b0;
    end else begin
      sum_end_q <= pair_end_q && !abort;
      if (start_q) begin
        sum_re_q  <= {ACC_W{1'b0}};
        sum_im_q  <= {ACC_W{1'b0}};
        sum_pow_q <= {ACC_W{1'b0}};
      end else if (pair_q) begin
        sum_re_q  <= sum_re_q + {{(ACC_W - 34) {cross_re[32]}}, cross_re, 1'b0};
        sum_im_q  <= sum_im_q + {{(ACC_W - 34) {cross_im[32]}}, cross_im, 1'b0};
        sum_pow_q <= sum_pow_q + {{(ACC_W - 34) {1'b0}}, pow_pair_q};
      end
    end
  end

  // ==========================================================================
  // Normalization, one quotient bit a cycle
  // ==========================================================================
  // The magnitude of each sum is at most the power sum, so each quotient is
  // at most one and is formed as 16 bits of Q1.15 by restoring division.
  reg                  div_q;
  reg  [DIV_CNT_W-1:0] div_count_q;
  reg  [    REM_W-1:0] rem_re_q;
  reg  [    REM_W-1:0] rem_im_q;
  reg  [    QUO_W-1:0] quo_re_q;
  reg  [    QUO_W-1:0] quo_im_q;
  reg                  neg_re_q;
  reg                  neg_im_q;
  reg  [    REM_W-1:0] den_q;
  reg                  div_done_q;

  wire [    ACC_W-1:0] mag_re = sum_re_q[ACC_W-1] ? (~sum_re_q + 1'b1) : sum_re_q;
  wire [    ACC_W-1:0] mag_im = sum_im_q[ACC_W-1] ? (~sum_im_q + 1'b1) : sum_im_q;
  // the remainder stays below the divisor, so the top bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    REM_W-1:0] diff_re = rem_re_q - den_q;
  wire [    REM_W-1:0] diff_im = rem_im_q - den_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 take_re = (rem_re_q >= den_q);
  wire                 take_im = (rem_im_q >= den_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_q       <= 1'b0;
      div_count_q <= {DIV_CNT_W{1'b0}};
      rem_re_q    <= {REM_W{1'b0}};
      rem_im_q    <= {REM_W{1'b0}};
      quo_re_q    <= {QUO_W{1'b0}};
      quo_im_q    <= {QUO_W{1'b0}};
      neg_re_q    <= 1'b0;
      neg_im_q    <= 1'b0;
      den_q       <= {REM_W{1'b0}};
      div_done_q  <= 1'b0;
    end else begin
      div_done_q <= 1'b0;
      if (abort) begin
        div_q <= 1'b0;
      end else if (sum_end_q && (sum_pow_q != {ACC_W{1'b0}})) begin
        div_q       <= 1'b1;
        div_count_q <= QUO_W[DIV_CNT_W-1:0];
        rem_re_q    <= {2'b00, mag_re};
        rem_im_q    <= {2'b00, mag_im};
        den_q       <= {2'b00, sum_pow_q};
        neg_re_q    <= sum_re_q[ACC_W-1];
        neg_im_q    <= sum_im_q[ACC_W-1];
        quo_re_q    <= {QUO_W{1'b0}};
        quo_im_q    <= {QUO_W{1'b0}};
      end else if (div_q) begin
        rem_re_q    <= {(take_re ? diff_re[REM_W-2:0] : rem_re_q[REM_W-2:0]), 1'b0};
        rem_im_q    <= {(take_im ? diff_im[REM_W-2:0] : rem_im_q[REM_W-2:0]), 1'b0};
        quo_re_q    <= {quo_re_q[QUO_W-2:0], take_re};
        quo_im_q    <= {quo_im_q[QUO_W-2:0], take_im};
        div_count_q <= div_count_q - 1'b1;
        if (div_count_q == {{(DIV_CNT_W - 1) {1'b0}}, 1'b1}) begin
          div_q      <= 1'b0;
          div_done_q <= 1'b1;
        end
      end
    end
  end

  function signed [15:0] signed_q15;
    input [QUO_W-1:0] quotient;
    input negative;
    reg [QUO_W-1:0] limited;
    begin
      limited = quotient[QUO_W-1] ? 16'h7fff : quotient;
      signed_q15 = negative ? -$signed(limited) : $signed(limited);
    end
  endfunction

  // ==========================================================================
  // Turn to the front-end frame and gate on the derotator frequency
  // ==========================================================================
  // The derotator multiplies by exp(-j phi), which turns the image by
  // exp(-j 2 phi) against the signal, so the error is turned back by
  // +2 phi, with phi read at the end of the division.
  wire [15:0] turn_angle = {rot_phase[14:0], 1'b0};
  wire [31:0] freq_mag = rot_freq[31] ? (~rot_freq + 1'b1) : rot_freq;
  wire [31:0] freq_over = freq_mag >> gate_shift_q;
  wire gate = (freq_over == 32'd0);

  wire rot_valid;
  wire signed [15:0] rot_re;
  wire signed [15:0] rot_im;
  wire [ROT_USER_W-1:0] rot_user;

  bol_chest_rot #(
      .USER_W(ROT_USER_W)
  ) u_rot (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (div_done_q),
      .in_re    (signed_q15(quo_re_q, neg_re_q)),
      .in_im    (signed_q15(quo_im_q, neg_im_q)),
      .in_angle (turn_angle),
      .in_user  ({gate, log2n_q}),
      .out_valid(rot_valid),
      .out_re   (rot_re),
      .out_im   (rot_im),
      .out_user (rot_user)
  );

  // A result still in the rotator when the generation ends is dropped.
  reg [4:0] flight_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flight_q <= 5'd0;
    else flight_q <= ctl_restart ? 5'd31 : (flight_q != 5'd0 ? flight_q - 1'b1 : 5'd0);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      img_valid <= 1'b0;
      img_use   <= 1'b0;
      img_log2  <= 4'd0;
      img_re    <= 16'sd0;
      img_im    <= 16'sd0;
    end else begin
      img_valid <= rot_valid && (flight_q == 5'd0) && !ctl_restart;
      if (rot_valid) begin
        img_use  <= rot_user[4];
        img_log2 <= rot_user[3:0];
        img_re   <= rot_re;
        img_im   <= rot_im;
      end
    end
  end

  // ==========================================================================
  // Abort
  // ==========================================================================
  // A restart ends the symbol's generation, and a pass that ends or a new
  // pass that starts before the walk has finished leaves a slot that may be
  // rewritten, so the measurement is dropped.
  always @(*) begin
    abort = ctl_restart || ((eq_start || eq_done) && (walk_q || rd_q || pair_q || pair_end_q));
  end

endmodule
