// ============================================================================
// bol_p1_pass.v : P1 bin pass datapath and correlation accumulators
// ============================================================================
module bol_p1_pass (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               issue_valid,
    input  wire               issue_ref,
    input  wire        [ 4:0] issue_bitpos,
    input  wire               pass_diff,
    input  wire signed [ 7:0] pass_off,
    input  wire        [35:0] lim_value,
    input  wire        [ 4:0] lim_shift,
    input  wire        [ 9:0] list_rdata,
    input  wire               scr_bit,
    input  wire        [31:0] pat_word,
    output reg                bin_rd,
    output reg         [ 9:0] bin_addr,
    input  wire        [31:0] bin_rdata,
    input  wire               acc_clear,
    output wire               pipe_busy,
    output reg signed  [25:0] pow_acc,
    input  wire               metric_start,
    output reg                metric_valid,
    output reg         [34:0] metric_value
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam BIN_W = 16;
  localparam ACC_W = 26;
  localparam LIM_W = 36;
  localparam Z_W = 17;
  // gap classes 1 to 5 and 6 or more, second order 2 to 7 and 8 or more
  localparam CLS_N = 6;
  localparam CLS2_N = 7;
  localparam METRIC_N = CLS_N + CLS2_N;
  localparam SQ_SHIFT = 8;
  // bin address of carrier c at offset o is c - 426 + o + 512
  localparam [9:0] BIN_BIAS = 10'd86;

  // --------------------------------------------------------------------------
  // Item pipeline
  // --------------------------------------------------------------------------
  reg [6:0] stage_valid;
  reg [6:0] stage_ref;
  reg st0_scr;
  reg [4:0] st0_bitpos;
  reg [5:1] stage_flip;
  reg [2:0] stage_cls[1:5];
  reg [2:0] stage_cls2[1:5];
  reg [9:0] carrier_prev;
  reg [9:0] carrier_prev2;
  wire [9:0] carrier_gap = list_rdata - carrier_prev;
  wire [9:0] carrier_gap2 = list_rdata - carrier_prev2;
  wire [2:0] gap_class = (carrier_gap >= 10'd6) ? 3'd5 : carrier_gap[2:0] - 3'd1;
  wire [2:0] gap2_class = (carrier_gap2 >= 10'd8) ? 3'd6 : carrier_gap2[2:0] - 3'd2;
  reg signed [BIN_W-1:0] y_re;
  reg signed [BIN_W-1:0] y_im;
  reg signed [BIN_W-1:0] y_prev_re;
  reg signed [BIN_W-1:0] y_prev_im;
  reg signed [BIN_W-1:0] y_prev2_re;
  reg signed [BIN_W-1:0] y_prev2_im;
  wire signed [BIN_W-1:0] mul_rr = pass_diff ? y_prev_re : y_re;
  wire signed [BIN_W-1:0] mul_ii = pass_diff ? y_prev_im : y_im;
  wire signed [BIN_W-1:0] mul_ir = pass_diff ? y_prev_re : {BIN_W{1'b0}};
  wire signed [BIN_W-1:0] mul_ri = pass_diff ? y_prev_im : {BIN_W{1'b0}};
  reg signed [31:0] prod_rr;
  reg signed [31:0] prod_ii;
  reg signed [31:0] prod_ir;
  reg signed [31:0] prod_ri;
  reg signed [31:0] prod2_rr;
  reg signed [31:0] prod2_ii;
  reg signed [31:0] prod2_ir;
  reg signed [31:0] prod2_ri;
  reg signed [Z_W-1:0] z_re;
  reg signed [Z_W-1:0] z_im;
  reg [2:0] z_cls;
  reg signed [Z_W-1:0] z2_re;
  reg signed [Z_W-1:0] z2_im;
  reg [2:0] z2_cls;
  reg flip_last;
  integer cls_n;

  assign pipe_busy = |stage_valid;

  // the limit keeps every scaled value inside Z_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [Z_W-1:0] limit_scale;
    input signed [32:0] value;
    input [LIM_W-1:0] limit;
    input [4:0] shift;
    reg signed [LIM_W:0] wide;
    reg signed [LIM_W:0] clamped;
    reg signed [LIM_W:0] scaled;
    begin
      wide = {{(LIM_W - 32) {value[32]}}, value};
      if (wide > $signed({1'b0, limit})) clamped = {1'b0, limit};
      else if (wide < -$signed({1'b0, limit})) clamped = -$signed({1'b0, limit});
      else clamped = wide;
      scaled      = clamped >>> shift;
      limit_scale = scaled[Z_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [32:0] sum_re;
  reg signed [32:0] sum_im;
  wire signed [Z_W-1:0] lim_re = limit_scale(sum_re, lim_value, lim_shift);
  wire signed [Z_W-1:0] lim_im = limit_scale(sum_im, lim_value, lim_shift);
  reg signed [32:0] sum2_re;
  reg signed [32:0] sum2_im;
  wire signed [Z_W-1:0] lim2_re = limit_scale(sum2_re, lim_value, lim_shift);
  wire signed [Z_W-1:0] lim2_im = limit_scale(sum2_im, lim_value, lim_shift);
  wire flip2 = stage_flip[5] ^ flip_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 7'd0;
      stage_ref   <= 7'd0;
      st0_scr     <= 1'b0;
      st0_bitpos  <= 5'd0;
      stage_flip  <= 5'd0;
      for (cls_n = 1; cls_n <= 5; cls_n = cls_n + 1) begin
        stage_cls[cls_n]  <= 3'd0;
        stage_cls2[cls_n] <= 3'd0;
      end
      sum_re        <= 33'sd0;
      sum_im        <= 33'sd0;
      sum2_re       <= 33'sd0;
      sum2_im       <= 33'sd0;
      carrier_prev  <= 10'd0;
      carrier_prev2 <= 10'd0;
      bin_rd        <= 1'b0;
      bin_addr      <= 10'd0;
      y_re          <= {BIN_W{1'b0}};
      y_im          <= {BIN_W{1'b0}};
      y_prev_re     <= {BIN_W{1'b0}};
      y_prev_im     <= {BIN_W{1'b0}};
      y_prev2_re    <= {BIN_W{1'b0}};
      y_prev2_im    <= {BIN_W{1'b0}};
      prod_rr       <= 32'sd0;
      prod_ii       <= 32'sd0;
      prod_ir       <= 32'sd0;
      prod_ri       <= 32'sd0;
      prod2_rr      <= 32'sd0;
      prod2_ii      <= 32'sd0;
      prod2_ir      <= 32'sd0;
      prod2_ri      <= 32'sd0;
      z_re          <= {Z_W{1'b0}};
      z_im          <= {Z_W{1'b0}};
      z_cls         <= 3'd0;
      z2_re         <= {Z_W{1'b0}};
      z2_im         <= {Z_W{1'b0}};
      z2_cls        <= 3'd0;
      flip_last     <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[5:0], issue_valid};
      stage_ref   <= {stage_ref[5:0], issue_ref};

      // list and pattern words returned
      st0_scr    <= scr_bit;
      st0_bitpos <= issue_bitpos;

      // bin address, sign and carrier gap class
      bin_rd   <= stage_valid[0];
      bin_addr <= list_rdata + {{2{pass_off[7]}}, pass_off} + BIN_BIAS;
      stage_flip[1] <= pass_diff && (st0_scr ^ pat_word[st0_bitpos]);
      stage_cls[1]  <= gap_class;
      stage_cls2[1] <= gap2_class;
      if (stage_valid[0]) begin
        carrier_prev  <= list_rdata;
        carrier_prev2 <= carrier_prev;
      end

      // bin read
      stage_flip[2] <= stage_flip[1];
      stage_cls[2]  <= stage_cls[1];
      stage_cls2[2] <= stage_cls2[1];

      // bin and its predecessor
      stage_flip[3] <= stage_flip[2];
      stage_cls[3]  <= stage_cls[2];
      stage_cls2[3] <= stage_cls2[2];
      if (stage_valid[2]) begin
        y_re       <= bin_rdata[BIN_W-1:0];
        y_im       <= bin_rdata[2*BIN_W-1:BIN_W];
        y_prev_re  <= y_re;
        y_prev_im  <= y_im;
        y_prev2_re <= y_prev_re;
        y_prev2_im <= y_prev_im;
      end

      // power, or the differential products y * conj(y_prev) and y * conj(y_prev2)
      stage_flip[4] <= stage_flip[3];
      stage_cls[4]  <= stage_cls[3];
      stage_cls2[4] <= stage_cls2[3];
      prod_rr       <= y_re * mul_rr;
      prod_ii       <= y_im * mul_ii;
      prod_ir       <= y_im * mul_ir;
      prod_ri       <= y_re * mul_ri;
      prod2_rr      <= y_re * y_prev2_re;
      prod2_ii      <= y_im * y_prev2_im;
      prod2_ir      <= y_im * y_prev2_re;
      prod2_ri      <= y_re * y_prev2_im;

      // real and imaginary parts
      stage_flip[5] <= stage_flip[4];
      stage_cls[5]  <= stage_cls[4];
      stage_cls2[5] <= stage_cls2[4];
      sum_re        <= {prod_rr[31], prod_rr} + {prod_ii[31], prod_ii};
      sum_im        <= {prod_ir[31], prod_ir} - {prod_ri[31], prod_ri};
      sum2_re       <= {prod2_rr[31], prod2_rr} + {prod2_ii[31], prod2_ii};
      sum2_im       <= {prod2_ir[31], prod2_ir} - {prod2_ri[31], prod2_ri};

      // limit, scale and sign, the second order taking the signs of both items
      z_re          <= stage_flip[5] ? -lim_re : lim_re;
      z_im          <= stage_flip[5] ? -lim_im : lim_im;
      z_cls         <= stage_cls[5];
      z2_re         <= flip2 ? -lim2_re : lim2_re;
      z2_im         <= flip2 ? -lim2_im : lim2_im;
      z2_cls        <= stage_cls2[5];
      if (stage_valid[5]) flip_last <= stage_flip[5];
    end
  end

  // --------------------------------------------------------------------------
  // Accumulators, one power sum and complex sums per carrier gap class
  // --------------------------------------------------------------------------
  // Summing the differential products of one gap separately keeps the phase
  // ramp of a timing offset or an echo from cancelling the correlation. The
  // second-order products skip one carrier, so an item nulled by an echo
  // still leaves the product of its two neighbours. They are not taken for
  // the item right after the reference, whose second predecessor is not read.
  reg signed  [ACC_W-1:0] acc_re                                              [ 0:CLS_N-1];
  reg signed  [ACC_W-1:0] acc_im                                              [ 0:CLS_N-1];
  reg signed  [ACC_W-1:0] acc2_re                                             [0:CLS2_N-1];
  reg signed  [ACC_W-1:0] acc2_im                                             [0:CLS2_N-1];
  reg                     ref_last;
  wire                    acc_take = stage_valid[6] && !stage_ref[6];
  wire                    acc2_take = acc_take && !ref_last && pass_diff;
  wire signed [ACC_W-1:0] z_re_ext = {{(ACC_W - Z_W) {z_re[Z_W-1]}}, z_re};
  wire signed [ACC_W-1:0] z_im_ext = {{(ACC_W - Z_W) {z_im[Z_W-1]}}, z_im};
  wire signed [ACC_W-1:0] z2_re_ext = {{(ACC_W - Z_W) {z2_re[Z_W-1]}}, z2_re};
  wire signed [ACC_W-1:0] z2_im_ext = {{(ACC_W - Z_W) {z2_im[Z_W-1]}}, z2_im};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_last <= 1'b0;
    end else if (stage_valid[6]) begin
      ref_last <= stage_ref[6];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_acc <= {ACC_W{1'b0}};
      for (cls_n = 0; cls_n < CLS_N; cls_n = cls_n + 1) begin
        acc_re[cls_n] <= {ACC_W{1'b0}};
        acc_im[cls_n] <= {ACC_W{1'b0}};
      end
      for (cls_n = 0; cls_n < CLS2_N; cls_n = cls_n + 1) begin
        acc2_re[cls_n] <= {ACC_W{1'b0}};
        acc2_im[cls_n] <= {ACC_W{1'b0}};
      end
    end else if (acc_clear) begin
      pow_acc <= {ACC_W{1'b0}};
      for (cls_n = 0; cls_n < CLS_N; cls_n = cls_n + 1) begin
        acc_re[cls_n] <= {ACC_W{1'b0}};
        acc_im[cls_n] <= {ACC_W{1'b0}};
      end
      for (cls_n = 0; cls_n < CLS2_N; cls_n = cls_n + 1) begin
        acc2_re[cls_n] <= {ACC_W{1'b0}};
        acc2_im[cls_n] <= {ACC_W{1'b0}};
      end
    end else if (acc_take) begin
      pow_acc <= pow_acc + z_re_ext;
      if (z_cls < CLS_N) begin
        acc_re[z_cls] <= acc_re[z_cls] + z_re_ext;
        acc_im[z_cls] <= acc_im[z_cls] + z_im_ext;
      end
      if (acc2_take) begin
        if (z2_cls < CLS2_N) begin
          acc2_re[z2_cls] <= acc2_re[z2_cls] + z2_re_ext;
          acc2_im[z2_cls] <= acc2_im[z2_cls] + z2_im_ext;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Noncoherent metric, sum over classes of |acc|^2
  // --------------------------------------------------------------------------
  reg         [      3:0] metric_step;
  reg                     metric_run;
  reg                     sq_valid;
  reg         [     29:0] sq_re;
  reg         [     29:0] sq_im;
  wire                    sq_second = metric_step >= CLS_N;
  wire        [      3:0] sq_index = sq_second ? metric_step - CLS_N : metric_step;
  wire signed [ACC_W-1:0] sq_acc_re = acc_re[(sq_index<CLS_N)?sq_index[2:0] : 3'd0];
  wire signed [ACC_W-1:0] sq_acc_im = acc_im[(sq_index<CLS_N)?sq_index[2:0] : 3'd0];
  wire signed [ACC_W-1:0] sq_acc2_re = acc2_re[(sq_index<CLS2_N)?sq_index[2:0] : 3'd0];
  wire signed [ACC_W-1:0] sq_acc2_im = acc2_im[(sq_index<CLS2_N)?sq_index[2:0] : 3'd0];
  wire signed [ACC_W-1:0] sq_src_re = sq_second ? sq_acc2_re : sq_acc_re;
  wire signed [ACC_W-1:0] sq_src_im = sq_second ? sq_acc2_im : sq_acc_im;

  // accumulators reduced to 16 bits before squaring
  function signed [15:0] reduce;
    input signed [ACC_W-1:0] value;
    reg signed [ACC_W-1:0] shifted;
    begin
      shifted = value >>> SQ_SHIFT;
      if (shifted > 26'sd32767) reduce = 16'sd32767;
      else if (shifted < -26'sd32767) reduce = -16'sd32767;
      else reduce = shifted[15:0];
    end
  endfunction

  wire signed [15:0] red_re = reduce(sq_src_re);
  wire signed [15:0] red_im = reduce(sq_src_im);
  // a square of a reduced value is below 2^30
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [31:0] red_re_sq = red_re * red_re;
  wire signed [31:0] red_im_sq = red_im * red_im;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metric_step  <= 4'd0;
      metric_run   <= 1'b0;
      sq_valid     <= 1'b0;
      sq_re        <= 30'd0;
      sq_im        <= 30'd0;
      metric_valid <= 1'b0;
      metric_value <= 35'd0;
    end else begin
      metric_valid <= 1'b0;
      sq_valid     <= metric_run;
      sq_re        <= red_re_sq[29:0];
      sq_im        <= red_im_sq[29:0];
      if (metric_start) begin
        metric_run   <= 1'b1;
        metric_step  <= 4'd0;
        metric_value <= 35'd0;
      end else if (metric_run) begin
        metric_step <= metric_step + 4'd1;
        if (metric_step == METRIC_N - 1) metric_run <= 1'b0;
      end
      if (sq_valid) metric_value <= metric_value + {5'd0, sq_re} + {5'd0, sq_im};
      if (sq_valid && !metric_run) metric_valid <= 1'b1;
    end
  end

endmodule
