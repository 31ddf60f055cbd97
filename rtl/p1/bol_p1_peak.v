// ============================================================================
// bol_p1_peak.v : P1 threshold, split-peak centre and coarse timing
// ============================================================================
module bol_p1_peak (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              peak_clear,
    input  wire       [15:0] cfg_thr,
    input  wire       [ 7:0] cfg_frac,
    input  wire              met_valid,
    input  wire       [28:0] met_mag,
    input  wire       [15:0] met_ang,
    input  wire       [15:0] met_em,
    input  wire       [31:0] met_sidx,
    input  wire              met_full,
    output reg               det_valid,
    output reg        [31:0] det_sidx,
    output reg        [31:0] det_lead,
    output reg signed [15:0] det_frac,
    output reg        [15:0] det_peak
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam HIST_AW = 10;
  localparam HIST_W = 16;
  localparam ANG_W = 8;
  localparam WORD_W = HIST_W + ANG_W;
  // wide region angle tolerance, 1/16 turn either side
  localparam [ANG_W-1:0] WIDE_TURN = 8'd16;
  localparam [ANG_W-1:0] WIDE_SPAN = 8'd32;
  // CORDIC gain times (2048 / 2590)^2 in Q1.15, the energy window of the
  // correlator scaled to the 2,048 samples of the metric
  localparam [16:0] DEN_GAIN = 17'd33740;
  // groups before the trigger and samples after it
  localparam [8:0] PRE_GROUPS = 9'd256;
  localparam AREA_W = 24;
  // area limit of the last PRE_GROUPS groups, 9/32 of the threshold a group
  localparam [6:0] AREA_GAIN = 7'd72;
  localparam [11:0] POST_SAMPLES = 12'd3072;
  // metric index of the region centre, counted from the start of part C
  localparam [31:0] CENTRE_OFFSET = 32'd2338;
  // metric index of the region start, counted from part C of the first path
  localparam [31:0] LEAD_OFFSET = 32'd1928;
  localparam [31:0] WINDOW_SPAN = 32'd4092;
  localparam PHASOR_W = 44;
  // phasor sum bits dropped ahead of the angle CORDIC
  localparam PHASOR_SHIFT = 17;
  // scan cycle that starts the angle, after the last phasor has been summed
  localparam [HIST_AW:0] SUM_START_ISSUE = 4;

  localparam [1:0] ST_SEARCH = 2'd0;
  localparam [1:0] ST_COLLECT = 2'd1;
  localparam [1:0] ST_SCAN = 2'd2;
  localparam [1:0] ST_REPORT = 2'd3;

  // --------------------------------------------------------------------------
  // Normalized metric, mu = 16 |P| / E^2 in U1.15
  // --------------------------------------------------------------------------
  // The CORDIC magnitude carries its gain and the 2^-10 output scaling of the
  // correlator, and Em is the energy of 2,590 samples, so
  // mu = 2^29 mag / (DEN_GAIN Em^2). A serial restoring divider forms it once
  // per sample and saturates at 65,535.
  reg  [31:0] em_sq;
  reg  [33:0] den_hi;
  reg  [33:0] den_lo;
  reg  [49:0] div_den_shift;
  reg  [57:0] div_rem;
  reg  [14:0] div_quot;
  reg  [ 4:0] div_step;
  reg         div_busy;
  reg         cur_valid;
  reg  [15:0] cur_metric;
  reg  [ 1:0] front_valid;
  reg  [28:0] front_mag;
  reg  [15:0] front_ang;
  reg  [31:0] front_sidx;
  reg         front_full;
  reg  [15:0] cur_ang;
  reg  [31:0] cur_sidx;
  reg         cur_full;
  wire [49:0] den_sum = {den_hi, 16'd0} + {16'd0, den_lo};
  // the low bits of the sum are below the Q1.15 gain resolution
  /* verilator lint_off UNUSEDSIGNAL */
  wire [49:0] den_full = den_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [33:0] den_next = den_full[48:15];
  wire [57:0] num_next = {front_mag, 29'd0};
  wire        div_sat = num_next >= {8'd0, den_next, 16'd0};
  wire [57:0] div_trial = div_rem - {8'd0, div_den_shift};
  wire        div_take = div_rem >= {8'd0, div_den_shift};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_sq         <= 32'd0;
      den_hi        <= 34'd0;
      den_lo        <= 34'd0;
      div_den_shift <= 50'd0;
      div_rem       <= 58'd0;
      div_quot      <= 15'd0;
      div_step      <= 5'd0;
      div_busy      <= 1'b0;
      cur_valid     <= 1'b0;
      cur_metric    <= 16'd0;
      front_valid   <= 2'd0;
      front_mag     <= 29'd0;
      front_ang     <= 16'd0;
      front_sidx    <= 32'd0;
      front_full    <= 1'b0;
      cur_ang       <= 16'd0;
      cur_sidx      <= 32'd0;
      cur_full      <= 1'b0;
    end else begin
      front_valid <= {front_valid[0], met_valid} & {2{!peak_clear}};
      cur_valid   <= 1'b0;
      if (met_valid) begin
        em_sq      <= met_em * met_em;
        front_mag  <= met_mag;
        front_ang  <= met_ang;
        front_sidx <= met_sidx;
        front_full <= met_full;
      end
      if (front_valid[0]) begin
        den_hi <= em_sq[31:16] * DEN_GAIN;
        den_lo <= em_sq[15:0] * DEN_GAIN;
      end
      if (front_valid[1]) begin
        cur_ang  <= front_ang;
        cur_sidx <= front_sidx;
        cur_full <= front_full;
        if (den_next == 34'd0 || div_sat) begin
          // no energy gives no metric, an overrange quotient saturates
          div_busy   <= 1'b0;
          cur_valid  <= 1'b1;
          cur_metric <= (den_next == 34'd0) ? 16'd0 : 16'hFFFF;
        end else begin
          div_busy      <= 1'b1;
          div_step      <= 5'd0;
          div_den_shift <= {den_next, 16'd0} >> 1;
          div_rem       <= num_next;
          div_quot      <= 15'd0;
        end
      end else if (div_busy) begin
        div_step      <= div_step + 5'd1;
        div_den_shift <= div_den_shift >> 1;
        div_quot      <= {div_quot[13:0], div_take};
        if (div_take) div_rem <= div_trial;
        if (div_step == 5'd15) begin
          div_busy   <= 1'b0;
          cur_valid  <= 1'b1;
          cur_metric <= {div_quot[14:0], div_take};
        end
      end
    end
  end

  wire met_above = cur_metric >= cfg_thr;
  wire [15:0] half_thr = {1'b0, cfg_thr[15:1]};
  wire met_part = cur_metric >= half_thr;
  wire [15:0] cur_hist = cur_metric;

  // --------------------------------------------------------------------------
  // Detection state
  // --------------------------------------------------------------------------
  reg [1:0] det_state;
  reg [1:0] grp_phase;
  reg [HIST_W-1:0] grp_max;
  reg [ANG_W-1:0] grp_ang;
  reg [31:0] grp_first_sidx;
  reg [31:0] last_group_sidx;
  reg [HIST_AW-1:0] hist_widx;
  reg [8:0] pre_count;
  reg [11:0] post_count;
  reg [15:0] peak_metric;
  reg [ANG_W-1:0] peak_ang;
  reg sum_held;
  reg [HIST_W-1:0] scan_limit;
  reg [HIST_AW:0] scan_issue;
  reg scan_data_valid;
  reg [HIST_AW-1:0] scan_data_idx;
  reg region_found;
  reg [HIST_AW-1:0] region_first;
  reg [HIST_AW-1:0] region_last;
  wire hist_write_en = cur_valid && (det_state == ST_SEARCH || det_state == ST_COLLECT);
  wire grp_take = grp_phase == 2'd0 || cur_hist > grp_max;
  wire [HIST_W-1:0] grp_value = grp_take ? cur_hist : grp_max;

  // angle at the group maximum, rounded to ANG_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] cur_ang_w = cur_ang;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ANG_W-1:0] cur_ang_round = cur_ang_w[15:8] + {7'd0, cur_ang_w[7]};
  wire [ANG_W-1:0] grp_ang_value = grp_take ? cur_ang_round : grp_ang;
  wire [WORD_W-1:0] hist_wdata = {grp_ang_value, grp_value};
  wire hist_we = hist_write_en && grp_phase == 2'd3;
  wire scan_run = det_state == ST_SCAN && !scan_issue[HIST_AW];
  // the group leaving the area sum is read at the third sample of a group
  wire area_rd = hist_write_en && grp_phase == 2'd2;
  wire [HIST_AW-1:0] area_addr = hist_widx - PRE_GROUPS;
  wire [HIST_AW-1:0] hist_addr = scan_run ? hist_widx + scan_issue[HIST_AW-1:0]
                                          : (area_rd ? area_addr : hist_widx);
  wire [WORD_W-1:0] hist_rword;
  wire [HIST_W-1:0] hist_rdata = hist_rword[HIST_W-1:0];
  wire [ANG_W-1:0] hist_rang = hist_rword[WORD_W-1:HIST_W];
  wire [HIST_W-1:0] peak_hist = peak_metric;
  // the low product bits are the dropped U0.8 fraction
  /* verilator lint_off UNUSEDSIGNAL */
  wire [23:0] limit_prod = peak_hist * cfg_frac;
  /* verilator lint_on UNUSEDSIGNAL */

  bol_ram_sp #(
      .DEPTH(1 << HIST_AW),
      .WIDTH(WORD_W)
  ) u_hist (
      .clk  (clk),
      .ce   (hist_we || scan_run || area_rd),
      .we   (hist_we),
      .addr (hist_addr),
      .wdata(hist_wdata),
      .rdata(hist_rword)
  );

  // --------------------------------------------------------------------------
  // Metric area over both parts of a split peak
  // --------------------------------------------------------------------------
  // An echo can split the peak into two parts that each stay below the
  // threshold. The sum of the last PRE_GROUPS group maxima also triggers a
  // detection when it reaches AREA_GAIN times the threshold.
  // A noise window can reach the area limit with no group near the
  // threshold, so the area condition also needs one group in the window at or
  // above 3/4 of the threshold. The groups at that level are counted.
  reg               area_leave_valid;
  reg  [HIST_W-1:0] area_leave;
  reg  [AREA_W-1:0] area_sum;
  reg  [       8:0] area_high;
  wire [      22:0] area_limit = cfg_thr * AREA_GAIN;
  wire [HIST_W-1:0] guard_level = {1'b0, cfg_thr[15:1]} + {2'd0, cfg_thr[15:2]};
  wire              area_full = pre_count == PRE_GROUPS;
  wire [AREA_W-1:0] area_out = area_full ? {8'd0, area_leave} : {AREA_W{1'b0}};
  wire              high_in = grp_value >= guard_level;
  wire              high_out = area_full && area_leave >= guard_level;
  wire              area_above = area_sum >= {1'b0, area_limit} && area_high != 9'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      area_leave_valid <= 1'b0;
      area_leave       <= {HIST_W{1'b0}};
      area_sum         <= {AREA_W{1'b0}};
      area_high        <= 9'd0;
    end else if (peak_clear) begin
      area_leave_valid <= 1'b0;
      area_sum         <= {AREA_W{1'b0}};
      area_high        <= 9'd0;
    end else begin
      area_leave_valid <= area_rd;
      if (area_leave_valid) area_leave <= hist_rdata;
      if (det_state == ST_REPORT) begin
        area_sum  <= {AREA_W{1'b0}};
        area_high <= 9'd0;
      end else if (hist_we) begin
        area_sum  <= area_sum + {8'd0, grp_value} - area_out;
        area_high <= area_high + {8'd0, high_in} - {8'd0, high_out};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Phasor sum over both parts of a split peak
  // --------------------------------------------------------------------------
  // Every collected sample at or above half the threshold adds its metric
  // times the unit phasor of its angle. The angle of the sum is the fractional
  // offset, so both parts of a peak split by an echo contribute.
  wire trigger = cur_valid && (met_above || area_above) && cur_full && pre_count == PRE_GROUPS;
  wire               phasor_take = cur_valid && met_part
                                   && ((det_state == ST_SEARCH && trigger) || det_state == ST_COLLECT);
  // the phasor table takes the angle rounded to 10 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] phasor_ang = cur_ang;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [9:0] phasor_phase = phasor_ang[15:6] + {9'd0, phasor_ang[5]};
  wire signed [15:0] phasor_cos;
  wire signed [15:0] phasor_sin;
  reg unit_valid;
  reg signed [16:0] unit_weight;
  reg signed [15:0] unit_cos;
  reg signed [15:0] unit_sin;
  reg phasor_valid;
  reg signed [32:0] phasor_re;
  reg signed [32:0] phasor_im;
  reg signed [PHASOR_W-1:0] sum_re;
  reg signed [PHASOR_W-1:0] sum_im;
  reg [15:0] sum_ang;
  wire sum_start = det_state == ST_SCAN && scan_issue == SUM_START_ISSUE;
  wire signed [26:0] sum_re_top = sum_re[PHASOR_W-1:PHASOR_SHIFT];
  wire signed [26:0] sum_im_top = sum_im[PHASOR_W-1:PHASOR_SHIFT];
  wire sum_done;
  wire [15:0] sum_vec_ang;
  // the magnitude of the sum is not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [28:0] sum_mag;
  /* verilator lint_on UNUSEDSIGNAL */

  bol_p1_sincos u_phasor (
      .phase  (phasor_phase),
      .cos_out(phasor_cos),
      .sin_out(phasor_sin)
  );

  bol_p1_cordic u_sum_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .vec_start(sum_start),
      .vec_re   (sum_re_top),
      .vec_im   (sum_im_top),
      .vec_done (sum_done),
      .vec_mag  (sum_mag),
      .vec_ang  (sum_vec_ang)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_valid   <= 1'b0;
      unit_weight  <= 17'sd0;
      unit_cos     <= 16'sd0;
      unit_sin     <= 16'sd0;
      phasor_valid <= 1'b0;
      phasor_re    <= 33'sd0;
      phasor_im    <= 33'sd0;
      sum_re       <= {PHASOR_W{1'b0}};
      sum_im       <= {PHASOR_W{1'b0}};
      sum_ang      <= 16'd0;
    end else begin
      // table read and weight, then the products
      unit_valid   <= phasor_take && !peak_clear;
      phasor_valid <= unit_valid && !peak_clear;
      if (phasor_take) begin
        unit_weight <= {1'b0, cur_metric};
        unit_cos    <= phasor_cos;
        unit_sin    <= phasor_sin;
      end
      if (unit_valid) begin
        phasor_re <= unit_weight * unit_cos;
        phasor_im <= unit_weight * unit_sin;
      end
      if (phasor_valid) begin
        sum_re <= sum_re + {{(PHASOR_W - 33) {phasor_re[32]}}, phasor_re};
        sum_im <= sum_im + {{(PHASOR_W - 33) {phasor_im[32]}}, phasor_im};
      end else if (det_state == ST_SEARCH || peak_clear) begin
        sum_re <= {PHASOR_W{1'b0}};
        sum_im <= {PHASOR_W{1'b0}};
      end
      if (sum_done) sum_ang <= sum_vec_ang;
    end
  end

  // region centre, in metric index, and the start of part C
  wire        [      31:0] window_base = last_group_sidx - WINDOW_SPAN;
  wire        [ HIST_AW:0] region_sum = {1'b0, region_first} + {1'b0, region_last};
  wire        [      31:0] centre_sidx = window_base + {20'd0, region_sum, 1'b0} + 32'd1;

  // Part A is decoded from the region start, the first path of a split peak.
  // A window at the centre of an echo region cuts both paths and nulls the
  // carriers deeper, while the frame timing stays on the centre.
  wire        [      31:0] lead_sidx = window_base + {20'd0, region_first, 2'b00};

  // angle in 2 pi = 2^16 to Q1.15 P1 spacings, half an LSB dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [      15:0] sum_ang_w = sum_ang;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [      15:0] frac_q15 = {sum_ang_w[15], sum_ang_w[15:1]};

  // --------------------------------------------------------------------------
  // Wide region
  // --------------------------------------------------------------------------
  // The weaker part of a peak split by an echo can stay below the region
  // limit. A group at 7/8 of the limit also counts when the angle at its
  // maximum lies within WIDE_TURN of the angle at the peak. Both parts of a
  // split peak carry that angle, and the shoulder that a CW raises ahead of
  // the peak does not.
  wire        [ ANG_W-1:0] wide_turn = hist_rang - peak_ang + WIDE_TURN;
  wire        [HIST_W-1:0] wide_limit = scan_limit - {3'd0, scan_limit[HIST_W-1:3]};
  wire                     core_hit = hist_rdata >= scan_limit;
  wire                     wide_hit = hist_rdata >= wide_limit && wide_turn <= WIDE_SPAN;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_state       <= ST_SEARCH;
      grp_phase       <= 2'd0;
      grp_max         <= {HIST_W{1'b0}};
      grp_ang         <= {ANG_W{1'b0}};
      grp_first_sidx  <= 32'd0;
      last_group_sidx <= 32'd0;
      hist_widx       <= {HIST_AW{1'b0}};
      pre_count       <= 9'd0;
      post_count      <= 12'd0;
      peak_metric     <= 16'd0;
      peak_ang        <= {ANG_W{1'b0}};
      sum_held        <= 1'b0;
      scan_limit      <= {HIST_W{1'b0}};
      scan_issue      <= {(HIST_AW + 1) {1'b0}};
      scan_data_valid <= 1'b0;
      scan_data_idx   <= {HIST_AW{1'b0}};
      region_found    <= 1'b0;
      region_first    <= {HIST_AW{1'b0}};
      region_last     <= {HIST_AW{1'b0}};
      det_valid       <= 1'b0;
      det_sidx        <= 32'd0;
      det_lead        <= 32'd0;
      det_frac        <= 16'sd0;
      det_peak        <= 16'd0;
    end else if (peak_clear) begin
      det_state       <= ST_SEARCH;
      grp_phase       <= 2'd0;
      pre_count       <= 9'd0;
      scan_data_valid <= 1'b0;
      det_valid       <= 1'b0;
    end else begin
      det_valid <= 1'b0;

      // history of group maxima, four metric samples a group
      if (hist_write_en) begin
        grp_phase <= grp_phase + 2'd1;
        grp_max   <= grp_value;
        grp_ang   <= grp_ang_value;
        if (grp_phase == 2'd0) grp_first_sidx <= cur_sidx;
        if (grp_phase == 2'd3) begin
          hist_widx       <= hist_widx + {{(HIST_AW - 1) {1'b0}}, 1'b1};
          last_group_sidx <= grp_first_sidx;
          if (pre_count != PRE_GROUPS) pre_count <= pre_count + 9'd1;
        end
      end

      case (det_state)
        ST_SEARCH: begin
          if (trigger) begin
            det_state   <= ST_COLLECT;
            post_count  <= 12'd1;
            peak_metric <= cur_metric;
            peak_ang    <= cur_ang_round;
            sum_held    <= met_part;
          end
        end

        ST_COLLECT: begin
          if (cur_valid) begin
            if (post_count != POST_SAMPLES) post_count <= post_count + 12'd1;
            if (met_part) sum_held <= 1'b1;
            if (cur_metric > peak_metric) begin
              peak_metric <= cur_metric;
              peak_ang    <= cur_ang_round;
            end
            if (post_count == POST_SAMPLES && grp_phase == 2'd3) begin
              det_state    <= ST_SCAN;
              scan_issue   <= {(HIST_AW + 1) {1'b0}};
              region_found <= 1'b0;
            end
          end
        end

        ST_SCAN: begin
          if (scan_issue == {(HIST_AW + 1) {1'b0}}) scan_limit <= limit_prod[23:8];
          if (scan_run) scan_issue <= scan_issue + {{HIST_AW{1'b0}}, 1'b1};
          scan_data_valid <= scan_run;
          scan_data_idx   <= scan_issue[HIST_AW-1:0];
          if (scan_data_valid && (core_hit || wide_hit)) begin
            if (!region_found) region_first <= scan_data_idx;
            region_found <= 1'b1;
            region_last  <= scan_data_idx;
          end
          if (!scan_run && !scan_data_valid) det_state <= ST_REPORT;
        end

        default: begin
          det_state <= ST_SEARCH;
          pre_count <= 9'd0;
          grp_phase <= 2'd0;

          // An area trigger after the peak has passed collects no sample at
          // half the threshold, so the phasor sum is empty and its angle is
          // meaningless. Such a detection is dropped and the search restarts.
          if (sum_held) begin
            det_valid <= 1'b1;
            det_sidx  <= centre_sidx - CENTRE_OFFSET;
            det_lead  <= lead_sidx - LEAD_OFFSET;
            det_frac  <= frac_q15;
            det_peak  <= peak_hist;
          end
        end
      endcase
    end
  end

endmodule
