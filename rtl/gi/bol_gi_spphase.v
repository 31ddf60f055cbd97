// ============================================================================
// bol_gi_spphase.v : DVB-T scattered-pilot phase from boosted pilots
// ============================================================================
`include "bol_ports.vh"

module bol_gi_spphase (
    input  wire                clk,
    input  wire                rst_n,
    input  wire        [  1:0] ch_id,
    input  wire        [ 14:0] cfg_ktot,
    input  wire                ctl_restart,
    input  wire        [  1:0] ctl_gen,
    input  wire                enable,
    // transform unload bus
    input  wire                fo_valid,
    input  wire signed [ 15:0] fo_k,
    input  wire signed [ 15:0] fo_re,
    input  wire signed [ 15:0] fo_im,
    input  wire                fo_last,
    input  wire        [`BOL_TAG_W-1:0] fo_tag,
    // decision
    output reg                 sp_valid,
    output reg         [  1:0] sp_phase
);

  // the shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PWR_W = 32;
  localparam SUM_W = 44;
  localparam RATIO_W = 16;
  localparam FRAC_W = 10;
  localparam INT_W = RATIO_W - FRAC_W;
  localparam [3:0] LAST_BIT = 4'd15;
  localparam [2:0] VOTES = 3'd4;

  localparam [2:0] D_IDLE = 3'd0;
  localparam [2:0] D_PAIR = 3'd1;
  localparam [2:0] D_MAX = 3'd2;
  localparam [2:0] D_MARGIN = 3'd3;
  localparam [2:0] D_VOTE = 3'd4;
  localparam [2:0] D_DIV = 3'd5;
  localparam [2:0] D_RATIO = 3'd6;

  // ==========================================================================
  // Symbol filter
  // ==========================================================================
  wire ours = (fo_tag[JT_CH_LSB+:CH_W] == ch_id) && (fo_tag[JT_KIND_LSB+:KIND_W] == KIND_DATA)
            && (fo_tag[JT_STYPE_LSB+:STYPE_W] == STYPE_TDATA) && (fo_tag[JT_GEN_LSB+:GEN_W] == ctl_gen);
  wire in_band = (fo_k >= 16'sd0) && (fo_k < $signed({1'b0, cfg_ktot}));
  wire take = fo_valid && ours && enable;

  // ==========================================================================
  // S1 carrier class, S2 power, S3 sums
  // ==========================================================================
  reg         [        1:0] mod3_q;
  reg         [        1:0] cls_q;
  reg                       s1_valid_q;
  reg                       s1_pilot_q;
  reg         [        1:0] s1_cls_q;
  reg signed  [       15:0] s1_re_q;
  reg signed  [       15:0] s1_im_q;
  reg                       s1_last_q;
  reg                       s2_valid_q;
  reg                       s2_pilot_q;
  reg         [        1:0] s2_cls_q;
  reg         [  PWR_W-1:0] s2_pwr_q;
  reg                       s2_last_q;
  reg         [  SUM_W-1:0] sum_q        [0:3];
  reg                       sym_done_q;
  reg         [        1:0] sym_l_q;
  reg                       sym_disc_q;
  reg         [        1:0] tag_l_q;
  reg                       tag_disc_q;

  wire signed [       31:0] sq_re = s1_re_q * s1_re_q;
  wire signed [       31:0] sq_im = s1_im_q * s1_im_q;

  // fields of the tag that the detector does not use
  wire                      unused_tag = &{1'b0, fo_tag};

  integer si;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mod3_q     <= 2'd0;
      cls_q      <= 2'd0;
      s1_valid_q <= 1'b0;
      s1_pilot_q <= 1'b0;
      s1_cls_q   <= 2'd0;
      s1_re_q    <= 16'sd0;
      s1_im_q    <= 16'sd0;
      s1_last_q  <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_pilot_q <= 1'b0;
      s2_cls_q   <= 2'd0;
      s2_pwr_q   <= {PWR_W{1'b0}};
      s2_last_q  <= 1'b0;
      sym_done_q <= 1'b0;
      sym_l_q    <= 2'd0;
      sym_disc_q <= 1'b0;
      tag_l_q    <= 2'd0;
      tag_disc_q <= 1'b0;
      for (si = 0; si < 4; si = si + 1) sum_q[si] <= {SUM_W{1'b0}};
    end else if (ctl_restart) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      sym_done_q <= 1'b0;
      for (si = 0; si < 4; si = si + 1) sum_q[si] <= {SUM_W{1'b0}};
    end else begin
      // carrier 0 opens the count, so k mod 3 and (k / 3) mod 4 need no divider
      s1_valid_q <= take;
      s1_last_q  <= take && fo_last;
      if (take) begin
        if (fo_k == 16'sd0) begin
          mod3_q <= 2'd1;
          cls_q  <= 2'd0;
        end else if (mod3_q == 2'd2) begin
          mod3_q <= 2'd0;
          cls_q  <= cls_q + 2'd1;
        end else begin
          mod3_q <= mod3_q + 2'd1;
        end
        s1_pilot_q <= in_band && ((fo_k == 16'sd0) || (mod3_q == 2'd0));
        s1_cls_q   <= (fo_k == 16'sd0) ? 2'd0 : cls_q;
        s1_re_q    <= fo_re;
        s1_im_q    <= fo_im;
        tag_l_q    <= fo_tag[JT_SYM_LSB+:2];
        tag_disc_q <= fo_tag[JT_DISC_LSB];
      end

      s2_valid_q <= s1_valid_q;
      s2_last_q  <= s1_last_q;
      s2_pilot_q <= s1_pilot_q;
      s2_cls_q   <= s1_cls_q;
      s2_pwr_q   <= sq_re + sq_im;

      sym_done_q <= s2_valid_q && s2_last_q;
      if (s2_valid_q && s2_pilot_q) sum_q[s2_cls_q] <= sum_q[s2_cls_q] + {12'd0, s2_pwr_q};
      if (sym_done_q) begin
        for (si = 0; si < 4; si = si + 1) sum_q[si] <= {SUM_W{1'b0}};
      end
      if (s2_valid_q && s2_last_q) begin
        sym_l_q    <= tag_l_q;
        sym_disc_q <= tag_disc_q;
      end
    end
  end

  // ==========================================================================
  // Decision
  // ==========================================================================
  reg [        2:0] dst_q;
  reg [SUM_W-1:0] cand_q[0:3];
  reg [SUM_W-1:0] pair_q[0:1];
  reg [        1:0] pair_i_q[0:1];
  reg [SUM_W-1:0] max_q;
  reg [        1:0] max_i_q;
  reg               margin_q;
  reg [        1:0] vote_q;
  reg [        2:0] run_q;
  reg               wait_disc_q;
  reg               ref_valid_q;
  reg [SUM_W-1:0] ref_q[0:3];
  reg [RATIO_W-1:0] num_q[0:3];
  reg [  SUM_W-1:0] rem_q[0:3];
  reg [RATIO_W-1:0] quo_q[0:3];
  reg [        3:0] sat_q;
  reg [        3:0] bit_q;

  // restoring division of each class sum by the same class one symbol earlier
  // A ratio of 2^INT_W or more saturates, so the quotient bits above it are
  // known to be 0 and the division starts at the first bit that can be 1.
  reg [    SUM_W:0] rem_shift[0:3];
  reg [        3:0] rem_ge;
  reg [        3:0] ratio_big;
  integer di;
  always @(*) begin
    for (di = 0; di < 4; di = di + 1) begin
      rem_shift[di] = {rem_q[di], num_q[di][RATIO_W-1]};
      rem_ge[di]    = (rem_shift[di] >= {1'b0, ref_q[di]});
      ratio_big[di] = ({{INT_W{1'b0}}, sum_q[di]} >= {ref_q[di], {INT_W{1'b0}}});
    end
  end

  wire [SUM_W+2:0] max_x4 = {1'b0, max_q, 2'b00};
  reg               margin_d;
  integer mi;
  always @(*) begin
    margin_d = 1'b1;
    for (mi = 0; mi < 4; mi = mi + 1) begin
      if ((mi[1:0] != max_i_q) && (max_x4 < ({1'b0, cand_q[mi], 2'b00} + {3'd0, cand_q[mi]}))) begin
        margin_d = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dst_q       <= D_IDLE;
      max_q       <= {SUM_W{1'b0}};
      max_i_q     <= 2'd0;
      margin_q    <= 1'b0;
      vote_q      <= 2'd0;
      run_q       <= 3'd0;
      wait_disc_q <= 1'b0;
      sp_valid    <= 1'b0;
      sp_phase    <= 2'd0;
      ref_valid_q <= 1'b0;
      sat_q       <= 4'd0;
      bit_q       <= 4'd0;
      for (mi = 0; mi < 4; mi = mi + 1) begin
        cand_q[mi] <= {SUM_W{1'b0}};
        ref_q[mi]  <= {SUM_W{1'b0}};
        num_q[mi]  <= {RATIO_W{1'b0}};
        rem_q[mi]  <= {SUM_W{1'b0}};
        quo_q[mi]  <= {RATIO_W{1'b0}};
      end
      for (mi = 0; mi < 2; mi = mi + 1) begin
        pair_q[mi]   <= {SUM_W{1'b0}};
        pair_i_q[mi] <= 2'd0;
      end
    end else if (ctl_restart) begin
      dst_q       <= D_IDLE;
      run_q       <= 3'd0;
      wait_disc_q <= 1'b0;
      sp_valid    <= 1'b0;
      ref_valid_q <= 1'b0;
    end else begin
      sp_valid <= 1'b0;

      // a symbol from long ago is no reference
      if (!enable && (dst_q == D_IDLE)) ref_valid_q <= 1'b0;

      case (dst_q)
        D_IDLE: begin
          if (sym_done_q) begin
            ref_valid_q <= 1'b1;
            for (mi = 0; mi < 4; mi = mi + 1) begin
              cand_q[mi] <= sum_q[mi];
              num_q[mi]  <= {sum_q[mi][INT_W-1:0], {FRAC_W{1'b0}}};
              rem_q[mi]  <= {{INT_W{1'b0}}, sum_q[mi][SUM_W-1:INT_W]};
              quo_q[mi]  <= {RATIO_W{1'b0}};
              if (!ref_valid_q) ref_q[mi] <= sum_q[mi];
            end
            sat_q <= ratio_big;
            bit_q <= 4'd0;
            dst_q <= ref_valid_q ? D_DIV : D_PAIR;
          end
        end
        D_DIV: begin
          for (mi = 0; mi < 4; mi = mi + 1) begin
            rem_q[mi] <= rem_ge[mi] ? rem_shift[mi][SUM_W-1:0] - ref_q[mi]
                                    : rem_shift[mi][SUM_W-1:0];
            num_q[mi] <= {num_q[mi][RATIO_W-2:0], 1'b0};
            quo_q[mi] <= {quo_q[mi][RATIO_W-2:0], rem_ge[mi]};
          end
          bit_q <= bit_q + 4'd1;
          if (bit_q == LAST_BIT) dst_q <= D_RATIO;
        end
        D_RATIO: begin
          for (mi = 0; mi < 4; mi = mi + 1) begin
            cand_q[mi] <= sat_q[mi] ? {{(SUM_W - RATIO_W) {1'b0}}, {RATIO_W{1'b1}}}
                                    : {{(SUM_W - RATIO_W) {1'b0}}, quo_q[mi]};
            ref_q[mi]  <= cand_q[mi];
          end
          dst_q <= D_PAIR;
        end
        D_PAIR: begin
          pair_q[0]   <= (cand_q[1] > cand_q[0]) ? cand_q[1] : cand_q[0];
          pair_i_q[0] <= (cand_q[1] > cand_q[0]) ? 2'd1 : 2'd0;
          pair_q[1]   <= (cand_q[3] > cand_q[2]) ? cand_q[3] : cand_q[2];
          pair_i_q[1] <= (cand_q[3] > cand_q[2]) ? 2'd3 : 2'd2;
          dst_q       <= D_MAX;
        end
        D_MAX: begin
          max_q   <= (pair_q[1] > pair_q[0]) ? pair_q[1] : pair_q[0];
          max_i_q <= (pair_q[1] > pair_q[0]) ? pair_i_q[1] : pair_i_q[0];
          dst_q   <= D_MARGIN;
        end
        D_MARGIN: begin
          margin_q <= margin_d;
          vote_q   <= max_i_q - sym_l_q;
          dst_q    <= D_VOTE;
        end
        default: begin
          dst_q <= D_IDLE;

          // symbols numbered before a correction are passed over
          if (wait_disc_q) begin
            if (sym_disc_q) wait_disc_q <= 1'b0;
          end else if (margin_q) begin
            if ((run_q != 3'd0) && (vote_q != sp_phase)) begin
              run_q <= 3'd1;
            end else if (run_q == VOTES - 3'd1) begin
              run_q       <= 3'd0;
              sp_valid    <= 1'b1;
              wait_disc_q <= (vote_q != 2'd0);
            end else begin
              run_q <= run_q + 3'd1;
            end
            sp_phase <= vote_q;
          end
        end
      endcase
    end
  end

endmodule
