// ============================================================================
// bol_csr_cap_cir.v : impulse-response capture RAM
// ============================================================================
`include "bol_ports.vh"

module bol_csr_cap_cir #(
    parameter NCH          = 2,
    parameter MAX_FFT_LOG2 = 15,
    parameter BIN_W        = 16,
    parameter EXPONENT_W   = 6,
    parameter TAG_W        = `BOL_TAG_W,
    parameter GENERATION_W = 2
) (
    input wire clk,
    input wire rst_n,

    // control register, written with byte 0
    input  wire        ctrl_wr,
    input  wire [ 7:0] ctrl_wdata,
    output wire [31:0] ctrl_rdata,
    output wire [31:0] stat_rdata,
    output wire [31:0] tag_rdata,
    output wire [31:0] woff_rdata,
    output wire [31:0] exp2_rdata,
    input  wire        stat_rd,

    // APB read port
    input  wire [MAX_FFT_LOG2-2:0] rd_word,
    output wire                    rd_legal,
    input  wire                    rd_en,
    output wire [            31:0] rd_data,

    // transform output bus
    input wire                               fo_valid,
    input wire signed [           BIN_W-1:0] fo_re,
    input wire signed [           BIN_W-1:0] fo_im,
    input wire signed [      EXPONENT_W-1:0] fo_exp,
    input wire                               fo_first,
    input wire                               fo_last,
    // the capture reads only the fields that select the job and the tag register
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        [           TAG_W-1:0] fo_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        [NCH*GENERATION_W-1:0] ctl_gen,
    input wire        [           NCH*2-1:0] bank_miso,

    output reg [NCH-1:0] cap_done
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam AW = MAX_FFT_LOG2 - 1;
  localparam DEPTH = 1 << AW;
  localparam CNT_W = AW + 1;
  localparam [31:0] DEPTH_FULL = DEPTH;
  localparam [CNT_W-1:0] CNT_FULL = DEPTH_FULL[CNT_W-1:0];

  // ==========================================================================
  // Control
  // ==========================================================================
  reg                 armed_q;
  reg                 cont_q;
  reg     [ CH_W-1:0] ch_q;
  reg                 busy_q;
  reg                 done_q;
  reg                 cut_q;
  reg     [CNT_W-1:0] count_q;
  reg     [      7:0] seq_q;
  reg     [GEN_W-1:0] gen_q;
  reg                 miso_q;
  reg                 odd_q;

  // channel mux as AND-OR, so no select reaches past NCH
  reg     [GEN_W-1:0] gen_now;
  reg     [      1:0] miso_now;
  integer             c;

  always @(*) begin
    gen_now  = {GEN_W{1'b0}};
    miso_now = 2'b00;
    for (c = 0; c < NCH; c = c + 1) begin
      if (ch_q == c[CH_W-1:0]) begin
        gen_now  = ctl_gen[c*GEN_W+:GEN_W];
        miso_now = bank_miso[c*2+:2];
      end
    end
  end

  // beats of the selected channel's CIR jobs of its current generation
  wire          job_kind = (fo_tag[JT_KIND_LSB+:KIND_W] == KIND_CIR);
  wire          job_ch = (fo_tag[JT_CH_LSB+:CH_W] == ch_q);
  wire          job_gen = (fo_tag[JT_GEN_LSB+:GEN_W] == gen_now);
  wire          job_label0 = (fo_tag[JT_K0_LSB+:K_W] == {K_W{1'b0}});
  wire          job_miso = miso_now[fo_tag[JT_BANK_LSB]];
  wire          match = fo_valid && job_kind && job_ch && job_gen;
  wire          same_gen = (gen_q == gen_now);

  // Between the two jobs of a MISO pair the next CIR job of the channel is
  // the odd one, whatever its label, so no new capture starts there.
  wire          pair_wait = busy_q && odd_q && same_gen;

  // A control write wins over a beat in its cycle. The read check takes the
  // start before that term, which keeps it free of the write decode.
  wire          start_any = armed_q && match && fo_first && job_label0 && !pair_wait;
  wire          start = start_any && !ctrl_wr;
  wire          beat = (start || (busy_q && same_gen && match)) && !ctrl_wr;
  wire          abandon = busy_q && !same_gen && !start;
  wire          store = beat && (start || (count_q != CNT_FULL));

  // pair phase
  wire          pair = start ? job_miso : miso_q;
  wire          in_odd = odd_q && !start;
  wire          even_end = beat && fo_last && pair && !in_odd;
  wire          finish = beat && fo_last && !even_end;
  wire          odd_first = beat && fo_first && in_odd;

  // ==========================================================================
  // Write stage
  // ==========================================================================
  reg           wr_v_q;
  reg  [AW-1:0] wr_addr_q;
  reg  [  31:0] wr_data_q;
  reg           fin_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_v_q    <= 1'b0;
      wr_addr_q <= {AW{1'b0}};
      wr_data_q <= 32'd0;
      fin_q     <= 1'b0;
    end else begin
      wr_v_q    <= store;
      wr_addr_q <= start ? {AW{1'b0}} : count_q[AW-1:0];
      wr_data_q <= {fo_im, fo_re};
      fin_q     <= finish;
    end
  end

  // ==========================================================================
  // Capture state
  // ==========================================================================
  reg [ FRM_W-1:0] frm_q;
  reg [ SYM_W-1:0] sym_q;
  reg [       3:0] log2_q;
  reg [ EXP_W-1:0] exp_q;
  reg [WOFF_W-1:0] woff_q;
  reg [ EXP_W-1:0] exp2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q  <= 1'b0;
      cont_q   <= 1'b0;
      ch_q     <= {CH_W{1'b0}};
      busy_q   <= 1'b0;
      done_q   <= 1'b0;
      cut_q    <= 1'b0;
      count_q  <= {CNT_W{1'b0}};
      seq_q    <= 8'd0;
      gen_q    <= {GEN_W{1'b0}};
      frm_q    <= {FRM_W{1'b0}};
      sym_q    <= {SYM_W{1'b0}};
      log2_q   <= 4'd0;
      exp_q    <= {EXP_W{1'b0}};
      woff_q   <= {WOFF_W{1'b0}};
      miso_q   <= 1'b0;
      odd_q    <= 1'b0;
      exp2_q   <= {EXP_W{1'b0}};
      cap_done <= {NCH{1'b0}};
    end else begin
      cap_done <= {NCH{1'b0}};
      if (ctrl_wr) begin
        armed_q <= ctrl_wdata[CAP_ARM_LSB];
        cont_q  <= ctrl_wdata[CAP_CONT_LSB];
        ch_q    <= ctrl_wdata[CAP_CH_LSB+:CH_W];
        busy_q  <= 1'b0;
        odd_q   <= 1'b0;
      end else begin
        if (start) begin
          busy_q  <= 1'b1;
          done_q  <= 1'b0;
          cut_q   <= 1'b0;
          count_q <= {{(CNT_W - 1) {1'b0}}, 1'b1};
          gen_q   <= gen_now;
          frm_q   <= fo_tag[JT_FRM_LSB+:FRM_W];
          sym_q   <= fo_tag[JT_SYM_LSB+:SYM_W];
          log2_q  <= fo_tag[JT_LOG2_LSB+:4];
          exp_q   <= fo_exp;
          woff_q  <= fo_tag[JT_WOFF_LSB+:WOFF_W];
          miso_q  <= job_miso;
          odd_q   <= 1'b0;
          exp2_q  <= {EXP_W{1'b0}};
        end else if (store) begin
          count_q <= count_q + 1'b1;
        end else if (beat) begin
          cut_q <= 1'b1;
        end
        if (odd_first) begin
          exp2_q <= fo_exp;
        end
        if (abandon) begin
          busy_q <= 1'b0;
          odd_q  <= 1'b0;
        end else if (even_end) begin
          odd_q <= 1'b1;
        end else if (finish) begin
          busy_q  <= 1'b0;
          odd_q   <= 1'b0;
          armed_q <= cont_q;
        end
      end

      // The last word is written in the cycle of fin_q, so reads open after it.
      if (fin_q) begin
        done_q   <= 1'b1;
        seq_q    <= seq_q + 1'b1;
        cap_done <= {{(NCH - 1) {1'b0}}, 1'b1} << ch_q;
      end
    end
  end

  // ==========================================================================
  // RAM
  // ==========================================================================
  wire [AW-1:0] ram_addr = wr_v_q ? wr_addr_q : rd_word;

  bol_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(32)
  ) u_ram (
      .clk  (clk),
      .ce   (wr_v_q || rd_en),
      .we   (wr_v_q),
      .addr (ram_addr),
      .wdata(wr_data_q),
      .rdata(rd_data)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  assign rd_legal   = done_q && !start_any && ({1'b0, rd_word} < count_q);

  assign ctrl_rdata = {{(32 - CAP_CH_LSB - CH_W) {1'b0}}, ch_q, cont_q, armed_q};
  // set by every capture start, cleared by a status read; a start in the
  // cycle of the read wins, so the next read still shows it
  reg ovw_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ovw_q <= 1'b0;
    else if (start) ovw_q <= 1'b1;
    else if (stat_rd) ovw_q <= 1'b0;
  end

  // BUSY reads 1 until DONE is set, so a finished capture never reads as an
  // abandoned one
  wire busy_shown = busy_q || fin_q;

  assign stat_rdata = {
    {(16 - CNT_W) {1'b0}}, count_q, seq_q, 3'd0, ovw_q, cut_q, done_q, busy_shown, armed_q
  };
  assign tag_rdata = {{(8 - EXP_W) {exp_q[EXP_W-1]}}, exp_q, log2_q, sym_q, frm_q};
  assign woff_rdata = {{(32 - WOFF_W) {woff_q[WOFF_W-1]}}, woff_q};
  assign exp2_rdata = {24'd0, {(8 - EXP_W) {exp2_q[EXP_W-1]}}, exp2_q};

endmodule
