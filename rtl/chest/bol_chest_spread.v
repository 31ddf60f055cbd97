// ============================================================================
// bol_chest_spread.v : frequency correlation of the column estimates
// ============================================================================
module bol_chest_spread (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire               enable,
    input  wire               miso,
    input  wire               push,
    input  wire signed [15:0] push_re,
    input  wire signed [15:0] push_im,
    input  wire               push_last,
    output reg         [63:0] spread_stat
);

  // --------------------------------------------------------------------------
  // Fields of the status word
  // --------------------------------------------------------------------------
  localparam ACC_W = 48;
  localparam POWER_W = 20;
  localparam CORR_W = 22;

  reg                active_q;
  reg                miso_q;
  reg                parity_q;
  reg         [ 1:0] have_prev_q;
  reg signed  [15:0] even_re_q;
  reg signed  [15:0] even_im_q;
  reg signed  [15:0] odd_re_q;
  reg signed  [15:0] odd_im_q;

  // In MISO each column is correlated with the previous one of its own
  // class, so even (H1 + H2) and odd (H1 - H2) columns form two chains.
  wire               slot = miso_q && parity_q;
  wire signed [15:0] slot_re = slot ? odd_re_q : even_re_q;
  wire signed [15:0] slot_im = slot ? odd_im_q : even_im_q;

  // --------------------------------------------------------------------------
  // Column and its partner
  // --------------------------------------------------------------------------
  // The class select fans out to both multiplier inputs, so the column and
  // its partner are registered before the products.
  reg                pair_push_q;
  reg                pair_valid_q;
  reg                pair_last_q;
  reg signed  [15:0] pair_re_q;
  reg signed  [15:0] pair_im_q;
  reg signed  [15:0] pair_prev_re_q;
  reg signed  [15:0] pair_prev_im_q;

  // --------------------------------------------------------------------------
  // Products of adjacent columns
  // --------------------------------------------------------------------------
  reg                prod_valid_q;
  reg                prod_last_q;
  reg signed  [31:0] re_re_q;
  reg signed  [31:0] im_im_q;
  reg signed  [31:0] re_prev_re_q;
  reg signed  [31:0] im_prev_im_q;
  reg signed  [31:0] im_prev_re_q;
  reg signed  [31:0] re_prev_im_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      miso_q         <= 1'b0;
      parity_q       <= 1'b0;
      have_prev_q    <= 2'b00;
      even_re_q      <= 16'sd0;
      even_im_q      <= 16'sd0;
      odd_re_q       <= 16'sd0;
      odd_im_q       <= 16'sd0;
      pair_push_q    <= 1'b0;
      pair_valid_q   <= 1'b0;
      pair_last_q    <= 1'b0;
      pair_re_q      <= 16'sd0;
      pair_im_q      <= 16'sd0;
      pair_prev_re_q <= 16'sd0;
      pair_prev_im_q <= 16'sd0;
      prod_valid_q   <= 1'b0;
      prod_last_q    <= 1'b0;
      re_re_q        <= 32'sd0;
      im_im_q        <= 32'sd0;
      re_prev_re_q   <= 32'sd0;
      im_prev_im_q   <= 32'sd0;
      im_prev_re_q   <= 32'sd0;
      re_prev_im_q   <= 32'sd0;
    end else begin
      if (start) begin
        active_q    <= enable;
        miso_q      <= miso;
        parity_q    <= 1'b0;
        have_prev_q <= 2'b00;
      end else if (push && push_last) begin
        active_q <= 1'b0;
      end
      pair_push_q  <= active_q && push;
      pair_valid_q <= active_q && push && have_prev_q[slot];
      pair_last_q  <= active_q && push && push_last;
      if (active_q && push) begin
        parity_q          <= !parity_q;
        have_prev_q[slot] <= 1'b1;
        if (slot) begin
          odd_re_q <= push_re;
          odd_im_q <= push_im;
        end else begin
          even_re_q <= push_re;
          even_im_q <= push_im;
        end
        pair_re_q      <= push_re;
        pair_im_q      <= push_im;
        pair_prev_re_q <= slot_re;
        pair_prev_im_q <= slot_im;
      end

      prod_valid_q <= pair_valid_q;
      prod_last_q  <= pair_last_q;
      if (pair_push_q) begin
        re_re_q      <= pair_re_q * pair_re_q;
        im_im_q      <= pair_im_q * pair_im_q;
        re_prev_re_q <= pair_re_q * pair_prev_re_q;
        im_prev_im_q <= pair_im_q * pair_prev_im_q;
        im_prev_re_q <= pair_im_q * pair_prev_re_q;
        re_prev_im_q <= pair_re_q * pair_prev_im_q;
      end
    end
  end

  function signed [ACC_W-1:0] widen;
    input signed [31:0] value;
    begin
      widen = {{(ACC_W - 32) {value[31]}}, value};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Sums over the symbol and normalization
  // --------------------------------------------------------------------------
  // The three sums are shifted right together, one bit a cycle, until the
  // power fits its field; the ratio of the sums is what the host reads.
  reg signed [ACC_W-1:0] power_sum_q;
  reg signed [ACC_W-1:0] corr_re_sum_q;
  reg signed [ACC_W-1:0] corr_im_sum_q;
  reg                    normalize_q;

  wire                   power_fits = (power_sum_q >>> POWER_W) == 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_sum_q   <= {ACC_W{1'b0}};
      corr_re_sum_q <= {ACC_W{1'b0}};
      corr_im_sum_q <= {ACC_W{1'b0}};
      normalize_q   <= 1'b0;
      spread_stat   <= 64'd0;
    end else begin
      if (start) begin
        power_sum_q   <= {ACC_W{1'b0}};
        corr_re_sum_q <= {ACC_W{1'b0}};
        corr_im_sum_q <= {ACC_W{1'b0}};
        normalize_q   <= 1'b0;
      end else if (normalize_q) begin
        if (power_fits) begin
          normalize_q <= 1'b0;
          spread_stat <= {
            power_sum_q[POWER_W-1:0], corr_re_sum_q[CORR_W-1:0], corr_im_sum_q[CORR_W-1:0]
          };
        end else begin
          power_sum_q   <= power_sum_q >>> 1;
          corr_re_sum_q <= corr_re_sum_q >>> 1;
          corr_im_sum_q <= corr_im_sum_q >>> 1;
        end
      end else begin
        if (prod_valid_q) begin
          power_sum_q   <= power_sum_q + widen(re_re_q) + widen(im_im_q);
          corr_re_sum_q <= corr_re_sum_q + widen(re_prev_re_q) + widen(im_prev_im_q);
          corr_im_sum_q <= corr_im_sum_q + widen(im_prev_re_q) - widen(re_prev_im_q);
        end
        if (prod_last_q) normalize_q <= 1'b1;
      end
    end
  end

endmodule
