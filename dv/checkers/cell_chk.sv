// ============================================================================
// cell_chk.sv : cell mapper and output mux assertions
// ============================================================================
module bol_cell_chk (
    input wire           clk,
    input wire           rst_n,
    input wire [767:0]   cfg_banks,
    input wire           ctl_restart,
    input wire [1:0]     ctl_gen,
    input wire           gi_part_start,
    input wire [7:0]     gi_part_frm,
    input wire           eq_valid,
    input wire           eq_ready,
    input wire [2:0]     eq_cls,
    input wire [183:0]   eq_tag,
    input wire           cls_out_valid,
    input wire [2:0]     cls_out_cls,
    input wire [15:0]    cls_out_k,
    input wire           valid_s2,
    input wire           beat_s2,
    input wire           first_s2,
    input wire           last_s2,
    input wire           disc_s2,
    input wire           pass_l1,
    input wire           pass_data,
    input wire [95:0]    cell_l1,
    input wire [95:0]    cell_data,
    input wire [2:0]     eq_cls_s2,
    input wire [15:0]    k_s2,
    input wire [2:0]     stype_s2,
    input wire           bank_s2,
    input wire [3:0]     count_q,
    input wire           co_valid,
    input wire           co_ready,
    input wire [47:0]    co_data,
    input wire [47:0]    co_user,
    input wire           co_last,
    input wire           co_l1
);

