// ============================================================================
// chest_chk.sv : bound assertions for bol_chest
// ============================================================================
module chest_chk #(
    parameter PAYLOAD_W      = 300,
    parameter JT_W_P         = 204,
    parameter JT_STYPE_LSB_P = 28
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 ce_valid,
    input wire                 ce_ready,
    input wire                 ce_first,
    input wire                 ce_last,
    input wire [PAYLOAD_W-1:0] ce_payload,
    input wire                 ctl_restart,
    input wire                 ul_start,
    input wire                 ul_dd_we,
    input wire [          1:0] ul_slot,
    input wire                 eq_dd_rd,
    input wire [          1:0] eq_slot,
    input wire                 ul_pm_we,
    input wire                 pe_we,
    input wire                 eq_start,
    input wire                 eq_idle,
    input wire [          2:0] slot_count,
    input wire                 own_tbl_ack,
    input wire                 dat_room,
    input wire                 dat_empty,
    input wire                 cir_job_valid,
    input wire                 cir_job_ready,
    input wire [   JT_W_P-1:0] cir_job_tag,
    input wire                 cl_valid,
    input wire                 cl_ready,
    input wire [         31:0] cl_data,
    input wire                 col_zero,
    input wire                 eq_gap,
    input wire                 ce_gap,
    input wire                 ce_probe,
    input wire                 probe_unload
);

  // --------------------------------------------------------------------------
  // Output handshake
  // --------------------------------------------------------------------------
  a_ce_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ce_valid && !ce_ready |=> ce_valid && $stable(
      ce_payload
  ))
  else $error("ce beat changed or withdrawn under backpressure");

  // a restart flushes the channel's CIR job, so the request may fall
  a_cir_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cir_job_valid && !cir_job_ready && !ctl_restart |=> cir_job_valid && $stable(
      cir_job_tag
  ))
  else $error("CIR request changed or withdrawn before it was accepted");

  a_cl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cl_valid && !cl_ready && !ctl_restart |=> cl_valid && $stable(
      cl_data
  ))
  else $error("CIR sample changed or withdrawn before it was taken");

  // --------------------------------------------------------------------------
  // Memory ports
  // --------------------------------------------------------------------------
  a_slot_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ul_dd_we && eq_dd_rd && (ul_slot == eq_slot)))
  else $error("data-delay slot written and read in one cycle");

  a_pilot_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(ul_pm_we && pe_we))
  else $error("unload and P2 estimate write the pilot memory together");

  // --------------------------------------------------------------------------
  // Slots and sequencing
  // --------------------------------------------------------------------------
  a_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n) slot_count <= 3'd4)
  else $error("more than four data-delay slots in use");

  a_unload_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ul_start |-> slot_count < 3'd4)
  else $error("unload started with every slot in use");

  a_eq_start :
  assert property (@(posedge clk) disable iff (!rst_n) eq_start |-> $past(eq_idle))
  else $error("equalization started while the pass was busy");

  a_tbl_ack :
  assert property (@(posedge clk) disable iff (!rst_n) own_tbl_ack |=> !own_tbl_ack)
  else $error("table acknowledge longer than one cycle");

  // --------------------------------------------------------------------------
  // Equalization rate: with the port ready, beats of a symbol are at most four
  // cycles apart
  // --------------------------------------------------------------------------
  reg in_symbol;
  integer gap;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_symbol <= 1'b0;
      gap       <= 0;
    end else begin
      if (ce_valid && ce_ready) begin
        in_symbol <= !ce_last;
        gap       <= 0;
      end else if (in_symbol) begin
        gap <= ce_ready ? gap + 1 : 0;
      end
    end
  end

  a_rate :
  assert property (@(posedge clk) disable iff (!rst_n) gap <= 4)
  else $error("equalization slower than one cell every four cycles");

  c_room_low :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(dat_room));

  // an empty delay has room for any next data job
  a_empty_room :
  assert property (@(posedge clk) disable iff (!rst_n) dat_empty |-> dat_room)
  else $error("empty data delay without dat_room");

  a_empty_slots :
  assert property (@(posedge clk) disable iff (!rst_n) dat_empty |-> ($past(slot_count) == 3'd0))
  else $error("dat_empty with a slot in use");

  // --------------------------------------------------------------------------
  // Columns without observation
  // --------------------------------------------------------------------------
  a_zero_marked :
  assert property (@(posedge clk) disable iff (!rst_n) col_zero |-> eq_gap)
  else $error("zero column in a pass not marked eq_gap");

  a_gap_held :
  assert property (@(posedge clk) disable iff (!rst_n) ce_valid |-> $stable(ce_gap) || ce_first)
  else $error("ce_gap changed within a symbol");

  c_gap_pass :
  cover property (@(posedge clk) disable iff (!rst_n) col_zero);

  // --------------------------------------------------------------------------
  // Window probes: no cell leaves and no slot is written
  // --------------------------------------------------------------------------
  a_probe_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ce_valid |-> !ce_probe)
  else $error("a window probe reached the ce port");

  a_probe_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !(ul_dd_we && probe_unload))
  else $error("a window probe wrote the data delay");

  c_probe_job :
  cover property (@(posedge clk) disable iff (!rst_n)
    cir_job_valid && cir_job_ready && (cir_job_tag[JT_STYPE_LSB_P+:3] == 3'd6));

endmodule

bind bol_chest chest_chk #(
    .PAYLOAD_W     (7 * FFT_W + 2 * EXP_W + CLS_W + K_W + 2 + JT_W),
    .JT_W_P        (JT_W),
    .JT_STYPE_LSB_P(JT_STYPE_LSB)
) u_chest_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ce_valid(ce_valid),
    .ce_ready(ce_ready),
    .ce_first(ce_first),
    .ce_last(ce_last),
    .ce_payload({
      ce_cell_re,
      ce_cell_im,
      ce_h_re,
      ce_h_im,
      ce_h2_re,
      ce_h2_im,
      ce_exp_cell,
      ce_exp_h,
      ce_cls,
      ce_ref,
      ce_k,
      ce_first,
      ce_last,
      ce_tag
    }),
    .ctl_restart(ctl_restart),
    .ul_start(ul_start),
    .ul_dd_we(ul_dd_we),
    .ul_slot(ul_slot),
    .eq_dd_rd(eq_dd_rd),
    .eq_slot(eq_slot),
    .ul_pm_we(ul_pm_we),
    .pe_we(pe_we),
    .eq_start(eq_start),
    .eq_idle(eq_idle),
    .slot_count(u_ctrl.count_q),
    .own_tbl_ack(tbl_ack_q),
    .dat_room(dat_room),
    .dat_empty(dat_empty),
    .cir_job_valid(cir_job_valid),
    .cir_job_ready(cir_job_ready),
    .cir_job_tag(cir_job_tag),
    .cl_valid(cl_valid),
    .cl_ready(cl_ready),
    .cl_data({cl_im, cl_re}),
    .col_zero(u_col.issue && (u_col.mode_i == 3'd0)),
    .eq_gap(eq_gap),
    .ce_gap(ce_gap),
    .ce_probe(ce_tag[JT_STYPE_LSB+:STYPE_W] == STYPE_PROBE),
    .probe_unload(u_unload.probe_q)
);

// ============================================================================
// Column turn queue
// ============================================================================
module chest_turn_chk (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] inflight_q,
    input wire [3:0] count_q,
    input wire       out_valid,
    input wire       out_pop,
    input wire       in_pop,
    input wire       in_valid
);

  a_turn_room :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q + count_q <= 4'd8)
  else $error("column turn queue over its depth");

  a_turn_pop :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop |-> out_valid)
  else $error("turned column popped from an empty queue");

  a_turn_take :
  assert property (@(posedge clk) disable iff (!rst_n) in_pop |-> in_valid)
  else $error("column taken while none is offered");

