// ============================================================================
// p1_chk.sv : bol_p1 interface and invariant assertions
// ============================================================================
module p1_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         ctl_restart,
    input logic         ctl_p1_en,
    input logic [  1:0] ctl_gen,
    input logic [  1:0] ch_id,
    input logic         tbl_req,
    input logic         tbl_ack,
    input logic [ 31:0] tbl_rdata,
    input logic         smp_valid,
    input logic         smp_ready,
    input logic         p1_job_valid,
    input logic         p1_job_ready,
    input logic [183:0] p1_job_tag,
    input logic         p1_room,
    input logic         p1_det_valid,
    input logic         p1_dec_valid,
    input logic         p1_dec_fef,
    input logic [  2:0] p1_dec_s1,
    input logic         fo_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bol_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire clear = ctl_restart || !ctl_p1_en;

  // every sample offered at the elementary rate is taken at once
  a_smp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) smp_valid |-> smp_ready)
  else $error("ERROR p1_chk: sample refused");

  // a job request holds with its tag until accepted, unless the channel clears
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_job_valid && !p1_job_ready && !clear |=> p1_job_valid && $stable(
      p1_job_tag
  ))
  else $error("ERROR p1_chk: job request dropped or changed");

  // fixed tag fields of a P1 job
  a_job_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_job_valid |-> p1_job_tag[JT_KIND_LSB+:KIND_W] == KIND_P1
                    && p1_job_tag[JT_CH_LSB+:CH_W] == ch_id
                    && p1_job_tag[JT_LOG2_LSB+:4] == 4'd10
                    && p1_job_tag[JT_STYPE_LSB+:STYPE_W] == STYPE_P1
                    && p1_job_tag[JT_GEN_LSB+:GEN_W] == ctl_gen
                    && p1_job_tag[JT_BIN0_LSB+:16] == 16'd512
                    && p1_job_tag[JT_NOUT_LSB+:16] == 16'd1024
                    && p1_job_tag[JT_K0_LSB+:K_W] == -16'sd512)
  else $error("ERROR p1_chk: job tag field");

  // result pulses last one cycle
  a_det_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) p1_det_valid |=> !p1_det_valid)
  else $error("ERROR p1_chk: detection pulse longer than a cycle");

  a_dec_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) p1_dec_valid |=> !p1_dec_valid)
  else $error("ERROR p1_chk: decode pulse longer than a cycle");

  a_fef :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_dec_valid |-> p1_dec_fef == (p1_dec_s1 == 3'b010))
  else $error("ERROR p1_chk: FEF flag disagrees with S1");

  // nothing is detected while the unit is disabled
  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !ctl_p1_en && $past(
      !ctl_p1_en
  ) |-> !p1_det_valid && !p1_dec_valid)
  else $error("ERROR p1_chk: result while disabled");

  // table bus acknowledge is one cycle and read data is low outside it
  a_tbl_ack :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ack |=> !tbl_ack)
  else $error("ERROR p1_chk: table acknowledge longer than a cycle");

  a_tbl_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !tbl_ack |-> tbl_rdata == 32'd0)
  else $error("ERROR p1_chk: table read data outside an acknowledge");

  a_tbl_req :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ack |-> tbl_req)
  else $error("ERROR p1_chk: acknowledge without a request");

  // control outputs are never unknown out of reset
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {smp_ready, p1_job_valid, p1_room, p1_det_valid, p1_dec_valid, tbl_ack}
  ))
  else $error("ERROR p1_chk: unknown control output");

  c_job :
  cover property (@(posedge clk) p1_job_valid && p1_job_ready);
  c_room_low_unload :
  cover property (@(posedge clk) fo_valid && !p1_room);

endmodule

