// ============================================================================
// eq_chk.sv : equalizer handshake, rate and table-bus assertions
// ============================================================================
module eq_chk #(
    parameter FIFO_DEPTH = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        inject,
    input logic [3:0]  queue_count,
    input logic        eq_valid,
    input logic        eq_ready,
    input logic [15:0] eq_re,
    input logic [15:0] eq_im,
    input logic [15:0] eq_csi,
    input logic [15:0] eq_k,
    input logic        eq_first,
    input logic        eq_last,
    input logic [2:0]  eq_cls,
    input logic        eq_split,
    input logic        eq_csi_invalid,
    input logic        pair_take,
    input logic        pair_head_a,
    input logic        pair_full,
    input logic        pair_split,
    input logic        mer_clear,
    input logic        mer_beat_m3,
    input logic        mer_swap,
    input logic [15:0] mer_periods,
    input logic        mer_valid_s12,
    input logic        mer_count_s12,
    input logic        mer_gap_s12,
    input logic        tbl_req,
    input logic [3:0]  tbl_id,
    input logic        tbl_ack,
    input logic [31:0] tbl_rdata,
    input logic [3:0]  occupancy,
    input logic [3:0]  wr_ptr,
    input logic [3:0]  rd_ptr,
    input logic        nf_start,
    input logic        nf_parity,
    input logic        nf_wr,
    input logic        nf_wr_parity,
    input logic        nf_pilot_s6,
    input logic        nf_parity_s6
);

  localparam TBL_MER = 4'd8;
  localparam TBL_WAIT_MAX = 64;
  localparam CLS_DATA = 3'd0;

  // output stream holds until taken
  property p_eq_hold;
    @(posedge clk) disable iff (!rst_n)
      eq_valid && !eq_ready |=> eq_valid && $stable({eq_re, eq_im, eq_csi, eq_k, eq_first, eq_last, eq_split});
  endproperty
  a_eq_hold: assert property (p_eq_hold) else $error("eq_chk: output beat changed before accepted");

  // at most one beat enters the pipeline every three cycles
  property p_rate;
    @(posedge clk) disable iff (!rst_n)
      inject |=> !inject ##1 !inject;
  endproperty
  a_rate: assert property (p_rate) else $error("eq_chk: beats closer than three cycles");

  // input queue bound
  a_queue: assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 8)
  else $error("eq_chk: input queue overflow");

  // reserved FIFO slots never exceeded
  a_occupancy: assert property (@(posedge clk) disable iff (!rst_n) occupancy <= FIFO_DEPTH)
  else $error("eq_chk: occupancy above the FIFO depth");
  a_fifo: assert property (@(posedge clk) disable iff (!rst_n) 4'(wr_ptr - rd_ptr) <= FIFO_DEPTH)
  else $error("eq_chk: output FIFO overflow");

  // split pairs
  a_split_data: assert property (@(posedge clk) disable iff (!rst_n)
      eq_valid && eq_split |-> eq_cls == CLS_DATA)
  else $error("eq_chk: split mark on a beat that is not a data cell");
  a_split_erased: assert property (@(posedge clk) disable iff (!rst_n)
      eq_valid && eq_split |-> eq_csi_invalid && eq_csi == 16'd0)
  else $error("eq_chk: split cell not erased (CSI-invalid with a CSI of zero)");
  a_split_full: assert property (@(posedge clk) disable iff (!rst_n)
      pair_take && pair_head_a |-> pair_full && pair_split)
  else $error("eq_chk: A left the queue unpaired without a full queue or unmarked");

  // MER sets swap only between beats, and every swap counts one period
  a_swap_gap: assert property (@(posedge clk) disable iff (!rst_n) mer_swap |-> !mer_beat_m3)
  else $error("eq_chk: MER set swap in the cycle of a beat's accumulator read");
  a_swap_count: assert property (@(posedge clk) disable iff (!rst_n)
      mer_swap && !mer_clear |=> mer_periods == 16'($past(mer_periods) + 1))
  else $error("eq_chk: MER period count not advanced by a swap");

  // a symbol marked by ce_gap never enters the MER table
  a_gap_mer: assert property (@(posedge clk) disable iff (!rst_n)
      mer_valid_s12 && mer_gap_s12 |-> !mer_count_s12)
  else $error("eq_chk: beat of a ce_gap symbol counted for MER");

  // The factor of a symbol is written before its first continual pilot
  // reaches s6, and before the next symbol starts.
  logic [1:0] nf_pending;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) nf_pending <= 2'b00;
    else begin
      if (nf_wr) nf_pending[nf_wr_parity] <= 1'b0;
      if (nf_start) nf_pending[nf_parity] <= 1'b1;
    end
  end

  a_nf_ready: assert property (@(posedge clk) disable iff (!rst_n)
      nf_pilot_s6 |-> !nf_pending[nf_parity_s6])
  else $error("eq_chk: continual pilot at s6 before its symbol's noise factor");
  a_nf_start: assert property (@(posedge clk) disable iff (!rst_n) nf_start |-> nf_pending == 2'b00)
  else $error("eq_chk: symbol start while a noise factor is pending");

  // table bus
  int unsigned tbl_wait;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tbl_wait <= 0;
    else if (tbl_req && tbl_id == TBL_MER && !tbl_ack) tbl_wait <= tbl_wait + 1;
    else tbl_wait <= 0;
  end

  a_tbl_wait: assert property (@(posedge clk) disable iff (!rst_n) tbl_wait <= TBL_WAIT_MAX)
  else $error("eq_chk: table access waited more than TBL_WAIT_MAX cycles");
  a_tbl_pulse: assert property (@(posedge clk) disable iff (!rst_n) tbl_ack |=> !tbl_ack)
  else $error("eq_chk: table ack longer than one cycle");
  a_tbl_quiet: assert property (@(posedge clk) disable iff (!rst_n) !tbl_ack |-> tbl_rdata == 0)
  else $error("eq_chk: table read data not zero outside an ack");

endmodule

bind bol_eq eq_chk u_eq_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .inject     (inject),
    .queue_count(u_pair.count),
    .eq_valid (eq_valid),
    .eq_ready (eq_ready),
    .eq_re    (eq_re),
    .eq_im    (eq_im),
    .eq_csi   (eq_csi),
    .eq_k     (eq_k),
    .eq_first (eq_first),
    .eq_last  (eq_last),
    .eq_cls   (eq_cls),
    .eq_split (eq_split),
    .eq_csi_invalid(eq_csi_invalid),
    .pair_take  (u_pair.take),
    .pair_head_a(u_pair.head_a),
    .pair_full  (u_pair.full),
    .pair_split (u_pair.out_split),
    .mer_clear  (ctl_restart),
    .mer_beat_m3(u_mer.v_m3),
    .mer_swap   (u_mer.swap_m5),
    .mer_periods(u_mer.done_periods_q),
    .mer_valid_s12(v_q[12]),
    .mer_count_s12(count_s12),
    .mer_gap_s12  (sym_gap_q[info_q[12][IF_PAR]]),
    .tbl_req  (tbl_req),
    .tbl_id   (tbl_id),
    .tbl_ack  (tbl_ack),
    .tbl_rdata(tbl_rdata),
    .occupancy(occupancy_q),
    .wr_ptr   (wr_ptr_q),
    .rd_ptr   (rd_ptr_q),
    .nf_start    (u_nv.sym_start),
    .nf_parity   (u_nv.sym_parity),
    .nf_wr       (u_nv.factor_wr),
    .nf_wr_parity(u_nv.factor_parity),
    .nf_pilot_s6 (u_nv.pilot_s6),
    .nf_parity_s6(u_nv.parity_s6)
);
