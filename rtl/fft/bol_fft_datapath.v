// ============================================================================
// bol_fft_datapath.v : engine bank pipeline, butterfly and unload
// ============================================================================
`include "bol_ports.vh"

module bol_fft_datapath #(
    parameter MAX_FFT_LOG2 = 15,
    parameter DW           = 16,
    parameter SAMPLE_W     = 24,
    parameter BIN_W        = 16,
    parameter EXPONENT_W   = 6,
    parameter TAG_W        = `BOL_TAG_W
) (
    input wire clk,
    input wire rst_n,

    // segment of the executor
    input wire                  ex_abort,
    input wire                  ex_small,
    input wire                  ex_cur,
    input wire                  ex_radix2,
    input wire [           3:0] ex_log2,
    input wire [           3:0] ex_stride,
    input wire [           3:0] ex_twshift,
    input wire [           4:0] ex_shift,
    input wire [          15:0] ex_pos,
    input wire [          15:0] ex_wpos,
    input wire [          15:0] ex_n,
    input wire [          15:0] ex_nout,
    input wire [     TAG_W-1:0] ex_tag,
    input wire                  ex_inverse,
    input wire [EXPONENT_W-1:0] ex_exp,
    input wire                  pass_issue,
    input wire                  unld_issue,

    // load sources
    input wire                         load_ring,
    input wire                         load_cir,
    input wire                         ring_back,
    input wire        [4*SAMPLE_W-1:0] ring_word,
    input wire                         cl_fire,
    input wire signed [        DW-1:0] cl_sample_re,
    input wire signed [        DW-1:0] cl_sample_im,
    input wire                         p1_pop,
    input wire        [  SAMPLE_W-1:0] p1_sample,
    input wire        [          14:0] p1_angle,

    // state seen by the executor
    output wire          path_busy,
    output reg           wr_valid,
    output reg  [DW-2:0] wr_mag,
    output wire          rot_out,

    // unload
    output reg                         fo_valid,
    output reg signed [     BIN_W-1:0] fo_k,
    output reg signed [        DW-1:0] fo_re,
    output reg signed [        DW-1:0] fo_im,
    output reg signed [EXPONENT_W-1:0] fo_exp,
    output reg                         fo_first,
    output reg                         fo_last,
    output reg        [     TAG_W-1:0] fo_tag
);

  `include "bol_defs.vh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam LAW = MAX_FFT_LOG2 - 2;
  localparam MW = 2 * DW;
  localparam P1_SHIFT = 13;  // Q1.16 rotation, three fraction bits kept
  localparam PASS_LAT = 7;  // read stage to write stage
  localparam ROT_LAT = 7;  // rotator input stage to write stage

  wire ex_odd = ex_log2[0];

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

  function [DW-2:0] mag_bits;
    input [DW-1:0] value;
    begin
      mag_bits = value[DW-2:0] ^ {(DW - 1) {value[DW-1]}};
    end
  endfunction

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

  always @(*) begin
    wr_mag = {(DW - 1) {1'b0}};
    for (q = 0; q < 4; q = q + 1) begin
      if (wr_en[q]) wr_mag = wr_mag | mag_bits(wr_data[q][DW-1:0]) | mag_bits(wr_data[q][MW-1:DW]);
    end
  end
  assign rot_out = rot_valid_d[ROT_LAT-1];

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
    fo_exp   <= ex_exp;
    fo_re    <= ex_inverse ? lane_data[0][MW-1:DW] : lane_data[0][DW-1:0];
    fo_im    <= ex_inverse ? lane_data[0][DW-1:0] : lane_data[0][MW-1:DW];
  end


  assign path_busy = rd_valid || rd_valid_s2 || (|pass_valid_d) || wr_valid || rot_valid_s1 ||
      (|rot_valid_d);

endmodule
