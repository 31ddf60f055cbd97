// ============================================================================
// bol_adc_gear.v : loop gear of the DC and IQ correction
// ============================================================================
module bol_adc_gear #(
    parameter SHIFT_W    = 5,
    parameter COUNT_W    = 30,
    parameter SHIFT_BASE = 14,
    parameter SHIFT_ACQ  = 10,
    parameter SPAN_EXTRA = 0,
    parameter HOLD_EXTRA = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               enable,
    input  wire               freeze,
    input  wire               acquire,
    input  wire               settle,
    input  wire [        3:0] shift_cfg,
    input  wire               step,
    output reg  [SHIFT_W-1:0] shift_q
);

  localparam [SHIFT_W-1:0] ACQ = SHIFT_ACQ[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] HOLD = HOLD_EXTRA[SHIFT_W-1:0];

  reg  [COUNT_W-1:0] count_q;
  reg                started_in_lock_q;

  wire [SHIFT_W-1:0] shift_track = {1'b0, shift_cfg} + SHIFT_BASE[SHIFT_W-1:0];
  wire [SHIFT_W-1:0] hold = (shift_q == ACQ) ? HOLD : {SHIFT_W{1'b0}};
  wire [SHIFT_W-1:0] span_log2 = shift_q + SPAN_EXTRA[SHIFT_W-1:0] + hold;
  wire [COUNT_W-1:0] span = {{(COUNT_W - 1) {1'b0}}, 1'b1} << span_log2;
  wire               gear_down = (shift_q < shift_track) && (count_q == span);

  // A gear cleared while settle is high runs its law instead of settling,
  // until settle falls.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) started_in_lock_q <= 1'b0;
    else if (!settle) started_in_lock_q <= 1'b0;
    else if (!enable) started_in_lock_q <= 1'b1;
  end

  wire settle_now = settle && !started_in_lock_q && !freeze && (shift_q != shift_track);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= ACQ;
      count_q <= {COUNT_W{1'b0}};
    end else if (!enable) begin
      shift_q <= ACQ;
      count_q <= {COUNT_W{1'b0}};
    end else if ((shift_q > shift_track) || settle_now) begin
      shift_q <= shift_track;
      count_q <= {COUNT_W{1'b0}};
    end else if (step && !freeze && !acquire) begin
      if (gear_down) begin
        shift_q <= shift_q + 1'b1;
        count_q <= {COUNT_W{1'b0}};
      end else if (shift_q < shift_track) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

endmodule
