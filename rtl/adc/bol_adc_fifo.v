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
    output wire              rd_open,
    output wire [DROP_W-1:0] rd_drops
);

  localparam DEPTH = 1 << ADDR_W;
  localparam PTR_W = ADDR_W + 1;

  // ==========================================================================
  // Resets
  // ==========================================================================
  // The core reset clears both sides at once, the drop counts with them. An
  // ADC reset clears no flop. The read side takes it on core edges, closes
  // and moves its pointer to the write pointer, and the write side stops
  // through a toggle handshake, so it changes only on ADC edges.
  wire wr_core_rst_n;
  wire rd_core_rst_n;
  wire rd_adc_rst_n;
  wire rd_adc_up;
  wire rd_alive_wr;
  wire stop_req_wr;
  wire stop_ack_rd;
  reg  rd_open_q;
  reg  stop_req_q;
  reg  stop_ack_q;
  reg  ack_seen_q;

  bol_rst_sync u_rst_wr_core (
      .clk      (wr_clk),
      .rst_n_in (rd_rst_n),
      .rst_n_out(wr_core_rst_n)
  );

  bol_rst_sync u_rst_rd_core (
      .clk      (rd_clk),
      .rst_n_in (rd_rst_n),
      .rst_n_out(rd_core_rst_n)
  );

  // The ADC reset is held to the second core edge after its release, so a
  // pulse between two edges still reaches the synchronizer behind it.
  bol_rst_sync u_rst_rd_adc (
      .clk      (rd_clk),
      .rst_n_in (wr_rst_n),
      .rst_n_out(rd_adc_rst_n)
  );

  bol_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(0)
  ) u_sync_adc (
      .clk  (rd_clk),
      .rst_n(rd_core_rst_n),
      .d    (rd_adc_rst_n),
      .q    (rd_adc_up)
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

  // A stop request is acknowledged at the first edge with no write, so the
  // write pointer is final one edge before the acknowledge.
  wire stop_pending = (stop_req_wr != stop_ack_q);

  always @(posedge wr_clk or negedge wr_core_rst_n) begin
    if (!wr_core_rst_n) begin
      in_valid_q   <= 1'b0;
      stop_ack_q   <= 1'b0;
      wptr_bin_q   <= {PTR_W{1'b0}};
      wptr_gray_q  <= {PTR_W{1'b0}};
    end else begin
      in_valid_q <= rd_alive_wr & ~stop_pending;
      if (!in_valid_q) stop_ack_q <= stop_req_wr;
      if (wr_push) begin
        wptr_bin_q  <= wptr_bin_next;
        wptr_gray_q <= wptr_bin_next ^ (wptr_bin_next >> 1);
      end
    end
  end

  // drops cross as a Gray count, so close drops are not merged
  always @(posedge wr_clk or negedge wr_core_rst_n) begin
    if (!wr_core_rst_n) begin
      drop_bin_q  <= {DROP_W{1'b0}};
      drop_gray_q <= {DROP_W{1'b0}};
    end else if (wr_drop) begin
      drop_bin_q  <= drop_bin_next;
      drop_gray_q <= drop_bin_next ^ (drop_bin_next >> 1);
    end
  end

  // writes wait for the read side to be open
  bol_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(0)
  ) u_sync_alive (
      .clk  (wr_clk),
      .rst_n(wr_core_rst_n),
      .d    (rd_open_q),
      .q    (rd_alive_wr)
  );

  bol_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(0)
  ) u_sync_req (
      .clk  (wr_clk),
      .rst_n(wr_core_rst_n),
      .d    (stop_req_q),
      .q    (stop_req_wr)
  );

  bol_sync2 #(
      .WIDTH      (PTR_W),
      .RESET_VALUE(0)
  ) u_sync_rptr (
      .clk  (wr_clk),
      .rst_n(wr_core_rst_n),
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

  function [PTR_W-1:0] ptr_to_bin;
    input [PTR_W-1:0] gray;
    integer bit_index;
    begin
      ptr_to_bin[PTR_W-1] = gray[PTR_W-1];
      for (bit_index = PTR_W - 2; bit_index >= 0; bit_index = bit_index - 1)
      ptr_to_bin[bit_index] = ptr_to_bin[bit_index+1] ^ gray[bit_index];
    end
  endfunction

  assign drop_bin_rd = gray_to_bin(drop_gray_rd);

  wire [PTR_W-1:0] rptr_bin_next = rptr_bin_q + 1'b1;
  wire             rd_pop = rd_en & rd_valid;

  assign rd_valid   = rd_open_q & rd_adc_up & (rptr_gray_q != wptr_gray_rd);
  assign rd_data    = mem_q[rptr_bin_q[ADDR_W-1:0]];
  assign rd_arrival = (wptr_gray_rd != wptr_gray_seen_q);
  assign rd_open    = rd_open_q;
  assign rd_drops   = drop_bin_rd - drop_seen_q;

  // ==========================================================================
  // Flush
  // ==========================================================================
  // The read side closes while the ADC reset lasts and toggles its stop
  // request as it closes. It opens again once the reset has ended and the
  // write side has acknowledged that request, and one cycle later still,
  // because the last write pointer may cross one edge after the acknowledge.
  // A request toggles only after the previous one was acknowledged, so an
  // acknowledge is never taken from an earlier reset.
  always @(posedge rd_clk or negedge rd_core_rst_n) begin
    if (!rd_core_rst_n) begin
      rd_open_q  <= 1'b0;
      stop_req_q <= 1'b0;
      ack_seen_q <= 1'b0;
    end else if (!rd_adc_up) begin
      if (rd_open_q) stop_req_q <= ~stop_req_q;
      rd_open_q  <= 1'b0;
      ack_seen_q <= 1'b0;
    end else if (!rd_open_q) begin
      if (stop_ack_rd == stop_req_q) ack_seen_q <= 1'b1;
      if (ack_seen_q) rd_open_q <= 1'b1;
    end else begin
      ack_seen_q <= 1'b0;
    end
  end

  bol_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(0)
  ) u_sync_ack (
      .clk  (rd_clk),
      .rst_n(rd_core_rst_n),
      .d    (stop_ack_q),
      .q    (stop_ack_rd)
  );

  // The flush moves the read pointer to the write pointer seen, which can
  // change more than one bit of its Gray code. The write side is stopped then
  // and resumes only after the open read side has crossed to it, by which
  // time its copy of the read pointer has settled.
  always @(posedge rd_clk or negedge rd_core_rst_n) begin
    if (!rd_core_rst_n) begin
      rptr_bin_q        <= {PTR_W{1'b0}};
      rptr_gray_q       <= {PTR_W{1'b0}};
      wptr_gray_seen_q  <= {PTR_W{1'b0}};
    end else begin
      if (!rd_open_q) begin
        rptr_bin_q  <= ptr_to_bin(wptr_gray_rd);
        rptr_gray_q <= wptr_gray_rd;
      end else if (rd_pop) begin
        rptr_bin_q  <= rptr_bin_next;
        rptr_gray_q <= rptr_bin_next ^ (rptr_bin_next >> 1);
      end
      wptr_gray_seen_q  <= wptr_gray_rd;
    end
  end

  always @(posedge rd_clk or negedge rd_core_rst_n) begin
    if (!rd_core_rst_n) drop_seen_q <= {DROP_W{1'b0}};
    else drop_seen_q <= drop_bin_rd;
  end

  bol_sync2 #(
      .WIDTH      (PTR_W),
      .RESET_VALUE(0)
  ) u_sync_wptr (
      .clk  (rd_clk),
      .rst_n(rd_core_rst_n),
      .d    (wptr_gray_q),
      .q    (wptr_gray_rd)
  );

  bol_sync2 #(
      .WIDTH      (DROP_W),
      .RESET_VALUE(0)
  ) u_sync_drop (
      .clk  (rd_clk),
      .rst_n(rd_core_rst_n),
      .d    (drop_gray_q),
      .q    (drop_gray_rd)
  );

endmodule
