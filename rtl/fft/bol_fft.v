// ============================================================================
// bol_fft.v : shared transform engine and job scheduler
// ============================================================================
`include "bol_ports.vh"

module bol_fft #(
    parameter NCH          = 2,
    parameter MAX_FFT_LOG2 = 15,
    parameter TAG_W        = `BOL_TAG_W,
    parameter INDEX_W      = 32,
    parameter SAMPLE_W     = 24,
    parameter DW           = 16,
    parameter BIN_W        = 16,
    parameter EXPONENT_W   = 6,
    parameter CHANNEL_W    = 2,
    parameter STATUS_W     = 64
) (
    input wire clk,
    input wire rst_n,

    // job requests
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
    output wire [      NCH-1:0] dat_break,

    // ring read
    output wire [           NCH-1:0] rr_req,
    output wire [   NCH*INDEX_W-1:0] rr_sidx,
    output wire [           NCH-1:0] rr_p1,
    input  wire [           NCH-1:0] rr_gnt,
    input  wire [           NCH-1:0] rr_valid,
    input  wire [NCH*4*SAMPLE_W-1:0] rr_data,
    input  wire [   NCH*INDEX_W-1:0] ring_widx,

    // impulse response source
    output wire [   NCH-1:0] cl_ready,
    input  wire [   NCH-1:0] cl_valid,
    input  wire [NCH*DW-1:0] cl_re,
    input  wire [NCH*DW-1:0] cl_im,

    // unload
    output wire                         fo_valid,
    output wire signed [     BIN_W-1:0] fo_k,
    output wire signed [        DW-1:0] fo_re,
    output wire signed [        DW-1:0] fo_im,
    output wire signed [EXPONENT_W-1:0] fo_exp,
    output wire                         fo_first,
    output wire                         fo_last,
    output wire        [     TAG_W-1:0] fo_tag,
    output wire                         fo_drop_valid,
    output wire        [     TAG_W-1:0] fo_drop_tag,

    // events and status
    output wire                 fft_ev_deadline,
    output wire [CHANNEL_W-1:0] fft_ev_ch,
    output wire [ STATUS_W-1:0] fft_stat
);

  `include "bol_defs.vh"

  wire            launch_valid;
  wire            launch_slot;
  wire [JT_W-1:0] launch_tag;
  wire [     1:0] abort;
  wire            small_wait;
  wire [     1:0] slot_act;
  wire            fin_valid;
  wire            fin_slot;
  wire            fin_drop;
  wire            eng_busy;

  bol_fft_sched #(
      .NCH      (NCH),
      .TAG_W    (JT_W),
      .CHANNEL_W(CH_W),
      .STATUS_W (STAT_W)
  ) u_sched (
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
      .dat_empty      (dat_empty),
      .cir_room       (cir_room),
      .ch_flush       (ch_flush),
      .dat_break      (dat_break),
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

  bol_fft_core #(
      .NCH         (NCH),
      .MAX_FFT_LOG2(MAX_FFT_LOG2),
      .TAG_W       (JT_W),
      .INDEX_W     (SIDX_W),
      .SAMPLE_W    (RING_W),
      .DW          (FFT_W),
      .BIN_W       (K_W),
      .EXPONENT_W  (EXP_W)
  ) u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .launch_valid (launch_valid),
      .launch_slot  (launch_slot),
      .launch_tag   (launch_tag),
      .abort        (abort),
      .small_wait   (small_wait),
      .slot_act     (slot_act),
      .fin_valid    (fin_valid),
      .fin_slot     (fin_slot),
      .fin_drop     (fin_drop),
      .eng_busy     (eng_busy),
      .rr_req       (rr_req),
      .rr_sidx      (rr_sidx),
      .rr_p1        (rr_p1),
      .rr_gnt       (rr_gnt),
      .rr_valid     (rr_valid),
      .rr_data      (rr_data),
      .ring_widx    (ring_widx),
      .cl_ready     (cl_ready),
      .cl_valid     (cl_valid),
      .cl_re        (cl_re),
      .cl_im        (cl_im),
      .fo_valid     (fo_valid),
      .fo_k         (fo_k),
      .fo_re        (fo_re),
      .fo_im        (fo_im),
      .fo_exp       (fo_exp),
      .fo_first     (fo_first),
      .fo_last      (fo_last),
      .fo_tag       (fo_tag),
      .fo_drop_valid(fo_drop_valid),
      .fo_drop_tag  (fo_drop_tag)
  );

endmodule
