// ============================================================================
// bol_gi_metric_p2.v : T2 guard decision on the P2 guard
// ============================================================================
module bol_gi_metric_p2 #(
    parameter NHYP  = 8,
    parameter HW    = 3,
    parameter ACC_W = 40,
    parameter Q_W   = 12
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   clear,
    input  wire                   enable,
    input  wire                   ctl_gi_en,
    input  wire        [ Q_W-1:0] githr,
    input  wire        [NHYP-1:0] hyp_act,
    input  wire        [     3:0] set_log2,
    input  wire        [NHYP*13-1:0] hyp_gi_vec,
    input  wire        [NHYP*13-1:0] hyp_len_vec,
    // decoded T2 P1
    input  wire                   dec_valid,
    input  wire        [     3:0] dec_log2,
    input  wire        [    31:0] dec_sidx,
    // samples
    input  wire                   in_valid,
    input  wire        [    31:0] in_sidx,
    // metric beats
    input  wire                   met_valid,
    input  wire                   met_full,
    input  wire        [  HW-1:0] met_h,
    input  wire        [    31:0] met_sidx,
    input  wire        [ACC_W-1:0] met_mag,
    input  wire        [ACC_W-1:0] met_e,
    input  wire signed [     2:0] met_lag,
    input  wire        [ACC_W-1:0] met_nbd,
    input  wire                   met_up,
    // result
    output wire                   hold,
    output reg                    found_valid,
    output reg         [  HW-1:0] found_h,
    output reg         [ Q_W-1:0] found_q,
    output reg         [    31:0] found_sidx,
    output reg  signed [     9:0] found_off
);

  localparam DIV_STEPS = 13;
  localparam D_W = ACC_W + 2;
  localparam [Q_W-1:0] Q_ONE = {Q_W{1'b1}};
  localparam [31:0] P1_LEN = 32'd2048;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ARMED = 3'd1;
  localparam [2:0] ST_DIV = 3'd2;
  localparam [2:0] ST_UPD = 3'd3;
  localparam [2:0] ST_FDIV = 3'd4;
  localparam [2:0] ST_FIN = 3'd5;
  localparam [2:0] ST_DONE = 3'd6;

  // ==========================================================================
  // Longest and shortest active guard
  // ==========================================================================
  wire [12:0] hyp_gi[0:NHYP-1];
  wire [12:0] hyp_len[0:NHYP-1];

  genvar g;
  generate
    for (g = 0; g < NHYP; g = g + 1) begin : g_hyp
      assign hyp_gi[g]  = hyp_gi_vec[13*g+:13];
      assign hyp_len[g] = hyp_len_vec[13*g+:13];
    end
  endgenerate

  reg     [  HW-1:0] long_h;
  reg     [    12:0] long_gi;
  reg     [    12:0] short_gi;
  reg     [  HW-1:0] long_h_q;
  reg     [    31:0] tail_end_q;
  integer            li;
  always @(*) begin
    long_h   = {HW{1'b0}};
    long_gi  = 13'd0;
    short_gi = 13'h1FFF;
    for (li = 0; li < NHYP; li = li + 1) begin
      if (hyp_act[li] && (hyp_gi[li] > long_gi)) begin
        long_h  = li[HW-1:0];
        long_gi = hyp_gi[li];
      end
      if (hyp_act[li] && (hyp_gi[li] < short_gi)) short_gi = hyp_gi[li];
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  reg        [          2:0] st_q;
  reg                        started_q;
  reg        [         31:0] start_sidx_q;
  reg        [         31:0] base_q;
  reg        [     NHYP-1:0] seen_q;
  reg        [     NHYP-1:0] void_q;
  reg        [         12:0] cur_gi_q;
  reg                        cur_tail_q;
  reg        [       HW-1:0] cur_h_q;
  reg        [         31:0] cur_sidx_q;
  reg        [    ACC_W-1:0] cur_mag_q;
  reg        [    ACC_W-1:0] cur_e_q;
  reg signed [          2:0] cur_lag_q;
  reg        [    ACC_W-1:0] cur_nbd_q;
  reg                        cur_up_q;
  reg        [    ACC_W-1:0] prev_mag_q;
  reg        [    ACC_W-1:0] prev_e_q;
  reg                        first_q;
  reg        [    ACC_W-1:0] first_mag_q;
  reg        [    ACC_W-1:0] first_e_q;
  reg        [      D_W-1:0] rem_q;
  reg        [      D_W-1:0] den_q;
  reg        [DIV_STEPS-1:0] quo_q;
  reg                        sat_q;
  reg                        zero_q;
  reg        [          3:0] cnt_q;
  reg        [      Q_W-1:0] qmax_q;
  reg                        cand_q;
  reg        [       HW-1:0] cand_h_q;
  reg        [      Q_W-1:0] cand_qual_q;
  reg        [         31:0] cand_sidx_q;
  reg        [    ACC_W-1:0] cand_mag_q;
  reg signed [          2:0] cand_lag_q;
  reg        [    ACC_W-1:0] cand_nbd_q;
  reg                        cand_up_q;

  assign hold = enable && (st_q != ST_DONE);

  // the remainder stays below the divisor, and only the sign of the lead
  wire unused_bits;

  // ==========================================================================
  // Beats at the segment ends
  // ==========================================================================
  // Hypothesis h sums the copy of the P2 guard from its start to the guard
  // h at sample base + N_G(h) - 1. The longest hypothesis is taken once more
  // a shortest guard later, for the segment past the longest guard.
  wire [31:0] seg_end = base_q + {19'd0, hyp_gi[met_h]} - 32'd1;
  wire beat_act = met_valid && hyp_act[met_h];
  wire beat_seg = beat_act && (met_sidx == seg_end);
  wire beat_tail = beat_act && (met_h == long_h_q) && (met_sidx == tail_end_q);
  wire beat_ok = met_full && (hyp_len[met_h] == hyp_gi[met_h]);
  wire beat_busy = (st_q == ST_DIV) || (st_q == ST_UPD);
  // the second of two equal guards adds an empty segment
  wire beat_twin = beat_seg && (hyp_gi[met_h] == cur_gi_q);
  wire [31:0] past_tail = met_sidx - tail_end_q;
  wire beat_late = beat_act && !past_tail[31] && (past_tail != 32'd0);

  // anchor from a decoded P1 of the set's size whose P2 guard is still to come
  wire [31:0] dec_p2 = dec_sidx + P1_LEN;
  wire [31:0] dec_ahead = dec_p2 - start_sidx_q;
  wire [31:0] n_set = 32'd1 << set_log2;
  wire anchor = enable && started_q && dec_valid && (dec_log2 == set_log2) && !dec_ahead[31];

  // ==========================================================================
  // Segment quality
  // ==========================================================================
  // 2 dM / dE in Q0.12, as the quality of an evaluated peak
  wire signed [D_W-1:0] seg_dm = $signed({2'd0, met_mag}) - $signed({2'd0, prev_mag_q})
                                 + (beat_tail ? $signed({2'd0, first_mag_q}) : {D_W{1'b0}});
  wire signed [D_W-1:0] seg_de = $signed({2'd0, met_e}) - $signed({2'd0, prev_e_q})
                                 + (beat_tail ? $signed({2'd0, first_e_q}) : {D_W{1'b0}});
  wire seg_none = (seg_dm <= $signed({D_W{1'b0}})) || (seg_de <= $signed({D_W{1'b0}}));

  wire [D_W-1:0] div_shift = {rem_q[D_W-2:0], 1'b0};
  wire div_ge = (den_q != {D_W{1'b0}}) && (div_shift >= den_q);
  wire [Q_W-1:0] seg_q = zero_q ? {Q_W{1'b0}}
                       : (sat_q || quo_q[DIV_STEPS-1]) ? Q_ONE : quo_q[Q_W-1:0];

  // high: at least the threshold and 7/8 of the best segment so far
  // low: at most 1/4 of the candidate
  wire [Q_W-1:0] qmax_new = (seg_q > qmax_q) ? seg_q : qmax_q;
  wire [Q_W+2:0] seg_q8 = {seg_q, 3'd0};
  wire [Q_W+2:0] qmax_7 = {qmax_new, 3'd0} - {3'd0, qmax_new};
  wire [Q_W+1:0] seg_q4 = {seg_q, 2'd0};
  wire seg_high = !cur_tail_q && (seg_q >= githr) && (seg_q8 >= qmax_7);
  wire seg_low = cand_q && (seg_q4 <= {2'd0, cand_qual_q});

  // The tail is judged only behind the longest guard. Behind a shorter one
  // its window holds no part of the guard, and the magnitude of a noise sum
  // over the longest guard would read as correlation.
  wire tail_ok = cand_q && ((cand_h_q != long_h_q) || seg_low);

  // fine offset of the candidate, as for an evaluated peak
  wire [6:0] frac = quo_q[DIV_STEPS-1:DIV_STEPS-7];
  wire signed [9:0] fine = cand_up_q ? $signed({3'd0, frac}) : -$signed({3'd0, frac});
  wire signed [9:0] off = $signed({cand_lag_q, 7'd0}) + fine;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q         <= ST_IDLE;
      started_q    <= 1'b0;
      start_sidx_q <= 32'd0;
      base_q       <= 32'd0;
      long_h_q     <= {HW{1'b0}};
      tail_end_q   <= 32'd0;
      seen_q       <= {NHYP{1'b0}};
      void_q       <= {NHYP{1'b0}};
      cur_gi_q     <= 13'd0;
      cur_tail_q   <= 1'b0;
      cur_h_q      <= {HW{1'b0}};
      cur_sidx_q   <= 32'd0;
      cur_mag_q    <= {ACC_W{1'b0}};
      cur_e_q      <= {ACC_W{1'b0}};
      cur_lag_q    <= 3'sd0;
      cur_nbd_q    <= {ACC_W{1'b0}};
      cur_up_q     <= 1'b0;
      prev_mag_q   <= {ACC_W{1'b0}};
      prev_e_q     <= {ACC_W{1'b0}};
      first_q      <= 1'b0;
      first_mag_q  <= {ACC_W{1'b0}};
      first_e_q    <= {ACC_W{1'b0}};
      rem_q        <= {D_W{1'b0}};
      den_q        <= {D_W{1'b0}};
      quo_q        <= {DIV_STEPS{1'b0}};
      sat_q        <= 1'b0;
      zero_q       <= 1'b0;
      cnt_q        <= 4'd0;
      qmax_q       <= {Q_W{1'b0}};
      cand_q       <= 1'b0;
      cand_h_q     <= {HW{1'b0}};
      cand_qual_q  <= {Q_W{1'b0}};
      cand_sidx_q  <= 32'd0;
      cand_mag_q   <= {ACC_W{1'b0}};
      cand_lag_q   <= 3'sd0;
      cand_nbd_q   <= {ACC_W{1'b0}};
      cand_up_q    <= 1'b0;
      found_valid  <= 1'b0;
      found_h      <= {HW{1'b0}};
      found_q      <= {Q_W{1'b0}};
      found_sidx   <= 32'd0;
      found_off    <= 10'sd0;
    end else if (clear) begin
      st_q        <= ST_IDLE;
      started_q   <= 1'b0;
      found_valid <= 1'b0;
    end else begin
      found_valid <= 1'b0;

      // first sample of the search
      if (in_valid && ctl_gi_en && !started_q) begin
        started_q    <= 1'b1;
        start_sidx_q <= in_sidx;
      end

      case (st_q)
        ST_IDLE: begin
          if (anchor) begin
            st_q        <= ST_ARMED;
            base_q      <= dec_p2 + n_set;
            long_h_q    <= long_h;
            tail_end_q  <= dec_p2 + n_set + {19'd0, long_gi} + {19'd0, short_gi} - 32'd1;
            seen_q      <= {NHYP{1'b0}};
            void_q      <= {NHYP{1'b0}};
            prev_mag_q  <= {ACC_W{1'b0}};
            prev_e_q    <= {ACC_W{1'b0}};
            first_q     <= 1'b1;
            qmax_q      <= {Q_W{1'b0}};
            cand_q      <= 1'b0;
            cur_gi_q    <= 13'd0;
          end
        end
        ST_ARMED: begin
          if (beat_late) begin
            st_q <= ST_DONE;
          end else if ((beat_seg && !beat_twin) || beat_tail) begin
            st_q       <= ST_DIV;
            cnt_q      <= 4'd0;
            cur_gi_q   <= hyp_gi[met_h];
            cur_tail_q <= beat_tail;
            cur_h_q    <= met_h;
            cur_sidx_q <= met_sidx;
            cur_mag_q  <= met_mag;
            cur_e_q    <= met_e;
            cur_lag_q  <= met_lag;
            cur_nbd_q  <= met_nbd;
            cur_up_q   <= met_up;
            rem_q      <= seg_dm;
            den_q      <= seg_de;
            quo_q      <= {DIV_STEPS{1'b0}};
            sat_q      <= !seg_none && ({seg_dm[D_W-2:0], 1'b0} >= seg_de);
            zero_q     <= seg_none;
            if (beat_seg) seen_q[met_h] <= 1'b1;
            if (!beat_ok) void_q[met_h] <= 1'b1;
          end
        end
        ST_DIV: begin
          rem_q <= div_ge ? div_shift - den_q : div_shift;
          quo_q <= {quo_q[DIV_STEPS-2:0], div_ge};
          cnt_q <= cnt_q + 1'b1;
          if (cnt_q == DIV_STEPS - 1) st_q <= ST_UPD;
        end
        ST_UPD: begin
          qmax_q <= qmax_new;
          if (seg_high) begin
            cand_q      <= 1'b1;
            cand_h_q    <= cur_h_q;
            cand_qual_q <= seg_q;
            cand_sidx_q <= cur_sidx_q;
            cand_mag_q  <= cur_mag_q;
            cand_lag_q  <= cur_lag_q;
            cand_nbd_q  <= cur_nbd_q;
            cand_up_q   <= cur_up_q;
          end else if (!seg_low && !cur_tail_q) begin
            cand_q <= 1'b0;
          end
          if (!cur_tail_q) begin
            prev_mag_q <= cur_mag_q;
            prev_e_q   <= cur_e_q;
            first_q    <= 1'b0;
            if (first_q) begin
              first_mag_q <= cur_mag_q;
              first_e_q   <= cur_e_q;
            end
            st_q <= ST_ARMED;
          end else if (tail_ok && (seen_q == hyp_act) && (void_q == {NHYP{1'b0}})) begin
            st_q  <= ST_FDIV;
            cnt_q <= 4'd0;
            rem_q <= {2'd0, cand_nbd_q};
            den_q <= {2'd0, cand_mag_q} + {2'd0, cand_nbd_q};
            quo_q <= {DIV_STEPS{1'b0}};
          end else begin
            st_q <= ST_DONE;
          end
        end
        ST_FDIV: begin
          rem_q <= div_ge ? div_shift - den_q : div_shift;
          quo_q <= {quo_q[DIV_STEPS-2:0], div_ge};
          cnt_q <= cnt_q + 1'b1;
          if (cnt_q == DIV_STEPS - 1) st_q <= ST_FIN;
        end
        ST_FIN: begin
          st_q        <= ST_DONE;
          found_valid <= 1'b1;
          found_h     <= cand_h_q;
          found_q     <= cand_qual_q;
          found_sidx  <= cand_sidx_q + 32'd1;
          found_off   <= off;
        end
        default: st_q <= st_q;
      endcase

      // a beat of another guard that the division still holds
      if (beat_busy && beat_seg && !beat_twin) void_q[met_h] <= 1'b1;
      if (beat_twin && (st_q != ST_IDLE)) seen_q[met_h] <= 1'b1;
    end
  end

  assign unused_bits = &{1'b0, rem_q[D_W-1], dec_ahead[30:0]};

endmodule
