// ============================================================================
// bol_adc_hb.v : folded half-band decimator, 48 to 24 MS/s
// ============================================================================
module bol_adc_hb (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               reserve,
    output wire               room,
    input  wire               in_valid,
    input  wire signed [15:0] in_i,
    input  wire signed [15:0] in_q,
    output reg                out_valid,
    input  wire               out_ready,
    output reg signed  [15:0] out_i,
    output reg signed  [15:0] out_q
);

  // Signed operands are extended to the width of the result on purpose.
  /* verilator lint_off WIDTHEXPAND */

  // 15 taps, Q1.15, least-squares design for a 3.9 MHz passband
  localparam signed [15:0] COEF_0 = -16'sd61;
  localparam signed [15:0] COEF_2 = 16'sd486;
  localparam signed [15:0] COEF_4 = -16'sd2116;
  localparam signed [15:0] COEF_6 = 16'sd9884;
  localparam signed [15:0] COEF_7 = 16'sd16384;
  localparam NTAP = 15;
  localparam MID = (NTAP - 1) / 2;
  localparam NSTEP = 5;
  localparam BUF_LOG2 = 5;
  localparam BUF_N = 1 << BUF_LOG2;
  localparam PEND_MAX = 6;
  localparam ACC_W = 36;
  localparam SMP_MAX = 32767;
  localparam SMP_MIN = -32768;

  // ==========================================================================
  // Credit for samples in flight
  // ==========================================================================
  // A sample is reserved when it leaves the FIFO and retired in pairs when
  // an output is produced. Six in flight keep every sample that a running
  // job reads out of reach of the write pointer.
  reg  [2:0] pend_q;
  wire       job_done;

  assign room = (pend_q < PEND_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pend_q <= 3'd0;
    else pend_q <= pend_q + {2'b00, reserve} - {job_done, 1'b0};
  end

  // ==========================================================================
  // Sample buffer
  // ==========================================================================
  reg     [        31:0] buf_q     [0:BUF_N-1];
  reg     [BUF_LOG2-1:0] wr_idx_q;
  reg                    parity_q;
  reg     [         1:0] pairs_q;
  wire                   job_start;
  integer                buf_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (buf_index = 0; buf_index < BUF_N; buf_index = buf_index + 1) buf_q[buf_index] <= 32'd0;
      wr_idx_q <= {BUF_LOG2{1'b0}};
      parity_q <= 1'b0;
    end else if (in_valid) begin
      buf_q[wr_idx_q] <= {in_q, in_i};
      wr_idx_q        <= wr_idx_q + 1'b1;
      parity_q        <= ~parity_q;
    end
  end

  wire pair_done = in_valid & parity_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pairs_q <= 2'd0;
    else pairs_q <= pairs_q + {1'b0, pair_done} - {1'b0, job_start};
  end

  // ==========================================================================
  // Job sequencer
  // ==========================================================================
  reg                busy_q;
  reg [         2:0] step_q;
  reg [BUF_LOG2-1:0] base_q;

  assign job_start = ~busy_q & (pairs_q != 2'd0);
  wire issue = busy_q & (step_q != NSTEP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= 3'd0;
      base_q <= {{(BUF_LOG2 - 1) {1'b0}}, 1'b1};
    end else begin
      if (job_start) begin
        busy_q <= 1'b1;
        step_q <= 3'd0;
      end else if (issue) begin
        step_q <= step_q + 1'b1;
      end
      if (job_done) begin
        busy_q <= 1'b0;
        base_q <= base_q + 2'd2;
      end
    end
  end

  // tap pair of this step, newest sample at base
  reg [BUF_LOG2-1:0] tap_new;
  reg [BUF_LOG2-1:0] tap_old;
  reg signed [15:0] tap_coef;

  always @(*) begin
    tap_new  = base_q - {step_q[1:0], 1'b0};
    tap_old  = base_q - (NTAP - 1) + {step_q[1:0], 1'b0};
    tap_coef = COEF_7;
    case (step_q)
      3'd0: tap_coef = COEF_0;
      3'd1: tap_coef = COEF_2;
      3'd2: tap_coef = COEF_4;
      3'd3: tap_coef = COEF_6;
      default: begin
        tap_new  = base_q - MID;
        tap_coef = COEF_7;
      end
    endcase
  end

  wire                   centre = (step_q == NSTEP - 1);
  wire       [     31:0] word_new = buf_q[tap_new];
  wire       [     31:0] word_old = centre ? 32'd0 : buf_q[tap_old];

  // ==========================================================================
  // MAC pipeline
  // ==========================================================================
  reg                    pre_valid;
  reg                    pre_first;
  reg                    pre_last;
  reg signed [     16:0] pre_i;
  reg signed [     16:0] pre_q;
  reg signed [     15:0] pre_coef;
  reg                    mul_valid;
  reg                    mul_first;
  reg                    mul_last;
  reg signed [     32:0] mul_i;
  reg signed [     32:0] mul_q;
  reg signed [ACC_W-1:0] acc_i_q;
  reg signed [ACC_W-1:0] acc_q_q;
  reg                    result_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid <= 1'b0;
      pre_first <= 1'b0;
      pre_last  <= 1'b0;
      pre_i     <= 17'sd0;
      pre_q     <= 17'sd0;
      pre_coef  <= 16'sd0;
      mul_valid <= 1'b0;
      mul_first <= 1'b0;
      mul_last  <= 1'b0;
      mul_i     <= 33'sd0;
      mul_q     <= 33'sd0;
    end else begin
      pre_valid <= issue;
      pre_first <= issue & (step_q == 3'd0);
      pre_last  <= issue & centre;
      if (issue) begin
        pre_i    <= $signed(word_new[15:0]) + $signed(word_old[15:0]);
        pre_q    <= $signed(word_new[31:16]) + $signed(word_old[31:16]);
        pre_coef <= tap_coef;
      end
      mul_valid <= pre_valid;
      mul_first <= pre_first;
      mul_last  <= pre_last;
      if (pre_valid) begin
        mul_i <= pre_i * pre_coef;
        mul_q <= pre_q * pre_coef;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_i_q  <= {ACC_W{1'b0}};
      acc_q_q  <= {ACC_W{1'b0}};
      result_q <= 1'b0;
    end else begin
      if (mul_valid) begin
        acc_i_q <= (mul_first ? $signed({ACC_W{1'b0}}) : acc_i_q) + mul_i;
        acc_q_q <= (mul_first ? $signed({ACC_W{1'b0}}) : acc_q_q) + mul_q;
      end
      if (mul_valid && mul_last) result_q <= 1'b1;
      else if (job_done) result_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================
  function signed [15:0] round_sat;
    input signed [ACC_W-1:0] acc;
    reg signed [ACC_W-1:0] rounded;
    begin
      rounded = (acc + (36'sd1 <<< 14)) >>> 15;
      if (rounded > SMP_MAX) round_sat = SMP_MAX[15:0];
      else if (rounded < SMP_MIN) round_sat = SMP_MIN[15:0];
      else round_sat = rounded[15:0];
    end
  endfunction

  assign job_done = result_q & (~out_valid | out_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_i     <= 16'sd0;
      out_q     <= 16'sd0;
    end else begin
      if (job_done) begin
        out_valid <= 1'b1;
        out_i     <= round_sat(acc_i_q);
        out_q     <= round_sat(acc_q_q);
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

endmodule
