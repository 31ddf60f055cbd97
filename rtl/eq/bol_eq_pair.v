// ============================================================================
// bol_eq_pair.v : input queue, Alamouti pairs of data cells
// ============================================================================
// In a MISO symbol the data cells pair up in order (A, B). A waits at the
// head of the queue until its B has arrived, and the beats between them keep
// their order behind it. An A without a B (odd count, or a queue full of
// other beats) leaves unpaired and is equalized as SISO, and so is its B.
// A pair split by a full queue leaves both cells marked.
module bol_eq_pair #(
    parameter INFO_W = 64
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              in_valid,
    output wire              in_ready,
    input  wire [INFO_W-1:0] in_info,
    input  wire              in_first,
    input  wire              in_last,
    input  wire              in_pair,
    input  wire [      31:0] in_y,
    input  wire [      31:0] in_h,
    input  wire [      31:0] in_h2,
    output wire              out_valid,
    input  wire              out_take,
    output wire [INFO_W-1:0] out_info,
    output wire [      31:0] out_y,
    output wire [      31:0] out_h,
    output wire [      31:0] out_yp,
    output wire [      31:0] out_h2p,
    output wire [       1:0] out_sign,
    output wire              out_split
);

  localparam DEPTH = 8;
  localparam AW = 3;
  localparam [1:0] ROLE_NONE = 2'd0;
  localparam [1:0] ROLE_A = 2'd1;
  localparam [1:0] ROLE_B = 2'd2;
  localparam [1:0] SIGN_NONE = 2'd0;
  localparam [1:0] SIGN_PLUS = 2'd1;
  localparam [1:0] SIGN_MINUS = 2'd2;

  reg [INFO_W-1:0] info_q[0:DEPTH-1];
  reg [31:0] y_q[0:DEPTH-1];
  reg [31:0] h_q[0:DEPTH-1];
  reg [31:0] h2_q[0:DEPTH-1];
  reg [31:0] yp_q[0:DEPTH-1];
  reg [31:0] h2p_q[0:DEPTH-1];
  reg [1:0] role_q[0:DEPTH-1];
  reg [DEPTH-1:0] paired_q;
  reg [DEPTH-1:0] split_q;
  reg [AW:0] wr_q, rd_q;

  wire [AW:0] count = wr_q - rd_q;
  wire full = (count == DEPTH);
  wire empty = (count == {(AW + 1) {1'b0}});
  wire [AW-1:0] wr = wr_q[AW-1:0];
  wire [AW-1:0] rd = rd_q[AW-1:0];

  assign in_ready = !full;
  wire accept = in_valid && !full;

  // ==========================================================================
  // Roles at acceptance
  // ==========================================================================
  reg data_odd_q;
  reg a_open_q;
  reg a_released_q;
  reg [AW-1:0] a_ptr_q;

  wire data_odd = in_first ? 1'b0 : data_odd_q;
  wire released = in_first ? 1'b0 : a_released_q;
  wire open = in_first ? 1'b0 : a_open_q;
  wire [1:0] role_in = !in_pair ? ROLE_NONE
                     : data_odd ? (released ? ROLE_NONE : ROLE_B)
                     : in_last ? ROLE_NONE : ROLE_A;
  wire pairs_now = accept && (role_in == ROLE_B) && open;

  // a B whose A already left alone
  wire split_in = in_pair && data_odd && released;
  wire closes_open = accept && in_last && open && !pairs_now;

  // the head A leaves unpaired when the queue is full without its B
  wire head_a = !empty && (role_q[rd] == ROLE_A) && !paired_q[rd];
  wire give_up = head_a && full;
  wire take = out_take && out_valid;
  wire release_now = take && head_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q         <= {(AW + 1) {1'b0}};
      rd_q         <= {(AW + 1) {1'b0}};
      data_odd_q   <= 1'b0;
      a_open_q     <= 1'b0;
      a_released_q <= 1'b0;
      a_ptr_q      <= {AW{1'b0}};
    end else begin
      if (accept) wr_q <= wr_q + 1'b1;
      if (take) rd_q <= rd_q + 1'b1;
      if (accept) begin
        data_odd_q   <= in_pair ? !data_odd : data_odd;
        a_released_q <= released && !(in_pair && data_odd);
        if (role_in == ROLE_A) begin
          a_ptr_q  <= wr;
          a_open_q <= 1'b1;
        end else if (pairs_now || closes_open) begin
          a_open_q <= 1'b0;
        end else begin
          a_open_q <= open;
        end
      end
      if (release_now && a_open_q && (a_ptr_q == rd)) begin
        a_open_q     <= 1'b0;
        a_released_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Queue storage
  // ==========================================================================
  integer slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      paired_q <= {DEPTH{1'b0}};
      split_q  <= {DEPTH{1'b0}};
      for (slot = 0; slot < DEPTH; slot = slot + 1) role_q[slot] <= ROLE_NONE;
    end else begin
      if (accept) begin
        role_q[wr]   <= role_in;
        paired_q[wr] <= 1'b0;
        split_q[wr]  <= split_in;
      end
      if (pairs_now) paired_q[a_ptr_q] <= 1'b1;
      if (closes_open) role_q[a_ptr_q] <= ROLE_NONE;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      info_q[wr] <= in_info;
      y_q[wr]    <= in_y;
      h_q[wr]    <= in_h;
      h2_q[wr]   <= in_h2;
    end
    if (pairs_now) begin
      yp_q[a_ptr_q]  <= in_y;
      h2p_q[a_ptr_q] <= in_h2;
    end
  end

  // ==========================================================================
  // Head
  // ==========================================================================
  reg [31:0] a_y_q, a_h2_q;
  wire head_paired_a = (role_q[rd] == ROLE_A) && paired_q[rd];
  wire head_b = (role_q[rd] == ROLE_B);

  always @(posedge clk) begin
    if (take && head_paired_a) begin
      a_y_q  <= y_q[rd];
      a_h2_q <= h2_q[rd];
    end
  end

  assign out_valid = !empty && (!head_a || give_up);
  assign out_info  = info_q[rd];
  assign out_y     = y_q[rd];
  assign out_h     = h_q[rd];
  assign out_yp    = head_paired_a ? yp_q[rd] : head_b ? a_y_q : 32'd0;
  assign out_h2p   = head_paired_a ? h2p_q[rd] : head_b ? a_h2_q : 32'd0;
  assign out_sign  = head_paired_a ? SIGN_PLUS : head_b ? SIGN_MINUS : SIGN_NONE;
  assign out_split = head_a || split_q[rd];

endmodule
