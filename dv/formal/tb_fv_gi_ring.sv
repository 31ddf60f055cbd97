// ============================================================================
// tb_fv_gi_ring.sv : random stimulus for the ring read port assertions
// ============================================================================
module tb_fv_gi_ring;

  parameter MAX_FFT_LOG2 = 6;
  parameter CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic        wr_valid = 1'b0;
  logic [31:0] wr_sidx = '0;
  logic [23:0] wr_data = '0;
  logic        mr_req = 1'b0;
  logic [31:0] mr_sidx = '0;
  logic        rr_req = 1'b0;
  logic [31:0] rr_sidx = '0;
  wire         mr_gnt;
  wire         mr_valid;
  wire  [23:0] mr_data;
  wire         rr_gnt;
  wire         rr_valid;
  wire  [95:0] rr_data;
  wire  [31:0] widx;

  bol_gi_ring #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wr_valid),
      .wr_sidx (wr_sidx),
      .wr_data (wr_data),
      .mr_req  (mr_req),
      .mr_sidx (mr_sidx),
      .mr_gnt  (mr_gnt),
      .mr_valid(mr_valid),
      .mr_data (mr_data),
      .rr_req  (rr_req),
      .rr_sidx (rr_sidx),
      .rr_gnt  (rr_gnt),
      .rr_valid(rr_valid),
      .rr_data (rr_data),
      .widx    (widx)
  );

  // ==========================================================================
  // Writes in index order, reads anywhere
  // ==========================================================================
  int reads = 0;
  logic [31:0] next_sidx = 32'hFFFF_FF00;

  always @(posedge clk) begin
    wr_valid <= ($urandom_range(99) < 40);
    if (wr_valid) next_sidx <= next_sidx + 1;
    wr_sidx <= wr_valid ? next_sidx + 1 : next_sidx;
    wr_data <= $urandom;
    if (!mr_req || mr_gnt) begin
      mr_req  <= ($urandom_range(99) < 30);
      mr_sidx <= next_sidx - $urandom_range(1 << MAX_FFT_LOG2);
    end
    if (!rr_req || rr_gnt) begin
      rr_req  <= ($urandom_range(99) < 50);
      rr_sidx <= next_sidx - $urandom_range(1 << MAX_FFT_LOG2);
    end
    if (rst_n && (mr_gnt || rr_gnt)) reads++;
  end

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("reads %0d", reads);
    if (reads > CYCLES / 4) $display("TEST PASSED");
    else $error("too few reads");
    $finish;
  end

endmodule
