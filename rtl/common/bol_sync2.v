// ============================================================================
// bol_sync2.v : two-flop synchronizer
// ============================================================================
// Each bit is synchronized on its own. A multi-bit bus may only pass here
// when at most one bit changes at a time (gray code).
module bol_sync2 #(
    parameter WIDTH = 1,
    parameter RESET_VALUE = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  reg [WIDTH-1:0] meta_q;
  reg [WIDTH-1:0] sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= RESET_VALUE[WIDTH-1:0];
      sync_q <= RESET_VALUE[WIDTH-1:0];
    end else begin
      meta_q <= d;
      sync_q <= meta_q;
    end
  end

  assign q = sync_q;

endmodule
