// ============================================================================
// bol_chest_ctrl.v : data-delay slots, release rules and job room
// ============================================================================
`include "bol_ports.vh"

module bol_chest_ctrl (
    input wire         clk,
    input wire         rst_n,
    input wire [  1:0] ch_id,
    input wire [  1:0] ctl_gen,
    input wire         ctl_restart,
    input wire [`BOL_BANKS_W-1:0] cfg_banks,

    input  wire                ul_start,
    input  wire                ul_end,
    input  wire        [`BOL_TAG_W-1:0] ul_tag,
    input  wire signed [  5:0] ul_exp,
    output wire        [  1:0] ul_slot,

    input wire                trk_cpe_valid,
    input wire signed [ 15:0] trk_cpe,
    // only the channel, kind, type, generation, frame and symbol fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        [`BOL_TAG_W-1:0] trk_cpe_tag,
    input wire                fo_drop_valid,
    input wire        [`BOL_TAG_W-1:0] fo_drop_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    input  wire                 eq_idle,
    input  wire                 eq_done,
    input  wire                 cir_pending,
    input  wire signed [  12:0] cir_index,
    input  wire                 cir_hold,
    output reg                  eq_start,
    output reg         [   1:0] eq_slot,
    output reg         [`BOL_TAG_W-1:0] eq_tag,
    output reg signed  [   5:0] eq_exp,
    output reg signed  [  12:0] eq_index,
    output reg signed  [  12:0] eq_low,
    output reg                  eq_wrap,
    output reg         [   4:0] eq_base,
    output reg signed  [  12:0] eq_high,
    output reg                  eq_p2_ok,
    output reg                  eq_fc_ok,
    output reg                  eq_gap,
    output reg         [  15:0] eq_cpe,
    output reg         [  15:0] eq_woff,
    output wire        [1215:0] meta_ring,
    output reg         [  37:0] meta_p2,
    output reg         [  37:0] meta_fc,
    output reg                  dat_room,
    output reg                  dat_empty,
    input  wire                 dat_break
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam NSLOT = 4;
  localparam IDX_W = SYM_W + 1;
  localparam META_W = PH_W + WOFF_W + EXP_W;
  localparam RING = 32;
  localparam RING_AW = 5;
  // the furthest back a column can look, Dy of 16
  localparam signed [IDX_W-1:0] WRAP_REACH = 16;

  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_FILL = 2'd1;
  localparam [1:0] SLOT_WAIT = 2'd2;
  localparam [1:0] SLOT_EQ = 2'd3;

  // ==========================================================================
  // Slot table
  // ==========================================================================
  reg [1:0] state_q[0:NSLOT-1];
  reg [JT_W-1:0] tag_q[0:NSLOT-1];
  reg signed [EXP_W-1:0] exp_q[0:NSLOT-1];
  reg signed [IDX_W-1:0] index_q[0:NSLOT-1];
  reg signed [IDX_W-1:0] low_q[0:NSLOT-1];
  reg [NSLOT-1:0] wrap_q;
  reg [RING_AW-1:0] base_q[0:NSLOT-1];
  reg [PH_W-1:0] cpe_q[0:NSLOT-1];
  reg [NSLOT-1:0] cpe_ok_q;
  reg [NSLOT-1:0] release_q;
  reg [NSLOT-1:0] disc_q;
  // epoch state of a slot whose epoch has ended, held for its pass
  reg [NSLOT-1:0] p2_seen_q;
  reg [NSLOT-1:0] closed_q;
  reg [NSLOT-1:0] closed_fc_q;
  reg [NSLOT-1:0] closed_avail_ok_q;
  reg signed [IDX_W-1:0] closed_avail_q[0:NSLOT-1];
  reg [1:0] wr_ptr_q;
  reg [1:0] rd_ptr_q;
  reg [2:0] count_q;

  // epoch and frame state
  reg last_valid_q;
  reg [STYPE_W-1:0] last_stype_q;
  reg [SYM_W-1:0] last_sym_q;
  reg signed [IDX_W-1:0] last_index_q;
  reg last_bank_q;
  reg restart_pend_q;
  reg disc_pend_q;
  reg epoch_p2_q;
  reg signed [IDX_W-1:0] epoch_low_q;
  reg epoch_wrap_q;
  reg [RING_AW-1:0] ring_base_q;
  reg avail_ok_q;
  reg signed [IDX_W-1:0] avail_q;
  reg fc_ok_q;
  reg [PH_W-1:0] last_cpe_q;

  reg [META_W-1:0] ring_q[0:RING-1];

  genvar ring_index;
  generate
    for (ring_index = 0; ring_index < RING; ring_index = ring_index + 1) begin : g_ring
      assign meta_ring[ring_index*META_W+:META_W] = ring_q[ring_index];
    end
  endgenerate

  assign ul_slot = wr_ptr_q;

  // ==========================================================================
  // Start of an unload
  // ==========================================================================
  // only some fields of the configuration vectors are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CFG_W-1:0] ul_cfg = ul_tag[JT_BANK_LSB] ? cfg_banks[CFG_W+:CFG_W] : cfg_banks[0+:CFG_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [STYPE_W-1:0] ul_stype = ul_tag[JT_STYPE_LSB+:STYPE_W];
  wire [SYM_W-1:0] ul_sym = ul_tag[JT_SYM_LSB+:SYM_W];
  wire signed [IDX_W-1:0] ul_index = $signed(
      {1'b0, ul_sym}
  ) - $signed(
      {{(IDX_W - CFG_NP2_W) {1'b0}}, ul_cfg[CFG_NP2_LSB+:CFG_NP2_W]}
  );
  // an unload that starts in the cycle of a restart belongs to the old generation
  wire ul_take = ul_start && !ctl_restart;
  wire ul_is_p2 = (ul_stype == STYPE_P2);
  wire ul_new_frame = ul_is_p2 && (ul_sym == {SYM_W{1'b0}});
  wire ul_continues = last_valid_q && !restart_pend_q && !ul_new_frame
                    && (ul_sym == last_sym_q + 1'b1);
  wire [META_W-1:0] ul_meta = {ul_exp, ul_tag[JT_WOFF_LSB+:WOFF_W], {PH_W{1'b0}}};

  // ==========================================================================
  // Events
  // ==========================================================================
  // A window probe takes no slot, so its drop and its CPE are not seen here.
  // Its CPE would otherwise match the P2 job of the same window.
  wire drop_hit = fo_drop_valid && (fo_drop_tag[JT_CH_LSB+:CH_W] == ch_id)
                && (fo_drop_tag[JT_KIND_LSB+:KIND_W] == KIND_DATA)
                && (fo_drop_tag[JT_STYPE_LSB+:STYPE_W] != STYPE_PROBE)
                && (fo_drop_tag[JT_GEN_LSB+:GEN_W] == ctl_gen);
  wire cpe_hit = trk_cpe_valid && (trk_cpe_tag[JT_CH_LSB+:CH_W] == ch_id)
               && (trk_cpe_tag[JT_STYPE_LSB+:STYPE_W] != STYPE_PROBE)
               && (trk_cpe_tag[JT_GEN_LSB+:GEN_W] == ctl_gen);

  reg [NSLOT-1:0] cpe_match;
  integer slot;
  always @(*) begin
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin
      cpe_match[slot] = cpe_hit && !cpe_ok_q[slot]
          && ((state_q[slot] == SLOT_FILL) || (state_q[slot] == SLOT_WAIT))
          && (tag_q[slot][JT_SYM_LSB+:SYM_W] == trk_cpe_tag[JT_SYM_LSB+:SYM_W])
          && (tag_q[slot][JT_FRM_LSB+:FRM_W] == trk_cpe_tag[JT_FRM_LSB+:FRM_W]);
    end
  end

  // ==========================================================================
  // Oldest slot and its release rule
  // ==========================================================================
  wire [1:0] old_state = state_q[rd_ptr_q];
  wire [JT_W-1:0] old_tag = tag_q[rd_ptr_q];
  wire [STYPE_W-1:0] old_stype = old_tag[JT_STYPE_LSB+:STYPE_W];
  wire signed [IDX_W-1:0] old_index = index_q[rd_ptr_q];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CFG_W-1:0] old_cfg = old_tag[JT_BANK_LSB] ? cfg_banks[CFG_W+:CFG_W] : cfg_banks[0+:CFG_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CFG_DY_W-1:0] old_dy = old_cfg[CFG_DY_LSB+:CFG_DY_W];
  wire signed [IDX_W-1:0] old_ldata = $signed({1'b0, old_cfg[CFG_LDATA_LSB+:CFG_LDATA_W]});
  // The look-ahead stops at three symbols, the depth of the data delay.
  wire [2:0] old_ahead = (old_dy > 5'd4) ? 3'd3 : old_dy[2:0] - 3'd1;
  wire signed [IDX_W-1:0] old_limit = old_index + $signed({{(IDX_W - 3) {1'b0}}, old_ahead});
  wire old_is_pilot_symbol = (old_stype == STYPE_P2) || (old_stype == STYPE_FC);
  wire old_causal = old_cfg[CFG_CAUSAL_LSB];
  wire old_closed = closed_q[rd_ptr_q];
  wire old_avail_ok = old_closed ? closed_avail_ok_q[rd_ptr_q] : avail_ok_q;
  wire signed [IDX_W-1:0] old_avail = old_closed ? closed_avail_q[rd_ptr_q] : avail_q;
  wire old_fc_ok = old_closed ? closed_fc_q[rd_ptr_q] : fc_ok_q;
  wire old_later_ok = old_avail_ok && ((old_avail >= old_limit) || (old_avail >= old_ldata - 1));
  wire old_ready = (old_state == SLOT_WAIT) && cpe_ok_q[rd_ptr_q]
                 && (old_is_pilot_symbol || old_causal || release_q[rd_ptr_q] || old_fc_ok || old_later_ok);
  wire start_now = old_ready && eq_idle && !eq_start && !cir_hold;

  // ==========================================================================
  // Room for the next data job
  // ==========================================================================
  wire [CFG_W-1:0] last_cfg = last_bank_q ? cfg_banks[CFG_W+:CFG_W] : cfg_banks[0+:CFG_W];

  // DVB-T frame start in causal mode
  // The scattered pilots of a DVB-T frame continue those of the previous one,
  // so the columns not yet observed in the new frame keep the estimate of the
  // previous frame. Its symbols then lie at data index -1 and below, and the
  // ring is addressed by a running index so that they keep their entries.
  wire signed [IDX_W-1:0] last_ldata_index = $signed(
      {1'b0, last_cfg[CFG_LDATA_LSB+:CFG_LDATA_W]}
  ) - 1;
  wire ul_wrap = last_valid_q && !restart_pend_q
               && (ul_stype == STYPE_TDATA) && (last_stype_q == STYPE_TDATA)
               && (ul_index == 0) && (last_index_q == last_ldata_index)
               && (ul_tag[JT_BANK_LSB] == last_bank_q) && ul_cfg[CFG_CAUSAL_LSB];
  wire signed [IDX_W-1:0] wrap_shift = epoch_low_q - last_ldata_index - 1;
  wire signed [IDX_W-1:0] wrap_low = (wrap_shift < -WRAP_REACH) ? -WRAP_REACH : wrap_shift;
  wire [RING_AW-1:0] wrap_base = ring_base_q + last_cfg[CFG_LDATA_LSB+:RING_AW];
  wire [RING_AW-1:0] ul_base = ul_wrap ? wrap_base : ring_base_q;
  wire [RING_AW-1:0] ul_ring = ul_index[RING_AW-1:0] + ul_base;

  wire [CFG_DY_W-1:0] last_dy = last_cfg[CFG_DY_LSB+:CFG_DY_W];
  wire signed [IDX_W-1:0] last_ldata = $signed({1'b0, last_cfg[CFG_LDATA_LSB+:CFG_LDATA_W]});
  wire last_has_fc = last_cfg[CFG_FC_LSB];
  wire last_is_data = (last_stype_q == STYPE_DATA) || (last_stype_q == STYPE_TDATA);
  wire signed [IDX_W-1:0] next_index = last_index_q + 1;
  wire next_in_frame = last_is_data && (next_index < last_ldata);
  wire next_is_fc = next_in_frame && last_has_fc && (next_index == last_ldata - 1);
  wire slots_empty = (count_q == 3'd0);
  wire slot_free = (count_q < NSLOT);
  wire oldest_is_data = (old_stype == STYPE_DATA) || (old_stype == STYPE_TDATA);
  // In causal mode the next unload must not reach the columns of a waiting
  // symbol, in non-causal mode it may reach those of its earlier observation.
  wire last_causal = last_cfg[CFG_CAUSAL_LSB];
  wire signed [IDX_W-1:0] next_reach = next_index - $signed(
      {{(IDX_W - CFG_DY_W) {1'b0}}, last_dy}
  ) + (last_causal ? 1 : 0);
  wire oldest_recent = oldest_is_data && (old_index >= next_reach);
  // a CIR job not yet loaded counts as a waiting symbol
  wire cir_recent = !cir_pending || (cir_index >= next_reach);
  reg room_next;

  always @(*) begin
    if (!last_valid_q || restart_pend_q || !next_in_frame) room_next = slots_empty && !cir_pending;
    else if (next_is_fc) room_next = slot_free && (slots_empty || (old_stype != STYPE_P2));
    else room_next = slot_free && (slots_empty || oldest_recent) && cir_recent;
  end

  // ==========================================================================
  // Columns without an observation
  // ==========================================================================
  // The pass parameters registered at the start give, one cycle later,
  // whether any column of a data symbol has neither observation, so that the
  // time filter can only give it zero. The earliest first observation of a
  // column lies Dy - 1 symbols back. In non-causal mode only the columns whose
  // second observation is missing count, those whose first lies after
  // high - Dy, and none when the closing pilots stand in.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CFG_W-1:0] eq_cfg = eq_tag[JT_BANK_LSB] ? cfg_banks[CFG_W+:CFG_W] : cfg_banks[0+:CFG_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [STYPE_W-1:0] eq_stype = eq_tag[JT_STYPE_LSB+:STYPE_W];
  wire eq_is_data = (eq_stype == STYPE_DATA) || (eq_stype == STYPE_TDATA);
  wire eq_causal = eq_cfg[CFG_CAUSAL_LSB];
  wire signed [IDX_W-1:0] eq_dy = $signed({{(IDX_W - CFG_DY_W) {1'b0}}, eq_cfg[CFG_DY_LSB+:CFG_DY_W]});
  wire signed [IDX_W-1:0] oldest_first = eq_index - eq_dy + 1;
  wire signed [IDX_W-1:0] unseen_first = eq_high - eq_dy + 1;
  wire signed [IDX_W-1:0] gap_from = (eq_causal || (oldest_first > unseen_first)) ? oldest_first : unseen_first;
  wire signed [IDX_W-1:0] gap_from_data = gap_from[IDX_W-1] ? {IDX_W{1'b0}} : gap_from;
  wire signed [IDX_W-1:0] low_data = eq_low[IDX_W-1] ? {IDX_W{1'b0}} : eq_low;
  // Before data index 0 the P2 estimate serves, or in a DVB-T epoch that
  // keeps the previous frame the estimates from low on.
  wire gap_before = eq_wrap ? (gap_from < eq_low)
                  : eq_p2_ok ? (gap_from_data < eq_low) : (gap_from < low_data);
  wire gap_next = eq_is_data && gap_before && (eq_causal || !eq_fc_ok);

  // ==========================================================================
  // State update
  // ==========================================================================
  integer index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < NSLOT; index = index + 1) begin
        state_q[index] <= SLOT_FREE;
        tag_q[index]   <= {JT_W{1'b0}};
        exp_q[index]   <= {EXP_W{1'b0}};
        index_q[index] <= {IDX_W{1'b0}};
        low_q[index]   <= {IDX_W{1'b0}};
        base_q[index]  <= {RING_AW{1'b0}};
        cpe_q[index]   <= {PH_W{1'b0}};
        closed_avail_q[index] <= {IDX_W{1'b0}};
      end
      for (index = 0; index < RING; index = index + 1) ring_q[index] <= {META_W{1'b0}};
      cpe_ok_q       <= {NSLOT{1'b0}};
      release_q      <= {NSLOT{1'b0}};
      disc_q         <= {NSLOT{1'b0}};
      p2_seen_q      <= {NSLOT{1'b0}};
      closed_q       <= {NSLOT{1'b0}};
      closed_fc_q    <= {NSLOT{1'b0}};
      closed_avail_ok_q <= {NSLOT{1'b0}};
      wrap_q         <= {NSLOT{1'b0}};
      wr_ptr_q       <= 2'd0;
      rd_ptr_q       <= 2'd0;
      count_q        <= 3'd0;
      last_valid_q   <= 1'b0;
      last_stype_q   <= STYPE_P1;
      last_sym_q     <= {SYM_W{1'b0}};
      last_index_q   <= {IDX_W{1'b0}};
      last_bank_q    <= 1'b0;
      restart_pend_q <= 1'b0;
      disc_pend_q    <= 1'b0;
      epoch_p2_q     <= 1'b0;
      epoch_low_q    <= {IDX_W{1'b0}};
      epoch_wrap_q   <= 1'b0;
      ring_base_q    <= {RING_AW{1'b0}};
      avail_ok_q     <= 1'b0;
      avail_q        <= {IDX_W{1'b0}};
      fc_ok_q        <= 1'b0;
      last_cpe_q     <= {PH_W{1'b0}};
      meta_p2        <= {META_W{1'b0}};
      meta_fc        <= {META_W{1'b0}};
      eq_start       <= 1'b0;
      eq_slot        <= 2'd0;
      eq_tag         <= {JT_W{1'b0}};
      eq_exp         <= {EXP_W{1'b0}};
      eq_index       <= {IDX_W{1'b0}};
      eq_low         <= {IDX_W{1'b0}};
      eq_wrap        <= 1'b0;
      eq_base        <= {RING_AW{1'b0}};
      eq_high        <= {IDX_W{1'b0}};
      eq_p2_ok       <= 1'b0;
      eq_fc_ok       <= 1'b0;
      eq_gap         <= 1'b0;
      eq_cpe         <= {PH_W{1'b0}};
      eq_woff        <= {WOFF_W{1'b0}};
      dat_room       <= 1'b0;
      dat_empty      <= 1'b0;
    end else begin
      dat_room <= room_next && !ctl_restart && !drop_hit;
      dat_empty <= slots_empty && !cir_pending && !ctl_restart && !drop_hit;
      eq_start <= start_now;
      if (eq_start) eq_gap <= gap_next;

      // CPE from the tracking
      for (index = 0; index < NSLOT; index = index + 1) begin
        if (cpe_match[index]) begin
          cpe_q[index]    <= trk_cpe;
          cpe_ok_q[index] <= 1'b1;
          case (tag_q[index][JT_STYPE_LSB+:STYPE_W])
            STYPE_P2: meta_p2[PH_W-1:0] <= trk_cpe;
            STYPE_FC: begin
              meta_fc[PH_W-1:0] <= trk_cpe;
              if (!closed_q[index]) fc_ok_q <= 1'b1;
            end
            default: begin
              ring_q[index_q[index][RING_AW-1:0]+base_q[index]][PH_W-1:0] <= trk_cpe;
              if (!closed_q[index]) begin
                avail_ok_q <= 1'b1;
                avail_q <= index_q[index];
              end
            end
          endcase
        end
      end
      if (cpe_hit) last_cpe_q <= trk_cpe;

      // A data job that breaks the sequence waits for every slot to be free,
      // so the waiting symbols go without the CPE of later ones.
      if (dat_break) begin
        for (index = 0; index < NSLOT; index = index + 1) begin
          if (state_q[index] != SLOT_FREE) release_q[index] <= 1'b1;
        end
      end

      // start of an unload
      if (ul_take) begin
        state_q[wr_ptr_q]   <= SLOT_FILL;
        tag_q[wr_ptr_q]     <= ul_tag;
        exp_q[wr_ptr_q]     <= ul_exp;
        index_q[wr_ptr_q]   <= ul_index;
        cpe_ok_q[wr_ptr_q]  <= 1'b0;
        release_q[wr_ptr_q] <= 1'b0;
        disc_q[wr_ptr_q]    <= disc_pend_q;
        p2_seen_q[wr_ptr_q] <= (ul_continues && epoch_p2_q) || ul_is_p2;
        closed_q[wr_ptr_q]  <= 1'b0;
        low_q[wr_ptr_q]     <= ul_continues ? epoch_low_q : ul_wrap ? wrap_low : ul_index;
        wrap_q[wr_ptr_q]    <= ul_continues ? epoch_wrap_q : ul_wrap;
        base_q[wr_ptr_q]    <= ul_base;
        ring_base_q         <= ul_base;
        last_valid_q        <= 1'b1;
        last_stype_q        <= ul_stype;
        last_sym_q          <= ul_sym;
        last_index_q        <= ul_index;
        last_bank_q         <= ul_tag[JT_BANK_LSB];
        restart_pend_q      <= 1'b0;
        disc_pend_q         <= 1'b0;
        // A new epoch releases the waiting slots. Each keeps the epoch state
        // it was released with, because the new epoch clears the shared one.
        if (!ul_continues) begin
          epoch_low_q  <= ul_wrap ? wrap_low : ul_new_frame ? {IDX_W{1'b0}} : ul_index;
          epoch_wrap_q <= ul_wrap;
          epoch_p2_q   <= ul_is_p2;
          avail_ok_q   <= 1'b0;
          fc_ok_q      <= 1'b0;
          for (index = 0; index < NSLOT; index = index + 1) begin
            if (state_q[index] != SLOT_FREE) begin
              release_q[index] <= 1'b1;
              if (!closed_q[index]) begin
                closed_q[index]          <= 1'b1;
                closed_fc_q[index]       <= fc_ok_q;
                closed_avail_ok_q[index] <= avail_ok_q;
                closed_avail_q[index]    <= avail_q;
              end
            end
          end
        end
        case (ul_stype)
          STYPE_P2: meta_p2 <= ul_meta;
          STYPE_FC: meta_fc <= ul_meta;
          default:  ring_q[ul_ring] <= ul_meta;
        endcase
      end

      if (ul_end) begin
        state_q[wr_ptr_q] <= SLOT_WAIT;
        wr_ptr_q <= wr_ptr_q + 2'd1;
      end

      // equalization start and end
      if (start_now) begin
        state_q[rd_ptr_q] <= SLOT_EQ;
        eq_slot <= rd_ptr_q;
        eq_tag <= old_tag;
        eq_exp <= exp_q[rd_ptr_q];
        eq_index <= old_index;
        eq_low <= low_q[rd_ptr_q];
        eq_wrap <= wrap_q[rd_ptr_q];
        eq_base <= base_q[rd_ptr_q];
        eq_high <= !old_avail_ok ? old_index : (old_avail < old_limit) ? old_avail : old_limit;
        eq_p2_ok <= p2_seen_q[rd_ptr_q];
        eq_fc_ok <= old_fc_ok;
        eq_cpe <= cpe_q[rd_ptr_q];
        eq_woff <= old_tag[JT_WOFF_LSB+:WOFF_W];
        eq_tag[JT_DISC_LSB] <= disc_q[rd_ptr_q] | old_tag[JT_DISC_LSB];
      end

      if (eq_done) begin
        state_q[rd_ptr_q] <= SLOT_FREE;
        rd_ptr_q <= rd_ptr_q + 2'd1;
      end

      if (ul_take && !eq_done) count_q <= count_q + 3'd1;
      else if (eq_done && !ul_take) count_q <= count_q - 3'd1;

      // drop and restart release everything in the delay
      if (drop_hit || ctl_restart) begin
        restart_pend_q <= 1'b1;
        disc_pend_q    <= 1'b1;
        release_q      <= {NSLOT{1'b1}};
      end
      if (ctl_restart) begin
        for (index = 0; index < NSLOT; index = index + 1) begin
          if (!cpe_ok_q[index] && !cpe_match[index]) begin
            cpe_ok_q[index] <= 1'b1;
            cpe_q[index]    <= last_cpe_q;
          end
        end
        // a slot whose unload ends in this cycle is kept and released
        if ((state_q[wr_ptr_q] == SLOT_FILL) && !ul_end) begin
          state_q[wr_ptr_q] <= SLOT_FREE;
          count_q <= count_q - (eq_done ? 3'd2 : 3'd1);
        end
      end
    end
  end

endmodule
