// ============================================================================
// tb_gi_win_reach.svh : job window starts within the overrun reach
// ============================================================================
// Included after tb_gi_win_jobs.svh.

  // samples behind the write index that the overrun check of the transform
  // still loads
  localparam REACH = 2 * MAX_FFT - 64;

  integer age, max_age;

  initial max_age = 0;
  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready) begin
      age = $signed(widx - job_tag[JT_WSTART_LSB+:SIDX_W]);
      if (age > max_age) max_age = age;
      if (age > REACH)
        fail($sformatf("job symbol %0d starts %0d samples back, beyond %0d",
                       job_tag[JT_SYM_LSB+:SYM_W], age, REACH));
    end
  end
