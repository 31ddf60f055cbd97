// ============================================================================
// bol_rsmp_farrow.v : cubic B-spline Farrow interpolator
// ============================================================================
module bol_rsmp_farrow (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               restart,
    input  wire        [47:0] step,
    input  wire               in_valid,
    output wire               in_ready,
    input  wire signed [17:0] in_i,
    input  wire signed [17:0] in_q,
    output reg                out_valid,
    input  wire               out_ready,
    output reg signed  [11:0] out_i,
    output reg signed  [11:0] out_q,
    output reg         [31:0] out_sidx
);

  // Signed operands are extended to the width of the result on purpose.
  /* verilator lint_off WIDTHEXPAND */

  localparam SW = 18;
  localparam CW = 24;
  localparam MU_W = 16;
  localparam FRAC_W = 44;
  localparam TIM_W = 48;
  localparam OUT_MAX = 2047;
  localparam OUT_MIN = -2048;
  // 1/96 in Q0.20: 1/6 of the B-spline scale and 1/16 to the output LSB
  localparam signed [15:0] OUT_SCALE = 16'sd10923;
  localparam OUT_SHIFT = 20;

  // ==========================================================================
  // Timing accumulator and window
  // ==========================================================================
  // The accumulator holds the position of the next output from the second
  // sample of the window, in input samples, unsigned Q4.44.
  reg  [TIM_W-1:0] tim_acc_q;
  reg  [ 2*SW-1:0] win_q                                                       [0:3];
  reg              busy_q;
  reg  [      3:0] stage_q;
  reg  [ MU_W-1:0] mu_q;
  wire             out_free;

  wire [TIM_W-1:0] one = {{(TIM_W - FRAC_W - 1) {1'b0}}, 1'b1, {FRAC_W{1'b0}}};
  wire             due = (tim_acc_q[TIM_W-1:FRAC_W] == 4'd0);

  assign in_ready = ~busy_q;
  wire accept = in_valid & in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_acc_q <= {TIM_W{1'b0}};
      mu_q      <= {MU_W{1'b0}};
      win_q[0]  <= {(2 * SW) {1'b0}};
      win_q[1]  <= {(2 * SW) {1'b0}};
      win_q[2]  <= {(2 * SW) {1'b0}};
      win_q[3]  <= {(2 * SW) {1'b0}};
    end else begin
      if (restart) begin
        tim_acc_q <= {TIM_W{1'b0}};
      end else if (accept) begin
        tim_acc_q <= due ? tim_acc_q + step - one : tim_acc_q - one;
        mu_q      <= tim_acc_q[FRAC_W-1-:MU_W];
      end
      if (accept) begin
        win_q[0] <= win_q[1];
        win_q[1] <= win_q[2];
        win_q[2] <= win_q[3];
        win_q[3] <= {in_q, in_i};
      end
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  // One input is taken at a time, and an output falls due for at most one
  // input in two because the step is at least 2.0.
  localparam ST_COEF = 4'd0;
  localparam ST_MUL3 = 4'd1;
  localparam ST_ADD2 = 4'd2;
  localparam ST_MUL2 = 4'd3;
  localparam ST_ADD1 = 4'd4;
  localparam ST_MUL1 = 4'd5;
  localparam ST_ADD0 = 4'd6;
  localparam ST_SCALE = 4'd7;
  localparam ST_OUT = 4'd8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      stage_q <= ST_COEF;
    end else if (accept) begin
      busy_q  <= due;
      stage_q <= ST_COEF;
    end else if (busy_q) begin
      if (stage_q == ST_OUT) begin
        if (out_free) busy_q <= 1'b0;
      end else begin
        stage_q <= stage_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Polynomial, 6 y = ((c3 mu + c2) mu + c1) mu + c0
  // ==========================================================================
  wire signed [SW-1:0] xm1_i = win_q[0][SW-1:0];
  wire signed [SW-1:0] x0_i = win_q[1][SW-1:0];
  wire signed [SW-1:0] x1_i = win_q[2][SW-1:0];
  wire signed [SW-1:0] x2_i = win_q[3][SW-1:0];
  wire signed [SW-1:0] xm1_q = win_q[0][2*SW-1:SW];
  wire signed [SW-1:0] x0_q = win_q[1][2*SW-1:SW];
  wire signed [SW-1:0] x1_q = win_q[2][2*SW-1:SW];
  wire signed [SW-1:0] x2_q = win_q[3][2*SW-1:SW];

  reg signed [CW-1:0] c0_i;
  reg signed [CW-1:0] c1_i;
  reg signed [CW-1:0] c2_i;
  reg signed [CW-1:0] c3_i;
  reg signed [CW-1:0] c0_q;
  reg signed [CW-1:0] c1_q;
  reg signed [CW-1:0] c2_q;
  reg signed [CW-1:0] c3_q;
  // the product keeps 24 bits above the mu fraction
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [CW+MU_W:0] prod_i;
  reg signed [CW+MU_W:0] prod_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [CW-1:0] horner_i;
  reg signed [CW-1:0] horner_q;
  reg signed [CW+15:0] scaled_i;
  reg signed [CW+15:0] scaled_q;

  wire signed [MU_W:0] mu_s = {1'b0, mu_q};
  wire signed [CW-1:0] prod_i_shift = prod_i[CW+MU_W-1:MU_W];
  wire signed [CW-1:0] prod_q_shift = prod_q[CW+MU_W-1:MU_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c0_i     <= {CW{1'b0}};
      c1_i     <= {CW{1'b0}};
      c2_i     <= {CW{1'b0}};
      c3_i     <= {CW{1'b0}};
      c0_q     <= {CW{1'b0}};
      c1_q     <= {CW{1'b0}};
      c2_q     <= {CW{1'b0}};
      c3_q     <= {CW{1'b0}};
      prod_i   <= {(CW + MU_W + 1) {1'b0}};
      prod_q   <= {(CW + MU_W + 1) {1'b0}};
      horner_i <= {CW{1'b0}};
      horner_q <= {CW{1'b0}};
      scaled_i <= {(CW + 16) {1'b0}};
      scaled_q <= {(CW + 16) {1'b0}};
    end else if (busy_q) begin
      case (stage_q)
        ST_COEF: begin
          c0_i <= xm1_i + (x0_i <<< 2) + x1_i;
          c1_i <= 3 * (x1_i - xm1_i);
          c2_i <= 3 * (xm1_i - (x0_i <<< 1) + x1_i);
          c3_i <= 3 * (x0_i - x1_i) + x2_i - xm1_i;
          c0_q <= xm1_q + (x0_q <<< 2) + x1_q;
          c1_q <= 3 * (x1_q - xm1_q);
          c2_q <= 3 * (xm1_q - (x0_q <<< 1) + x1_q);
          c3_q <= 3 * (x0_q - x1_q) + x2_q - xm1_q;
        end
        ST_MUL3: begin
          prod_i <= c3_i * mu_s;
          prod_q <= c3_q * mu_s;
        end
        ST_ADD2: begin
          horner_i <= prod_i_shift + c2_i;
          horner_q <= prod_q_shift + c2_q;
        end
        ST_MUL2, ST_MUL1: begin
          prod_i <= horner_i * mu_s;
          prod_q <= horner_q * mu_s;
        end
        ST_ADD1: begin
          horner_i <= prod_i_shift + c1_i;
          horner_q <= prod_q_shift + c1_q;
        end
        ST_ADD0: begin
          horner_i <= prod_i_shift + c0_i;
          horner_q <= prod_q_shift + c0_q;
        end
        ST_SCALE: begin
          scaled_i <= horner_i * OUT_SCALE;
          scaled_q <= horner_q * OUT_SCALE;
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================
  function signed [11:0] round_sat;
    input signed [CW+15:0] value;
    reg signed [CW+15:0] rounded;
    begin
      rounded = (value + (40'sd1 <<< (OUT_SHIFT - 1))) >>> OUT_SHIFT;
      if (rounded > OUT_MAX) round_sat = OUT_MAX[11:0];
      else if (rounded < OUT_MIN) round_sat = OUT_MIN[11:0];
      else round_sat = rounded[11:0];
    end
  endfunction

  assign out_free = ~out_valid | out_ready;
  wire emit = busy_q & (stage_q == ST_OUT) & out_free;

  // the index counts beats that left, and restarts only with the core reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_i     <= 12'sd0;
      out_q     <= 12'sd0;
      out_sidx  <= 32'd0;
    end else begin
      if (out_valid && out_ready) out_sidx <= out_sidx + 1'b1;
      if (emit) begin
        out_valid <= 1'b1;
        out_i     <= round_sat(scaled_i);
        out_q     <= round_sat(scaled_q);
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

endmodule