`include "bol_defs.vh"
`include "bol_regs.vh"

  // ==========================================================================
  // Classifier against the carrier classes of the stream
  // ==========================================================================
  a_class_latency : assert property (@(posedge clk) disable iff (!rst_n)
      cls_out_valid == valid_s2);
  a_class_agrees : assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 |-> (cls_out_cls == eq_cls_s2) && (cls_out_k == k_s2));

  // ==========================================================================
  // Output FIFO and stream
  // ==========================================================================
  a_fifo_bound : assert property (@(posedge clk) disable iff (!rst_n)
      count_q <= 4'd8);
  a_co_hold : assert property (@(posedge clk) disable iff (!rst_n)
      co_valid && !co_ready |=> ctl_restart ||
      (co_valid && $stable({co_data, co_user, co_last, co_l1})));

  // ==========================================================================
  // Nothing of an older generation after a restart
  // ==========================================================================
  // Every cell that leaves needs a beat of the current generation, taken
  // since the last restart, that the stream marks as a data or TPS cell.
  // Cells of the generation before can therefore not leave before the new
  // generation has delivered as many data beats, which in the block takes a
  // whole re-acquisition.
  int  current_cells;
  wire current_beat = eq_valid && eq_ready && (eq_tag[JT_GEN_LSB+:GEN_W] == ctl_gen)
                   && ((eq_cls == CLS_DATA) || (eq_cls == CLS_TPS));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) current_cells <= 0;
    else if (ctl_restart) current_cells <= 0;
    else current_cells <= current_cells + int'(current_beat) - int'(co_valid && co_ready);
  end

  a_no_old_cell : assert property (@(posedge clk) disable iff (!rst_n)
      co_valid |-> !ctl_restart && (current_cells > 0));

  // ==========================================================================
  // No demapper-port cell of an announced DVB-T partial frame
  // ==========================================================================
  // A frame number is struck off once a cell of the frame 128 numbers later
  // leaves, so a locked frame that reuses the number after the wrap passes.
  logic [255:0] part_seen;
  wire  [  7:0] co_frm = co_user[OU_FRM_LSB+:FRM_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) part_seen <= '0;
    else if (ctl_restart) part_seen <= '0;
    else begin
      if (co_valid && co_ready) part_seen[co_frm-8'd128] <= 1'b0;
      if (gi_part_start) part_seen[gi_part_frm] <= 1'b1;
    end
  end

  a_no_partial_cell : assert property (@(posedge clk) disable iff (!rst_n)
      co_valid && !co_l1 && (co_user[OU_STYPE_LSB+:STYPE_W] == STYPE_TDATA) |-> !part_seen[co_frm]);

  // ==========================================================================
  // Discontinuity flag of each port
  // ==========================================================================
  // A break is owed to a port from a flagged symbol or a restart, and to the
  // demapper port also from a data or closing symbol (any type but P2) that
  // put no cell on it, until a symbol puts cells on that port. Those cells,
  // and no others, carry the flag.
  localparam CELL_DISC = OUT_DATA_W + OU_DISC_LSB;
  logic owe_l1, owe_data;
  logic sym_owe_l1, sym_owe_data;
  logic put_l1, put_data;
  logic sym_p2;
  wire  owe_l1_now = first_s2 ? (owe_l1 || disc_s2) : sym_owe_l1;
  wire  owe_data_now = first_s2 ? (owe_data || disc_s2) : sym_owe_data;
  wire  put_l1_now = pass_l1 || (!first_s2 && put_l1);
  wire  put_data_now = pass_data || (!first_s2 && put_data);
  wire  p2_now = first_s2 ? (stype_s2 == STYPE_P2) : sym_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owe_l1       <= 1'b0;
      owe_data     <= 1'b0;
      sym_owe_l1   <= 1'b0;
      sym_owe_data <= 1'b0;
      put_l1       <= 1'b0;
      put_data     <= 1'b0;
      sym_p2       <= 1'b0;
    end else if (ctl_restart) begin
      owe_l1   <= 1'b1;
      owe_data <= 1'b1;
    end else if (beat_s2) begin
      sym_owe_l1   <= owe_l1_now;
      sym_owe_data <= owe_data_now;
      put_l1       <= put_l1_now;
      put_data     <= put_data_now;
      sym_p2       <= p2_now;
      if (first_s2) begin
        owe_l1   <= owe_l1 || disc_s2;
        owe_data <= owe_data || disc_s2;
      end
      if (last_s2) begin
        owe_l1   <= owe_l1_now && !put_l1_now;
        owe_data <= p2_now ? owe_data_now : !put_data_now;
      end
    end
  end

  a_disc_l1 : assert property (@(posedge clk) disable iff (!rst_n)
      beat_s2 && pass_l1 |-> cell_l1[CELL_DISC] == owe_l1_now);
  a_disc_data : assert property (@(posedge clk) disable iff (!rst_n)
      beat_s2 && pass_data |-> cell_data[CELL_DISC] == owe_data_now);

  // ==========================================================================
  // Data cells per symbol against the bank's count, reported only
  // ==========================================================================
  int data_count;
  int expected;
  wire [CFG_W-1:0] bank = bank_s2 ? cfg_banks[CFG_W+:CFG_W] : cfg_banks[0+:CFG_W];

  always @(posedge clk) begin
    if (!rst_n) data_count <= 0;
    else if (valid_s2) begin
      automatic int count = (first_s2 ? 0 : data_count) + (cls_out_cls == CLS_DATA);
      data_count <= count;
      if (last_s2) begin
        case (stype_s2)
          STYPE_DATA, STYPE_TDATA: expected = bank[CFG_CDATA_LSB+:CFG_CIDX_W];
          STYPE_FC: expected = bank[CFG_CFC_LSB+:CFG_CIDX_W];
          STYPE_P2: expected = bank[CFG_CP2_LSB+:CFG_CIDX_W];
          default: expected = 0;
        endcase
        a_cell_count : assert (expected == 0 || expected == count)
        else $error("symbol type %0d has %0d data cells, bank says %0d", stype_s2, count, expected);
      end
    end
  end

endmodule

module bol_cell_mux_chk #(
    parameter NCH = 2
) (
    input wire           clk,
    input wire           rst_n,
    input wire [NCH-1:0] in_valid,
    input wire [NCH-1:0] in_ready,
    input wire           cell_tvalid,
    input wire           cell_tready,
    input wire [47:0]    cell_tdata,
    input wire [47:0]    cell_tuser,
    input wire [1:0]     cell_tid,
    input wire           cell_tlast,
    input wire           l1_tvalid,
    input wire           l1_tready,
    input wire [47:0]    l1_tdata,
    input wire [47:0]    l1_tuser,
    input wire [1:0]     l1_tid,
    input wire           l1_tlast
);

  // ==========================================================================
  // AXI4-Stream rules on both ports
  // ==========================================================================
  a_cell_hold : assert property (@(posedge clk) disable iff (!rst_n)
      cell_tvalid && !cell_tready |=> cell_tvalid &&
      $stable({cell_tdata, cell_tuser, cell_tid, cell_tlast}));
  a_l1_hold : assert property (@(posedge clk) disable iff (!rst_n)
      l1_tvalid && !l1_tready |=> l1_tvalid && $stable({l1_tdata, l1_tuser, l1_tid, l1_tlast}));
  a_reset_quiet : assert property (@(posedge clk)
      !rst_n |-> !cell_tvalid && !l1_tvalid);
  a_cell_tid : assert property (@(posedge clk) disable iff (!rst_n)
      cell_tvalid |-> cell_tid < NCH);
  a_l1_tid : assert property (@(posedge clk) disable iff (!rst_n)
      l1_tvalid |-> l1_tid < NCH);
  a_take_valid : assert property (@(posedge clk) disable iff (!rst_n)
      (in_ready & ~in_valid) == '0);

endmodule

bind bol_cell bol_cell_chk u_cell_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_banks    (cfg_banks),
    .ctl_restart  (ctl_restart),
    .ctl_gen      (ctl_gen),
    .gi_part_start(gi_part_start),
    .gi_part_frm  (gi_part_frm),
    .eq_valid     (eq_valid),
    .eq_ready     (eq_ready),
    .eq_cls       (eq_cls),
    .eq_tag       (eq_tag),
    .cls_out_valid(cls_out_valid),
    .cls_out_cls  (cls_out_cls),
    .cls_out_k    (cls_out_k),
    .valid_s2     (valid_s2),
    .beat_s2      (beat_s2),
    .first_s2     (first_s2),
    .last_s2      (last_s2),
    .disc_s2      (disc_s2),
    .pass_l1      (pass_l1),
    .pass_data    (pass_data),
    .cell_l1      (cell_l1),
    .cell_data    (cell_data),
    .eq_cls_s2    (eq_cls_s2),
    .k_s2         (k_s2),
    .stype_s2     (stype_s2),
    .bank_s2      (bank_s2),
    .count_q      (count_q),
    .co_valid     (co_valid),
    .co_ready     (co_ready),
    .co_data      (co_data),
    .co_user      (co_user),
    .co_last      (co_last),
    .co_l1        (co_l1)
);

bind bol_cell_mux bol_cell_mux_chk #(
    .NCH(NCH)
) u_mux_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .cell_tvalid(cell_tvalid),
    .cell_tready(cell_tready),
    .cell_tdata (cell_tdata),
    .cell_tuser (cell_tuser),
    .cell_tid   (cell_tid),
    .cell_tlast (cell_tlast),
    .l1_tvalid  (l1_tvalid),
    .l1_tready  (l1_tready),
    .l1_tdata   (l1_tdata),
    .l1_tuser   (l1_tuser),
    .l1_tid     (l1_tid),
    .l1_tlast   (l1_tlast)
);
