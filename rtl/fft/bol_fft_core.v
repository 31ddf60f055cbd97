// ============================================================================
// bol_fft_core.v : transform engine, job slots and bank sets
// ============================================================================
// Slot 0 holds a job of 8K points or more in the large bank set, slot 1 a
// job of 4K or less in the small set. The engine runs one segment at a time:
// a load of up to 1,024 samples, one pass, or an unload of up to 1,024 bins.
// Slot 1 is served first at every segment boundary.
module bol_fft_core #(
    parameter NCH          = 2,
    parameter MAX_FFT_LOG2 = 15
) (
    clk,
    rst_n,

    // job slots
    launch_valid,
    launch_slot,
    launch_tag,
    abort,
    small_wait,
    slot_act,
    fin_valid,
    fin_slot,
    fin_drop,
    eng_busy,

    // ring read
    rr_req,
    rr_sidx,
    rr_gnt,
    rr_valid,
    rr_data,
    ring_widx,

    // impulse response source
    cl_ready,
    cl_valid,
    cl_re,
    cl_im,

    // unload
    fo_valid,
    fo_k,
    fo_re,
    fo_im,
    fo_exp,
    fo_first,
    fo_last,
    fo_tag,
    fo_drop_valid,
    fo_drop_tag
);

  `include "bol_defs.vh"

  input wire clk;
  input wire rst_n;

  // job slots
  input wire launch_valid;
  input wire launch_slot;
  input wire [JT_W-1:0] launch_tag;
  input wire [1:0] abort;
  input wire small_wait;
  output reg [1:0] slot_act;
  output reg fin_valid;
  output reg fin_slot;
  output reg fin_drop;
  output wire eng_busy;

  // ring read
  output wire [NCH-1:0] rr_req;
  output wire [NCH*SIDX_W-1:0] rr_sidx;
  input wire [NCH-1:0] rr_gnt;
  input wire [NCH-1:0] rr_valid;
  input wire [NCH*4*RING_W-1:0] rr_data;
  input wire [NCH*SIDX_W-1:0] ring_widx;

  // impulse response source
  output wire [NCH-1:0] cl_ready;
  input wire [NCH-1:0] cl_valid;
  input wire [NCH*FFT_W-1:0] cl_re;
  input wire [NCH*FFT_W-1:0] cl_im;

  // unload
  output reg fo_valid;
  output reg signed [K_W-1:0] fo_k;
  output reg signed [FFT_W-1:0] fo_re;
  output reg signed [FFT_W-1:0] fo_im;
  output reg signed [EXP_W-1:0] fo_exp;
  output reg fo_first;
  output reg fo_last;
  output reg [JT_W-1:0] fo_tag;
  output reg fo_drop_valid;
  output reg [JT_W-1:0] fo_drop_tag;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam MAX_FFT = 1 << MAX_FFT_LOG2;
  localparam LAW = MAX_FFT_LOG2 - 2;
  localparam DW = FFT_W;
  localparam MW = 2 * DW;
  localparam P1_LOG2 = 10;
  localparam SEG_LOG2 = 10;
  localparam DROP_MARGIN = 64;
  localparam [SIDX_W-1:0] DROP_LIMIT = 2 * MAX_FFT - DROP_MARGIN;
  localparam EXPI_W = 8;
  localparam signed [EXPI_W-1:0] EXP_FLOOR = -32;
  localparam signed [EXPI_W-1:0] P1_EXP0 = -3;
  localparam P1_SHIFT = 13;  // Q1.16 rotation, three fraction bits kept
  localparam PASS_LAT = 7;  // read stage to write stage
  localparam ROT_LAT = 7;  // rotator input stage to write stage

  localparam [1:0] PH_LOAD = 2'd0;
  localparam [1:0] PH_PASS = 2'd1;
  localparam [1:0] PH_UNLD = 2'd2;

  localparam [2:0] EX_IDLE = 3'd0;
  localparam [2:0] EX_LOAD = 3'd1;
  localparam [2:0] EX_PASS = 3'd2;
  localparam [2:0] EX_UNLD = 3'd3;
  localparam [2:0] EX_DRAIN = 3'd4;

  // ==========================================================================
  // Address helpers
  // ==========================================================================
  // bank: base-4 digit sum mod 4, the radix-2 bit (odd sizes, bit 0) counts two
  function [1:0] bank_of;
    input [15:0] addr;
    input odd;
    reg     [15:0] digits;
    reg     [ 1:0] sum;
    integer        i;
    begin
      digits = odd ? {1'b0, addr[15:1]} : addr;
      sum    = odd ? {addr[0], 1'b0} : 2'd0;
      for (i = 0; i < 8; i = i + 1) sum = sum + digits[2*i+:2];
      bank_of = sum;
    end
  endfunction

  function [15:0] digit_rev;
    input [15:0] value;
    integer i;
    begin
      for (i = 0; i < 8; i = i + 1) digit_rev[2*i+:2] = value[14-2*i+:2];
    end
  endfunction

  // memory address of output bin k
  function [15:0] bin_addr;
    input [15:0] bin;
    input [3:0] log2n;
    reg [15:0] low;
    begin
      if (!log2n[0]) begin
        bin_addr = digit_rev(bin) >> (5'd16 - log2n);
      end else begin
        low      = bin & ((16'd1 << (log2n - 4'd1)) - 16'd1);
        bin_addr = ((digit_rev(low) >> (5'd17 - log2n)) << 1) | {15'd0, bin[log2n-4'd1]};
      end
    end
  endfunction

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

  function [DW-2:0] mag_bits;
    input [DW-1:0] value;
    begin
      mag_bits = value[DW-2:0] ^ {(DW - 1) {value[DW-1]}};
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
  wire                    ex_odd = ex_log2[0];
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

  // ==========================================================================
  // Pass address generation
  // ==========================================================================
  wire [15:0] pass_mask = (16'd1 << ex_stride) - 16'd1;
  wire [15:0] pass_low = ex_pos & pass_mask;
  wire [15:0] pass_base = ((ex_pos >> ex_stride) << (ex_stride + 4'd2)) | pass_low;
  wire [14:0] tw_step = pass_low[14:0] << ex_twshift;

  reg [15:0] pass_addr[0:3];
  integer q;
  always @(*) begin
    for (q = 0; q < 4; q = q + 1) begin
      if (ex_radix2) pass_addr[q] = {ex_pos[13:0], q[1:0]};
      else pass_addr[q] = pass_base + (q[15:0] << ex_stride);
    end
  end

  // unload address
  wire [      15:0] unld_bin = (ex_tag[JT_BIN0_LSB+:16] + ex_pos) & (ex_n - 16'd1);
  wire [      15:0] unld_addr = bin_addr(unld_bin, ex_log2);

  // ==========================================================================
  // Read stage
  // ==========================================================================
  reg               rd_valid;
  reg  [       3:0] rd_en;
  reg  [       1:0] rd_bank                                                        [0:3];
  reg  [   LAW-1:0] rd_word                                                        [0:3];
  reg               rd_set;
  reg               rd_mem;
  reg               rd_pass;
  reg  [      14:0] tw_idx                                                         [0:2];

  // unload labels
  reg  [   K_W-1:0] unld_k_s1;
  reg               unld_first_s1;
  reg               unld_last_s1;

  // rotator input
  reg               rot_valid_s1;
  reg  [RING_W-1:0] rot_sample_s1;

  wire [RING_W-1:0] p1_sample = p1_buf[p1_rd_ptr][p1_sub*RING_W+:RING_W];
  wire              p1_pop = (p1_count != 3'd0) && !ex_abort;
  wire [      14:0] p1_angle = ex_phase[24:10] + {14'd0, ex_phase[9]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid     <= 1'b0;
      rd_en        <= 4'd0;
      rd_pass      <= 1'b0;
      rot_valid_s1 <= 1'b0;
    end else begin
      rd_valid     <= pass_issue || unld_issue;
      rd_en        <= pass_issue ? 4'b1111 : (unld_issue ? 4'b0001 : 4'b0000);
      rd_pass      <= pass_issue;
      rot_valid_s1 <= p1_pop;
    end
  end

  always @(posedge clk) begin
    rd_set <= ex_small;
    rd_mem <= ex_cur;
    for (q = 0; q < 4; q = q + 1) begin
      if (pass_issue) begin
        rd_bank[q] <= bank_of(pass_addr[q], ex_odd);
        rd_word[q] <= pass_addr[q][LAW+1:2];
      end else begin
        rd_bank[q] <= bank_of(unld_addr, ex_odd);
        rd_word[q] <= unld_addr[LAW+1:2];
      end
    end
    if (p1_pop) tw_idx[0] <= p1_angle;
    else tw_idx[0] <= ex_radix2 ? 15'd0 : tw_step;
    tw_idx[1]     <= ex_radix2 ? 15'd0 : {tw_step[13:0], 1'b0};
    tw_idx[2]     <= ex_radix2 ? 15'd0 : tw_step + {tw_step[13:0], 1'b0};
    unld_k_s1     <= ex_tag[JT_K0_LSB+:K_W] + ex_pos;
    unld_first_s1 <= (ex_pos == 16'd0);
    unld_last_s1  <= (ex_pos == ex_nout - 16'd1);
    rot_sample_s1 <= p1_sample;
  end

  // ==========================================================================
  // Bank sets
  // ==========================================================================
  reg             wr_valid;
  reg  [     3:0] wr_en;
  reg  [     1:0] wr_bank  [0:3];
  reg  [ LAW-1:0] wr_word  [0:3];
  reg  [  MW-1:0] wr_data  [0:3];
  reg             wr_set;
  reg             wr_mem;
  wire [4*MW-1:0] rd_lanes;

  bol_fft_banks #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2),
      .MW          (MW)
  ) u_banks (
      .clk     (clk),
      .rd_valid(rd_valid),
      .rd_en   (rd_en),
      .rd_bank ({rd_bank[3], rd_bank[2], rd_bank[1], rd_bank[0]}),
      .rd_word ({rd_word[3], rd_word[2], rd_word[1], rd_word[0]}),
      .rd_set  (rd_set),
      .rd_mem  (rd_mem),
      .rd_data (rd_lanes),
      .wr_valid(wr_valid),
      .wr_en   (wr_en),
      .wr_bank ({wr_bank[3], wr_bank[2], wr_bank[1], wr_bank[0]}),
      .wr_word ({wr_word[3], wr_word[2], wr_word[1], wr_word[0]}),
      .wr_data ({wr_data[3], wr_data[2], wr_data[1], wr_data[0]}),
      .wr_set  (wr_set),
      .wr_mem  (wr_mem)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================
  reg           rd_valid_s2;
  reg           rd_pass_s2;
  reg [K_W-1:0] unld_k_s2;
  reg           unld_first_s2;
  reg           unld_last_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s2 <= 1'b0;
      rd_pass_s2  <= 1'b0;
    end else begin
      rd_valid_s2 <= rd_valid && !ex_abort;
      rd_pass_s2  <= rd_pass;
    end
  end

  always @(posedge clk) begin
    unld_k_s2     <= unld_k_s1;
    unld_first_s2 <= unld_first_s1;
    unld_last_s2  <= unld_last_s1;
  end

  wire [MW-1:0] lane_data[0:3];
  assign lane_data[0] = rd_lanes[0*MW+:MW];
  assign lane_data[1] = rd_lanes[1*MW+:MW];
  assign lane_data[2] = rd_lanes[2*MW+:MW];
  assign lane_data[3] = rd_lanes[3*MW+:MW];

  // ==========================================================================
  // Butterfly
  // ==========================================================================
  reg  [4*DW-1:0] bf_x_re;
  reg  [4*DW-1:0] bf_x_im;
  wire [4*DW-1:0] bf_y_re;
  wire [4*DW-1:0] bf_y_im;
  reg             bf_radix2;

  always @(posedge clk) begin
    bf_radix2 <= ex_radix2;
    for (q = 0; q < 4; q = q + 1) begin
      bf_x_re[q*DW+:DW] <= lane_data[q][DW-1:0];
      bf_x_im[q*DW+:DW] <= lane_data[q][MW-1:DW];
    end
  end

  wire signed [17:0] tw_re[0:2];
  wire signed [17:0] tw_im[0:2];

  genvar t;
  generate
    for (t = 0; t < 3; t = t + 1) begin : g_twiddle
      bol_fft_twiddle u_twiddle (
          .clk (clk),
          .idx (tw_idx[t]),
          .w_re(tw_re[t]),
          .w_im(tw_im[t])
      );
    end
  endgenerate

  bol_fft_bfly #(
      .DW(DW)
  ) u_bfly (
      .clk   (clk),
      .radix2(bf_radix2),
      .x_re  (bf_x_re),
      .x_im  (bf_x_im),
      .w_re  ({tw_re[2], tw_re[1], tw_re[0]}),
      .w_im  ({tw_im[2], tw_im[1], tw_im[0]}),
      .shift (ex_shift),
      .y_re  (bf_y_re),
      .y_im  (bf_y_im)
  );

  // pass write addresses follow the data
  reg     [PASS_LAT-1:0] pass_valid_d;
  reg     [         1:0] pass_bank_d  [0:PASS_LAT-1][0:3];
  reg     [     LAW-1:0] pass_word_d  [0:PASS_LAT-1][0:3];
  integer                stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_valid_d <= {PASS_LAT{1'b0}};
    else pass_valid_d <= {pass_valid_d[PASS_LAT-2:0], rd_valid && rd_pass && !ex_abort};
  end

  always @(posedge clk) begin
    for (q = 0; q < 4; q = q + 1) begin
      pass_bank_d[0][q] <= rd_bank[q];
      pass_word_d[0][q] <= rd_word[q];
      for (stage = 1; stage < PASS_LAT; stage = stage + 1) begin
        pass_bank_d[stage][q] <= pass_bank_d[stage-1][q];
        pass_word_d[stage][q] <= pass_word_d[stage-1][q];
      end
    end
  end

  // ==========================================================================
  // P1 rotator
  // ==========================================================================
  reg [ROT_LAT-1:0] rot_valid_d;
  reg [RING_W-1:0] rot_sample_d[0:3];
  wire signed [DW-1:0] rot_re;
  wire signed [DW-1:0] rot_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rot_valid_d <= {ROT_LAT{1'b0}};
    else rot_valid_d <= {rot_valid_d[ROT_LAT-2:0], rot_valid_s1 && !ex_abort};
  end

  always @(posedge clk) begin
    rot_sample_d[0] <= rot_sample_s1;
    rot_sample_d[1] <= rot_sample_d[0];
    rot_sample_d[2] <= rot_sample_d[1];
    rot_sample_d[3] <= rot_sample_d[2];
  end

  wire signed [SMP_W-1:0] rot_in_re = rot_sample_d[3][0+:SMP_W];
  wire signed [SMP_W-1:0] rot_in_im = rot_sample_d[3][SMP_W+:SMP_W];

  bol_fft_cmul #(
      .IN_W (SMP_W),
      .OUT_W(DW)
  ) u_rotator (
      .clk  (clk),
      .a_re (rot_in_re),
      .a_im (rot_in_im),
      .w_re (tw_re[0]),
      .w_im (tw_im[0]),
      .shift(P1_SHIFT[4:0]),
      .y_re (rot_re),
      .y_im (rot_im)
  );

  // ==========================================================================
  // Write stage
  // ==========================================================================
  wire pass_out = pass_valid_d[PASS_LAT-1];

  reg [DW-2:0] wr_mag;
  always @(*) begin
    wr_mag = {(DW - 1) {1'b0}};
    for (q = 0; q < 4; q = q + 1) begin
      if (wr_en[q]) wr_mag = wr_mag | mag_bits(wr_data[q][DW-1:0]) | mag_bits(wr_data[q][MW-1:DW]);
    end
  end
  wire rot_out = rot_valid_d[ROT_LAT-1];

  function [MW-1:0] ring_to_word;
    input [RING_W-1:0] sample;
    begin
      ring_to_word = {
        {(DW - SMP_W) {sample[RING_W-1]}},
        sample[RING_W-1:SMP_W],
        {(DW - SMP_W) {sample[SMP_W-1]}},
        sample[SMP_W-1:0]
      };
    end
  endfunction

  wire [15:0] single_addr = load_cir ? ex_pos : ex_wpos;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
      wr_en    <= 4'd0;
    end else begin
      wr_valid <= pass_out || (ring_back && load_ring && !ex_abort) || cl_fire || rot_out;
      if (pass_out || (ring_back && load_ring)) wr_en <= 4'b1111;
      else wr_en <= 4'b0001;
    end
  end

  always @(posedge clk) begin
    wr_set <= ex_small;
    wr_mem <= pass_out ? !ex_cur : 1'b0;
    for (q = 0; q < 4; q = q + 1) begin
      if (pass_out) begin
        wr_bank[q] <= pass_bank_d[PASS_LAT-1][q];
        wr_word[q] <= pass_word_d[PASS_LAT-1][q];
        wr_data[q] <= {bf_y_im[q*DW+:DW], bf_y_re[q*DW+:DW]};
      end else if (load_ring) begin
        wr_bank[q] <= bank_of(ex_wpos + q[15:0], ex_odd);
        wr_word[q] <= ex_wpos[LAW+1:2];
        wr_data[q] <= ring_to_word(ring_word[q*RING_W+:RING_W]);
      end else begin
        wr_bank[q] <= bank_of(single_addr, ex_odd);
        wr_word[q] <= single_addr[LAW+1:2];
        wr_data[q] <= load_cir ? {cl_sample_re, cl_sample_im} : {rot_im, rot_re};
      end
    end
  end

  // ==========================================================================
  // Unload output
  // ==========================================================================
  wire unld_out = rd_valid_s2 && !rd_pass_s2 && !ex_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fo_valid <= 1'b0;
    else fo_valid <= unld_out;
  end

  always @(posedge clk) begin
    fo_k     <= unld_k_s2;
    fo_first <= unld_first_s2;
    fo_last  <= unld_last_s2;
    fo_tag   <= ex_tag;
    fo_exp   <= sl_exp[ex_slot][EXP_W-1:0];
    fo_re    <= ex_inverse ? lane_data[0][MW-1:DW] : lane_data[0][DW-1:0];
    fo_im    <= ex_inverse ? lane_data[0][DW-1:0] : lane_data[0][MW-1:DW];
  end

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
  wire pipe_busy = rd_valid || rd_valid_s2 || (|pass_valid_d) || wr_valid || rot_valid_s1 ||
      (|rot_valid_d) || (rr_inflight != 3'd0) || (p1_count != 3'd0);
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
