// ============================================================================
// bol_chest_col.v : pilot column rotation and time filter
// ============================================================================
`include "bol_ports.vh"

module bol_chest_col #(
    parameter PM_AW = 14
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 eq_start,
    input wire                 replay,
    // only some fields of the configuration vector and tag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        [`BOL_CFG_W-1:0] eq_cfg,
    input wire        [`BOL_TAG_W-1:0] eq_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire signed [   5:0] eq_exp,
    input wire signed [  12:0] eq_index,
    input wire signed [  12:0] eq_low,
    input wire                 eq_wrap,
    input wire        [   4:0] eq_base,
    input wire signed [  12:0] eq_high,
    input wire                 eq_p2_ok,
    input wire                 eq_fc_ok,
    input wire        [  15:0] eq_cpe,
    input wire        [  15:0] eq_woff,
    input wire        [1215:0] meta_ring,
    input wire        [  37:0] meta_p2,
    input wire        [  37:0] meta_fc,

    input  wire             pm_busy,
    output wire             pm_rd,
    output wire [PM_AW-1:0] pm_rd_addr,
    input  wire [     31:0] pm_rdata0,
    input  wire [     31:0] pm_rdata1,
    input  wire [     31:0] pm_rdata2,

    output wire                    col_valid,
    input  wire                    col_pop,
    output wire signed [     15:0] col_re,
    output wire signed [     15:0] col_im,
    output wire                    col_last,
    output reg                     col_push,
    output reg signed  [     15:0] col_push_re,
    output reg signed  [     15:0] col_push_im,
    output reg                     col_push_last,
    output reg                     wb_we,
    output reg         [PM_AW-1:0] wb_addr,
    output reg         [     31:0] wb_wdata
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam IDX_W = SYM_W + 1;
  localparam META_W = PH_W + WOFF_W + EXP_W;
  localparam FIFO_DEPTH = 16;
  localparam FIFO_AW = 4;
  localparam USER_W = PM_AW + 9;

  localparam [2:0] MODE_ZERO = 3'd0;
  localparam [2:0] MODE_FIRST = 3'd1;
  localparam [2:0] MODE_SECOND = 3'd2;
  localparam [2:0] MODE_BOTH = 3'd3;
  localparam [2:0] MODE_RECUR = 3'd4;

  // ==========================================================================
  // Symbol fields
  // ==========================================================================
  wire [STYPE_W-1:0] eq_stype = eq_tag[JT_STYPE_LSB+:STYPE_W];
  wire own_pilots = (eq_stype == STYPE_P2) || (eq_stype == STYPE_FC);
  wire [CFG_DX_W-1:0] spacing = (eq_stype == STYPE_P2)
      ? {{(CFG_DX_W - CFG_P2DX_W) {1'b0}}, eq_cfg[CFG_P2DX_LSB+:CFG_P2DX_W]}
      : eq_cfg[CFG_DX_LSB+:CFG_DX_W];
  wire [CFG_KTOT_W-1:0] ktot = eq_cfg[CFG_KTOT_LSB+:CFG_KTOT_W];
  wire [CFG_DY_W-1:0] dy = eq_cfg[CFG_DY_LSB+:CFG_DY_W];
  wire [CFG_DY_W-1:0] dy_mask = dy - 1'b1;
  wire [CFG_NP2_W-1:0] np2 = eq_cfg[CFG_NP2_LSB+:CFG_NP2_W];
  wire [CFG_LOG2_W-1:0] log2n = eq_cfg[CFG_LOG2_LSB+:CFG_LOG2_W];
  wire causal = eq_cfg[CFG_CAUSAL_LSB];
  wire [CFG_ALPHA_W-1:0] alpha = eq_cfg[CFG_ALPHA_LSB+:CFG_ALPHA_W];
  reg [2:0] log2_dy;

  always @(*) begin
    case (dy)
      5'd2: log2_dy = 3'd1;
      5'd4: log2_dy = 3'd2;
      5'd8: log2_dy = 3'd3;
      5'd16: log2_dy = 3'd4;
      default: log2_dy = 3'd0;
    endcase
  end

  // ==========================================================================
  // Column walk
  // ==========================================================================
  reg run_q;
  reg [PM_AW-1:0] col_q;
  reg [CFG_KTOT_W:0] carrier_q;
  reg [4:0] inflight_q;
  reg [FIFO_AW:0] fifo_count_q;

  wire [CFG_KTOT_W:0] carrier_next = carrier_q + {{(CFG_KTOT_W + 1 - CFG_DX_W) {1'b0}}, spacing};
  wire last_col = (carrier_next >= {1'b0, ktot});
  wire credit_ok = ({1'b0, inflight_q} + {1'b0, fifo_count_q}) < FIFO_DEPTH;
  wire issue = run_q && !pm_busy && credit_ok;

  assign pm_rd = issue;
  assign pm_rd_addr = col_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q     <= 1'b0;
      col_q     <= {PM_AW{1'b0}};
      carrier_q <= {(CFG_KTOT_W + 1) {1'b0}};
    end else if (eq_start) begin
      run_q     <= 1'b1;
      col_q     <= {PM_AW{1'b0}};
      carrier_q <= {(CFG_KTOT_W + 1) {1'b0}};
    end else if (issue) begin
      run_q     <= !last_col;
      col_q     <= col_q + 1'b1;
      carrier_q <= carrier_next;
    end
  end

  // ==========================================================================
  // Observation pair of the column
  // ==========================================================================
  // In a data symbol column c is observed at symbols l with l mod Dy equal to
  // c mod Dy. The first observation p1 is the latest at or before this symbol
  // and the second p2 = p1 + Dy. Data index -Dy..-1 stands for the P2
  // estimate, and the frame-closing pilots stand in for a missing p2.
  wire [CFG_DY_W-1:0] col_phase = (col_q[CFG_DY_W-1:0] - np2[CFG_DY_W-1:0]) & dy_mask;
  wire [CFG_DY_W-1:0] sym_phase = eq_index[CFG_DY_W-1:0] & dy_mask;
  wire signed [IDX_W-1:0] group_base = eq_index - $signed({{(IDX_W - CFG_DY_W) {1'b0}}, sym_phase});
  wire signed [IDX_W-1:0] first_same = group_base + $signed(
      {{(IDX_W - CFG_DY_W) {1'b0}}, col_phase}
  );
  wire signed [IDX_W-1:0] first_pos = (col_phase <= sym_phase) ? first_same : first_same - $signed(
      {{(IDX_W - CFG_DY_W) {1'b0}}, dy}
  );
  wire signed [IDX_W-1:0] second_pos = first_pos + $signed({{(IDX_W - CFG_DY_W) {1'b0}}, dy});
  wire [3:0] offset = eq_index[3:0] - first_pos[3:0];
  wire first_is_p2 = first_pos[IDX_W-1];
  wire first_ok = first_is_p2 ? eq_p2_ok : (first_pos >= eq_low);
  wire second_obs = (second_pos <= eq_high);
  wire second_fc = !second_obs && eq_fc_ok;
  wire first_bank = first_is_p2 ? 1'b1 : first_pos[{1'b0, log2_dy}];
  wire [META_W-1:0] own_meta = {eq_exp, eq_woff, eq_cpe};
  wire [4:0] first_ring = first_pos[4:0] + eq_base;
  wire [4:0] second_ring = second_pos[4:0] + eq_base;
  wire [META_W-1:0] first_meta = own_pilots ? own_meta
      : first_is_p2 ? meta_p2 : meta_ring[first_ring*META_W+:META_W];
  wire [META_W-1:0] second_meta = second_fc ? meta_fc : meta_ring[second_ring*META_W+:META_W];

  // In causal mode bank 0 holds the recursive estimate of every column,
  // referred to the symbol that last updated it, and bank 1 the raw
  // observations of the symbols not yet equalized.
  // A replay recomputes the columns of a symbol already equalized, so no
  // column counts as observed and nothing is written back.
  wire observed = (col_phase == sym_phase) && !replay;
  wire signed [IDX_W-1:0] state_pos = observed ? eq_index - $signed(
      {{(IDX_W - CFG_DY_W) {1'b0}}, dy}
  ) : first_pos;
  // After a DVB-T frame start a negative index is a symbol of the previous
  // frame. Its estimate serves the columns not yet observed, and an
  // observation loads the column, so the recursion still starts at the frame.
  wire state_before = state_pos[IDX_W-1];
  wire state_is_p2 = state_before && !eq_wrap;
  wire state_ok = state_is_p2 ? eq_p2_ok : (state_pos >= eq_low) && !(state_before && observed);
  wire [4:0] state_ring = state_pos[4:0] + eq_base;
  wire [META_W-1:0] state_meta = state_is_p2 ? meta_p2 : meta_ring[state_ring*META_W+:META_W];
  reg [2:0] mode_i;
  reg [1:0] first_src_i;
  reg [1:0] second_src_i;
  reg [META_W-1:0] first_meta_i;
  reg [META_W-1:0] second_meta_i;

  always @(*) begin
    first_meta_i  = first_meta;
    second_meta_i = second_meta;
    if (own_pilots) begin
      mode_i       = MODE_FIRST;
      first_src_i  = 2'd2;
      second_src_i = 2'd2;
    end else if (causal) begin
      first_src_i   = 2'd0;
      second_src_i  = 2'd1;
      first_meta_i  = state_meta;
      second_meta_i = own_meta;
      case ({
        observed, state_ok
      })
        2'b11:   mode_i = MODE_RECUR;
        2'b10:   mode_i = MODE_SECOND;
        2'b01:   mode_i = MODE_FIRST;
        default: mode_i = MODE_ZERO;
      endcase
    end else begin
      first_src_i  = {1'b0, first_bank};
      second_src_i = second_fc ? 2'd2 : {1'b0, !first_bank};
      case ({
        first_ok, second_obs || second_fc
      })
        2'b11:   mode_i = (offset == 4'd0) ? MODE_FIRST : MODE_BOTH;
        2'b10:   mode_i = MODE_FIRST;
        2'b01:   mode_i = MODE_SECOND;
        default: mode_i = MODE_ZERO;
      endcase
    end
  end

  // ==========================================================================
  // Stage A: pilot words arrive
  // ==========================================================================
  reg valid_a;
  reg [2:0] mode_a;
  reg write_a;
  reg [PM_AW-1:0] col_a;
  reg [3:0] offset_a;
  reg last_a;
  reg [1:0] first_src_a;
  reg [1:0] second_src_a;
  reg [META_W-1:0] first_meta_a;
  reg [META_W-1:0] second_meta_a;
  reg [CFG_KTOT_W-1:0] carrier_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a       <= 1'b0;
      mode_a        <= MODE_ZERO;
      write_a       <= 1'b0;
      col_a         <= {PM_AW{1'b0}};
      offset_a      <= 4'd0;
      last_a        <= 1'b0;
      first_src_a   <= 2'd0;
      second_src_a  <= 2'd0;
      first_meta_a  <= {META_W{1'b0}};
      second_meta_a <= {META_W{1'b0}};
      carrier_a     <= {CFG_KTOT_W{1'b0}};
    end else begin
      valid_a <= issue;
      if (issue) begin
        mode_a        <= mode_i;
        write_a       <= causal && observed && !own_pilots;
        col_a         <= col_q;
        offset_a      <= offset << (3'd4 - log2_dy);
        last_a        <= last_col;
        first_src_a   <= first_src_i;
        second_src_a  <= second_src_i;
        first_meta_a  <= first_meta_i;
        second_meta_a <= second_meta_i;
        carrier_a     <= carrier_q[CFG_KTOT_W-1:0];
      end
    end
  end

  function [31:0] pick_word;
    input [1:0] source;
    input [31:0] word0;
    input [31:0] word1;
    input [31:0] word2;
    begin
      case (source)
        2'd0: pick_word = word0;
        2'd1: pick_word = word1;
        default: pick_word = word2;
      endcase
    end
  endfunction

  wire [31:0] first_word = pick_word(first_src_a, pm_rdata0, pm_rdata1, pm_rdata2);
  wire [31:0] second_word = pick_word(second_src_a, pm_rdata0, pm_rdata1, pm_rdata2);

  // ==========================================================================
  // Stage B: pilot words and differences
  // ==========================================================================
  function signed [15:0] align;
    input signed [15:0] value;
    input signed [EXP_W:0] shift;
    reg signed [31:0] wide;
    reg signed [31:0] half;
    begin
      wide = {{16{value[15]}}, value};
      if (shift >= 0) begin
        wide = wide <<< ((shift > 15) ? 15 : shift);
      end else begin
        half = (shift < -15) ? 32'sd16384 : (32'sd1 <<< (-shift - 1));
        wide = (wide + half) >>> ((shift < -15) ? 15 : -shift);
      end
      if (wide > 32767) align = 16'sd32767;
      else if (wide < -32768) align = -16'sd32768;
      else align = wide[15:0];
    end
  endfunction

  // differences to the symbol being equalized
  reg valid_b;
  reg [2:0] mode_b;
  reg write_b;
  reg [PM_AW-1:0] col_b;
  reg [3:0] offset_b;
  reg last_b;
  reg [31:0] first_word_b;
  reg [31:0] second_word_b;
  reg signed [EXP_W:0] first_shift_b;
  reg signed [EXP_W:0] second_shift_b;
  reg [PH_W-1:0] first_move_b;
  reg [PH_W-1:0] second_move_b;
  reg [PH_W-1:0] first_cpe_b;
  reg [PH_W-1:0] second_cpe_b;
  reg [PH_W-1:0] carrier_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b        <= 1'b0;
      mode_b         <= MODE_ZERO;
      write_b        <= 1'b0;
      col_b          <= {PM_AW{1'b0}};
      offset_b       <= 4'd0;
      last_b         <= 1'b0;
      first_word_b   <= 32'd0;
      second_word_b  <= 32'd0;
      first_shift_b  <= {(EXP_W + 1) {1'b0}};
      second_shift_b <= {(EXP_W + 1) {1'b0}};
      first_move_b   <= {PH_W{1'b0}};
      second_move_b  <= {PH_W{1'b0}};
      first_cpe_b    <= {PH_W{1'b0}};
      second_cpe_b   <= {PH_W{1'b0}};
      carrier_b      <= {PH_W{1'b0}};
    end else begin
      valid_b <= valid_a;
      if (valid_a) begin
        mode_b         <= mode_a;
        write_b        <= write_a;
        col_b          <= col_a;
        offset_b       <= offset_a;
        last_b         <= last_a;
        first_word_b   <= first_word;
        second_word_b  <= second_word;
        first_shift_b  <= $signed(first_meta_a[PH_W+WOFF_W+:EXP_W]) - eq_exp;
        second_shift_b <= $signed(second_meta_a[PH_W+WOFF_W+:EXP_W]) - eq_exp;
        first_move_b   <= eq_woff - first_meta_a[PH_W+:WOFF_W];
        second_move_b  <= eq_woff - second_meta_a[PH_W+:WOFF_W];
        first_cpe_b    <= eq_cpe - first_meta_a[PH_W-1:0];
        second_cpe_b   <= eq_cpe - second_meta_a[PH_W-1:0];
        carrier_b      <= {{(PH_W - CFG_KTOT_W) {1'b0}}, carrier_a};
      end
    end
  end

  // ==========================================================================
  // Stage C: aligned observations and turn products
  // ==========================================================================
  reg valid_c;
  reg [2:0] mode_c;
  reg write_c;
  reg [PM_AW-1:0] col_c;
  reg [3:0] offset_c;
  reg last_c;
  reg signed [15:0] first_re_c;
  reg signed [15:0] first_im_c;
  reg signed [15:0] second_re_c;
  reg signed [15:0] second_im_c;
  reg [PH_W-1:0] first_cpe_c;
  reg [PH_W-1:0] second_cpe_c;
  reg [PH_W-1:0] first_turn_c;
  reg [PH_W-1:0] second_turn_c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c       <= 1'b0;
      mode_c        <= MODE_ZERO;
      write_c       <= 1'b0;
      col_c         <= {PM_AW{1'b0}};
      offset_c      <= 4'd0;
      last_c        <= 1'b0;
      first_re_c    <= 16'sd0;
      first_im_c    <= 16'sd0;
      second_re_c   <= 16'sd0;
      second_im_c   <= 16'sd0;
      first_cpe_c   <= {PH_W{1'b0}};
      second_cpe_c  <= {PH_W{1'b0}};
      first_turn_c  <= {PH_W{1'b0}};
      second_turn_c <= {PH_W{1'b0}};
    end else begin
      valid_c <= valid_b;
      if (valid_b) begin
        mode_c        <= mode_b;
        write_c       <= write_b;
        col_c         <= col_b;
        offset_c      <= offset_b;
        last_c        <= last_b;
        first_re_c    <= align($signed(first_word_b[15:0]), first_shift_b);
        first_im_c    <= align($signed(first_word_b[31:16]), first_shift_b);
        second_re_c   <= align($signed(second_word_b[15:0]), second_shift_b);
        second_im_c   <= align($signed(second_word_b[31:16]), second_shift_b);
        first_cpe_c   <= first_cpe_b;
        second_cpe_c  <= second_cpe_b;
        // k * D modulo 2^16 is all the turn needs
        first_turn_c  <= carrier_b * first_move_b;
        second_turn_c <= carrier_b * second_move_b;
      end
    end
  end

  // turn of 2*pi*k*D/N in units of 2*pi/2^16
  wire [4:0] turn_shift = 5'd16 - {1'b0, log2n};
  wire [PH_W-1:0] first_angle = first_cpe_c + (first_turn_c << turn_shift);
  wire [PH_W-1:0] second_angle = second_cpe_c + (second_turn_c << turn_shift);

  // ==========================================================================
  // Rotation
  // ==========================================================================
  wire rot_valid;
  wire signed [15:0] first_re_r;
  wire signed [15:0] first_im_r;
  wire signed [15:0] second_re_r;
  wire signed [15:0] second_im_r;
  wire [USER_W-1:0] user_r;
  wire [USER_W-1:0] user_unused;
  wire unused_valid;

  bol_chest_rot #(
      .USER_W(USER_W)
  ) u_rot_first (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_c),
      .in_re    (first_re_c),
      .in_im    (first_im_c),
      .in_angle (first_angle),
      .in_user  ({col_c, write_c, last_c, mode_c, offset_c}),
      .out_valid(rot_valid),
      .out_re   (first_re_r),
      .out_im   (first_im_r),
      .out_user (user_r)
  );

  bol_chest_rot #(
      .USER_W(USER_W)
  ) u_rot_second (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_c),
      .in_re    (second_re_c),
      .in_im    (second_im_c),
      .in_angle (second_angle),
      .in_user  ({USER_W{1'b0}}),
      .out_valid(unused_valid),
      .out_re   (second_re_r),
      .out_im   (second_im_r),
      .out_user (user_unused)
  );

  // ==========================================================================
  // Linear interpolation in time
  // ==========================================================================
  wire [PM_AW-1:0] col_r = user_r[PM_AW+8:9];
  wire write_r = user_r[8];
  wire last_r = user_r[7];
  wire [2:0] mode_r = user_r[6:4];
  wire [3:0] offset_r = user_r[3:0];

  // the rounding drops the four low bits of the sum
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [15:0] blend;
    input signed [15:0] first;
    input signed [15:0] second;
    input [3:0] weight;
    reg signed [21:0] sum;
    begin
      sum = first * $signed({1'b0, 5'd16 - {1'b0, weight}}) + second * $signed({2'b00, weight}) +
          22'sd8;
      blend = sum[19:4];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // recursive estimate: state + (observation - state) / 2^alpha, rounded
  function signed [15:0] recur;
    input signed [15:0] state;
    input signed [15:0] observation;
    input [CFG_ALPHA_W-1:0] shift;
    reg signed [17:0] diff;
    reg signed [17:0] step;
    reg signed [17:0] sum;
    begin
      diff = {{2{observation[15]}}, observation} - {{2{state[15]}}, state};
      if (shift == 0) step = diff;
      else step = (diff + (18'sd1 <<< (shift - 1))) >>> shift;
      sum = {{2{state[15]}}, state} + step;
      if (sum > 32767) recur = 16'sd32767;
      else if (sum < -32768) recur = -16'sd32768;
      else recur = sum[15:0];
    end
  endfunction

  reg signed [15:0] next_re;
  reg signed [15:0] next_im;

  always @(*) begin
    case (mode_r)
      MODE_FIRST: begin
        next_re = first_re_r;
        next_im = first_im_r;
      end
      MODE_SECOND: begin
        next_re = second_re_r;
        next_im = second_im_r;
      end
      MODE_BOTH: begin
        next_re = blend(first_re_r, second_re_r, offset_r);
        next_im = blend(first_im_r, second_im_r, offset_r);
      end
      MODE_RECUR: begin
        next_re = recur(first_re_r, second_re_r, alpha);
        next_im = recur(first_im_r, second_im_r, alpha);
      end
      default: begin
        next_re = 16'sd0;
        next_im = 16'sd0;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_we    <= 1'b0;
      wb_addr  <= {PM_AW{1'b0}};
      wb_wdata <= 32'd0;
    end else begin
      wb_we <= rot_valid && write_r;
      if (rot_valid && write_r) begin
        wb_addr  <= col_r;
        wb_wdata <= {next_im, next_re};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_push      <= 1'b0;
      col_push_re   <= 16'sd0;
      col_push_im   <= 16'sd0;
      col_push_last <= 1'b0;
    end else begin
      col_push <= rot_valid;
      if (rot_valid) begin
        col_push_last <= last_r;
        col_push_re   <= next_re;
        col_push_im   <= next_im;
      end
    end
  end

  // ==========================================================================
  // Column FIFO
  // ==========================================================================
  reg [32:0] fifo_q[0:FIFO_DEPTH-1];
  reg [FIFO_AW-1:0] fifo_wr_q;
  reg [FIFO_AW-1:0] fifo_rd_q;
  wire fifo_pop = col_pop && (fifo_count_q != 0);

  assign col_valid = (fifo_count_q != 0);
  assign col_re = fifo_q[fifo_rd_q][15:0];
  assign col_im = fifo_q[fifo_rd_q][31:16];
  assign col_last = fifo_q[fifo_rd_q][32];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_q    <= {FIFO_AW{1'b0}};
      fifo_rd_q    <= {FIFO_AW{1'b0}};
      fifo_count_q <= {(FIFO_AW + 1) {1'b0}};
      inflight_q   <= 5'd0;
    end else begin
      if (col_push) begin
        fifo_q[fifo_wr_q] <= {col_push_last, col_push_im, col_push_re};
        fifo_wr_q <= fifo_wr_q + 1'b1;
      end
      if (fifo_pop) fifo_rd_q <= fifo_rd_q + 1'b1;
      fifo_count_q <= fifo_count_q + {{FIFO_AW{1'b0}}, col_push} - {{FIFO_AW{1'b0}}, fifo_pop};
      inflight_q   <= inflight_q + {4'd0, issue} - {4'd0, col_push};
      if (eq_start) begin
        fifo_wr_q    <= {FIFO_AW{1'b0}};
        fifo_rd_q    <= {FIFO_AW{1'b0}};
        fifo_count_q <= {(FIFO_AW + 1) {1'b0}};
      end
    end
  end

endmodule
