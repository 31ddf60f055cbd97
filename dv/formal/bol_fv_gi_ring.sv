// ============================================================================
// bol_fv_gi_ring.sv : proof harness for the ring read port
// ============================================================================
module bol_fv_gi_ring #(
    parameter MAX_FFT_LOG2 = 4
) (
    input wire        clk,
    input wire        rst_n,
    input wire        wr_valid,
    input wire [31:0] wr_sidx,
    input wire [23:0] wr_data,
    input wire        mr_req,
    input wire [31:0] mr_sidx,
    input wire        rr_req,
    input wire [31:0] rr_sidx,
    input wire [MAX_FFT_LOG2:0] watch
);

  `include "bol_defs.vh"

  localparam WORD_AW = MAX_FFT_LOG2 - 1;
  localparam IDX_W = WORD_AW + 2;
  localparam SMP = 24;

  wire        mr_gnt;
  wire        mr_valid;
  wire [23:0] mr_data;
  wire        rr_gnt;
  wire        rr_valid;
  wire [95:0] rr_data;
  wire [31:0] widx;

  bol_gi_ring #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wr_valid),
      .wr_sidx (wr_sidx),
      .wr_data (wr_data),
      .mr_req  (mr_req),
      .mr_sidx (mr_sidx),
      .mr_gnt  (mr_gnt),
      .mr_valid(mr_valid),
      .mr_data (mr_data),
      .rr_req  (rr_req),
      .rr_sidx (rr_sidx),
      .rr_gnt  (rr_gnt),
      .rr_valid(rr_valid),
      .rr_data (rr_data),
      .widx    (widx)
  );

  // ==========================================================================
  // Start in reset
  // ==========================================================================
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_n);
  end

  // ==========================================================================
  // Watched ring slot
  // ==========================================================================
  // the solver picks the slot, which then stays fixed
  reg [IDX_W-1:0] watch_q;
  always @(posedge clk) watch_q <= watch;

  always @(*) begin
    if (!init_q) assume (watch == watch_q);
  end

  reg              written_q;
  reg [   SMP-1:0] value_q;

  always @(posedge clk) begin
    if (init_q) written_q <= 1'b0;
    else if (wr_valid && (wr_sidx[IDX_W-1:0] == watch)) begin
      written_q <= 1'b1;
      value_q   <= wr_data;
    end
  end

  // lane of the watched slot in a read from start
  wire [31:0] rd_start = mr_gnt ? mr_sidx : rr_sidx;
  wire [IDX_W-1:0] lane_full = watch - rd_start[IDX_W-1:0];
  wire hit = (lane_full < 4);

  // ==========================================================================
  // Reference pipeline, RING_RD_LAT stages
  // ==========================================================================
  reg [RING_RD_LAT-1:0] mr_pipe_q;
  reg [RING_RD_LAT-1:0] rr_pipe_q;
  reg [RING_RD_LAT-1:0] hit_pipe_q;
  reg [            1:0] lane_pipe_q [0:RING_RD_LAT-1];
  reg [        SMP-1:0] value_pipe_q[0:RING_RD_LAT-1];

  integer s;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mr_pipe_q  <= {RING_RD_LAT{1'b0}};
      rr_pipe_q  <= {RING_RD_LAT{1'b0}};
      hit_pipe_q <= {RING_RD_LAT{1'b0}};
    end else begin
      mr_pipe_q  <= {mr_pipe_q[RING_RD_LAT-2:0], mr_gnt};
      rr_pipe_q  <= {rr_pipe_q[RING_RD_LAT-2:0], rr_gnt};
      hit_pipe_q <= {hit_pipe_q[RING_RD_LAT-2:0], (mr_gnt || rr_gnt) && hit && written_q};
    end
  end

  always @(posedge clk) begin
    lane_pipe_q[0]  <= lane_full[1:0];
    value_pipe_q[0] <= value_q;
    for (s = 1; s < RING_RD_LAT; s = s + 1) begin
      lane_pipe_q[s]  <= lane_pipe_q[s-1];
      value_pipe_q[s] <= value_pipe_q[s-1];
    end
  end

  wire mr_due = mr_pipe_q[RING_RD_LAT-1];
  wire rr_due = rr_pipe_q[RING_RD_LAT-1];
  wire hit_due = hit_pipe_q[RING_RD_LAT-1];
  wire [1:0] lane_due = lane_pipe_q[RING_RD_LAT-1];
  wire [SMP-1:0] value_due = value_pipe_q[RING_RD_LAT-1];

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(*) begin
    if (!init_q && rst_n) begin
      // grants
      mr_no_write : assert (!mr_gnt || !wr_valid);
      rr_no_write : assert (!rr_gnt || !wr_valid);
      one_read : assert (!(mr_gnt && rr_gnt));

      // data exactly RING_RD_LAT cycles after the grant
      mr_latency : assert (mr_valid == mr_due);
      rr_latency : assert (rr_valid == rr_due);
      if (mr_due && hit_due && (lane_due == 2'd0)) mr_sample : assert (mr_data == value_due);
      if (rr_due && hit_due) rr_sample : assert (rr_data[lane_due*SMP+:SMP] == value_due);
    end
  end

  // ==========================================================================
  // Helpers for induction
  // ==========================================================================
  // The flop model of the bank RAM holds the watched slot, and the first
  // pipeline stage holds it in the bank's read register.
  reg [SMP-1:0] bank_word;
  reg [SMP-1:0] bank_read;
  always @(*) begin
    case (watch[1:0])
      2'd0: begin
        bank_word = dut.g_bank[0].u_bank.g_flops.mem[watch[IDX_W-1:2]];
        bank_read = dut.g_bank[0].u_bank.g_flops.rdata_q;
      end
      2'd1: begin
        bank_word = dut.g_bank[1].u_bank.g_flops.mem[watch[IDX_W-1:2]];
        bank_read = dut.g_bank[1].u_bank.g_flops.rdata_q;
      end
      2'd2: begin
        bank_word = dut.g_bank[2].u_bank.g_flops.mem[watch[IDX_W-1:2]];
        bank_read = dut.g_bank[2].u_bank.g_flops.rdata_q;
      end
      default: begin
        bank_word = dut.g_bank[3].u_bank.g_flops.mem[watch[IDX_W-1:2]];
        bank_read = dut.g_bank[3].u_bank.g_flops.rdata_q;
      end
    endcase
  end

  always @(*) begin
    if (!init_q) begin
      if (written_q) ram_holds : assert (bank_word == value_q);
      if (rst_n) begin
        mr_stage : assert (dut.rd_mr_q == mr_pipe_q[0]);
        rr_stage : assert (dut.rd_rr_q == rr_pipe_q[0]);
        if (hit_pipe_q[0]) begin
          read_holds : assert (bank_read == value_pipe_q[0]);
          lane_holds : assert (dut.rd_lane_q + lane_pipe_q[0] == watch[1:0]);
        end
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always @(*) begin
    if (!init_q && rst_n) begin
      rr_checked : cover (rr_due && hit_due && (lane_due == 2'd3));
      mr_checked : cover (mr_due && hit_due && (lane_due == 2'd0));
    end
  end

endmodule
