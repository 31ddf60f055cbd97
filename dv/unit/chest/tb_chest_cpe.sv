// ============================================================================
// tb_chest_cpe.sv : held-back CPE and the CPE of every pass
// ============================================================================

// ============================================================================
// CPE hold
// ============================================================================
// Bound into tb_chest. The CPE pulses of the first +cpe_hold unloads are held
// low, so those symbols reach a restart still waiting for their CPE.
module tb_chest_cpe_hold;

  integer hold = 0;
  integer unloads = 0;

  initial begin
    if (!$value$plusargs("cpe_hold=%d", hold)) hold = 0;
    if (hold > 0) force tb_chest.trk_cpe_valid = 1'b0;
  end

  // the pulse follows the last beat by four cycles
  always @(posedge tb_chest.clk) begin
    if (tb_chest.fo_valid && tb_chest.fo_last) begin
      unloads = unloads + 1;
      if (unloads == hold) begin
        repeat (8) @(posedge tb_chest.clk);
        release tb_chest.trk_cpe_valid;
      end
    end
  end

endmodule

bind tb_chest tb_chest_cpe_hold u_cpe_hold ();

// ============================================================================
// CPE of each equalization pass
// ============================================================================
// Bound into bol_chest_ctrl. A symbol whose CPE came from the tracking is
// equalized with it. A symbol still waiting for its CPE at a restart takes
// the last CPE received before that restart, zero when none was received
// since reset.
module chest_cpe_chk #(
    parameter TAG_W        = 184,
    parameter PHASE_W      = 16,
    parameter CHANNEL_W    = 2,
    parameter GENERATION_W = 2
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire [   CHANNEL_W-1:0] ch_id,
    input wire [GENERATION_W-1:0] ctl_gen,
    input wire                    ctl_restart,
    input wire                    trk_cpe_valid,
    input wire [     PHASE_W-1:0] trk_cpe,
    input wire [       TAG_W-1:0] trk_cpe_tag,
    input wire                    eq_start,
    input wire [       TAG_W-1:0] eq_tag,
    input wire [     PHASE_W-1:0] eq_cpe
);

  `include "bol_defs.vh"

  logic [PH_W-1:0] cpe_of[int];
  logic [PH_W-1:0] last_cpe = '0;
  logic [PH_W-1:0] restart_cpe = '0;
  int passes = 0;
  int substituted = 0;

  function automatic int symbol_key(input logic [JT_W-1:0] tag);
    return {tag[JT_FRM_LSB+:FRM_W], tag[JT_SYM_LSB+:SYM_W]};
  endfunction

  wire cpe_hit = trk_cpe_valid && (trk_cpe_tag[JT_CH_LSB+:CH_W] == ch_id)
               && (trk_cpe_tag[JT_GEN_LSB+:GEN_W] == ctl_gen);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpe_of.delete();
      last_cpe    <= '0;
      restart_cpe <= '0;
    end else begin
      if (eq_start) begin
        passes = passes + 1;
        if (cpe_of.exists(symbol_key(eq_tag))) begin
          if (eq_cpe !== cpe_of[symbol_key(eq_tag)])
            $error("chest_cpe_chk: pass of symbol %0d with CPE %h, received %h",
                   eq_tag[JT_SYM_LSB+:SYM_W], eq_cpe, cpe_of[symbol_key(eq_tag)]);
        end else begin
          substituted = substituted + 1;
          if (eq_cpe !== restart_cpe)
            $error("chest_cpe_chk: pass of symbol %0d with CPE %h, last CPE before the restart %h",
                   eq_tag[JT_SYM_LSB+:SYM_W], eq_cpe, restart_cpe);
        end
      end
      if (ctl_restart) restart_cpe <= last_cpe;
      if (cpe_hit) begin
        cpe_of[symbol_key(trk_cpe_tag)] = trk_cpe;
        last_cpe <= trk_cpe;
      end
    end
  end

  final $display("chest_cpe_chk: %0d passes, %0d with a CPE taken at a restart", passes,
                 substituted);

endmodule

bind bol_chest_ctrl chest_cpe_chk #(
    .TAG_W       (JT_W),
    .PHASE_W     (PH_W),
    .CHANNEL_W   (CH_W),
    .GENERATION_W(GEN_W)
) u_cpe_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ch_id        (ch_id),
    .ctl_gen      (ctl_gen),
    .ctl_restart  (ctl_restart),
    .trk_cpe_valid(trk_cpe_valid),
    .trk_cpe      (trk_cpe),
    .trk_cpe_tag  (trk_cpe_tag),
    .eq_start     (eq_start),
    .eq_tag       (eq_tag),
    .eq_cpe       (eq_cpe)
);
