// ============================================================================
// adc_chk.sv : bol_adc bound checker
// ============================================================================
module adc_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        adc_out_valid,
    input wire        adc_out_ready,
    input wire [15:0] adc_out_i,
    input wire [15:0] adc_out_q,
    input wire        fifo_pop,
    input wire        fifo_valid,
    input wire        fifo_open,
    input wire        sig_present,
    input wire        in_valid_s0,
    input wire        hb_job_done,
    input wire [ 2:0] hb_pend,
    input wire [ 1:0] hb_pairs,
    input wire [ 9:0] tuner_gain,
    input wire [ 5:0] ovf_pend
);

  // ==========================================================================
  // Output stream
  // ==========================================================================
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    adc_out_valid && !adc_out_ready |=> adc_out_valid && $stable({adc_out_i, adc_out_q}))
  else $error("output beat changed before it was accepted");

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) adc_out_valid |-> !$isunknown({adc_out_i, adc_out_q}))
  else $error("unknown output sample");

  // ==========================================================================
  // FIFO and half-band invariants
  // ==========================================================================
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_valid)
  else $error("FIFO popped while empty");

  a_closed_no_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_open |-> !fifo_valid)
  else $error("FIFO offered a sample while closed");

  // an ADC reset taken by the core side is a loss of signal
  a_closed_absent :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_open |=> !sig_present)
  else $error("signal presence high while the FIFO is closed");

  a_pend_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hb_pend <= 3'd6)
  else $error("half-band credit above six samples");

  // The credit takes a pop in its own cycle and the first stage one cycle
  // later, so the credit is a count kept from that stage plus the pop the
  // stage holds. A pop seen by one of them alone breaks the equality.
  reg [2:0] stage_credit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_credit_q <= 3'd0;
    else stage_credit_q <= stage_credit_q + {2'b00, in_valid_s0} - {hb_job_done, 1'b0};
  end

  a_credit_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    {1'b0, hb_pend} == {1'b0, stage_credit_q} + {3'b000, in_valid_s0})
  else $error("half-band credit and first stage disagree on a pop");

  a_pairs_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hb_pairs <= 2'd3)
  else $error("half-band pair count out of range");

  a_ovf_pend_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ovf_pend != 6'h3F)
  else $error("overflow events pending at saturation, count no longer exact");

  a_gain_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tuner_gain))
  else $error("unknown tuner gain word");

endmodule

bind bol_adc adc_chk u_adc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .adc_out_valid(adc_out_valid),
    .adc_out_ready(adc_out_ready),
    .adc_out_i    (adc_out_i),
    .adc_out_q    (adc_out_q),
    .fifo_pop     (fifo_pop),
    .fifo_valid   (fifo_valid),
    .fifo_open    (fifo_open),
    .sig_present  (adc_sig_present),
    .in_valid_s0  (in_valid_s0),
    .hb_job_done  (u_hb.job_done),
    .hb_pend      (u_hb.pend_q),
    .hb_pairs     (u_hb.pairs_q),
    .tuner_gain   (tuner_gain),
    .ovf_pend     (ovf_pend_q)
);

// ============================================================================
// IQ loop steps from the image measurement
// ============================================================================
module adc_iqimg_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       lock,
    input wire       enable,
    input wire       mode_q,
    input wire       step_valid,
    input wire [4:0] shift_q
);

  a_img_mode_lock :
  assert property (@(posedge clk) disable iff (!rst_n) !lock || !enable |=> !mode_q)
  else $error("image mode held out of lock or with the IQ loop disabled");

  a_img_step_mode :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> mode_q)
  else $error("image step outside the image mode");

  a_img_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n) shift_q >= 5'd3 && shift_q <= 5'd17)
  else $error("image gear shift out of range");

endmodule

bind bol_adc_iqimg adc_iqimg_chk u_adc_iqimg_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .lock      (lock),
    .enable    (enable),
    .mode_q    (mode_q),
    .step_valid(step_valid),
    .shift_q   (shift_q)
);
