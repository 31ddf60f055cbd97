// ============================================================================
// bol_gi_ring.v : four-bank sample ring and its read arbiter
// ============================================================================
module bol_gi_ring #(
    parameter MAX_FFT_LOG2 = 15
) (
    input  wire        clk,
    input  wire        rst_n,
    // write, one sample
    input  wire        wr_valid,
    input  wire [31:0] wr_sidx,
    input  wire [23:0] wr_data,
    // metric read, one sample
    input  wire        mr_req,
    input  wire [31:0] mr_sidx,
    output wire        mr_gnt,
    output reg         mr_valid,
    output reg  [23:0] mr_data,
    // transform read, four samples
    input  wire        rr_req,
    input  wire [31:0] rr_sidx,
    output wire        rr_gnt,
    output reg         rr_valid,
    output reg  [95:0] rr_data,
    output reg  [31:0] widx
);

  localparam BANKS = 4;
  localparam WORD_AW = MAX_FFT_LOG2 - 1;
  localparam DEPTH = 1 << WORD_AW;
  localparam SMP = 24;

  // ==========================================================================
  // Arbitration: write, then metric, then transform
  // ==========================================================================
  assign mr_gnt = mr_req && !wr_valid;
  assign rr_gnt = rr_req && !wr_valid && !mr_req;

  wire                 rd_go = mr_gnt || rr_gnt;
  wire [         31:0] rd_start = mr_gnt ? mr_sidx : rr_sidx;
  // the ring keeps only the low index bits; the full index is compared elsewhere
  wire                 unused_rd_high = &{1'b0, rd_start[31:WORD_AW+2]};

  // ==========================================================================
  // Banks
  // ==========================================================================
  wire [BANKS*SMP-1:0] bank_rdata;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      // a bank below the start lane holds the sample of the next word
      wire [        2:0] lane_diff = {1'b0, b[1:0]} - {1'b0, rd_start[1:0]};
      wire [WORD_AW-1:0] rd_carry = {{(WORD_AW - 1) {1'b0}}, lane_diff[2]};
      wire               unused_lane = &{1'b0, lane_diff[1:0]};
      wire [WORD_AW-1:0] rd_word = rd_start[WORD_AW+1:2] + rd_carry;
      wire               wr_here = wr_valid && (wr_sidx[1:0] == b);
      wire [WORD_AW-1:0] addr = wr_here ? wr_sidx[WORD_AW+1:2] : rd_word;

      bol_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(SMP)
      ) u_bank (
          .clk  (clk),
          .ce   (wr_here || rd_go),
          .we   (wr_here),
          .addr (addr),
          .wdata(wr_data),
          .rdata(bank_rdata[b*SMP+:SMP])
      );
    end
  endgenerate

  // ==========================================================================
  // Read pipeline
  // ==========================================================================
  reg         rd_mr_q;
  reg         rd_rr_q;
  reg  [ 1:0] rd_lane_q;

  wire [95:0] rotated;

  genvar j;
  generate
    for (j = 0; j < BANKS; j = j + 1) begin : g_lane
      wire [1:0] lane = j[1:0] + rd_lane_q;
      assign rotated[j*SMP+:SMP] = bank_rdata[lane*SMP+:SMP];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_mr_q   <= 1'b0;
      rd_rr_q   <= 1'b0;
      rd_lane_q <= 2'd0;
      mr_valid  <= 1'b0;
      rr_valid  <= 1'b0;
      widx      <= 32'd0;
    end else begin
      rd_mr_q   <= mr_gnt;
      rd_rr_q   <= rr_gnt;
      rd_lane_q <= rd_start[1:0];
      mr_valid  <= rd_mr_q;
      rr_valid  <= rd_rr_q;
      if (wr_valid) widx <= wr_sidx + 32'd1;
    end
  end

  // data registers carry no reset
  always @(posedge clk) begin
    if (rd_mr_q) mr_data <= rotated[0+:SMP];
    if (rd_rr_q) rr_data <= rotated;
  end

endmodule
