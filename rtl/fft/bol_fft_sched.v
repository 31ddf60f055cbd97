// ============================================================================
// bol_fft_sched.v : job queue and earliest-deadline-first scheduler
// ============================================================================
`include "bol_ports.vh"

module bol_fft_sched #(
    parameter NCH       = 2,
    parameter TAG_W     = `BOL_TAG_W,
    parameter CHANNEL_W = 2,
    parameter STATUS_W  = 64
) (
    input wire clk,
    input wire rst_n,

    // requests
    input  wire [      NCH-1:0] p1_job_valid,
    output wire [      NCH-1:0] p1_job_ready,
    input  wire [NCH*TAG_W-1:0] p1_job_tag,
    input  wire [      NCH-1:0] dat_job_valid,
    output wire [      NCH-1:0] dat_job_ready,
    input  wire [NCH*TAG_W-1:0] dat_job_tag,
    input  wire [      NCH-1:0] cir_job_valid,
    output wire [      NCH-1:0] cir_job_ready,
    input  wire [NCH*TAG_W-1:0] cir_job_tag,
    input  wire [      NCH-1:0] p1_room,
    input  wire [      NCH-1:0] dat_room,
    input  wire [      NCH-1:0] dat_empty,
    input  wire [      NCH-1:0] cir_room,
    input  wire [      NCH-1:0] ch_flush,
    output reg  [      NCH-1:0] dat_break,

    // engine slots
    input  wire [      1:0] slot_act,
    input  wire             fin_valid,
    input  wire             fin_slot,
    input  wire             fin_drop,
    input  wire             eng_busy,
    output wire             launch_valid,
    output reg              launch_slot,
    output reg  [TAG_W-1:0] launch_tag,
    output wire [      1:0] abort,
    output reg              small_wait,

    // events and status
    output reg                  fft_ev_deadline,
    output reg  [CHANNEL_W-1:0] fft_ev_ch,
    output wire [ STATUS_W-1:0] fft_stat
);

  `include "bol_defs.vh"

  localparam NE = 3 * NCH;
  localparam NKIND = 3;
  localparam EW = (NE > 1) ? $clog2(NE) : 1;
  localparam integer LAST_ENTRY = NE - 1;
  localparam [EW-1:0] NE_LAST = LAST_ENTRY[EW-1:0];
  localparam SMALL_LOG2 = 12;
  localparam CNT_W = 16;

  // ==========================================================================
  // Queue
  // ==========================================================================
  // Entry kind * NCH + channel holds the job of that channel and kind. An
  // entry keeps its accept cycle, and its deadline is that cycle plus the
  // budget of its stored tag, so no sum starts at a port.
  reg  [     NE-1:0] q_valid;
  reg  [   JT_W-1:0] q_tag          [0:NE-1];
  reg  [       31:0] q_stamp        [0:NE-1];
  reg  [       31:0] now;

  wire [     NE-1:0] req_valid;
  wire [NE*JT_W-1:0] req_tag;
  wire [     NE-1:0] ent_room;
  wire [     NE-1:0] ent_flush;
  wire [     NE-1:0] ent_ready;
  wire [    NCH-1:0] dat_break_room;
  wire [    NCH-1:0] dat_break_wait;

  assign req_valid = {cir_job_valid, dat_job_valid, p1_job_valid};
  assign req_tag = {cir_job_tag, dat_job_tag, p1_job_tag};
  assign ent_room = {cir_room, dat_break_room, p1_room};
  assign ent_flush = {ch_flush, ch_flush, ch_flush};
  assign ent_ready = ~q_valid & ~ent_flush;

  assign p1_job_ready = ent_ready[0*NCH+:NCH];
  assign dat_job_ready = ent_ready[1*NCH+:NCH];
  assign cir_job_ready = ent_ready[2*NCH+:NCH];

  function flush_of;
    input [NCH-1:0] flush;
    input [CH_W-1:0] ch;
    integer c;
    begin
      flush_of = 1'b0;
      for (c = 0; c < NCH; c = c + 1) if (ch == c[CH_W-1:0]) flush_of = flush[c];
    end
  endfunction

  // slot records
  reg [       1:0] sr_busy;
  reg [  CH_W-1:0] sr_ch      [0:1];
  reg [KIND_W-1:0] sr_kind    [0:1];
  reg [      31:0] sr_deadline[0:1];

  // A launch still in flight to the engine is cancelled by a flush of its
  // channel in the same cycle.
  reg              launch_q;

  assign launch_valid = launch_q && !flush_of(ch_flush, sr_ch[launch_slot]);
  assign abort[0] = (slot_act[0] || (launch_q && !launch_slot)) && flush_of(ch_flush, sr_ch[0]);
  assign abort[1] = (slot_act[1] || (launch_q && launch_slot)) && flush_of(ch_flush, sr_ch[1]);

  wire [1:0] slot_free = ~slot_act & ~sr_busy;

  // ==========================================================================
  // Data job after a break
  // ==========================================================================
  // A data job that carries JT_DISC breaks the symbol sequence, so it waits
  // for an empty data delay, and the symbols still waiting there are
  // released meanwhile. Otherwise its pilots could overwrite an observation
  // that a waiting symbol still reads.
  genvar gb;
  generate
    for (gb = 0; gb < NCH; gb = gb + 1) begin : g_break
      localparam integer E = NCH + gb;
      localparam [CH_W-1:0] CH = gb;

      wire dat_running = (sr_busy[0] && (sr_ch[0] == CH) && (sr_kind[0] == KIND_DATA)) ||
          (sr_busy[1] && (sr_ch[1] == CH) && (sr_kind[1] == KIND_DATA));

      assign dat_break_room[gb] = q_tag[E][JT_DISC_LSB] ? dat_empty[gb] : dat_room[gb];
      assign dat_break_wait[gb] = q_valid[E] && q_tag[E][JT_DISC_LSB] && !ent_flush[E]
          && !dat_running;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dat_break <= {NCH{1'b0}};
    else dat_break <= dat_break_wait;
  end

  // eligibility: room, no flush, no job of the same channel and kind running
  wire [NE-1:0] ent_ok;
  wire [NE-1:0] ent_small;

  // deadline of each entry, summed from registers
  wire [  31:0] ent_budget  [0:NE-1];
  wire [  31:0] ent_deadline[0:NE-1];

  genvar gk;
  genvar gc;
  generate
    for (gk = 0; gk < NKIND; gk = gk + 1) begin : g_kind
      for (gc = 0; gc < NCH; gc = gc + 1) begin : g_ch
        localparam integer E = gk * NCH + gc;
        localparam [CH_W-1:0] CH = gc;
        localparam [KIND_W-1:0] KIND = gk;

        wire running = (sr_busy[0] && (sr_ch[0] == CH) && (sr_kind[0] == KIND)) ||
            (sr_busy[1] && (sr_ch[1] == CH) && (sr_kind[1] == KIND));

        assign ent_small[E] = (KIND == KIND_P1) || (q_tag[E][JT_LOG2_LSB+:4] <= SMALL_LOG2[3:0]);
        assign ent_budget[E] = {{(32 - BUDGET_W) {1'b0}}, q_tag[E][JT_BUDGET_LSB+:BUDGET_W]};
        assign ent_deadline[E] = q_stamp[E] + ent_budget[E];
        assign ent_ok[E] = q_valid[E] && ent_room[E] && !ent_flush[E] && !running;
      end
    end
  endgenerate

  // ==========================================================================
  // Deadline scan
  // ==========================================================================
  // Each slot keeps one offer, the earliest eligible entry of its class seen
  // by the scan. A flush, a launch or a new request can change an entry after
  // it was scanned, so the offer is checked against the entry every cycle and
  // dropped as soon as the entry is not eligible or not of the slot's class.
  // Every change of an entry passes through a cycle in which it is not
  // eligible, so an offer that survives names the job it was made for.
  reg     [EW-1:0] scan_idx;
  reg     [   1:0] offer_valid;
  reg     [EW-1:0] offer_idx                        [0:1];
  reg     [  31:0] offer_deadline                   [0:1];

  wire    [NE-1:0] cand_large = ent_ok & ~ent_small;
  wire    [NE-1:0] cand_small = ent_ok & ent_small;

  // entry reads by number, never past the last entry for any NCH
  reg              scan_class;
  reg     [  31:0] scan_stamp;
  reg     [  31:0] scan_budget;
  reg     [  31:0] scan_deadline;
  reg              scan_ok;
  reg     [NE-1:0] offer_large_sel;
  reg     [NE-1:0] offer_small_sel;
  integer          r;
  always @(*) begin
    scan_class    = 1'b0;
    scan_stamp    = 32'd0;
    scan_budget   = 32'd0;
    scan_deadline = 32'd0;
    scan_ok       = 1'b0;
    for (r = 0; r < NE; r = r + 1) begin
      if (scan_idx == r[EW-1:0]) begin
        scan_class    = ent_small[r];
        scan_stamp    = q_stamp[r];
        scan_budget   = ent_budget[r];
        scan_deadline = ent_deadline[r];
        scan_ok       = ent_ok[r];
      end
      offer_large_sel[r] = (offer_idx[0] == r[EW-1:0]);
      offer_small_sel[r] = (offer_idx[1] == r[EW-1:0]);
    end
  end

  wire [1:0] offer_ok;
  assign offer_ok[0] = offer_valid[0] && |(offer_large_sel & cand_large);
  assign offer_ok[1] = offer_valid[1] && |(offer_small_sel & cand_small);

  // Deadlines compare modulo 2^32 by the sign of their difference. The
  // stamp, budget and negated offer are first reduced in carry-save form, so
  // the compare takes one carry chain, not two.
  wire [31:0] scan_rival = ~offer_deadline[scan_class];
  wire [31:0] scan_csa_sum = scan_stamp ^ scan_budget ^ scan_rival;
  wire [30:0] scan_csa_maj = (scan_stamp[30:0] & scan_budget[30:0]) |
      (scan_stamp[30:0] & scan_rival[30:0]) | (scan_budget[30:0] & scan_rival[30:0]);
  wire [31:0] scan_csa_carry = {scan_csa_maj, 1'b1};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] scan_lead = scan_csa_sum + scan_csa_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire scan_earlier = scan_lead[31];
  wire scan_take = scan_ok && (!offer_ok[scan_class] || scan_earlier);
  wire scan_wrap = (scan_idx == NE_LAST);

  // ==========================================================================
  // Launch
  // ==========================================================================
  // A free slot takes its offer, or the lowest eligible entry of its class
  // when the offer has gone stale. Waiting for the next offer instead would
  // let a room bit that falls after each scan keep the slot idle without
  // bound.
  wire [NE-1:0] first_large = cand_large & (~cand_large + 1'b1);
  wire [NE-1:0] first_small = cand_small & (~cand_small + 1'b1);
  wire [NE-1:0] pick_large = offer_ok[0] ? offer_large_sel : first_large;
  wire [NE-1:0] pick_small = offer_ok[1] ? offer_small_sel : first_small;

  wire launch_small = slot_free[1] && |cand_small;
  wire launch_large = slot_free[0] && |cand_large && !launch_small;
  wire launch_now = launch_small || launch_large;
  wire [1:0] launch_from = {launch_small, launch_large};
  wire [NE-1:0] launch_sel = launch_small ? pick_small : (launch_large ? pick_large : {NE{1'b0}});

  reg [JT_W-1:0] launch_entry_tag;
  reg [31:0] launch_deadline;
  integer l;
  always @(*) begin
    launch_entry_tag = {JT_W{1'b0}};
    launch_deadline  = 32'd0;
    for (l = 0; l < NE; l = l + 1) begin
      launch_entry_tag = launch_entry_tag | ({JT_W{launch_sel[l]}} & q_tag[l]);
      launch_deadline  = launch_deadline | ({32{launch_sel[l]}} & ent_deadline[l]);
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  reg [CNT_W-1:0] late_count;
  reg [CNT_W-1:0] drop_count;
  reg [CNT_W-1:0] done_count;
  reg [3:0] queued;

  wire [31:0] fin_lateness = now - sr_deadline[fin_slot];

  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid         <= {NE{1'b0}};
      now             <= 32'd0;
      sr_busy         <= 2'b00;
      scan_idx        <= {EW{1'b0}};
      offer_valid     <= 2'b00;
      launch_q        <= 1'b0;
      launch_slot     <= 1'b0;
      fft_ev_deadline <= 1'b0;
      fft_ev_ch       <= {CH_W{1'b0}};
      late_count      <= {CNT_W{1'b0}};
      drop_count      <= {CNT_W{1'b0}};
      done_count      <= {CNT_W{1'b0}};
      queued          <= 4'd0;
      small_wait      <= 1'b0;
      for (k = 0; k < 2; k = k + 1) begin
        sr_ch[k]          <= {CH_W{1'b0}};
        sr_kind[k]        <= {KIND_W{1'b0}};
        sr_deadline[k]    <= 32'd0;
        offer_idx[k]      <= {EW{1'b0}};
        offer_deadline[k] <= 32'd0;
      end
    end else begin
      now             <= now + 32'd1;
      launch_q        <= launch_now;
      fft_ev_deadline <= 1'b0;

      // accept and flush
      for (k = 0; k < NE; k = k + 1) begin
        if (req_valid[k] && ent_ready[k]) begin
          q_valid[k] <= 1'b1;
          q_stamp[k] <= now;
        end
        if (ent_flush[k]) q_valid[k] <= 1'b0;
        if (launch_sel[k]) q_valid[k] <= 1'b0;
      end

      // scan and offers
      scan_idx <= scan_wrap ? {EW{1'b0}} : scan_idx + 1'b1;
      for (k = 0; k < 2; k = k + 1) begin
        if (scan_take && (scan_class == k[0])) begin
          offer_valid[k]    <= 1'b1;
          offer_idx[k]      <= scan_idx;
          offer_deadline[k] <= scan_deadline;
        end else if (!offer_ok[k] || launch_from[k]) begin
          offer_valid[k] <= 1'b0;
        end
      end

      // launch
      if (launch_now) begin
        launch_slot                     <= launch_small;
        sr_busy[launch_small?1 : 0]     <= 1'b1;
        sr_ch[launch_small?1 : 0]       <= launch_entry_tag[JT_CH_LSB+:CH_W];
        sr_kind[launch_small?1 : 0]     <= launch_entry_tag[JT_KIND_LSB+:KIND_W];
        sr_deadline[launch_small?1 : 0] <= launch_deadline;
      end

      // completion, drop and abort
      for (k = 0; k < 2; k = k + 1) begin
        if (abort[k]) sr_busy[k] <= 1'b0;
      end
      if (fin_valid && sr_busy[fin_slot]) begin
        sr_busy[fin_slot] <= 1'b0;
        if (fin_drop) begin
          drop_count <= drop_count + 1'b1;
        end else begin
          done_count <= done_count + 1'b1;
          if (!fin_lateness[31] && (fin_lateness != 32'd0)) begin
            late_count      <= late_count + 1'b1;
            fft_ev_deadline <= 1'b1;
            fft_ev_ch       <= sr_ch[fin_slot];
          end
        end
      end

      queued     <= q_count(q_valid);
      small_wait <= |(ent_ok & ent_small);
    end
  end

  // tags, channel and kind fields set from the port
  integer t;
  integer c;
  always @(posedge clk) begin
    for (t = 0; t < NKIND; t = t + 1) begin
      for (c = 0; c < NCH; c = c + 1) begin
        if (req_valid[t*NCH+c] && ent_ready[t*NCH+c]) begin
          q_tag[t*NCH+c] <= req_tag[(t*NCH+c)*JT_W+:JT_W];
          q_tag[t*NCH+c][JT_CH_LSB+:CH_W] <= c[CH_W-1:0];
          q_tag[t*NCH+c][JT_KIND_LSB+:KIND_W] <= t[KIND_W-1:0];
        end
      end
    end
    if (launch_now) launch_tag <= launch_entry_tag;
  end

  function [3:0] q_count;
    input [NE-1:0] bits;
    integer b;
    begin
      q_count = 4'd0;
      for (b = 0; b < NE; b = b + 1) q_count = q_count + {3'd0, bits[b]};
    end
  endfunction

  // status word
  assign fft_stat = {
    8'd0, queued, 1'b0, sr_busy[1], sr_busy[0], eng_busy, done_count, drop_count, late_count
  };

endmodule
