// ============================================================================
// csr_chk.sv : APB, table bus, bank and capture assertions
// ============================================================================
module bol_csr_chk #(
    parameter NCH = 2
) (
    input wire           clk,
    input wire           rst_n,
    input wire           psel,
    input wire           penable,
    input wire           pready,
    input wire           pslverr,
    input wire [NCH-1:0] tbl_req,
    input wire [NCH-1:0] tbl_ack,
    input wire           tbl_we,
    input wire [3:0]     tbl_id,
    input wire [14:0]    tbl_addr,
    input wire [31:0]    tbl_wdata,
    input wire           tbl_expire
);

  // ==========================================================================
  // APB response
  // ==========================================================================
  a_ready_in_access : assert property (@(posedge clk) disable iff (!rst_n)
      pready |-> psel && penable);
  a_err_with_ready : assert property (@(posedge clk) disable iff (!rst_n)
      pslverr |-> pready);
  a_one_cycle_ready : assert property (@(posedge clk) disable iff (!rst_n)
      pready |=> !pready);
  a_ready_low_in_reset : assert property (@(posedge clk)
      !rst_n |-> !pready);

  // ==========================================================================
  // Table request held until acknowledged or expired
  // ==========================================================================
  genvar ch;
  generate
    for (ch = 0; ch < NCH; ch = ch + 1) begin : g_ch
      a_req_hold : assert property (@(posedge clk) disable iff (!rst_n)
          tbl_req[ch] && !tbl_ack[ch] && !tbl_expire |=> tbl_req[ch]);
      a_req_stable : assert property (@(posedge clk) disable iff (!rst_n)
          tbl_req[ch] && !tbl_ack[ch] && !tbl_expire |=>
          $stable({tbl_we, tbl_id, tbl_addr, tbl_wdata}));
      a_req_drop : assert property (@(posedge clk) disable iff (!rst_n)
          tbl_req[ch] && tbl_ack[ch] |=> !tbl_req[ch]);
    end
  endgenerate

endmodule

module bol_csr_chan_chk #(
    parameter CFG_W = 384
) (
    input wire             clk,
    input wire             rst_n,
    input wire [CFG_W-1:0] bank0_q,
    input wire [CFG_W-1:0] bank1_q,
    input wire             cur_q,
    input wire             other_busy_q,
    input wire             commit_q,
    input wire             gi_frame_start,
    input wire             ctl_acq,
    input wire             wr_cfg,
    input wire             cell_frame_done,
    input wire             drain_free,
    input wire             drained,
    input wire             tbl_open
);

  // ==========================================================================
  // Banks in use never change
  // ==========================================================================
  a_bank0_stable : assert property (@(posedge clk) disable iff (!rst_n)
      !$stable(bank0_q) |-> $past(cur_q && !other_busy_q));
  a_bank1_stable : assert property (@(posedge clk) disable iff (!rst_n)
      !$stable(bank1_q) |-> $past(!cur_q && !other_busy_q));
  a_switch_at_start : assert property (@(posedge clk) disable iff (!rst_n)
      !$stable(cur_q) |-> $past((gi_frame_start || ctl_acq) && commit_q));
  a_pending_locked : assert property (@(posedge clk) disable iff (!rst_n)
      wr_cfg |-> !commit_q);

  // ==========================================================================
  // Release and window only with the channel drained
  // ==========================================================================
  a_release_cause : assert property (@(posedge clk) disable iff (!rst_n)
      $fell(other_busy_q) |-> $past(cell_frame_done || drain_free));
  a_window_drained : assert property (@(posedge clk) disable iff (!rst_n)
      tbl_open |-> drained && !commit_q);

endmodule

bind bol_csr bol_csr_chk #(
    .NCH(NCH)
) u_csr_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (psel),
    .penable   (penable),
    .pready    (pready),
    .pslverr   (pslverr),
    .tbl_req   (tbl_req),
    .tbl_ack   (tbl_ack),
    .tbl_we    (tbl_we),
    .tbl_id    (tbl_id),
    .tbl_addr  (tbl_addr),
    .tbl_wdata (tbl_wdata),
    .tbl_expire(tbl_expire)
);

