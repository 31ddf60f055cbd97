// ============================================================================
// bol_fv_fft_sched_sva.sv : scheduler properties as concurrent assertions
// ============================================================================
module bol_fv_fft_sched_sva #(
    parameter NCH = 2,
    parameter JT_W = 184,
    parameter WAIT_MAX = 2
) (
    input wire                clk,
    input wire                rst_n,
    input wire [3*NCH-1:0]    req_valid,
    input wire [3*NCH-1:0]    req_ready,
    input wire [3*NCH*JT_W-1:0] req_tag,
    input wire [    NCH-1:0]  ch_flush,
    input wire [        1:0]  slot_act,
    input wire                fin_valid,
    input wire                fin_slot,
    input wire                launch_valid,
    input wire                launch_slot,
    input wire [   JT_W-1:0]  launch_tag,
    input wire [        1:0]  abort,
    input wire                launch_q,
    input wire [3*NCH-1:0]    q_valid,
    input wire [3*NCH-1:0]    ent_ok,
    input wire [3*NCH-1:0]    ent_small,
    input wire [        1:0]  sr_busy
);

  localparam NE = 3 * NCH;

  // ==========================================================================
  // Slots as the engine sees them
  // ==========================================================================
  logic [1:0] slot_run_q;
  logic [1:0] slot_ch_q[2];
  logic [1:0] slot_kind_q[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_run_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (abort[k] || (fin_valid && (fin_slot == k[0]))) slot_run_q[k] <= 1'b0;
      end
      if (launch_valid) begin
        slot_run_q[launch_slot]  <= 1'b1;
        slot_ch_q[launch_slot]   <= launch_tag[1:0];
        slot_kind_q[launch_slot] <= launch_tag[3:2];
      end
    end
  end

  // a job goes to the slot of its size class
  wire launch_small = (launch_tag[3:2] == 2'd0) || (launch_tag[7:4] <= 4'd12);
  slot_class : assert property (@(posedge clk) disable iff (!rst_n)
      launch_valid |-> launch_slot == launch_small);

  // ==========================================================================
  // Per channel and kind
  // ==========================================================================
  genvar e;
  generate
    for (e = 0; e < NE; e = e + 1) begin : g_entry
      localparam [1:0] CH = 2'(e % NCH);
      localparam [1:0] KIND = 2'(e / NCH);

      wire accept = req_valid[e] && req_ready[e];
      wire launch = launch_valid && (launch_tag[1:0] == CH) && (launch_tag[3:2] == KIND);
      wire flush = ch_flush[CH];
      wire [JT_W-1:0] accept_tag = {req_tag[e*JT_W+4+:JT_W-4], KIND, CH};

      logic [1:0] count_q;
      logic [JT_W-1:0] ref_q[2];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) count_q <= '0;
        else if (flush) count_q <= '0;
        else begin
          case ({accept, launch})
            2'b10: begin
              count_q <= count_q + 1'b1;
              ref_q[count_q[0]] <= accept_tag;
            end
            2'b01: begin
              count_q  <= count_q - 1'b1;
              ref_q[0] <= ref_q[1];
            end
            2'b11: begin
              if (count_q == 2'd1) ref_q[0] <= accept_tag;
              else begin
                ref_q[0] <= ref_q[1];
                ref_q[1] <= accept_tag;
              end
            end
            default: ;
          endcase
        end
      end

      wire running = (slot_run_q[0] && (slot_ch_q[0] == CH) && (slot_kind_q[0] == KIND)) ||
           (slot_run_q[1] && (slot_ch_q[1] == CH) && (slot_kind_q[1] == KIND));
      wire waiting = ent_ok[e] && !slot_act[ent_small[e]] && !sr_busy[ent_small[e]];

      launch_queued : assert property (@(posedge clk) disable iff (!rst_n)
          launch |-> count_q != '0);
      launch_in_order : assert property (@(posedge clk) disable iff (!rst_n)
          launch |-> launch_tag == ref_q[0]);
      no_overtake : assert property (@(posedge clk) disable iff (!rst_n) launch |-> !running);
      queue_bound : assert property (@(posedge clk) disable iff (!rst_n)
          count_q <= 2'd1 || (count_q == 2'd2 && launch_q));
      kept : assert property (@(posedge clk) disable iff (!rst_n)
          count_q != '0 |-> q_valid[e] || launch_q);
      queued_known : assert property (@(posedge clk) disable iff (!rst_n)
          q_valid[e] |-> count_q != '0);
      started_in_time : assert property (@(posedge clk) disable iff (!rst_n)
          waiting [* WAIT_MAX + 1] |-> 1'b0);
    end
  endgenerate

endmodule

bind bol_fft_sched bol_fv_fft_sched_sva #(
    .NCH (NCH),
    .JT_W(JT_W)
) u_fv_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .req_valid   (req_valid),
    .req_ready   (ent_ready),
    .req_tag     (req_tag),
    .ch_flush    (ch_flush),
    .slot_act    (slot_act),
    .fin_valid   (fin_valid),
    .fin_slot    (fin_slot),
    .launch_valid(launch_valid),
    .launch_slot (launch_slot),
    .launch_tag  (launch_tag),
    .abort       (abort),
    .launch_q    (launch_q),
    .q_valid     (q_valid),
    .ent_ok      (ent_ok),
    .ent_small   (ent_small),
    .sr_busy     (sr_busy)
);
