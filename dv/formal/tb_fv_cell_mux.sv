// ============================================================================
// tb_fv_cell_mux.sv : random stimulus for the mux assertions
// ============================================================================
module tb_fv_cell_mux;

  parameter NCH = 4;
  parameter CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [   NCH-1:0] in_valid = '0;
  logic [NCH*48-1:0] in_data = '0;
  logic [NCH*48-1:0] in_user = '0;
  logic [   NCH-1:0] in_last = '0;
  logic [   NCH-1:0] in_l1 = '0;
  logic              cell_tready = 1'b0;
  logic              l1_tready = 1'b0;
  wire  [   NCH-1:0] in_ready;
  wire               cell_tvalid;
  wire  [      47:0] cell_tdata;
  wire  [      47:0] cell_tuser;
  wire  [       1:0] cell_tid;
  wire               cell_tlast;
  wire               l1_tvalid;
  wire  [      47:0] l1_tdata;
  wire  [      47:0] l1_tuser;
  wire  [       1:0] l1_tid;
  wire               l1_tlast;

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
  // Sources hold a beat until taken, sinks stall at random
  // ==========================================================================
  int beats = 0;
  int waited = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= '0;
    end else begin
      for (int c = 0; c < NCH; c++) begin
        if (!in_valid[c] || in_ready[c]) begin
          in_valid[c] <= ($urandom_range(99) < 60);
          in_data[c*48+:48] <= {$urandom, $urandom};
          in_user[c*48+:48] <= {$urandom, $urandom};
          in_last[c] <= $urandom_range(1);
          in_l1[c] <= ($urandom_range(99) < 30);
        end
        if (in_valid[c] && in_ready[c]) beats++;
        if (in_valid[c] && !in_ready[c]) waited++;
      end
    end
    cell_tready <= ($urandom_range(99) < 70);
    l1_tready   <= ($urandom_range(99) < 50);
  end

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("NCH %0d, beats %0d, waiting cycles %0d", NCH, beats, waited);
    if (beats > CYCLES / 2) $display("TEST PASSED");
    else $error("too few beats");
    $finish;
  end

endmodule
