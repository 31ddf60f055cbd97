// ============================================================================
// bol_ram_sp.v : single-port RAM wrapper
// ============================================================================
module bol_ram_sp #(
    parameter DEPTH = 1024,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam AW = $clog2(DEPTH);
  localparam BITS = DEPTH * WIDTH;
  localparam USE_MACRO = (BITS > 4096);
  localparam SMALL = (DEPTH <= 256);
  localparam M_DEPTH = SMALL ? 256 : 2048;
  localparam M_WIDTH = SMALL ? 32 : 39;
  localparam M_AW = SMALL ? 8 : 11;
  localparam N_ROW = (DEPTH + M_DEPTH - 1) / M_DEPTH;
  localparam N_COL = (WIDTH + M_WIDTH - 1) / M_WIDTH;
  localparam ROW_W = (N_ROW > 1) ? $clog2(N_ROW) : 1;

  generate
    if (USE_MACRO) begin : g_macro
      wire [N_COL*M_WIDTH-1:0] wdata_pad;
      wire [         M_AW-1:0] addr_low;
      wire [        ROW_W-1:0] addr_row;
      reg  [        ROW_W-1:0] row_q;
      wire [N_COL*M_WIDTH-1:0] row_data  [0:N_ROW-1];

      assign wdata_pad = {{(N_COL * M_WIDTH - WIDTH) {1'b0}}, wdata};

      if (N_ROW > 1) begin : g_rows
        assign addr_low = addr[M_AW-1:0];
        assign addr_row = addr[AW-1:M_AW];
      end else begin : g_one_row
        assign addr_low = {{(M_AW - AW) {1'b0}}, addr};
        assign addr_row = 1'b0;
      end

      // read row select, registered with the macro output
      always @(posedge clk) begin
        if (ce && !we) row_q <= addr_row;
      end

      genvar row, col;
      for (row = 0; row < N_ROW; row = row + 1) begin : g_row
        wire row_ce = ce && (addr_row == row);
        for (col = 0; col < N_COL; col = col + 1) begin : g_col
          if (SMALL) begin : g_256
            fakeram7_256x32 u_mem (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(addr_low),
                .wd_in  (wdata_pad[col*M_WIDTH+:M_WIDTH]),
                .rd_out (row_data[row][col*M_WIDTH+:M_WIDTH])
            );
          end else begin : g_2048
            fakeram7_2048x39 u_mem (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(addr_low),
                .wd_in  (wdata_pad[col*M_WIDTH+:M_WIDTH]),
                .rd_out (row_data[row][col*M_WIDTH+:M_WIDTH])
            );
          end
        end
      end

      // row select as an AND-OR mux, so a row count that is not a power of
      // two leaves no out-of-range read
      // Pad bits of the last macro column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      reg [N_COL*M_WIDTH-1:0] rdata_row;
      /* verilator lint_on UNUSEDSIGNAL */
      integer sel;

      always @(*) begin
        rdata_row = {N_COL * M_WIDTH{1'b0}};
        for (sel = 0; sel < N_ROW; sel = sel + 1) begin
          if (row_q == sel[ROW_W-1:0]) rdata_row = rdata_row | row_data[sel];
        end
      end

      assign rdata = rdata_row[WIDTH-1:0];

    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      // A depth that is not a power of two reads zero past its end. The
      // bound stands in each access, where elaboration sees it.
      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            if ({1'b0, addr} < DEPTH[AW:0]) mem[addr] <= wdata;
          end else begin
            rdata_q <= ({1'b0, addr} < DEPTH[AW:0]) ? mem[addr] : {WIDTH{1'b0}};
          end
        end
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
