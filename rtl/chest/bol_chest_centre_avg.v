// ============================================================================
// bol_chest_centre_avg.v : running average of the centre-carrier line
// ============================================================================
module bol_chest_centre_avg #(
    parameter EXP_W  = 6,
    parameter MEAS_W = 19,
    parameter ACC_W  = 36,
    parameter FRAC   = 8
) (
    input wire       clk,
    input wire       rst_n,
    input wire       clear,
    input wire [3:0] cc_shift,

    input wire                     meas_valid,
    input wire                     meas_live,
    input wire                     meas_fresh,
    input wire                     meas_flush,
    input wire signed [MEAS_W-1:0] meas_re,
    input wire signed [MEAS_W-1:0] meas_im,
    input wire signed [ EXP_W-1:0] meas_exp,

    output wire                    done,
    output reg  signed [ACC_W-1:0] avg_re_q,
    output reg  signed [ACC_W-1:0] avg_im_q,
    output reg  signed [EXP_W-1:0] avg_exp_q,
    output reg                     avg_have_q
);

  localparam SH_MIN = -7;
  localparam SH_MAX = 8;

  reg [ 3:0] avg_gear_q;
  reg [15:0] avg_count_q;

  // ==========================================================================
  // Average at the reference exponent
  // ==========================================================================
  wire signed [EXP_W:0] meas_shift = meas_exp - avg_exp_q;
  wire meas_shift_ok = (meas_shift >= SH_MIN) && (meas_shift <= SH_MAX);
  wire meas_load = !avg_have_q || !meas_shift_ok || meas_flush;
  wire signed [ACC_W-1:0] meas_re_wide = {{(ACC_W - MEAS_W - FRAC) {meas_re[MEAS_W-1]}}, meas_re, {FRAC{1'b0}}};
  wire signed [ACC_W-1:0] meas_im_wide = {{(ACC_W - MEAS_W - FRAC) {meas_im[MEAS_W-1]}}, meas_im, {FRAC{1'b0}}};

  // A symbol of a higher exponent has a smaller mantissa, so its line is
  // shifted left to the reference.
  function signed [ACC_W-1:0] align;
    input signed [ACC_W-1:0] value;
    input signed [EXP_W:0] shift;
    begin
      if (shift[EXP_W]) align = value >>> (-shift);
      else align = value <<< shift;
    end
  endfunction

  // The measurement is aligned to the reference in a stage of its own
  reg signed [ACC_W-1:0] aligned_re_q;
  reg signed [ACC_W-1:0] aligned_im_q;
  reg signed [ACC_W-1:0] loaded_re_q;
  reg signed [ACC_W-1:0] loaded_im_q;
  reg signed [EXP_W-1:0] loaded_exp_q;
  reg aligned_load_q;
  reg aligned_fresh_q;
  reg aligned_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned_re_q    <= {ACC_W{1'b0}};
      aligned_im_q    <= {ACC_W{1'b0}};
      loaded_re_q     <= {ACC_W{1'b0}};
      loaded_im_q     <= {ACC_W{1'b0}};
      loaded_exp_q    <= {EXP_W{1'b0}};
      aligned_load_q  <= 1'b0;
      aligned_fresh_q <= 1'b0;
      aligned_valid_q <= 1'b0;
    end else begin
      aligned_re_q    <= align(meas_re_wide, meas_shift);
      aligned_im_q    <= align(meas_im_wide, meas_shift);
      loaded_re_q     <= meas_re_wide;
      loaded_im_q     <= meas_im_wide;
      loaded_exp_q    <= meas_exp;
      aligned_load_q  <= meas_load;
      aligned_fresh_q <= meas_fresh;
      aligned_valid_q <= meas_valid;
    end
  end

  // Difference to the average, then the gear shift and the add
  reg signed [ACC_W-1:0] diff_re_q;
  reg signed [ACC_W-1:0] diff_im_q;
  reg signed [ACC_W-1:0] held_re_q;
  reg signed [ACC_W-1:0] held_im_q;
  reg signed [EXP_W-1:0] held_exp_q;
  reg diff_load_q;
  reg diff_fresh_q;
  reg diff_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_re_q    <= {ACC_W{1'b0}};
      diff_im_q    <= {ACC_W{1'b0}};
      held_re_q    <= {ACC_W{1'b0}};
      held_im_q    <= {ACC_W{1'b0}};
      held_exp_q   <= {EXP_W{1'b0}};
      diff_load_q  <= 1'b0;
      diff_fresh_q <= 1'b0;
      diff_valid_q <= 1'b0;
    end else begin
      diff_re_q    <= aligned_re_q - avg_re_q;
      diff_im_q    <= aligned_im_q - avg_im_q;
      held_re_q    <= loaded_re_q;
      held_im_q    <= loaded_im_q;
      held_exp_q   <= loaded_exp_q;
      diff_load_q  <= aligned_load_q;
      diff_fresh_q <= aligned_fresh_q;
      diff_valid_q <= aligned_valid_q;
    end
  end

  reg signed [ACC_W-1:0] step_re_q;
  reg signed [ACC_W-1:0] step_im_q;
  reg signed [ACC_W-1:0] step_load_re_q;
  reg signed [ACC_W-1:0] step_load_im_q;
  reg signed [EXP_W-1:0] step_exp_q;
  reg step_load_q;
  reg step_fresh_q;
  reg step_valid_q;

  // A fresh measurement is taken as the second one after a load
  wire [3:0] fresh_shift = (cc_shift != 4'd0) ? 4'd1 : 4'd0;
  wire [3:0] fresh_gear = (cc_shift > 4'd2) ? 4'd2 : cc_shift;
  wire [3:0] step_shift = diff_fresh_q ? fresh_shift : avg_gear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_re_q      <= {ACC_W{1'b0}};
      step_im_q      <= {ACC_W{1'b0}};
      step_load_re_q <= {ACC_W{1'b0}};
      step_load_im_q <= {ACC_W{1'b0}};
      step_exp_q     <= {EXP_W{1'b0}};
      step_load_q    <= 1'b0;
      step_fresh_q   <= 1'b0;
      step_valid_q   <= 1'b0;
    end else begin
      step_re_q      <= diff_re_q >>> step_shift;
      step_im_q      <= diff_im_q >>> step_shift;
      step_load_re_q <= held_re_q;
      step_load_im_q <= held_im_q;
      step_exp_q     <= held_exp_q;
      step_load_q    <= diff_load_q;
      step_fresh_q   <= diff_fresh_q;
      step_valid_q   <= diff_valid_q;
    end
  end

  assign done = step_valid_q;

  // The gear rises when the count of measurements reaches 2^g, so the n-th
  // measurement is taken with a gain of 2^-ceil(log2 n).
  wire [15:0] gear_limit = 16'd1 << avg_gear_q;
  wire gear_up = (avg_gear_q < cc_shift) && ((avg_count_q + 1'b1) == gear_limit);
  wire measure_take = step_valid_q && meas_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_re_q    <= {ACC_W{1'b0}};
      avg_im_q    <= {ACC_W{1'b0}};
      avg_exp_q   <= {EXP_W{1'b0}};
      avg_have_q  <= 1'b0;
      avg_gear_q  <= 4'd0;
      avg_count_q <= 16'd0;
    end else if (clear) begin
      avg_re_q    <= {ACC_W{1'b0}};
      avg_im_q    <= {ACC_W{1'b0}};
      avg_have_q  <= 1'b0;
      avg_gear_q  <= 4'd0;
      avg_count_q <= 16'd0;
    end else if (measure_take) begin
      avg_have_q <= 1'b1;
      if (step_load_q) begin
        avg_gear_q  <= (cc_shift != 4'd0) ? 4'd1 : 4'd0;
        avg_count_q <= 16'd1;
        avg_re_q    <= step_load_re_q;
        avg_im_q    <= step_load_im_q;
        avg_exp_q   <= step_exp_q;
      end else if (step_fresh_q) begin
        avg_gear_q  <= fresh_gear;
        avg_count_q <= 16'd2;
        avg_re_q    <= avg_re_q + step_re_q;
        avg_im_q    <= avg_im_q + step_im_q;
      end else begin
        if (avg_gear_q < cc_shift) avg_count_q <= avg_count_q + 1'b1;
        if (gear_up) avg_gear_q <= avg_gear_q + 1'b1;
        else if (avg_gear_q > cc_shift) avg_gear_q <= cc_shift;
        avg_re_q <= avg_re_q + step_re_q;
        avg_im_q <= avg_im_q + step_im_q;
      end
    end
  end

endmodule
