// ============================================================================
// bol_adc_iqimg.v : IQ loop steps from the image measurement
// ============================================================================
module bol_adc_iqimg #(
    parameter ACC_W = 46,
    parameter FRAC  = 40
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    enable,
    input  wire                    freeze,
    input  wire                    lock,
    input  wire                    restart,
    input  wire        [      3:0] shift_cfg,
    input  wire                    img_valid,
    input  wire                    img_use,
    input  wire        [      3:0] img_log2,
    input  wire signed [     15:0] img_re,
    input  wire signed [     15:0] img_im,
    output reg                     mode_q,
    output reg                     step_valid,
    output reg signed  [ACC_W-1:0] gain_step,
    output reg signed  [ACC_W-1:0] phase_step,
    output reg         [      4:0] shift_q
);

  localparam [4:0] SHIFT_MIN = 5'd3;
  localparam [4:0] HOLD_EXTRA = 5'd2;
  localparam [4:0] TRACK_BASE = 5'd12;
  localparam [4:0] START_BASE = 5'd16;
  localparam COUNT_W = 16;
  localparam ERR_FRAC = 15;

  // ==========================================================================
  // Mode
  // ==========================================================================
  // A report that passes the gate enters the image mode and one that fails
  // it returns the loop to the blind error. Reports count only in lock.
  wire take = img_valid && enable && lock && !freeze && !restart;
  wire enter = take && img_use && !mode_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mode_q <= 1'b0;
    else if (restart || !lock || !enable) mode_q <= 1'b0;
    else if (take) mode_q <= img_use;
  end

  // ==========================================================================
  // Gear, counted in reports
  // ==========================================================================
  // The start shift 16 - log2 N, at least 3, holds the jitter that the noise
  // of one report leaves near 52 dB below the signal at every size, because
  // a report over fewer pairs is noisier. The tracking shift is
  // CTL_IQ_SH + 12 - log2 N, at least the start shift, which keeps the time
  // constant of the blind loop within a factor of two at every size.
  wire [4:0] start_raw = START_BASE - {1'b0, img_log2};
  wire [4:0] start = (img_log2 > 4'd13) ? SHIFT_MIN : start_raw;
  wire [5:0] track_sum = {2'b00, shift_cfg} + {1'b0, TRACK_BASE};
  // the difference is used only where it is at least the start shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] track_raw = track_sum - {2'b00, img_log2};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] track = (track_sum < {2'b00, img_log2} + {1'b0, start}) ? start : track_raw[4:0];
  wire [4:0] hold = (shift_q == start) ? HOLD_EXTRA : 5'd0;
  wire [4:0] span_log2 = shift_q + hold;
  wire [COUNT_W:0] span = {{COUNT_W{1'b0}}, 1'b1} << span_log2;

  reg [COUNT_W:0] count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= SHIFT_MIN;
      count_q <= {(COUNT_W + 1) {1'b0}};
    end else if (enter) begin
      shift_q <= start;
      count_q <= {{COUNT_W{1'b0}}, 1'b1};
    end else if (take && img_use) begin
      if (shift_q > track) begin
        shift_q <= track;
        count_q <= {(COUNT_W + 1) {1'b0}};
      end else if (shift_q < track) begin
        if (count_q + 1'b1 == span) begin
          shift_q <= shift_q + 1'b1;
          count_q <= {(COUNT_W + 1) {1'b0}};
        end else begin
          count_q <= count_q + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Steps
  // ==========================================================================
  // The error is E[s^2] / E[|s|^2] in Q1.15, whose real part drives g and
  // whose imaginary part drives p, as the blind error does.
  wire [4:0] step_shift = enter ? start : shift_q;
  wire signed [ACC_W-1:0] err_re = $signed(
      {{(ACC_W - 16) {img_re[15]}}, img_re}
  ) <<< (FRAC - ERR_FRAC);
  wire signed [ACC_W-1:0] err_im = $signed(
      {{(ACC_W - 16) {img_im[15]}}, img_im}
  ) <<< (FRAC - ERR_FRAC);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
      gain_step  <= {ACC_W{1'b0}};
      phase_step <= {ACC_W{1'b0}};
    end else begin
      step_valid <= take && img_use;
      if (take) begin
        gain_step  <= err_re >>> step_shift;
        phase_step <= err_im >>> step_shift;
      end
    end
  end

endmodule
