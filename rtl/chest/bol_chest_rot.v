// ============================================================================
// bol_chest_rot.v : pipelined CORDIC rotator for pilot observations
// ============================================================================
module bol_chest_rot #(
    parameter USER_W = 8
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     in_valid,
    input  wire signed [      15:0] in_re,
    input  wire signed [      15:0] in_im,
    input  wire        [      15:0] in_angle,
    input  wire        [USER_W-1:0] in_user,
    output reg                      out_valid,
    output reg signed  [      15:0] out_re,
    output reg signed  [      15:0] out_im,
    output reg         [USER_W-1:0] out_user
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  // Two guard bits below the input LSB and two above the CORDIC gain; the
  // angle carries two extra fraction bits (2*pi = 2^18).
  localparam STAGES = 14;
  localparam DW = 20;
  localparam AW = 18;
  localparam LAT = STAGES + 3;
  localparam [16:0] GAIN_INV = 17'd39797;  // 2^16 / 1.64676

  function [AW-1:0] atan_step;
    input integer step;
    begin
      case (step)
        0: atan_step = 18'd32768;
        1: atan_step = 18'd19344;
        2: atan_step = 18'd10221;
        3: atan_step = 18'd5188;
        4: atan_step = 18'd2604;
        5: atan_step = 18'd1303;
        6: atan_step = 18'd652;
        7: atan_step = 18'd326;
        8: atan_step = 18'd163;
        9: atan_step = 18'd81;
        10: atan_step = 18'd41;
        11: atan_step = 18'd20;
        12: atan_step = 18'd10;
        default: atan_step = 18'd5;
      endcase
    end
  endfunction

  // --------------------------------------------------------------------------
  // Quadrant step
  // --------------------------------------------------------------------------
  wire        [       1:0] quadrant = in_angle[15:14] + {1'b0, in_angle[13]};
  wire signed [    AW-1:0] residual = $signed({in_angle - {quadrant, 14'd0}, 2'b00});
  wire signed [    DW-1:0] re_ext = {{(DW - 18) {in_re[15]}}, in_re, 2'b00};
  wire signed [    DW-1:0] im_ext = {{(DW - 18) {in_im[15]}}, in_im, 2'b00};

  reg signed  [    DW-1:0] x_q                                                       [0:STAGES];
  reg signed  [    DW-1:0] y_q                                                       [0:STAGES];
  reg signed  [    AW-1:0] z_q                                                       [0:STAGES];
  reg         [     LAT:0] valid_q;
  reg         [USER_W-1:0] user_q                                                    [ 0:LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_q[0] <= {DW{1'b0}};
      y_q[0] <= {DW{1'b0}};
      z_q[0] <= {AW{1'b0}};
    end else begin
      z_q[0] <= residual;
      case (quadrant)
        2'd0: begin
          x_q[0] <= re_ext;
          y_q[0] <= im_ext;
        end
        2'd1: begin
          x_q[0] <= -im_ext;
          y_q[0] <= re_ext;
        end
        2'd2: begin
          x_q[0] <= -re_ext;
          y_q[0] <= -im_ext;
        end
        default: begin
          x_q[0] <= im_ext;
          y_q[0] <= -re_ext;
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Micro-rotations
  // --------------------------------------------------------------------------
  genvar step;
  generate
    for (step = 0; step < STAGES; step = step + 1) begin : g_step
      wire signed [DW-1:0] x_shift = x_q[step] >>> step;
      wire signed [DW-1:0] y_shift = y_q[step] >>> step;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          x_q[step+1] <= {DW{1'b0}};
          y_q[step+1] <= {DW{1'b0}};
          z_q[step+1] <= {AW{1'b0}};
        end else if (z_q[step] >= 0) begin
          x_q[step+1] <= x_q[step] - y_shift;
          y_q[step+1] <= y_q[step] + x_shift;
          z_q[step+1] <= z_q[step] - $signed(atan_step(step));
        end else begin
          x_q[step+1] <= x_q[step] + y_shift;
          y_q[step+1] <= y_q[step] - x_shift;
          z_q[step+1] <= z_q[step] + $signed(atan_step(step));
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Gain correction, rounding and saturation
  // --------------------------------------------------------------------------
  reg signed  [DW+17:0] re_prod_q;
  reg signed  [DW+17:0] im_prod_q;
  wire signed [DW+17:0] round_half = $signed({{(DW + 17) {1'b0}}, 1'b1}) <<< 17;
  wire signed [DW+17:0] re_round = (re_prod_q + round_half) >>> 18;
  wire signed [DW+17:0] im_round = (im_prod_q + round_half) >>> 18;

  function signed [15:0] saturate;
    input signed [DW+17:0] value;
    begin
      if (value > 32767) saturate = 16'sd32767;
      else if (value < -32768) saturate = -16'sd32768;
      else saturate = value[15:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_prod_q <= {(DW + 18) {1'b0}};
      im_prod_q <= {(DW + 18) {1'b0}};
      out_re    <= 16'sd0;
      out_im    <= 16'sd0;
    end else begin
      re_prod_q <= x_q[STAGES] * $signed({1'b0, GAIN_INV});
      im_prod_q <= y_q[STAGES] * $signed({1'b0, GAIN_INV});
      out_re    <= saturate(re_round);
      out_im    <= saturate(im_round);
    end
  end

  // --------------------------------------------------------------------------
  // Valid and user pipeline
  // --------------------------------------------------------------------------
  integer index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {(LAT + 1) {1'b0}};
      for (index = 0; index < LAT; index = index + 1) user_q[index] <= {USER_W{1'b0}};
    end else begin
      valid_q   <= {valid_q[LAT-1:0], in_valid};
      user_q[0] <= in_user;
      for (index = 1; index < LAT; index = index + 1) user_q[index] <= user_q[index-1];
    end
  end

  always @(*) begin
    out_valid = valid_q[LAT-1];
    out_user  = user_q[LAT-1];
  end

endmodule
