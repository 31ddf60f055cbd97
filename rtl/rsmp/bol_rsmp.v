// ============================================================================
// bol_rsmp.v : derotator, channel filter and Farrow resampler
// ============================================================================
`include "bol_ports.vh"

module bol_rsmp (
    input  wire                 clk,
    input  wire                 rst_n,
    // the unit reads the NOMF and NOMT fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        [`BOL_CTL_W-1:0] ctl_vec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                 ctl_restart,
    input  wire        [  47:0] ctl_frq_off,
    input  wire signed [  47:0] trk_frq,
    input  wire signed [  47:0] trk_tim,
    input  wire                 gi_found_valid,
    input  wire signed [   9:0] gi_found_off,
    input  wire        [   3:0] gi_found_log2,
    input  wire                 tbl_req,
    input  wire                 tbl_we,
    input  wire        [   3:0] tbl_id,
    input  wire        [  14:0] tbl_addr,
    input  wire        [  31:0] tbl_wdata,
    output wire                 tbl_ack,
    output wire        [  31:0] tbl_rdata,
    input  wire                 in_valid,
    output wire                 in_ready,
    input  wire signed [  15:0] in_i,
    input  wire signed [  15:0] in_q,
    output wire                 rsmp_valid,
    input  wire                 rsmp_ready,
    output wire signed [  11:0] rsmp_i,
    output wire signed [  11:0] rsmp_q,
    output wire        [  31:0] rsmp_sidx,
    output wire        [  63:0] rsmp_stat,
    output wire        [  15:0] rsmp_phase
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam PH_OUT_W = 24;

  // ==========================================================================
  // Starting value of the sampling loop
  // ==========================================================================
  // A guard found at the offset o (in 1/128 sample) from the lag N means a
  // rate error of -o / (128 N), so the step starts at
  // CTL_NOMT (1 + o / (128 N)) until the next restart. The product is formed
  // by shift and add once per acquisition, with the sign taken into the
  // addend so that the last step is only the shift.
  localparam OFF_W = 10;
  localparam PROD_W = FRQ_W + OFF_W + 1;

  reg                     start_busy_q;
  reg  [       OFF_W-2:0] start_left_q;
  reg  signed [PROD_W-1:0] start_addend_q;
  reg  signed [PROD_W-1:0] start_acc_q;
  reg  [             3:0] start_log2_q;
  reg  signed [FRQ_W-1:0] tim_start_q;
  reg         [FRQ_W-1:0] tim_base_q;

  wire        [FRQ_W-1:0] ctl_nomt = ctl_vec[CTL_NOMT_LSB+:FRQ_W];
  wire        [OFF_W-1:0] off_mag = gi_found_off[OFF_W-1] ? -gi_found_off : gi_found_off;
  wire signed [PROD_W-1:0] nomt_ext = $signed({{(OFF_W + 1) {1'b0}}, ctl_nomt});
  wire signed [PROD_W-1:0] start_value = start_acc_q >>> ({1'b0, start_log2_q} + 5'd7);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_busy_q   <= 1'b0;
      start_left_q   <= {(OFF_W - 1) {1'b0}};
      start_addend_q <= {PROD_W{1'b0}};
      start_acc_q    <= {PROD_W{1'b0}};
      start_log2_q   <= 4'd0;
      tim_start_q    <= {FRQ_W{1'b0}};
      tim_base_q     <= {FRQ_W{1'b0}};
    end else begin
      tim_base_q <= ctl_nomt + tim_start_q;

      // A restart wins over a guard found in its own cycle and cancels a
      // multiply in progress, so no start of the old acquisition reaches
      // the new one.
      if (ctl_restart) begin
        start_busy_q <= 1'b0;
        tim_start_q  <= {FRQ_W{1'b0}};
      end else if (gi_found_valid) begin
        start_busy_q   <= 1'b1;
        start_left_q   <= off_mag[OFF_W-2:0];
        start_addend_q <= gi_found_off[OFF_W-1] ? -nomt_ext : nomt_ext;
        start_acc_q    <= {PROD_W{1'b0}};
        start_log2_q   <= gi_found_log2;
      end else if (start_busy_q) begin
        if (start_left_q == {(OFF_W - 1) {1'b0}}) begin
          start_busy_q <= 1'b0;
          tim_start_q  <= start_value[FRQ_W-1:0];
        end else begin
          if (start_left_q[0]) start_acc_q <= start_acc_q + start_addend_q;
          start_addend_q <= {start_addend_q[PROD_W-2:0], 1'b0};
          start_left_q   <= {1'b0, start_left_q[OFF_W-2:1]};
        end
      end
    end
  end

  // ==========================================================================
  // Frequency word and timing step
  // ==========================================================================
  // Both are registered sums, so a change of a loop correction alters the
  // rate from the next sample and never steps the accumulated phase.
  reg [FRQ_W-1:0] freq_word_q;
  reg [FRQ_W-1:0] tim_step_q;

  wire [FRQ_W-1:0] ctl_nomf = ctl_vec[CTL_NOMF_LSB+:FRQ_W];
  wire signed [FRQ_W-1:0] trk_frq_ext = trk_frq;
  wire signed [FRQ_W-1:0] trk_tim_ext = trk_tim;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_word_q <= {FRQ_W{1'b0}};
      tim_step_q  <= {FRQ_W{1'b0}};
    end else begin
      freq_word_q <= ctl_nomf + ctl_frq_off + trk_frq_ext;
      tim_step_q  <= tim_base_q + trk_tim_ext;
    end
  end

  // ==========================================================================
  // Carrier phase and derotator
  // ==========================================================================
  reg         [FRQ_W-1:0] phase_acc_q;
  wire                    cordic_valid;
  wire signed [     17:0] cordic_i;
  wire signed [     17:0] cordic_q;
  wire                    filt_ready;
  wire                    cordic_advance = ~cordic_valid | filt_ready;
  wire                    in_take = in_valid & cordic_advance;

  assign in_ready = cordic_advance;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_acc_q <= {FRQ_W{1'b0}};
    else if (ctl_restart) phase_acc_q <= {FRQ_W{1'b0}};
    else if (in_take) phase_acc_q <= phase_acc_q + freq_word_q;
  end

  bol_rsmp_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (cordic_advance),
      .in_valid (in_valid),
      .in_i     (in_i),
      .in_q     (in_q),
      .in_phase (phase_acc_q[FRQ_W-1-:PH_OUT_W]),
      .out_valid(cordic_valid),
      .out_i    (cordic_i),
      .out_q    (cordic_q)
  );

  // ==========================================================================
  // Channel filter
  // ==========================================================================
  wire               filt_valid;
  wire signed [17:0] filt_i;
  wire signed [17:0] filt_q;
  wire               farrow_ready;

  bol_rsmp_chfilt u_chfilt (
      .clk      (clk),
      .rst_n    (rst_n),
      .tbl_req  (tbl_req),
      .tbl_we   (tbl_we),
      .tbl_id   (tbl_id),
      .tbl_addr (tbl_addr),
      .tbl_wdata(tbl_wdata),
      .tbl_ack  (tbl_ack),
      .tbl_rdata(tbl_rdata),
      .in_valid (cordic_valid),
      .in_ready (filt_ready),
      .in_i     (cordic_i),
      .in_q     (cordic_q),
      .out_valid(filt_valid),
      .out_ready(farrow_ready),
      .out_i    (filt_i),
      .out_q    (filt_q)
  );

  // ==========================================================================
  // Farrow resampler
  // ==========================================================================
  bol_rsmp_farrow u_farrow (
      .clk      (clk),
      .rst_n    (rst_n),
      .restart  (ctl_restart),
      .step     (tim_step_q),
      .in_valid (filt_valid),
      .in_ready (farrow_ready),
      .in_i     (filt_i),
      .in_q     (filt_q),
      .out_valid(rsmp_valid),
      .out_ready(rsmp_ready),
      .out_i    (rsmp_i),
      .out_q    (rsmp_q),
      .out_sidx (rsmp_sidx)
  );

  // ==========================================================================
  // Status word
  // ==========================================================================
  assign rsmp_phase = phase_acc_q[FRQ_W-1-:16];
  assign rsmp_stat = {tim_step_q[FRQ_W-1:16], freq_word_q[FRQ_W-1:16]};

  // The start is a small fraction of the step, so its top bits are sign
  // copies, and the offset stays within 2.5 samples, below 2^9 / 128.
  wire unused_start = &{1'b0, start_value[PROD_W-1:FRQ_W], off_mag[OFF_W-1]};

endmodule
