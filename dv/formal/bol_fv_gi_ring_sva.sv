// ============================================================================
// bol_fv_gi_ring_sva.sv : ring read port properties as concurrent assertions
// ============================================================================
module bol_fv_gi_ring_sva #(
    parameter MAX_FFT_LOG2 = 15
) (
    input wire        clk,
    input wire        rst_n,
    input wire        wr_valid,
    input wire [31:0] wr_sidx,
    input wire [23:0] wr_data,
    input wire        mr_req,
    input wire [31:0] mr_sidx,
    input wire        mr_gnt,
    input wire        mr_valid,
    input wire [23:0] mr_data,
    input wire        rr_req,
    input wire [31:0] rr_sidx,
    input wire        rr_gnt,
    input wire        rr_valid,
    input wire [95:0] rr_data
);

  `include "bol_defs.vh"

  localparam IDX_W = MAX_FFT_LOG2 + 1;
  localparam SLOTS = 1 << IDX_W;

  // ==========================================================================
  // Reference ring
  // ==========================================================================
  logic [23:0] ring[SLOTS];
  logic        known[SLOTS];

  initial begin
    for (int s = 0; s < SLOTS; s++) known[s] = 1'b0;
  end

  always @(posedge clk) begin
    if (wr_valid) begin
      ring[wr_sidx[IDX_W-1:0]]  <= wr_data;
      known[wr_sidx[IDX_W-1:0]] <= 1'b1;
    end
  end

  function automatic logic [95:0] expect_of(input logic [31:0] start);
    for (int j = 0; j < 4; j++) begin
      logic [IDX_W-1:0] slot = start[IDX_W-1:0] + IDX_W'(j);
      expect_of[24*j+:24] = ring[slot];
    end
  endfunction

  function automatic logic [3:0] known_of(input logic [31:0] start);
    for (int j = 0; j < 4; j++) begin
      logic [IDX_W-1:0] slot = start[IDX_W-1:0] + IDX_W'(j);
      known_of[j] = known[slot];
    end
  endfunction

  wire [95:0] mr_expect = expect_of(mr_sidx);
  wire [95:0] rr_expect = expect_of(rr_sidx);
  wire [ 3:0] mr_known = known_of(mr_sidx);
  wire [ 3:0] rr_known = known_of(rr_sidx);

  // ==========================================================================
  // Grants
  // ==========================================================================
  mr_no_write : assert property (@(posedge clk) disable iff (!rst_n) mr_gnt |-> !wr_valid);
  rr_no_write : assert property (@(posedge clk) disable iff (!rst_n) rr_gnt |-> !wr_valid);
  one_read : assert property (@(posedge clk) disable iff (!rst_n) !(mr_gnt && rr_gnt));

  // ==========================================================================
  // Data exactly RING_RD_LAT cycles after the grant
  // ==========================================================================
  mr_latency : assert property (@(posedge clk) disable iff (!rst_n)
      ##RING_RD_LAT mr_valid == $past(mr_gnt, RING_RD_LAT));
  rr_latency : assert property (@(posedge clk) disable iff (!rst_n)
      ##RING_RD_LAT rr_valid == $past(rr_gnt, RING_RD_LAT));
  mr_sample : assert property (@(posedge clk) disable iff (!rst_n)
      mr_gnt && mr_known[0] |-> ##RING_RD_LAT mr_data == $past(mr_expect[23:0], RING_RD_LAT));
  rr_sample : assert property (@(posedge clk) disable iff (!rst_n)
      rr_gnt && (&rr_known) |-> ##RING_RD_LAT rr_data == $past(rr_expect, RING_RD_LAT));

endmodule

bind bol_gi_ring bol_fv_gi_ring_sva #(
    .MAX_FFT_LOG2(MAX_FFT_LOG2)
) u_fv_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_valid(wr_valid),
    .wr_sidx (wr_sidx),
    .wr_data (wr_data),
    .mr_req  (mr_req),
    .mr_sidx (mr_sidx),
    .mr_gnt  (mr_gnt),
    .mr_valid(mr_valid),
    .mr_data (mr_data),
    .rr_req  (rr_req),
    .rr_sidx (rr_sidx),
    .rr_gnt  (rr_gnt),
    .rr_valid(rr_valid),
    .rr_data (rr_data)
);
