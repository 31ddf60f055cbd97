// ============================================================================
// bol_p1_sincos.v : P1 shift phasor from the sine table
// ============================================================================
module bol_p1_sincos (
    input  wire       [ 9:0] phase,
    output reg signed [15:0] cos_out,
    output reg signed [15:0] sin_out
);

  wire [ 7:0] phase_low = phase[7:0];
  wire [ 8:0] addr_up = {1'b0, phase_low};
  wire [ 8:0] addr_down = 9'd256 - {1'b0, phase_low};
  wire [14:0] value_up;
  wire [14:0] value_down;

  bol_p1_sine_rom u_rom_up (
      .addr (addr_up),
      .value(value_up)
  );

  bol_p1_sine_rom u_rom_down (
      .addr (addr_down),
      .value(value_down)
  );

  // quadrant fold
  wire signed [15:0] up_pos = {1'b0, value_up};
  wire signed [15:0] down_pos = {1'b0, value_down};

  always @(*) begin
    case (phase[9:8])
      2'd0: begin
        cos_out = down_pos;
        sin_out = up_pos;
      end
      2'd1: begin
        cos_out = -up_pos;
        sin_out = down_pos;
      end
      2'd2: begin
        cos_out = -down_pos;
        sin_out = -up_pos;
      end
      default: begin
        cos_out = up_pos;
        sin_out = -down_pos;
      end
    endcase
  end

endmodule
