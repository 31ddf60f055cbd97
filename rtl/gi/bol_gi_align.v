// ============================================================================
// bol_gi_align.v : DVB-T frame position from a named tag
// ============================================================================
`include "bol_ports.vh"

module bol_gi_align (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [`BOL_CTL_W-1:0]   ctl_vec,
    input  wire               ctl_restart,
    input  wire               cfg_dvbt,
    input  wire [       11:0] cfg_ldata,
    input  wire               quiet,
    input  wire               step,
    input  wire               frame_go,
    input  wire [        7:0] frm,
    input  wire [       11:0] sym,
    input  wire               renum,
    input  wire [       11:0] renum_sym,
    output wire               busy,
    output reg                aligned,
    output wire               at_zero,
    output reg                part,
    output reg                cut,
    output reg  [       11:0] pos_q,
    output reg                refused,
    input  wire               sp_valid,
    input  wire [        1:0] sp_phase,
    input  wire               phase_take,
    output reg                sp_pend,
    output reg  [        1:0] sp_held,
    output reg                sp_ok,
    output reg                here,
    output reg                part_go
);

  // the shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  `include "bol_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SYM_BITS = 12;
  localparam POS_BITS = 12;
  localparam X_BITS = 14;
  localparam [3:0] LAST_STEP = X_BITS - 1;

  localparam [1:0] A_IDLE = 2'd0;
  localparam [1:0] A_REM = 2'd1;
  localparam [1:0] A_DONE = 2'd2;

  // ==========================================================================
  // Request
  // ==========================================================================
  wire [SYM_BITS-1:0] req_sym = ctl_vec[CTL_TALIGN_SYM_LSB+:SYM_BITS];
  wire [         7:0] req_frm = ctl_vec[CTL_TALIGN_FRM_LSB+:8];
  wire [CTL_TALIGN_POS_W-1:0] req_pos = ctl_vec[CTL_TALIGN_POS_LSB+:CTL_TALIGN_POS_W];
  wire req_seq = ctl_vec[CTL_TALIGN_SEQ_LSB];

  reg  [         1:0] st_q;
  reg                 seq_seen_q;
  reg                 pend_q;
  reg  [SYM_BITS-1:0] prev_end_q;
  reg  [SYM_BITS-1:0] first_q;
  reg                 mark_q;
  reg  [         7:0] mark_frm_q;
  reg  [SYM_BITS-1:0] mark_sym_q;
  reg  [  X_BITS-1:0] x_q;
  reg  [POS_BITS-1:0] rem_q;
  reg  [         3:0] cnt_q;
  reg  [POS_BITS-1:0] len_q;

  // fields of other units; the remainder never reaches 2 L
  wire                unused_bits;

  // distance from the named symbol to the next one
  wire                same_frame = (req_frm == frm);
  wire                prev_frame = (req_frm == frm - 8'd1);
  wire [  X_BITS-1:0] dist_same = {2'd0, sym - req_sym};
  wire [  X_BITS-1:0] dist_prev = {2'd0, sym - first_q} + {2'd0, prev_end_q} - {2'd0, req_sym};
  wire [  X_BITS-1:0] x_start = {{(X_BITS - CTL_TALIGN_POS_W) {1'b0}}, req_pos}
                              + (same_frame ? dist_same : dist_prev);

  // a symbol numbered before the last pilot-phase correction
  wire                mark_here = mark_q && (mark_frm_q == frm);
  wire                mark_prev = mark_q && (mark_frm_q == req_frm);
  wire                before_mark = (same_frame && mark_here && (req_sym < mark_sym_q))
                                 || (prev_frame && mark_here)
                                 || (prev_frame && mark_prev && (req_sym < mark_sym_q));
  wire                named_ok = (same_frame || prev_frame) && !before_mark;

  wire                start = pend_q && (st_q == A_IDLE) && quiet && cfg_dvbt
                           && (cfg_ldata != 12'd0);

  // restoring remainder, one bit a cycle
  wire [POS_BITS:0] rem_shift = {rem_q, x_q[X_BITS-1]};
  wire rem_ge = (rem_shift >= {1'b0, len_q});
  wire [POS_BITS:0] rem_next = rem_ge ? rem_shift - {1'b0, len_q} : rem_shift;

  assign busy        = (st_q != A_IDLE) || start;
  assign unused_bits = &{1'b0, ctl_vec, rem_next[POS_BITS]};
  assign at_zero = (pos_q == {POS_BITS{1'b0}});

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q       <= A_IDLE;
      seq_seen_q <= 1'b0;
      pend_q     <= 1'b0;
      prev_end_q <= {SYM_BITS{1'b0}};
      first_q    <= {SYM_BITS{1'b0}};
      mark_q     <= 1'b0;
      mark_frm_q <= 8'd0;
      mark_sym_q <= {SYM_BITS{1'b0}};
      part       <= 1'b0;
      x_q        <= {X_BITS{1'b0}};
      rem_q      <= {POS_BITS{1'b0}};
      cnt_q      <= 4'd0;
      len_q      <= {POS_BITS{1'b0}};
      pos_q      <= {POS_BITS{1'b0}};
      aligned    <= 1'b0;
      refused    <= 1'b0;
      cut        <= 1'b0;
    end else if (ctl_restart) begin
      // a request still waiting names symbols of the timing that ends here
      st_q       <= A_IDLE;
      seq_seen_q <= req_seq;
      pend_q     <= 1'b0;
      aligned    <= 1'b0;
      refused    <= pend_q || (req_seq != seq_seen_q);
      pos_q      <= {POS_BITS{1'b0}};
      mark_q     <= 1'b0;
      part       <= 1'b0;
      cut        <= 1'b0;
    end else begin
      cut <= 1'b0;

      if (req_seq != seq_seen_q) begin
        seq_seen_q <= req_seq;
        pend_q     <= 1'b1;
      end

      if (frame_go) begin
        prev_end_q <= sym;
        first_q    <= part ? pos_q : {SYM_BITS{1'b0}};
        part       <= 1'b0;
      end

      if (renum) begin
        mark_q     <= 1'b1;
        mark_frm_q <= frm;
        mark_sym_q <= renum_sym;
      end

      case (st_q)
        A_IDLE: begin
          if (start) begin
            if (named_ok) begin
              st_q    <= A_REM;
              x_q     <= x_start;
              rem_q   <= {POS_BITS{1'b0}};
              cnt_q   <= 4'd0;
              len_q   <= cfg_ldata;
              refused <= 1'b0;
            end else begin
              refused <= 1'b1;
            end
            if (req_seq == seq_seen_q) pend_q <= 1'b0;
          end
        end
        A_REM: begin
          rem_q <= rem_next[POS_BITS-1:0];
          x_q   <= {x_q[X_BITS-2:0], 1'b0};
          cnt_q <= cnt_q + 4'd1;
          if (cnt_q == LAST_STEP) st_q <= A_DONE;
        end
        default: begin
          st_q    <= A_IDLE;
          pos_q   <= rem_q;
          aligned <= 1'b1;
          // a position that disagrees ends the frame in progress at once
          part    <= aligned && (rem_q != {POS_BITS{1'b0}}) && (part || (rem_q != pos_q));
          // A move onto position 0 starts a locked frame with no partial
          // frame between, so the frame it cuts short is marked here.
          cut     <= aligned && (rem_q == {POS_BITS{1'b0}}) && (pos_q != {POS_BITS{1'b0}});
        end
      endcase

      // position of the next symbol
      if ((st_q != A_DONE) && aligned && step) begin
        pos_q <= (pos_q == len_q - 12'd1) ? {POS_BITS{1'b0}} : pos_q + 12'd1;
      end
    end
  end

  // ==========================================================================
  // Pilot phase
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_pend <= 1'b0;
      sp_held <= 2'd0;
      here    <= 1'b0;
      part_go <= 1'b0;
      sp_ok   <= 1'b0;
    end else if (ctl_restart) begin
      sp_pend <= 1'b0;
      sp_held <= 2'd0;
      here    <= 1'b0;
      part_go <= 1'b0;
      sp_ok   <= 1'b0;
    end else begin
      // a decision of 0 confirms the count, any other one moves it first
      if (sp_valid) begin
        sp_pend <= 1'b1;
        sp_held <= sp_phase;
        sp_ok   <= (sp_phase == 2'd0);
      end else if (phase_take || aligned) begin
        sp_pend <= 1'b0;
      end

      if (frame_go) part_go <= part;

      if (frame_go) here <= 1'b1;
      else if (step) here <= 1'b0;
    end
  end

endmodule
