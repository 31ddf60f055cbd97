// ============================================================================
// bol_p1.v : P1 detection and decoding of one channel
// ============================================================================
`include "bol_ports.vh"

module bol_p1 (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire        [   1:0] ch_id,
    // the unit reads only the P1 and CPS fields of the control vector
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        [`BOL_CTL_W-1:0] ctl_vec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                 ctl_restart,
    input  wire        [   1:0] ctl_gen,
    input  wire                 ctl_p1_en,
    input  wire                 adc_agc_burst,
    // table bus
    input  wire                 tbl_req,
    input  wire                 tbl_we,
    input  wire        [   3:0] tbl_id,
    input  wire        [  14:0] tbl_addr,
    input  wire        [  31:0] tbl_wdata,
    output wire                 tbl_ack,
    output wire        [  31:0] tbl_rdata,
    // elementary-rate samples
    input  wire                 smp_valid,
    output wire                 smp_ready,
    input  wire signed [  11:0] smp_i,
    input  wire signed [  11:0] smp_q,
    input  wire        [  31:0] smp_sidx,
    // P1 job and unload bus
    output wire                 p1_job_valid,
    input  wire                 p1_job_ready,
    output wire        [`BOL_TAG_W-1:0] p1_job_tag,
    output wire                 p1_room,
    input  wire                 fo_valid,
    input  wire signed [  15:0] fo_k,
    input  wire signed [  15:0] fo_re,
    input  wire signed [  15:0] fo_im,
    // bins are compared only with bins of the same job, so the exponent is unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire signed [   5:0] fo_exp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                 fo_first,
    input  wire                 fo_last,
    input  wire        [`BOL_TAG_W-1:0] fo_tag,
    // results
    output wire                 p1_det_valid,
    output wire        [  31:0] p1_det_sidx,
    output wire                 p1_dec_valid,
    output wire                 p1_dec_ok,
    output wire        [   2:0] p1_dec_s1,
    output wire        [   3:0] p1_dec_s2,
    output wire                 p1_dec_fef,
    output wire signed [   7:0] p1_dec_int,
    output wire signed [  15:0] p1_dec_frac,
    output wire        [  31:0] p1_dec_sidx,
    output wire        [  63:0] p1_stat
);

  // the shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  `include "bol_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] S1_FEF = 3'b010;

  // Samples after a burst sample within which a P1 that started before it
  // can still be decided, the deadline of 10,240 with room for late area
  // triggers
  localparam signed [31:0] BURST_KEEP = 32'sd16384;

  // --------------------------------------------------------------------------
  // Control fields
  // --------------------------------------------------------------------------
  wire               p1_clear = ctl_restart || !ctl_p1_en;
  wire        [15:0] cfg_thr = ctl_vec[CTL_P1THR_LSB+:16];
  wire        [ 7:0] cfg_frac = ctl_vec[CTL_P1FRAC_LSB+:8];
  wire        [ 7:0] cfg_lim = ctl_vec[CTL_P1LIM_LSB+:8];
  wire        [15:0] cfg_q = ctl_vec[CTL_P1Q_LSB+:16];
  wire        [15:0] cfg_cps = ctl_vec[CTL_CPS_LSB+:CTL_CPS_W];

  // --------------------------------------------------------------------------
  // Correlators
  // --------------------------------------------------------------------------
  wire               corr_valid;
  wire signed [26:0] corr_re;
  wire signed [26:0] corr_im;
  wire        [15:0] corr_em;
  wire        [31:0] corr_sidx;
  wire               corr_full;

  bol_p1_corr u_corr (
      .clk       (clk),
      .rst_n     (rst_n),
      .corr_clear(p1_clear),
      .smp_valid (smp_valid),
      .smp_ready (smp_ready),
      .smp_i     (smp_i),
      .smp_q     (smp_q),
      .smp_sidx  (smp_sidx),
      .corr_valid(corr_valid),
      .corr_re   (corr_re),
      .corr_im   (corr_im),
      .corr_em   (corr_em),
      .corr_sidx (corr_sidx),
      .corr_full (corr_full)
  );

  // --------------------------------------------------------------------------
  // Magnitude and angle
  // --------------------------------------------------------------------------
  wire        vec_done;
  wire [28:0] vec_mag;
  wire [15:0] vec_ang;
  reg  [15:0] vec_em;
  reg  [31:0] vec_sidx;
  reg         vec_full;

  bol_p1_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .vec_start(corr_valid),
      .vec_re   (corr_re),
      .vec_im   (corr_im),
      .vec_done (vec_done),
      .vec_mag  (vec_mag),
      .vec_ang  (vec_ang)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_em   <= 16'd0;
      vec_sidx <= 32'd0;
      vec_full <= 1'b0;
    end else if (corr_valid) begin
      vec_em   <= corr_em;
      vec_sidx <= corr_sidx;
      vec_full <= corr_full;
    end
  end

  // --------------------------------------------------------------------------
  // Peak and coarse timing
  // --------------------------------------------------------------------------
  wire               det_valid;
  wire        [31:0] det_sidx;
  wire        [31:0] det_lead;
  wire signed [15:0] det_frac;
  wire        [15:0] det_peak;

  bol_p1_peak u_peak (
      .clk       (clk),
      .rst_n     (rst_n),
      .peak_clear(p1_clear),
      .cfg_thr   (cfg_thr),
      .cfg_frac  (cfg_frac),
      .met_valid (vec_done && !p1_clear),
      .met_mag   (vec_mag),
      .met_ang   (vec_ang),
      .met_em    (vec_em),
      .met_sidx  (vec_sidx),
      .met_full  (vec_full),
      .det_valid (det_valid),
      .det_sidx  (det_sidx),
      .det_lead  (det_lead),
      .det_frac  (det_frac),
      .det_peak  (det_peak)
  );

  assign p1_det_valid = det_valid;
  assign p1_det_sidx  = det_sidx;

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  wire [ 9:0] map_carrier;
  wire        map_bit;
  wire [ 8:0] scr_item;
  wire        scr_bit;
  wire        pat_rd;
  wire [ 7:0] pat_addr;
  wire [31:0] pat_word;

  bol_p1_tbl u_tbl (
      .clk        (clk),
      .rst_n      (rst_n),
      .tbl_req    (tbl_req),
      .tbl_we     (tbl_we),
      .tbl_id     (tbl_id),
      .tbl_addr   (tbl_addr),
      .tbl_wdata  (tbl_wdata),
      .tbl_ack    (tbl_ack),
      .tbl_rdata  (tbl_rdata),
      .map_carrier(map_carrier),
      .map_bit    (map_bit),
      .scr_item   (scr_item),
      .scr_bit    (scr_bit),
      .pat_rd     (pat_rd),
      .pat_addr   (pat_addr),
      .pat_word   (pat_word)
  );

  // --------------------------------------------------------------------------
  // Job, bins and decoding
  // --------------------------------------------------------------------------
  wire dec_drop;
  wire dec_ok_raw;

  bol_p1_dec u_dec (
      .clk         (clk),
      .rst_n       (rst_n),
      .dec_clear   (p1_clear),
      .ch_id       (ch_id),
      .ctl_gen     (ctl_gen),
      .cfg_cps     (cfg_cps),
      .cfg_lim     (cfg_lim),
      .cfg_q       (cfg_q),
      .det_valid   (det_valid),
      .det_sidx    (det_sidx),
      .det_lead    (det_lead),
      .det_frac    (det_frac),
      .p1_job_valid(p1_job_valid),
      .p1_job_ready(p1_job_ready),
      .p1_job_tag  (p1_job_tag),
      .p1_room     (p1_room),
      .fo_valid    (fo_valid),
      .fo_k        (fo_k),
      .fo_re       (fo_re),
      .fo_im       (fo_im),
      .fo_first    (fo_first),
      .fo_last     (fo_last),
      .fo_tag      (fo_tag),
      .map_carrier (map_carrier),
      .map_bit     (map_bit),
      .scr_item    (scr_item),
      .scr_bit     (scr_bit),
      .pat_rd      (pat_rd),
      .pat_addr    (pat_addr),
      .pat_word    (pat_word),
      .dec_valid   (p1_dec_valid),
      .dec_ok      (dec_ok_raw),
      .dec_s1      (p1_dec_s1),
      .dec_s2      (p1_dec_s2),
      .dec_int     (p1_dec_int),
      .dec_frac    (p1_dec_frac),
      .dec_sidx    (p1_dec_sidx),
      .dec_drop    (dec_drop)
  );

  assign p1_dec_fef = p1_dec_s1 == S1_FEF;

  // --------------------------------------------------------------------------
  // Decisions spoilt by ADC clipping
  // --------------------------------------------------------------------------
  // A P1 whose samples or decision meet the AGC's burst mode is reported as a
  // failed decode. The ADC clips then, and the coarse timing of such a P1 has
  // been seen hundreds of samples late.
  reg        burst_seen_q;
  reg [31:0] burst_sidx_q;

  // The last burst sample is forgotten once no pending decision can start
  // before it, so the modulo compare below never sees an index 2^31 old.
  wire burst_old = $signed(smp_sidx - burst_sidx_q) > BURST_KEEP;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_seen_q <= 1'b0;
      burst_sidx_q <= 32'd0;
    end else if (ctl_restart) begin
      burst_seen_q <= 1'b0;
    end else if (adc_agc_burst && smp_valid && smp_ready) begin
      burst_seen_q <= 1'b1;
      burst_sidx_q <= smp_sidx;
    end else if (burst_old) begin
      burst_seen_q <= 1'b0;
    end
  end

  wire burst_hit = adc_agc_burst || (burst_seen_q && ($signed(burst_sidx_q - p1_dec_sidx) >= 0));

  assign p1_dec_ok = dec_ok_raw && !burst_hit;

  // --------------------------------------------------------------------------
  // Status word
  // --------------------------------------------------------------------------
  reg [ 2:0] stat_s1;
  reg [ 3:0] stat_s2;
  reg        stat_ok;
  reg [ 7:0] stat_int;
  reg [15:0] stat_frac;
  reg [15:0] stat_peak;
  reg [ 7:0] stat_det_count;
  reg [ 7:0] stat_fail_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_s1         <= 3'd0;
      stat_s2         <= 4'd0;
      stat_ok         <= 1'b0;
      stat_int        <= 8'd0;
      stat_frac       <= 16'd0;
      stat_peak       <= 16'd0;
      stat_det_count  <= 8'd0;
      stat_fail_count <= 8'd0;
    end else begin
      if (det_valid) begin
        stat_peak      <= det_peak;
        stat_det_count <= stat_det_count + 8'd1;
      end
      if (p1_dec_valid) begin
        stat_s1   <= p1_dec_s1;
        stat_s2   <= p1_dec_s2;
        stat_ok   <= p1_dec_ok;
        stat_int  <= p1_dec_int;
        stat_frac <= p1_dec_frac;
      end
      if ((p1_dec_valid && !p1_dec_ok) || dec_drop) stat_fail_count <= stat_fail_count + 8'd1;
    end
  end

  assign p1_stat = {
    stat_fail_count, stat_det_count, stat_peak, stat_frac, stat_int, stat_ok, stat_s2, stat_s1
  };

endmodule
