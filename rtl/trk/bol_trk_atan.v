// ============================================================================
// bol_trk_atan.v : serial CORDIC, argument and magnitude
// ============================================================================
// angle: 2 pi = 2^16. magnitude: sqrt(x^2 + y^2) times the CORDIC gain
// 1.6468. The inputs must stay below 2^30 in magnitude.
module bol_trk_atan (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire signed [31:0] x_in,
    input  wire signed [31:0] y_in,
    output reg                done,
    output reg signed  [15:0] angle,
    output reg         [31:0] magnitude
);

  localparam ITER = 18;
  localparam ANG_W = 21;

  // atan(2^-i) in units of 2 pi / 2^20, rounded
  function [ANG_W-1:0] atan_step;
    input [4:0] index;
    begin
      case (index)
        5'd0:    atan_step = 21'd131072;
        5'd1:    atan_step = 21'd77376;
        5'd2:    atan_step = 21'd40884;
        5'd3:    atan_step = 21'd20753;
        5'd4:    atan_step = 21'd10417;
        5'd5:    atan_step = 21'd5213;
        5'd6:    atan_step = 21'd2607;
        5'd7:    atan_step = 21'd1304;
        5'd8:    atan_step = 21'd652;
        5'd9:    atan_step = 21'd326;
        5'd10:   atan_step = 21'd163;
        5'd11:   atan_step = 21'd81;
        5'd12:   atan_step = 21'd41;
        5'd13:   atan_step = 21'd20;
        5'd14:   atan_step = 21'd10;
        5'd15:   atan_step = 21'd5;
        5'd16:   atan_step = 21'd3;
        default: atan_step = 21'd1;
      endcase
    end
  endfunction

  reg signed [32:0] x_q;
  reg signed [32:0] y_q;
  reg signed [ANG_W-1:0] z_q;
  reg [4:0] iter_q;
  reg busy_q;
  reg final_q;

  wire signed [32:0] x_shift = x_q >>> iter_q;
  wire signed [32:0] y_shift = y_q >>> iter_q;
  wire signed [ANG_W-1:0] step = $signed(atan_step(iter_q));
  wire signed [ANG_W-1:0] z_round = z_q + 21'sd8;
  wire unused_ok = &{1'b0, z_round[ANG_W-1], z_round[3:0], x_q[32]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_q       <= 33'sd0;
      y_q       <= 33'sd0;
      z_q       <= {ANG_W{1'b0}};
      iter_q    <= 5'd0;
      busy_q    <= 1'b0;
      final_q   <= 1'b0;
      done      <= 1'b0;
      angle     <= 16'sd0;
      magnitude <= 32'd0;
    end else begin
      done <= 1'b0;
      if (start) begin
        // left half plane: turn by pi first
        if (x_in < 0) begin
          x_q <= -{x_in[31], x_in};
          y_q <= -{y_in[31], y_in};
          z_q <= 21'sh80000;
        end else begin
          x_q <= {x_in[31], x_in};
          y_q <= {y_in[31], y_in};
          z_q <= {ANG_W{1'b0}};
        end
        iter_q <= 5'd0;
        busy_q <= 1'b1;
      end else if (busy_q) begin
        if (y_q > 0) begin
          x_q <= x_q + y_shift;
          y_q <= y_q - x_shift;
          z_q <= z_q + step;
        end else begin
          x_q <= x_q - y_shift;
          y_q <= y_q + x_shift;
          z_q <= z_q - step;
        end
        if (iter_q == ITER - 1) begin
          busy_q  <= 1'b0;
          final_q <= 1'b1;
        end
        iter_q <= iter_q + 5'd1;
      end
      if (final_q) begin
        final_q   <= 1'b0;
        done      <= 1'b1;
        angle     <= z_round[ANG_W-2:4];
        magnitude <= x_q[31:0];
      end
    end
  end

endmodule
