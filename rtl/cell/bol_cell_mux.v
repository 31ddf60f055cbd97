// ============================================================================
// bol_cell_mux.v : channel interleave onto the cell and L1 ports
// ============================================================================
module bol_cell_mux #(
    parameter NCH = 2
) (
    input wire clk,
    input wire rst_n,

    // channel cell streams
    input  wire [   NCH-1:0] in_valid,
    output wire [   NCH-1:0] in_ready,
    input  wire [NCH*48-1:0] in_data,
    input  wire [NCH*48-1:0] in_user,
    input  wire [   NCH-1:0] in_last,
    input  wire [   NCH-1:0] in_l1,

    // cells to the demapper
    output wire        cell_tvalid,
    input  wire        cell_tready,
    output wire [47:0] cell_tdata,
    output wire [47:0] cell_tuser,
    output wire [ 1:0] cell_tid,
    output wire        cell_tlast,

    // P2 and TPS cells to the L1 decoder
    output wire        l1_tvalid,
    input  wire        l1_tready,
    output wire [47:0] l1_tdata,
    output wire [47:0] l1_tuser,
    output wire [ 1:0] l1_tid,
    output wire        l1_tlast
);

  wire [NCH-1:0] cell_take;
  wire [NCH-1:0] l1_take;

  bol_cell_mux_port #(
      .NCH(NCH)
  ) u_cell_port (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid & ~in_l1),
      .in_take (cell_take),
      .in_data (in_data),
      .in_user (in_user),
      .in_last (in_last),
      .tvalid  (cell_tvalid),
      .tready  (cell_tready),
      .tdata   (cell_tdata),
      .tuser   (cell_tuser),
      .tid     (cell_tid),
      .tlast   (cell_tlast)
  );

  bol_cell_mux_port #(
      .NCH(NCH)
  ) u_l1_port (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid & in_l1),
      .in_take (l1_take),
      .in_data (in_data),
      .in_user (in_user),
      .in_last (in_last),
      .tvalid  (l1_tvalid),
      .tready  (l1_tready),
      .tdata   (l1_tdata),
      .tuser   (l1_tuser),
      .tid     (l1_tid),
      .tlast   (l1_tlast)
  );

  assign in_ready = cell_take | l1_take;

endmodule
