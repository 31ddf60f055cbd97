// ============================================================================
// bol_gi_rot.v : transform read rotator for the fractional carrier step
// ============================================================================
module bol_gi_rot #(
    parameter MAX_FFT_LOG2 = 15
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               restart,
    // fractional carrier step of bol_trk
    input  wire               step_valid,
    input  wire        [31:0] step_sidx,
    input  wire signed [15:0] step_frac,
    input  wire        [ 3:0] step_log2,
    input  wire        [31:0] ring_widx,
    // grant and data of the ring
    input  wire               rd_gnt,
    input  wire        [31:0] rd_sidx,
    input  wire               rd_p1,
    input  wire               rd_valid,
    input  wire        [95:0] rd_data,
    // transform read port
    output reg                rr_valid,
    output reg         [95:0] rr_data
);

  localparam LANES = 4;
  localparam SMP_W = 12;
  localparam D_W = MAX_FFT_LOG2 + 3;
  localparam REACH_LOG2 = MAX_FFT_LOG2 + 2;
  localparam [31:0] DISARM = (32'd2 << MAX_FFT_LOG2) + 32'd64;
  localparam STEP_W = 21;
  localparam LO_W = 9;
  localparam HI_W = D_W - LO_W;
  localparam PH_W = 31;
  localparam [3:0] LOG2_MIN = 4'd10;
  localparam [3:0] LOG2_MAX = 4'd15;
  localparam [PH_W-1:0] PH_HALF = 31'd1 << 18;
  localparam signed [28:0] ONE_HALF = 29'sd8192;
  localparam signed [14:0] OUT_MAX = 15'sd2047;
  localparam signed [14:0] OUT_MIN = -15'sd2048;

  // ==========================================================================
  // Step event, one per restart
  // ==========================================================================
  reg                      on_q;
  reg                      armed_q;
  reg         [      31:0] first_q                                                  [0:LANES-1];
  reg signed  [STEP_W-1:0] step_n_q;

  // The step is kept scaled to the size, so the phase of a sample is the
  // product with its distance, in turns of 2^31, for every size.
  wire        [       3:0] log2_lim = (step_log2 < LOG2_MIN) ? LOG2_MIN : step_log2;
  wire        [       3:0] step_sh = LOG2_MAX - log2_lim;
  wire signed [STEP_W-1:0] step_wide = {{(STEP_W - 16) {step_frac[15]}}, step_frac};

  // Once the writes are this far past the step index the ring holds no older
  // sample, so the rotation is disarmed. Left armed, a read 2^31 samples on
  // would see a positive distance again.
  wire        [      31:0] since_step = ring_widx - first_q[0];
  wire                     past_ring = !since_step[31] && (since_step > DISARM);

  integer                  q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_q <= 1'b0;
      armed_q <= 1'b0;
      step_n_q <= {STEP_W{1'b0}};
      for (q = 0; q < LANES; q = q + 1) first_q[q] <= 32'd0;
    end else if (restart) begin
      on_q <= 1'b0;
      armed_q <= 1'b0;
    end else if (step_valid && !on_q) begin
      on_q <= 1'b1;
      armed_q <= 1'b1;
      step_n_q <= step_wide <<< step_sh;
      for (q = 0; q < LANES; q = q + 1) first_q[q] <= step_sidx - q;
    end else if (past_ring) begin
      armed_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Phase of each lane
  // ==========================================================================
  // r0: read index
  reg [31:0] sidx_r0;
  reg        p1_r0;

  always @(posedge clk) begin
    if (rd_gnt) begin
      sidx_r0 <= rd_sidx;
      p1_r0   <= rd_p1;
    end
  end

  // r1: lanes older than the step index, the low partial product of the
  // phase and the high distance bits
  reg        [ PH_W-1:0] lo_r1      [0:LANES-1];
  reg        [ HI_W-1:0] hi_r1      [0:LANES-1];
  reg        [LANES-1:0] older_r1;

  // r2: phase, 4,096 steps a turn
  reg        [     11:0] ph_r2      [0:LANES-1];
  reg        [LANES-1:0] older_r2;

  // r3: magnitudes of the rotation phasor, Q1.14, and their signs
  reg        [     14:0] cos_r3     [0:LANES-1];
  reg        [     14:0] sin_r3     [0:LANES-1];
  reg        [LANES-1:0] cos_neg_r3;
  reg        [LANES-1:0] sin_neg_r3;

  // r2 and r3: ring samples beside the phase
  reg        [     95:0] data_r2;
  reg        [     95:0] data_r3;

  // r4: products with the magnitudes
  reg signed [     27:0] rc_r4      [0:LANES-1];
  reg signed [     27:0] is_r4      [0:LANES-1];
  reg signed [     27:0] rs_r4      [0:LANES-1];
  reg signed [     27:0] ic_r4      [0:LANES-1];
  reg        [LANES-1:0] cos_neg_r4;
  reg        [LANES-1:0] sin_neg_r4;

  reg        [      2:0] valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= 3'd0;
      rr_valid <= 1'b0;
    end else begin
      valid_q  <= {valid_q[1:0], rd_valid};
      rr_valid <= valid_q[2];
    end
  end

  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_lane
      wire [31:0] distance = first_q[j] - sidx_r0;
      // A P1 job removes the fraction that bol_p1 measured on the samples as
      // they were written, so its reads are never rotated. A read of the ring
      // never reaches 2^REACH_LOG2 samples before the step index.
      wire older = armed_q && !p1_r0 && (distance[31:REACH_LOG2] == 0) && (distance != 32'd0);

      // The phase product is split over r1 and r2, so that neither holds a
      // full multiply. Only its bits below one turn (2^31) are kept.
      wire [D_W-1:0] dist_low = distance[D_W-1:0];
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [STEP_W+LO_W:0] prod_lo = step_n_q * $signed({1'b0, dist_low[LO_W-1:0]});
      wire signed [STEP_W+HI_W:0] prod_hi = step_n_q * $signed({1'b0, hi_r1[j]});
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        lo_r1[j]    <= prod_lo[PH_W-1:0];
        hi_r1[j]    <= dist_low[D_W-1:LO_W];
        older_r1[j] <= older;
      end

      // phase rounded to 4,096 steps a turn
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PH_W-1:0] phase = {prod_hi[PH_W-LO_W-1:0], {LO_W{1'b0}}} + lo_r1[j] + PH_HALF;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        ph_r2[j]    <= phase[30:19];
        older_r2[j] <= older_r1[j];
      end

      wire [11:0] cos_idx = ph_r2[j] + 12'd1024;
      wire [14:0] sin_mag;
      wire [14:0] cos_mag;

      bol_sine u_sin (
          .sine_idx(ph_r2[j][10] ? 11'd1024 - {1'b0, ph_r2[j][9:0]} : {1'b0, ph_r2[j][9:0]}),
          .sine    (sin_mag)
      );

      bol_sine u_cos (
          .sine_idx(cos_idx[10] ? 11'd1024 - {1'b0, cos_idx[9:0]} : {1'b0, cos_idx[9:0]}),
          .sine    (cos_mag)
      );

      // a lane at or after the step index passes unchanged
      always @(posedge clk) begin
        cos_r3[j]     <= older_r2[j] ? cos_mag : 15'd16384;
        sin_r3[j]     <= older_r2[j] ? sin_mag : 15'd0;
        cos_neg_r3[j] <= older_r2[j] && cos_idx[11];
        sin_neg_r3[j] <= older_r2[j] && ph_r2[j][11];
      end

      // rotation by +phase
      wire signed [SMP_W-1:0] in_re = data_r3[24*j+:SMP_W];
      wire signed [SMP_W-1:0] in_im = data_r3[24*j+SMP_W+:SMP_W];

      always @(posedge clk) begin
        rc_r4[j]      <= in_re * $signed({1'b0, cos_r3[j]});
        is_r4[j]      <= in_im * $signed({1'b0, sin_r3[j]});
        rs_r4[j]      <= in_re * $signed({1'b0, sin_r3[j]});
        ic_r4[j]      <= in_im * $signed({1'b0, cos_r3[j]});
        cos_neg_r4[j] <= cos_neg_r3[j];
        sin_neg_r4[j] <= sin_neg_r3[j];
      end

      // signs of the phasor, rounded shift by the Q1.14 scale, then
      // saturation to the sample width
      wire signed [27:0] rc_s = cos_neg_r4[j] ? -rc_r4[j] : rc_r4[j];
      wire signed [27:0] ic_s = cos_neg_r4[j] ? -ic_r4[j] : ic_r4[j];
      wire signed [27:0] is_s = sin_neg_r4[j] ? -is_r4[j] : is_r4[j];
      wire signed [27:0] rs_s = sin_neg_r4[j] ? -rs_r4[j] : rs_r4[j];
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [28:0] re_sum = rc_s - is_s + ONE_HALF;
      wire signed [28:0] im_sum = rs_s + ic_s + ONE_HALF;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [14:0] re_sh = re_sum[28:14];
      wire signed [14:0] im_sh = im_sum[28:14];
      wire signed [SMP_W-1:0] re_out = (re_sh > OUT_MAX) ? OUT_MAX[SMP_W-1:0]
                                     : (re_sh < OUT_MIN) ? OUT_MIN[SMP_W-1:0] : re_sh[SMP_W-1:0];
      wire signed [SMP_W-1:0] im_out = (im_sh > OUT_MAX) ? OUT_MAX[SMP_W-1:0]
                                     : (im_sh < OUT_MIN) ? OUT_MIN[SMP_W-1:0] : im_sh[SMP_W-1:0];

      always @(posedge clk) begin
        rr_data[24*j+:24] <= {im_out, re_out};
      end
    end
  endgenerate

  always @(posedge clk) begin
    data_r2 <= rd_data;
    data_r3 <= data_r2;
  end

endmodule
