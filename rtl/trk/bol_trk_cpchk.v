// ============================================================================
// bol_trk_cpchk.v : CP integer-offset check on the CP power pattern
// ============================================================================
// Sixteen candidate offsets are accumulated per symbol. A sweep over the
// host range takes ceil((2R + 1) / 16) symbols.
module bol_trk_cpchk (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               enable,
    input  wire               resweep,
    input  wire       [  6:0] range_in,
    input  wire               in_valid,
    input  wire               in_first,
    input  wire               in_last,
    input  wire               in_set,
    input  wire               in_p2,
    input  wire               in_probe,
    input  wire               in_repeat,
    input  wire       [ 16:0] in_power,
    input  wire       [128:0] in_flags,
    output reg                cp_valid,
    output reg                cp_ok,
    output reg signed [  7:0] cp_off,
    output reg        [  1:0] cp_lean
);

  localparam NCAND = 16;
  localparam ACC_W = 32;
  localparam NORM_W = 18;
  localparam SETTLE = 3'd4;

  localparam [2:0] E_IDLE = 3'd0;
  localparam [2:0] E_CROSS_BEST = 3'd1;
  localparam [2:0] E_CROSS_SECOND = 3'd2;
  localparam [2:0] E_UPDATE = 3'd3;
  localparam [2:0] E_RATIO = 3'd4;
  localparam [2:0] E_RESULT = 3'd5;
  localparam [2:0] E_LEAN = 3'd6;

  wire [6:0] range = (range_in > 7'd64) ? 7'd64 : range_in;
  // groups of 16 candidates, ceil((2R + 1) / 16)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] group_span = {range, 1'b0} + 8'd16;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] groups = group_span[7:4];

  // ==========================================================================
  // Accumulation
  // ==========================================================================
  reg [3:0] group_q;
  reg [2:0] skip_q;
  reg sym_on_q;
  reg [ACC_W-1:0] acc_q[0:NCAND-1];
  reg [ACC_W-1:0] energy_q;
  reg end_q;

  // A symbol without a pilot set neither adds to a sweep nor ends one. The
  // P2 job after its probe reads the same bins, so it is left out when the
  // probe took part, and a failed sweep is not counted twice.
  reg probe_on_q;
  wire sym_take = enable && in_set && (skip_q == 3'd0);
  wire sym_on = in_first ? (sym_take && !(in_repeat && probe_on_q)) : sym_on_q;
  // candidates past the range read zero flags
  wire [16*NCAND-1:0] flags_pad = {{(16 * NCAND - 129) {1'b0}}, in_flags};
  wire [NCAND-1:0] window = flags_pad[{group_q, 4'd0}+:NCAND];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_on_q   <= 1'b0;
      probe_on_q <= 1'b0;
      end_q      <= 1'b0;
    end else begin
      end_q <= in_valid && in_last && sym_on && !clear;
      if (in_valid) sym_on_q <= sym_on;
      if (clear) probe_on_q <= 1'b0;
      else if (in_valid && in_first) probe_on_q <= in_probe && sym_take;
    end
  end

  integer cand;
  always @(posedge clk) begin
    if (in_valid && sym_on) begin
      energy_q <= (in_first ? {ACC_W{1'b0}} : energy_q) + {{(ACC_W - 17) {1'b0}}, in_power};
      for (cand = 0; cand < NCAND; cand = cand + 1) begin
        acc_q[cand] <= (in_first ? {ACC_W{1'b0}} : acc_q[cand])
                     + (window[cand] ? {{(ACC_W - 17) {1'b0}}, in_power} : {ACC_W{1'b0}});
      end
    end
  end

  // ==========================================================================
  // Symbol end: normalize and latch the group
  // ==========================================================================
  function [4:0] msb_of;
    input [ACC_W-1:0] value;
    integer bit_index;
    begin
      msb_of = 5'd0;
      for (bit_index = 0; bit_index < ACC_W; bit_index = bit_index + 1)
      if (value[bit_index]) msb_of = bit_index[4:0];
    end
  endfunction

  // the shift leaves the total below 2^18, the rest of the bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  function [NORM_W-1:0] norm_of;
    input [ACC_W-1:0] value;
    input [4:0] shift;
    reg [ACC_W-1:0] shifted;
    begin
      shifted = value >> shift;
      norm_of = shifted[NORM_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [4:0] energy_msb = msb_of(energy_q);
  wire [4:0] norm_sh = (energy_msb > 5'd17) ? energy_msb - 5'd17 : 5'd0;

  // the first candidate of a group lies in -64..64
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [8:0] lat_base = $signed({1'b0, group_q, 4'd0}) - $signed({2'b0, range});
  /* verilator lint_on UNUSEDSIGNAL */
  reg [NORM_W-1:0] lat_m_q[0:NCAND-1];
  reg [NORM_W-1:0] lat_e_q;
  reg signed [7:0] lat_base_q;
  reg lat_final_q;
  reg lat_first_q;
  reg lat_p2_q;
  reg p2_q;

  // any P2 symbol in a sweep selects the P2 margin
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) p2_q <= 1'b0;
    else if (in_valid && in_first && sym_on) p2_q <= in_p2 || ((group_q != 4'd0) && p2_q);
  end

  always @(posedge clk) begin
    if (end_q) begin
      for (cand = 0; cand < NCAND; cand = cand + 1) begin
        lat_m_q[cand] <= norm_of(acc_q[cand], norm_sh);
      end
      lat_e_q     <= norm_of(energy_q, norm_sh);
      lat_base_q  <= lat_base[7:0];
      lat_final_q <= (group_q + 4'd1 >= groups);
      lat_first_q <= (group_q == 4'd0);
      lat_p2_q    <= p2_q;
    end
  end

  // ==========================================================================
  // Sweep control
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= 4'd0;
      skip_q  <= 3'd0;
    end else if (clear || !enable) begin
      group_q <= 4'd0;
      skip_q  <= 3'd0;
    end else if (resweep) begin
      group_q <= 4'd0;
      skip_q  <= SETTLE;
    end else begin
      if (end_q) group_q <= (group_q + 4'd1 >= groups) ? 4'd0 : group_q + 4'd1;
      if (in_valid && in_last && !sym_on && skip_q != 3'd0) skip_q <= skip_q - 3'd1;
    end
  end

  // ==========================================================================
  // Candidate evaluation, best and second best by cross products
  // ==========================================================================
  reg [2:0] state_q;
  reg [3:0] idx_q;
  reg [NORM_W-1:0] best_m_q, best_e_q, second_m_q, second_e_q;
  reg signed [7:0] best_d_q;
  reg [2*NORM_W-1:0] prod_a_q, prod_b_q;
  reg above_best_q;

  // neighbours of the best candidate, for the side of a fractional residual
  reg [NORM_W-1:0] last_m_q, last_e_q, left_m_q, left_e_q, right_m_q, right_e_q;
  reg last_in_q, left_in_q, right_in_q, right_pend_q;

  reg [NORM_W-1:0] mul_a1, mul_b1, mul_a2, mul_b2;
  wire [2*NORM_W-1:0] prod_1 = mul_a1 * mul_b1;
  wire [2*NORM_W-1:0] prod_2 = mul_a2 * mul_b2;
  wire [NORM_W-1:0] cand_m = lat_m_q[idx_q];
  wire signed [7:0] cand_d = lat_base_q + $signed({4'd0, idx_q});
  wire cand_in_range = (cand_d <= $signed({1'b0, range}));

  always @(*) begin
    mul_a1 = cand_m;
    mul_b1 = best_e_q;
    mul_a2 = best_m_q;
    mul_b2 = lat_e_q;
    case (state_q)
      E_CROSS_SECOND: begin
        mul_b1 = second_e_q;
        mul_a2 = second_m_q;
      end
      E_RATIO: begin
        mul_a1 = best_m_q;
        mul_b1 = second_e_q;
        mul_a2 = second_m_q;
        mul_b2 = best_e_q;
      end
      E_LEAN: begin
        mul_a1 = right_m_q;
        mul_b1 = left_e_q;
        mul_a2 = left_m_q;
        mul_b2 = right_e_q;
      end
      default: ;
    endcase
  end

  // Margin of the best over the second best: 9/8 on continual pilots and
  // 33/32 on P2 pilots. The P2 pilots carry 1.24 times the data power, so a
  // residual of 0.42 carriers leaves a ratio of about 1.06 between the best
  // and its neighbour, which 9/8 would refuse on every sweep.
  wire [2*NORM_W+5:0] ratio_lhs = lat_p2_q ? {1'b0, prod_a_q, 5'd0} : {3'd0, prod_a_q, 3'd0};
  wire [2*NORM_W+5:0] ratio_rhs = lat_p2_q ? {1'b0, prod_b_q, 5'd0} + {6'd0, prod_b_q}
                                           : {3'd0, prod_b_q, 3'd0} + {6'd0, prod_b_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= E_IDLE;
      idx_q        <= 4'd0;
      best_m_q     <= {NORM_W{1'b0}};
      best_e_q     <= {{(NORM_W - 1) {1'b0}}, 1'b1};
      second_m_q   <= {NORM_W{1'b0}};
      second_e_q   <= {{(NORM_W - 1) {1'b0}}, 1'b1};
      best_d_q     <= 8'sd0;
      prod_a_q     <= {2 * NORM_W{1'b0}};
      prod_b_q     <= {2 * NORM_W{1'b0}};
      above_best_q <= 1'b0;
      cp_valid     <= 1'b0;
      cp_ok        <= 1'b0;
      cp_off       <= 8'sd0;
      cp_lean      <= 2'd0;
      last_m_q     <= {NORM_W{1'b0}};
      last_e_q     <= {NORM_W{1'b0}};
      left_m_q     <= {NORM_W{1'b0}};
      left_e_q     <= {NORM_W{1'b0}};
      right_m_q    <= {NORM_W{1'b0}};
      right_e_q    <= {NORM_W{1'b0}};
      last_in_q    <= 1'b0;
      left_in_q    <= 1'b0;
      right_in_q   <= 1'b0;
      right_pend_q <= 1'b0;
    end else begin
      cp_valid <= 1'b0;
      if (clear) begin
        state_q <= E_IDLE;
      end else begin
        case (state_q)
          E_IDLE: begin
            if (end_q) state_q <= E_CROSS_BEST;
            idx_q <= 4'd0;
          end
          E_CROSS_BEST: begin
            // a sweep starts from an empty best and second
            if (lat_first_q && idx_q == 4'd0) begin
              best_m_q <= {NORM_W{1'b0}};
              best_e_q <= {{(NORM_W - 1) {1'b0}}, 1'b1};
              second_m_q <= {NORM_W{1'b0}};
              second_e_q <= {{(NORM_W - 1) {1'b0}}, 1'b1};
              above_best_q <= (cand_m != {NORM_W{1'b0}});
            end else begin
              above_best_q <= (prod_1 > prod_2);
            end
            state_q <= E_CROSS_SECOND;
          end
          E_CROSS_SECOND: begin
            prod_a_q <= prod_1;
            prod_b_q <= prod_2;
            state_q  <= E_UPDATE;
          end
          E_UPDATE: begin
            if (cand_in_range) begin
              if (above_best_q) begin
                second_m_q <= best_m_q;
                second_e_q <= best_e_q;
                best_m_q   <= cand_m;
                best_e_q   <= lat_e_q;
                best_d_q   <= cand_d;
              end else if (prod_a_q > prod_b_q) begin
                second_m_q <= cand_m;
                second_e_q <= lat_e_q;
              end
            end

            // the candidate before a new best is its left neighbour, the one
            // after it its right neighbour while it stays best
            if (cand_in_range && above_best_q) begin
              left_m_q     <= last_m_q;
              left_e_q     <= last_e_q;
              left_in_q    <= last_in_q && !(lat_first_q && idx_q == 4'd0);
              right_in_q   <= 1'b0;
              right_pend_q <= 1'b1;
            end else if (right_pend_q) begin
              right_m_q    <= cand_m;
              right_e_q    <= lat_e_q;
              right_in_q   <= cand_in_range;
              right_pend_q <= 1'b0;
            end
            last_m_q <= cand_m;
            last_e_q <= lat_e_q;
            last_in_q <= cand_in_range;
            idx_q <= idx_q + 4'd1;
            if (idx_q == 4'd15) state_q <= lat_final_q ? E_RATIO : E_IDLE;
            else state_q <= E_CROSS_BEST;
          end
          E_RATIO: begin
            prod_a_q <= prod_1;
            prod_b_q <= prod_2;
            state_q  <= E_LEAN;
          end

          // The neighbour with more CP power lies on the side of the
          // fractional residual. Bit 1 says the side is known, bit 0 that
          // it is positive.
          E_LEAN: begin
            cp_lean <= {left_in_q && right_in_q && (prod_1 != prod_2), prod_1 > prod_2};
            state_q <= E_RESULT;
          end
          E_RESULT: begin
            // the best must exceed the second best by the margin
            cp_valid <= 1'b1;
            cp_ok    <= (ratio_lhs >= ratio_rhs) && (best_m_q != {NORM_W{1'b0}});
            cp_off   <= best_d_q;
            state_q  <= E_IDLE;
          end
          default: state_q <= E_IDLE;
        endcase
      end
    end
  end

endmodule
