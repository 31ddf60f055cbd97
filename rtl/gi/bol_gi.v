// ============================================================================
// bol_gi.v : guard interval, sample ring and symbol windows
// ============================================================================
`include "bol_ports.vh"

module bol_gi #(
    parameter MAX_FFT_LOG2 = 15
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire        [      1:0] ch_id,
    input  wire        [`BOL_CTL_W-1:0] ctl_vec,
    input  wire        [`BOL_CFG_W-1:0] cfg_vec,
    input  wire                    cfg_bank,
    input  wire                    ctl_restart,
    input  wire        [      1:0] ctl_gen,
    input  wire                    ctl_gi_en,
    input  wire                    ctl_win_en,
    input  wire                    ctl_frq_load,
    // elementary-rate samples
    input  wire                    smp_valid,
    output wire                    smp_ready,
    input  wire signed [     11:0] smp_i,
    input  wire signed [     11:0] smp_q,
    input  wire        [     31:0] smp_sidx,
    // P1 results
    input  wire                    p1_det_valid,
    input  wire        [     31:0] p1_det_sidx,
    input  wire                    p1_dec_valid,
    input  wire                    p1_dec_ok,
    input  wire        [      3:0] p1_dec_s2,
    input  wire                    p1_dec_fef,
    input  wire        [     31:0] p1_dec_sidx,
    // window offset and probe
    input  wire                    trk_win_valid,
    input  wire signed [     15:0] trk_win_off,
    input  wire        [      7:0] trk_win_frame,
    input  wire                    trk_probe_done,
    // fractional carrier step
    input  wire                    trk_rot_wait,
    input  wire                    trk_rot_valid,
    input  wire        [     31:0] trk_rot_sidx,
    input  wire signed [     15:0] trk_rot_step,
    input  wire        [      3:0] trk_rot_log2,
    // transform unload bus
    input  wire                    fo_valid,
    input  wire signed [     15:0] fo_k,
    input  wire signed [     15:0] fo_re,
    input  wire signed [     15:0] fo_im,
    input  wire                    fo_last,
    input  wire        [`BOL_TAG_W-1:0] fo_tag,
    // data jobs
    output wire                    gi_job_valid,
    input  wire                    gi_job_ready,
    output wire        [`BOL_TAG_W-1:0] gi_job_tag,
    // ring read port
    input  wire                    rr_req,
    input  wire        [     31:0] rr_sidx,
    input  wire                    rr_p1,
    output wire                    rr_gnt,
    output wire                    rr_valid,
    output wire        [     95:0] rr_data,
    output wire        [     31:0] gi_widx,
    // results and events
    output wire                    gi_found_valid,
    output wire        [     12:0] gi_found_len,
    output wire        [      3:0] gi_found_log2,
    output wire        [     31:0] gi_found_sidx,
    output wire signed [      9:0] gi_found_off,
    output wire                    gi_frame_start,
    output wire                    gi_part_start,
    output wire        [      7:0] gi_part_frm,
    output wire                    gi_ev_p1_miss,
    output wire                    gi_ev_fef,
    output wire                    gi_fef_ok,
    output wire                    gi_p1_slip,
    output wire                    gi_sp_ok,
    output wire        [     63:0] gi_stat,
    output wire        [`BOL_GIC_W-1:0] gi_corr
);

  // the shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  `include "bol_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Sample intake
  // ==========================================================================
  wire metric_busy;
  wire smp_fire = smp_valid && smp_ready;

  // S2[3:1] to FFT size
  reg [3:0] s2_log2;
  always @(*) begin
    case (p1_dec_s2[3:1])
      3'd0: s2_log2 = 4'd11;
      3'd1: s2_log2 = 4'd13;
      3'd2: s2_log2 = 4'd12;
      3'd3: s2_log2 = 4'd10;
      3'd4: s2_log2 = 4'd14;
      3'd5: s2_log2 = 4'd15;
      3'd6: s2_log2 = 4'd13;
      default: s2_log2 = 4'd15;
    endcase
  end

  wire       dec_t2 = p1_dec_valid && p1_dec_ok && !p1_dec_fef;

  reg        wr_valid_q;
  reg [31:0] wr_sidx_q;
  reg [23:0] wr_data_q;
  reg [ 3:0] t2_log2_q;

  assign smp_ready = !metric_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      wr_sidx_q  <= 32'd0;
      wr_data_q  <= 24'd0;
      t2_log2_q  <= 4'd0;
    end else begin
      wr_valid_q <= smp_fire;
      if (smp_fire) begin
        wr_sidx_q <= smp_sidx;
        wr_data_q <= {smp_q, smp_i};
      end
      if (dec_t2) t2_log2_q <= s2_log2;
    end
  end

  // ==========================================================================
  // Ring
  // ==========================================================================
  wire        mr_req;
  wire [31:0] mr_sidx;
  wire        mr_gnt;
  wire        mr_valid;
  wire [23:0] mr_data;
  wire        ring_rr_valid;
  wire [95:0] ring_rr_data;

  // Transform reads wait while bol_trk forms the step at the guard found, so
  // that no window is read before the rotation of its samples is known.
  wire        ring_rr_req = rr_req && !trk_rot_wait;

  bol_gi_ring #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2)
  ) u_ring (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wr_valid_q),
      .wr_sidx (wr_sidx_q),
      .wr_data (wr_data_q),
      .mr_req  (mr_req),
      .mr_sidx (mr_sidx),
      .mr_gnt  (mr_gnt),
      .mr_valid(mr_valid),
      .mr_data (mr_data),
      .rr_req  (ring_rr_req),
      .rr_sidx (rr_sidx),
      .rr_gnt  (rr_gnt),
      .rr_valid(ring_rr_valid),
      .rr_data (ring_rr_data),
      .widx    (gi_widx)
  );

  // ==========================================================================
  // Rotation of samples older than the carrier step
  // ==========================================================================
  bol_gi_rot #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2)
  ) u_rot (
      .clk       (clk),
      .rst_n     (rst_n),
      .restart   (ctl_restart),
      .step_valid(trk_rot_valid),
      .step_sidx (trk_rot_sidx),
      .step_frac (trk_rot_step),
      .step_log2 (trk_rot_log2),
      .ring_widx (gi_widx),
      .rd_gnt    (rr_gnt),
      .rd_sidx   (rr_sidx),
      .rd_p1     (rr_p1),
      .rd_valid  (ring_rr_valid),
      .rd_data   (ring_rr_data),
      .rr_valid  (rr_valid),
      .rr_data   (rr_data)
  );

  // ==========================================================================
  // Guard-interval metric
  // ==========================================================================
  wire [15:0] stat_peak;
  wire [ 2:0] stat_hyp;
  wire        stat_found;

  // middle grid of the run that found the guard, and the P1 it follows
  wire signed [15:0] found_moff;
  wire               found_p1_ok;
  wire        [31:0] found_p1;

  bol_gi_metric u_metric (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctl_vec     (ctl_vec),
      .cfg_dvbt    (cfg_vec[CFG_DVBT_LSB]),
      .ctl_restart (ctl_restart),
      .ctl_gi_en   (ctl_gi_en),
      .t2_log2     (t2_log2_q),
      .p1_det_valid(p1_det_valid),
      .p1_det_sidx (p1_det_sidx),
      .p1_dec_valid(dec_t2),
      .p1_dec_log2 (s2_log2),
      .p1_dec_sidx (p1_dec_sidx),
      .in_valid    (smp_fire),
      .in_i        (smp_i),
      .in_q        (smp_q),
      .in_sidx     (smp_sidx),
      .busy        (metric_busy),
      .mr_req      (mr_req),
      .mr_sidx     (mr_sidx),
      .mr_gnt      (mr_gnt),
      .mr_valid    (mr_valid),
      .mr_data     (mr_data),
      .found_valid (gi_found_valid),
      .found_len   (gi_found_len),
      .found_log2  (gi_found_log2),
      .found_sidx  (gi_found_sidx),
      .found_off   (gi_found_off),
      .found_moff  (found_moff),
      .found_p1_ok (found_p1_ok),
      .found_p1    (found_p1),
      .stat_peak   (stat_peak),
      .stat_hyp    (stat_hyp),
      .stat_found  (stat_found),
      .gi_corr     (gi_corr)
  );

  // ==========================================================================
  // Frame timing and windows
  // ==========================================================================
  wire [ 7:0] stat_frm;
  wire [11:0] stat_sym;
  wire [15:0] stat_off;
  wire [ 2:0] stat_state;
  wire        stat_locked;
  wire [ 3:0] stat_align;

  // the metric's status word is zero above the quality
  wire        unused_peak = &{1'b0, stat_peak[15:12]};
  wire        sp_valid;
  wire [ 1:0] sp_phase;

  bol_gi_spphase u_spphase (
      .clk        (clk),
      .rst_n      (rst_n),
      .ch_id      (ch_id),
      .cfg_ktot   (cfg_vec[CFG_KTOT_LSB+:CFG_KTOT_W]),
      .ctl_restart(ctl_restart),
      .ctl_gen    (ctl_gen),
      .enable     (cfg_vec[CFG_DVBT_LSB] && ctl_win_en && !stat_align[0]),
      .fo_valid   (fo_valid),
      .fo_k       (fo_k),
      .fo_re      (fo_re),
      .fo_im      (fo_im),
      .fo_last    (fo_last),
      .fo_tag     (fo_tag),
      .sp_valid   (sp_valid),
      .sp_phase   (sp_phase)
  );

  bol_gi_win #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2),
      .TAG_W       (JT_W)
  ) u_win (
      .clk           (clk),
      .rst_n         (rst_n),
      .ch_id         (ch_id),
      .ctl_vec       (ctl_vec),
      .cfg_vec       (cfg_vec),
      .cfg_bank      (cfg_bank),
      .ctl_restart   (ctl_restart),
      .ctl_gen       (ctl_gen),
      .ctl_win_en    (ctl_win_en),
      .ctl_frq_load  (ctl_frq_load),
      .widx          (gi_widx),
      .p1_det_valid  (p1_det_valid),
      .p1_det_sidx   (p1_det_sidx),
      .p1_dec_valid  (p1_dec_valid),
      .p1_dec_ok     (p1_dec_ok),
      .p1_dec_s2     (p1_dec_s2),
      .p1_dec_fef    (p1_dec_fef),
      .p1_dec_sidx   (p1_dec_sidx),
      .found_valid   (gi_found_valid),
      .found_len     (gi_found_len),
      .found_log2    (gi_found_log2),
      .found_sidx    (gi_found_sidx),
      .found_moff    (found_moff),
      .found_p1_ok   (found_p1_ok),
      .found_p1      (found_p1),
      .trk_win_valid (trk_win_valid),
      .trk_win_off   (trk_win_off),
      .trk_win_frame (trk_win_frame),
      .trk_probe_done(trk_probe_done),
      .sp_valid      (sp_valid),
      .sp_phase      (sp_phase),
      .job_valid     (gi_job_valid),
      .job_ready     (gi_job_ready),
      .job_tag       (gi_job_tag),
      .frame_start   (gi_frame_start),
      .part_start    (gi_part_start),
      .ev_p1_miss    (gi_ev_p1_miss),
      .ev_fef        (gi_ev_fef),
      .fef_ok        (gi_fef_ok),
      .p1_slip       (gi_p1_slip),
      .stat_frm      (stat_frm),
      .stat_sym      (stat_sym),
      .stat_off      (stat_off),
      .stat_state    (stat_state),
      .stat_locked   (stat_locked),
      .stat_align    (stat_align),
      .sp_ok         (gi_sp_ok)
  );

  assign gi_part_frm = stat_frm;

  // ==========================================================================
  // Status
  // ==========================================================================
  assign gi_stat = {
    gi_found_log2,
    stat_off,
    stat_sym,
    stat_frm,
    stat_state,
    stat_locked,
    stat_found,
    stat_hyp,
    stat_align,
    stat_peak[11:0]
  };

endmodule
