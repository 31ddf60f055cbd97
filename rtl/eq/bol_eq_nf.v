// ============================================================================
// bol_eq_nf.v : noise factor of a symbol, causal transient
// ============================================================================
module bol_eq_nf (
    input wire clk,
    input wire rst_n,

    // symbol start
    input wire        start,
    input wire        parity,
    input wire [15:0] base_factor,
    input wire        transient,
    input wire        dvbt,
    input wire [ 3:0] alpha,
    input wire [ 4:0] dy,
    input wire [11:0] data_index,

    output reg        factor_wr,
    output reg        factor_parity,
    output reg [15:0] factor
);

  localparam FRAC = 17;
  localparam MANT_W = FRAC + 1;
  localparam POW_W = 13;
  localparam X_W = MANT_W + 17;
  localparam Y_W = 36;
  localparam MSB_W = 6;
  localparam [MANT_W-1:0] ONE = 18'd131072;
  localparam [15:0] FACTOR_ONE = 16'h8000;

  // ==========================================================================
  // Recursion constants
  // ==========================================================================
  // q = (1 - 2^-alpha)^2 is the decay of the excess noise of a column per
  // observation, and 1 - q = 2^(1 - alpha) - 2^(-2 alpha). Both are exact
  // in Q1.17 up to alpha 8, and alpha 0 (no memory) gives q = 0.
  wire [MANT_W:0] two_beta = {ONE, 1'b0} >> alpha;
  wire [MANT_W:0] beta_square = {1'b0, ONE} >> {alpha, 1'b0};
  wire [MANT_W:0] one_minus_q = two_beta - beta_square;
  wire [MANT_W-1:0] decay = ONE - one_minus_q[MANT_W-1:0];

  // observations per column phase since the frame start
  reg [2:0] dy_log2;

  always @(*) begin
    case (dy)
      5'd2:    dy_log2 = 3'd1;
      5'd4:    dy_log2 = 3'd2;
      5'd8:    dy_log2 = 3'd3;
      5'd16:   dy_log2 = 3'd4;
      default: dy_log2 = 3'd0;
    endcase
  end

  wire [12:0] observed = {1'b0, data_index} + 13'd1;
  wire [12:0] rounds_all = observed >> dy_log2;

  // A DVB-T column is loaded by its first observation, not seeded from a P2
  // estimate, so every phase counts one observation less. Before each phase
  // has been observed once the symbol takes the count of data symbol Dy - 1.
  wire unseen = dvbt && (rounds_all == 13'd0);
  wire [12:0] rounds = (dvbt && !unseen) ? rounds_all - 13'd1 : rounds_all;
  wire [4:0] extra = unseen ? 5'd0 : observed[4:0] & ((5'd1 << dy_log2) - 5'd1);

  // ==========================================================================
  // q^rounds, one bit of the exponent a cycle
  // ==========================================================================
  reg busy_q;
  reg [3:0] step_q;
  reg [POW_W-1:0] exp_q;
  reg [MANT_W-1:0] base_q;
  reg [MANT_W-1:0] power_q;
  reg [MANT_W-1:0] share_q;
  reg [3:0] alpha_q;
  reg [15:0] factor_q;
  reg parity_q;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*MANT_W-1:0] power_product = power_q * base_q;
  wire [2*MANT_W-1:0] base_square = base_q * base_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire pow_done = busy_q && (step_q == POW_W[3:0]);

  // share of the phases observed once more than the rest, times (1 - q)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MANT_W+5:0] share_full = one_minus_q * extra;
  wire [MANT_W+5:0] share = share_full >> dy_log2;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      step_q   <= 4'd0;
      exp_q    <= {POW_W{1'b0}};
      base_q   <= {MANT_W{1'b0}};
      power_q  <= {MANT_W{1'b0}};
      share_q  <= {MANT_W{1'b0}};
      alpha_q  <= 4'd0;
      factor_q <= 16'd0;
      parity_q <= 1'b0;
    end else if (start && transient) begin
      busy_q   <= 1'b1;
      step_q   <= 4'd0;
      exp_q    <= rounds;
      base_q   <= decay;
      power_q  <= ONE;
      share_q  <= share[MANT_W-1:0];
      alpha_q  <= alpha;
      factor_q <= base_factor;
      parity_q <= parity;
    end else if (busy_q) begin
      if (pow_done) begin
        busy_q <= 1'b0;
      end else begin
        step_q <= step_q + 4'd1;
        exp_q  <= exp_q >> 1;
        base_q <= base_square[FRAC+:MANT_W];
        if (exp_q[0]) power_q <= power_product[FRAC+:MANT_W];
      end
    end
  end

  // ==========================================================================
  // Excess gain and corrected factor
  // ==========================================================================
  // The mean noise gain of the columns exceeds the steady state by
  // X = 2 (2^alpha - 1) q^m (1 - (r / Dy)(1 - q)) in units of the steady
  // state, so the factor becomes c / (1 + (1 - c) X).
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MANT_W-1:0] unshared = ONE - share_q;
  wire [2*MANT_W-1:0] weighted_full = power_q * unshared;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MANT_W-1:0] weighted_s1;
  reg valid_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weighted_s1 <= {MANT_W{1'b0}};
      valid_s1    <= 1'b0;
    end else begin
      weighted_s1 <= weighted_full[FRAC+:MANT_W];
      valid_s1    <= pow_done;
    end
  end

  wire [X_W-1:0] weighted_wide = {{(X_W - MANT_W) {1'b0}}, weighted_s1};
  reg [X_W-1:0] excess_s2;
  reg valid_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excess_s2 <= {X_W{1'b0}};
      valid_s2  <= 1'b0;
    end else begin
      excess_s2 <= (weighted_wide << (alpha_q + 4'd1)) - (weighted_wide << 1);
      valid_s2  <= valid_s1;
    end
  end

  wire [15:0] factor_gap = FACTOR_ONE - factor_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [X_W+15:0] excess_product = excess_s2 * factor_gap;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [Y_W-1:0] denom_s3;
  reg valid_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      denom_s3 <= {Y_W{1'b0}};
      valid_s3 <= 1'b0;
    end else begin
      denom_s3 <= {{(Y_W - MANT_W) {1'b0}}, ONE} + excess_product[15+:Y_W];
      valid_s3 <= valid_s2;
    end
  end

  // reciprocal of the denominator, seven stages
  wire [MSB_W-1:0] denom_msb;
  /* verilator lint_off UNUSEDSIGNAL */
  wire denom_zero;
  wire [17:0] denom_mant;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [17:0] denom_recip;
  reg [6:0] valid_recip;

  bol_eq_recip #(
      .IN_W(Y_W)
  ) u_recip (
      .clk  (clk),
      .x    (denom_s3),
      .zero (denom_zero),
      .msb  (denom_msb),
      .mant (denom_mant),
      .recip(denom_recip)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_recip <= 7'd0;
    else valid_recip <= {valid_recip[5:0], valid_s3};
  end

  // The denominator is at least 1.0, so its leading one is at bit 17 or
  // above and the quotient c * recip * 2^-msb never exceeds c.
  reg [33:0] quotient_s11;
  reg [MSB_W-1:0] msb_s11;
  reg valid_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quotient_s11 <= 34'd0;
      msb_s11      <= {MSB_W{1'b0}};
      valid_s11    <= 1'b0;
    end else begin
      quotient_s11 <= factor_q * denom_recip;
      msb_s11      <= denom_msb;
      valid_s11    <= valid_recip[6];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [33:0] scaled = (quotient_s11 + (34'd1 << (msb_s11 - 6'd1))) >> msb_s11;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Factor write
  // ==========================================================================
  // A causal data symbol has its factor in place 27 cycles after its first
  // beat. Its first continual pilot reaches s6 no earlier than 35 cycles
  // after it, at carrier 9 with the narrowest spacing.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      factor_wr     <= 1'b0;
      factor_parity <= 1'b0;
      factor        <= 16'd0;
    end else if (start && !transient) begin
      factor_wr     <= 1'b1;
      factor_parity <= parity;
      factor        <= base_factor;
    end else if (valid_s11) begin
      factor_wr     <= 1'b1;
      factor_parity <= parity_q;
      factor        <= scaled[15:0];
    end else begin
      factor_wr <= 1'b0;
    end
  end

endmodule
