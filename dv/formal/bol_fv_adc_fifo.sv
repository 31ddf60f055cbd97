// ============================================================================
// bol_fv_adc_fifo.sv : proof harness for the ADC clock-crossing FIFO
// ============================================================================
module bol_fv_adc_fifo #(
    parameter DATA_W = 4,
    parameter ADDR_W = 2
) (
    input wire              wr_clk,
    input wire              wr_rst_n,
    input wire [DATA_W-1:0] wr_data,
    input wire              rd_clk,
    input wire              rd_rst_n,
    input wire              rd_en
);

  localparam DEPTH = 1 << ADDR_W;
  localparam CNT_W = ADDR_W + 2;
  localparam AGE_W = 4;
  localparam SETTLE = 3;

  wire              rd_valid;
  wire [DATA_W-1:0] rd_data;
  wire              rd_arrival;
  wire              rd_open;
  wire [       3:0] rd_drops;

  bol_adc_fifo #(
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W)
  ) dut (
      .wr_clk    (wr_clk),
      .wr_rst_n  (wr_rst_n),
      .wr_data   (wr_data),
      .rd_clk    (rd_clk),
      .rd_rst_n  (rd_rst_n),
      .rd_en     (rd_en),
      .rd_valid  (rd_valid),
      .rd_data   (rd_data),
      .rd_arrival(rd_arrival),
      .rd_open   (rd_open),
      .rd_drops  (rd_drops)
  );

  // ==========================================================================
  // Start in reset
  // ==========================================================================
  reg init_q = 1'b1;
  always @(posedge wr_clk) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!wr_rst_n && !rd_rst_n);
  end

  // ==========================================================================
  // Reference queue
  // ==========================================================================
  // The queue is twice the FIFO depth, so a push into a full FIFO would show
  // up as an extra entry instead of overwriting the reference. The core reset
  // clears it, and a closed read side discards up to the write pointer seen.
  wire model_rst_n = rd_rst_n;
  wire push = dut.wr_push;
  wire pop = rd_en && rd_valid;

  localparam PTR_W_M = ADDR_W + 1;
  wire [PTR_W_M-1:0] flushed;
  reg [CNT_W-1:0] push_count_q;
  reg [CNT_W-1:0] pop_count_q;
  reg [DATA_W-1:0] model_data_q[0:2*DEPTH-1];
  reg [AGE_W-1:0] model_stamp_q[0:2*DEPTH-1];
  reg [AGE_W-1:0] rd_edges_q;

  always @(posedge wr_clk or negedge model_rst_n) begin
    if (!model_rst_n) push_count_q <= {CNT_W{1'b0}};
    else if (push) push_count_q <= push_count_q + 1'b1;
  end

  always @(posedge wr_clk) begin
    if (push) begin
      model_data_q[push_count_q[CNT_W-2:0]]  <= dut.in_data_q;
      model_stamp_q[push_count_q[CNT_W-2:0]] <= rd_edges_q;
    end
  end

  always @(posedge rd_clk or negedge model_rst_n) begin
    if (!model_rst_n) begin
      pop_count_q <= {CNT_W{1'b0}};
      rd_edges_q  <= {AGE_W{1'b0}};
    end else begin
      if (!dut.rd_open_q) pop_count_q <= pop_count_q + {1'b0, flushed};
      else if (pop) pop_count_q <= pop_count_q + 1'b1;
      rd_edges_q <= rd_edges_q + 1'b1;
    end
  end

  // Drop reference, cleared by the core reset only
  reg [3:0] drop_model_q;

  always @(posedge wr_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) drop_model_q <= 4'd0;
    else if (dut.wr_drop) drop_model_q <= drop_model_q + 1'b1;
  end

  wire [CNT_W-1:0] held = push_count_q - pop_count_q;
  wire [DATA_W-1:0] head_data = model_data_q[pop_count_q[CNT_W-2:0]];
  wire [AGE_W-1:0] head_age = rd_edges_q - model_stamp_q[pop_count_q[CNT_W-2:0]];

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(*) begin
    if (!init_q) begin
      // flush: no sample is offered in a core reset or while closed
      if (!model_rst_n || !dut.rd_open_q) reset_quiet : assert (!rd_valid);

      // nothing duplicated, reordered or lost
      if (rd_valid) begin
        no_extra : assert (held != {CNT_W{1'b0}});
        in_order : assert (rd_data == head_data);
      end
      no_overrun : assert (held <= DEPTH);

      // an ADC reset neither loses nor adds a drop on the write side
      drop_kept : assert (dut.drop_bin_q == drop_model_q);

      // a held sample is offered once its pointer has crossed
      if ((held != {CNT_W{1'b0}}) && (head_age >= SETTLE) && model_rst_n && dut.rd_open_q && dut.rd_adc_up)
        offered : assert (rd_valid);
    end
  end

  // ==========================================================================
  // Helpers for induction
  // ==========================================================================
  // Pointers match the reference counts, every synchronizer stage holds a
  // pointer between the reader's and the writer's, and every unread FIFO word
  // matches the reference.
  localparam PTR_W = ADDR_W + 1;

  function [PTR_W-1:0] gray;
    input [PTR_W-1:0] bin;
    gray = bin ^ (bin >> 1);
  endfunction

  function [PTR_W-1:0] ungray;
    input [PTR_W-1:0] code;
    integer b;
    begin
      ungray[PTR_W-1] = code[PTR_W-1];
      for (b = PTR_W - 2; b >= 0; b = b - 1) ungray[b] = ungray[b+1] ^ code[b];
    end
  endfunction

  function [3:0] gray4;
    input [3:0] bin;
    gray4 = bin ^ (bin >> 1);
  endfunction

  wire [PTR_W-1:0] wr_ptr = dut.wptr_bin_q;
  wire [PTR_W-1:0] rd_ptr = dut.rptr_bin_q;
  wire [PTR_W-1:0] w_meta = ungray(dut.u_sync_wptr.meta_q);
  wire [PTR_W-1:0] w_sync = ungray(dut.u_sync_wptr.sync_q);
  wire [PTR_W-1:0] r_meta = ungray(dut.u_sync_rptr.meta_q);
  wire [PTR_W-1:0] r_sync = ungray(dut.u_sync_rptr.sync_q);

  // distances ahead of the read pointer
  wire [PTR_W-1:0] fill = wr_ptr - rd_ptr;
  wire [PTR_W-1:0] ahead_w_meta = w_meta - rd_ptr;
  wire [PTR_W-1:0] ahead_w_sync = w_sync - rd_ptr;
  // distances behind the read pointer
  wire [PTR_W-1:0] behind_r_meta = rd_ptr - r_meta;
  wire [PTR_W-1:0] behind_r_sync = rd_ptr - r_sync;

  wire [AGE_W-1:0] age_at[0:DEPTH-1];
  genvar n;
  generate
    for (n = 0; n < DEPTH; n = n + 1) begin : g_word
      wire [PTR_W-1:0] index = rd_ptr + n;
      assign age_at[n] = rd_edges_q - model_stamp_q[index];
      always @(*) begin
        if (!init_q && (n < fill)) begin
          word_holds : assert (dut.mem_q[index[ADDR_W-1:0]] == model_data_q[index]);
          if (model_rst_n && (age_at[n] >= 2)) meta_passed : assert (ahead_w_meta > n);
          if (model_rst_n && (age_at[n] >= SETTLE)) sync_passed : assert (ahead_w_sync > n);
        end
      end
    end
  endgenerate

  always @(*) begin
    if (!init_q) begin
      wr_count : assert (wr_ptr == push_count_q[PTR_W-1:0]);
      rd_count : assert (rd_ptr == pop_count_q[PTR_W-1:0]);
      wr_gray : assert (dut.wptr_gray_q == gray(wr_ptr));
      rd_gray : assert (dut.rptr_gray_q == gray(rd_ptr));
      fill_bound : assert (fill <= DEPTH);
      w_meta_order : assert (ahead_w_meta <= fill);
      w_sync_order : assert (ahead_w_sync <= ahead_w_meta);
      r_meta_order : assert (behind_r_meta <= behind_r_sync);
      r_sync_room : assert (fill + behind_r_sync <= DEPTH);
      wr_release : assert (!dut.u_rst_wr_core.sync_q || dut.u_rst_wr_core.meta_q);
      rd_release : assert (!dut.u_rst_rd_core.sync_q || dut.u_rst_rd_core.meta_q);
      if (!dut.rd_core_rst_n)
        core_stop : assert (!dut.in_valid_q && !dut.u_sync_alive.meta_q && !dut.u_sync_alive.sync_q);
      drop_gray : assert (dut.drop_gray_q == gray4(dut.drop_bin_q));
      wr_core_src : assert (!dut.u_rst_wr_core.meta_q || rd_rst_n);
      rd_core_src : assert (!dut.u_rst_rd_core.meta_q || rd_rst_n);
      if (!rd_rst_n) drop_cleared : assert (dut.drop_bin_q == 4'd0);
      if (!dut.wr_core_rst_n) wr_flushed : assert (push_count_q == {CNT_W{1'b0}});
      if (!dut.rd_core_rst_n) begin
        rd_flushed : assert (pop_count_q == {CNT_W{1'b0}});
        rd_empty : assert (push_count_q == {CNT_W{1'b0}});
      end
    end
  end

  assign flushed = ungray(dut.wptr_gray_rd) - dut.rptr_bin_q;

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always @(*) begin
    if (!init_q && model_rst_n) begin
      filled : cover (held == DEPTH);
      dropped : cover (dut.wr_drop && (pop_count_q != {CNT_W{1'b0}}));
      wrapped : cover (pop && (pop_count_q == 3'd5));
    end
    // a drop not yet seen by the core side when the ADC reset comes
    if (!init_q && rd_rst_n && !wr_rst_n) begin
      drop_at_reset : cover ((dut.drop_bin_q != 4'd0) && (dut.drop_seen_q != dut.drop_bin_q));
    end
  end

endmodule
