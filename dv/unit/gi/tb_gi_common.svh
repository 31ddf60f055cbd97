// ============================================================================
// tb_gi_common.svh : clock, reset, watchdog and verdict of the gi testbenches
// ============================================================================
// Included in the module body of each testbench after its WATCHDOG localparam.

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.25 clk = ~clk;

  integer errors = 0;
  integer cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: no completion after %0d cycles", WATCHDOG);
      $finish;
    end
  end

  task automatic fail(input string what);
    errors = errors + 1;
    $display("ERROR t=%0d %s", cycle, what);
  endtask

  task automatic finish_test();
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  endtask
