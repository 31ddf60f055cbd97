// ============================================================================
// bol_eq_cell.v : products, reciprocal and equalized cell
// ============================================================================
module bol_eq_cell #(
    parameter OUT_STAGE = 18
) (
    input wire clk,

    // beat taken from the pair queue
    input wire        inject,
    input wire [31:0] pair_y,
    input wire [31:0] pair_h,
    input wire [31:0] pair_yp,
    input wire [31:0] pair_h2p,
    input wire [ 1:0] pair_sign,

    // fields of the info pipeline
    input wire signed [15:0] ref_s0,
    input wire signed [ 5:0] ec_s1,
    input wire signed [ 5:0] eh_s1,
    input wire signed [ 5:0] ec_s9,
    input wire signed [ 5:0] eh_s9,

    // pilot residual inputs
    output reg signed [15:0] y_re_s3,
    output reg signed [15:0] y_im_s3,
    output reg signed [19:0] hq_re_s3,
    output reg signed [19:0] hq_im_s3,

    // |H|^2 for CSI
    output wire [17:0] p_mant_s14,
    output wire [ 4:0] p_msb_s14,
    output wire        p_zero_s15,

    // equalized cell, Q3.12
    output wire signed [15:0] x_re_s12,
    output wire signed [15:0] x_im_s12,
    output wire signed [15:0] x_re_out,
    output wire signed [15:0] x_im_out
);

  `include "bol_defs.vh"

  localparam P_W = 32;
  localparam Z_W = 34;
  localparam ZS_W = 21;
  localparam RES_W = 20;
  localparam [1:0] SIGN_PLUS = 2'd1;
  localparam [1:0] SIGN_MINUS = 2'd2;

  // ==========================================================================
  // s0: input register
  // ==========================================================================
  reg signed [FFT_W-1:0] y_re_s0, y_im_s0, h_re_s0, h_im_s0;
  reg signed [FFT_W-1:0] yp_re_s0, yp_im_s0, h2_re_s0, h2_im_s0;
  reg [1:0] sign_s0;

  always @(posedge clk) begin
    if (inject) begin
      y_re_s0  <= pair_y[15:0];
      y_im_s0  <= pair_y[31:16];
      h_re_s0  <= pair_h[15:0];
      h_im_s0  <= pair_h[31:16];
      yp_re_s0 <= pair_yp[15:0];
      yp_im_s0 <= pair_yp[31:16];
      h2_re_s0 <= pair_h2p[15:0];
      h2_im_s0 <= pair_h2p[31:16];
      sign_s0  <= pair_sign;
    end
  end

  genvar stage;

  // ==========================================================================
  // s1: products
  // ==========================================================================
  reg signed [2*FFT_W-1:0] hr2_s1, hi2_s1, a_s1, b_s1, c_s1, d_s1, hrr_s1, hir_s1;
  reg signed [2*FFT_W-1:0] gr2_s1, gi2_s1, e1_s1, e2_s1, f1_s1, f2_s1;
  reg [1:0] sign_s1;
  reg signed [FFT_W-1:0] y_re_s1, y_im_s1;

  always @(posedge clk) begin
    hr2_s1  <= h_re_s0 * h_re_s0;
    hi2_s1  <= h_im_s0 * h_im_s0;
    a_s1    <= y_re_s0 * h_re_s0;
    b_s1    <= y_im_s0 * h_im_s0;
    c_s1    <= y_im_s0 * h_re_s0;
    d_s1    <= y_re_s0 * h_im_s0;
    hrr_s1  <= h_re_s0 * ref_s0;
    gr2_s1  <= h2_re_s0 * h2_re_s0;
    gi2_s1  <= h2_im_s0 * h2_im_s0;
    e1_s1   <= h2_re_s0 * yp_re_s0;
    e2_s1   <= h2_im_s0 * yp_im_s0;
    f1_s1   <= h2_im_s0 * yp_re_s0;
    f2_s1   <= h2_re_s0 * yp_im_s0;
    sign_s1 <= sign_s0;
    hir_s1  <= h_im_s0 * ref_s0;
    y_re_s1 <= y_re_s0;
    y_im_s1 <= y_im_s0;
  end

  // ==========================================================================
  // s2: |H|^2, Y conj(H), H ref
  // ==========================================================================
  reg [P_W-1:0] p_s2;
  reg signed [Z_W-1:0] zr_s2, zi_s2;
  reg signed [2*FFT_W-1:0] hq_re_s2, hq_im_s2;
  reg signed [7:0] nsh_s2;
  reg signed [FFT_W-1:0] y_re_s2, y_im_s2;

  // |H|^2 + |H2'|^2 reaches 2^32 only with four full-scale parts
  wire [P_W+1:0] p_sum = {2'd0, hr2_s1[P_W-1:0]} + {2'd0, hi2_s1[P_W-1:0]}
                       + {2'd0, gr2_s1[P_W-1:0]} + {2'd0, gi2_s1[P_W-1:0]};
  wire signed [Z_W-1:0] z_re_siso = {{2{a_s1[2*FFT_W-1]}}, a_s1} + {{2{b_s1[2*FFT_W-1]}}, b_s1};
  wire signed [Z_W-1:0] z_im_siso = {{2{c_s1[2*FFT_W-1]}}, c_s1} - {{2{d_s1[2*FFT_W-1]}}, d_s1};
  wire signed [Z_W-1:0] z_re_pair = {{2{e1_s1[2*FFT_W-1]}}, e1_s1} + {{2{e2_s1[2*FFT_W-1]}}, e2_s1};
  wire signed [Z_W-1:0] z_im_pair = {{2{f1_s1[2*FFT_W-1]}}, f1_s1} - {{2{f2_s1[2*FFT_W-1]}}, f2_s1};

  always @(posedge clk) begin
    p_s2 <= (|p_sum[P_W+1:P_W]) ? {P_W{1'b1}} : p_sum[P_W-1:0];
    // Alamouti: A adds H2' conj(Y'), B subtracts it
    case (sign_s1)
      SIGN_PLUS: begin
        zr_s2 <= z_re_siso + z_re_pair;
        zi_s2 <= z_im_siso + z_im_pair;
      end
      SIGN_MINUS: begin
        zr_s2 <= z_re_siso - z_re_pair;
        zi_s2 <= z_im_siso - z_im_pair;
      end
      default: begin
        zr_s2 <= z_re_siso;
        zi_s2 <= z_im_siso;
      end
    endcase
    hq_re_s2 <= hrr_s1;
    hq_im_s2 <= hir_s1;
    nsh_s2   <= 8'sd14 + {{2{ec_s1[EXP_W-1]}}, ec_s1} - {{2{eh_s1[EXP_W-1]}}, eh_s1};
    y_re_s2  <= y_re_s1;
    y_im_s2  <= y_im_s1;
  end

  // ==========================================================================
  // s3: H ref in cell units
  // ==========================================================================
  function signed [RES_W-1:0] align;
    input signed [2*FFT_W-1:0] value;
    input signed [7:0] shift;
    reg signed [55:0] wide;
    reg [5:0] amount;
    reg [5:0] negated;
    begin
      negated = 6'd0 - shift[5:0];
      if (shift >= 0) begin
        amount = (shift > 8'sd40) ? 6'd40 : shift[5:0];
        wide = ($signed({{24{value[2*FFT_W-1]}}, value}) + ((56'sd1 <<< amount) >>> 1)) >>> amount;
      end else begin
        amount = (shift < -8'sd16) ? 6'd16 : negated;
        wide   = $signed({{24{value[2*FFT_W-1]}}, value}) <<< amount;
      end
      if (wide > $signed({{(56 - RES_W + 1) {1'b0}}, {(RES_W - 1) {1'b1}}}))
        align = {1'b0, {(RES_W - 1) {1'b1}}};
      else if (wide < -$signed({{(56 - RES_W + 1) {1'b0}}, {(RES_W - 1) {1'b1}}}))
        align = {1'b1, {(RES_W - 2) {1'b0}}, 1'b1};
      else align = wide[RES_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    hq_re_s3 <= align(hq_re_s2, nsh_s2);
    hq_im_s3 <= align(hq_im_s2, nsh_s2);
    y_re_s3  <= y_re_s2;
    y_im_s3  <= y_im_s2;
  end

  // ==========================================================================
  // Reciprocal of |H|^2
  // ==========================================================================
  wire p_zero_s9;
  wire [4:0] p_msb_s9;
  wire [17:0] p_mant_s9;
  wire [17:0] p_recip_s9;

  bol_eq_recip #(
      .IN_W(P_W)
  ) u_recip_h (
      .clk  (clk),
      .x    (p_s2),
      .zero (p_zero_s9),
      .msb  (p_msb_s9),
      .mant (p_mant_s9),
      .recip(p_recip_s9)
  );

  // ==========================================================================
  // s3 to s9: Y conj(H) delay
  // ==========================================================================
  reg signed [Z_W-1:0] zr_q[3:9];
  reg signed [Z_W-1:0] zi_q[3:9];

  always @(posedge clk) begin
    zr_q[3] <= zr_s2;
    zi_q[3] <= zi_s2;
  end

  generate
    for (stage = 4; stage <= 9; stage = stage + 1) begin : g_zdelay
      always @(posedge clk) begin
        zr_q[stage] <= zr_q[stage-1];
        zi_q[stage] <= zi_q[stage-1];
      end
    end
  endgenerate

  // ==========================================================================
  // s10: Y conj(H) scaled to the reciprocal
  // ==========================================================================
  wire [4:0] zshift = (p_msb_s9 > 5'd15) ? p_msb_s9 - 5'd15 : 5'd0;
  wire [4:0] msb_lim = (p_msb_s9 > 5'd15) ? 5'd15 : p_msb_s9;

  function signed [ZS_W-1:0] zscale;
    input signed [Z_W-1:0] value;
    input [4:0] shift;
    reg signed [Z_W:0] wide;
    reg signed [Z_W:0] half;
    begin
      half = $signed({{Z_W{1'b0}}, 1'b1} << shift) >>> 1;
      wide = ($signed({value[Z_W-1], value}) + half) >>> shift;
      if (wide > $signed({{(Z_W - ZS_W + 2) {1'b0}}, {(ZS_W - 1) {1'b1}}}))
        zscale = {1'b0, {(ZS_W - 1) {1'b1}}};
      else if (wide < -$signed({{(Z_W - ZS_W + 2) {1'b0}}, {(ZS_W - 1) {1'b1}}}))
        zscale = {1'b1, {(ZS_W - 2) {1'b0}}, 1'b1};
      else zscale = wide[ZS_W-1:0];
    end
  endfunction

  reg signed [ZS_W-1:0] zs_re_s10, zs_im_s10;
  reg [17:0] recip_s10;
  reg signed [7:0] xshift_s10;
  reg p_zero_q[10:15];
  reg [4:0] p_msb_q[10:14];
  reg [17:0] p_mant_q[10:14];

  always @(posedge clk) begin
    zs_re_s10 <= zscale(zr_q[9], zshift);
    zs_im_s10 <= zscale(zi_q[9], zshift);
    recip_s10 <= p_recip_s9;
    xshift_s10 <= 8'sd5 + $signed(
        {3'd0, msb_lim}
    ) + {{2{eh_s9[EXP_W-1]}}, eh_s9} - {{2{ec_s9[EXP_W-1]}}, ec_s9};
    p_zero_q[10] <= p_zero_s9;
    p_msb_q[10] <= p_msb_s9;
    p_mant_q[10] <= p_mant_s9;
  end

  generate
    for (stage = 11; stage <= 14; stage = stage + 1) begin : g_pdelay
      always @(posedge clk) begin
        p_zero_q[stage] <= p_zero_q[stage-1];
        p_msb_q[stage]  <= p_msb_q[stage-1];
        p_mant_q[stage] <= p_mant_q[stage-1];
      end
    end
  endgenerate

  always @(posedge clk) p_zero_q[15] <= p_zero_q[14];

  // ==========================================================================
  // s11: times the reciprocal
  // ==========================================================================
  reg signed [ZS_W+18:0] xr_s11, xi_s11;
  reg signed  [ 7:0] xshift_s11;
  wire signed [18:0] recip_signed = {1'b0, recip_s10};

  always @(posedge clk) begin
    xr_s11     <= zs_re_s10 * recip_signed;
    xi_s11     <= zs_im_s10 * recip_signed;
    xshift_s11 <= xshift_s10;
  end

  // ==========================================================================
  // s12: equalized cell, Q3.12
  // ==========================================================================
  localparam X_W = ZS_W + 19;

  function signed [CELL_W-1:0] cell_round;
    input signed [X_W-1:0] value;
    input signed [7:0] shift;
    reg signed [X_W+16:0] wide;
    reg [5:0] amount;
    reg [5:0] negated;
    reg signed [X_W+16:0] half;
    begin
      negated = 6'd0 - shift[5:0];
      if (shift >= 0) begin
        amount = (shift > 8'sd45) ? 6'd45 : shift[5:0];
        half   = $signed({{(X_W + 16) {1'b0}}, 1'b1} << amount) >>> 1;
        wide   = ($signed({{17{value[X_W-1]}}, value}) + half) >>> amount;
      end else begin
        amount = (shift < -8'sd16) ? 6'd16 : negated;
        wide   = $signed({{17{value[X_W-1]}}, value}) <<< amount;
      end
      if (wide > $signed({{(X_W + 17 - CELL_W + 1) {1'b0}}, {(CELL_W - 1) {1'b1}}}))
        cell_round = {1'b0, {(CELL_W - 1) {1'b1}}};
      else if (wide < -$signed({{(X_W + 17 - CELL_W + 1) {1'b0}}, {(CELL_W - 1) {1'b1}}}))
        cell_round = {1'b1, {(CELL_W - 2) {1'b0}}, 1'b1};
      else cell_round = wide[CELL_W-1:0];
    end
  endfunction

  reg signed [CELL_W-1:0] x_re_q[12:OUT_STAGE];
  reg signed [CELL_W-1:0] x_im_q[12:OUT_STAGE];

  always @(posedge clk) begin
    x_re_q[12] <= p_zero_q[11] ? {CELL_W{1'b0}} : cell_round(xr_s11, xshift_s11);
    x_im_q[12] <= p_zero_q[11] ? {CELL_W{1'b0}} : cell_round(xi_s11, xshift_s11);
  end

  generate
    for (stage = 13; stage <= OUT_STAGE; stage = stage + 1) begin : g_xdelay
      always @(posedge clk) begin
        x_re_q[stage] <= x_re_q[stage-1];
        x_im_q[stage] <= x_im_q[stage-1];
      end
    end
  endgenerate

  assign p_mant_s14 = p_mant_q[14];
  assign p_msb_s14  = p_msb_q[14];
  assign p_zero_s15 = p_zero_q[15];
  assign x_re_s12   = x_re_q[12];
  assign x_im_s12   = x_im_q[12];
  assign x_re_out   = x_re_q[OUT_STAGE];
  assign x_im_out   = x_im_q[OUT_STAGE];

endmodule
