// ============================================================================
// tb_gi_win_p1det.svh : P1 detector model of the window testbenches
// ============================================================================
// Included after tb_gi_win_common.svh. The testbench sets DET_LAT and
// DEC_LAT, in samples from the P1 start.

  // ==========================================================================
  // P1 detector model
  // ==========================================================================
  // Every queued P1 is detected and decoded at the latencies above, in
  // position order.
  reg [31:0] p1_pos[0:15];
  integer n_p1 = 0, n_det = 0, n_dec = 0;

  always @(posedge clk) begin
    p1_det_valid <= 1'b0;
    p1_dec_valid <= 1'b0;
    if (n_det < n_p1 && $signed(widx - (p1_pos[n_det] + DET_LAT)) >= 0) begin
      p1_det_valid <= 1'b1;
      p1_det_sidx  <= p1_pos[n_det];
      n_det = n_det + 1;
    end else if (n_dec < n_det && $signed(widx - (p1_pos[n_dec] + DEC_LAT)) >= 0) begin
      p1_dec_valid <= 1'b1;
      p1_dec_ok    <= 1'b1;
      p1_dec_fef   <= 1'b0;
      p1_dec_s2    <= S2_1K;
      p1_dec_sidx  <= p1_pos[n_dec];
      n_dec = n_dec + 1;
    end
  end

  task automatic send_p1(input [31:0] sidx);
    p1_pos[n_p1] = sidx;
    n_p1 = n_p1 + 1;
  endtask

  // symbols of a frame at f whose window, at offset off, ends before sample s
  function automatic integer ended(input [31:0] f, input integer off, input [31:0] s);
    integer k;
    ended = 0;
    for (k = 0; k < 64; k = k + 1) begin
      if ($signed(s - (f + k * NG + G - WADV + N + off)) > 0) ended = k + 1;
    end
  endfunction
