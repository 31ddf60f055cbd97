// ============================================================================
// bol_p1_tbl.v : P1 carrier map, patterns and scrambling tables
// ============================================================================
module bol_p1_tbl (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        tbl_req,
    input  wire        tbl_we,
    input  wire [ 3:0] tbl_id,
    input  wire [14:0] tbl_addr,
    input  wire [31:0] tbl_wdata,
    output reg         tbl_ack,
    output wire [31:0] tbl_rdata,
    input  wire [ 9:0] map_carrier,
    output wire        map_bit,
    input  wire [ 8:0] scr_item,
    output wire        scr_bit,
    input  wire        pat_rd,
    input  wire [ 7:0] pat_addr,
    output wire [31:0] pat_word
);

  `include "bol_defs.vh"

  localparam MAP_WORDS = 32;
  localparam SCR_WORDS = 12;
  localparam PAT_WORDS = 144;

  // --------------------------------------------------------------------------
  // Bus decode
  // --------------------------------------------------------------------------
  wire           id_map = tbl_id == TBL_P1_MAP;
  wire           id_pat = tbl_id == TBL_S12;
  wire           id_scr = tbl_id == TBL_P1_SCR;
  wire           bus_hit = tbl_req && (id_map || id_pat || id_scr) && !tbl_ack;
  wire           map_in_range = tbl_addr < MAP_WORDS;
  wire           pat_in_range = tbl_addr < PAT_WORDS;
  reg     [31:0] reg_rdata;
  reg            ack_pat;

  // --------------------------------------------------------------------------
  // Map and scrambling words in flops
  // --------------------------------------------------------------------------
  reg     [31:0] map_word                                                      [0:MAP_WORDS-1];
  reg     [31:0] scr_word                                                      [0:SCR_WORDS-1];
  integer        word_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (word_n = 0; word_n < MAP_WORDS; word_n = word_n + 1) map_word[word_n] <= 32'd0;
      for (word_n = 0; word_n < SCR_WORDS; word_n = word_n + 1) scr_word[word_n] <= 32'd0;
    end else if (bus_hit && tbl_we) begin
      if (id_map && map_in_range) map_word[tbl_addr[4:0]] <= tbl_wdata;
      if (id_scr && (tbl_addr < SCR_WORDS)) scr_word[tbl_addr[3:0]] <= tbl_wdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_ack   <= 1'b0;
      ack_pat   <= 1'b0;
      reg_rdata <= 32'd0;
    end else begin
      tbl_ack   <= bus_hit;
      ack_pat   <= bus_hit && id_pat && !tbl_we && pat_in_range;
      reg_rdata <= 32'd0;
      if (bus_hit && !tbl_we) begin
        if (id_map && map_in_range) reg_rdata <= map_word[tbl_addr[4:0]];
        if (id_scr) begin
          if (tbl_addr < SCR_WORDS) reg_rdata <= scr_word[tbl_addr[3:0]];
        end
      end
    end
  end

  assign map_bit = map_word[map_carrier[9:5]][map_carrier[4:0]];
  assign scr_bit = (scr_item[8:5] < SCR_WORDS) ? scr_word[scr_item[8:5]][scr_item[4:0]] : 1'b0;

  // --------------------------------------------------------------------------
  // S1 and S2 patterns in RAM, the bus taking the port at once
  // --------------------------------------------------------------------------
  wire        pat_bus = bus_hit && id_pat && pat_in_range;
  wire [31:0] pat_rdata;

  bol_ram_sp #(
      .DEPTH(PAT_WORDS),
      .WIDTH(32)
  ) u_pat (
      .clk  (clk),
      .ce   (pat_bus || pat_rd),
      .we   (pat_bus && tbl_we),
      .addr (pat_bus ? tbl_addr[7:0] : pat_addr),
      .wdata(tbl_wdata),
      .rdata(pat_rdata)
  );

  assign pat_word  = pat_rdata;
  assign tbl_rdata = tbl_ack ? (ack_pat ? pat_rdata : reg_rdata) : 32'd0;

endmodule