bind bol_p1 p1_chk u_p1_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ctl_restart (ctl_restart),
    .ctl_p1_en   (ctl_p1_en),
    .ctl_gen     (ctl_gen),
    .ch_id       (ch_id),
    .tbl_req     (tbl_req),
    .tbl_ack     (tbl_ack),
    .tbl_rdata   (tbl_rdata),
    .smp_valid   (smp_valid),
    .smp_ready   (smp_ready),
    .p1_job_valid(p1_job_valid),
    .p1_job_ready(p1_job_ready),
    .p1_job_tag  (p1_job_tag),
    .p1_room     (p1_room),
    .p1_det_valid(p1_det_valid),
    .p1_dec_valid(p1_dec_valid),
    .p1_dec_fef  (p1_dec_fef),
    .p1_dec_s1   (p1_dec_s1),
    .fo_valid    (fo_valid)
);

// ============================================================================
// Decoder RAM ports and room
// ============================================================================
module p1_dec_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] dec_state,
    input logic        p1_room,
    input logic        cap_valid,
    input logic        pass_bin_rd,
    input logic        list_we,
    input logic        pass_issue,
    input logic [10:0] cap_count
);

  localparam logic [3:0] ST_CAPT = 4'd3;

  // bins are never read by a pass while a capture writes them
  a_bin_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(cap_valid && pass_bin_rd))
  else $error("ERROR p1_dec_chk: bin RAM written and read together");

  a_list_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(list_we && pass_issue))
  else $error("ERROR p1_dec_chk: carrier list written and read together");

  // room is withdrawn from the first captured bin to the end of the decode
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) dec_state >= ST_CAPT |-> !p1_room)
  else $error("ERROR p1_dec_chk: room while capturing or decoding");

  a_cap_count :
  assert property (@(posedge clk) disable iff (!rst_n) dec_state == ST_CAPT |-> cap_count < 11'd1024)
  else $error("ERROR p1_dec_chk: capture beyond 1,024 bins");

endmodule

bind bol_p1_dec p1_dec_chk u_p1_dec_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .dec_state  (dec_state),
    .p1_room    (p1_room),
    .cap_valid  (cap_valid),
    .pass_bin_rd(pass_bin_rd),
    .list_we    (list_we),
    .pass_issue (pass_issue),
    .cap_count  (cap_count)
);

