// ============================================================================
// bol_trk_hold.v : held symbol sums and sequencer operand scaling
// ============================================================================
`include "bol_ports.vh"

module bol_trk_hold (
    input wire clk,

    // symbol sums
    input wire                sum_valid,
    input wire                sum_prev_ok,
    input wire                sum_over,
    input wire        [ 10:0] sum_ncp,
    input wire        [ 26:0] sum_ksum,
    input wire signed [ 39:0] sum_s_re,
    input wire signed [ 39:0] sum_s_im,
    input wire signed [ 55:0] sum_c_re,
    input wire signed [ 55:0] sum_c_im,
    input wire        [ 31:0] sum_dist,
    input wire        [ 23:0] sum_weight,
    input wire        [ 39:0] sum_pden,
    input wire        [ 31:0] sym_w_rot,
    input wire        [ 31:0] sym_w_win,
    input wire                sym_pn_flip,
    input wire                sym_next,
    input wire        [ 14:0] sym_ktot,
    input wire        [`BOL_TAG_W-1:0] sym_tag,

    // held values
    output reg         hold_ok,
    output reg [ 10:0] hold_ncp,
    output reg [ 26:0] hold_ksum,
    output reg [ 31:0] hold_w_rot,
    output reg [ 31:0] hold_w_win,
    output reg         hold_pn_flip,
    output reg         hold_next,
    output reg [ 14:0] hold_ktot,
    output reg [`BOL_TAG_W-1:0] hold_tag,
    output reg [ 31:0] hold_dist,
    output reg [ 23:0] hold_weight,

    // scaled operands
    output wire signed [31:0] hold_c_re,
    output wire signed [31:0] hold_c_im,
    output wire signed [31:0] hold_s_re,
    output wire signed [31:0] hold_s_im,
    output wire        [31:0] hold_rho_den,
    output reg         [ 5:0] hold_rho_sh
);

  function [5:0] msb_of;
    input [63:0] value;
    integer bit_index;
    begin
      msb_of = 6'd0;
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1)
      if (value[bit_index]) msb_of = bit_index[5:0];
    end
  endfunction

  // ==========================================================================
  // Latched symbol sums
  // ==========================================================================
  reg signed [39:0] s_re_q, s_im_q;
  reg signed [55:0] c_re_q, c_im_q;
  reg [39:0] pden_q;

  always @(posedge clk) begin
    if (sum_valid) begin
      hold_ok      <= sum_prev_ok && !sum_over && (sum_ncp != 11'd0);
      hold_ncp     <= sum_ncp;
      hold_ksum    <= sum_ksum;
      s_re_q       <= sum_s_re;
      s_im_q       <= sum_s_im;
      c_re_q       <= sum_c_re;
      c_im_q       <= sum_c_im;
      pden_q       <= sum_pden;
      hold_w_rot   <= sym_w_rot;
      hold_w_win   <= sym_w_win;
      hold_pn_flip <= sym_pn_flip;
      hold_next    <= sym_next;
      hold_ktot    <= sym_ktot;
      hold_tag     <= sym_tag;
      hold_dist    <= sum_dist;
      hold_weight  <= sum_weight;
    end
  end

  // ==========================================================================
  // Operand scaling
  // ==========================================================================
  // CORDIC operands scaled below 2^30
  wire [55:0] c_abs_re = c_re_q[55] ? -c_re_q : c_re_q;
  wire [55:0] c_abs_im = c_im_q[55] ? -c_im_q : c_im_q;
  wire [5:0] c_msb = msb_of({8'd0, c_abs_re | c_abs_im});
  wire [5:0] c_sh_next = (c_msb > 6'd28) ? c_msb - 6'd28 : 6'd0;
  reg [5:0] c_sh;
  // the shift leaves both parts below 2^30
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [55:0] c_re_sh = c_re_q >>> c_sh;
  wire signed [55:0] c_im_sh = c_im_q >>> c_sh;
  wire [39:0] s_abs_re = s_re_q[39] ? -s_re_q : s_re_q;
  wire [39:0] s_abs_im = s_im_q[39] ? -s_im_q : s_im_q;
  wire [5:0] s_msb = msb_of({24'd0, s_abs_re | s_abs_im});
  wire [5:0] s_sh_next = (s_msb > 6'd28) ? s_msb - 6'd28 : 6'd0;
  reg [5:0] s_sh;
  wire signed [39:0] s_re_sh = s_re_q >>> s_sh;
  wire signed [39:0] s_im_sh = s_im_q >>> s_sh;
  /* verilator lint_on UNUSEDSIGNAL */

  // CP power over the CORDIC gain, 1.6468 as 1 + 1/2 + 1/8 + 1/64
  wire [43:0] pden_gain = {4'd0, pden_q} + {5'd0, pden_q[39:1]} + {7'd0, pden_q[39:3]}
                        + {10'd0, pden_q[39:6]};
  reg [43:0] rho_den_full;
  wire [5:0] rho_msb = msb_of({20'd0, rho_den_full});

  // The shift amounts are registered from the held sums, one stage after the
  // other, and are settled long before the sequencer reads them.
  always @(posedge clk) begin
    c_sh         <= c_sh_next;
    s_sh         <= s_sh_next;
    rho_den_full <= pden_gain >> s_sh;
    hold_rho_sh  <= (rho_msb > 6'd31) ? rho_msb - 6'd31 : 6'd0;
  end
  // the shift leaves the divisor below 2^32
  /* verilator lint_off UNUSEDSIGNAL */
  wire [43:0] rho_den_sh = rho_den_full >> hold_rho_sh;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hold_c_re    = c_re_sh[31:0];
  assign hold_c_im    = c_im_sh[31:0];
  assign hold_s_re    = s_re_sh[31:0];
  assign hold_s_im    = s_im_sh[31:0];
  assign hold_rho_den = rho_den_sh[31:0];

endmodule