endmodule

bind bol_chest_turn chest_turn_chk u_chest_turn_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .inflight_q(inflight_q),
    .count_q   (count_q),
    .out_valid (out_valid),
    .out_pop   (out_pop),
    .in_pop    (in_pop),
    .in_valid  (in_valid)
);

// ============================================================================
// Output queue of the pass
// ============================================================================
module chest_out_chk (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] inflight_q,
    input wire [5:0] out_count_q
);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) {2'b00, inflight_q} + out_count_q <= 6'd32)
  else $error("output queue of the pass over its depth");

endmodule

bind bol_chest_eq chest_out_chk u_chest_out_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .inflight_q (inflight_q),
    .out_count_q(out_count_q)
);

// ============================================================================
// MISO outputs of the pass
// ============================================================================
module chest_miso_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        miso,
    input wire        back_valid,
    input wire        back2_valid,
    input wire        out_push,
    input wire        back_pilot,
    input wire [15:0] out_h2_re,
    input wire [15:0] out_h2_im
);

  a_rotators_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) back_valid == back2_valid)
  else $error("turn-back rotators of the two classes out of step");

  a_siso_h2_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_push && (!miso || back_pilot) |-> (out_h2_re == 16'd0) && (out_h2_im == 16'd0))
  else $error("second estimate not zero for a SISO carrier or a pilot");

