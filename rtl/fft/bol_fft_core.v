// ============================================================================
// bol_fft_core.v : transform engine, job slots and bank sets
// ============================================================================
// Slot 0 holds a job of 8K points or more in the large bank set, slot 1 a
// job of 4K or less in the small set. The engine runs one segment at a time:
// a load of up to 1,024 samples, one pass, or an unload of up to 1,024 bins.
// Slot 1 is served first at every segment boundary.
`include "bol_ports.vh"

module bol_fft_core #(
    parameter NCH          = 2,
    parameter MAX_FFT_LOG2 = 15,
    parameter TAG_W        = `BOL_TAG_W,
    parameter INDEX_W      = 32,
    parameter SAMPLE_W     = 24,
    parameter DW           = 16,
    parameter BIN_W        = 16,
    parameter EXPONENT_W   = 6
) (
    input wire clk,
    input wire rst_n,

    // job slots
    input  wire             launch_valid,
    input  wire             launch_slot,
    input  wire [TAG_W-1:0] launch_tag,
    input  wire [      1:0] abort,
    input  wire             small_wait,
    output reg  [      1:0] slot_act,
    output reg              fin_valid,
    output reg              fin_slot,
    output reg              fin_drop,
    output wire             eng_busy,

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
    output reg                          fo_drop_valid,
    output reg         [     TAG_W-1:0] fo_drop_tag
);

  `include "bol_defs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam MAX_FFT = 1 << MAX_FFT_LOG2;
  localparam P1_LOG2 = 10;
  localparam SEG_LOG2 = 10;
  localparam DROP_MARGIN = 64;
  localparam [SIDX_W-1:0] DROP_LIMIT = 2 * MAX_FFT - DROP_MARGIN;
  localparam EXPI_W = 8;
  localparam signed [EXPI_W-1:0] EXP_FLOOR = -32;
  localparam signed [EXPI_W-1:0] P1_EXP0 = -3;

  localparam [1:0] PH_LOAD = 2'd0;
  localparam [1:0] PH_PASS = 2'd1;
  localparam [1:0] PH_UNLD = 2'd2;

  localparam [2:0] EX_IDLE = 3'd0;
  localparam [2:0] EX_LOAD = 3'd1;
  localparam [2:0] EX_PASS = 3'd2;
  localparam [2:0] EX_UNLD = 3'd3;
  localparam [2:0] EX_DRAIN = 3'd4;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function [3:0] bit_len;
    input [DW-2:0] value;
    integer i;
    begin
      bit_len = 4'd0;
      for (i = 0; i < DW - 1; i = i + 1) if (value[i]) bit_len = i[3:0] + 4'd1;
    end
  endfunction

  function [SIDX_W-1:0] widx_of;
    input [CH_W-1:0] ch;
    integer c;
    begin
      widx_of = {SIDX_W{1'b0}};
      for (c = 0; c < NCH; c = c + 1) if (ch == c[CH_W-1:0]) widx_of = ring_widx[c*SIDX_W+:SIDX_W];
    end
  endfunction

  // ==========================================================================
  // Job slots
  // ==========================================================================
  reg        [  JT_W-1:0] sl_tag                                                     [0:1];
  reg        [       1:0] sl_phase                                                   [0:1];
  reg        [       2:0] sl_pass                                                    [0:1];
  reg        [      15:0] sl_pos                                                     [0:1];
  reg signed [EXPI_W-1:0] sl_exp                                                     [0:1];
  reg        [       3:0] sl_bits                                                    [0:1];
  reg        [       1:0] sl_cur;
  reg        [    DW-2:0] sl_or                                                      [0:1];

  // executor
  reg        [       2:0] ex_state;
  reg                     ex_slot;
  reg        [       1:0] ex_seg;
  reg                     ex_abort;
  reg                     ex_drop;
  reg        [  JT_W-1:0] ex_tag;
  reg        [       3:0] ex_log2;
  reg        [       1:0] ex_kind;
  reg        [  CH_W-1:0] ex_ch;
  reg                     ex_cur;
  reg        [      15:0] ex_pos;
  reg        [      15:0] ex_start;
  reg        [      15:0] ex_wpos;
  reg        [       2:0] ex_pass;
  reg                     ex_radix2;
  reg        [       3:0] ex_stride;
  reg        [       3:0] ex_twshift;
  reg signed [EXPI_W-1:0] ex_step;
  reg        [       4:0] ex_shift;
  reg        [    DW-2:0] ex_or;
  reg        [      24:0] ex_phase;

  wire       [      15:0] ex_n = 16'd1 << ex_log2;
  wire       [      15:0] ex_quarter = 16'd1 << (ex_log2 - 4'd2);
  wire                    ex_small = ex_slot;
  wire       [      15:0] ex_nout = ex_tag[JT_NOUT_LSB+:16];
  wire                    ex_inverse = (ex_kind == KIND_CIR);
  // A small job waiting for its launch holds the large one back too, so a
  // chain of small jobs does not wait one large pass each.
  wire                    preempt = (ex_slot == 1'b0) && (slot_act[1] || small_wait);
  wire       [SIDX_W-1:0] ex_wstart = ex_tag[JT_WSTART_LSB+:SIDX_W];

  function [3:0] job_log2;
    input [KIND_W-1:0] kind;
    input [3:0] log2n;
    begin
      job_log2 = (kind == KIND_P1) ? P1_LOG2[3:0] : log2n;
    end
  endfunction

  // ==========================================================================
  // Issue conditions
  // ==========================================================================
  wire seg_boundary = (ex_pos[SEG_LOG2-1:0] == {SEG_LOG2{1'b0}}) && (ex_pos != ex_start);

  wire load_ring = (ex_kind == KIND_DATA);
  wire load_p1 = (ex_kind == KIND_P1);
  wire load_cir = (ex_kind == KIND_CIR);
  // A ring request once raised is held until granted, so preemption waits
  // for the grant.
  reg ring_wait;
  wire load_more = (ex_state == EX_LOAD) && !ex_abort && (ex_pos < ex_n) &&
      (!(seg_boundary && preempt) || ring_wait);

  // P1 sample buffer, four ring words
  reg [4*RING_W-1:0] p1_buf[0:3];
  reg [1:0] p1_rd_ptr;
  reg [1:0] p1_wr_ptr;
  reg [2:0] p1_count;
  reg [1:0] p1_sub;
  reg [2:0] rr_inflight;

  wire ring_issue = load_more && (load_ring ||
      (load_p1 && ({1'b0, p1_count} + {1'b0, rr_inflight}) < 4'd4));
  wire ring_gnt = |(rr_gnt & (1 << ex_ch));
  wire ring_fire = ring_issue && ring_gnt;
  wire ring_back = |(rr_valid & (1 << ex_ch)) && (rr_inflight != 3'd0);

  reg [4*RING_W-1:0] ring_word;

  genvar c;
  generate
    for (c = 0; c < NCH; c = c + 1) begin : g_port
      assign rr_req[c]                 = ring_issue && (ex_ch == c);
      assign rr_sidx[c*SIDX_W+:SIDX_W] = ex_wstart + {{(SIDX_W - 16) {1'b0}}, ex_pos};
      assign rr_p1[c]                  = load_p1;
      assign cl_ready[c]               = load_more && load_cir && (ex_ch == c);
    end
  endgenerate

  // source of the running job's channel
  reg                 cl_valid_ch;
  reg signed [DW-1:0] cl_sample_re;
  reg signed [DW-1:0] cl_sample_im;
  integer             ch_sel;
  always @(*) begin
    cl_valid_ch  = 1'b0;
    cl_sample_re = {DW{1'b0}};
    cl_sample_im = {DW{1'b0}};
    ring_word    = {4 * RING_W{1'b0}};
    for (ch_sel = 0; ch_sel < NCH; ch_sel = ch_sel + 1) begin
      if (ex_ch == ch_sel[CH_W-1:0]) begin
        cl_valid_ch  = cl_valid[ch_sel];
        cl_sample_re = cl_re[ch_sel*FFT_W+:FFT_W];
        cl_sample_im = cl_im[ch_sel*FFT_W+:FFT_W];
        ring_word    = rr_data[ch_sel*4*RING_W+:4*RING_W];
      end
    end
  end

  wire cl_fire = load_more && load_cir && cl_valid_ch;

  wire pass_issue = (ex_state == EX_PASS) && !ex_abort && (ex_pos < ex_quarter);
  wire unld_issue = (ex_state == EX_UNLD) && !ex_abort && (ex_pos < ex_nout) &&
      !(seg_boundary && preempt);

  // P1 buffer output and rotation angle
  wire [RING_W-1:0] p1_sample = p1_buf[p1_rd_ptr][p1_sub*RING_W+:RING_W];
  wire p1_pop = (p1_count != 3'd0) && !ex_abort;
  wire [14:0] p1_angle = ex_phase[24:10] + {14'd0, ex_phase[9]};

  // ==========================================================================
  // Bank pipeline
  // ==========================================================================
  wire [EXP_W-1:0] ex_exp = sl_exp[ex_slot][EXP_W-1:0];
  wire path_busy;
  wire wr_valid;
  wire [DW-2:0] wr_mag;
  wire rot_out;

  bol_fft_datapath #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2),
      .DW          (DW),
      .SAMPLE_W    (RING_W),
      .BIN_W       (K_W),
      .EXPONENT_W  (EXP_W),
      .TAG_W       (JT_W)
  ) u_datapath (
      .clk         (clk),
      .rst_n       (rst_n),
      .ex_abort    (ex_abort),
      .ex_small    (ex_small),
      .ex_cur      (ex_cur),
      .ex_radix2   (ex_radix2),
      .ex_log2     (ex_log2),
      .ex_stride   (ex_stride),
      .ex_twshift  (ex_twshift),
      .ex_shift    (ex_shift),
      .ex_pos      (ex_pos),
      .ex_wpos     (ex_wpos),
      .ex_n        (ex_n),
      .ex_nout     (ex_nout),
      .ex_tag      (ex_tag),
      .ex_inverse  (ex_inverse),
      .ex_exp      (ex_exp),
      .pass_issue  (pass_issue),
      .unld_issue  (unld_issue),
      .load_ring   (load_ring),
      .load_cir    (load_cir),
      .ring_back   (ring_back),
      .ring_word   (ring_word),
      .cl_fire     (cl_fire),
      .cl_sample_re(cl_sample_re),
      .cl_sample_im(cl_sample_im),
      .p1_pop      (p1_pop),
      .p1_sample   (p1_sample),
      .p1_angle    (p1_angle),
      .path_busy   (path_busy),
      .wr_valid    (wr_valid),
      .wr_mag      (wr_mag),
      .rot_out     (rot_out),
      .fo_valid    (fo_valid),
      .fo_k        (fo_k),
      .fo_re       (fo_re),
      .fo_im       (fo_im),
      .fo_exp      (fo_exp),
      .fo_first    (fo_first),
      .fo_last     (fo_last),
      .fo_tag      (fo_tag)
  );

  // ==========================================================================
  // Ring overrun check
  // ==========================================================================
  reg  [       1:0] chk_en_s1;
  reg  [SIDX_W-1:0] chk_sum_s1      [0:1];
  reg  [SIDX_W-1:0] chk_widx_s1     [0:1];
  reg  [       1:0] chk_en_s2;
  reg  [SIDX_W-1:0] chk_diff_s2     [0:1];
  wire [       1:0] chk_hit;
  wire [       1:0] slot_free_now;
  wire [       1:0] slot_launch_now;

  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_chk
      wire [     1:0] kind = sl_tag[s][JT_KIND_LSB+:KIND_W];
      wire [CH_W-1:0] ch = sl_tag[s][JT_CH_LSB+:CH_W];
      wire            running = (ex_state == EX_LOAD) && (ex_slot == s);
      wire [    15:0] pos = running ? ex_pos : sl_pos[s];
      wire            en = slot_act[s] && (sl_phase[s] == PH_LOAD) && (kind != KIND_CIR);
      assign chk_hit[s] = chk_en_s2[s] && !chk_diff_s2[s][SIDX_W-1] &&
          (chk_diff_s2[s] >= DROP_LIMIT);
      assign slot_launch_now[s] = launch_valid && (launch_slot == s);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chk_en_s1[s] <= 1'b0;
          chk_en_s2[s] <= 1'b0;
        end else begin
          chk_en_s1[s] <= en && !slot_free_now[s] && !slot_launch_now[s];
          chk_en_s2[s] <= chk_en_s1[s] && !slot_free_now[s] && !slot_launch_now[s];
        end
      end

      always @(posedge clk) begin
        chk_sum_s1[s]  <= sl_tag[s][JT_WSTART_LSB+:SIDX_W] + {{(SIDX_W - 16) {1'b0}}, pos};
        chk_widx_s1[s] <= widx_of(ch);
        chk_diff_s2[s] <= chk_widx_s1[s] - chk_sum_s1[s];
      end
    end
  endgenerate

  // ==========================================================================
  // Executor
  // ==========================================================================
  wire pipe_busy = path_busy || (rr_inflight != 3'd0) || (p1_count != 3'd0);
  wire drain_done = (ex_state == EX_DRAIN) && !pipe_busy;

  wire pick_act = slot_act[1];
  wire [3:0] pick_log2 = job_log2(
      sl_tag[pick_act][JT_KIND_LSB+:KIND_W], sl_tag[pick_act][JT_LOG2_LSB+:4]
  );
  wire pick_slot = slot_act[1];
  wire [4:0] pick_npass = ({1'b0, pick_log2} + 5'd1) >> 1;
  wire [2:0] pick_pass = sl_pass[pick_slot];
  wire pick_radix2 = pick_log2[0] && ({2'd0, pick_pass} == pick_npass - 5'd1);
  wire signed [EXPI_W-1:0] pick_grow = pick_radix2 ? 8'sd2 : 8'sd3;
  wire signed [EXPI_W-1:0] pick_step_raw = pick_grow - 8'sd15 + $signed({4'd0, sl_bits[pick_slot]});
  wire signed [EXPI_W-1:0] pick_step_min = EXP_FLOOR - sl_exp[pick_slot];
  wire signed [EXPI_W-1:0] pick_step = (pick_step_raw < pick_step_min) ? pick_step_min :
      pick_step_raw;

  // abort and overrun requests against the running slot
  wire [1:0] kill = abort | chk_hit;
  wire kill_running = (ex_state != EX_IDLE) && kill[ex_slot];

  // request held for its grant
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ring_wait <= 1'b0;
    else ring_wait <= ring_issue && !ring_gnt && !kill_running;
  end
  wire [4:0] ex_npass = ({1'b0, ex_log2} + 5'd1) >> 1;

  assign slot_free_now[0] = drain_done && (ex_slot == 1'b0) && (ex_abort || kill[0] ||
      ((ex_seg == PH_UNLD) && (ex_pos >= ex_nout))) ||
      (kill[0] && !((ex_state != EX_IDLE) && (ex_slot == 1'b0)));
  assign slot_free_now[1] = drain_done && (ex_slot == 1'b1) && (ex_abort || kill[1] ||
      ((ex_seg == PH_UNLD) && (ex_pos >= ex_nout))) ||
      (kill[1] && !((ex_state != EX_IDLE) && (ex_slot == 1'b1)));

  assign eng_busy = (ex_state != EX_IDLE);

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ex_state      <= EX_IDLE;
      ex_slot       <= 1'b0;
      ex_seg        <= PH_LOAD;
      ex_abort      <= 1'b0;
      ex_drop       <= 1'b0;
      ex_pos        <= 16'd0;
      ex_start      <= 16'd0;
      ex_wpos       <= 16'd0;
      ex_or         <= {(DW - 1) {1'b0}};
      ex_phase      <= 25'd0;
      slot_act      <= 2'b00;
      sl_cur        <= 2'b00;
      fin_valid     <= 1'b0;
      fin_slot      <= 1'b0;
      fin_drop      <= 1'b0;
      fo_drop_valid <= 1'b0;
      p1_rd_ptr     <= 2'd0;
      p1_wr_ptr     <= 2'd0;
      p1_count      <= 3'd0;
      p1_sub        <= 2'd0;
      rr_inflight   <= 3'd0;
      for (i = 0; i < 2; i = i + 1) begin
        sl_phase[i] <= PH_LOAD;
        sl_pass[i]  <= 3'd0;
        sl_pos[i]   <= 16'd0;
        sl_exp[i]   <= {EXPI_W{1'b0}};
        sl_bits[i]  <= 4'd0;
        sl_or[i]    <= {(DW - 1) {1'b0}};
      end
    end else begin
      fin_valid     <= 1'b0;
      fin_drop      <= 1'b0;
      fo_drop_valid <= 1'b0;

      // launch
      if (launch_valid) begin
        slot_act[launch_slot] <= 1'b1;
        sl_phase[launch_slot] <= PH_LOAD;
        sl_pass[launch_slot] <= 3'd0;
        sl_pos[launch_slot] <= 16'd0;
        sl_exp[launch_slot]   <= (launch_tag[JT_KIND_LSB+:KIND_W] == KIND_P1) ? P1_EXP0 :
            {EXPI_W{1'b0}};
        sl_bits[launch_slot] <= 4'd0;
        sl_or[launch_slot] <= {(DW - 1) {1'b0}};
        sl_cur[launch_slot] <= 1'b0;
      end

      // abort or overrun of a slot that is not running
      for (i = 0; i < 2; i = i + 1) begin
        if (kill[i] && slot_act[i] && !((ex_state != EX_IDLE) && (ex_slot == i[0]))) begin
          slot_act[i] <= 1'b0;
          if (chk_hit[i] && !abort[i]) begin
            fo_drop_valid <= 1'b1;
            fo_drop_tag   <= sl_tag[i];
            fin_valid     <= 1'b1;
            fin_slot      <= i[0];
            fin_drop      <= 1'b1;
          end
        end
      end
      if (kill_running && !ex_abort) begin
        ex_abort <= 1'b1;
        ex_drop  <= chk_hit[ex_slot] && !abort[ex_slot];
      end

      // ring words in flight
      if (ring_fire && !ring_back) rr_inflight <= rr_inflight + 3'd1;
      else if (!ring_fire && ring_back) rr_inflight <= rr_inflight - 3'd1;

      // P1 sample buffer
      if (ring_back && load_p1 && !ex_abort) begin
        p1_buf[p1_wr_ptr] <= ring_word;
        p1_wr_ptr         <= p1_wr_ptr + 2'd1;
      end
      if (ex_abort) begin
        p1_count  <= 3'd0;
        p1_rd_ptr <= 2'd0;
        p1_wr_ptr <= 2'd0;
        p1_sub    <= 2'd0;
      end else begin
        if (p1_pop) begin
          p1_sub   <= p1_sub + 2'd1;
          ex_phase <= ex_phase + {{9{ex_tag[JT_FRAC_LSB+PH_W-1]}}, ex_tag[JT_FRAC_LSB+:PH_W]};
          if (p1_sub == 2'd3) p1_rd_ptr <= p1_rd_ptr + 2'd1;
        end
        p1_count <= p1_count + ((ring_back && load_p1) ? 3'd1 : 3'd0) -
            ((p1_pop && (p1_sub == 2'd3)) ? 3'd1 : 3'd0);
      end

      // block maximum of every word written
      if (wr_valid) ex_or <= ex_or | wr_mag;

      // write position of ring and rotator loads
      if (ring_back && load_ring && (ex_seg == PH_LOAD) && !ex_abort) ex_wpos <= ex_wpos + 16'd4;
      if (rot_out) ex_wpos <= ex_wpos + 16'd1;

      case (ex_state)
        EX_IDLE: begin
          ex_abort <= 1'b0;
          ex_drop  <= 1'b0;
          if ((slot_act[1] || (slot_act[0] && !small_wait)) && !kill[pick_slot]) begin
            ex_slot    <= pick_slot;
            ex_seg     <= sl_phase[pick_slot];
            ex_tag     <= sl_tag[pick_slot];
            ex_log2    <= pick_log2;
            ex_kind    <= sl_tag[pick_slot][JT_KIND_LSB+:KIND_W];
            ex_ch      <= sl_tag[pick_slot][JT_CH_LSB+:CH_W];
            ex_cur     <= sl_cur[pick_slot];
            ex_pass    <= pick_pass;
            ex_radix2  <= pick_radix2;
            ex_stride  <= pick_log2 - {pick_pass, 1'b0} - 4'd2;
            ex_twshift <= {pick_pass, 1'b0} + 4'd15 - pick_log2;
            ex_step    <= pick_step;
            ex_shift   <= pick_step[4:0] + 5'd16;
            ex_or      <= {(DW - 1) {1'b0}};
            ex_phase   <= 25'd0;
            case (sl_phase[pick_slot])
              PH_LOAD: begin
                ex_state <= EX_LOAD;
                ex_pos   <= sl_pos[pick_slot];
                ex_start <= sl_pos[pick_slot];
                ex_wpos  <= sl_pos[pick_slot];
              end
              PH_PASS: begin
                ex_state <= EX_PASS;
                ex_pos   <= 16'd0;
                ex_start <= 16'd0;
              end
              default: begin
                ex_state <= EX_UNLD;
                ex_pos   <= sl_pos[pick_slot];
                ex_start <= sl_pos[pick_slot];
              end
            endcase
          end
        end

        EX_LOAD: begin
          if (ring_fire) ex_pos <= ex_pos + 16'd4;
          if (cl_fire) ex_pos <= ex_pos + 16'd1;
          if (!load_more) ex_state <= EX_DRAIN;
        end

        EX_PASS: begin
          if (pass_issue) ex_pos <= ex_pos + 16'd1;
          else ex_state <= EX_DRAIN;
        end

        EX_UNLD: begin
          if (unld_issue) ex_pos <= ex_pos + 16'd1;
          else ex_state <= EX_DRAIN;
        end

        default: begin
          if (drain_done) begin
            ex_state <= EX_IDLE;
            if (ex_abort || kill[ex_slot]) begin
              slot_act[ex_slot] <= 1'b0;
              if (ex_drop || (chk_hit[ex_slot] && !abort[ex_slot] && !ex_abort)) begin
                fo_drop_valid <= 1'b1;
                fo_drop_tag   <= ex_tag;
                fin_valid     <= 1'b1;
                fin_slot      <= ex_slot;
                fin_drop      <= 1'b1;
              end
            end else begin
              case (ex_seg)
                PH_LOAD: begin
                  sl_pos[ex_slot] <= load_cir ? ex_pos : ex_wpos;
                  if ((load_cir ? ex_pos : ex_wpos) >= ex_n) begin
                    sl_phase[ex_slot] <= PH_PASS;
                    sl_pass[ex_slot]  <= 3'd0;
                    sl_bits[ex_slot]  <= bit_len(sl_or[ex_slot] | ex_or);
                    sl_or[ex_slot]    <= {(DW - 1) {1'b0}};
                  end else begin
                    sl_or[ex_slot] <= sl_or[ex_slot] | ex_or;
                  end
                end
                PH_PASS: begin
                  sl_exp[ex_slot]  <= sl_exp[ex_slot] + ex_step;
                  sl_cur[ex_slot]  <= !ex_cur;
                  sl_bits[ex_slot] <= bit_len(ex_or);
                  sl_pass[ex_slot] <= ex_pass + 3'd1;
                  if ({2'd0, ex_pass} + 5'd1 >= ex_npass) begin
                    sl_phase[ex_slot] <= PH_UNLD;
                    sl_pos[ex_slot]   <= 16'd0;
                  end
                end
                default: begin
                  sl_pos[ex_slot] <= ex_pos;
                  if (ex_pos >= ex_nout) begin
                    slot_act[ex_slot] <= 1'b0;
                    fin_valid         <= 1'b1;
                    fin_slot          <= ex_slot;
                  end
                end
              endcase
            end
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (launch_valid) sl_tag[launch_slot] <= launch_tag;
  end

endmodule
