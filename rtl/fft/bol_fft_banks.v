// ============================================================================
// bol_fft_banks.v : large and small bank sets with lane routing
// ============================================================================
// Four read lanes and four write lanes reach the eight RAMs of either set.
// Read data leaves in lane order one cycle after the read lanes.
module bol_fft_banks #(
    parameter MAX_FFT_LOG2 = 15,
    parameter MW           = 32
) (
    input wire clk,

    // read lanes
    input  wire                          rd_valid,
    input  wire [                   3:0] rd_en,
    input  wire [                   7:0] rd_bank,
    input  wire [4*(MAX_FFT_LOG2-2)-1:0] rd_word,
    input  wire                          rd_set,
    input  wire                          rd_mem,
    output reg  [              4*MW-1:0] rd_data,

    // write lanes
    input wire                          wr_valid,
    input wire [                   3:0] wr_en,
    input wire [                   7:0] wr_bank,
    input wire [4*(MAX_FFT_LOG2-2)-1:0] wr_word,
    input wire [              4*MW-1:0] wr_data,
    input wire                          wr_set,
    input wire                          wr_mem
);

  localparam MAX_FFT = 1 << MAX_FFT_LOG2;
  localparam LAW = MAX_FFT_LOG2 - 2;
  localparam SAW = 10;

  // ==========================================================================
  // Lane to RAM routing
  // ==========================================================================
  reg     [      7:0] big_ce;
  reg     [      7:0] big_we;
  reg     [8*LAW-1:0] big_addr;
  reg     [ 8*MW-1:0] big_wdata;
  wire    [ 8*MW-1:0] big_rdata;
  reg     [      7:0] small_ce;
  reg     [      7:0] small_we;
  reg     [8*SAW-1:0] small_addr;
  reg     [ 8*MW-1:0] small_wdata;
  wire    [ 8*MW-1:0] small_rdata;

  integer             ram;
  integer             lane;
  reg                 rd_hit;
  reg                 wr_hit;
  reg     [  LAW-1:0] ram_addr;
  reg     [   MW-1:0] ram_wdata;

  always @(*) begin
    big_ce      = 8'd0;
    big_we      = 8'd0;
    big_addr    = {8 * LAW{1'b0}};
    big_wdata   = {8 * MW{1'b0}};
    small_ce    = 8'd0;
    small_we    = 8'd0;
    small_addr  = {8 * SAW{1'b0}};
    small_wdata = {8 * MW{1'b0}};
    for (ram = 0; ram < 8; ram = ram + 1) begin
      rd_hit    = 1'b0;
      wr_hit    = 1'b0;
      ram_addr  = {LAW{1'b0}};
      ram_wdata = {MW{1'b0}};
      for (lane = 0; lane < 4; lane = lane + 1) begin
        if (rd_valid && rd_en[lane] && (rd_mem == ram[2]) && (rd_bank[2*lane+:2] == ram[1:0])) begin
          rd_hit   = 1'b1;
          ram_addr = ram_addr | rd_word[lane*LAW+:LAW];
        end
        if (wr_valid && wr_en[lane] && (wr_mem == ram[2]) && (wr_bank[2*lane+:2] == ram[1:0])) begin
          wr_hit    = 1'b1;
          ram_addr  = ram_addr | wr_word[lane*LAW+:LAW];
          ram_wdata = ram_wdata | wr_data[lane*MW+:MW];
        end
      end
      if (!rd_set && rd_hit || !wr_set && wr_hit) begin
        big_ce[ram]            = 1'b1;
        big_we[ram]            = !wr_set && wr_hit;
        big_addr[ram*LAW+:LAW] = ram_addr;
        big_wdata[ram*MW+:MW]  = ram_wdata;
      end
      if (rd_set && rd_hit || wr_set && wr_hit) begin
        small_ce[ram]            = 1'b1;
        small_we[ram]            = wr_set && wr_hit;
        small_addr[ram*SAW+:SAW] = ram_addr[SAW-1:0];
        small_wdata[ram*MW+:MW]  = ram_wdata;
      end
    end
  end

  // ==========================================================================
  // Bank sets
  // ==========================================================================
  bol_fft_mem #(
      .DEPTH(MAX_FFT / 4),
      .WIDTH(MW)
  ) u_big (
      .clk  (clk),
      .ce   (big_ce),
      .we   (big_we),
      .addr (big_addr),
      .wdata(big_wdata),
      .rdata(big_rdata)
  );

  bol_fft_mem #(
      .DEPTH(1 << SAW),
      .WIDTH(MW)
  ) u_small (
      .clk  (clk),
      .ce   (small_ce),
      .we   (small_we),
      .addr (small_addr),
      .wdata(small_wdata),
      .rdata(small_rdata)
  );

  // ==========================================================================
  // RAM to lane routing
  // ==========================================================================
  reg       rd_set_s2;
  reg       rd_mem_s2;
  reg [7:0] rd_bank_s2;

  always @(posedge clk) begin
    rd_set_s2  <= rd_set;
    rd_mem_s2  <= rd_mem;
    rd_bank_s2 <= rd_bank;
  end

  integer sel;
  always @(*) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      sel = {29'd0, rd_mem_s2, rd_bank_s2[2*lane+:2]};
      rd_data[lane*MW+:MW] = rd_set_s2 ? small_rdata[sel*MW+:MW] : big_rdata[sel*MW+:MW];
    end
  end

endmodule
