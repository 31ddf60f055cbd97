// ============================================================================
// bol_p1_cordic.v : serial vectoring CORDIC, magnitude and angle
// ============================================================================
module bol_p1_cordic (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               vec_start,
    input  wire signed [26:0] vec_re,
    input  wire signed [26:0] vec_im,
    output reg                vec_done,
    output wire        [28:0] vec_mag,
    output wire        [15:0] vec_ang
);

  localparam XY_W = 30;
  localparam [3:0] ITER_LAST = 4'd15;
  localparam [15:0] ANGLE_PI = 16'h8000;

  // arctangent of 2^-i, 2 pi = 2^16
  function [15:0] atan_step;
    input [3:0] step;
    begin
      case (step)
        4'd0:    atan_step = 16'd8192;
        4'd1:    atan_step = 16'd4836;
        4'd2:    atan_step = 16'd2555;
        4'd3:    atan_step = 16'd1297;
        4'd4:    atan_step = 16'd651;
        4'd5:    atan_step = 16'd326;
        4'd6:    atan_step = 16'd163;
        4'd7:    atan_step = 16'd81;
        4'd8:    atan_step = 16'd41;
        4'd9:    atan_step = 16'd20;
        4'd10:   atan_step = 16'd10;
        4'd11:   atan_step = 16'd5;
        4'd12:   atan_step = 16'd3;
        4'd13:   atan_step = 16'd1;
        4'd14:   atan_step = 16'd1;
        default: atan_step = 16'd0;
      endcase
    end
  endfunction

  reg                    iter_busy;
  reg         [     3:0] iter_step;
  reg signed  [XY_W-1:0] iter_x;
  reg signed  [XY_W-1:0] iter_y;
  reg         [    15:0] iter_z;
  wire signed [XY_W-1:0] in_x = {{(XY_W - 27) {vec_re[26]}}, vec_re};
  wire signed [XY_W-1:0] in_y = {{(XY_W - 27) {vec_im[26]}}, vec_im};
  wire signed [XY_W-1:0] x_shift = iter_x >>> iter_step;
  wire signed [XY_W-1:0] y_shift = iter_y >>> iter_step;

  assign vec_mag = iter_x[28:0];
  assign vec_ang = iter_z;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iter_busy <= 1'b0;
      iter_step <= 4'd0;
      iter_x    <= {XY_W{1'b0}};
      iter_y    <= {XY_W{1'b0}};
      iter_z    <= 16'd0;
      vec_done  <= 1'b0;
    end else begin
      vec_done <= 1'b0;
      if (vec_start) begin
        // left half plane folded by a rotation of pi
        iter_busy <= 1'b1;
        iter_step <= 4'd0;
        iter_x    <= in_x[XY_W-1] ? -in_x : in_x;
        iter_y    <= in_x[XY_W-1] ? -in_y : in_y;
        iter_z    <= in_x[XY_W-1] ? ANGLE_PI : 16'd0;
      end else if (iter_busy) begin
        if (!iter_y[XY_W-1]) begin
          iter_x <= iter_x + y_shift;
          iter_y <= iter_y - x_shift;
          iter_z <= iter_z + atan_step(iter_step);
        end else begin
          iter_x <= iter_x - y_shift;
          iter_y <= iter_y + x_shift;
          iter_z <= iter_z - atan_step(iter_step);
        end
        iter_step <= iter_step + 4'd1;
        if (iter_step == ITER_LAST) begin
          iter_busy <= 1'b0;
          vec_done  <= 1'b1;
        end
      end
    end
  end

endmodule
