// ============================================================================
// tb_gi_win_common.svh : sample index and P1 results of window testbenches
// ============================================================================
// Included once the testbench has declared widx, STEP_CYC and the P1 inputs.

  // sample index, one step every few cycles
  integer step = 0;
  always @(posedge clk) begin
    if (step == STEP_CYC - 1) begin
      step <= 0;
      widx <= widx + 1;
    end else begin
      step <= step + 1;
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  task automatic wait_widx(input [31:0] target);
    while ($signed(widx - target) < 0) @(posedge clk);
    #0.1;
  endtask

  task automatic decode(input [31:0] sidx, input bit ok, input bit fef, input [3:0] s2);
    @(posedge clk);
    #0.1;
    p1_dec_sidx  = sidx;
    p1_dec_ok    = ok;
    p1_dec_fef   = fef;
    p1_dec_s2    = s2;
    p1_dec_valid = 1'b1;
    @(posedge clk);
    #0.1;
    p1_dec_valid = 1'b0;
  endtask

  task automatic detect(input [31:0] sidx);
    @(posedge clk);
    #0.1;
    p1_det_sidx  = sidx;
    p1_det_valid = 1'b1;
    @(posedge clk);
    #0.1;
    p1_det_valid = 1'b0;
  endtask
