// ============================================================================
// bol_fft_mem.v : four bank pairs of working memory
// ============================================================================
// RAM r is bank r % 4 of pair half r / 4.
module bol_fft_mem #(
    parameter DEPTH = 1024,
    parameter WIDTH = 32
) (
    input  wire                       clk,
    input  wire [                7:0] ce,
    input  wire [                7:0] we,
    input  wire [8*$clog2(DEPTH)-1:0] addr,
    input  wire [        8*WIDTH-1:0] wdata,
    output wire [        8*WIDTH-1:0] rdata
);

  localparam AW = $clog2(DEPTH);

  genvar ram;
  generate
    for (ram = 0; ram < 8; ram = ram + 1) begin : g_ram
      bol_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .ce   (ce[ram]),
          .we   (we[ram]),
          .addr (addr[ram*AW+:AW]),
          .wdata(wdata[ram*WIDTH+:WIDTH]),
          .rdata(rdata[ram*WIDTH+:WIDTH])
      );
    end
  endgenerate

endmodule
