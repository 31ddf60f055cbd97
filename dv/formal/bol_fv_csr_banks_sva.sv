// ============================================================================
// bol_fv_csr_banks_sva.sv : configuration bank properties as assertions
// ============================================================================
module bol_fv_csr_banks_sva #(
    parameter CFG_W = 384
) (
    input wire             clk,
    input wire             rst_n,
    input wire [CFG_W-1:0] pend_q,
    input wire [CFG_W-1:0] bank0_q,
    input wire [CFG_W-1:0] bank1_q,
    input wire             cur_q,
    input wire             other_busy_q,
    input wire             commit_q,
    input wire             cfg_loaded,
    input wire             gi_frame_start,
    input wire             ctl_acq
);

  wire [CFG_W-1:0] bank_cur = cur_q ? bank1_q : bank0_q;
  wire [CFG_W-1:0] bank_other = cur_q ? bank0_q : bank1_q;

  // the banks as they are now, named by last cycle's current flag
  logic cur_past;
  always @(posedge clk) cur_past <= cur_q;
  wire [CFG_W-1:0] was_cur_now = cur_past ? bank1_q : bank0_q;
  wire [CFG_W-1:0] was_other_now = cur_past ? bank0_q : bank1_q;

  // a bank in use never changes
  current_stable : assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> was_cur_now == $past(bank_cur));
  busy_stable : assert property (@(posedge clk) disable iff (!rst_n)
      other_busy_q |=> was_other_now == $past(bank_other));

  // a committed pending copy is frozen and loads as one set
  pending_frozen : assert property (@(posedge clk) disable iff (!rst_n)
      commit_q |=> $stable(pend_q));
  load_whole : assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> (was_other_now == $past(bank_other)) ||
      ((was_other_now == $past(pend_q)) && (cur_q != $past(cur_q))));

  // exclusive ownership: a switch only to a free bank holding a commit
  switch_checked : assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> (cur_q == $past(cur_q)) ||
      (cfg_loaded && $past(commit_q) && !$past(other_busy_q) && (bank_cur == $past(pend_q))));
  loaded_switch : assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> !cfg_loaded || (cur_q != $past(cur_q)));

  // a committed copy loads at the first start with a free bank
  load_progress : assert property (@(posedge clk) disable iff (!rst_n)
      commit_q && !other_busy_q && (gi_frame_start || ctl_acq) |=> cfg_loaded);

endmodule

module bol_fv_csr_apb_sva #(
    parameter NCH = 2,
    parameter CTL_W = 1024
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 psel,
    input wire                 penable,
    input wire                 pwrite,
    input wire [         23:0] paddr,
    input wire                 pready,
    input wire                 pslverr,
    input wire [          1:0] state_q,
    input wire [NCH*CTL_W-1:0] csr_ctl
);

  // The commit flag of each channel is bit 32 of its control vector.
  wire [2:0] sel = paddr[23:21];
  wire cfg_write = psel && penable && (state_q == 2'd0) && pwrite && (paddr[20:17] == 4'd0) &&
       (paddr[16:2] <= 15'd11) && ({1'b0, sel} < NCH);
  wire committed = csr_ctl[sel*CTL_W+32];

  refused : assert property (@(posedge clk) disable iff (!rst_n)
      cfg_write && committed |=> pready && pslverr);

endmodule

bind bol_csr_chan bol_fv_csr_banks_sva #(
    .CFG_W(CFG_W)
) u_fv_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .pend_q        (pend_q),
    .bank0_q       (bank0_q),
    .bank1_q       (bank1_q),
    .cur_q         (cur_q),
    .other_busy_q  (other_busy_q),
    .commit_q      (commit_q),
    .cfg_loaded    (cfg_loaded),
    .gi_frame_start(gi_frame_start),
    .ctl_acq       (ctl_acq)
);

bind bol_csr bol_fv_csr_apb_sva #(
    .NCH  (NCH),
    .CTL_W(CTL_W)
) u_fv_apb_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pready (pready),
    .pslverr(pslverr),
    .state_q(state_q),
    .csr_ctl(csr_ctl)
);
