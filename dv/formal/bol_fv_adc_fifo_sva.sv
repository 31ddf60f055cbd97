// ============================================================================
// bol_fv_adc_fifo_sva.sv : ADC FIFO properties as concurrent assertions
// ============================================================================
module bol_fv_adc_fifo_sva #(
    parameter DATA_W = 24,
    parameter ADDR_W = 3
) (
    input wire              wr_clk,
    input wire              wr_rst_n,
    input wire              rd_clk,
    input wire              rd_rst_n,
    input wire              rd_en,
    input wire              rd_valid,
    input wire [DATA_W-1:0] rd_data,
    input wire              wr_push,
    input wire [DATA_W-1:0] in_data_q,
    input wire              rd_open_q,
    input wire              rd_adc_up,
    input wire [ADDR_W:0]   rptr_bin_q,
    input wire [ADDR_W:0]   wptr_gray_rd
);

  localparam DEPTH = 1 << ADDR_W;
  localparam CNT_W = ADDR_W + 2;
  localparam AGE_W = 8;
  localparam SETTLE = 3;

  // ==========================================================================
  // Reference queue
  // ==========================================================================
  // The core reset clears it. While the read side is closed for an ADC
  // reset, every sample up to the write pointer it has seen is discarded.
  localparam PTR_W = ADDR_W + 1;
  wire model_rst_n = rd_rst_n;
  wire pop = rd_en && rd_valid;

  function automatic [PTR_W-1:0] ungray(input [PTR_W-1:0] code);
    ungray[PTR_W-1] = code[PTR_W-1];
    for (int b = PTR_W - 2; b >= 0; b--) ungray[b] = ungray[b+1] ^ code[b];
  endfunction

  wire [PTR_W-1:0] flushed = ungray(wptr_gray_rd) - rptr_bin_q;

  logic [CNT_W-1:0] push_count_q;
  logic [CNT_W-1:0] pop_count_q;
  logic [DATA_W-1:0] model_data_q[2*DEPTH];
  logic [AGE_W-1:0] model_stamp_q[2*DEPTH];
  logic [AGE_W-1:0] rd_edges_q;

  always @(posedge wr_clk or negedge model_rst_n) begin
    if (!model_rst_n) push_count_q <= '0;
    else if (wr_push) push_count_q <= push_count_q + 1'b1;
  end

  always @(posedge wr_clk) begin
    if (wr_push) begin
      model_data_q[push_count_q[CNT_W-2:0]]  <= in_data_q;
      model_stamp_q[push_count_q[CNT_W-2:0]] <= rd_edges_q;
    end
  end

  always @(posedge rd_clk or negedge model_rst_n) begin
    if (!model_rst_n) begin
      pop_count_q <= '0;
      rd_edges_q  <= '0;
    end else begin
      if (!rd_open_q) pop_count_q <= pop_count_q + flushed;
      else if (pop) pop_count_q <= pop_count_q + 1'b1;
      rd_edges_q <= rd_edges_q + 1'b1;
    end
  end

  wire [CNT_W-1:0] held = push_count_q - pop_count_q;
  wire [DATA_W-1:0] head_data = model_data_q[pop_count_q[CNT_W-2:0]];
  wire [AGE_W-1:0] head_age = rd_edges_q - model_stamp_q[pop_count_q[CNT_W-2:0]];

  // ==========================================================================
  // Properties
  // ==========================================================================
  reset_quiet : assert property (@(posedge rd_clk) !model_rst_n |-> !rd_valid);
  closed_quiet : assert property (@(posedge rd_clk) !rd_open_q |-> !rd_valid);
  adc_reset_taken : assert property (@(posedge rd_clk) disable iff (!model_rst_n)
      !wr_rst_n ##1 !wr_rst_n ##1 !wr_rst_n |-> !rd_valid);
  no_extra : assert property (@(posedge rd_clk) disable iff (!model_rst_n)
      rd_valid |-> held != '0);
  in_order : assert property (@(posedge rd_clk) disable iff (!model_rst_n)
      rd_valid |-> rd_data == head_data);
  no_overrun : assert property (@(posedge wr_clk) disable iff (!model_rst_n) held <= DEPTH);
  offered : assert property (@(posedge rd_clk) disable iff (!model_rst_n)
      held != '0 && head_age >= SETTLE && rd_open_q && rd_adc_up |-> rd_valid);

endmodule

bind bol_adc_fifo bol_fv_adc_fifo_sva #(
    .DATA_W(DATA_W),
    .ADDR_W(ADDR_W)
) u_fv_sva (
    .wr_clk   (wr_clk),
    .wr_rst_n (wr_rst_n),
    .rd_clk   (rd_clk),
    .rd_rst_n (rd_rst_n),
    .rd_en    (rd_en),
    .rd_valid (rd_valid),
    .rd_data  (rd_data),
    .wr_push     (wr_push),
    .in_data_q   (in_data_q),
    .rd_open_q   (rd_open_q),
    .rd_adc_up   (rd_adc_up),
    .rptr_bin_q  (rptr_bin_q),
    .wptr_gray_rd(wptr_gray_rd)
);