endmodule

bind bol_chest_eq chest_miso_chk u_chest_miso_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .miso       (miso),
    .back_valid (back_valid),
    .back2_valid(back2_valid),
    .out_push   (out_push),
    .back_pilot (back_pilot),
    .out_h2_re  (out_h2_re),
    .out_h2_im  (out_h2_im)
);

// ============================================================================
// Centre-carrier measurement across acquisition frames
// ============================================================================
module chest_centre_chk (
    input wire clk,
    input wire rst_n,
    input wire go,
    input wire busy_q,
    input wire last_acq_q,
    input wire last_start_q,
    input wire calc_fresh_q,
    input wire calc_flush_q
);

  a_centre_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) go |-> !busy_q)
  else $error("centre-carrier measurement started while one is in flight");

  a_centre_start_is_acq :
  assert property (@(posedge clk) disable iff (!rst_n) last_start_q |-> last_acq_q)
  else $error("start frame taken from a bank with a non-zero CFG_LDATA");

  a_centre_flush_is_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) calc_flush_q |-> calc_fresh_q)
  else $error("centre average reloaded on a measurement that does not open a frame");

endmodule

bind bol_chest_centre chest_centre_chk u_chest_centre_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .go          (go),
    .busy_q      (busy_q),
    .last_acq_q  (last_acq_q),
    .last_start_q(last_start_q),
    .calc_fresh_q(calc_fresh_q),
    .calc_flush_q(calc_flush_q)
);

// ============================================================================
// Image measurement
// ============================================================================
module chest_image_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        ctl_restart,
    input wire        eq_done,
    input wire        dd_rd,
    input wire        dd_busy,
    input wire        walk_q,
    input wire [ 4:0] gate_shift_q,
    input wire [ 3:0] log2n_q,
    input wire        img_valid,
    input wire [32:0] img_data
);

  a_img_read_free :
  assert property (@(posedge clk) disable iff (!rst_n) dd_rd |-> !dd_busy)
  else $error("image read in a cycle the slot is taken");

  a_img_walk_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) eq_done && !ctl_restart |-> !walk_q)
  else $error("pair walk still running when its pass ended");

  a_img_gate_narrow :
  assert property (@(posedge clk) disable iff (!rst_n)
    {1'b0, gate_shift_q} + {2'b00, log2n_q} <= 6'd23)
  else $error("image gate wider than 2^(23 - log2 N)");

  a_img_known :
  assert property (@(posedge clk) disable iff (!rst_n) img_valid |-> !$isunknown(img_data))
  else $error("unknown image report");

endmodule

bind bol_chest_image chest_image_chk u_chest_image_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ctl_restart (ctl_restart),
    .eq_done     (eq_done),
    .dd_rd       (dd_rd),
    .dd_busy     (dd_busy),
    .walk_q      (walk_q),
    .gate_shift_q(gate_shift_q),
    .log2n_q     (log2n_q),
    .img_valid   (img_valid),
    .img_data    ({img_use, img_re, img_im})
);
