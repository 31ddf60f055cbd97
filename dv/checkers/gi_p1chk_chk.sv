// ============================================================================
// gi_p1chk_chk.sv : bound assertions for the acquisition P1 timing check
// ============================================================================
module gi_p1chk_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       ctl_restart,
    input wire       busy,
    input wire       reanchor,
    input wire       slip,
    input wire       ok,
    input wire [1:0] refute_q
);

  localparam [1:0] REFUTE_MAX = 2'd2;

  // every check ends in exactly one of pass, re-anchor and slip
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $fell(busy) && !$past(ctl_restart) |-> $rose(ok) ^ reanchor ^ slip);
  a_result_idle :
  assert property (@(posedge clk) disable iff (!rst_n) reanchor || slip |-> !busy);
  a_reanchor_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reanchor |=> !reanchor);

  // the first two refutations since the restart re-anchor, the third and
  // every later one is a slip
  a_reanchor_count :
  assert property (@(posedge clk) disable iff (!rst_n) reanchor |-> $past(refute_q) != REFUTE_MAX);
  a_slip_count :
  assert property (@(posedge clk) disable iff (!rst_n) slip |-> refute_q == REFUTE_MAX);
  a_refute_grows :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_restart)
                   1'b1 |=> (refute_q == $past(refute_q)) || (refute_q == $past(refute_q) + 2'd1));
  a_refute_bound :
  assert property (@(posedge clk) disable iff (!rst_n) refute_q <= REFUTE_MAX);
  a_restart_clears :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_restart |=> refute_q == 2'd0 && !ok);

endmodule

bind bol_gi_p1chk gi_p1chk_chk u_gi_p1chk_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ctl_restart(ctl_restart),
    .busy       (busy),
    .reanchor   (reanchor),
    .slip       (slip),
    .ok         (ok),
    .refute_q   (refute_q)
);
