// ============================================================================
// bol_eq_mer.v : cell decisions and per-carrier MER accumulators
// ============================================================================
module bol_eq_mer #(
    parameter MAX_FFT_LOG2 = 15
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               mer_clear,
    input  wire        [15:0] mer_symbols,
    input  wire               in_valid,
    input  wire signed [15:0] in_re,
    input  wire signed [15:0] in_im,
    input  wire        [ 2:0] in_cls,
    input  wire signed [15:0] in_ref,
    input  wire signed [15:0] in_k,
    input  wire               in_first,
    input  wire               in_last,
    input  wire               in_count,
    input  wire        [ 1:0] in_const,
    input  wire               tbl_req,
    input  wire               tbl_we,
    input  wire        [ 3:0] tbl_id,
    input  wire        [14:0] tbl_addr,
    output reg                tbl_ack,
    output reg         [31:0] tbl_rdata,
    output reg         [ 7:0] mer_period,
    output reg         [31:0] mer_sym_sum
);

  `include "bol_defs.vh"

  localparam K_MAX = (MAX_FFT_LOG2 >= 15) ? 27841 : (MAX_FFT_LOG2 == 14) ? 13921 : 6913;
  localparam AW = $clog2(K_MAX);
  localparam ERR_W = 18;
  localparam ENG_W = 29;
  localparam ACC_W = 32;

  // ==========================================================================
  // Constellation constants
  // ==========================================================================
  // scale: sqrt of the grid energy, unsigned Q4.8; step: one grid unit in
  // Q3.12; limit: outermost odd level
  reg [11:0] grid_scale;
  reg [11:0] grid_step;
  reg [ 4:0] grid_limit;

  always @(*) begin
    case (in_const)
      2'd0: begin
        grid_scale = 12'd362;
        grid_step  = 12'd2896;
        grid_limit = 5'd1;
      end
      2'd1: begin
        grid_scale = 12'd810;
        grid_step  = 12'd1295;
        grid_limit = 5'd3;
      end
      2'd2: begin
        grid_scale = 12'd1659;
        grid_step  = 12'd632;
        grid_limit = 5'd7;
      end
      default: begin
        grid_scale = 12'd3338;
        grid_step  = 12'd314;
        grid_limit = 5'd15;
      end
    endcase
  end

  // ==========================================================================
  // m1: grid coordinates
  // ==========================================================================
  // only the grid coordinate's integer part over two is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [28:0] u_re = in_re * $signed({1'b0, grid_scale});
  wire signed [28:0] u_im = in_im * $signed({1'b0, grid_scale});
  /* verilator lint_on UNUSEDSIGNAL */

  reg                v_m1;
  reg signed  [15:0] x_re_m1;
  reg signed  [15:0] x_im_m1;
  reg signed  [ 7:0] half_re_m1;
  reg signed  [ 7:0] half_im_m1;
  reg         [11:0] step_m1;
  reg         [ 4:0] limit_m1;
  reg         [ 2:0] cls_m1;
  reg signed  [15:0] ref_m1;
  reg signed  [15:0] k_m1;
  reg                first_m1;
  reg                last_m1;
  reg                count_m1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_m1 <= 1'b0;
    else v_m1 <= in_valid;
  end

  always @(posedge clk) begin
    x_re_m1    <= in_re;
    x_im_m1    <= in_im;
    half_re_m1 <= u_re[28:21];
    half_im_m1 <= u_im[28:21];
    step_m1    <= grid_step;
    limit_m1   <= grid_limit;
    cls_m1     <= in_cls;
    ref_m1     <= in_ref;
    k_m1       <= in_k;
    first_m1   <= in_first;
    last_m1    <= in_last;
    count_m1   <= in_count;
  end

  // ==========================================================================
  // m2: decision and error
  // ==========================================================================
  function signed [5:0] level;
    input signed [7:0] half;
    input [4:0] limit;
    reg signed [8:0] odd;
    begin
      odd = {half, 1'b1};
      if (odd > $signed({4'd0, limit})) level = $signed({1'b0, limit});
      else if (odd < -$signed({4'd0, limit})) level = -$signed({1'b0, limit});
      else level = odd[5:0];
    end
  endfunction

  wire signed [5:0] level_re = level(half_re_m1, limit_m1);
  wire signed [5:0] level_im = level(half_im_m1, limit_m1);
  // a grid point is at most 15 steps of 2,896, well inside ERR_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [18:0] point_re = level_re * $signed({1'b0, step_m1});
  wire signed [18:0] point_im = level_im * $signed({1'b0, step_m1});
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [15:0] ref_q12 = (ref_m1 + 16'sd2) >>> 2;
  wire signed [ERR_W-1:0] x_re_ext = {{(ERR_W - 16) {x_re_m1[15]}}, x_re_m1};
  wire signed [ERR_W-1:0] x_im_ext = {{(ERR_W - 16) {x_im_m1[15]}}, x_im_m1};
  wire signed [ERR_W-1:0] ref_ext = {{(ERR_W - 16) {ref_q12[15]}}, ref_q12};
  wire is_pilot = (cls_m1 == CLS_SP) || (cls_m1 == CLS_CP) || (cls_m1 == CLS_P2P);
  wire is_data = (cls_m1 == CLS_DATA);

  reg v_m2;
  reg signed [ERR_W-1:0] err_re_m2;
  reg signed [ERR_W-1:0] err_im_m2;
  reg signed [15:0] k_m2;
  reg first_m2;
  reg last_m2;
  reg count_m2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_m2 <= 1'b0;
    else v_m2 <= v_m1;
  end

  always @(posedge clk) begin
    if (is_pilot) begin
      err_re_m2 <= x_re_ext - ref_ext;
      err_im_m2 <= x_im_ext;
    end else if (is_data) begin
      err_re_m2 <= x_re_ext - point_re[ERR_W-1:0];
      err_im_m2 <= x_im_ext - point_im[ERR_W-1:0];
    end else begin
      err_re_m2 <= {ERR_W{1'b0}};
      err_im_m2 <= {ERR_W{1'b0}};
    end
    k_m2     <= k_m1;
    first_m2 <= first_m1;
    last_m2  <= last_m1;
    count_m2 <= count_m1 && !mer_clear;
  end

  // ==========================================================================
  // m3: error energy, 1.0 = 2^16
  // ==========================================================================
  // The energy is rounded to 2^-16 of unit power. Truncation would bias a
  // 40 dB carrier, whose energy is about 6.5 LSB a symbol, by 0.3 dB. The
  // rounding term is a third addend of the two squares.
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [2*ERR_W:0] energy_full = err_re_m2 * err_re_m2 + err_im_m2 * err_im_m2 + 37'sd128;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                    v_m3;
  reg        [ENG_W-1:0] eng_m3;
  reg signed [     15:0] k_m3;
  reg                    first_m3;
  reg                    last_m3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_m3 <= 1'b0;
    else v_m3 <= v_m2 && count_m2 && !mer_clear;
  end

  always @(posedge clk) begin
    eng_m3   <= energy_full[8+:ENG_W];
    k_m3     <= k_m2;
    first_m3 <= first_m2;
    last_m3  <= last_m2;
  end

  // ==========================================================================
  // Symbol and period accounting
  // ==========================================================================
  reg [15:0] sym_count_q;
  reg sym_clear_q;
  reg signed [15:0] k_max_q;
  reg k_max_valid_q;
  reg [ACC_W-1:0] sym_sum_q;

  wire [15:0] period_len = (mer_symbols == 16'd0) ? 16'd1 : mer_symbols;
  wire sym_clear = first_m3 ? (sym_count_q == 16'd0) : sym_clear_q;
  wire beat_clear = sym_clear || !k_max_valid_q || (k_m3 > k_max_q);
  wire in_range = !k_m3[15] && (k_m3 < K_MAX);
  wire [ACC_W:0] sym_sum_next = (first_m3 ? {(ACC_W + 1) {1'b0}} : {1'b0, sym_sum_q})
                              + {{(ACC_W + 1 - ENG_W) {1'b0}}, eng_m3};
  wire [ACC_W-1:0] sym_sum_sat = sym_sum_next[ACC_W] ? {ACC_W{1'b1}} : sym_sum_next[ACC_W-1:0];
  wire [15:0] sym_count_next = sym_count_q + 16'd1;
  wire period_end = v_m3 && last_m3 && (sym_count_next >= period_len);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_count_q   <= 16'd0;
      sym_clear_q   <= 1'b0;
      k_max_q       <= 16'sd0;
      k_max_valid_q <= 1'b0;
      sym_sum_q     <= {ACC_W{1'b0}};
      mer_sym_sum   <= {ACC_W{1'b0}};
    end else if (mer_clear) begin
      sym_count_q   <= 16'd0;
      sym_clear_q   <= 1'b0;
      k_max_valid_q <= 1'b0;
    end else if (v_m3) begin
      sym_clear_q <= sym_clear;
      sym_sum_q   <= sym_sum_sat;
      if (in_range) begin
        k_max_valid_q <= 1'b1;
        if ((sym_clear && first_m3) || beat_clear) k_max_q <= k_m3;
      end
      if (last_m3) begin
        mer_sym_sum <= sym_sum_sat;
        sym_count_q <= period_end ? 16'd0 : sym_count_next;
      end
    end
  end

  // ==========================================================================
  // Accumulator read-modify-write
  // ==========================================================================
  // Beats are at least three cycles apart, so the read of one carrier (m3)
  // and the write of the previous one (m5) never fall in the same cycle.
  reg              v_m4;
  reg              clear_m4;
  reg  [ENG_W-1:0] eng_m4;
  reg  [   AW-1:0] addr_m4;
  reg              v_m5;
  reg  [ACC_W-1:0] acc_m5;
  reg  [   AW-1:0] addr_m5;

  wire             dp_read = v_m3 && in_range && !beat_clear;
  wire [ACC_W-1:0] dp_rdata;
  wire [  ACC_W:0] acc_sum = {1'b0, dp_rdata} + {{(ACC_W + 1 - ENG_W) {1'b0}}, eng_m4};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_m4 <= 1'b0;
      v_m5 <= 1'b0;
    end else begin
      v_m4 <= v_m3 && in_range && !mer_clear;
      v_m5 <= v_m4;
    end
  end

  always @(posedge clk) begin
    clear_m4 <= beat_clear;
    eng_m4   <= eng_m3;
    addr_m4  <= k_m3[AW-1:0];
    addr_m5  <= addr_m4;
    if (clear_m4) acc_m5 <= {{(ACC_W - ENG_W) {1'b0}}, eng_m4};
    else acc_m5 <= acc_sum[ACC_W] ? {ACC_W{1'b1}} : acc_sum[ACC_W-1:0];
  end

  // ==========================================================================
  // Set swap
  // ==========================================================================
  // The swap waits for the write of the period's last beat at m5. The next
  // beat reads at m3 three or more cycles after the last one, so it already
  // sees the new accumulating set.
  reg               swap_m4;
  reg               swap_m5;
  reg        [15:0] symbols_m4;
  reg        [15:0] symbols_m5;
  reg               acc_set_q;
  reg               done_valid_q;
  reg signed [15:0] done_k_max_q;
  reg        [15:0] done_periods_q;
  reg        [15:0] done_symbols_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_m4 <= 1'b0;
      swap_m5 <= 1'b0;
    end else begin
      swap_m4 <= period_end && !mer_clear;
      swap_m5 <= swap_m4 && !mer_clear;
    end
  end

  always @(posedge clk) begin
    symbols_m4 <= sym_count_next;
    symbols_m5 <= symbols_m4;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_set_q      <= 1'b0;
      done_valid_q   <= 1'b0;
      done_k_max_q   <= 16'sd0;
      done_periods_q <= 16'd0;
      done_symbols_q <= 16'd0;
    end else if (mer_clear) begin
      done_valid_q   <= 1'b0;
      done_periods_q <= 16'd0;
      done_symbols_q <= 16'd0;
    end else if (swap_m5) begin
      acc_set_q      <= !acc_set_q;
      done_valid_q   <= k_max_valid_q;
      done_k_max_q   <= k_max_q;
      done_periods_q <= done_periods_q + 16'd1;
      done_symbols_q <= symbols_m5;
    end
  end

  always @(*) mer_period = done_periods_q[7:0];

  // ==========================================================================
  // Table reads
  // ==========================================================================
  // Reads use the complete set only, which the datapath never addresses, so
  // a read is served in its first cycle.
  localparam [31:0] PERIOD_ADDR = (32'd1 << MAX_FFT_LOG2) - 32'd1;

  reg              tbl_busy_q;
  reg              read_set_q;
  wire [ACC_W-1:0] done_rdata;
  wire             tbl_hit = tbl_req && (tbl_id == TBL_MER) && !tbl_busy_q && !tbl_ack;
  wire             tbl_period = ({17'd0, tbl_addr} == PERIOD_ADDR);
  wire             tbl_filled = done_valid_q && ({1'b0, tbl_addr} <= done_k_max_q);
  wire             tbl_read = tbl_hit && !tbl_we && !tbl_period && tbl_filled;
  wire             tbl_done_now = tbl_hit && (tbl_we || tbl_period || !tbl_filled);
  wire [     31:0] period_word = {done_symbols_q, done_periods_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_busy_q <= 1'b0;
      read_set_q <= 1'b0;
      tbl_ack    <= 1'b0;
      tbl_rdata  <= 32'd0;
    end else begin
      tbl_busy_q <= tbl_read;
      if (tbl_read) read_set_q <= !acc_set_q;
      tbl_ack <= tbl_busy_q || tbl_done_now;
      if (tbl_busy_q) tbl_rdata <= done_rdata;
      else if (tbl_done_now && !tbl_we && tbl_period) tbl_rdata <= period_word;
      else tbl_rdata <= 32'd0;
    end
  end

  // ==========================================================================
  // Accumulator sets
  // ==========================================================================
  wire [ACC_W-1:0] set_rdata[0:1];

  genvar set;
  generate
    for (set = 0; set < 2; set = set + 1) begin : g_set
      wire accumulating = (acc_set_q == set[0]);
      wire set_ce = accumulating ? (dp_read || v_m5) : tbl_read;
      wire set_we = accumulating && v_m5;
      wire [AW-1:0] set_addr = !accumulating ? tbl_addr[AW-1:0] : v_m5 ? addr_m5 : k_m3[AW-1:0];

      bol_ram_sp #(
          .DEPTH(K_MAX),
          .WIDTH(ACC_W)
      ) u_acc (
          .clk  (clk),
          .ce   (set_ce),
          .we   (set_we),
          .addr (set_addr),
          .wdata(acc_m5),
          .rdata(set_rdata[set])
      );
    end
  endgenerate

  // the datapath reads at m3 and adds at m4, with no swap in between
  assign dp_rdata   = set_rdata[acc_set_q];
  assign done_rdata = set_rdata[read_set_q];

endmodule
