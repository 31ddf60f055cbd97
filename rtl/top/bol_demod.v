// ============================================================================
// bol_demod.v : demodulator front end top level
// ============================================================================
`include "bol_ports.vh"

module bol_demod #(
    parameter NCH          = 2,
    parameter MAX_FFT_LOG2 = 15,
    parameter ADC_W        = 12
) (
    // core clock and reset
    input wire clk,
    input wire rst_n,

    // ADC, one clock and reset per channel
    input  wire [      NCH-1:0] adc_clk,
    input  wire [      NCH-1:0] adc_rst_n,
    input  wire [NCH*ADC_W-1:0] adc_i,
    input  wire [NCH*ADC_W-1:0] adc_q,
    output wire [   NCH*10-1:0] tuner_gain,

    // APB4 slave
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [23:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    // cells to the demapper
    output wire        cell_tvalid,
    input  wire        cell_tready,
    output wire [47:0] cell_tdata,
    output wire [47:0] cell_tuser,
    output wire [ 1:0] cell_tid,
    output wire        cell_tlast,

    // P2 and TPS cells to the L1 decoder
    output wire        l1_tvalid,
    input  wire        l1_tready,
    output wire [47:0] l1_tdata,
    output wire [47:0] l1_tuser,
    output wire [ 1:0] l1_tid,
    output wire        l1_tlast,

    output wire irq
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  // ==========================================================================
  // Port widths against their definitions
  // ==========================================================================
  // A width that differs instantiates a module that does not exist, so that
  // every tool stops at elaboration.
  generate
    if (`BOL_TAG_W != JT_W) begin : g_tag_w_differs
      bol_tag_w_differs_from_jt_w u_check ();
    end
    if (`BOL_CFG_W != CFG_W) begin : g_cfg_w_differs
      bol_cfg_w_differs_from_cfg_w u_check ();
    end
    if (`BOL_BANKS_W != 2 * CFG_W) begin : g_banks_w_differs
      bol_banks_w_differs_from_cfg_w u_check ();
    end
    if (`BOL_CTL_W != CTL_W) begin : g_ctl_w_differs
      bol_ctl_w_differs_from_ctl_w u_check ();
    end
    if (`BOL_GIC_W != GIC_W) begin : g_gic_w_differs
      bol_gic_w_differs_from_gic_w u_check ();
    end
  endgenerate

  // ==========================================================================
  // Core reset
  // ==========================================================================
  wire rst_core_n;

  bol_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_core_n)
  );

  // ==========================================================================
  // Shared nets
  // ==========================================================================
  // configuration and control from the registers
  wire        [        NCH*2*CFG_W-1:0] csr_cfg;
  wire        [                NCH-1:0] csr_cfg_cur;
  wire        [          NCH*CTL_W-1:0] csr_ctl;
  wire        [                NCH-1:0] csr_restart;
  wire        [                NCH-1:0] csr_cfg_loaded;
  wire        [                NCH-1:0] csr_drained;

  // table bus
  wire        [                NCH-1:0] tbl_req;
  wire                                  tbl_we;
  wire        [           TBL_ID_W-1:0] tbl_id;
  wire        [         TBL_ADDR_W-1:0] tbl_addr;
  wire        [                   31:0] tbl_wdata;
  wire        [                NCH-1:0] tbl_ack;
  wire        [             NCH*32-1:0] tbl_rdata;

  // job requests
  wire        [                NCH-1:0] p1_job_valid;
  wire        [                NCH-1:0] p1_job_ready;
  wire        [           NCH*JT_W-1:0] p1_job_tag;
  wire        [                NCH-1:0] dat_job_valid;
  wire        [                NCH-1:0] dat_job_ready;
  wire        [           NCH*JT_W-1:0] dat_job_tag;
  wire        [                NCH-1:0] cir_job_valid;
  wire        [                NCH-1:0] cir_job_ready;
  wire        [           NCH*JT_W-1:0] cir_job_tag;
  wire        [                NCH-1:0] p1_room;
  wire        [                NCH-1:0] dat_room;
  wire        [                NCH-1:0] dat_empty;
  wire        [                NCH-1:0] dat_break;
  wire        [                NCH-1:0] cir_room;

  // ring read ports and CIR load sources
  wire        [                NCH-1:0] rr_req;
  wire        [         NCH*SIDX_W-1:0] rr_sidx;
  wire        [                NCH-1:0] rr_p1;
  wire        [                NCH-1:0] rr_gnt;
  wire        [                NCH-1:0] rr_valid;
  wire        [       NCH*4*RING_W-1:0] rr_data;
  wire        [         NCH*SIDX_W-1:0] ring_widx;
  wire        [                NCH-1:0] cl_ready;
  wire        [                NCH-1:0] cl_valid;
  wire        [          NCH*FFT_W-1:0] cl_re;
  wire        [          NCH*FFT_W-1:0] cl_im;
  wire        [                NCH-1:0] ch_flush;

  // transform output bus, broadcast to every destination
  wire                                  fo_valid;
  wire signed [                K_W-1:0] fo_k;
  wire signed [              FFT_W-1:0] fo_re;
  wire signed [              FFT_W-1:0] fo_im;
  wire signed [              EXP_W-1:0] fo_exp;
  wire                                  fo_first;
  wire                                  fo_last;
  wire        [               JT_W-1:0] fo_tag;
  wire                                  fo_drop_valid;
  wire        [               JT_W-1:0] fo_drop_tag;
  wire                                  fft_ev_deadline;
  wire        [               CH_W-1:0] fft_ev_ch;
  wire        [             STAT_W-1:0] fft_stat;

  // channel events and status
  wire        [           NCH*EV_W-1:0] ch_ev;
  wire        [NCH*ST_NUNIT*STAT_W-1:0] ch_stat;
  wire        [                NCH-1:0] ctl_acq;
  wire        [                NCH-1:0] ctl_cfg_wait;
  wire        [                NCH-1:0] cell_frame_done;
  wire        [                NCH-1:0] cell_frame_done_bank;
  wire        [                NCH-1:0] gi_frame_start;

  // equalized cells and generations to the captures
  wire        [                NCH-1:0] cap_eq_beat;
  wire        [         NCH*CELL_W-1:0] cap_eq_re;
  wire        [         NCH*CELL_W-1:0] cap_eq_im;
  wire        [          NCH*CSI_W-1:0] cap_eq_csi;
  wire        [          NCH*CLS_W-1:0] cap_eq_cls;
  wire        [            NCH*K_W-1:0] cap_eq_k;
  wire        [                NCH-1:0] cap_eq_first;
  wire        [                NCH-1:0] cap_eq_last;
  wire        [           NCH*JT_W-1:0] cap_eq_tag;
  wire        [          NCH*GEN_W-1:0] cap_ctl_gen;
  wire        [                NCH-1:0] cap_ce_valid;
  wire        [                NCH-1:0] cap_ce_beat;
  wire        [                NCH-1:0] cap_ce_last;

  // cell streams into the output mux
  wire        [                NCH-1:0] co_valid;
  wire        [                NCH-1:0] co_ready;
  wire        [     NCH*OUT_DATA_W-1:0] co_data;
  wire        [     NCH*OUT_USER_W-1:0] co_user;
  wire        [                NCH-1:0] co_last;
  wire        [                NCH-1:0] co_l1;

  // ==========================================================================
  // Channels
  // ==========================================================================
  genvar ch;
  generate
    for (ch = 0; ch < NCH; ch = ch + 1) begin : g_ch

      wire [2*CFG_W-1:0] cfg_banks = csr_cfg[ch*2*CFG_W+:2*CFG_W];
      wire [  CFG_W-1:0] cfg_cur = csr_cfg_cur[ch] ? cfg_banks[CFG_W+:CFG_W] : cfg_banks[0+:CFG_W];
      wire [  CTL_W-1:0] ctl_vec = csr_ctl[ch*CTL_W+:CTL_W];

      // table bus returns
      wire               rsmp_tbl_ack;
      wire [       31:0] rsmp_tbl_rdata;
      wire               p1_tbl_ack;
      wire [       31:0] p1_tbl_rdata;
      wire               trk_tbl_ack;
      wire [       31:0] trk_tbl_rdata;
      wire               chest_tbl_ack;
      wire [       31:0] chest_tbl_rdata;
      wire               chest_wiener_wr;
      wire               eq_tbl_ack;
      wire [       31:0] eq_tbl_rdata;
      wire               cell_tbl_ack;
      wire [       31:0] cell_tbl_rdata;

      assign tbl_ack[ch] = rsmp_tbl_ack | p1_tbl_ack | trk_tbl_ack | chest_tbl_ack
                         | eq_tbl_ack | cell_tbl_ack;
      assign tbl_rdata[ch*32+:32] = rsmp_tbl_rdata | p1_tbl_rdata | trk_tbl_rdata
                                  | chest_tbl_rdata | eq_tbl_rdata | cell_tbl_rdata;

      // control
      wire                        ctl_restart;
      wire        [    GEN_W-1:0] ctl_gen;
      wire                        ctl_agc_fast;
      wire                        ctl_fe_freeze;
      wire                        ctl_p1_en;
      wire                        ctl_gi_en;
      wire                        ctl_win_en;
      wire                        ctl_cp_en;
      wire                        ctl_trk_en;
      wire                        ctl_trk_freeze;
      wire                        ctl_out_en;
      wire        [           15:0] rsmp_phase;
      wire                        chest_img_valid;
      wire                        chest_img_use;
      wire        [            3:0] chest_img_log2;
      wire signed [           15:0] chest_img_re;
      wire signed [           15:0] chest_img_im;
      wire        [    FRQ_W-1:0] ctl_frq_off;
      wire                        ctl_frq_load;

      // front-end streams
      wire                        adc_valid;
      wire                        adc_ready;
      wire signed [     HB_W-1:0] adc_out_i;
      wire signed [     HB_W-1:0] adc_out_q;
      wire                        adc_sig_present;
      wire                        adc_agc_burst;
      wire                        adc_ev_ovf;
      wire                        smp_valid;
      wire                        smp_ready;
      wire                        p1_smp_ready;
      wire                        gi_smp_ready;
      wire signed [    SMP_W-1:0] smp_i;
      wire signed [    SMP_W-1:0] smp_q;
      wire        [   SIDX_W-1:0] smp_sidx;

      // P1 results
      wire                        p1_det_valid;
      wire        [   SIDX_W-1:0] p1_det_sidx;
      wire                        p1_dec_valid;
      wire                        p1_dec_ok;
      wire        [          2:0] p1_dec_s1;
      wire        [          3:0] p1_dec_s2;
      wire                        p1_dec_fef;
      wire signed [          7:0] p1_dec_int;
      wire signed [         15:0] p1_dec_frac;
      wire        [   SIDX_W-1:0] p1_dec_sidx;

      // guard and windows
      wire                        gi_found_valid;
      // The guard result reaches software through the unit status words, so
      // these outputs have no consumer at the top.
      /* verilator lint_off UNUSEDSIGNAL */
      wire        [ GI_LEN_W-1:0] gi_found_len;
      wire        [   SIDX_W-1:0] gi_found_sidx;
      /* verilator lint_on UNUSEDSIGNAL */
      wire        [          3:0] gi_found_log2;
      wire signed [          9:0] gi_found_off;
      wire                        gi_ev_p1_miss;
      wire                        gi_ev_fef;
      wire                        gi_fef_ok;
      wire                        gi_p1_slip;
      wire                        gi_sp_ok;
      wire        [`BOL_GIC_W-1:0] gi_corr;

      // tracking
      wire signed [TRK_FRQ_W-1:0] trk_frq;
      wire signed [TRK_FRQ_W-1:0] trk_tim;
      wire                        trk_cp_valid;
      wire                        trk_cp_ok;
      // The CP offset is corrected inside the tracking unit and reported in
      // its status word.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [          7:0] trk_cp_off;
      /* verilator lint_on UNUSEDSIGNAL */
      wire                        trk_cpe_valid;
      wire signed [     PH_W-1:0] trk_cpe;
      wire        [     JT_W-1:0] trk_cpe_tag;
      wire                        trk_win_valid;
      wire signed [   WOFF_W-1:0] trk_win_off;
      wire        [    FRM_W-1:0] trk_win_frame;
      wire                        trk_probe_done;
      wire                        trk_rot_wait;
      wire                        trk_rot_valid;
      wire        [   SIDX_W-1:0] trk_rot_sidx;
      wire signed [         15:0] trk_rot_step;
      wire        [          3:0] trk_rot_log2;
      wire                        trk_collapse;
      wire                        trk_col_valid;

      // channel estimate to equalizer
      wire                        ce_valid;
      wire                        ce_ready;
      wire signed [    FFT_W-1:0] ce_cell_re;
      wire signed [    FFT_W-1:0] ce_cell_im;
      wire signed [    FFT_W-1:0] ce_h_re;
      wire signed [    FFT_W-1:0] ce_h_im;
      wire signed [    FFT_W-1:0] ce_h2_re;
      wire signed [    FFT_W-1:0] ce_h2_im;
      wire signed [    EXP_W-1:0] ce_exp_cell;
      wire signed [    EXP_W-1:0] ce_exp_h;
      wire        [    CLS_W-1:0] ce_cls;
      wire signed [    FFT_W-1:0] ce_ref;
      wire signed [      K_W-1:0] ce_k;
      wire                        ce_first;
      wire                        ce_last;
      wire        [     JT_W-1:0] ce_tag;
      wire                        ce_gap;

      // equalizer to cell mapper
      wire                        eq_valid;
      wire                        eq_ready;
      wire signed [   CELL_W-1:0] eq_re;
      wire signed [   CELL_W-1:0] eq_im;
      wire        [    CSI_W-1:0] eq_csi;
      wire        [    CLS_W-1:0] eq_cls;
      wire signed [      K_W-1:0] eq_k;
      wire                        eq_first;
      wire                        eq_last;
      wire        [     JT_W-1:0] eq_tag;
      wire                        eq_split;
      wire                        eq_csi_invalid;
      wire                        cell_ev_discont;
      wire                        cell_part_drop;
      wire                        gi_part_start;
      wire        [    FRM_W-1:0] gi_part_frm;

      // ------------------------------------------------------------------------
      // ADC front end
      // ------------------------------------------------------------------------
      bol_adc #(
          .ADC_W(ADC_W)
      ) u_adc (
          .adc_clk        (adc_clk[ch]),
          .adc_rst_n      (adc_rst_n[ch]),
          .adc_i          (adc_i[ch*ADC_W+:ADC_W]),
          .adc_q          (adc_q[ch*ADC_W+:ADC_W]),
          .clk            (clk),
          .rst_n          (rst_core_n),
          .ctl_vec        (ctl_vec),
          .ctl_restart    (ctl_restart),
          .ctl_agc_fast   (ctl_agc_fast),
          .ctl_fe_freeze  (ctl_fe_freeze),
          .ctl_lock       (ctl_out_en),
          .img_valid      (chest_img_valid),
          .img_use        (chest_img_use),
          .img_log2       (chest_img_log2),
          .img_re         (chest_img_re),
          .img_im         (chest_img_im),
          .adc_out_valid  (adc_valid),
          .adc_out_ready  (adc_ready),
          .adc_out_i      (adc_out_i),
          .adc_out_q      (adc_out_q),
          .tuner_gain     (tuner_gain[ch*GAIN_W+:GAIN_W]),
          .adc_sig_present(adc_sig_present),
          .adc_agc_burst  (adc_agc_burst),
          .adc_ev_ovf     (adc_ev_ovf),
          .adc_stat       (ch_stat[(ch*ST_NUNIT+ST_ADC)*STAT_W+:STAT_W])
      );

      // ------------------------------------------------------------------------
      // Resampler
      // ------------------------------------------------------------------------
      bol_rsmp u_rsmp (
          .clk           (clk),
          .rst_n         (rst_core_n),
          .ctl_vec       (ctl_vec),
          .ctl_restart   (ctl_restart),
          .ctl_frq_off   (ctl_frq_off),
          .trk_frq       (trk_frq),
          .trk_tim       (trk_tim),
          .gi_found_valid(gi_found_valid),
          .gi_found_off  (gi_found_off),
          .gi_found_log2 (gi_found_log2),
          .tbl_req       (tbl_req[ch]),
          .tbl_we        (tbl_we),
          .tbl_id        (tbl_id),
          .tbl_addr      (tbl_addr),
          .tbl_wdata     (tbl_wdata),
          .tbl_ack       (rsmp_tbl_ack),
          .tbl_rdata     (rsmp_tbl_rdata),
          .in_valid      (adc_valid),
          .in_ready      (adc_ready),
          .in_i          (adc_out_i),
          .in_q          (adc_out_q),
          .rsmp_valid    (smp_valid),
          .rsmp_ready    (smp_ready),
          .rsmp_i        (smp_i),
          .rsmp_q        (smp_q),
          .rsmp_sidx     (smp_sidx),
          .rsmp_stat     (ch_stat[(ch*ST_NUNIT+ST_RSMP)*STAT_W+:STAT_W]),
          .rsmp_phase    (rsmp_phase)
      );

      // The stream forks to two consumers. Each sees a beat only while the
      // other is ready too, so both take it in the same cycle exactly once.
      wire p1_smp_valid = smp_valid & gi_smp_ready;
      wire gi_smp_valid = smp_valid & p1_smp_ready;

      assign smp_ready = p1_smp_ready & gi_smp_ready;

      // ------------------------------------------------------------------------
      // P1 detection and decoding
      // ------------------------------------------------------------------------
      bol_p1 u_p1 (
          .clk          (clk),
          .rst_n        (rst_core_n),
          .ch_id        (ch[CH_W-1:0]),
          .ctl_vec      (ctl_vec),
          .ctl_restart  (ctl_restart),
          .ctl_gen      (ctl_gen),
          .ctl_p1_en    (ctl_p1_en),
          .adc_agc_burst(adc_agc_burst),
          .tbl_req      (tbl_req[ch]),
          .tbl_we       (tbl_we),
          .tbl_id       (tbl_id),
          .tbl_addr     (tbl_addr),
          .tbl_wdata    (tbl_wdata),
          .tbl_ack      (p1_tbl_ack),
          .tbl_rdata    (p1_tbl_rdata),
          .smp_valid    (p1_smp_valid),
          .smp_ready    (p1_smp_ready),
          .smp_i        (smp_i),
          .smp_q        (smp_q),
          .smp_sidx     (smp_sidx),
          .p1_job_valid (p1_job_valid[ch]),
          .p1_job_ready (p1_job_ready[ch]),
          .p1_job_tag   (p1_job_tag[ch*JT_W+:JT_W]),
          .p1_room      (p1_room[ch]),
          .fo_valid     (fo_valid),
          .fo_k         (fo_k),
          .fo_re        (fo_re),
          .fo_im        (fo_im),
          .fo_exp       (fo_exp),
          .fo_first     (fo_first),
          .fo_last      (fo_last),
          .fo_tag       (fo_tag),
          .p1_det_valid (p1_det_valid),
          .p1_det_sidx  (p1_det_sidx),
          .p1_dec_valid (p1_dec_valid),
          .p1_dec_ok    (p1_dec_ok),
          .p1_dec_s1    (p1_dec_s1),
          .p1_dec_s2    (p1_dec_s2),
          .p1_dec_fef   (p1_dec_fef),
          .p1_dec_int   (p1_dec_int),
          .p1_dec_frac  (p1_dec_frac),
          .p1_dec_sidx  (p1_dec_sidx),
          .p1_stat      (ch_stat[(ch*ST_NUNIT+ST_P1)*STAT_W+:STAT_W])
      );

      // ------------------------------------------------------------------------
      // Guard interval, sample ring and symbol windows
      // ------------------------------------------------------------------------
      bol_gi #(
          .MAX_FFT_LOG2(MAX_FFT_LOG2)
      ) u_gi (
          .clk           (clk),
          .rst_n         (rst_core_n),
          .ch_id         (ch[CH_W-1:0]),
          .ctl_vec       (ctl_vec),
          .cfg_vec       (cfg_cur),
          .cfg_bank      (csr_cfg_cur[ch]),
          .ctl_restart   (ctl_restart),
          .ctl_gen       (ctl_gen),
          .ctl_gi_en     (ctl_gi_en),
          .ctl_win_en    (ctl_win_en),
          .ctl_frq_load  (ctl_frq_load),
          .smp_valid     (gi_smp_valid),
          .smp_ready     (gi_smp_ready),
          .smp_i         (smp_i),
          .smp_q         (smp_q),
          .smp_sidx      (smp_sidx),
          .p1_det_valid  (p1_det_valid),
          .p1_det_sidx   (p1_det_sidx),
          .p1_dec_valid  (p1_dec_valid),
          .p1_dec_ok     (p1_dec_ok),
          .p1_dec_s2     (p1_dec_s2),
          .p1_dec_fef    (p1_dec_fef),
          .p1_dec_sidx   (p1_dec_sidx),
          .trk_win_valid (trk_win_valid),
          .trk_win_off   (trk_win_off),
          .trk_win_frame (trk_win_frame),
          .trk_probe_done(trk_probe_done),
          .trk_rot_wait  (trk_rot_wait),
          .trk_rot_valid (trk_rot_valid),
          .trk_rot_sidx  (trk_rot_sidx),
          .trk_rot_step  (trk_rot_step),
          .trk_rot_log2  (trk_rot_log2),
          .fo_valid      (fo_valid),
          .fo_k          (fo_k),
          .fo_re         (fo_re),
          .fo_im         (fo_im),
          .fo_last       (fo_last),
          .fo_tag        (fo_tag),
          .gi_job_valid  (dat_job_valid[ch]),
          .gi_job_ready  (dat_job_ready[ch]),
          .gi_job_tag    (dat_job_tag[ch*JT_W+:JT_W]),
          .rr_req        (rr_req[ch]),
          .rr_sidx       (rr_sidx[ch*SIDX_W+:SIDX_W]),
          .rr_p1         (rr_p1[ch]),
          .rr_gnt        (rr_gnt[ch]),
          .rr_valid      (rr_valid[ch]),
          .rr_data       (rr_data[ch*4*RING_W+:4*RING_W]),
          .gi_widx       (ring_widx[ch*SIDX_W+:SIDX_W]),
          .gi_found_valid(gi_found_valid),
          .gi_found_len  (gi_found_len),
          .gi_found_log2 (gi_found_log2),
          .gi_found_sidx (gi_found_sidx),
          .gi_found_off  (gi_found_off),
          .gi_frame_start(gi_frame_start[ch]),
          .gi_part_start (gi_part_start),
          .gi_part_frm   (gi_part_frm),
          .gi_ev_p1_miss (gi_ev_p1_miss),
          .gi_ev_fef     (gi_ev_fef),
          .gi_fef_ok     (gi_fef_ok),
          .gi_p1_slip    (gi_p1_slip),
          .gi_sp_ok      (gi_sp_ok),
          .gi_stat       (ch_stat[(ch*ST_NUNIT+ST_GI)*STAT_W+:STAT_W]),
          .gi_corr       (gi_corr)
      );

      // ------------------------------------------------------------------------
      // Tracking
      // ------------------------------------------------------------------------
      bol_trk #(
          .MAX_FFT_LOG2(MAX_FFT_LOG2)
      ) u_trk (
          .clk           (clk),
          .rst_n         (rst_core_n),
          .ch_id         (ch[CH_W-1:0]),
          .ctl_vec       (ctl_vec),
          .cfg_banks     (cfg_banks),
          .ctl_restart   (ctl_restart),
          .ctl_gen       (ctl_gen),
          .ctl_cp_en     (ctl_cp_en),
          .ctl_trk_en    (ctl_trk_en),
          .ctl_trk_freeze(ctl_trk_freeze),
          .gi_corr       (gi_corr),
          .gi_found_valid(gi_found_valid),
          .gi_found_log2 (gi_found_log2),
          .gi_found_len  (gi_found_len),
          .ring_widx     (ring_widx[ch*SIDX_W+:SIDX_W]),
          .tbl_req       (tbl_req[ch]),
          .tbl_we        (tbl_we),
          .tbl_id        (tbl_id),
          .tbl_addr      (tbl_addr),
          .tbl_wdata     (tbl_wdata),
          .tbl_ack       (trk_tbl_ack),
          .tbl_rdata     (trk_tbl_rdata),
          .fo_valid      (fo_valid),
          .fo_k          (fo_k),
          .fo_re         (fo_re),
          .fo_im         (fo_im),
          .fo_exp        (fo_exp),
          .fo_first      (fo_first),
          .fo_last       (fo_last),
          .fo_tag        (fo_tag),
          .trk_frq       (trk_frq),
          .trk_tim       (trk_tim),
          .trk_cp_valid  (trk_cp_valid),
          .trk_cp_ok     (trk_cp_ok),
          .trk_cp_off    (trk_cp_off),
          .trk_cpe_valid (trk_cpe_valid),
          .trk_cpe       (trk_cpe),
          .trk_cpe_tag   (trk_cpe_tag),
          .trk_win_valid (trk_win_valid),
          .trk_win_off   (trk_win_off),
          .trk_win_frame (trk_win_frame),
          .trk_probe_done(trk_probe_done),
          .trk_rot_wait  (trk_rot_wait),
          .trk_rot_valid (trk_rot_valid),
          .trk_rot_sidx  (trk_rot_sidx),
          .trk_rot_step  (trk_rot_step),
          .trk_rot_log2  (trk_rot_log2),
          .trk_collapse  (trk_collapse),
          .trk_col_valid (trk_col_valid),
          .trk_stat      (ch_stat[(ch*ST_NUNIT+ST_TRK)*STAT_W+:STAT_W])
      );

      // ------------------------------------------------------------------------
      // Channel estimation and data delay
      // ------------------------------------------------------------------------
      bol_chest #(
          .MAX_FFT_LOG2(MAX_FFT_LOG2)
      ) u_chest (
          .clk          (clk),
          .rst_n        (rst_core_n),
          .ch_id        (ch[CH_W-1:0]),
          .ctl_vec      (ctl_vec),
          .cfg_banks    (cfg_banks),
          .ctl_restart  (ctl_restart),
          .ctl_gen      (ctl_gen),
          .tbl_req      (tbl_req[ch]),
          .tbl_we       (tbl_we),
          .tbl_id       (tbl_id),
          .tbl_addr     (tbl_addr),
          .tbl_wdata    (tbl_wdata),
          .tbl_ack      (chest_tbl_ack),
          .tbl_rdata    (chest_tbl_rdata),
          .chest_wiener_wr(chest_wiener_wr),
          .fo_valid     (fo_valid),
          .fo_k         (fo_k),
          .fo_re        (fo_re),
          .fo_im        (fo_im),
          .fo_exp       (fo_exp),
          .fo_first     (fo_first),
          .fo_last      (fo_last),
          .fo_tag       (fo_tag),
          .fo_drop_valid(fo_drop_valid),
          .fo_drop_tag  (fo_drop_tag),
          .dat_room     (dat_room[ch]),
          .dat_empty    (dat_empty[ch]),
          .dat_break    (dat_break[ch]),
          .cir_room     (cir_room[ch]),
          .trk_cpe_valid(trk_cpe_valid),
          .trk_cpe      (trk_cpe),
          .trk_cpe_tag  (trk_cpe_tag),
          .cir_job_valid(cir_job_valid[ch]),
          .cir_job_ready(cir_job_ready[ch]),
          .cir_job_tag  (cir_job_tag[ch*JT_W+:JT_W]),
          .cl_ready     (cl_ready[ch]),
          .cl_valid     (cl_valid[ch]),
          .cl_re        (cl_re[ch*FFT_W+:FFT_W]),
          .cl_im        (cl_im[ch*FFT_W+:FFT_W]),
          .ce_valid     (ce_valid),
          .ce_ready     (ce_ready),
          .ce_cell_re   (ce_cell_re),
          .ce_cell_im   (ce_cell_im),
          .ce_h_re      (ce_h_re),
          .ce_h_im      (ce_h_im),
          .ce_h2_re     (ce_h2_re),
          .ce_h2_im     (ce_h2_im),
          .ce_exp_cell  (ce_exp_cell),
          .ce_exp_h     (ce_exp_h),
          .ce_cls       (ce_cls),
          .ce_ref       (ce_ref),
          .ce_k         (ce_k),
          .ce_first     (ce_first),
          .ce_last      (ce_last),
          .ce_tag       (ce_tag),
          .ce_gap       (ce_gap),
          .chest_stat   (ch_stat[(ch*ST_NUNIT+ST_CHEST)*STAT_W+:STAT_W]),
          .rsmp_phase   (rsmp_phase),
          .rsmp_freq    (ch_stat[(ch*ST_NUNIT+ST_RSMP)*STAT_W+:32]),
          .chest_img_valid(chest_img_valid),
          .chest_img_use  (chest_img_use),
          .chest_img_log2 (chest_img_log2),
          .chest_img_re   (chest_img_re),
          .chest_img_im   (chest_img_im)
      );

      // ------------------------------------------------------------------------
      // Equalizer
      // ------------------------------------------------------------------------
      bol_eq #(
          .MAX_FFT_LOG2(MAX_FFT_LOG2)
      ) u_eq (
          .clk        (clk),
          .rst_n      (rst_core_n),
          .ctl_vec    (ctl_vec),
          .cfg_banks  (cfg_banks),
          .ctl_restart(ctl_restart),
          .ctl_gen    (ctl_gen),
          .ctl_out_en (ctl_out_en),
          .tbl_req    (tbl_req[ch]),
          .tbl_we     (tbl_we),
          .tbl_id     (tbl_id),
          .tbl_addr   (tbl_addr),
          .tbl_wdata  (tbl_wdata),
          .tbl_ack    (eq_tbl_ack),
          .tbl_rdata  (eq_tbl_rdata),
          .chest_wiener_wr(chest_wiener_wr),
          .ce_valid   (ce_valid),
          .ce_ready   (ce_ready),
          .ce_cell_re (ce_cell_re),
          .ce_cell_im (ce_cell_im),
          .ce_h_re    (ce_h_re),
          .ce_h_im    (ce_h_im),
          .ce_h2_re   (ce_h2_re),
          .ce_h2_im   (ce_h2_im),
          .ce_exp_cell(ce_exp_cell),
          .ce_exp_h   (ce_exp_h),
          .ce_cls     (ce_cls),
          .ce_ref     (ce_ref),
          .ce_k       (ce_k),
          .ce_first   (ce_first),
          .ce_last    (ce_last),
          .ce_tag     (ce_tag),
          .ce_gap     (ce_gap),
          .eq_valid   (eq_valid),
          .eq_ready   (eq_ready),
          .eq_re      (eq_re),
          .eq_im      (eq_im),
          .eq_csi     (eq_csi),
          .eq_cls     (eq_cls),
          .eq_k       (eq_k),
          .eq_first   (eq_first),
          .eq_last    (eq_last),
          .eq_tag     (eq_tag),
          .eq_split   (eq_split),
          .eq_csi_invalid(eq_csi_invalid),
          .eq_stat    (ch_stat[(ch*ST_NUNIT+ST_EQ)*STAT_W+:STAT_W])
      );

      // ------------------------------------------------------------------------
      // Carrier maps and tags
      // ------------------------------------------------------------------------
      bol_cell #(
          .MAX_FFT_LOG2(MAX_FFT_LOG2)
      ) u_cell (
          .clk                 (clk),
          .rst_n               (rst_core_n),
          .cfg_banks           (cfg_banks),
          .ctl_restart         (ctl_restart),
          .ctl_gen             (ctl_gen),
          .ctl_out_en          (ctl_out_en),
          .gi_part_start       (gi_part_start),
          .gi_part_frm         (gi_part_frm),
          .tbl_req             (tbl_req[ch]),
          .tbl_we              (tbl_we),
          .tbl_id              (tbl_id),
          .tbl_addr            (tbl_addr),
          .tbl_wdata           (tbl_wdata),
          .tbl_ack             (cell_tbl_ack),
          .tbl_rdata           (cell_tbl_rdata),
          .eq_valid            (eq_valid),
          .eq_ready            (eq_ready),
          .eq_re               (eq_re),
          .eq_im               (eq_im),
          .eq_csi              (eq_csi),
          .eq_cls              (eq_cls),
          .eq_k                (eq_k),
          .eq_first            (eq_first),
          .eq_last             (eq_last),
          .eq_tag              (eq_tag),
          .eq_split            (eq_split),
          .eq_csi_invalid      (eq_csi_invalid),
          .co_valid            (co_valid[ch]),
          .co_ready            (co_ready[ch]),
          .co_data             (co_data[ch*OUT_DATA_W+:OUT_DATA_W]),
          .co_user             (co_user[ch*OUT_USER_W+:OUT_USER_W]),
          .co_last             (co_last[ch]),
          .co_l1               (co_l1[ch]),
          .cell_frame_done     (cell_frame_done[ch]),
          .cell_frame_done_bank(cell_frame_done_bank[ch]),
          .cell_ev_discont     (cell_ev_discont),
          .cell_part_drop      (cell_part_drop)
      );

      // capture taps
      assign cap_eq_beat[ch]              = eq_valid && eq_ready;
      assign cap_eq_re[ch*CELL_W+:CELL_W] = eq_re;
      assign cap_eq_im[ch*CELL_W+:CELL_W] = eq_im;
      assign cap_eq_csi[ch*CSI_W+:CSI_W]  = eq_csi;
      assign cap_eq_cls[ch*CLS_W+:CLS_W]  = eq_cls;
      assign cap_eq_k[ch*K_W+:K_W]        = eq_k;
      assign cap_eq_first[ch]             = eq_first;
      assign cap_eq_last[ch]              = eq_last;
      assign cap_eq_tag[ch*JT_W+:JT_W]    = eq_tag;
      assign cap_ctl_gen[ch*GEN_W+:GEN_W] = ctl_gen;
      assign cap_ce_valid[ch]             = ce_valid;
      assign cap_ce_beat[ch]              = ce_valid && ce_ready;
      assign cap_ce_last[ch]              = ce_last;

      // ------------------------------------------------------------------------
      // Acquisition and lock control
      // ------------------------------------------------------------------------
      bol_ctl u_ctl (
          .clk            (clk),
          .rst_n          (rst_core_n),
          .ctl_vec        (ctl_vec),
          .cfg_vec        (cfg_cur),
          .csr_restart    (csr_restart[ch]),
          .csr_cfg_loaded (csr_cfg_loaded[ch]),
          .csr_drained    (csr_drained[ch]),
          .adc_sig_present(adc_sig_present),
          .adc_ev_ovf     (adc_ev_ovf),
          .smp_take       (smp_valid && smp_ready),
          .p1_det_valid   (p1_det_valid),
          .p1_dec_valid   (p1_dec_valid),
          .p1_dec_ok      (p1_dec_ok),
          .p1_dec_s1      (p1_dec_s1),
          .p1_dec_s2      (p1_dec_s2),
          .p1_dec_fef     (p1_dec_fef),
          .p1_dec_int     (p1_dec_int),
          .p1_dec_frac    (p1_dec_frac),
          .gi_found_valid (gi_found_valid),
          .gi_frame_start (gi_frame_start[ch]),
          .gi_ev_p1_miss  (gi_ev_p1_miss),
          .gi_ev_fef      (gi_ev_fef),
          .gi_fef_ok      (gi_fef_ok),
          .gi_p1_slip     (gi_p1_slip),
          .gi_sp_ok       (gi_sp_ok),
          .trk_cp_valid   (trk_cp_valid),
          .trk_cp_ok      (trk_cp_ok),
          .trk_collapse   (trk_collapse),
          .trk_col_valid  (trk_col_valid),
          .fft_drop       (fo_drop_valid && (fo_drop_tag[JT_CH_LSB+:CH_W] == ch)),
          .fft_late       (fft_ev_deadline && (fft_ev_ch == ch)),
          .cell_discont   (cell_ev_discont),
          .cell_part_drop (cell_part_drop),
          .ctl_restart    (ctl_restart),
          .ctl_gen        (ctl_gen),
          .ctl_agc_fast   (ctl_agc_fast),
          .ctl_fe_freeze  (ctl_fe_freeze),
          .ctl_p1_en      (ctl_p1_en),
          .ctl_gi_en      (ctl_gi_en),
          .ctl_win_en     (ctl_win_en),
          .ctl_cp_en      (ctl_cp_en),
          .ctl_trk_en     (ctl_trk_en),
          .ctl_trk_freeze (ctl_trk_freeze),
          .ctl_out_en     (ctl_out_en),
          .ctl_acq        (ctl_acq[ch]),
          .ctl_cfg_wait   (ctl_cfg_wait[ch]),
          .ctl_frq_off    (ctl_frq_off),
          .ctl_frq_load   (ctl_frq_load),
          .ctl_ev         (ch_ev[ch*EV_W+:EV_W]),
          .ctl_stat       (ch_stat[(ch*ST_NUNIT+ST_CTL)*STAT_W+:STAT_W])
      );

      assign ch_flush[ch] = ctl_restart;

    end
  endgenerate

  // ==========================================================================
  // Shared transform engine
  // ==========================================================================
  bol_fft #(
      .NCH         (NCH),
      .MAX_FFT_LOG2(MAX_FFT_LOG2)
  ) u_fft (
      .clk            (clk),
      .rst_n          (rst_core_n),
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
      .dat_empty      (dat_empty),
      .cir_room       (cir_room),
      .ch_flush       (ch_flush),
      .dat_break      (dat_break),
      .rr_req         (rr_req),
      .rr_sidx        (rr_sidx),
      .rr_p1          (rr_p1),
      .rr_gnt         (rr_gnt),
      .rr_valid       (rr_valid),
      .rr_data        (rr_data),
      .ring_widx      (ring_widx),
      .cl_ready       (cl_ready),
      .cl_valid       (cl_valid),
      .cl_re          (cl_re),
      .cl_im          (cl_im),
      .fo_valid       (fo_valid),
      .fo_k           (fo_k),
      .fo_re          (fo_re),
      .fo_im          (fo_im),
      .fo_exp         (fo_exp),
      .fo_first       (fo_first),
      .fo_last        (fo_last),
      .fo_tag         (fo_tag),
      .fo_drop_valid  (fo_drop_valid),
      .fo_drop_tag    (fo_drop_tag),
      .fft_ev_deadline(fft_ev_deadline),
      .fft_ev_ch      (fft_ev_ch),
      .fft_stat       (fft_stat)
  );

  // ==========================================================================
  // Output ports
  // ==========================================================================
  bol_cell_mux #(
      .NCH(NCH)
  ) u_cell_mux (
      .clk        (clk),
      .rst_n      (rst_core_n),
      .in_valid   (co_valid),
      .in_ready   (co_ready),
      .in_data    (co_data),
      .in_user    (co_user),
      .in_last    (co_last),
      .in_l1      (co_l1),
      .cell_tvalid(cell_tvalid),
      .cell_tready(cell_tready),
      .cell_tdata (cell_tdata),
      .cell_tuser (cell_tuser),
      .cell_tid   (cell_tid),
      .cell_tlast (cell_tlast),
      .l1_tvalid  (l1_tvalid),
      .l1_tready  (l1_tready),
      .l1_tdata   (l1_tdata),
      .l1_tuser   (l1_tuser),
      .l1_tid     (l1_tid),
      .l1_tlast   (l1_tlast)
  );

  // ==========================================================================
  // Registers, tables and interrupts
  // ==========================================================================
  bol_csr #(
      .NCH         (NCH),
      .MAX_FFT_LOG2(MAX_FFT_LOG2),
      .ADC_W       (ADC_W)
  ) u_csr (
      .clk                 (clk),
      .rst_n               (rst_core_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .csr_cfg             (csr_cfg),
      .csr_cfg_cur         (csr_cfg_cur),
      .csr_ctl             (csr_ctl),
      .csr_restart         (csr_restart),
      .csr_cfg_loaded      (csr_cfg_loaded),
      .csr_drained         (csr_drained),
      .gi_frame_start      (gi_frame_start),
      .ctl_acq             (ctl_acq),
      .ctl_cfg_wait        (ctl_cfg_wait),
      .cell_frame_done     (cell_frame_done),
      .cell_frame_done_bank(cell_frame_done_bank),
      .dat_room            (dat_room),
      .ce_valid            (cap_ce_valid),
      .ce_beat             (cap_ce_beat),
      .ce_last             (cap_ce_last),
      .tbl_req             (tbl_req),
      .tbl_we              (tbl_we),
      .tbl_id              (tbl_id),
      .tbl_addr            (tbl_addr),
      .tbl_wdata           (tbl_wdata),
      .tbl_ack             (tbl_ack),
      .tbl_rdata           (tbl_rdata),
      .ch_ev               (ch_ev),
      .ch_stat             (ch_stat),
      .fft_ev_deadline     (fft_ev_deadline),
      .fft_ev_ch           (fft_ev_ch),
      .fft_stat            (fft_stat),
      .irq                 (irq),
      .fo_valid            (fo_valid),
      .fo_re               (fo_re),
      .fo_im               (fo_im),
      .fo_exp              (fo_exp),
      .fo_first            (fo_first),
      .fo_last             (fo_last),
      .fo_tag              (fo_tag),
      .eq_beat             (cap_eq_beat),
      .eq_re               (cap_eq_re),
      .eq_im               (cap_eq_im),
      .eq_csi              (cap_eq_csi),
      .eq_cls              (cap_eq_cls),
      .eq_k                (cap_eq_k),
      .eq_first            (cap_eq_first),
      .eq_last             (cap_eq_last),
      .eq_tag              (cap_eq_tag),
      .ctl_gen             (cap_ctl_gen)
  );

endmodule
