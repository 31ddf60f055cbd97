// ============================================================================
// bol_ram_sp_bb.v : RAM wrapper as a black box for proofs
// ============================================================================
(* blackbox *)
module bol_ram_sp #(
    parameter DEPTH = 1024,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);
endmodule
