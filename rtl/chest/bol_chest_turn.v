// ============================================================================
// bol_chest_turn.v : column turn to the delay centre
// ============================================================================
module bol_chest_turn (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire        [15:0] step,
    input  wire               in_valid,
    output wire               in_pop,
    input  wire signed [15:0] in_re,
    input  wire signed [15:0] in_im,
    input  wire               in_last,
    output wire               out_valid,
    input  wire               out_pop,
    output wire signed [15:0] out_re,
    output wire signed [15:0] out_im,
    output wire               out_last
);

  localparam DEPTH = 8;
  localparam AW = 3;
  localparam WORD_W = 33;

  // --------------------------------------------------------------------------
  // Prefetch against the queue credit
  // --------------------------------------------------------------------------
  reg  [AW:0] inflight_q;
  reg  [AW:0] count_q;
  reg  [15:0] angle_q;

  wire        credit_ok = (inflight_q + count_q) < DEPTH;
  wire        take = in_valid && credit_ok;
  wire        rot_valid;
  wire        push = rot_valid;
  wire        pop = out_pop && (count_q != 0);

  assign in_pop = take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= {(AW + 1) {1'b0}};
      count_q    <= {(AW + 1) {1'b0}};
      angle_q    <= 16'd0;
    end else begin
      inflight_q <= inflight_q + {{AW{1'b0}}, take} - {{AW{1'b0}}, push};
      count_q    <= count_q + {{AW{1'b0}}, push} - {{AW{1'b0}}, pop};
      if (start) angle_q <= 16'd0;
      else if (take) angle_q <= angle_q + step;
    end
  end

  // --------------------------------------------------------------------------
  // Rotation
  // --------------------------------------------------------------------------
  wire signed [15:0] rot_re;
  wire signed [15:0] rot_im;
  wire               rot_last;

  bol_chest_rot #(
      .USER_W(1)
  ) u_rot (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take),
      .in_re    (in_re),
      .in_im    (in_im),
      .in_angle (angle_q),
      .in_user  (in_last),
      .out_valid(rot_valid),
      .out_re   (rot_re),
      .out_im   (rot_im),
      .out_user (rot_last)
  );

  // --------------------------------------------------------------------------
  // Queue
  // --------------------------------------------------------------------------
  reg [WORD_W-1:0] queue_q[0:DEPTH-1];
  reg [    AW-1:0] wr_q;
  reg [    AW-1:0] rd_q;

  always @(posedge clk) begin
    if (push) queue_q[wr_q] <= {rot_last, rot_im, rot_re};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q <= {AW{1'b0}};
      rd_q <= {AW{1'b0}};
    end else begin
      if (push) wr_q <= wr_q + 1'b1;
      if (pop) rd_q <= rd_q + 1'b1;
    end
  end

  wire [WORD_W-1:0] head = queue_q[rd_q];

  assign out_valid = (count_q != 0);
  assign out_re    = head[15:0];
  assign out_im    = head[31:16];
  assign out_last  = head[32];

endmodule
