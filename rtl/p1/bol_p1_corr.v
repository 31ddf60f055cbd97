// ============================================================================
// bol_p1_corr.v : C-A-B correlators and combined product
// ============================================================================
module bol_p1_corr (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               corr_clear,
    input  wire               smp_valid,
    output wire               smp_ready,
    input  wire signed [11:0] smp_i,
    input  wire signed [11:0] smp_q,
    input  wire        [31:0] smp_sidx,
    output reg                corr_valid,
    output reg signed  [26:0] corr_re,
    output reg signed  [26:0] corr_im,
    output reg         [15:0] corr_em,
    output reg         [31:0] corr_sidx,
    output reg                corr_full
);

  // --------------------------------------------------------------------------
  // Widths and delays
  // --------------------------------------------------------------------------
  localparam RING_AW = 12;
  localparam RING_WORD_W = 24;
  localparam OP_W = 18;
  localparam PROD_W = 37;
  localparam QP_W = 17;
  localparam QP_SHIFT = 8;
  localparam ACC_W = 44;
  localparam ENERGY_W = 36;
  localparam EM_W = 16;
  localparam SM_SHIFT = 7;
  localparam OUT_SHIFT = 10;
  localparam SLOT_W = 5;

  localparam [RING_AW-1:0] DLY_B = 12'd482;
  localparam [RING_AW-1:0] DLY_A = 12'd1024;
  localparam [RING_AW-1:0] DLY_AB = 12'd1506;
  localparam [RING_AW-1:0] DLY_CA = 12'd1566;
  localparam [RING_AW-1:0] DLY_2A = 12'd2048;
  localparam [RING_AW-1:0] DLY_CAA = 12'd2590;
  localparam [9:0] SHIFT_C = 10'd542;
  localparam [RING_AW-1:0] FILL_MAX = 12'd4095;

  // sequence slots, one sample per sequence
  localparam [SLOT_W-1:0] SL_RD_B = 5'd1;
  localparam [SLOT_W-1:0] SL_RD_A = 5'd2;
  localparam [SLOT_W-1:0] SL_RD_AB = 5'd3;
  localparam [SLOT_W-1:0] SL_RD_CA = 5'd4;
  localparam [SLOT_W-1:0] SL_RD_2A = 5'd5;
  localparam [SLOT_W-1:0] SL_RD_CAA = 5'd6;
  localparam [SLOT_W-1:0] SL_WR = 5'd7;
  localparam [SLOT_W-1:0] SL_ROT_B = 5'd9;
  localparam [SLOT_W-1:0] SL_ROT_C = 5'd12;
  localparam [SLOT_W-1:0] SL_NORM = 5'd16;
  localparam [SLOT_W-1:0] SL_SAT = 5'd17;
  localparam [SLOT_W-1:0] SL_PROD = 5'd18;
  localparam [SLOT_W-1:0] SL_LAST = 5'd21;

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  reg                      seq_busy;
  reg                      seq_live;
  reg        [ SLOT_W-1:0] seq_slot;
  reg signed [       11:0] cur_i;
  reg signed [       11:0] cur_q;
  reg        [       31:0] cur_sidx;
  reg        [RING_AW-1:0] ring_widx;
  reg        [RING_AW-1:0] ring_fill;
  reg        [        5:0] seq_mask;
  wire                     smp_take = smp_valid && !seq_busy;

  assign smp_ready = !seq_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_busy <= 1'b0;
      seq_live <= 1'b0;
      seq_slot <= {SLOT_W{1'b0}};
      cur_i    <= 12'sd0;
      cur_q    <= 12'sd0;
      cur_sidx <= 32'd0;
      seq_mask <= 6'd0;
    end else begin
      if (smp_take) begin
        seq_busy <= 1'b1;
        seq_live <= !corr_clear;
        seq_slot <= SL_RD_B;
        cur_i <= smp_i;
        cur_q <= smp_q;
        cur_sidx <= smp_sidx;
        seq_mask <= {
          ring_fill >= DLY_CAA,
          ring_fill >= DLY_2A,
          ring_fill >= DLY_CA,
          ring_fill >= DLY_AB,
          ring_fill >= DLY_A,
          ring_fill >= DLY_B
        };
      end else if (seq_busy) begin
        seq_slot <= seq_slot + 5'd1;
        if (seq_slot == SL_LAST) seq_busy <= 1'b0;
        if (corr_clear) seq_live <= 1'b0;
      end
    end
  end

  // ring pointer and fill, counted in written samples since the last clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_widx <= {RING_AW{1'b0}};
      ring_fill <= {RING_AW{1'b0}};
    end else begin
      if (seq_busy && seq_slot == SL_WR) ring_widx <= ring_widx + 12'd1;
      if (corr_clear) ring_fill <= {RING_AW{1'b0}};
      else if (seq_busy && seq_slot == SL_WR && seq_live && ring_fill != FILL_MAX)
        ring_fill <= ring_fill + 12'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Sample ring
  // --------------------------------------------------------------------------
  reg  [    RING_AW-1:0] ring_addr;
  wire                   ring_ce = seq_busy && (seq_slot >= SL_RD_B) && (seq_slot <= SL_WR);
  wire                   ring_we = seq_busy && (seq_slot == SL_WR);
  wire [RING_WORD_W-1:0] ring_rdata;

  always @(*) begin
    case (seq_slot)
      SL_RD_B:   ring_addr = ring_widx - DLY_B;
      SL_RD_A:   ring_addr = ring_widx - DLY_A;
      SL_RD_AB:  ring_addr = ring_widx - DLY_AB;
      SL_RD_CA:  ring_addr = ring_widx - DLY_CA;
      SL_RD_2A:  ring_addr = ring_widx - DLY_2A;
      SL_RD_CAA: ring_addr = ring_widx - DLY_CAA;
      default:   ring_addr = ring_widx;
    endcase
  end

  bol_ram_sp #(
      .DEPTH(4096),
      .WIDTH(RING_WORD_W)
  ) u_ring (
      .clk  (clk),
      .ce   (ring_ce),
      .we   (ring_we),
      .addr (ring_addr),
      .wdata({cur_q, cur_i}),
      .rdata(ring_rdata)
  );

  // delayed samples, zero where the ring holds no sample since the clear
  reg signed [11:0] dly_i                                                               [0:5];
  reg signed [11:0] dly_q                                                               [0:5];
  wire       [ 2:0] dly_sel = seq_slot[2:0] - 3'd2;
  wire       [ 7:0] dly_mask = {2'b00, seq_mask};
  wire              dly_load = seq_busy && (seq_slot >= SL_RD_A) && (seq_slot <= SL_WR);
  integer           dly_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (dly_n = 0; dly_n < 6; dly_n = dly_n + 1) begin
        dly_i[dly_n] <= 12'sd0;
        dly_q[dly_n] <= 12'sd0;
      end
    end else if (dly_load) begin
      dly_i[dly_sel] <= dly_mask[dly_sel] ? $signed(ring_rdata[11:0]) : 12'sd0;
      dly_q[dly_sel] <= dly_mask[dly_sel] ? $signed(ring_rdata[23:12]) : 12'sd0;
    end
  end

  // --------------------------------------------------------------------------
  // Shift phases, w[m] and w[m - 542]
  // --------------------------------------------------------------------------
  wire        [ 9:0] phase_now = ring_widx[9:0];
  wire        [ 9:0] phase_c = ring_widx[9:0] - SHIFT_C;
  wire        [ 9:0] phase_sel = (seq_slot == SL_RD_B) ? phase_now : phase_c;
  wire signed [15:0] phase_cos;
  wire signed [15:0] phase_sin;
  reg signed  [15:0] wb_cos;
  reg signed  [15:0] wb_sin;
  reg signed  [15:0] wc_cos;
  reg signed  [15:0] wc_sin;

  bol_p1_sincos u_sincos (
      .phase  (phase_sel),
      .cos_out(phase_cos),
      .sin_out(phase_sin)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_cos <= 16'sd0;
      wb_sin <= 16'sd0;
      wc_cos <= 16'sd0;
      wc_sin <= 16'sd0;
    end else if (seq_busy) begin
      if (seq_slot == SL_RD_B) begin
        wb_cos <= phase_cos;
        wb_sin <= phase_sin;
      end
      if (seq_slot == SL_RD_A) begin
        wc_cos <= phase_cos;
        wc_sin <= phase_sin;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Complex multiplier, a * conj(b), three stages
  // --------------------------------------------------------------------------
  reg signed [  OP_W-1:0] op_a_re;
  reg signed [  OP_W-1:0] op_a_im;
  reg signed [  OP_W-1:0] op_b_re;
  reg signed [  OP_W-1:0] op_b_im;
  reg signed [  OP_W-1:0] cm_a_re;
  reg signed [  OP_W-1:0] cm_a_im;
  reg signed [  OP_W-1:0] cm_b_re;
  reg signed [  OP_W-1:0] cm_b_im;
  reg signed [2*OP_W-1:0] cm_rr;
  reg signed [2*OP_W-1:0] cm_ii;
  reg signed [2*OP_W-1:0] cm_ir;
  reg signed [2*OP_W-1:0] cm_ri;
  reg signed [PROD_W-1:0] cm_re;
  reg signed [PROD_W-1:0] cm_im;

  reg signed [    QP_W:0] diff_b_re;
  reg signed [    QP_W:0] diff_b_im;
  reg signed [    QP_W:0] diff_c_re;
  reg signed [    QP_W:0] diff_c_im;
  reg signed [  OP_W-1:0] sm_b_re;
  reg signed [  OP_W-1:0] sm_b_im;
  reg signed [  OP_W-1:0] sm_c_re;
  reg signed [  OP_W-1:0] sm_c_im;

  function signed [OP_W-1:0] sx12;
    input signed [11:0] value;
    begin
      sx12 = {{(OP_W - 12) {value[11]}}, value};
    end
  endfunction

  function signed [OP_W-1:0] sx16;
    input signed [15:0] value;
    begin
      sx16 = {{(OP_W - 16) {value[15]}}, value};
    end
  endfunction

  always @(*) begin
    op_a_re = {OP_W{1'b0}};
    op_a_im = {OP_W{1'b0}};
    op_b_re = {OP_W{1'b0}};
    op_b_im = {OP_W{1'b0}};
    case (seq_slot)
      5'd3: begin
        op_a_re = sx12(cur_i);
        op_a_im = sx12(cur_q);
        op_b_re = sx12(dly_i[0]);
        op_b_im = sx12(dly_q[0]);
      end
      5'd4: begin
        op_a_re = sx12(cur_i);
        op_a_im = sx12(cur_q);
        op_b_re = sx12(cur_i);
        op_b_im = sx12(cur_q);
      end
      5'd5: begin
        op_a_re = sx12(dly_i[1]);
        op_a_im = sx12(dly_q[1]);
        op_b_re = sx12(dly_i[2]);
        op_b_im = sx12(dly_q[2]);
      end
      5'd6: begin
        op_a_re = sx12(dly_i[3]);
        op_a_im = sx12(dly_q[3]);
        op_b_re = sx12(dly_i[1]);
        op_b_im = sx12(dly_q[1]);
      end
      5'd8: begin
        op_a_re = sx12(dly_i[5]);
        op_a_im = sx12(dly_q[5]);
        op_b_re = sx12(dly_i[4]);
        op_b_im = sx12(dly_q[4]);
      end
      SL_ROT_B: begin
        op_a_re = diff_b_re;
        op_a_im = diff_b_im;
        op_b_re = sx16(wb_cos);
        op_b_im = sx16(wb_sin);
      end
      5'd10: begin
        op_a_re = sx12(dly_i[5]);
        op_a_im = sx12(dly_q[5]);
        op_b_re = sx12(dly_i[5]);
        op_b_im = sx12(dly_q[5]);
      end
      SL_ROT_C: begin
        op_a_re = diff_c_re;
        op_a_im = diff_c_im;
        op_b_re = sx16(wc_cos);
        op_b_im = sx16(wc_sin);
      end
      SL_PROD: begin
        op_a_re = sm_b_re;
        op_a_im = sm_b_im;
        op_b_re = sm_c_re;
        op_b_im = sm_c_im;
      end
      default: ;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_a_re <= {OP_W{1'b0}};
      cm_a_im <= {OP_W{1'b0}};
      cm_b_re <= {OP_W{1'b0}};
      cm_b_im <= {OP_W{1'b0}};
      cm_rr   <= {2 * OP_W{1'b0}};
      cm_ii   <= {2 * OP_W{1'b0}};
      cm_ir   <= {2 * OP_W{1'b0}};
      cm_ri   <= {2 * OP_W{1'b0}};
      cm_re   <= {PROD_W{1'b0}};
      cm_im   <= {PROD_W{1'b0}};
    end else begin
      cm_a_re <= op_a_re;
      cm_a_im <= op_a_im;
      cm_b_re <= op_b_re;
      cm_b_im <= op_b_im;
      cm_rr   <= cm_a_re * cm_b_re;
      cm_ii   <= cm_a_im * cm_b_im;
      cm_ir   <= cm_a_im * cm_b_re;
      cm_ri   <= cm_a_re * cm_b_im;
      cm_re   <= {cm_rr[2*OP_W-1], cm_rr} + {cm_ii[2*OP_W-1], cm_ii};
      cm_im   <= {cm_ir[2*OP_W-1], cm_ir} - {cm_ri[2*OP_W-1], cm_ri};
    end
  end

  // --------------------------------------------------------------------------
  // Product quantization and differences
  // --------------------------------------------------------------------------
  // The entering and leaving products of a window are quantized by the same
  // truncation from the same ring samples, so the running sums stay exact.
  wire signed [QP_W-1:0] cm_q_re = cm_re[QP_SHIFT+QP_W-1:QP_SHIFT];
  wire signed [QP_W-1:0] cm_q_im = cm_im[QP_SHIFT+QP_W-1:QP_SHIFT];
  reg signed  [QP_W-1:0] q_new_re;
  reg signed  [QP_W-1:0] q_new_im;
  reg         [    24:0] energy_new;
  reg         [    24:0] energy_old;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_new_re   <= {QP_W{1'b0}};
      q_new_im   <= {QP_W{1'b0}};
      diff_b_re  <= {(QP_W + 1) {1'b0}};
      diff_b_im  <= {(QP_W + 1) {1'b0}};
      diff_c_re  <= {(QP_W + 1) {1'b0}};
      diff_c_im  <= {(QP_W + 1) {1'b0}};
      energy_new <= 25'd0;
      energy_old <= 25'd0;
    end else if (seq_busy) begin
      case (seq_slot)
        5'd6, 5'd9: begin
          q_new_re <= cm_q_re;
          q_new_im <= cm_q_im;
        end
        5'd7: energy_new <= cm_re[24:0];
        5'd8: begin
          diff_b_re <= {q_new_re[QP_W-1], q_new_re} - {cm_q_re[QP_W-1], cm_q_re};
          diff_b_im <= {q_new_im[QP_W-1], q_new_im} - {cm_q_im[QP_W-1], cm_q_im};
        end
        5'd11: begin
          diff_c_re <= {q_new_re[QP_W-1], q_new_re} - {cm_q_re[QP_W-1], cm_q_re};
          diff_c_im <= {q_new_im[QP_W-1], q_new_im} - {cm_q_im[QP_W-1], cm_q_im};
        end
        5'd13: energy_old <= cm_re[24:0];
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Running sums
  // --------------------------------------------------------------------------
  // The energy spans the 2,590 samples back to the oldest sample of the
  // delayed C-A sum. A window of 2,048 would let a loud stretch that has left
  // the energy still drive S_CA and raise mu far above any threshold once the
  // stretch after it is quiet.
  reg signed [   ACC_W-1:0] sum_b_re;
  reg signed [   ACC_W-1:0] sum_b_im;
  reg signed [   ACC_W-1:0] sum_c_re;
  reg signed [   ACC_W-1:0] sum_c_im;
  reg        [ENERGY_W-1:0] sum_e;
  wire                      acc_en = seq_busy && seq_live && !corr_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_b_re <= {ACC_W{1'b0}};
      sum_b_im <= {ACC_W{1'b0}};
      sum_c_re <= {ACC_W{1'b0}};
      sum_c_im <= {ACC_W{1'b0}};
      sum_e    <= {ENERGY_W{1'b0}};
    end else if (corr_clear) begin
      sum_b_re <= {ACC_W{1'b0}};
      sum_b_im <= {ACC_W{1'b0}};
      sum_c_re <= {ACC_W{1'b0}};
      sum_c_im <= {ACC_W{1'b0}};
      sum_e    <= {ENERGY_W{1'b0}};
    end else if (acc_en) begin
      case (seq_slot)
        5'd12: begin
          sum_b_re <= sum_b_re + {{(ACC_W - PROD_W) {cm_re[PROD_W-1]}}, cm_re};
          sum_b_im <= sum_b_im + {{(ACC_W - PROD_W) {cm_im[PROD_W-1]}}, cm_im};
        end
        5'd14:   sum_e <= sum_e + {11'd0, energy_new} - {11'd0, energy_old};
        5'd15: begin
          sum_c_re <= sum_c_re + {{(ACC_W - PROD_W) {cm_re[PROD_W-1]}}, cm_re};
          sum_c_im <= sum_c_im + {{(ACC_W - PROD_W) {cm_im[PROD_W-1]}}, cm_im};
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Energy normalization
  // --------------------------------------------------------------------------
  reg     [ 4:0] norm_shift;
  integer        norm_bit;

  // The shift is at most ENERGY_W - EM_W. The zero bits above the sum keep
  // every shift a 5-bit code can name inside the vector.
  wire    [63:0] sum_e_wide = {{(64 - ENERGY_W) {1'b0}}, sum_e};

  always @(*) begin
    norm_shift = 5'd0;
    for (norm_bit = EM_W; norm_bit < ENERGY_W; norm_bit = norm_bit + 1) begin
      if (sum_e[norm_bit]) norm_shift = norm_bit[4:0] + 5'd17;
    end
  end

  reg signed [ACC_W-1:0] shf_b_re;
  reg signed [ACC_W-1:0] shf_b_im;
  reg signed [ACC_W-1:0] shf_c_re;
  reg signed [ACC_W-1:0] shf_c_im;
  reg        [ EM_W-1:0] norm_em;

  function signed [OP_W-1:0] sat_op;
    input signed [ACC_W-1:0] value;
    begin
      if (value > $signed({{(ACC_W - OP_W + 1) {1'b0}}, {(OP_W - 1) {1'b1}}}))
        sat_op = {1'b0, {(OP_W - 1) {1'b1}}};
      else if (value < $signed({{(ACC_W - OP_W + 1) {1'b1}}, {(OP_W - 1) {1'b0}}}))
        sat_op = {1'b1, {(OP_W - 1) {1'b0}}};
      else sat_op = value[OP_W-1:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shf_b_re <= {ACC_W{1'b0}};
      shf_b_im <= {ACC_W{1'b0}};
      shf_c_re <= {ACC_W{1'b0}};
      shf_c_im <= {ACC_W{1'b0}};
      norm_em  <= {EM_W{1'b0}};
      sm_b_re  <= {OP_W{1'b0}};
      sm_b_im  <= {OP_W{1'b0}};
      sm_c_re  <= {OP_W{1'b0}};
      sm_c_im  <= {OP_W{1'b0}};
    end else if (seq_busy) begin
      if (seq_slot == SL_NORM) begin
        shf_b_re <= sum_b_re >>> (norm_shift + SM_SHIFT);
        shf_b_im <= sum_b_im >>> (norm_shift + SM_SHIFT);
        shf_c_re <= sum_c_re >>> (norm_shift + SM_SHIFT);
        shf_c_im <= sum_c_im >>> (norm_shift + SM_SHIFT);
        norm_em  <= sum_e_wide[{1'b0, norm_shift}+:EM_W];
      end
      if (seq_slot == SL_SAT) begin
        sm_b_re <= sat_op(shf_b_re);
        sm_b_im <= sat_op(shf_b_im);
        sm_c_re <= sat_op(shf_c_re);
        sm_c_im <= sat_op(shf_c_im);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Combined output, conj(S_CA delayed) * S_AB
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid <= 1'b0;
      corr_re    <= 27'sd0;
      corr_im    <= 27'sd0;
      corr_em    <= {EM_W{1'b0}};
      corr_sidx  <= 32'd0;
      corr_full  <= 1'b0;
    end else begin
      corr_valid <= seq_busy && seq_slot == SL_LAST && seq_live && !corr_clear;
      if (seq_busy && seq_slot == SL_LAST) begin
        corr_re   <= cm_re[OUT_SHIFT+26:OUT_SHIFT];
        corr_im   <= cm_im[OUT_SHIFT+26:OUT_SHIFT];
        corr_em   <= norm_em;
        corr_sidx <= cur_sidx;
        corr_full <= ring_fill == FILL_MAX;
      end
    end
  end

endmodule
