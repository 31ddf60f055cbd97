// ============================================================================
// bol_chest_recip.v : pilot amplitude reciprocals, serial divider
// ============================================================================
`include "bol_ports.vh"

module bol_chest_recip (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [`BOL_BANKS_W-1:0] cfg_banks,
    output reg  [127:0] recip,
    output reg          recip_ready
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  // --------------------------------------------------------------------------
  // Schedule
  // --------------------------------------------------------------------------
  // The eight reciprocals (two configuration banks, SP, CP, P2, FC) are
  // refreshed in turn, 31 cycles each. A bank is in use for a transform time
  // after it loads, far longer than the 248-cycle refresh.
  localparam NUM_BITS = 30;
  localparam [15:0] RECIP_MAX = 16'hFFFF;

  reg [2:0] entry_q;
  reg [4:0] bit_q;
  reg [15:0] rem_q;
  reg [NUM_BITS-2:0] quot_q;

  // only the amplitude fields are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CFG_W-1:0] cfg_sel = entry_q[2] ? cfg_banks[CFG_W+:CFG_W] : cfg_banks[0+:CFG_W];
  reg [CFG_AMP_W-1:0] amp;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    case (entry_q[1:0])
      2'd0: amp = cfg_sel[CFG_ASP_LSB+:CFG_AMP_W];
      2'd1: amp = cfg_sel[CFG_ACP_LSB+:CFG_AMP_W];
      2'd2: amp = cfg_sel[CFG_AP2_LSB+:CFG_AMP_W];
      default: amp = cfg_sel[CFG_AFC_LSB+:CFG_AMP_W];
    endcase
  end

  // --------------------------------------------------------------------------
  // Restoring division of 2^29 by the amplitude
  // --------------------------------------------------------------------------
  wire                numer_bit = (bit_q == 5'd29);
  wire [        16:0] rem_shift = {rem_q, numer_bit};
  wire                fits = (rem_shift >= {1'b0, amp});
  // the difference fits 16 bits whenever it is taken
  wire [        15:0] rem_next = fits ? rem_shift[15:0] - amp : rem_shift[15:0];
  wire [NUM_BITS-1:0] quot_next = {quot_q, fits};
  wire                overflow = (amp == {CFG_AMP_W{1'b0}}) || (quot_next[NUM_BITS-1:16] != 14'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= 3'd0;
      bit_q <= 5'd29;
      rem_q <= 16'd0;
      quot_q <= {(NUM_BITS - 1) {1'b0}};
      recip <= {8 * 16{1'b0}};
      recip_ready <= 1'b0;
    end else begin
      rem_q  <= rem_next;
      quot_q <= quot_next[NUM_BITS-2:0];
      if (bit_q == 5'd0) begin
        recip[entry_q*16+:16] <= overflow ? RECIP_MAX : quot_next[15:0];
        entry_q <= entry_q + 3'd1;
        if (entry_q == 3'd7) recip_ready <= 1'b1;
        bit_q  <= 5'd29;
        rem_q  <= 16'd0;
        quot_q <= {(NUM_BITS - 1) {1'b0}};
      end else begin
        bit_q <= bit_q - 5'd1;
      end
    end
  end

endmodule
