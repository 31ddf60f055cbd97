// ============================================================================
// tb_cell_mux.sv : output mux testbench
// ============================================================================
module tb_cell_mux;

  localparam NCH = 3;
  localparam WATCHDOG = 200000;
  localparam BEATS = 6000;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic [NCH-1:0]    in_valid = '0, in_last = '0, in_l1 = '0;
  wire  [NCH-1:0]    in_ready;
  logic [NCH*48-1:0] in_data = '0;
  logic [NCH*48-1:0] in_user = '0;
  wire               cell_tvalid, cell_tlast, l1_tvalid, l1_tlast;
  logic              cell_tready = 0, l1_tready = 0;
  wire  [47:0]       cell_tdata, l1_tdata;
  wire  [47:0]       cell_tuser, l1_tuser;
  wire  [1:0]        cell_tid, l1_tid;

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

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%s", what);
    end
  endtask

  // ==========================================================================
  // Sources: runs of cells for one port, numbered per channel
  // ==========================================================================
  int sent[NCH];
  int run_left[NCH];
  bit run_l1[NCH];
  int expect_q[2][NCH][$];
  int received[2];
  int waiting[2][NCH];
  int max_wait[2];
  int valid_percent = 70;
  int ready_percent[2] = '{70, 70};
  bit sources_on = 0;

  function automatic logic [47:0] payload(int ch, int seq);
    return {14'd0, ch[1:0], seq[31:0]};
  endfunction

  task automatic next_beat(int ch);
    if (run_left[ch] == 0) begin
      run_left[ch] = $urandom_range(1, 12);
      run_l1[ch] = ($urandom_range(0, 3) == 0);
    end
    run_left[ch]--;
    in_l1[ch] = run_l1[ch];
    in_last[ch] = (run_left[ch] == 0);
    in_data[ch*48+:48] = payload(ch, sent[ch]);
    in_user[ch*48+:48] = {16'd0, sent[ch]};
  endtask

  // inputs change at the falling edge; handshakes are read just after it,
  // once the combinational ready has settled
  bit taken[NCH];

  always @(negedge clk) begin
    for (int ch = 0; ch < NCH; ch++) if (taken[ch]) in_valid[ch] = 1'b0;
    cell_tready = ($urandom_range(0, 99) < ready_percent[0]);
    l1_tready = ($urandom_range(0, 99) < ready_percent[1]);
    if (!sources_on) in_valid = '0;
    else
      for (int ch = 0; ch < NCH; ch++)
        if (!in_valid[ch] && sent[ch] < BEATS && $urandom_range(0, 99) < valid_percent) begin
          in_valid[ch] = 1'b1;
          next_beat(ch);
        end
    #1;
    // output side
    if (rst_n && cell_tvalid && cell_tready) port_beat(0, cell_tdata, cell_tuser, cell_tid, cell_tlast);
    if (rst_n && l1_tvalid && l1_tready) port_beat(1, l1_tdata, l1_tuser, l1_tid, l1_tlast);
    // input side
    for (int ch = 0; ch < NCH; ch++) begin
      if (rst_n && in_valid[ch] && in_ready[ch]) begin
        expect_q[in_l1[ch]][ch].push_back({in_last[ch], sent[ch][30:0]});
        grant_seen(ch);
        sent[ch]++;
        taken[ch] = 1;
      end else taken[ch] = 0;
    end
  end

  task automatic port_beat(int port, logic [47:0] data, logic [47:0] user, logic [1:0] tid,
                           logic last);
    int ch = data[33:32];
    int seq = data[31:0];
    int expected;
    check(tid == ch, $sformatf("port %0d: TID %0d for a cell of channel %0d", port, tid, ch));
    check(expect_q[port][ch].size() > 0, $sformatf("port %0d: unexpected cell %0d/%0d", port,
                                                     ch, seq));
    if (expect_q[port][ch].size() > 0) begin
      expected = expect_q[port][ch].pop_front();
      check(seq == expected[30:0] && last == expected[31] && user[31:0] == seq,
            $sformatf("port %0d channel %0d: cell %0d last %0d, expected %0d last %0d", port, ch,
                      seq, last, expected[30:0], expected[31]));
    end
    received[port]++;
  endtask

  // a channel holding a cell for a port loses to at most NCH - 1 others
  task automatic grant_seen(int ch);
    int port = in_l1[ch];
    for (int other = 0; other < NCH; other++) begin
      if (other == ch) waiting[port][other] = 0;
      else if (in_valid[other] && in_l1[other] == port) waiting[port][other]++;
      if (waiting[port][other] > max_wait[port]) max_wait[port] = waiting[port][other];
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    int seed;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    sources_on = 1;

    // traffic with random backpressure, then a reset in mid-traffic
    // The reset is asserted and released away from the falling edge, and the
    // sources keep their beats valid through it, so the first rising edge
    // after the release can take a beat.
    repeat (500) @(posedge clk);
    #2 rst_n = 1'b0;
    #1;
    check(!cell_tvalid && !l1_tvalid, "ports quiet in reset");
    @(posedge clk);
    #2;
    // the arbiter's pointer restarts, so the wait count restarts with it
    for (int p = 0; p < 2; p++)
      for (int ch = 0; ch < NCH; ch++) begin
        expect_q[p][ch].delete();
        waiting[p][ch] = 0;
      end
    rst_n = 1'b1;

    // stall phases: one port stopped while the other runs
    repeat (2000) @(posedge clk);
    ready_percent = '{0, 100};
    repeat (500) @(posedge clk);
    ready_percent = '{100, 0};
    repeat (500) @(posedge clk);
    ready_percent = '{30, 30};
    valid_percent = 100;
    repeat (3000) @(posedge clk);
    ready_percent = '{100, 100};
    wait (sent[0] >= BEATS && sent[1] >= BEATS && sent[2] >= BEATS);
    repeat (50) @(posedge clk);

    for (int p = 0; p < 2; p++)
      for (int ch = 0; ch < NCH; ch++)
        check(expect_q[p][ch].size() == 0, $sformatf("port %0d channel %0d: %0d cells missing",
                                                     p, ch, expect_q[p][ch].size()));
    check(max_wait[0] <= NCH - 1 && max_wait[1] <= NCH - 1,
          $sformatf("round-robin wait %0d/%0d cells", max_wait[0], max_wait[1]));
    $display("FIGURE cell_mux cells %0d, L1 cells %0d, longest wait %0d cells, cycles %0d",
             received[0], received[1], max_wait[0] > max_wait[1] ? max_wait[0] : max_wait[1],
             cycle);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
