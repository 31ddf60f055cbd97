// ============================================================================
// tb_fv_adc_fifo.sv : random stimulus for the ADC FIFO assertions
// ============================================================================
module tb_fv_adc_fifo;

  parameter DATA_W = 24;
  parameter ADDR_W = 3;
  parameter SAMPLES = 40000;

  // 48 MHz ADC clock, 400 MHz core clock, with jitter on both
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  always #(104 + $urandom_range(3)) wr_clk = ~wr_clk;
  always #(12 + $urandom_range(1)) rd_clk = ~rd_clk;

  logic              wr_rst_n = 1'b1;
  logic              rd_rst_n = 1'b1;
  logic [DATA_W-1:0] wr_data = '0;
  logic              rd_en = 1'b0;
  wire               rd_valid;
  wire  [DATA_W-1:0] rd_data;
  wire               rd_arrival;
  wire               rd_open;
  wire  [       3:0] rd_drops;

  bol_adc_fifo #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W)
  ) dut (
      .wr_clk    (wr_clk),
      .wr_rst_n  (wr_rst_n),
      .wr_data   (wr_data),
      .rd_clk    (rd_clk),
      .rd_rst_n  (rd_rst_n),
      .rd_en     (rd_en),
      .rd_valid  (rd_valid),
      .rd_data   (rd_data),
      .rd_arrival(rd_arrival),
      .rd_open   (rd_open),
      .rd_drops  (rd_drops)
  );

  // ==========================================================================
  // Stimulus: reader speed changes, resets of either side now and then
  // ==========================================================================
  int pops = 0;
  int ovfs = 0;
  int read_percent = 50;

  always @(posedge wr_clk) wr_data <= $urandom;

  always @(posedge rd_clk) begin
    rd_en <= ($urandom_range(99) < read_percent);
    if (rd_en && rd_valid) pops++;
    ovfs += rd_drops;
  end

  initial begin
    #1;
    wr_rst_n <= 1'b0;
    rd_rst_n <= 1'b0;
    repeat (3) @(posedge wr_clk);
    wr_rst_n <= 1'b1;
    rd_rst_n <= 1'b1;
    for (int phase = 0; phase < 8; phase++) begin
      read_percent = (phase % 4 == 2) ? 1 : (phase % 4 == 3) ? 100 : 2 + $urandom_range(20);
      repeat (SAMPLES / 8) @(posedge wr_clk);
      if (phase % 2 == 0) begin
        wr_rst_n <= 1'b0;
        repeat (2) @(posedge wr_clk);
        wr_rst_n <= 1'b1;
      end else begin
        @(posedge rd_clk);
        rd_rst_n <= 1'b0;
        repeat (5) @(posedge rd_clk);
        rd_rst_n <= 1'b1;
      end
    end
    $display("pops %0d, drops counted %0d", pops, ovfs);
    if (pops > SAMPLES / 2 && ovfs > 0) $display("TEST PASSED");
    else $error("stimulus too weak");
    $finish;
  end

endmodule
