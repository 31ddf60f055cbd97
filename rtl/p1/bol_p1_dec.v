// ============================================================================
// bol_p1_dec.v : P1 job, bin capture, integer offset and S1/S2
// ============================================================================
`include "bol_ports.vh"

module bol_p1_dec (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                dec_clear,
    input  wire        [  1:0] ch_id,
    input  wire        [  1:0] ctl_gen,
    input  wire        [ 15:0] cfg_cps,
    input  wire        [  7:0] cfg_lim,
    input  wire        [ 15:0] cfg_q,
    input  wire                det_valid,
    input  wire        [ 31:0] det_sidx,
    input  wire        [ 31:0] det_lead,
    input  wire signed [ 15:0] det_frac,
    output reg                 p1_job_valid,
    input  wire                p1_job_ready,
    output wire        [`BOL_TAG_W-1:0] p1_job_tag,
    output wire                p1_room,
    input  wire                fo_valid,
    // a P1 job labels its bins -512 to 511, and the tag is read field by field
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire signed [ 15:0] fo_k,
    input  wire signed [ 15:0] fo_re,
    input  wire signed [ 15:0] fo_im,
    input  wire                fo_first,
    input  wire                fo_last,
    input  wire        [`BOL_TAG_W-1:0] fo_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg         [  9:0] map_carrier,
    input  wire                map_bit,
    output wire        [  8:0] scr_item,
    input  wire                scr_bit,
    output wire                pat_rd,
    output wire        [  7:0] pat_addr,
    input  wire        [ 31:0] pat_word,
    output reg                 dec_valid,
    output reg                 dec_ok,
    output reg         [  2:0] dec_s1,
    output reg         [  3:0] dec_s2,
    output reg signed  [  7:0] dec_int,
    output reg signed  [ 15:0] dec_frac,
    output reg         [ 31:0] dec_sidx,
    output reg                 dec_drop
);

  // the shared include file defines more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam BIN_W = 16;
  localparam ACC_W = 26;
  localparam LIM_W = 36;
  localparam METRIC_W = 35;
  localparam ITEM_W = 9;

  localparam [31:0] PART_C_LEN = 32'd542;
  localparam [9:0] MAP_LAST = 10'd852;
  localparam QUAL_W = METRIC_W + 16;
  localparam QUAL_SPLIT = 18;
  localparam [ITEM_W-1:0] ITEM_LAST = 9'd383;
  localparam [9:0] MAP_ITEMS = 10'd384;
  localparam signed [7:0] OFF_FIRST = -8'sd65;
  localparam signed [7:0] OFF_LAST = 8'sd65;
  localparam [15:0] P1_BIN0 = 16'd512;
  localparam [15:0] P1_NOUT = 16'd1024;
  localparam [15:0] P1_K0 = 16'hFE00;
  localparam [3:0] P1_LOG2 = 4'd10;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_REQ = 4'd1;
  localparam [3:0] ST_WAIT = 4'd2;
  localparam [3:0] ST_CAPT = 4'd3;
  localparam [3:0] ST_MEAN = 4'd4;
  localparam [3:0] ST_LIST = 4'd5;
  localparam [3:0] ST_PASS = 4'd6;
  localparam [3:0] ST_DRAIN = 4'd7;
  localparam [3:0] ST_QUAL = 4'd8;
  localparam [3:0] ST_QUAL_SUM = 4'd9;
  localparam [3:0] ST_REPORT = 4'd10;

  localparam [1:0] PASS_INT = 2'd0;
  localparam [1:0] PASS_S1A = 2'd1;
  localparam [1:0] PASS_S1B = 2'd2;
  localparam [1:0] PASS_S2 = 2'd3;

  reg [3:0] dec_state;

  // --------------------------------------------------------------------------
  // Job request
  // --------------------------------------------------------------------------
  reg [31:0] job_sidx;
  reg [31:0] job_wstart;
  reg signed [15:0] job_frac;
  // A request still waiting for acceptance after a clear keeps its payload, so
  // a new detection is refused until the engine has taken it.
  wire job_free = (dec_state == ST_IDLE || dec_state == ST_WAIT) && !p1_job_valid;
  wire [BUDGET_W-1:0] job_budget = {{(BUDGET_W - 19) {1'b0}}, cfg_cps, 3'b000};

  assign p1_job_tag[JT_CH_LSB+:CH_W] = ch_id;
  assign p1_job_tag[JT_KIND_LSB+:KIND_W] = KIND_P1;
  assign p1_job_tag[JT_LOG2_LSB+:4] = P1_LOG2;
  assign p1_job_tag[JT_FRM_LSB+:FRM_W] = {FRM_W{1'b0}};
  assign p1_job_tag[JT_SYM_LSB+:SYM_W] = {SYM_W{1'b0}};
  assign p1_job_tag[JT_STYPE_LSB+:STYPE_W] = STYPE_P1;
  assign p1_job_tag[JT_BANK_LSB] = 1'b0;
  assign p1_job_tag[JT_WSTART_LSB+:SIDX_W] = job_wstart;
  assign p1_job_tag[JT_WOFF_LSB+:WOFF_W] = {WOFF_W{1'b0}};
  assign p1_job_tag[JT_GI_LSB+:GI_LEN_W] = {GI_LEN_W{1'b0}};
  assign p1_job_tag[JT_DISC_LSB] = 1'b0;
  assign p1_job_tag[JT_FRAC_LSB+:PH_W] = job_frac;
  assign p1_job_tag[JT_BUDGET_LSB+:BUDGET_W] = job_budget;
  assign p1_job_tag[JT_GEN_LSB+:GEN_W] = ctl_gen;
  assign p1_job_tag[JT_BIN0_LSB+:16] = P1_BIN0;
  assign p1_job_tag[JT_NOUT_LSB+:16] = P1_NOUT;
  assign p1_job_tag[JT_K0_LSB+:K_W] = P1_K0;
  assign p1_job_tag[JT_NOPHASE_LSB] = 1'b0;

  assign p1_room = dec_state == ST_IDLE || dec_state == ST_REQ || dec_state == ST_WAIT;

  // --------------------------------------------------------------------------
  // Bin capture
  // --------------------------------------------------------------------------
  wire                      fo_mine = fo_valid
                                    && fo_tag[JT_CH_LSB+:CH_W] == ch_id
                                    && fo_tag[JT_KIND_LSB+:KIND_W] == KIND_P1
                                    && fo_tag[JT_GEN_LSB+:GEN_W] == ctl_gen
                                    && fo_tag[JT_WSTART_LSB+:SIDX_W] == job_wstart;
  wire cap_take = fo_mine && ((dec_state == ST_WAIT && fo_first) || dec_state == ST_CAPT);
  reg cap_valid;
  reg [9:0] cap_addr;
  reg signed [BIN_W-1:0] cap_re;
  reg signed [BIN_W-1:0] cap_im;
  reg [10:0] cap_count;
  reg cap_pow_valid;
  reg [31:0] cap_pow_rr;
  reg [31:0] cap_pow_ii;
  reg [41:0] cap_pow_sum;
  reg [2:0] mean_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_valid     <= 1'b0;
      cap_addr      <= 10'd0;
      cap_re        <= {BIN_W{1'b0}};
      cap_im        <= {BIN_W{1'b0}};
      cap_pow_valid <= 1'b0;
      cap_pow_rr    <= 32'd0;
      cap_pow_ii    <= 32'd0;
    end else begin
      cap_valid     <= cap_take && !dec_clear;
      cap_pow_valid <= cap_valid;
      if (cap_take) begin
        cap_addr <= {~fo_k[9], fo_k[8:0]};
        cap_re   <= fo_re;
        cap_im   <= fo_im;
      end
      if (cap_valid) begin
        cap_pow_rr <= cap_re * cap_re;
        cap_pow_ii <= cap_im * cap_im;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Bin RAM, {im, re}
  // --------------------------------------------------------------------------
  wire [        9:0] pass_bin_addr;
  wire               pass_bin_rd;
  wire [2*BIN_W-1:0] bin_rdata;

  bol_ram_sp #(
      .DEPTH(1024),
      .WIDTH(2 * BIN_W)
  ) u_bins (
      .clk  (clk),
      .ce   (cap_valid || pass_bin_rd),
      .we   (cap_valid),
      .addr (cap_valid ? cap_addr : pass_bin_addr),
      .wdata({cap_im, cap_re}),
      .rdata(bin_rdata)
  );

  // --------------------------------------------------------------------------
  // Carrier list, map positions in carrier order
  // --------------------------------------------------------------------------
  reg [ITEM_W-1:0] list_count;
  reg [9:0] map_total;
  reg [ITEM_W-1:0] item_issue;
  wire list_we = dec_state == ST_LIST && map_bit && list_count != MAP_ITEMS[ITEM_W-1:0];
  wire [9:0] list_rdata;
  wire pass_issue;

  bol_ram_sp #(
      .DEPTH(384),
      .WIDTH(10)
  ) u_list (
      .clk  (clk),
      .ce   (list_we || pass_issue),
      .we   (list_we),
      .addr (list_we ? list_count : item_issue),
      .wdata(map_carrier),
      .rdata(list_rdata)
  );

  // --------------------------------------------------------------------------
  // Limit and scale from the mean bin power
  // --------------------------------------------------------------------------
  reg     [LIM_W-1:0] lim_value;
  reg     [      4:0] lim_shift;
  reg     [      4:0] lim_shift_next;
  wire    [     31:0] mean_pow = cap_pow_sum[41:10];
  // the low product bits are the U4.4 fraction
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [     39:0] mean_lim = mean_pow * cfg_lim;
  /* verilator lint_on UNUSEDSIGNAL */
  integer             lim_bit;

  always @(*) begin
    lim_shift_next = 5'd0;
    for (lim_bit = 15; lim_bit < LIM_W; lim_bit = lim_bit + 1) begin
      if (lim_value[lim_bit]) lim_shift_next = lim_bit[4:0] + 5'd18;
    end
  end

  // --------------------------------------------------------------------------
  // Pass engine
  // --------------------------------------------------------------------------
  // A pass streams items of the carrier list through list, bin, product,
  // limit and sign stages and accumulates one correlation.
  reg        [       1:0] pass_kind;
  reg signed [       7:0] pass_off;
  reg        [       3:0] pass_pat;
  reg        [ITEM_W-1:0] item_first;
  reg        [ITEM_W-1:0] item_last;
  reg                     issue_run;
  reg        [ITEM_W-1:0] pat_bit_base;
  // pattern bit index, below 256 in every pass that reads it
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [ITEM_W-1:0] pat_index = item_issue - pat_bit_base;
  /* verilator lint_on UNUSEDSIGNAL */
  wire       [       7:0] pat_word_s1 = {3'd0, pass_pat[2:0], 1'b0} + {7'd0, pat_index[5]};
  wire       [       7:0] pat_word_s2 = 8'd16 + {1'b0, pass_pat, 3'd0} + {5'd0, pat_index[7:5]};
  wire                    pass_diff = pass_kind != PASS_INT;

  assign pass_issue = dec_state == ST_PASS && issue_run;
  assign pat_rd     = pass_issue && pass_diff;
  assign pat_addr   = pass_kind == PASS_S2 ? pat_word_s2 : pat_word_s1;
  assign scr_item   = item_issue;

  wire                       pipe_busy;
  wire signed [   ACC_W-1:0] pow_acc;
  reg                        acc_clear;
  reg                        metric_start;
  wire                       metric_valid;
  wire        [METRIC_W-1:0] metric_value;
  reg                        metric_wait;

  bol_p1_pass u_pass (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue_valid (pass_issue),
      .issue_ref   (pass_diff && item_issue == item_first),
      .issue_bitpos(pat_index[4:0]),
      .pass_diff   (pass_diff),
      .pass_off    (pass_off),
      .lim_value   (lim_value),
      .lim_shift   (lim_shift),
      .list_rdata  (list_rdata),
      .scr_bit     (scr_bit),
      .pat_word    (pat_word),
      .bin_rd      (pass_bin_rd),
      .bin_addr    (pass_bin_addr),
      .bin_rdata   (bin_rdata),
      .acc_clear   (acc_clear),
      .pipe_busy   (pipe_busy),
      .pow_acc     (pow_acc),
      .metric_start(metric_start),
      .metric_valid(metric_valid),
      .metric_value(metric_value)
  );

  // --------------------------------------------------------------------------
  // Pass sequencing and decisions
  // --------------------------------------------------------------------------
  reg signed [ACC_W-1:0] int_best;
  reg signed [7:0] int_best_off;
  reg [METRIC_W-1:0] s1_best;
  reg [METRIC_W-1:0] s1_second;
  reg [2:0] s1_best_idx;
  reg [METRIC_W-1:0] s2_best;
  reg [METRIC_W-1:0] s2_second;
  reg [3:0] s2_best_idx;
  reg [QUAL_W-QUAL_SPLIT-1:0] qual_part1;
  reg [QUAL_W-QUAL_SPLIT-1:0] qual_part2;
  reg [QUAL_W-1:0] qual_rhs1;
  wire [QUAL_SPLIT+15:0] qual_low1 = cfg_q * s1_best[QUAL_SPLIT-1:0];
  wire [QUAL_SPLIT+15:0] qual_low2 = cfg_q * s2_best[QUAL_SPLIT-1:0];
  reg [QUAL_W-1:0] qual_rhs2;
  wire [METRIC_W-1:0] s1_margin = s1_best - s1_second;
  wire [METRIC_W-1:0] s2_margin = s2_best - s2_second;
  wire [QUAL_W-1:0] qual_lhs1 = {1'b0, s1_margin, 15'd0};
  wire [QUAL_W-1:0] qual_lhs2 = {1'b0, s2_margin, 15'd0};
  wire                      qual_pass = s1_margin != 0 && s2_margin != 0
                                      && qual_lhs1 >= qual_rhs1 && qual_lhs2 >= qual_rhs2;

  task start_pass;
    input [1:0] kind;
    input [ITEM_W-1:0] first;
    input [ITEM_W-1:0] last;
    input [ITEM_W-1:0] bit_base;
    begin
      pass_kind    <= kind;
      item_first   <= first;
      item_last    <= last;
      item_issue   <= first;
      pat_bit_base <= bit_base;
      issue_run    <= 1'b1;
      dec_state    <= ST_PASS;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_state    <= ST_IDLE;
      p1_job_valid <= 1'b0;
      job_sidx     <= 32'd0;
      job_wstart   <= 32'd0;
      job_frac     <= 16'sd0;
      cap_count    <= 11'd0;
      cap_pow_sum  <= 42'd0;
      mean_step    <= 3'd0;
      lim_value    <= {LIM_W{1'b0}};
      lim_shift    <= 5'd0;
      map_carrier  <= 10'd0;
      list_count   <= {ITEM_W{1'b0}};
      map_total    <= 10'd0;
      pass_kind    <= PASS_INT;
      pass_off     <= 8'sd0;
      pass_pat     <= 4'd0;
      item_first   <= {ITEM_W{1'b0}};
      item_last    <= {ITEM_W{1'b0}};
      item_issue   <= {ITEM_W{1'b0}};
      pat_bit_base <= {ITEM_W{1'b0}};
      issue_run    <= 1'b0;
      acc_clear    <= 1'b0;
      metric_start <= 1'b0;
      metric_wait  <= 1'b0;
      int_best     <= {ACC_W{1'b0}};
      int_best_off <= 8'sd0;
      s1_best      <= {METRIC_W{1'b0}};
      s1_second    <= {METRIC_W{1'b0}};
      s1_best_idx  <= 3'd0;
      s2_best      <= {METRIC_W{1'b0}};
      s2_second    <= {METRIC_W{1'b0}};
      s2_best_idx  <= 4'd0;
      qual_part1   <= {(QUAL_W - QUAL_SPLIT) {1'b0}};
      qual_part2   <= {(QUAL_W - QUAL_SPLIT) {1'b0}};
      qual_rhs1    <= {QUAL_W{1'b0}};
      qual_rhs2    <= {QUAL_W{1'b0}};
      dec_valid    <= 1'b0;
      dec_ok       <= 1'b0;
      dec_s1       <= 3'd0;
      dec_s2       <= 4'd0;
      dec_int      <= 8'sd0;
      dec_frac     <= 16'sd0;
      dec_sidx     <= 32'd0;
      dec_drop     <= 1'b0;
    end else if (dec_clear) begin
      dec_state    <= ST_IDLE;
      p1_job_valid <= p1_job_valid && !p1_job_ready;
      issue_run    <= 1'b0;
      metric_start <= 1'b0;
      metric_wait  <= 1'b0;
      dec_valid    <= 1'b0;
      dec_drop     <= 1'b0;
    end else begin
      dec_valid    <= 1'b0;
      dec_drop     <= 1'b0;
      acc_clear    <= 1'b0;
      metric_start <= 1'b0;

      if (p1_job_ready) p1_job_valid <= 1'b0;

      // a detection replaces a job whose bins have not started
      if (det_valid) begin
        if (job_free) begin
          job_sidx     <= det_sidx;
          job_wstart   <= det_lead + PART_C_LEN;
          job_frac     <= det_frac;
          p1_job_valid <= 1'b1;
        end else begin
          dec_drop <= 1'b1;
        end
      end

      if (cap_pow_valid) cap_pow_sum <= cap_pow_sum + {10'd0, cap_pow_rr} + {10'd0, cap_pow_ii};

      case (dec_state)
        ST_IDLE: begin
          if (det_valid && job_free) dec_state <= ST_REQ;
        end

        ST_REQ: begin
          if (p1_job_ready) dec_state <= ST_WAIT;
        end

        ST_WAIT: begin
          if (det_valid) begin
            dec_state <= ST_REQ;
          end else if (cap_take) begin
            dec_state   <= fo_last ? ST_IDLE : ST_CAPT;
            cap_count   <= 11'd1;
            cap_pow_sum <= 42'd0;
          end
        end

        ST_CAPT: begin
          if (cap_take) begin
            cap_count <= cap_count + 11'd1;
            if (fo_last) begin
              mean_step <= 3'd0;
              if (cap_count == 11'd1023) begin
                dec_state <= ST_MEAN;
              end else begin
                dec_state <= ST_IDLE;
                dec_drop  <= 1'b1;
              end
            end
          end
        end

        ST_MEAN: begin
          // the power pipeline is three beats behind the last bin
          mean_step <= mean_step + 3'd1;
          if (mean_step == 3'd4) lim_value <= mean_lim[39:4];
          if (mean_step == 3'd5) begin
            lim_shift   <= lim_shift_next;
            map_carrier <= 10'd0;
            list_count  <= {ITEM_W{1'b0}};
            map_total   <= 10'd0;
            dec_state   <= ST_LIST;
          end
        end

        ST_LIST: begin
          if (list_we) list_count <= list_count + 9'd1;
          if (map_bit) map_total <= map_total + 10'd1;
          map_carrier <= map_carrier + 10'd1;
          if (map_carrier == MAP_LAST) begin
            pass_off  <= OFF_FIRST;
            acc_clear <= 1'b1;
            // a map without exactly 384 carriers is reported as a failed decode
            if (map_total + {9'd0, map_bit} == MAP_ITEMS) begin
              start_pass(PASS_INT, {ITEM_W{1'b0}}, ITEM_LAST, {ITEM_W{1'b0}});
            end else begin
              dec_state <= ST_QUAL;
            end
          end
        end

        ST_PASS: begin
          item_issue <= item_issue + 9'd1;
          if (item_issue == item_last) begin
            issue_run   <= 1'b0;
            metric_wait <= 1'b0;
            dec_state   <= ST_DRAIN;
          end
        end

        ST_DRAIN: begin
          if (!pipe_busy && !metric_wait && !metric_start) begin
            case (pass_kind)
              PASS_INT: begin
                acc_clear <= 1'b1;
                if (pass_off == OFF_FIRST || pow_acc > int_best) begin
                  int_best     <= pow_acc;
                  int_best_off <= pass_off;
                end
                if (pass_off == OFF_LAST) begin
                  pass_pat <= 4'd0;
                  pass_off <= (pow_acc > int_best) ? pass_off : int_best_off;
                  start_pass(PASS_S1A, 9'd0, 9'd63, 9'd0);
                end else begin
                  pass_off <= pass_off + 8'sd1;
                  start_pass(PASS_INT, {ITEM_W{1'b0}}, ITEM_LAST, {ITEM_W{1'b0}});
                end
              end

              // the second copy of S1 continues the same correlation
              PASS_S1A: start_pass(PASS_S1B, 9'd319, ITEM_LAST, 9'd320);

              default: begin
                metric_start <= 1'b1;
                metric_wait  <= 1'b1;
              end
            endcase
          end

          if (metric_valid) begin
            metric_wait <= 1'b0;
            acc_clear   <= 1'b1;
            if (pass_kind == PASS_S1B) begin
              if (pass_pat == 4'd0 || metric_value > s1_best) begin
                s1_best     <= metric_value;
                s1_second   <= (pass_pat == 4'd0) ? {METRIC_W{1'b0}} : s1_best;
                s1_best_idx <= pass_pat[2:0];
              end else if (metric_value > s1_second) begin
                s1_second <= metric_value;
              end
              if (pass_pat == 4'd7) begin
                pass_pat <= 4'd0;
                start_pass(PASS_S2, 9'd63, 9'd319, 9'd64);
              end else begin
                pass_pat <= pass_pat + 4'd1;
                start_pass(PASS_S1A, 9'd0, 9'd63, 9'd0);
              end
            end else begin
              if (pass_pat == 4'd0 || metric_value > s2_best) begin
                s2_best     <= metric_value;
                s2_second   <= (pass_pat == 4'd0) ? {METRIC_W{1'b0}} : s2_best;
                s2_best_idx <= pass_pat;
              end else if (metric_value > s2_second) begin
                s2_second <= metric_value;
              end
              if (pass_pat == 4'd15) begin
                dec_state <= ST_QUAL;
              end else begin
                pass_pat <= pass_pat + 4'd1;
                start_pass(PASS_S2, 9'd63, 9'd319, 9'd64);
              end
            end
          end
        end

        // quality products in two halves to keep each multiply short
        ST_QUAL: begin
          qual_part1 <= cfg_q * s1_best[METRIC_W-1:QUAL_SPLIT];
          qual_part2 <= cfg_q * s2_best[METRIC_W-1:QUAL_SPLIT];
          qual_rhs1  <= {{(QUAL_W - QUAL_SPLIT - 16) {1'b0}}, qual_low1};
          qual_rhs2  <= {{(QUAL_W - QUAL_SPLIT - 16) {1'b0}}, qual_low2};
          dec_state  <= ST_QUAL_SUM;
        end

        ST_QUAL_SUM: begin
          qual_rhs1 <= qual_rhs1 + {qual_part1, {QUAL_SPLIT{1'b0}}};
          qual_rhs2 <= qual_rhs2 + {qual_part2, {QUAL_SPLIT{1'b0}}};
          dec_state <= ST_REPORT;
        end

        ST_REPORT: begin
          dec_valid <= 1'b1;
          dec_ok    <= qual_pass && map_total == MAP_ITEMS;
          dec_s1    <= s1_best_idx;
          dec_s2    <= s2_best_idx;
          dec_int   <= pass_off;
          dec_frac  <= job_frac;
          dec_sidx  <= job_sidx;
          dec_state <= ST_IDLE;
        end

        default: dec_state <= ST_IDLE;
      endcase
    end
  end

endmodule
