// ============================================================================
// bol_chest_centre.v : pilot-aided centre-carrier line removal
// ============================================================================
`include "bol_ports.vh"

module bol_chest_centre #(
    parameter DD_AW = 15
) (
    input wire clk,
    input wire rst_n,
    input wire ctl_restart,
    input wire [1:0] ctl_gen,

    input wire        cc_en,
    input wire [ 3:0] cc_shift,
    input wire [12:0] cc_advance,
    // only K_total of each bank is used on the unload side
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BOL_BANKS_W-1:0] cfg_banks,
    /* verilator lint_on UNUSEDSIGNAL */

    input  wire                    fo_valid,
    input  wire signed [     15:0] fo_k,
    input  wire signed [     15:0] fo_re,
    input  wire signed [     15:0] fo_im,
    input  wire signed [      5:0] fo_exp,
    input  wire                    fo_first,
    input  wire                    fo_last,
    input  wire        [`BOL_TAG_W-1:0] fo_tag,
    input  wire                    fo_drop_valid,
    input  wire        [`BOL_TAG_W-1:0] fo_drop_tag,
    output reg                     fix_valid,
    output reg  signed [     15:0] fix_k,
    output reg  signed [     15:0] fix_re,
    output reg  signed [     15:0] fix_im,
    output reg  signed [      5:0] fix_exp,
    output reg                     fix_first,
    output reg                     fix_last,
    output reg         [`BOL_TAG_W-1:0] fix_tag,
    output reg                     fix_drop_valid,
    output reg         [`BOL_TAG_W-1:0] fix_drop_tag,
    output reg                     fix_restart,
    output reg         [      1:0] fix_gen,
    input  wire                    ul_dd_we,
    input  wire        [DD_AW-1:0] ul_dd_addr,
    input  wire        [      1:0] ul_slot,

    input wire                    eq_start,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        [`BOL_CFG_W-1:0] eq_cfg,
    input wire        [`BOL_TAG_W-1:0] eq_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        [      1:0] eq_slot,
    input wire                    col_push,
    input wire signed [     15:0] col_push_re,
    input wire signed [     15:0] col_push_im,

    input wire                    ce_valid,
    input wire                    ce_ready,
    input wire signed [     15:0] ce_cell_re,
    input wire signed [     15:0] ce_cell_im,
    input wire signed [      5:0] ce_exp_cell,
    input wire        [      2:0] ce_cls,
    input wire signed [     15:0] ce_ref,
    input wire signed [     15:0] ce_k
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  // ==========================================================================
  // Widths and weights
  // ==========================================================================
  localparam FRAC = 8;
  localparam ACC_W = 36;
  localparam MEAS_W = 19;
  localparam DEPTH = 25;
  localparam TAPS = 12;
  localparam SH_MIN = -7;
  localparam SH_MAX = 8;
  localparam K_W15 = CFG_KTOT_W;

  // Twelve-point Lagrange weights at the centre from the columns one to six
  // steps away on either side, Q1.14. They sum to exactly 1.
  localparam signed [15:0] W_STEP1 = 16'sd14043;
  localparam signed [15:0] W_STEP2 = -16'sd8777;
  localparam signed [15:0] W_STEP3 = 16'sd3901;
  localparam signed [15:0] W_STEP4 = -16'sd1170;
  localparam signed [15:0] W_STEP5 = 16'sd213;
  localparam signed [15:0] W_STEP6 = -16'sd18;

  // ==========================================================================
  // Average state
  // ==========================================================================
  wire signed [ACC_W-1:0] avg_re_q;
  wire signed [ACC_W-1:0] avg_im_q;
  wire signed [EXP_W-1:0] avg_exp_q;
  wire                    avg_have_q;

  // ==========================================================================
  // Unload side: centre carrier and exponent of the job
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [CFG_W-1:0] ul_cfg = fo_tag[JT_BANK_LSB] ? cfg_banks[CFG_W+:CFG_W] : cfg_banks[0+:CFG_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire       [K_W15-1:0] ul_ktot = ul_cfg[CFG_KTOT_LSB+:CFG_KTOT_W];
  reg        [K_W15-1:0] ul_centre_q;
  reg signed [EXP_W-1:0] ul_exp_q;
  reg                    ul_on_q;

  // The job's fields are taken from its first beat. The centre carrier is at
  // least three beats later, when the correction below has settled.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ul_centre_q <= {K_W15{1'b0}};
      ul_exp_q    <= {EXP_W{1'b0}};
      ul_on_q     <= 1'b0;
    end else if (fo_valid && fo_first) begin
      ul_centre_q <= (ul_ktot - 1'b1) >> 1;
      ul_exp_q    <= fo_exp;
      ul_on_q     <= cc_en;
    end
  end

  // Correction at the job's exponent, the shift registered ahead of it
  wire signed [EXP_W:0] ul_shift = ul_exp_q - avg_exp_q;
  wire ul_shift_ok = (ul_shift >= SH_MIN) && (ul_shift <= SH_MAX);
  reg [4:0] ul_rshift_q;
  reg ul_shift_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ul_rshift_q   <= 5'd0;
      ul_shift_ok_q <= 1'b0;
    end else begin
      ul_rshift_q   <= ul_shift[4:0] + FRAC[4:0] - 5'd1;
      ul_shift_ok_q <= ul_shift_ok;
    end
  end

  reg signed [15:0] corr_re_q;
  reg signed [15:0] corr_im_q;
  reg corr_ok_q;

  function signed [15:0] round_shift;
    input signed [ACC_W-1:0] value;
    input [4:0] rshift_less_one;
    reg signed [ACC_W-1:0] half;
    reg signed [ACC_W-1:0] whole;
    begin
      half  = value >>> rshift_less_one;
      whole = (half + 36'sd1) >>> 1;
      if (whole > 32767) round_shift = 16'sd32767;
      else if (whole < -32768) round_shift = -16'sd32768;
      else round_shift = whole[15:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_re_q <= 16'sd0;
      corr_im_q <= 16'sd0;
      corr_ok_q <= 1'b0;
    end else begin
      corr_re_q <= round_shift(avg_re_q, ul_rshift_q);
      corr_im_q <= round_shift(avg_im_q, ul_rshift_q);
      corr_ok_q <= ul_on_q && cc_en && avg_have_q && ul_shift_ok_q && !ctl_restart;
    end
  end

  // ==========================================================================
  // Beat stage ahead of the unload pass
  // ==========================================================================
  function signed [15:0] sat_sub;
    input signed [15:0] value;
    input signed [15:0] minus;
    reg signed [16:0] diff;
    begin
      diff = value - minus;
      if (diff > 32767) sat_sub = 16'sd32767;
      else if (diff < -32768) sat_sub = -16'sd32768;
      else sat_sub = diff[15:0];
    end
  endfunction

  wire ul_at_centre = fo_valid && !fo_first && (fo_k == $signed({1'b0, ul_centre_q}));
  wire ul_fix = ul_at_centre && corr_ok_q;

  // The beat is held one cycle, and the centre cell is corrected on its way
  // into that register, so the unload pass sees only registered inputs. The
  // restart and the generation are held with it, so the unload pass and the
  // slot control see them in the same cycles against the beats as at the port.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_valid      <= 1'b0;
      fix_k          <= 16'sd0;
      fix_re         <= 16'sd0;
      fix_im         <= 16'sd0;
      fix_exp        <= 6'sd0;
      fix_first      <= 1'b0;
      fix_last       <= 1'b0;
      fix_tag        <= {`BOL_TAG_W{1'b0}};
      fix_drop_valid <= 1'b0;
      fix_drop_tag   <= {`BOL_TAG_W{1'b0}};
      fix_restart    <= 1'b0;
      fix_gen        <= 2'd0;
    end else begin
      fix_valid      <= fo_valid;
      fix_k          <= fo_k;
      fix_re         <= ul_fix ? sat_sub(fo_re, corr_re_q) : fo_re;
      fix_im         <= ul_fix ? sat_sub(fo_im, corr_im_q) : fo_im;
      fix_exp        <= fo_exp;
      fix_first      <= fo_first;
      fix_last       <= fo_last;
      fix_tag        <= fo_tag;
      fix_drop_valid <= fo_drop_valid;
      fix_drop_tag   <= fo_drop_tag;
      fix_restart    <= ctl_restart;
      fix_gen        <= ctl_gen;
    end
  end

  // Subtracted value, kept with the slot
  reg signed [15:0] sub_re_q;
  reg signed [15:0] sub_im_q;
  reg signed [15:0] slot_re_q[0:3];
  reg signed [15:0] slot_im_q[0:3];
  wire slot_write = ul_dd_we && (ul_dd_addr == ul_centre_q[DD_AW-1:0]);
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_re_q <= 16'sd0;
      sub_im_q <= 16'sd0;
      for (slot = 0; slot < 4; slot = slot + 1) begin
        slot_re_q[slot] <= 16'sd0;
        slot_im_q[slot] <= 16'sd0;
      end
    end else begin
      if (ul_at_centre) begin
        sub_re_q <= ul_fix ? corr_re_q : 16'sd0;
        sub_im_q <= ul_fix ? corr_im_q : 16'sd0;
      end
      if (slot_write) begin
        slot_re_q[ul_slot] <= sub_re_q;
        slot_im_q[ul_slot] <= sub_im_q;
      end
    end
  end

  // ==========================================================================
  // Pass side: symbol fields
  // ==========================================================================
  wire [STYPE_W-1:0] eq_stype = eq_tag[JT_STYPE_LSB+:STYPE_W];
  wire eq_is_p2 = (eq_stype == STYPE_P2);
  wire [CFG_DX_W-1:0] eq_dx = eq_cfg[CFG_DX_LSB+:CFG_DX_W];
  wire [CFG_DX_W-1:0] eq_spacing = eq_is_p2
      ? {{(CFG_DX_W - CFG_P2DX_W) {1'b0}}, eq_cfg[CFG_P2DX_LSB+:CFG_P2DX_W]} : eq_dx;
  wire [K_W15-1:0] eq_ktot = eq_cfg[CFG_KTOT_LSB+:CFG_KTOT_W];
  wire [CFG_LOG2_W-1:0] eq_log2n = eq_cfg[CFG_LOG2_LSB+:CFG_LOG2_W];
  wire eq_miso = eq_cfg[CFG_MISO_LSB];
  wire [4:0] eq_turn_shift = 5'd16 - {1'b0, eq_log2n};

  // ==========================================================================
  // Frame in which windows started
  // ==========================================================================
  // The P2 symbols of that frame come from the ring before the CP check and
  // the fractional step, and carry their errors into the measurement. The
  // first job of a generation carries the discontinuity flag, and its frame
  // is remembered so that the next frame can drop what was measured in it.
  wire [FRM_W-1:0] eq_frame = eq_tag[JT_FRM_LSB+:FRM_W];
  wire eq_acq = eq_cfg[CFG_LDATA_LSB+:CFG_LDATA_W] == {CFG_LDATA_W{1'b0}};
  wire eq_own_gen = eq_tag[JT_GEN_LSB+:GEN_W] == ctl_gen;
  wire eq_disc = eq_tag[JT_DISC_LSB];
  reg [FRM_W-1:0] start_frame_q;
  reg start_frame_on_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_frame_q    <= {FRM_W{1'b0}};
      start_frame_on_q <= 1'b0;
    end else if (ctl_restart) begin
      start_frame_on_q <= 1'b0;
    end else if (eq_start && eq_acq && eq_own_gen && eq_disc) begin
      start_frame_q    <= eq_frame;
      start_frame_on_q <= 1'b1;
    end
  end

  wire eq_start_frame = eq_acq && (eq_disc || (start_frame_on_q && (eq_frame == start_frame_q)));

  reg [K_W15-1:0] pass_centre_q;
  reg [K_W15-1:0] pass_target_q;
  reg [K_W15-1:0] pass_spacing_q;
  reg [15:0] pass_unit_q;
  reg pass_miso_q;
  reg pass_measure_q;
  reg [FRM_W-1:0] pass_frame_q;
  reg pass_acq_q;
  reg pass_start_q;

  // Last column needed, six own-class columns above the centre
  wire [K_W15-1:0] spacing_wide = {{(K_W15 - CFG_DX_W) {1'b0}}, eq_spacing};
  wire [K_W15-1:0] reach_three = spacing_wide + (spacing_wide << 1);
  wire [K_W15-1:0] reach = eq_miso ? (reach_three << 2) : (reach_three << 1);
  wire [15:0] turn_step = {3'd0, cc_advance} << eq_turn_shift;
  wire [15:0] column_step = turn_step * {10'd0, eq_spacing};

  // The fields settle one cycle after eq_start. The first column is pushed
  // more than 17 cycles after it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_centre_q  <= {K_W15{1'b0}};
      pass_target_q  <= {K_W15{1'b0}};
      pass_spacing_q <= {K_W15{1'b0}};
      pass_unit_q    <= 16'd0;
      pass_miso_q    <= 1'b0;
      pass_measure_q <= 1'b0;
      pass_frame_q   <= {FRM_W{1'b0}};
      pass_acq_q     <= 1'b0;
      pass_start_q   <= 1'b0;
    end else begin
      pass_centre_q  <= (eq_ktot - 1'b1) >> 1;
      pass_target_q  <= ((eq_ktot - 1'b1) >> 1) + reach;
      pass_spacing_q <= spacing_wide;
      pass_unit_q    <= eq_miso ? (column_step << 1) : column_step;
      pass_miso_q    <= eq_miso;
      pass_measure_q <= (eq_is_p2 || (eq_stype == STYPE_FC) || (eq_stype == STYPE_TDATA))
          && eq_own_gen;
      pass_frame_q   <= eq_frame;
      pass_acq_q     <= eq_acq;
      pass_start_q   <= eq_start_frame;
    end
  end

  // ==========================================================================
  // Column window around the centre
  // ==========================================================================
  reg  [   K_W15-1:0] col_pos_q;
  reg                 cols_ready_q;
  reg  signed [ 15:0] win_re_q     [0:DEPTH-1];
  reg  signed [ 15:0] win_im_q     [0:DEPTH-1];
  wire                col_take = col_push && !cols_ready_q;
  integer             tap;

  always @(posedge clk) begin
    if (col_take) begin
      win_re_q[0] <= col_push_re;
      win_im_q[0] <= col_push_im;
      for (tap = 1; tap < DEPTH; tap = tap + 1) begin
        win_re_q[tap] <= win_re_q[tap-1];
        win_im_q[tap] <= win_im_q[tap-1];
      end
    end
  end

  // ==========================================================================
  // Centre cell of the pass
  // ==========================================================================
  wire ce_pilot = (ce_cls == CLS_SP) || (ce_cls == CLS_CP) || (ce_cls == CLS_P2P);
  wire ce_at_centre = ce_valid && ce_ready && (ce_k == $signed({1'b0, pass_centre_q}));
  reg cell_ready_q;
  reg cell_pilot_q;
  reg signed [15:0] cell_re_q;
  reg signed [15:0] cell_im_q;
  reg signed [15:0] cell_ref_q;
  reg signed [EXP_W-1:0] cell_exp_q;
  reg signed [15:0] cell_sub_re_q;
  reg signed [15:0] cell_sub_im_q;
  reg busy_q;
  reg live_q;
  wire update_done;
  // T2 data symbols are not measured, because their columns can take the
  // estimate of a P2 that was unloaded before the average was valid.
  wire go = cols_ready_q && cell_ready_q && cell_pilot_q && pass_measure_q && !busy_q && cc_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_pos_q     <= {K_W15{1'b0}};
      cols_ready_q  <= 1'b0;
      cell_ready_q  <= 1'b0;
      cell_pilot_q  <= 1'b0;
      cell_re_q     <= 16'sd0;
      cell_im_q     <= 16'sd0;
      cell_ref_q    <= 16'sd0;
      cell_exp_q    <= {EXP_W{1'b0}};
      cell_sub_re_q <= 16'sd0;
      cell_sub_im_q <= 16'sd0;
    end else if (eq_start || go) begin
      col_pos_q    <= {K_W15{1'b0}};
      cols_ready_q <= 1'b0;
      cell_ready_q <= 1'b0;
      cell_pilot_q <= 1'b0;
    end else begin
      if (col_take) begin
        col_pos_q    <= col_pos_q + pass_spacing_q;
        cols_ready_q <= (col_pos_q == pass_target_q);
      end
      if (ce_at_centre) begin
        cell_ready_q  <= 1'b1;
        cell_pilot_q  <= ce_pilot && (ce_ref != 16'sd0);
        cell_re_q     <= ce_cell_re;
        cell_im_q     <= ce_cell_im;
        cell_ref_q    <= ce_ref;
        cell_exp_q    <= ce_exp_cell;
        cell_sub_re_q <= slot_re_q[eq_slot];
        cell_sub_im_q <= slot_im_q[eq_slot];
      end
    end
  end

  // ==========================================================================
  // Turn and weight the twelve columns
  // ==========================================================================
  // Issue order: +1, -1, +2, -2 and so on to -6 own-class steps.
  reg [3:0] issue_q;
  reg issue_on_q;
  reg signed [15:0] calc_re_q[0:TAPS-1];
  reg signed [15:0] calc_im_q[0:TAPS-1];
  reg signed [15:0] calc_y_re_q;
  reg signed [15:0] calc_y_im_q;
  reg signed [15:0] calc_ref_q;
  reg signed [EXP_W-1:0] calc_exp_q;
  reg signed [15:0] calc_sub_re_q;
  reg signed [15:0] calc_sub_im_q;
  reg calc_fresh_q;
  reg calc_flush_q;
  reg [FRM_W-1:0] last_frame_q;
  reg last_acq_q;
  reg last_start_q;
  integer index;

  // Window entry of an issued column. The newest column sits six own-class
  // steps above the centre.
  function [4:0] window_entry;
    input [3:0] order;
    input miso;
    reg [4:0] steps;
    reg [4:0] centre;
    begin
      steps  = miso ? {1'b0, order[3:1] + 3'd1, 1'b0} : {1'b0, order[3:1] + 4'd1};
      centre = miso ? 5'd12 : 5'd6;
      window_entry = order[0] ? centre + steps : centre - steps;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      live_q        <= 1'b0;
      calc_y_re_q   <= 16'sd0;
      calc_y_im_q   <= 16'sd0;
      calc_ref_q    <= 16'sd0;
      calc_exp_q    <= {EXP_W{1'b0}};
      calc_sub_re_q <= 16'sd0;
      calc_sub_im_q <= 16'sd0;
      for (index = 0; index < TAPS; index = index + 1) begin
        calc_re_q[index] <= 16'sd0;
        calc_im_q[index] <= 16'sd0;
      end
    end else begin
      if (ctl_restart || !cc_en) begin
        live_q <= 1'b0;
      end else if (go) begin
        live_q <= 1'b1;
      end
      if (go) begin
        busy_q        <= 1'b1;
        calc_y_re_q   <= cell_re_q;
        calc_y_im_q   <= cell_im_q;
        calc_ref_q    <= cell_ref_q;
        calc_exp_q    <= cell_exp_q;
        calc_sub_re_q <= cell_sub_re_q;
        calc_sub_im_q <= cell_sub_im_q;
        for (index = 0; index < TAPS; index = index + 1) begin
          calc_re_q[index] <= pass_miso_q ? win_re_q[window_entry(index[3:0], 1'b1)]
                                          : win_re_q[window_entry(index[3:0], 1'b0)];
          calc_im_q[index] <= pass_miso_q ? win_im_q[window_entry(index[3:0], 1'b1)]
                                          : win_im_q[window_entry(index[3:0], 1'b0)];
        end
      end else if (update_done) begin
        busy_q <= 1'b0;
      end
    end
  end

  // The DC loop of the front end is still gearing in acquisition, and the
  // line it leaves moves from frame to frame. The first measurement of every
  // frame after an acquisition frame is therefore taken with a gain of one
  // half, and the gear starts again from there. After the frame in which
  // windows started it loads the average instead.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_fresh_q <= 1'b0;
      calc_flush_q <= 1'b0;
      last_frame_q <= {FRM_W{1'b0}};
      last_acq_q   <= 1'b0;
      last_start_q <= 1'b0;
    end else if (ctl_restart) begin
      last_acq_q   <= 1'b0;
      last_start_q <= 1'b0;
    end else if (go) begin
      calc_fresh_q <= last_acq_q && (pass_frame_q != last_frame_q);
      calc_flush_q <= last_start_q && (pass_frame_q != last_frame_q);
      last_frame_q <= pass_frame_q;
      last_acq_q   <= pass_acq_q;
      last_start_q <= pass_start_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q    <= 4'd0;
      issue_on_q <= 1'b0;
    end else if (go) begin
      issue_q    <= 4'd0;
      issue_on_q <= 1'b1;
    end else if (issue_on_q) begin
      issue_q    <= issue_q + 1'b1;
      issue_on_q <= (issue_q != TAPS - 1);
    end
  end

  wire [ 2:0] issue_steps = issue_q[3:1] + 3'd1;
  wire [15:0] issue_turn = pass_unit_q * {13'd0, issue_steps};
  wire [15:0] issue_angle = issue_q[0] ? 16'd0 - issue_turn : issue_turn;

  reg issue_valid_q;
  reg [3:0] issue_order_q;
  reg [15:0] issue_angle_q;
  reg signed [15:0] issue_re_q;
  reg signed [15:0] issue_im_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      issue_order_q <= 4'd0;
      issue_angle_q <= 16'd0;
      issue_re_q    <= 16'sd0;
      issue_im_q    <= 16'sd0;
    end else begin
      issue_valid_q <= issue_on_q;
      issue_order_q <= issue_q;
      issue_angle_q <= issue_angle;
      issue_re_q    <= (issue_q < TAPS) ? calc_re_q[issue_q] : 16'sd0;
      issue_im_q    <= (issue_q < TAPS) ? calc_im_q[issue_q] : 16'sd0;
    end
  end

  wire rot_valid;
  wire signed [15:0] rot_re;
  wire signed [15:0] rot_im;
  wire [3:0] rot_order;

  bol_chest_rot #(
      .USER_W(4)
  ) u_rot (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_valid_q),
      .in_re    (issue_re_q),
      .in_im    (issue_im_q),
      .in_angle (issue_angle_q),
      .in_user  (issue_order_q),
      .out_valid(rot_valid),
      .out_re   (rot_re),
      .out_im   (rot_im),
      .out_user (rot_order)
  );

  // ==========================================================================
  // Interpolated channel at the centre
  // ==========================================================================
  reg signed [15:0] weight;

  always @(*) begin
    case (rot_order[3:1])
      3'd0: weight = W_STEP1;
      3'd1: weight = W_STEP2;
      3'd2: weight = W_STEP3;
      3'd3: weight = W_STEP4;
      3'd4: weight = W_STEP5;
      default: weight = W_STEP6;
    endcase
  end

  reg signed [15:0] tap_re_q;
  reg signed [15:0] tap_im_q;
  reg signed [15:0] tap_weight_q;
  reg tap_valid_q;
  reg tap_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_re_q     <= 16'sd0;
      tap_im_q     <= 16'sd0;
      tap_weight_q <= 16'sd0;
      tap_valid_q  <= 1'b0;
      tap_last_q   <= 1'b0;
    end else begin
      tap_re_q     <= rot_re;
      tap_im_q     <= rot_im;
      tap_weight_q <= weight;
      tap_valid_q  <= rot_valid;
      tap_last_q   <= rot_valid && (rot_order == TAPS - 1);
    end
  end

  reg signed [31:0] prod_re_q;
  reg signed [31:0] prod_im_q;
  reg prod_valid_q;
  reg prod_last_q;
  reg signed [35:0] sum_re_q;
  reg signed [35:0] sum_im_q;
  reg sum_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_re_q    <= 32'sd0;
      prod_im_q    <= 32'sd0;
      prod_valid_q <= 1'b0;
      prod_last_q  <= 1'b0;
      sum_re_q     <= 36'sd0;
      sum_im_q     <= 36'sd0;
      sum_done_q   <= 1'b0;
    end else begin
      prod_valid_q <= tap_valid_q;
      prod_last_q  <= tap_last_q;
      prod_re_q    <= tap_re_q * tap_weight_q;
      prod_im_q    <= tap_im_q * tap_weight_q;
      sum_done_q   <= prod_valid_q && prod_last_q;
      if (go) begin
        sum_re_q <= 36'sd0;
        sum_im_q <= 36'sd0;
      end else if (prod_valid_q) begin
        sum_re_q <= sum_re_q + {{4{prod_re_q[31]}}, prod_re_q};
        sum_im_q <= sum_im_q + {{4{prod_im_q[31]}}, prod_im_q};
      end
    end
  end

  function signed [15:0] round_q14;
    input signed [35:0] value;
    reg signed [35:0] scaled;
    begin
      scaled = (value + 36'sd8192) >>> 14;
      if (scaled > 32767) round_q14 = 16'sd32767;
      else if (scaled < -32768) round_q14 = -16'sd32768;
      else round_q14 = scaled[15:0];
    end
  endfunction

  // ==========================================================================
  // Line measured at the symbol's exponent
  // ==========================================================================
  reg signed [15:0] chan_re_q;
  reg signed [15:0] chan_im_q;
  reg chan_valid_q;
  reg signed [31:0] pilot_re_q;
  reg signed [31:0] pilot_im_q;
  reg pilot_valid_q;
  reg signed [MEAS_W-1:0] meas_re_q;
  reg signed [MEAS_W-1:0] meas_im_q;
  reg meas_valid_q;

  // A 16-bit channel times a Q2.14 reference fits the measurement width
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [31:0] pilot_re_rnd = (pilot_re_q + 32'sd8192) >>> 14;
  wire signed [31:0] pilot_im_rnd = (pilot_im_q + 32'sd8192) >>> 14;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [MEAS_W-1:0] y_re_wide = {{(MEAS_W - 16) {calc_y_re_q[15]}}, calc_y_re_q};
  wire signed [MEAS_W-1:0] y_im_wide = {{(MEAS_W - 16) {calc_y_im_q[15]}}, calc_y_im_q};
  wire signed [MEAS_W-1:0] sub_re_wide = {{(MEAS_W - 16) {calc_sub_re_q[15]}}, calc_sub_re_q};
  wire signed [MEAS_W-1:0] sub_im_wide = {{(MEAS_W - 16) {calc_sub_im_q[15]}}, calc_sub_im_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_re_q     <= 16'sd0;
      chan_im_q     <= 16'sd0;
      chan_valid_q  <= 1'b0;
      pilot_re_q    <= 32'sd0;
      pilot_im_q    <= 32'sd0;
      pilot_valid_q <= 1'b0;
      meas_re_q     <= {MEAS_W{1'b0}};
      meas_im_q     <= {MEAS_W{1'b0}};
      meas_valid_q  <= 1'b0;
    end else begin
      chan_valid_q  <= sum_done_q;
      chan_re_q     <= round_q14(sum_re_q);
      chan_im_q     <= round_q14(sum_im_q);
      pilot_valid_q <= chan_valid_q;
      pilot_re_q    <= chan_re_q * calc_ref_q;
      pilot_im_q    <= chan_im_q * calc_ref_q;
      meas_valid_q  <= pilot_valid_q;
      meas_re_q     <= y_re_wide + sub_re_wide - pilot_re_rnd[MEAS_W-1:0];
      meas_im_q     <= y_im_wide + sub_im_wide - pilot_im_rnd[MEAS_W-1:0];
    end
  end

  // ==========================================================================
  // Average at the reference exponent
  // ==========================================================================
  bol_chest_centre_avg #(
      .EXP_W (EXP_W),
      .MEAS_W(MEAS_W),
      .ACC_W (ACC_W),
      .FRAC  (FRAC)
  ) u_avg (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl_restart || !cc_en),
      .cc_shift  (cc_shift),
      .meas_valid(meas_valid_q),
      .meas_live (live_q),
      .meas_fresh(calc_fresh_q),
      .meas_flush(calc_flush_q),
      .meas_re   (meas_re_q),
      .meas_im   (meas_im_q),
      .meas_exp  (calc_exp_q),
      .done      (update_done),
      .avg_re_q  (avg_re_q),
      .avg_im_q  (avg_im_q),
      .avg_exp_q (avg_exp_q),
      .avg_have_q(avg_have_q)
  );

endmodule
