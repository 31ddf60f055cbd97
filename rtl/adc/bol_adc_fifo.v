// ============================================================================
// bol_adc_fifo.v : ADC to core clock crossing FIFO
// ============================================================================
module bol_adc_fifo #(
    parameter DATA_W = 24,
    parameter ADDR_W = 3,
    parameter DROP_W = 4
) (
    input  wire              wr_clk,
    input  wire              wr_rst_n,
    input  wire [DATA_W-1:0] wr_data,
    input  wire              rd_clk,
    input  wire              rd_rst_n,
    input  wire              rd_en,
    output wire              rd_valid,
    output wire [DATA_W-1:0] rd_data,
    output wire              rd_arrival,
    output wire [DROP_W-1:0] rd_drops
);

  localparam DEPTH = 1 << ADDR_W;
  localparam PTR_W = ADDR_W + 1;

  // ==========================================================================
  // Resets
  // ==========================================================================
  // Either reset asserts both sides at once, so a reset of one domain alone
  // flushes the whole FIFO. Each side is released in its own clock domain.
  // The drop count is cleared by the core reset only, on both sides at once,
  // so a drop just before an ADC reset still reaches the core.
  wire both_rst_n = wr_rst_n & rd_rst_n;
  wire wr_side_rst_n;
  wire rd_side_rst_n;
  wire wr_drop_rst_n;
  wire rd_drop_rst_n;
  wire rd_alive_wr;

  bol_rst_sync u_rst_wr (
      .clk      (wr_clk),
      .rst_n_in (both_rst_n),
      .rst_n_out(wr_side_rst_n)
  );

  bol_rst_sync u_rst_rd (
      .clk      (rd_clk),
      .rst_n_in (both_rst_n),
      .rst_n_out(rd_side_rst_n)
  );

  bol_rst_sync u_rst_wr_drop (
      .clk      (wr_clk),
      .rst_n_in (rd_rst_n),
      .rst_n_out(wr_drop_rst_n)
  );

  bol_rst_sync u_rst_rd_drop (
      .clk      (rd_clk),
      .rst_n_in (rd_rst_n),
      .rst_n_out(rd_drop_rst_n)
  );

  // The write side waits until the read side is out of reset. The read-side
  // reset is sampled here as data on purpose.
  /* verilator lint_off SYNCASYNCNET */
  bol_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(0)
  ) u_sync_alive (
      .clk  (wr_clk),
      .rst_n(wr_side_rst_n),
      .d    (rd_side_rst_n),
      .q    (rd_alive_wr)
  );

  // ==========================================================================
  // Write side
  // ==========================================================================
  reg [DATA_W-1:0] mem_q[0:DEPTH-1];
  reg [DATA_W-1:0] in_data_q;
  reg in_valid_q;
  reg [PTR_W-1:0] wptr_bin_q;
  reg [PTR_W-1:0] rptr_gray_q;
  reg [PTR_W-1:0] wptr_gray_q;
  reg [DROP_W-1:0] drop_bin_q;
  reg [DROP_W-1:0] drop_gray_q;
  wire [PTR_W-1:0] rptr_gray_wr;

  wire [PTR_W-1:0] wptr_bin_next = wptr_bin_q + 1'b1;
  wire [DROP_W-1:0] drop_bin_next = drop_bin_q + 1'b1;
  wire wr_full = (wptr_gray_q == {~rptr_gray_wr[PTR_W-1:PTR_W-2], rptr_gray_wr[PTR_W-3:0]});
  wire wr_push = in_valid_q & ~wr_full;
  wire wr_drop = in_valid_q & wr_full;

  // input register, no reset on data
  always @(posedge wr_clk) begin
    in_data_q <= wr_data;
  end

  always @(posedge wr_clk) begin
    if (wr_push) mem_q[wptr_bin_q[ADDR_W-1:0]] <= in_data_q;
  end

  always @(posedge wr_clk or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      in_valid_q   <= 1'b0;
      wptr_bin_q   <= {PTR_W{1'b0}};
      wptr_gray_q  <= {PTR_W{1'b0}};
    end else begin
      in_valid_q <= rd_alive_wr;
      if (wr_push) begin
        wptr_bin_q  <= wptr_bin_next;
        wptr_gray_q <= wptr_bin_next ^ (wptr_bin_next >> 1);
      end
    end
  end

  // drops cross as a Gray count, so close drops are not merged
  always @(posedge wr_clk or negedge wr_drop_rst_n) begin
    if (!wr_drop_rst_n) begin
      drop_bin_q  <= {DROP_W{1'b0}};
      drop_gray_q <= {DROP_W{1'b0}};
    end else if (wr_drop) begin
      drop_bin_q  <= drop_bin_next;
      drop_gray_q <= drop_bin_next ^ (drop_bin_next >> 1);
    end
  end

  bol_sync2 #(
      .WIDTH      (PTR_W),
      .RESET_VALUE(0)
  ) u_sync_rptr (
      .clk  (wr_clk),
      .rst_n(wr_side_rst_n),
      .d    (rptr_gray_q),
      .q    (rptr_gray_wr)
  );

  // ==========================================================================
  // Read side
  // ==========================================================================
  reg  [PTR_W-1:0] rptr_bin_q;
  reg  [PTR_W-1:0] wptr_gray_seen_q;
  reg  [DROP_W-1:0] drop_seen_q;
  wire [PTR_W-1:0] wptr_gray_rd;
  wire [DROP_W-1:0] drop_gray_rd;
  wire [DROP_W-1:0] drop_bin_rd;

  function [DROP_W-1:0] gray_to_bin;
    input [DROP_W-1:0] gray;
    integer bit_index;
    begin
      gray_to_bin[DROP_W-1] = gray[DROP_W-1];
      for (bit_index = DROP_W - 2; bit_index >= 0; bit_index = bit_index - 1)
      gray_to_bin[bit_index] = gray_to_bin[bit_index+1] ^ gray[bit_index];
    end
  endfunction

  assign drop_bin_rd = gray_to_bin(drop_gray_rd);

  wire [PTR_W-1:0] rptr_bin_next = rptr_bin_q + 1'b1;
  wire             rd_pop = rd_en & rd_valid;

  assign rd_valid   = (rptr_gray_q != wptr_gray_rd);
  assign rd_data    = mem_q[rptr_bin_q[ADDR_W-1:0]];
  assign rd_arrival = (wptr_gray_rd != wptr_gray_seen_q);
  assign rd_drops   = drop_bin_rd - drop_seen_q;

  always @(posedge rd_clk or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rptr_bin_q        <= {PTR_W{1'b0}};
      rptr_gray_q       <= {PTR_W{1'b0}};
      wptr_gray_seen_q  <= {PTR_W{1'b0}};
    end else begin
      if (rd_pop) begin
        rptr_bin_q  <= rptr_bin_next;
        rptr_gray_q <= rptr_bin_next ^ (rptr_bin_next >> 1);
      end
      wptr_gray_seen_q  <= wptr_gray_rd;
    end
  end

  always @(posedge rd_clk or negedge rd_drop_rst_n) begin
    if (!rd_drop_rst_n) drop_seen_q <= {DROP_W{1'b0}};
    else drop_seen_q <= drop_bin_rd;
  end

  bol_sync2 #(
      .WIDTH      (PTR_W),
      .RESET_VALUE(0)
  ) u_sync_wptr (
      .clk  (rd_clk),
      .rst_n(rd_side_rst_n),
      .d    (wptr_gray_q),
      .q    (wptr_gray_rd)
  );

  bol_sync2 #(
      .WIDTH      (DROP_W),
      .RESET_VALUE(0)
  ) u_sync_drop (
      .clk  (rd_clk),
      .rst_n(rd_drop_rst_n),
      .d    (drop_gray_q),
      .q    (drop_gray_rd)
  );

endmodule
