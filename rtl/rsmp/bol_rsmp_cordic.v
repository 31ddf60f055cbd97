// ============================================================================
// bol_rsmp_cordic.v : pipelined CORDIC derotator
// ============================================================================
module bol_rsmp_cordic (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               advance,
    input  wire               in_valid,
    input  wire signed [15:0] in_i,
    input  wire signed [15:0] in_q,
    input  wire        [23:0] in_phase,
    output wire               out_valid,
    output wire signed [17:0] out_i,
    output wire signed [17:0] out_q
);

  localparam NITER = 16;
  localparam CW = 22;
  localparam GUARD = 4;
  localparam ZW = 24;
  localparam OUT_MAX = 131071;
  localparam OUT_MIN = -131072;
  // 1/K for 16 iterations, unsigned Q0.17
  localparam signed [17:0] INV_GAIN = 18'sd79594;

  // atan(2^-i), 2*pi = 2^24
  function signed [ZW-1:0] atan_of;
    input integer stage;
    begin
      case (stage)
        0: atan_of = 24'd2097152;
        1: atan_of = 24'd1238021;
        2: atan_of = 24'd654136;
        3: atan_of = 24'd332050;
        4: atan_of = 24'd166669;
        5: atan_of = 24'd83416;
        6: atan_of = 24'd41718;
        7: atan_of = 24'd20860;
        8: atan_of = 24'd10430;
        9: atan_of = 24'd5215;
        10: atan_of = 24'd2608;
        11: atan_of = 24'd1304;
        12: atan_of = 24'd652;
        13: atan_of = 24'd326;
        14: atan_of = 24'd163;
        default: atan_of = 24'd81;
      endcase
    end
  endfunction

  // ==========================================================================
  // Quadrant
  // ==========================================================================
  // The sample is rotated by -phase. The nearest multiple of 90 degrees is
  // applied exactly and the residual, within 45 degrees, by the iterations.
  wire        [ZW-1:0] angle = -in_phase;
  // only the quadrant bits of the rounded angle are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [ZW-1:0] angle_round = angle + (24'd1 << (ZW - 3));
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [   1:0] quadrant = angle_round[ZW-1:ZW-2];
  wire signed [ZW-1:0] residual = angle - {quadrant, {(ZW - 2) {1'b0}}};
  wire signed [CW-1:0] ext_i = {{(CW - 16 - GUARD) {in_i[15]}}, in_i, {GUARD{1'b0}}};
  wire signed [CW-1:0] ext_q = {{(CW - 16 - GUARD) {in_q[15]}}, in_q, {GUARD{1'b0}}};

  reg signed  [CW-1:0] quad_i;
  reg signed  [CW-1:0] quad_q;

  always @(*) begin
    case (quadrant)
      2'd1: begin
        quad_i = -ext_q;
        quad_q = ext_i;
      end
      2'd2: begin
        quad_i = -ext_i;
        quad_q = -ext_q;
      end
      2'd3: begin
        quad_i = ext_q;
        quad_q = -ext_i;
      end
      default: begin
        quad_i = ext_i;
        quad_q = ext_q;
      end
    endcase
  end

  // ==========================================================================
  // Iterations
  // ==========================================================================
  reg                 stage_valid[0:NITER];
  reg signed [CW-1:0] stage_i    [0:NITER];
  reg signed [CW-1:0] stage_q    [0:NITER];
  reg signed [ZW-1:0] stage_z    [0:NITER];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid[0] <= 1'b0;
      stage_i[0]     <= {CW{1'b0}};
      stage_q[0]     <= {CW{1'b0}};
      stage_z[0]     <= {ZW{1'b0}};
    end else if (advance) begin
      stage_valid[0] <= in_valid;
      stage_i[0]     <= quad_i;
      stage_q[0]     <= quad_q;
      stage_z[0]     <= residual;
    end
  end

  genvar iter;
  generate
    for (iter = 0; iter < NITER; iter = iter + 1) begin : g_iter
      wire                 turn_up = ~stage_z[iter][ZW-1];
      wire signed [CW-1:0] shift_i = stage_i[iter] >>> iter;
      wire signed [CW-1:0] shift_q = stage_q[iter] >>> iter;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_valid[iter+1] <= 1'b0;
          stage_i[iter+1]     <= {CW{1'b0}};
          stage_q[iter+1]     <= {CW{1'b0}};
          stage_z[iter+1]     <= {ZW{1'b0}};
        end else if (advance) begin
          stage_valid[iter+1] <= stage_valid[iter];
          if (turn_up) begin
            stage_i[iter+1] <= stage_i[iter] - shift_q;
            stage_q[iter+1] <= stage_q[iter] + shift_i;
            stage_z[iter+1] <= stage_z[iter] - atan_of(iter);
          end else begin
            stage_i[iter+1] <= stage_i[iter] + shift_q;
            stage_q[iter+1] <= stage_q[iter] - shift_i;
            stage_z[iter+1] <= stage_z[iter] + atan_of(iter);
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Gain correction and rounding
  // ==========================================================================
  reg                  gain_valid;
  reg signed [CW+17:0] gain_i;
  reg signed [CW+17:0] gain_q;
  reg                  round_valid;
  reg signed [   17:0] round_i;
  reg signed [   17:0] round_q;

  localparam SHIFT = 17 + GUARD;

  function signed [17:0] round_sat;
    input signed [CW+17:0] value;
    reg signed [CW+17:0] rounded;
    begin
      rounded = (value + (40'sd1 <<< (SHIFT - 1))) >>> SHIFT;
      if (rounded > OUT_MAX) round_sat = OUT_MAX[17:0];
      else if (rounded < OUT_MIN) round_sat = OUT_MIN[17:0];
      else round_sat = rounded[17:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_valid  <= 1'b0;
      gain_i      <= {(CW + 18) {1'b0}};
      gain_q      <= {(CW + 18) {1'b0}};
      round_valid <= 1'b0;
      round_i     <= 18'sd0;
      round_q     <= 18'sd0;
    end else if (advance) begin
      gain_valid  <= stage_valid[NITER];
      gain_i      <= stage_i[NITER] * INV_GAIN;
      gain_q      <= stage_q[NITER] * INV_GAIN;
      round_valid <= gain_valid;
      round_i     <= round_sat(gain_i);
      round_q     <= round_sat(gain_q);
    end
  end

  assign out_valid = round_valid;
  assign out_i     = round_i;
  assign out_q     = round_q;

endmodule
