// ============================================================================
// bol_fv_fft_sched.sv : proof harness for the FFT job scheduler
// ============================================================================
module bol_fv_fft_sched #(
    parameter NCH = 2,
    parameter WAIT_MAX = 2,
    parameter MODE = 0
) (
    input wire                clk,
    input wire                rst_n,
    input wire [     NCH-1:0] p1_job_valid,
    input wire [NCH*12-1:0]   p1_job_field,
    input wire [     NCH-1:0] dat_job_valid,
    input wire [NCH*12-1:0]   dat_job_field,
    input wire [     NCH-1:0] cir_job_valid,
    input wire [NCH*12-1:0]   cir_job_field,
    input wire [     NCH-1:0] p1_room,
    input wire [     NCH-1:0] dat_room,
    input wire [     NCH-1:0] cir_room,
    input wire [     NCH-1:0] ch_flush,
    input wire [         1:0] slot_act,
    input wire                fin_valid,
    input wire                fin_slot,
    input wire                fin_drop,
    input wire                eng_busy,
    input wire [         1:0] watch_ch,
    input wire [         1:0] watch_kind
);

  `include "bol_defs.vh"

  localparam NE = 3 * NCH;
  localparam MODE_SAFETY = 0;
  localparam MODE_WAIT = 1;
  localparam MODE_WAIT_STEADY = 2;
  localparam MODE_SLOT = 3;

  // ==========================================================================
  // Requests
  // ==========================================================================
  // Only the size, budget and a job number are driven. Every other tag bit is
  // zero, because the queue stores the tag as one word.
  wire [NCH*JT_W-1:0] p1_job_tag;
  wire [NCH*JT_W-1:0] dat_job_tag;
  wire [NCH*JT_W-1:0] cir_job_tag;

  genvar r;
  generate
    for (r = 0; r < NCH; r = r + 1) begin : g_req
      assign p1_job_tag[r*JT_W+:JT_W] = tag_of(p1_job_field[r*12+:12]);
      assign dat_job_tag[r*JT_W+:JT_W] = tag_of(dat_job_field[r*12+:12]);
      assign cir_job_tag[r*JT_W+:JT_W] = tag_of(cir_job_field[r*12+:12]);
    end
  endgenerate

  function [JT_W-1:0] tag_of;
    input [11:0] field;
    begin
      tag_of = {JT_W{1'b0}};
      tag_of[JT_LOG2_LSB+:4] = field[3:0];
      tag_of[JT_BUDGET_LSB+:4] = field[7:4];
      tag_of[JT_FRM_LSB+:4] = field[11:8];
    end
  endfunction

  wire [NCH-1:0] p1_job_ready;
  wire [NCH-1:0] dat_job_ready;
  wire [NCH-1:0] cir_job_ready;
  wire launch_valid;
  wire launch_slot;
  wire [JT_W-1:0] launch_tag;
  wire [1:0] abort;
  wire small_wait;
  wire fft_ev_deadline;
  wire [CH_W-1:0] fft_ev_ch;
  wire [STAT_W-1:0] fft_stat;

  bol_fft_sched #(
      .NCH(NCH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .p1_job_valid   (p1_job_valid),
      .p1_job_ready   (p1_job_ready),
      .p1_job_tag     (p1_job_tag),
      .dat_job_valid  (dat_job_valid),
      .dat_job_ready  (dat_job_ready),
      .dat_job_tag    (dat_job_tag),
      .cir_job_valid  (cir_job_valid),
      .cir_job_ready  (cir_job_ready),
      .cir_job_tag    (cir_job_tag),
      .p1_room        (p1_room),
      .dat_room       (dat_room),
      .dat_empty      (dat_room),
      .dat_break      (),
      .cir_room       (cir_room),
      .ch_flush       (ch_flush),
      .slot_act       (slot_act),
      .fin_valid      (fin_valid),
      .fin_slot       (fin_slot),
      .fin_drop       (fin_drop),
      .eng_busy       (eng_busy),
      .launch_valid   (launch_valid),
      .launch_slot    (launch_slot),
      .launch_tag     (launch_tag),
      .abort          (abort),
      .small_wait     (small_wait),
      .fft_ev_deadline(fft_ev_deadline),
      .fft_ev_ch      (fft_ev_ch),
      .fft_stat       (fft_stat)
  );

  // ==========================================================================
  // Start in reset, watched channel and kind
  // ==========================================================================
  reg init_q = 1'b1;
  reg [1:0] watch_ch_q;
  reg [1:0] watch_kind_q;
  always @(posedge clk) begin
    init_q       <= 1'b0;
    watch_ch_q   <= watch_ch;
    watch_kind_q <= watch_kind;
  end

  always @(*) begin
    if (init_q) assume (!rst_n);
    assume (watch_ch < NCH);
    assume (watch_kind < 2'd3);
    if (!init_q) assume ((watch_ch == watch_ch_q) && (watch_kind == watch_kind_q));
  end

  wire [2:0] watch_entry = watch_kind * NCH + watch_ch;

  // ==========================================================================
  // Engine slots as the engine sees them
  // ==========================================================================
  // The engine finishes only a job it was given.
  reg [1:0] slot_run_q;
  reg [CH_W-1:0] slot_ch_q[0:1];
  reg [KIND_W-1:0] slot_kind_q[0:1];

  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_run_q <= 2'b00;
      for (k = 0; k < 2; k = k + 1) begin
        slot_ch_q[k]   <= {CH_W{1'b0}};
        slot_kind_q[k] <= {KIND_W{1'b0}};
      end
    end else begin
      for (k = 0; k < 2; k = k + 1) begin
        if (abort[k] || (fin_valid && (fin_slot == k[0]))) slot_run_q[k] <= 1'b0;
      end
      if (launch_valid) begin
        slot_run_q[launch_slot]  <= 1'b1;
        slot_ch_q[launch_slot]   <= launch_tag[JT_CH_LSB+:CH_W];
        slot_kind_q[launch_slot] <= launch_tag[JT_KIND_LSB+:KIND_W];
      end
    end
  end

  always @(*) begin
    if (!init_q && rst_n && fin_valid) assume (slot_run_q[fin_slot] && !launch_valid);
  end

  // ==========================================================================
  // Reference queue of the watched channel and kind
  // ==========================================================================
  wire [NE-1:0] req_valid = {cir_job_valid, dat_job_valid, p1_job_valid};
  wire [NE-1:0] req_ready = {cir_job_ready, dat_job_ready, p1_job_ready};
  wire [NE*JT_W-1:0] req_tag = {cir_job_tag, dat_job_tag, p1_job_tag};

  wire accept = req_valid[watch_entry] && req_ready[watch_entry];
  reg [JT_W-1:0] accept_tag;
  always @(*) begin
    accept_tag = req_tag[watch_entry*JT_W+:JT_W];
    accept_tag[JT_CH_LSB+:CH_W] = watch_ch;
    accept_tag[JT_KIND_LSB+:KIND_W] = watch_kind;
  end

  wire launch_watch = launch_valid && (launch_tag[JT_CH_LSB+:CH_W] == watch_ch) &&
       (launch_tag[JT_KIND_LSB+:KIND_W] == watch_kind);
  wire flush_watch = ch_flush[watch_ch];
  wire launch_small = (launch_tag[JT_KIND_LSB+:KIND_W] == KIND_P1) ||
       (launch_tag[JT_LOG2_LSB+:4] <= 4'd12);

  reg [1:0] count_q;
  reg [JT_W-1:0] ref_q[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 2'd0;
    end else if (flush_watch) begin
      count_q <= 2'd0;
    end else begin
      case ({accept, launch_watch})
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

  // a job of the watched channel and kind in a slot
  wire running = (slot_run_q[0] && (slot_ch_q[0] == watch_ch) && (slot_kind_q[0] == watch_kind)) ||
       (slot_run_q[1] && (slot_ch_q[1] == watch_ch) && (slot_kind_q[1] == watch_kind));

  // ==========================================================================
  // Bounded wait of an eligible job beside a free slot
  // ==========================================================================
  wire watch_ok = dut.ent_ok[watch_entry];
  wire watch_class = dut.ent_small[watch_entry];
  wire slot_free = !slot_act[watch_class] && !dut.sr_busy[watch_class];
  reg [4:0] wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_q <= 5'd0;
    else if (watch_ok && slot_free) wait_q <= wait_q + 1'b1;
    else wait_q <= 5'd0;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(*) begin
    if (!init_q && rst_n) begin
      // nothing duplicated, nothing reordered, tag carried whole
      if ((MODE == MODE_SAFETY) && launch_watch) begin
        launch_queued : assert (count_q != 2'd0);
        launch_in_order : assert (launch_tag == ref_q[0]);
        no_overtake : assert (!running);
      end
      if (MODE == MODE_SAFETY) begin
        queue_bound : assert (count_q <= 2'd1 || (count_q == 2'd2 && dut.launch_q));

        // nothing lost: a queued job sits in its entry or is on its way out
        if (count_q != 2'd0) kept : assert (dut.q_valid[watch_entry] || dut.launch_q);
        if (dut.q_valid[watch_entry]) queued_known : assert (count_q != 2'd0);
      end

      // a job goes to the slot of its size class
      if ((MODE == MODE_SLOT) && launch_valid) slot_class : assert (launch_slot == launch_small);

      // progress
      if ((MODE == MODE_WAIT) || (MODE == MODE_WAIT_STEADY)) started_in_time : assert (wait_q <= WAIT_MAX);
    end
  end

  // ==========================================================================
  // Helpers for induction
  // ==========================================================================
  // The reference count splits into the queue entry and a launch in flight,
  // and the harness slots trail the scheduler's slot records by one cycle.
  wire in_flight = dut.launch_q && (dut.sr_ch[dut.launch_slot] == watch_ch) &&
       (dut.sr_kind[dut.launch_slot] == watch_kind);
  wire [1:0] split = {1'b0, dut.q_valid[watch_entry]} + {1'b0, in_flight};
  wire [JT_W-1:0] entry_tag = dut.q_tag[watch_entry];

  always @(*) begin
    if ((MODE == MODE_SAFETY) && !init_q && rst_n) begin
      count_split : assert (count_q == split);
      if (dut.q_valid[watch_entry])
        entry_holds : assert (entry_tag == ref_q[count_q[1]]);
      if (in_flight) flight_holds : assert (launch_tag == ref_q[0]);
      if (dut.launch_q) flight_slot : assert (dut.sr_busy[dut.launch_slot]);
      if (slot_run_q[0]) begin
        slot0_match : assert (dut.sr_busy[0] && (dut.sr_ch[0] == slot_ch_q[0]) &&
                              (dut.sr_kind[0] == slot_kind_q[0]));
      end
      if (slot_run_q[1]) begin
        slot1_match : assert (dut.sr_busy[1] && (dut.sr_ch[1] == slot_ch_q[1]) &&
                              (dut.sr_kind[1] == slot_kind_q[1]));
      end
      if (dut.launch_q) flight_fresh : assert (!slot_run_q[dut.launch_slot]);
      if (dut.launch_q) begin
        flight_fields : assert ((launch_tag[JT_CH_LSB+:CH_W] == dut.sr_ch[dut.launch_slot]) &&
                                (launch_tag[JT_KIND_LSB+:KIND_W] == dut.sr_kind[dut.launch_slot]));
      end
    end
  end

  genvar q;
  generate
    for (q = 0; q < NE; q = q + 1) begin : g_entry
      always @(*) begin
        if ((MODE == MODE_SAFETY) && !init_q && rst_n && dut.q_valid[q]) begin
          entry_fields : assert ((dut.q_tag[q][JT_CH_LSB+:CH_W] == q % NCH) &&
                                 (dut.q_tag[q][JT_KIND_LSB+:KIND_W] == q / NCH));
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Steady destinations
  // ==========================================================================
  // With MODE_WAIT_STEADY no room bit falls while its entry is queued and no
  // channel is flushed, so an entry offered at the end of a round is still
  // eligible when it is launched.
  wire [NE-1:0] room_now = {cir_room, dat_room, p1_room};
  reg  [NE-1:0] room_q;
  reg  [NE-1:0] queued_q;
  always @(posedge clk) begin
    room_q   <= room_now;
    queued_q <= dut.q_valid;
  end

  always @(*) begin
    if ((MODE == MODE_WAIT_STEADY) && !init_q && rst_n) begin
      assume (ch_flush == {NCH{1'b0}});
      assume (((room_q & queued_q & dut.q_valid) & ~room_now) == {NE{1'b0}});
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always @(*) begin
    if (!init_q && rst_n) begin
      launched : cover (launch_watch && (count_q == 2'd1));
      queued_behind : cover (accept && in_flight);
      longest_wait : cover (wait_q == WAIT_MAX);
    end
  end

endmodule
