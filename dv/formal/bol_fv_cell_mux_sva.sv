// ============================================================================
// bol_fv_cell_mux_sva.sv : output mux properties as concurrent assertions
// ============================================================================
module bol_fv_cell_mux_sva #(
    parameter NCH = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire [   NCH-1:0] in_valid,
    input wire [   NCH-1:0] in_ready,
    input wire [NCH*48-1:0] in_data,
    input wire [NCH*48-1:0] in_user,
    input wire [   NCH-1:0] in_last,
    input wire [   NCH-1:0] in_l1,
    input wire              cell_tvalid,
    input wire              cell_tready,
    input wire [      47:0] cell_tdata,
    input wire [      47:0] cell_tuser,
    input wire [       1:0] cell_tid,
    input wire              cell_tlast,
    input wire              l1_tvalid,
    input wire              l1_tready,
    input wire [      47:0] l1_tdata,
    input wire [      47:0] l1_tuser,
    input wire [       1:0] l1_tid,
    input wire              l1_tlast
);

  localparam CNT_W = 3;

  wire [NCH-1:0] take_cell = in_valid & in_ready & ~in_l1;
  wire [NCH-1:0] take_l1 = in_valid & in_ready & in_l1;
  wire out_cell = cell_tvalid && cell_tready;
  wire out_l1 = l1_tvalid && l1_tready;

  // ==========================================================================
  // Reference counts
  // ==========================================================================
  logic [CNT_W-1:0] sent_cell[NCH];
  logic [CNT_W-1:0] sent_l1[NCH];
  logic [CNT_W-1:0] done_cell[NCH];
  logic [CNT_W-1:0] done_l1[NCH];
  logic [CNT_W-1:0] seq_cell_q;
  logic [CNT_W-1:0] seq_l1_q;
  logic [CNT_W-1:0] wait_q[NCH];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < NCH; k++) begin
        sent_cell[k] <= '0;
        sent_l1[k]   <= '0;
        done_cell[k] <= '0;
        done_l1[k]   <= '0;
        wait_q[k]    <= '0;
      end
      seq_cell_q <= '0;
      seq_l1_q   <= '0;
    end else begin
      for (int k = 0; k < NCH; k++) begin
        if (take_cell[k]) begin
          sent_cell[k] <= sent_cell[k] + 1'b1;
          seq_cell_q   <= sent_cell[k];
        end
        if (take_l1[k]) begin
          sent_l1[k] <= sent_l1[k] + 1'b1;
          seq_l1_q   <= sent_l1[k];
        end
        if (out_cell && (cell_tid == k)) done_cell[k] <= done_cell[k] + 1'b1;
        if (out_l1 && (l1_tid == k)) done_l1[k] <= done_l1[k] + 1'b1;
        if (!in_valid[k] || in_ready[k]) wait_q[k] <= '0;
        else if (in_l1[k] ? |take_l1 : |take_cell) wait_q[k] <= wait_q[k] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Takes
  // ==========================================================================
  take_only_offered : assert property (@(posedge clk) disable iff (!rst_n)
      (in_ready & ~in_valid) == '0);
  one_take_cell : assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take_cell));
  one_take_l1 : assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take_l1));
  cell_no_overwrite : assert property (@(posedge clk) disable iff (!rst_n)
      cell_tvalid && !cell_tready |-> take_cell == '0);
  l1_no_overwrite : assert property (@(posedge clk) disable iff (!rst_n)
      l1_tvalid && !l1_tready |-> take_l1 == '0);
  cell_no_repeat : assert property (@(posedge clk) disable iff (!rst_n)
      out_cell && take_cell == '0 |=> !cell_tvalid);
  l1_no_repeat : assert property (@(posedge clk) disable iff (!rst_n)
      out_l1 && take_l1 == '0 |=> !l1_tvalid);

  // ==========================================================================
  // Per channel
  // ==========================================================================
  genvar ch;
  generate
    for (ch = 0; ch < NCH; ch = ch + 1) begin : g_ch
      wire [96:0] beat = {in_data[ch*48+:48], in_user[ch*48+:48], in_last[ch]};

      cell_payload : assert property (@(posedge clk) disable iff (!rst_n)
          take_cell[ch] |=> cell_tvalid && (cell_tid == ch) &&
          ({cell_tdata, cell_tuser, cell_tlast} == $past(beat)));
      l1_payload : assert property (@(posedge clk) disable iff (!rst_n)
          take_l1[ch] |=> l1_tvalid && (l1_tid == ch) &&
          ({l1_tdata, l1_tuser, l1_tlast} == $past(beat)));
      cell_count : assert property (@(posedge clk) disable iff (!rst_n)
          sent_cell[ch] == done_cell[ch] + CNT_W'(cell_tvalid && (cell_tid == ch)));
      l1_count : assert property (@(posedge clk) disable iff (!rst_n)
          sent_l1[ch] == done_l1[ch] + CNT_W'(l1_tvalid && (l1_tid == ch)));
      fairness : assert property (@(posedge clk) disable iff (!rst_n)
          in_valid[ch] && !in_ready[ch] |-> wait_q[ch] <= NCH - 1);
    end
  endgenerate

  // ==========================================================================
  // Order and AXI4-Stream hold
  // ==========================================================================
  cell_order : assert property (@(posedge clk) disable iff (!rst_n)
      cell_tvalid |-> seq_cell_q == done_cell[cell_tid]);
  l1_order : assert property (@(posedge clk) disable iff (!rst_n)
      l1_tvalid |-> seq_l1_q == done_l1[l1_tid]);
  cell_hold : assert property (@(posedge clk) disable iff (!rst_n)
      cell_tvalid && !cell_tready |=> cell_tvalid &&
      $stable({cell_tdata, cell_tuser, cell_tlast, cell_tid}));
  l1_hold : assert property (@(posedge clk) disable iff (!rst_n)
      l1_tvalid && !l1_tready |=> l1_tvalid && $stable({l1_tdata, l1_tuser, l1_tlast, l1_tid}));

endmodule

bind bol_cell_mux bol_fv_cell_mux_sva #(
    .NCH(NCH)
) u_fv_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_data    (in_data),
    .in_user    (in_user),
    .in_last    (in_last),
    .in_l1      (in_l1),
    .cell_tvalid(cell_tvalid),
    .cell_tready(cell_tready),
    .cell_tdata (cell_tdata),
    .cell_tuser (cell_tuser),
    .cell_tid   (cell_tid),
    .cell_tlast (cell_tlast),
    .l1_tvalid  (l1_tvalid),
    .l1_tready  (l1_tready),
    .l1_tdata   (l1_tdata),
    .l1_tuser   (l1_tuser),
    .l1_tid     (l1_tid),
    .l1_tlast   (l1_tlast)
);