// ============================================================================
// Metric history port
// ============================================================================
module p1_peak_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        hist_we,
    input logic        scan_run,
    input logic        met_valid,
    input logic        div_busy,
    input logic        peak_clear,
    input logic [ 1:0] det_state,
    input logic [15:0] grp_value,
    input logic [15:0] guard_level,
    input logic [ 8:0] pre_count,
    input logic [23:0] area_sum,
    input logic [ 8:0] area_high,
    input logic        scan_data_valid,
    input logic [ 9:0] scan_data_idx,
    input logic [15:0] hist_rdata,
    input logic        phasor_valid,
    input logic        det_valid
);

  localparam logic [1:0] ST_REPORT = 2'd3;
  localparam int AREA_GROUPS = 256;

  // shadow of the groups written since the last reset, clear or report
  logic [15:0] shadow            [AREA_GROUPS];
  logic [ 7:0] shadow_ptr;
  logic [ 8:0] shadow_fill;
  logic [23:0] shadow_sum;
  logic [ 8:0] shadow_high;
  logic [23:0] shadow_leave;
  logic        shadow_leave_high;

  assign shadow_leave      = (shadow_fill == 9'(AREA_GROUPS)) ? 24'(shadow[shadow_ptr]) : 24'd0;
  assign shadow_leave_high = (shadow_fill == 9'(AREA_GROUPS)) && shadow[shadow_ptr] >= guard_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_ptr  <= 8'd0;
      shadow_fill <= 9'd0;
      shadow_sum  <= 24'd0;
      shadow_high <= 9'd0;
    end else if (peak_clear || det_state == ST_REPORT) begin
      shadow_fill <= 9'd0;
      shadow_sum  <= 24'd0;
      shadow_high <= 9'd0;
    end else if (hist_we) begin
      shadow[shadow_ptr] <= grp_value;
      shadow_ptr         <= shadow_ptr + 8'd1;
      shadow_sum         <= shadow_sum + 24'(grp_value) - shadow_leave;
      shadow_high        <= shadow_high + 9'(grp_value >= guard_level) - 9'(shadow_leave_high);
      if (shadow_fill != 9'(AREA_GROUPS)) shadow_fill <= shadow_fill + 9'd1;
    end
  end

  // the area sum and its guard count hold exactly the groups written since
  // the last clear, at most the last 256, and never a word from before it
  a_area_fill :
  assert property (@(posedge clk) disable iff (!rst_n) pre_count == shadow_fill)
  else $error("ERROR p1_peak_chk: area fill count %0d against %0d", pre_count, shadow_fill);

  a_area_sum :
  assert property (@(posedge clk) disable iff (!rst_n) area_sum == shadow_sum)
  else $error("ERROR p1_peak_chk: area sum %0d against %0d", area_sum, shadow_sum);

  a_area_high :
  assert property (@(posedge clk) disable iff (!rst_n) area_high == shadow_high)
  else $error("ERROR p1_peak_chk: area guard count %0d against %0d", area_high, shadow_high);

  // every group written since reset, at its own write count
  logic [  15:0] history         [1024];
  logic [1023:0] history_written;
  logic [   9:0] history_count;
  logic [   9:0] scan_addr;

  assign scan_addr = history_count + scan_data_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_written <= '0;
      history_count   <= 10'd0;
    end else if (hist_we) begin
      history[history_count]         <= grp_value;
      history_written[history_count] <= 1'b1;
      history_count                  <= history_count + 10'd1;
    end
  end

  // the scan reads the 1,024 groups oldest first, every one written since reset
  a_scan_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_data_valid |-> history_written[scan_addr] && hist_rdata == history[scan_addr])
  else
    $error(
        "ERROR p1_peak_chk: scan word %0d reads %0d against group %0d",
        scan_data_idx,
        hist_rdata,
        history[scan_addr]
    );

  a_area_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      area_sum <= 24'(pre_count) * 24'd65535 && area_high <= pre_count)
  else $error("ERROR p1_peak_chk: area sum beyond its groups");

  // the history scan never overlaps a history write
  a_hist_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(hist_we && scan_run))
  else $error("ERROR p1_peak_chk: history written during its scan");

  // a phasor entered the sum since the last clear or report
  logic phasor_seen;
  logic report_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phasor_seen <= 1'b0;
      report_kept <= 1'b0;
    end else begin
      report_kept <= det_state == ST_REPORT && !peak_clear && phasor_seen;
      if (peak_clear || det_state == ST_REPORT) phasor_seen <= 1'b0;
      else if (phasor_valid) phasor_seen <= 1'b1;
    end
  end

  // a detection is reported exactly when its phasor sum holds a sample
  a_det_sum :
  assert property (@(posedge clk) disable iff (!rst_n) det_valid == report_kept)
  else $error("ERROR p1_peak_chk: detection report disagrees with its phasor sum");

  // a new metric never arrives while the divider still works on the last one
  a_div_rate :
  assert property (@(posedge clk) disable iff (!rst_n) met_valid |-> !div_busy)
  else $error("ERROR p1_peak_chk: metric faster than the divider");

endmodule

bind bol_p1_peak p1_peak_chk u_p1_peak_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .hist_we        (hist_we),
    .scan_run       (scan_run),
    .met_valid      (met_valid),
    .div_busy       (div_busy),
    .peak_clear     (peak_clear),
    .det_state      (det_state),
    .grp_value      (grp_value),
    .guard_level    (guard_level),
    .pre_count      (pre_count),
    .area_sum       (area_sum),
    .area_high      (area_high),
    .scan_data_valid(scan_data_valid),
    .scan_data_idx  (scan_data_idx),
    .hist_rdata     (hist_rdata),
    .phasor_valid   (phasor_valid),
    .det_valid      (det_valid)
);
