// ============================================================================
// bol_rsmp_chfilt.v : folded 63-tap channel filter and its table
// ============================================================================
module bol_rsmp_chfilt (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               tbl_req,
    input  wire               tbl_we,
    input  wire        [ 3:0] tbl_id,
    input  wire        [14:0] tbl_addr,
    // coefficients are 16 bits, the upper half of a word is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        [31:0] tbl_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                tbl_ack,
    output reg         [31:0] tbl_rdata,
    input  wire               in_valid,
    output wire               in_ready,
    input  wire signed [17:0] in_i,
    input  wire signed [17:0] in_q,
    output reg                out_valid,
    input  wire               out_ready,
    output reg signed  [17:0] out_i,
    output reg signed  [17:0] out_q
);

  // Signed operands are extended to the width of the result on purpose.
  /* verilator lint_off WIDTHEXPAND */

  `include "bol_defs.vh"

  localparam NTAP = 63;
  localparam NCOEF = 32;
  localparam CENTRE = NCOEF - 1;
  localparam NSTEP = NCOEF / 2;
  localparam SW = 18;
  localparam ACC_W = 42;
  localparam OUT_MAX = 131071;
  localparam OUT_MIN = -131072;

  // ==========================================================================
  // Coefficient table
  // ==========================================================================
  // Word n holds taps n and 62 - n, signed Q1.15, word 31 the centre tap.
  // After reset the filter passes the signal (centre tap 32767).
  reg signed [15:0] coef_q                                                [0:NCOEF-1];
  integer           coef_index;

  wire              tbl_hit = tbl_req & (tbl_id == TBL_CHFILT) & ~tbl_ack;
  wire              tbl_in_range = (tbl_addr < NCOEF);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (coef_index = 0; coef_index < NCOEF; coef_index = coef_index + 1)
      coef_q[coef_index] <= (coef_index == CENTRE) ? 16'sd32767 : 16'sd0;
      tbl_ack   <= 1'b0;
      tbl_rdata <= 32'd0;
    end else begin
      tbl_ack   <= tbl_hit;
      tbl_rdata <= 32'd0;
      if (tbl_hit && tbl_in_range) begin
        if (tbl_we) coef_q[tbl_addr[4:0]] <= tbl_wdata[15:0];
        else tbl_rdata <= {{16{coef_q[tbl_addr[4:0]][15]}}, coef_q[tbl_addr[4:0]]};
      end
    end
  end

  // ==========================================================================
  // Delay line and sequencer
  // ==========================================================================
  // The pipeline holds when a finished result cannot enter the output
  // register. A new sample shifts in only when the previous job has issued
  // its last step, so a running job never sees the line move.
  reg     [2*SW-1:0] line_q                                        [0:NTAP-1];
  reg                issue_q;
  reg     [     3:0] step_q;
  reg                acc_last_q;
  wire               hold = acc_last_q & out_valid & ~out_ready;
  wire               issue_free = ~issue_q | (step_q == NSTEP - 1);
  integer            line_index;

  assign in_ready = ~hold & issue_free;
  wire job_start = in_valid & in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (line_index = 0; line_index < NTAP; line_index = line_index + 1)
      line_q[line_index] <= {(2 * SW) {1'b0}};
    end else if (job_start) begin
      line_q[0] <= {in_q, in_i};
      for (line_index = 1; line_index < NTAP; line_index = line_index + 1)
      line_q[line_index] <= line_q[line_index-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      step_q  <= 4'd0;
    end else if (!hold) begin
      if (job_start) begin
        issue_q <= 1'b1;
        step_q  <= 4'd0;
      end else if (issue_q) begin
        if (step_q == NSTEP - 1) issue_q <= 1'b0;
        else step_q <= step_q + 1'b1;
      end
    end
  end

  // taps 2j and 2j+1 with their mirrors, the last step holds the centre
  wire       [      4:0] tap_a = {step_q, 1'b0};
  wire       [      4:0] tap_b = {step_q, 1'b1};
  wire                   centre_step = (step_q == NSTEP - 1);

  wire       [ 2*SW-1:0] word_a = line_q[tap_a];
  wire       [ 2*SW-1:0] word_am = line_q[6'd62-tap_a];
  wire       [ 2*SW-1:0] word_b = line_q[tap_b];
  wire       [ 2*SW-1:0] word_bm = centre_step ? {(2 * SW) {1'b0}} : line_q[6'd62-tap_b];

  // ==========================================================================
  // MAC pipeline, two multipliers a part
  // ==========================================================================
  reg                    pre_valid;
  reg                    pre_first;
  reg                    pre_last;
  reg signed [     SW:0] pre_ai;
  reg signed [     SW:0] pre_aq;
  reg signed [     SW:0] pre_bi;
  reg signed [     SW:0] pre_bq;
  reg signed [     15:0] pre_coef_a;
  reg signed [     15:0] pre_coef_b;
  reg                    mul_valid;
  reg                    mul_first;
  reg                    mul_last;
  reg signed [  SW+16:0] mul_ai;
  reg signed [  SW+16:0] mul_aq;
  reg signed [  SW+16:0] mul_bi;
  reg signed [  SW+16:0] mul_bq;
  reg signed [ACC_W-1:0] acc_i_q;
  reg signed [ACC_W-1:0] acc_q_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid  <= 1'b0;
      pre_first  <= 1'b0;
      pre_last   <= 1'b0;
      pre_ai     <= {(SW + 1) {1'b0}};
      pre_aq     <= {(SW + 1) {1'b0}};
      pre_bi     <= {(SW + 1) {1'b0}};
      pre_bq     <= {(SW + 1) {1'b0}};
      pre_coef_a <= 16'sd0;
      pre_coef_b <= 16'sd0;
      mul_valid  <= 1'b0;
      mul_first  <= 1'b0;
      mul_last   <= 1'b0;
      mul_ai     <= {(SW + 17) {1'b0}};
      mul_aq     <= {(SW + 17) {1'b0}};
      mul_bi     <= {(SW + 17) {1'b0}};
      mul_bq     <= {(SW + 17) {1'b0}};
    end else if (!hold) begin
      pre_valid <= issue_q;
      pre_first <= issue_q & (step_q == 4'd0);
      pre_last  <= issue_q & centre_step;
      if (issue_q) begin
        pre_ai     <= $signed(word_a[SW-1:0]) + $signed(word_am[SW-1:0]);
        pre_aq     <= $signed(word_a[2*SW-1:SW]) + $signed(word_am[2*SW-1:SW]);
        pre_bi     <= $signed(word_b[SW-1:0]) + $signed(word_bm[SW-1:0]);
        pre_bq     <= $signed(word_b[2*SW-1:SW]) + $signed(word_bm[2*SW-1:SW]);
        pre_coef_a <= coef_q[tap_a];
        pre_coef_b <= coef_q[tap_b];
      end
      mul_valid <= pre_valid;
      mul_first <= pre_first;
      mul_last  <= pre_last;
      if (pre_valid) begin
        mul_ai <= pre_ai * pre_coef_a;
        mul_aq <= pre_aq * pre_coef_a;
        mul_bi <= pre_bi * pre_coef_b;
        mul_bq <= pre_bq * pre_coef_b;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_i_q    <= {ACC_W{1'b0}};
      acc_q_q    <= {ACC_W{1'b0}};
      acc_last_q <= 1'b0;
    end else if (!hold) begin
      acc_last_q <= mul_valid & mul_last;
      if (mul_valid) begin
        acc_i_q <= (mul_first ? $signed({ACC_W{1'b0}}) : acc_i_q) + mul_ai + mul_bi;
        acc_q_q <= (mul_first ? $signed({ACC_W{1'b0}}) : acc_q_q) + mul_aq + mul_bq;
      end
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================
  function signed [SW-1:0] round_sat;
    input signed [ACC_W-1:0] acc;
    reg signed [ACC_W-1:0] rounded;
    begin
      rounded = (acc + (42'sd1 <<< 14)) >>> 15;
      if (rounded > OUT_MAX) round_sat = OUT_MAX[SW-1:0];
      else if (rounded < OUT_MIN) round_sat = OUT_MIN[SW-1:0];
      else round_sat = rounded[SW-1:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_i     <= {SW{1'b0}};
      out_q     <= {SW{1'b0}};
    end else begin
      if (acc_last_q && (!out_valid || out_ready)) begin
        out_valid <= 1'b1;
        out_i     <= round_sat(acc_i_q);
        out_q     <= round_sat(acc_q_q);
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

endmodule
