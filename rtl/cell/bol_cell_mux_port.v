// ============================================================================
// bol_cell_mux_port.v : round-robin arbiter and output register
// ============================================================================
module bol_cell_mux_port #(
    parameter NCH = 2
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [   NCH-1:0] in_valid,
    output wire [   NCH-1:0] in_take,
    input  wire [NCH*48-1:0] in_data,
    input  wire [NCH*48-1:0] in_user,
    input  wire [   NCH-1:0] in_last,
    output reg               tvalid,
    input  wire              tready,
    output reg  [      47:0] tdata,
    output reg  [      47:0] tuser,
    output reg  [       1:0] tid,
    output reg               tlast
);

  // ==========================================================================
  // Round-robin grant
  // ==========================================================================
  // The search starts at the channel after the last one served, so every
  // channel with a beat is served within NCH cells.
  // inputs widened to the largest build
  reg [     3:0] valid_all;
  reg [4*48-1:0] data_all;
  reg [4*48-1:0] user_all;
  reg [     3:0] last_all;

  always @(*) begin
    valid_all            = 4'd0;
    data_all             = {4 * 48{1'b0}};
    user_all             = {4 * 48{1'b0}};
    last_all             = 4'd0;
    valid_all[NCH-1:0]   = in_valid;
    data_all[NCH*48-1:0] = in_data;
    user_all[NCH*48-1:0] = in_user;
    last_all[NCH-1:0]    = in_last;
  end

  reg     [1:0] last_q;
  reg     [1:0] grant;
  reg           grant_valid;
  reg     [2:0] candidate;
  integer       step;

  always @(*) begin
    grant       = 2'd0;
    grant_valid = 1'b0;
    for (step = NCH; step >= 1; step = step - 1) begin
      candidate = {1'b0, last_q} + step[2:0];
      if (candidate >= NCH[2:0]) candidate = candidate - NCH[2:0];
      if (valid_all[candidate[1:0]]) begin
        grant       = candidate[1:0];
        grant_valid = 1'b1;
      end
    end
  end

  wire load = grant_valid && (!tvalid || tready);

  genvar ch;
  generate
    for (ch = 0; ch < NCH; ch = ch + 1) begin : g_take
      assign in_take[ch] = load && (grant == ch);
    end
  endgenerate

  // ==========================================================================
  // Output register
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
      last_q <= 2'd0;
    end else begin
      if (load) begin
        tvalid <= 1'b1;
        last_q <= grant;
      end else if (tready) begin
        tvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tdata <= 48'd0;
      tuser <= 48'd0;
      tid   <= 2'd0;
      tlast <= 1'b0;
    end else if (load) begin
      tdata <= data_all[grant*48+:48];
      tuser <= user_all[grant*48+:48];
      tid   <= grant;
      tlast <= last_all[grant];
    end
  end

endmodule
