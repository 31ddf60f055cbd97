// ============================================================================
// bol_fv_cell_mux.sv : proof harness for the output mux
// ============================================================================
module bol_fv_cell_mux #(
    parameter NCH = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire [   NCH-1:0] in_valid,
    input wire [NCH*48-1:0] in_data,
    input wire [NCH*48-1:0] in_user,
    input wire [   NCH-1:0] in_last,
    input wire [   NCH-1:0] in_l1,
    input wire              cell_tready,
    input wire              l1_tready
);

  localparam CNT_W = 3;
  localparam BEAT_W = 48 + 48 + 1 + 2;

  wire [NCH-1:0] in_ready;
  wire           cell_tvalid;
  wire [   47:0] cell_tdata;
  wire [   47:0] cell_tuser;
  wire [    1:0] cell_tid;
  wire           cell_tlast;
  wire           l1_tvalid;
  wire [   47:0] l1_tdata;
  wire [   47:0] l1_tuser;
  wire [    1:0] l1_tid;
  wire           l1_tlast;

  bol_cell_mux #(
      .NCH(NCH)
  ) dut (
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

  // ==========================================================================
  // Reset and sources
  // ==========================================================================
  reg init_q = 1'b1;
  reg rst_n_q;
  always @(posedge clk) begin
    init_q  <= 1'b0;
    rst_n_q <= rst_n;
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
  end

  // a source holds its beat, payload and port until it is taken
  reg [NCH-1:0] held_q;
  reg [NCH*48-1:0] data_q;
  reg [NCH*48-1:0] user_q;
  reg [NCH-1:0] last_q;
  reg [NCH-1:0] l1_q;
  always @(posedge clk) begin
    held_q <= in_valid & ~in_ready;
    data_q <= in_data;
    user_q <= in_user;
    last_q <= in_last;
    l1_q   <= in_l1;
  end

  integer c;
  always @(*) begin
    if (!init_q && rst_n && rst_n_q) begin
      for (c = 0; c < NCH; c = c + 1) begin
        if (held_q[c]) begin
          assume (in_valid[c]);
          assume (in_data[c*48+:48] == data_q[c*48+:48]);
          assume (in_user[c*48+:48] == user_q[c*48+:48]);
          assume (in_last[c] == last_q[c]);
          assume (in_l1[c] == l1_q[c]);
        end
      end
    end
  end

  // ==========================================================================
  // Reference: one beat in flight per port
  // ==========================================================================
  wire [NCH-1:0] take_cell = in_valid & in_ready & ~in_l1;
  wire [NCH-1:0] take_l1 = in_valid & in_ready & in_l1;
  wire out_cell = cell_tvalid && cell_tready;
  wire out_l1 = l1_tvalid && l1_tready;

  reg [CNT_W-1:0] sent_cell[0:NCH-1];
  reg [CNT_W-1:0] sent_l1[0:NCH-1];
  reg [CNT_W-1:0] done_cell[0:NCH-1];
  reg [CNT_W-1:0] done_l1[0:NCH-1];
  reg [BEAT_W-1:0] beat_cell_q;
  reg [BEAT_W-1:0] beat_l1_q;
  reg [CNT_W-1:0] seq_cell_q;
  reg [CNT_W-1:0] seq_l1_q;
  reg [CNT_W-1:0] wait_q[0:NCH-1];

  // grants on a port to another channel while this one is offered
  wire load_cell = |take_cell;
  wire load_l1 = |take_l1;

  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NCH; k = k + 1) begin
        sent_cell[k] <= {CNT_W{1'b0}};
        sent_l1[k]   <= {CNT_W{1'b0}};
        done_cell[k] <= {CNT_W{1'b0}};
        done_l1[k]   <= {CNT_W{1'b0}};
        wait_q[k]    <= {CNT_W{1'b0}};
      end
      beat_cell_q <= {BEAT_W{1'b0}};
      beat_l1_q   <= {BEAT_W{1'b0}};
      seq_cell_q  <= {CNT_W{1'b0}};
      seq_l1_q    <= {CNT_W{1'b0}};
    end else begin
      for (k = 0; k < NCH; k = k + 1) begin
        if (take_cell[k]) begin
          sent_cell[k] <= sent_cell[k] + 1'b1;
          beat_cell_q  <= {in_data[k*48+:48], in_user[k*48+:48], in_last[k], k[1:0]};
          seq_cell_q   <= sent_cell[k];
        end
        if (take_l1[k]) begin
          sent_l1[k] <= sent_l1[k] + 1'b1;
          beat_l1_q  <= {in_data[k*48+:48], in_user[k*48+:48], in_last[k], k[1:0]};
          seq_l1_q   <= sent_l1[k];
        end
        if (out_cell && (cell_tid == k)) done_cell[k] <= done_cell[k] + 1'b1;
        if (out_l1 && (l1_tid == k)) done_l1[k] <= done_l1[k] + 1'b1;

        if (!in_valid[k] || in_ready[k]) wait_q[k] <= {CNT_W{1'b0}};
        else if (in_l1[k] ? load_l1 : load_cell) wait_q[k] <= wait_q[k] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  reg cell_hold_q;
  reg l1_hold_q;
  reg [BEAT_W-1:0] cell_out_q;
  reg [BEAT_W-1:0] l1_out_q;
  always @(posedge clk) begin
    cell_hold_q <= rst_n && cell_tvalid && !cell_tready;
    l1_hold_q   <= rst_n && l1_tvalid && !l1_tready;
    cell_out_q  <= {cell_tdata, cell_tuser, cell_tlast, cell_tid};
    l1_out_q    <= {l1_tdata, l1_tuser, l1_tlast, l1_tid};
  end

  always @(*) begin
    if (!init_q && rst_n) begin
      // taken only when offered, at most one per port
      take_only_offered : assert ((in_ready & ~in_valid) == {NCH{1'b0}});
      one_take_cell : assert ((take_cell & (take_cell - 1'b1)) == {NCH{1'b0}});
      one_take_l1 : assert ((take_l1 & (take_l1 - 1'b1)) == {NCH{1'b0}});

      // output payload is the beat taken, with its channel number
      cell_payload : assert (!cell_tvalid ||
          ({cell_tdata, cell_tuser, cell_tlast, cell_tid} == beat_cell_q));
      l1_payload : assert (!l1_tvalid ||
          ({l1_tdata, l1_tuser, l1_tlast, l1_tid} == beat_l1_q));

      // per-channel order
      cell_order : assert (!cell_tvalid || (seq_cell_q == done_cell[cell_tid]));
      l1_order : assert (!l1_tvalid || (seq_l1_q == done_l1[l1_tid]));

      // helpers for induction
      cell_seq : assert (!cell_tvalid || (seq_cell_q + 1'b1 == sent_cell[cell_tid]));
      l1_seq : assert (!l1_tvalid || (seq_l1_q + 1'b1 == sent_l1[l1_tid]));
      cell_tid_range : assert (cell_tid < NCH);
      l1_tid_range : assert (l1_tid < NCH);

      // AXI4-Stream hold
      if (cell_hold_q && rst_n_q) begin
        cell_hold : assert (cell_tvalid &&
            ({cell_tdata, cell_tuser, cell_tlast, cell_tid} == cell_out_q));
      end
      if (l1_hold_q && rst_n_q) begin
        l1_hold : assert (l1_tvalid && ({l1_tdata, l1_tuser, l1_tlast, l1_tid} == l1_out_q));
      end
    end
  end

  // nothing lost or duplicated, round-robin bound
  wire [1:0] last_cell = dut.u_cell_port.last_q;
  wire [1:0] last_l1 = dut.u_l1_port.last_q;
  reg [2:0] ahead[0:NCH-1];
  integer d;
  always @(*) begin
    for (d = 0; d < NCH; d = d + 1) begin
      ahead[d] = d[2:0] + NCH[2:0] - {1'b0, in_l1[d] ? last_l1 : last_cell};
      if (ahead[d] >= NCH) ahead[d] = ahead[d] - NCH[2:0];
      if (ahead[d] == 3'd0) ahead[d] = NCH[2:0];
    end
  end

  genvar ch;
  generate
    for (ch = 0; ch < NCH; ch = ch + 1) begin : g_ch
      always @(*) begin
        if (!init_q && rst_n) begin
          cell_count : assert (sent_cell[ch] ==
              done_cell[ch] + {{(CNT_W - 1) {1'b0}}, cell_tvalid && (cell_tid == ch)});
          l1_count : assert (sent_l1[ch] ==
              done_l1[ch] + {{(CNT_W - 1) {1'b0}}, l1_tvalid && (l1_tid == ch)});
          fairness : assert (wait_q[ch] <= NCH - 1);

          // Helper for induction. A waiting channel lies ahead of the last
          // grant by no more than the grants it has still to see.
          if (wait_q[ch] != {CNT_W{1'b0}}) begin
            wait_held : assert (held_q[ch]);
            wait_ahead : assert (ahead[ch] + wait_q[ch] <= NCH);
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always @(*) begin
    if (!init_q && rst_n) begin
      last_cell_out : cover (out_cell && (cell_tid == NCH - 1) && (done_cell[NCH-1] == 3'd2));
      last_l1_out : cover (out_l1 && (l1_tid == NCH - 1));
      longest_wait : cover (wait_q[NCH-1] == NCH - 1);
    end
  end

endmodule
