// ============================================================================
// gi_align_chk.sv : bound assertions for the DVB-T frame alignment
// ============================================================================
module gi_align_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        ctl_restart,
    input wire [ 1:0] st_q,
    input wire        busy,
    input wire        step,
    input wire        quiet,
    input wire        aligned,
    input wire [11:0] pos_q,
    input wire [11:0] len_q,
    input wire [11:0] sym,
    input wire        frame_go,
    input wire        part,
    input wire        cut
);

  localparam [1:0] A_IDLE = 2'd0;
  localparam [1:0] A_DONE = 2'd2;

  // the symbol count holds while the remainder runs
  a_no_step_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (st_q != A_IDLE) |-> !step);

  a_sym_stable :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_restart)
                   (st_q != A_IDLE) && !$past(ctl_restart) |-> $stable(sym));

  a_start_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (st_q == A_IDLE) && busy |-> quiet);

  // a position is always inside the frame
  a_pos_range :
  assert property (@(posedge clk) disable iff (!rst_n) aligned |-> (pos_q < len_q));

  a_aligned_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $rose(aligned) |-> $past(st_q) == A_DONE);

  // a partial frame only from an aligned position other than 0
  a_part_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) part |-> aligned && (pos_q != 12'd0));

  // a cut onto position 0 starts no partial frame
  a_cut_zero :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> aligned && (pos_q == 12'd0) && !part);

  a_part_taken :
  assert property (@(posedge clk) disable iff (!rst_n) part && frame_go |=> !part);

endmodule

bind bol_gi_align gi_align_chk u_gi_align_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ctl_restart(ctl_restart),
    .st_q       (st_q),
    .busy       (busy),
    .step       (step),
    .quiet      (quiet),
    .aligned    (aligned),
    .pos_q      (pos_q),
    .len_q      (len_q),
    .sym        (sym),
    .frame_go   (frame_go),
    .part       (part),
    .cut        (cut)
);
