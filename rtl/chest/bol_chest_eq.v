// ============================================================================
// bol_chest_eq.v : equalization pass, Wiener interpolation and output
// ============================================================================
`include "bol_ports.vh"

module bol_chest_eq #(
    parameter DD_AW = 15,
    parameter PM_AW = 14
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                eq_start,
    // only some fields of the configuration vector are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        [`BOL_CFG_W-1:0] eq_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        [ 12:0] eq_centre,
    input  wire        [`BOL_TAG_W-1:0] eq_tag,
    input  wire signed [  5:0] eq_exp,
    output wire                eq_idle,
    output reg                 eq_done,

    input  wire               col_valid,
    output wire               col_pop,
    input  wire signed [15:0] col_re,
    input  wire signed [15:0] col_im,
    input  wire               col_last,

    output wire             dd_rd,
    output wire [DD_AW-1:0] dd_rd_addr,
    input  wire [     35:0] dd_rdata,

    output wire         w_rd,
    output wire [  7:0] w_rd_addr,
    input  wire [127:0] w_rdata,

    output reg             pe_we,
    output reg             pe_bank,
    output reg [PM_AW-1:0] pe_addr,
    output reg [     31:0] pe_wdata,

    output wire                ce_valid,
    input  wire                ce_ready,
    output wire signed [ 15:0] ce_cell_re,
    output wire signed [ 15:0] ce_cell_im,
    output wire signed [ 15:0] ce_h_re,
    output wire signed [ 15:0] ce_h_im,
    output wire signed [ 15:0] ce_h2_re,
    output wire signed [ 15:0] ce_h2_im,
    output wire signed [  5:0] ce_exp_cell,
    output wire signed [  5:0] ce_exp_h,
    output wire        [  2:0] ce_cls,
    output wire signed [ 15:0] ce_ref,
    output wire signed [ 15:0] ce_k,
    output wire                ce_first,
    output wire                ce_last,
    output wire        [`BOL_TAG_W-1:0] ce_tag
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam DD_W = 36;
  localparam TAPS = 8;
  // The queue covers the 24 cycles from issue to push, so that after a stall
  // it refills before the port waits more than four cycles for a carrier.
  localparam OUT_DEPTH = 32;
  localparam OUT_AW = 5;
  localparam ACC_W = 36;
  localparam OUT_W = K_W + 2 + CLS_W + 16 + 4 * FFT_W;

  // ==========================================================================
  // Symbol fields
  // ==========================================================================
  wire [STYPE_W-1:0] eq_stype = eq_tag[JT_STYPE_LSB+:STYPE_W];
  wire is_p2 = (eq_stype == STYPE_P2);
  wire is_fc = (eq_stype == STYPE_FC);
  wire [CFG_DX_W-1:0] dx = eq_cfg[CFG_DX_LSB+:CFG_DX_W];
  wire [CFG_DX_W-1:0] spacing = is_p2
      ? {{(CFG_DX_W - CFG_P2DX_W) {1'b0}}, eq_cfg[CFG_P2DX_LSB+:CFG_P2DX_W]} : dx;
  wire [CFG_KTOT_W-1:0] ktot = eq_cfg[CFG_KTOT_LSB+:CFG_KTOT_W];
  // P2 symbols take the bank above the configured one, because their pilots
  // are P2DX apart rather than Dx.
  wire [CFG_WBANK_W-1:0] wbank = eq_cfg[CFG_WBANK_LSB+:CFG_WBANK_W] + {2'b00, is_p2};
  wire [CFG_LOG2_W-1:0] log2n = eq_cfg[CFG_LOG2_LSB+:CFG_LOG2_W];
  wire miso = eq_cfg[CFG_MISO_LSB];

  // ==========================================================================
  // Delay centre
  // ==========================================================================
  // The banks are real, so they fit a delay profile centred on zero. The
  // window places the centre of the paths CTL_WADV samples in, so columns are
  // turned by 2 pi k CTL_WADV / N before the sum and the estimate is turned
  // back.
  wire [4:0] centre_shift = 5'd16 - {1'b0, log2n};
  wire [15:0] centre_full = {3'd0, eq_centre} << centre_shift;
  reg [15:0] centre_step_q;
  reg [15:0] column_step_q;
  wire [15:0] column_step = centre_step_q * {10'd0, spacing};

  // The steps settle two cycles after the symbol fields change at eq_start.
  // The first column leaves the producer more than 17 cycles later, so no
  // column or carrier is turned with the step of the previous symbol.

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      centre_step_q <= 16'd0;
      column_step_q <= 16'd0;
    end else begin
      centre_step_q <= centre_full;
      column_step_q <= column_step;
    end
  end

  wire turn_valid;
  wire turn_pop;
  wire signed [15:0] turn_re;
  wire signed [15:0] turn_im;
  wire turn_last;

  bol_chest_turn u_turn (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (eq_start),
      .step     (column_step_q),
      .in_valid (col_valid),
      .in_pop   (col_pop),
      .in_re    (col_re),
      .in_im    (col_im),
      .in_last  (col_last),
      .out_valid(turn_valid),
      .out_pop  (turn_pop),
      .out_re   (turn_re),
      .out_im   (turn_im),
      .out_last (turn_last)
  );

  // ==========================================================================
  // Carrier walk
  // ==========================================================================
  reg run_q;
  reg [CFG_KTOT_W-1:0] carrier_q;
  reg [15:0] turn_q;
  reg [CFG_DX_W-1:0] phase_q;
  reg [CFG_DX_W-1:0] dx_phase_q;
  reg [PM_AW-1:0] dx_col_q;
  reg [1:0] gap_q;
  reg [2:0] shift_pend_q;
  reg fill_first_q;
  reg fill_second_q;
  reg column_odd_q;
  reg exhausted_q;
  reg [3:0] inflight_q;
  reg [OUT_AW:0] out_count_q;
  reg [6:0] pipe_q;

  wire credit_ok = ({2'b00, inflight_q} + out_count_q) < OUT_DEPTH;
  wire issue = run_q && (shift_pend_q == 3'd0) && (gap_q == 2'd0) && credit_ok;
  wire last_carrier = (carrier_q == ktot - 1'b1);
  wire phase_wrap = (phase_q == spacing - 1'b1);
  wire dx_wrap = (dx_phase_q == dx - 1'b1);

  assign dd_rd = issue;
  assign dd_rd_addr = carrier_q[DD_AW-1:0];
  assign w_rd = issue;
  assign w_rd_addr = {wbank, phase_q[4:0]};

  // window shift: pop a column, or repeat the top one past the band edge
  wire shift_step = (shift_pend_q != 3'd0) && (exhausted_q || turn_valid);
  assign turn_pop = shift_step && !exhausted_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q         <= 1'b0;
      carrier_q     <= {CFG_KTOT_W{1'b0}};
      turn_q        <= 16'd0;
      phase_q       <= {CFG_DX_W{1'b0}};
      dx_phase_q    <= {CFG_DX_W{1'b0}};
      dx_col_q      <= {PM_AW{1'b0}};
      gap_q         <= 2'd0;
      shift_pend_q  <= 3'd0;
      fill_first_q  <= 1'b0;
      fill_second_q <= 1'b0;
      column_odd_q  <= 1'b0;
      exhausted_q   <= 1'b0;
    end else if (eq_start) begin
      run_q         <= 1'b1;
      carrier_q     <= {CFG_KTOT_W{1'b0}};
      turn_q        <= 16'd0;
      phase_q       <= {CFG_DX_W{1'b0}};
      dx_phase_q    <= {CFG_DX_W{1'b0}};
      dx_col_q      <= {PM_AW{1'b0}};
      gap_q         <= 2'd0;
      shift_pend_q  <= 3'd5;
      fill_first_q  <= 1'b1;
      fill_second_q <= 1'b0;
      column_odd_q  <= 1'b0;
      exhausted_q   <= 1'b0;
    end else begin
      if (gap_q != 2'd0) gap_q <= gap_q - 2'd1;
      if (shift_step) begin
        fill_first_q  <= 1'b0;
        fill_second_q <= fill_first_q;
        if (turn_pop && turn_last) exhausted_q <= 1'b1;
      end
      if (issue) begin
        gap_q        <= 2'd3;
        run_q        <= !last_carrier;
        carrier_q    <= carrier_q + 1'b1;
        turn_q       <= turn_q + centre_step_q;
        phase_q      <= phase_wrap ? {CFG_DX_W{1'b0}} : phase_q + 1'b1;
        dx_phase_q   <= dx_wrap ? {CFG_DX_W{1'b0}} : dx_phase_q + 1'b1;
        dx_col_q     <= dx_wrap ? dx_col_q + 1'b1 : dx_col_q;
        column_odd_q <= column_odd_q ^ phase_wrap;
      end
      shift_pend_q <= shift_pend_q - {2'b00, shift_step} + {2'b00, issue && phase_wrap && !last_carrier};
    end
  end

  // ==========================================================================
  // Estimate window, columns j-3 to j+4 around the column j at or below k
  // ==========================================================================
  reg signed [15:0] win_re[0:TAPS-1];
  reg signed [15:0] win_im[0:TAPS-1];
  integer tap;

  // In MISO the band edges repeat a column of the same class: column 1 is
  // also loaded into taps 3 and 5 at the second step, so the window of
  // carrier 0 reads 1 0 1 0 1 2 3 4, and past the top the column two back is
  // repeated.
  wire miso_fill = miso && fill_second_q;

  always @(posedge clk) begin
    if (shift_step) begin
      for (tap = 0; tap < TAPS - 1; tap = tap + 1) begin
        win_re[tap] <= fill_first_q ? turn_re : win_re[tap+1];
        win_im[tap] <= fill_first_q ? turn_im : win_im[tap+1];
      end
      if (miso_fill && !exhausted_q) begin
        win_re[3] <= turn_re;
        win_im[3] <= turn_im;
        win_re[5] <= turn_re;
        win_im[5] <= turn_im;
      end
      if (exhausted_q) begin
        win_re[TAPS-1] <= miso ? win_re[TAPS-2] : win_re[TAPS-1];
        win_im[TAPS-1] <= miso ? win_im[TAPS-2] : win_im[TAPS-1];
      end else begin
        win_re[TAPS-1] <= turn_re;
        win_im[TAPS-1] <= turn_im;
      end
    end
  end

  // ==========================================================================
  // Capture: cell, coefficients and window
  // ==========================================================================
  reg signed [15:0] op_re[0:TAPS-1];
  reg signed [15:0] op_im[0:TAPS-1];
  reg signed [15:0] op_coef[0:TAPS-1];
  reg [DD_W-1:0] cell_c;
  reg [CFG_KTOT_W-1:0] carrier_i;
  reg [15:0] turn_i;
  reg [15:0] turn_c;
  reg last_i;
  reg odd_i;
  reg estimate_i;
  reg [PM_AW-1:0] estimate_addr_i;
  reg [CFG_KTOT_W-1:0] carrier_c;
  reg last_c;
  reg odd_c;
  reg estimate_c;
  reg [PM_AW-1:0] estimate_addr_c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_q          <= 7'd0;
      carrier_i       <= {CFG_KTOT_W{1'b0}};
      turn_i          <= 16'd0;
      turn_c          <= 16'd0;
      last_i          <= 1'b0;
      odd_i           <= 1'b0;
      estimate_i      <= 1'b0;
      estimate_addr_i <= {PM_AW{1'b0}};
      carrier_c       <= {CFG_KTOT_W{1'b0}};
      last_c          <= 1'b0;
      odd_c           <= 1'b0;
      estimate_c      <= 1'b0;
      estimate_addr_c <= {PM_AW{1'b0}};
      cell_c          <= {DD_W{1'b0}};
    end else begin
      pipe_q <= {pipe_q[5:0], issue};
      if (issue) begin
        carrier_i       <= carrier_q;
        turn_i          <= turn_q;
        last_i          <= last_carrier;
        odd_i           <= column_odd_q;
        estimate_i      <= is_p2 && (dx_phase_q == {CFG_DX_W{1'b0}});
        estimate_addr_i <= dx_col_q;
      end
      if (pipe_q[0]) cell_c <= dd_rdata;
      if (pipe_q[3]) begin
        carrier_c       <= carrier_i;
        turn_c          <= turn_i;
        last_c          <= last_i;
        odd_c           <= odd_i;
        estimate_c      <= estimate_i;
        estimate_addr_c <= estimate_addr_i;
      end
    end
  end

  always @(posedge clk) begin
    if (pipe_q[0]) begin
      for (tap = 0; tap < TAPS; tap = tap + 1) begin
        op_re[tap]   <= win_re[tap];
        op_im[tap]   <= win_im[tap];
        op_coef[tap] <= $signed(w_rdata[tap*16+:16]);
      end
    end
  end

  // ==========================================================================
  // Multiply-accumulate, two taps a cycle
  // ==========================================================================
  reg [1:0] step;
  always @(*) begin
    case (pipe_q[4:1])
      4'b0010: step = 2'd1;
      4'b0100: step = 2'd2;
      4'b1000: step = 2'd3;
      default: step = 2'd0;
    endcase
  end

  wire mac_on = |pipe_q[4:1];
  reg signed [31:0] prod_re0;
  reg signed [31:0] prod_im0;
  reg signed [31:0] prod_re1;
  reg signed [31:0] prod_im1;
  reg signed [ACC_W-1:0] acc_re;
  reg signed [ACC_W-1:0] acc_im;
  reg signed [ACC_W-1:0] same_re;
  reg signed [ACC_W-1:0] same_im;
  reg [DD_W-1:0] cell_m;
  wire signed [ACC_W-1:0] pair_re = {{(ACC_W - 32) {prod_re0[31]}}, prod_re0}
                                  + {{(ACC_W - 32) {prod_re1[31]}}, prod_re1};
  wire signed [ACC_W-1:0] pair_im = {{(ACC_W - 32) {prod_im0[31]}}, prod_im0}
                                  + {{(ACC_W - 32) {prod_im1[31]}}, prod_im1};

  // odd taps fall on columns of the class of column j
  wire signed [ACC_W-1:0] odd_re = {{(ACC_W - 32) {prod_re1[31]}}, prod_re1};
  wire signed [ACC_W-1:0] odd_im = {{(ACC_W - 32) {prod_im1[31]}}, prod_im1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_re0 <= 32'sd0;
      prod_im0 <= 32'sd0;
      prod_re1 <= 32'sd0;
      prod_im1 <= 32'sd0;
      acc_re   <= {ACC_W{1'b0}};
      acc_im   <= {ACC_W{1'b0}};
      same_re  <= {ACC_W{1'b0}};
      same_im  <= {ACC_W{1'b0}};
      cell_m   <= {DD_W{1'b0}};
    end else begin
      if (mac_on) begin
        prod_re0 <= op_coef[{step, 1'b0}] * op_re[{step, 1'b0}];
        prod_im0 <= op_coef[{step, 1'b0}] * op_im[{step, 1'b0}];
        prod_re1 <= op_coef[{step, 1'b1}] * op_re[{step, 1'b1}];
        prod_im1 <= op_coef[{step, 1'b1}] * op_im[{step, 1'b1}];
      end
      if (pipe_q[2]) begin
        acc_re  <= pair_re;
        acc_im  <= pair_im;
        same_re <= odd_re;
        same_im <= odd_im;
      end else if (pipe_q[3] || pipe_q[4] || pipe_q[5]) begin
        acc_re  <= acc_re + pair_re;
        acc_im  <= acc_im + pair_im;
        same_re <= same_re + odd_re;
        same_im <= same_im + odd_im;
      end
      if (pipe_q[4]) cell_m <= cell_c;
    end
  end

  // ==========================================================================
  // Round, reference value and output queue
  // ==========================================================================
  function signed [15:0] round_q14;
    input signed [ACC_W-1:0] value;
    reg signed [ACC_W-1:0] scaled;
    begin
      scaled = (value + 36'sd8192) >>> 14;
      if (scaled > 32767) round_q14 = 16'sd32767;
      else if (scaled < -32768) round_q14 = -16'sd32768;
      else round_q14 = scaled[15:0];
    end
  endfunction

  wire [CLS_W-1:0] cell_cls = cell_m[34:32];
  wire cell_sign = cell_m[35];
  reg [CFG_AMP_W-1:0] amp;
  reg is_pilot;

  always @(*) begin
    is_pilot = 1'b1;
    case (cell_cls)
      CLS_SP:  amp = eq_cfg[CFG_ASP_LSB+:CFG_AMP_W];
      CLS_CP:  amp = eq_cfg[CFG_ACP_LSB+:CFG_AMP_W];
      CLS_P2P: amp = is_fc ? eq_cfg[CFG_AFC_LSB+:CFG_AMP_W] : eq_cfg[CFG_AP2_LSB+:CFG_AMP_W];
      default: begin
        amp      = {CFG_AMP_W{1'b0}};
        is_pilot = 1'b0;
      end
    endcase
  end

  wire signed [15:0] amp_clip = amp[15] ? 16'sd32767 : $signed(amp);
  wire signed [15:0] ref_value = !is_pilot ? 16'sd0 : cell_sign ? -amp_clip : amp_clip;
  wire signed [15:0] h_re = miso ? round_q14(same_re) : round_q14(acc_re);
  wire signed [15:0] h_im = miso ? round_q14(same_im) : round_q14(acc_im);
  wire signed [15:0] other_re = round_q14(acc_re - same_re);
  wire signed [15:0] other_im = round_q14(acc_im - same_im);

  // ==========================================================================
  // Turn back from the delay centre
  // ==========================================================================
  localparam BACK_W = K_W + 2 + CLS_W + 16 + 2 * FFT_W + 1 + PM_AW;

  wire [K_W-1:0] out_k = {{(K_W - CFG_KTOT_W) {1'b0}}, carrier_c};
  wire [BACK_W-1:0] back_user = {
    out_k,
    carrier_c == {CFG_KTOT_W{1'b0}},
    last_c,
    cell_cls,
    ref_value,
    cell_m[31:16],
    cell_m[15:0],
    estimate_c,
    estimate_addr_c
  };
  wire back_valid;
  wire signed [15:0] back_re;
  wire signed [15:0] back_im;
  wire [BACK_W-1:0] back_word;

  bol_chest_rot #(
      .USER_W(BACK_W)
  ) u_back (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pipe_q[6]),
      .in_re    (h_re),
      .in_im    (h_im),
      .in_angle (16'd0 - turn_c),
      .in_user  (back_user),
      .out_valid(back_valid),
      .out_re   (back_re),
      .out_im   (back_im),
      .out_user (back_word)
  );

  // ==========================================================================
  // Turn back of the other class, MISO only
  // ==========================================================================
  // both rotators take the same valid, so the second valid is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire back2_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [15:0] back2_re;
  wire signed [15:0] back2_im;
  wire back_odd;

  bol_chest_rot #(
      .USER_W(1)
  ) u_back_other (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pipe_q[6]),
      .in_re    (other_re),
      .in_im    (other_im),
      .in_angle (16'd0 - turn_c),
      .in_user  (odd_c),
      .out_valid(back2_valid),
      .out_re   (back2_re),
      .out_im   (back2_im),
      .out_user (back_odd)
  );

  wire back_estimate = back_word[PM_AW];
  wire [PM_AW-1:0] back_addr = back_word[PM_AW-1:0];
  wire back_last = back_word[BACK_W-K_W-2];

  // ==========================================================================
  // MISO outputs from the two classes
  // ==========================================================================
  localparam CLS_POS = PM_AW + 1 + 2 * FFT_W + 16;

  function signed [15:0] half_sat;
    input signed [16:0] value;
    reg signed [16:0] rounded;
    begin
      rounded  = (value + 17'sd1) >>> 1;
      half_sat = (rounded > 17'sd32767) ? 16'sd32767 : rounded[15:0];
    end
  endfunction

  wire [CLS_W-1:0] back_cls = back_word[CLS_POS+:CLS_W];
  wire back_pilot = (back_cls == CLS_SP) || (back_cls == CLS_CP) || (back_cls == CLS_P2P);
  wire signed [16:0] sum_re = {back_re[15], back_re} + {back2_re[15], back2_re};
  wire signed [16:0] sum_im = {back_im[15], back_im} + {back2_im[15], back2_im};
  wire signed [16:0] diff_re = back_odd ? {back2_re[15], back2_re} - {back_re[15], back_re}
                                        : {back_re[15], back_re} - {back2_re[15], back2_re};
  wire signed [16:0] diff_im = back_odd ? {back2_im[15], back2_im} - {back_im[15], back_im}
                                        : {back_im[15], back_im} - {back2_im[15], back2_im};
  wire miso_data = miso && !back_pilot;
  wire signed [15:0] out_h_re = miso_data ? half_sat(sum_re) : back_re;
  wire signed [15:0] out_h_im = miso_data ? half_sat(sum_im) : back_im;
  wire signed [15:0] out_h2_re = miso_data ? half_sat(diff_re) : 16'sd0;
  wire signed [15:0] out_h2_im = miso_data ? half_sat(diff_im) : 16'sd0;

  // the P2 estimate of data column c takes the class of c
  wire estimate_same = !miso || (back_addr[0] == back_odd);
  wire signed [15:0] estimate_re = estimate_same ? back_re : back2_re;
  wire signed [15:0] estimate_im = estimate_same ? back_im : back2_im;

  // The second estimate has a queue of its own, so that neither array passes
  // the 4,096 bits above which arrays must go to macros.
  reg [OUT_W-1:0] out_q[0:OUT_DEPTH-1];
  reg [2*FFT_W-1:0] out_h2_q[0:OUT_DEPTH-1];
  reg [OUT_AW-1:0] out_wr_q;
  reg [OUT_AW-1:0] out_rd_q;
  wire out_push = back_valid;
  wire out_pop = ce_valid && ce_ready;

  always @(posedge clk) begin
    if (out_push) begin
      out_h2_q[out_wr_q] <= {out_h2_im, out_h2_re};
      out_q[out_wr_q] <= {
        back_word[BACK_W-1:PM_AW+1+2*FFT_W], out_h_im, out_h_re, back_word[PM_AW+1+:2*FFT_W]
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_q    <= {OUT_AW{1'b0}};
      out_rd_q    <= {OUT_AW{1'b0}};
      out_count_q <= {(OUT_AW + 1) {1'b0}};
      inflight_q  <= 4'd0;
      eq_done     <= 1'b0;
      pe_we       <= 1'b0;
      pe_bank     <= 1'b0;
      pe_addr     <= {PM_AW{1'b0}};
      pe_wdata    <= 32'd0;
    end else begin
      if (out_push) out_wr_q <= out_wr_q + 1'b1;
      if (out_pop) out_rd_q <= out_rd_q + 1'b1;
      out_count_q <= out_count_q + {{OUT_AW{1'b0}}, out_push} - {{OUT_AW{1'b0}}, out_pop};
      inflight_q  <= inflight_q + {3'b000, issue} - {3'b000, out_push};
      eq_done     <= out_push && back_last;
      pe_we       <= out_push && back_estimate;
      if (out_push && back_estimate) begin
        pe_addr  <= back_addr;
        // the P2 estimate seeds the recursive estimate in causal mode
        pe_bank  <= !eq_cfg[CFG_CAUSAL_LSB];
        pe_wdata <= {estimate_im, estimate_re};
      end
    end
  end

  assign eq_idle = !run_q && (inflight_q == 4'd0) && (out_count_q == 0) && !eq_done && !eq_start;

  // ==========================================================================
  // Output port
  // ==========================================================================
  wire [  OUT_W-1:0] head = out_q[out_rd_q];
  wire [2*FFT_W-1:0] head_h2 = out_h2_q[out_rd_q];

  assign ce_valid    = (out_count_q != 0);
  assign ce_cell_re  = head[15:0];
  assign ce_cell_im  = head[31:16];
  assign ce_h_re     = head[47:32];
  assign ce_h_im     = head[63:48];
  assign ce_ref      = head[79:64];
  assign ce_cls      = head[80+:CLS_W];
  assign ce_last     = head[80+CLS_W];
  assign ce_first    = head[81+CLS_W];
  assign ce_k        = head[82+CLS_W+:K_W];
  assign ce_h2_re    = head_h2[0+:FFT_W];
  assign ce_h2_im    = head_h2[FFT_W+:FFT_W];
  assign ce_exp_cell = eq_exp;
  assign ce_exp_h    = eq_exp;
  assign ce_tag      = eq_tag;

endmodule