bind bol_csr_chan bol_csr_chan_chk #(
    .CFG_W(CFG_W)
) u_chan_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .bank0_q       (bank0_q),
    .bank1_q       (bank1_q),
    .cur_q         (cur_q),
    .other_busy_q  (other_busy_q),
    .commit_q      (commit_q),
    .gi_frame_start(gi_frame_start),
    .ctl_acq       (ctl_acq),
    .wr_cfg        (wr_cfg),
    .cell_frame_done(cell_frame_done),
    .drain_free    (drain_free),
    .drained       (drained),
    .tbl_open      (tbl_open)
);

// ============================================================================
// Capture RAM port and state
// ============================================================================
module bol_csr_cap_chk (
    input wire clk,
    input wire rst_n,
    input wire wr_v_q,
    input wire rd_en,
    input wire busy_q,
    input wire done_q,
    input wire fin_q
);

  a_one_port_user : assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_v_q && rd_en));
  a_no_write_when_done : assert property (@(posedge clk) disable iff (!rst_n)
      wr_v_q |-> !done_q);
  a_busy_not_done : assert property (@(posedge clk) disable iff (!rst_n)
      busy_q |-> !done_q);
  a_done_after_last_write : assert property (@(posedge clk) disable iff (!rst_n)
      $rose(done_q) |-> $past(fin_q));

endmodule

bind bol_csr_cap_cir bol_csr_cap_chk u_cap_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .wr_v_q(wr_v_q),
    .rd_en (rd_en),
    .busy_q(busy_q),
    .done_q(done_q),
    .fin_q (fin_q)
);

bind bol_csr_cap_con bol_csr_cap_chk u_cap_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .wr_v_q(wr_v_q),
    .rd_en (rd_en),
    .busy_q(busy_q),
    .done_q(done_q),
    .fin_q (fin_q)
);

// ============================================================================
// Impulse-response capture, MISO pair
// ============================================================================
module bol_csr_cap_cir_chk #(
    parameter CNT_W = 15,
    parameter EXP_W = 6
) (
    input wire             clk,
    input wire             rst_n,
    input wire             start,
    input wire             job_label0,
    input wire             pair_wait,
    input wire             busy_q,
    input wire             miso_q,
    input wire             odd_q,
    input wire             fin_q,
    input wire [EXP_W-1:0] exp2_q,
    input wire [CNT_W-1:0] count_q
);

  localparam [CNT_W-1:0] CNT_FULL = 1 << (CNT_W - 1);

  a_start_label0 : assert property (@(posedge clk) disable iff (!rst_n)
      start |-> job_label0);
  a_no_start_in_pair : assert property (@(posedge clk) disable iff (!rst_n)
      pair_wait |-> !start);
  a_odd_in_pair : assert property (@(posedge clk) disable iff (!rst_n)
      odd_q |-> busy_q && miso_q);
  a_pair_done_after_odd : assert property (@(posedge clk) disable iff (!rst_n)
      fin_q && miso_q |-> $past(odd_q));
  a_siso_exp2_zero : assert property (@(posedge clk) disable iff (!rst_n)
      !miso_q |-> exp2_q == '0);
  a_count_in_ram : assert property (@(posedge clk) disable iff (!rst_n)
      count_q <= CNT_FULL);

endmodule

bind bol_csr_cap_cir bol_csr_cap_cir_chk #(
    .CNT_W(CNT_W),
    .EXP_W(EXP_W)
) u_cap_cir_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .job_label0(job_label0),
    .pair_wait (pair_wait),
    .busy_q    (busy_q),
    .miso_q    (miso_q),
    .odd_q     (odd_q),
    .fin_q     (fin_q),
    .exp2_q    (exp2_q),
    .count_q   (count_q)
);
