// ============================================================================
// bol_gi_p1ev.v : P1 events, acquisition reference and echo filter
// ============================================================================
module bol_gi_p1ev (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               ctl_restart,
    input  wire               cfg_dvbt,
    input  wire               locked,
    input  wire        [31:0] widx,
    input  wire               p1_det_valid,
    input  wire        [31:0] p1_det_sidx,
    input  wire               p1_dec_valid,
    input  wire               p1_dec_ok,
    input  wire        [ 3:1] p1_dec_s2,
    input  wire               p1_dec_fef,
    input  wire        [31:0] p1_dec_sidx,
    input  wire               found_valid,
    input  wire        [12:0] found_len,
    input  wire        [ 3:0] found_log2,
    input  wire        [31:0] found_sidx,
    input  wire               trk_win_valid,
    input  wire signed [15:0] trk_win_off,
    input  wire               off_clear,
    input  wire               ctl_frq_load,
    input  wire        [31:0] wstart,
    input  wire               issue,
    input  wire               dec_take,
    output wire               dec_arrive,
    output reg                dec_pend,
    output reg                dec_ok,
    output reg                dec_fef,
    output reg         [ 3:0] dec_log2,
    output reg         [31:0] dec_sidx,
    output reg                det,
    output reg         [31:0] det_sidx,
    output reg                ref_valid,
    output reg         [31:0] ref_sidx,
    output reg         [ 3:0] ref_log2,
    output reg         [12:0] ref_gi,
    output reg signed  [15:0] off,
    output reg                acq_fef_seen,
    output reg         [ 7:0] acq_t2cnt,
    output reg         [31:0] acq_fef_sidx,
    output reg         [31:0] acq_t2_sidx,
    output reg                early
);

  localparam P1_LEN = 2048;

  // Samples from a P1 start by which its decode has arrived, as in bol_gi_win
  localparam P1_DECIDE = 10240;

  // Samples from the ring write index at an offset load to the first sample
  // that passed the derotator wholly after it: the CORDIC, the 63-tap channel
  // filter at 24 MS/s and the Farrow hold about 40 elementary-rate samples.
  localparam FRQ_SETTLE = 64;

  // ==========================================================================
  // S2[3:1] to FFT size
  // ==========================================================================
  reg [3:0] s2_log2;
  always @(*) begin
    case (p1_dec_s2)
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

  // ==========================================================================
  // Echo filter
  // ==========================================================================
  // A 0 dB echo past the guard can be detected and decoded as a P1 of its
  // own. A decode that starts less than N + N_G samples after the last
  // decoded T2 P1 is dropped, so the frame keeps the timing of the first
  // path. FEF P1s and failed decodes never set the reference, because a FEF
  // part can be shorter than N + N_G and the T2 P1 after it must pass.
  reg        last_valid_q;
  reg [31:0] last_sidx_q;
  reg [ 3:0] last_log2_q;

  wire [16:0] echo_span = ({16'd0, 1'b1} << last_log2_q) + {4'd0, ref_gi};
  wire signed [31:0] since_last = $signed(p1_dec_sidx - last_sidx_q);
  wire echo = last_valid_q && (since_last >= 0) && (since_last < $signed({15'd0, echo_span}));

  assign dec_arrive = p1_dec_valid && !echo;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_sidx_q  <= 32'd0;
      last_log2_q  <= 4'd10;
    end else if (ctl_restart) begin
      last_valid_q <= 1'b0;
      last_log2_q  <= 4'd10;
    end else if (dec_arrive && p1_dec_ok && !p1_dec_fef) begin
      last_valid_q <= 1'b1;
      last_sidx_q  <= p1_dec_sidx;
      last_log2_q  <= s2_log2;
    end
  end

  // ==========================================================================
  // P1 events and acquisition reference
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_pend  <= 1'b0;
      dec_ok    <= 1'b0;
      dec_fef   <= 1'b0;
      dec_log2  <= 4'd0;
      dec_sidx  <= 32'd0;
      det       <= 1'b0;
      det_sidx  <= 32'd0;
      ref_valid <= 1'b0;
      ref_sidx  <= 32'd0;
      ref_log2  <= 4'd10;
      ref_gi    <= 13'd0;
      off       <= 16'sd0;
    end else if (ctl_restart) begin
      dec_pend  <= 1'b0;
      det       <= 1'b0;
      ref_valid <= 1'b0;
      off       <= 16'sd0;
    end else begin
      if (dec_arrive) begin
        dec_pend <= 1'b1;
        dec_ok   <= p1_dec_ok;
        dec_fef  <= p1_dec_fef;
        dec_log2 <= s2_log2;
        dec_sidx <= p1_dec_sidx;
      end else if (dec_take) begin
        dec_pend <= 1'b0;
      end

      if (p1_det_valid) begin
        det      <= 1'b1;
        det_sidx <= p1_det_sidx;
      end else if (dec_take || ($signed(widx - det_sidx) > P1_DECIDE)) begin
        det <= 1'b0;
      end

      // T2 references the last decoded P1, DVB-T the guard-interval result
      if (dec_arrive && p1_dec_ok && !p1_dec_fef && !cfg_dvbt) begin
        ref_valid <= 1'b1;
        ref_sidx  <= p1_dec_sidx + P1_LEN;
        ref_log2  <= s2_log2;
      end else if (found_valid && cfg_dvbt) begin
        ref_valid <= 1'b1;
        ref_sidx  <= found_sidx;
        ref_log2  <= found_log2;
      end
      if (found_valid) ref_gi <= found_len;

      // a re-anchored acquisition frame starts at the P1 timing
      if (off_clear) off <= 16'sd0;
      else if (trk_win_valid) off <= trk_win_off;
    end
  end

  // ==========================================================================
  // Offset load floor
  // ==========================================================================
  // An acquisition window that starts before the offset from P1 took effect
  // is skipped, because its samples carry the old offset. The floor is
  // dropped at the first window issued past it, so the modulo compare never
  // sees a floor older than one acquisition.
  reg         floor_valid_q;
  reg  [31:0] floor_q;

  wire signed [31:0] floor_diff = $signed(wstart - floor_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_valid_q <= 1'b0;
      floor_q       <= 32'd0;
      early         <= 1'b0;
    end else begin
      if (ctl_restart) begin
        floor_valid_q <= 1'b0;
      end else if (ctl_frq_load) begin
        floor_valid_q <= 1'b1;
        floor_q       <= widx + FRQ_SETTLE;
      end else if (issue || locked) begin
        floor_valid_q <= 1'b0;
      end
      early <= floor_valid_q && !locked && (floor_diff < 0);
    end
  end

  // ==========================================================================
  // FEF phase
  // ==========================================================================
  // T2 frames decoded since the last FEF P1, counted until lock so that the
  // flywheel starts in phase with the FEF parts. The starts of that FEF P1
  // and of the first T2 P1 after it are kept for the phase check at lock.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_fef_seen <= 1'b0;
      acq_t2cnt    <= 8'd0;
      acq_fef_sidx <= 32'd0;
      acq_t2_sidx  <= 32'd0;
    end else if (ctl_restart) begin
      acq_fef_seen <= 1'b0;
      acq_t2cnt    <= 8'd0;
    end else if (dec_arrive && p1_dec_ok && !locked && !cfg_dvbt) begin
      if (p1_dec_fef) begin
        acq_fef_seen <= 1'b1;
        acq_t2cnt    <= 8'd0;
        acq_fef_sidx <= p1_dec_sidx;
      end else if (acq_t2cnt != 8'hFF) begin
        acq_t2cnt <= acq_t2cnt + 1'b1;
        if (acq_t2cnt == 8'd0) acq_t2_sidx <= p1_dec_sidx;
      end
    end
  end

endmodule
