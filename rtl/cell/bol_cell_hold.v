// ============================================================================
// bol_cell_hold.v : one-cell hold for the symbol's last cell
// ============================================================================
module bol_cell_hold #(
    parameter WIDTH = 88
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush,
    input  wire             in_valid,
    input  wire             in_first,
    input  wire             in_last,
    input  wire [WIDTH-1:0] in_cell,
    output reg              hold_valid,
    output reg  [WIDTH-1:0] hold_cell,
    output wire             push,
    output wire             push_last
);

  reg  final_q;

  // the held cell closes its symbol when nothing of that symbol can follow
  wire close = final_q || in_first || (in_last && !in_valid);

  // a flush drops the held cell
  assign push      = hold_valid && !flush && (close || in_valid);
  assign push_last = close;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      final_q    <= 1'b0;
    end else if (flush) begin
      hold_valid <= 1'b0;
      final_q    <= 1'b0;
    end else if (in_valid) begin
      hold_valid <= 1'b1;
      final_q    <= in_last;
    end else if (push) begin
      hold_valid <= 1'b0;
      final_q    <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (in_valid) hold_cell <= in_cell;
  end

endmodule
