// ============================================================================
// tb_eq_recip.sv : reciprocal precision over the whole input range
// ============================================================================
module tb_eq_recip;

  localparam IN_W = 32;
  localparam LAT = 7;
  localparam STEPS = 4096;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg  [IN_W-1:0] x = '0;
  wire            zero;
  wire [4:0]      msb;
  wire [17:0]     mant;
  wire [17:0]     recip;

  bol_eq_recip #(
      .IN_W(IN_W)
  ) u_dut (
      .clk  (clk),
      .x    (x),
      .zero (zero),
      .msb  (msb),
      .mant (mant),
      .recip(recip)
  );

  reg [IN_W-1:0] x_hist[0:LAT];
  integer cycle = 0;
  integer checked = 0;
  real worst = 0.0;
  real sum_err = 0.0;
  real exact, got, err;
  integer worst_x = 0;
  integer bad = 0;

  always @(posedge clk) begin
    integer i;
    x_hist[0] <= x;
    for (i = 1; i <= LAT; i = i + 1) x_hist[i] <= x_hist[i-1];
    cycle <= cycle + 1;
    if (cycle > 40000000) $fatal(1, "watchdog");
  end

  // results of the input presented LAT cycles ago
  always @(negedge clk) begin
    if (cycle > LAT + 1) begin
      if (x_hist[LAT-1] == 0) begin
        if (!zero) bad = bad + 1;
      end else begin
        exact = 1.0 / $itor(x_hist[LAT-1]);
        got = $itor(recip) * (2.0 ** (-17.0 - $itor(msb)));
        err = (got - exact) / exact;
        if (err < 0) err = -err;
        sum_err = sum_err + err;
        checked = checked + 1;
        if (err > worst) begin
          worst = err;
          worst_x = x_hist[LAT-1];
        end
        if (zero) bad = bad + 1;
      end
    end
  end

  integer msb_index, step;
  reg [63:0] value;
  initial begin
    repeat (2) @(posedge clk);
    for (msb_index = 0; msb_index < IN_W; msb_index = msb_index + 1) begin
      for (step = 0; step < STEPS; step = step + 1) begin
        value = (64'd1 << msb_index) + (((64'd1 << msb_index) * step) / STEPS);
        @(posedge clk) x <= value[IN_W-1:0];
        @(posedge clk) x <= value[IN_W-1:0] | ($urandom & ((1 << (msb_index > 12 ? msb_index - 12 : 0)) - 1));
      end
      @(posedge clk) x <= (msb_index == IN_W - 1) ? {IN_W{1'b1}} : (64'd2 << msb_index) - 1;
    end
    @(posedge clk) x <= '0;
    repeat (LAT + 3) @(posedge clk);
    $display("RESULT %0d %e %e %0d %0d", checked, worst, sum_err / checked, worst_x, bad);
    $finish;
  end

endmodule
