// ============================================================================
// rsmp_chk.sv : bol_rsmp bound checker
// ============================================================================
module rsmp_chk (
    input wire          clk,
    input wire          rst_n,
    input wire [1023:0] ctl_vec,
    input wire          ctl_restart,
    input wire          gi_found_valid,
    input wire          start_busy,
    input wire [  47:0] tim_start,
    input wire          tbl_req,
    input wire          tbl_we,
    input wire [   3:0] tbl_id,
    input wire          tbl_ack,
    input wire [  31:0] tbl_rdata,
    input wire          in_valid,
    input wire          in_ready,
    input wire [  15:0] in_i,
    input wire [  15:0] in_q,
    input wire          rsmp_valid,
    input wire          rsmp_ready,
    input wire [  11:0] rsmp_i,
    input wire [  11:0] rsmp_q,
    input wire [  31:0] rsmp_sidx
);

`include "bol_defs.vh"
`include "bol_regs.vh"

  // A testbench that stalls the output on purpose turns the rate check off
  // with +NO_READY_CHK. Every other check stays on.
  bit ready_check = 1'b1;

  initial begin
    if ($test$plusargs("NO_READY_CHK")) ready_check = 1'b0;
  end

  // ==========================================================================
  // Output stream
  // ==========================================================================
  a_consumer_rate :
  assert property (@(posedge clk) disable iff (!rst_n || !ready_check) rsmp_valid |-> rsmp_ready)
  else $error("elementary-rate consumer refused a beat");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsmp_valid && !rsmp_ready |=> rsmp_valid && $stable({rsmp_i, rsmp_q, rsmp_sidx}))
  else $error("output beat changed before it was accepted");

  a_sidx_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsmp_valid && rsmp_ready |=> rsmp_sidx == $past(rsmp_sidx) + 32'd1)
  else $error("sample index did not advance by one");

  // ==========================================================================
  // Starting value of the sampling loop
  // ==========================================================================
  // A guard found counts only outside a restart cycle, and a restart ends it.
  bit start_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_taken <= 1'b0;
    else if (ctl_restart) start_taken <= 1'b0;
    else if (gi_found_valid) start_taken <= 1'b1;
  end

  a_start_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_restart |=> !start_busy && tim_start == 48'd0)
  else $error("start multiply or start value survived a restart");

  a_start_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !start_taken |-> tim_start == 48'd0)
  else $error("start value without a guard found since the restart");

  c_start_restart_busy :
  cover property (@(posedge clk) disable iff (!rst_n) start_busy && ctl_restart);

  c_start_restart_found :
  cover property (@(posedge clk) disable iff (!rst_n) gi_found_valid && ctl_restart);

  // ==========================================================================
  // Input stream and table bus
  // ==========================================================================
  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown({in_i, in_q}))
  else $error("unknown input sample");

  a_tbl_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ack |=> !tbl_ack)
  else $error("table acknowledge longer than one cycle");

  a_tbl_owner :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ack |-> $past(tbl_req && tbl_id == TBL_CHFILT))
  else $error("acknowledge for a table id this unit does not own");

  a_tbl_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !tbl_ack |-> tbl_rdata == 32'd0)
  else $error("table read data without an acknowledge");

  a_tbl_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_req && tbl_we && tbl_id == TBL_CHFILT |-> !ctl_vec[CTL_RUN_LSB])
  else $error("channel filter written while the channel runs");

endmodule

bind bol_rsmp rsmp_chk u_rsmp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctl_vec       (ctl_vec),
    .ctl_restart   (ctl_restart),
    .gi_found_valid(gi_found_valid),
    .start_busy    (start_busy_q),
    .tim_start     (tim_start_q),
    .tbl_req       (tbl_req),
    .tbl_we        (tbl_we),
    .tbl_id        (tbl_id),
    .tbl_ack       (tbl_ack),
    .tbl_rdata     (tbl_rdata),
    .in_valid      (in_valid),
    .in_ready      (in_ready),
    .in_i          (in_i),
    .in_q          (in_q),
    .rsmp_valid    (rsmp_valid),
    .rsmp_ready    (rsmp_ready),
    .rsmp_i        (rsmp_i),
    .rsmp_q        (rsmp_q),
    .rsmp_sidx     (rsmp_sidx)
);
