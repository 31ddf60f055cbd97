// ============================================================================
// bol_trk.v : CP check, common phase, FLL and sampling loop
// ============================================================================
`include "bol_ports.vh"

module bol_trk #(
    parameter MAX_FFT_LOG2 = 15
) (
    input wire          clk,
    input wire          rst_n,
    input wire [   1:0] ch_id,
    // the loop gains, CP fields, P1SP and NOMT are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BOL_CTL_W-1:0] ctl_vec,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`BOL_BANKS_W-1:0] cfg_banks,
    input wire          ctl_restart,
    input wire [   1:0] ctl_gen,
    input wire          ctl_cp_en,
    input wire          ctl_trk_en,
    input wire          ctl_trk_freeze,
    input wire [`BOL_GIC_W-1:0] gi_corr,
    input wire          gi_found_valid,
    input wire [   3:0] gi_found_log2,
    input wire [  12:0] gi_found_len,
    input wire [  31:0] ring_widx,

    input  wire        tbl_req,
    input  wire        tbl_we,
    input  wire [ 3:0] tbl_id,
    // the lists need the low address bits only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [14:0] tbl_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] tbl_wdata,
    output wire        tbl_ack,
    output wire [31:0] tbl_rdata,

    input wire                fo_valid,
    input wire signed [ 15:0] fo_k,
    input wire signed [ 15:0] fo_re,
    input wire signed [ 15:0] fo_im,
    input wire signed [  5:0] fo_exp,
    input wire                fo_first,
    input wire                fo_last,
    input wire        [`BOL_TAG_W-1:0] fo_tag,

    output wire signed [ 47:0] trk_frq,
    output wire signed [ 47:0] trk_tim,
    output wire                trk_cp_valid,
    output wire                trk_cp_ok,
    output wire signed [  7:0] trk_cp_off,
    output wire                trk_cpe_valid,
    output wire signed [ 15:0] trk_cpe,
    output wire        [`BOL_TAG_W-1:0] trk_cpe_tag,
    output wire                trk_win_valid,
    output wire signed [ 15:0] trk_win_off,
    output wire        [  7:0] trk_win_frame,
    output wire                trk_probe_done,
    output wire                trk_rot_wait,
    output wire                trk_rot_valid,
    output wire        [ 31:0] trk_rot_sidx,
    output wire signed [ 15:0] trk_rot_step,
    output wire        [  3:0] trk_rot_log2,
    output wire                trk_collapse,
    output wire                trk_col_valid,
    output wire        [ 63:0] trk_stat
);

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam CPL_AW = MAX_FFT_LOG2 - 5;
  localparam CPL_DEPTH = 1 << CPL_AW;
  localparam PN_DEPTH = 128;
  localparam SR_W = 129;

  // pilot sets of a symbol
  localparam [1:0] SET_NONE = 2'd0;
  localparam [1:0] SET_P2 = 2'd1;
  localparam [1:0] SET_LIST = 2'd2;

  // The lists and the pilot signs are snooped from writes to the list and
  // pilot sign tables, so this unit never acks the table bus. The
  // block exponent is not needed because every estimate is a phase or a
  // ratio within one symbol.
  assign tbl_ack   = 1'b0;
  assign tbl_rdata = 32'd0;
  wire unused_ok = &{1'b0, fo_exp};

  // ==========================================================================
  // Control fields
  // ==========================================================================
  // registered once, so no datapath starts at the register block
  reg [6:0] cp_range;
  reg [7:0] cp_dist;
  reg [7:0] cp_col;
  reg [12:0] win_advance;
  reg [FRQ_W-1:0] p1_spacing;
  reg [FRQ_W-1:0] nom_step;
  reg [CTL_SH_W-1:0] fll_kp, fll_ki, sco_kp, sco_ki;
  wire [6:0] cp_range_raw = ctl_vec[CTL_CPRNG_LSB+:7];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_range    <= 7'd0;
      cp_dist     <= 8'd0;
      cp_col      <= 8'd0;
      win_advance <= 13'd0;
      p1_spacing  <= {FRQ_W{1'b0}};
      nom_step    <= {FRQ_W{1'b0}};
      fll_kp      <= {CTL_SH_W{1'b0}};
      fll_ki      <= {CTL_SH_W{1'b0}};
      sco_kp      <= {CTL_SH_W{1'b0}};
      sco_ki      <= {CTL_SH_W{1'b0}};
    end else begin
      cp_range    <= (cp_range_raw > 7'd64) ? 7'd64 : cp_range_raw;
      cp_dist     <= ctl_vec[CTL_CPDIST_LSB+:8];
      cp_col      <= ctl_vec[CTL_CPCOL_LSB+:8];
      win_advance <= ctl_vec[CTL_WADV_LSB+:13];
      p1_spacing  <= ctl_vec[CTL_P1SP_LSB+:FRQ_W];
      nom_step    <= ctl_vec[CTL_NOMT_LSB+:FRQ_W];
      fll_kp      <= ctl_vec[CTL_FLL_KP_LSB+:CTL_SH_W];
      fll_ki      <= ctl_vec[CTL_FLL_KI_LSB+:CTL_SH_W];
      sco_kp      <= ctl_vec[CTL_SCO_KP_LSB+:CTL_SH_W];
      sco_ki      <= ctl_vec[CTL_SCO_KI_LSB+:CTL_SH_W];
    end
  end

  // ==========================================================================
  // Beat selection and symbol fields
  // ==========================================================================
  wire [STYPE_W-1:0] fo_stype = fo_tag[JT_STYPE_LSB+:STYPE_W];
  wire fo_cp_type = (fo_stype == STYPE_P2) || (fo_stype == STYPE_DATA)
                 || (fo_stype == STYPE_FC) || (fo_stype == STYPE_TDATA)
                 || (fo_stype == STYPE_PROBE);
  wire fo_probe = (fo_stype == STYPE_PROBE);
  wire fo_mine = fo_valid && (fo_tag[JT_CH_LSB+:CH_W] == ch_id)
              && (fo_tag[JT_KIND_LSB+:KIND_W] == KIND_DATA)
              && (fo_tag[JT_GEN_LSB+:GEN_W] == ctl_gen) && fo_cp_type;

  // only CFG_KTOT, CFG_LDATA, CFG_LOG2, CFG_DX, CFG_P2DX and CFG_MISO are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CFG_W-1:0] fo_cfg = fo_tag[JT_BANK_LSB] ? cfg_banks[CFG_W+:CFG_W] : cfg_banks[0+:CFG_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // T2 data symbols of a bank without data symbols are acquisition windows
  // that run on past the P2 symbols. Their pilot pattern is not known yet, so
  // they take no set.
  wire fo_ldata = (fo_cfg[CFG_LDATA_LSB+:CFG_LDATA_W] != {CFG_LDATA_W{1'b0}});
  wire [1:0] fo_set = ((fo_stype == STYPE_P2) || fo_probe) ? SET_P2
                    : (fo_stype == STYPE_TDATA) ? SET_LIST
                    : ((fo_stype == STYPE_DATA) && fo_ldata) ? SET_LIST : SET_NONE;

  reg [JT_W-1:0] tag_q;
  reg [14:0] ktot_q;
  reg [3:0] log2_q;
  reg [CFG_P2DX_W-1:0] p2dx_q;
  reg [1:0] set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q  <= {JT_W{1'b0}};
      ktot_q <= 15'd0;
      log2_q <= 4'd10;
      p2dx_q <= {CFG_P2DX_W{1'b0}};
      set_q  <= SET_NONE;
    end else if (fo_mine && fo_first) begin
      tag_q  <= fo_tag;
      ktot_q <= fo_cfg[CFG_KTOT_LSB+:CFG_KTOT_W];
      log2_q <= fo_tag[JT_LOG2_LSB+:4];
      p2dx_q <= fo_cfg[CFG_P2DX_LSB+:CFG_P2DX_W];
      set_q  <= fo_set;
    end
  end

  wire [SYM_W-1:0] sym_index = tag_q[JT_SYM_LSB+:SYM_W];
  wire [FRM_W-1:0] sym_frame = tag_q[JT_FRM_LSB+:FRM_W];
  wire signed [WOFF_W-1:0] sym_woff = tag_q[JT_WOFF_LSB+:WOFF_W];
  wire sym_dvbt = (tag_q[JT_STYPE_LSB+:STYPE_W] == STYPE_TDATA);

  // A window probe joins the integer check as a P2 symbol but forms no
  // products and leaves the previous CP symbol in place for the next pair.
  wire sym_probe = (tag_q[JT_STYPE_LSB+:STYPE_W] == STYPE_PROBE);

  // The P2 job of the same symbol that follows a probe repeats its bins, so
  // it is marked for the integer check.
  reg probe_last_q;
  reg [FRM_W-1:0] probe_frm_q;
  reg [SYM_W-1:0] probe_sym_q;
  reg repeat_q;
  wire fo_repeat = probe_last_q && (fo_stype == STYPE_P2)
                && (fo_tag[JT_FRM_LSB+:FRM_W] == probe_frm_q)
                && (fo_tag[JT_SYM_LSB+:SYM_W] == probe_sym_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_last_q <= 1'b0;
      probe_frm_q  <= {FRM_W{1'b0}};
      probe_sym_q  <= {SYM_W{1'b0}};
      repeat_q     <= 1'b0;
    end else if (ctl_restart) begin
      probe_last_q <= 1'b0;
      repeat_q     <= 1'b0;
    end else if (fo_mine && fo_first) begin
      probe_last_q <= fo_probe;
      probe_frm_q  <= fo_tag[JT_FRM_LSB+:FRM_W];
      probe_sym_q  <= fo_tag[JT_SYM_LSB+:SYM_W];
      repeat_q     <= fo_repeat;
    end
  end

  // ==========================================================================
  // s0: beat register
  // ==========================================================================
  reg v_s0, first_s0, last_s0;
  reg signed [K_W-1:0] k_s0;
  reg signed [FFT_W-1:0] re_s0, im_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_s0 <= 1'b0;
    else v_s0 <= fo_mine && !ctl_restart;
  end

  always @(posedge clk) begin
    first_s0 <= fo_first;
    last_s0  <= fo_last;
    k_s0     <= fo_k;
    re_s0    <= fo_re;
    im_s0    <= fo_im;
  end

  // ==========================================================================
  // Continual-pilot lists and pilot signs, copies of the host tables
  // ==========================================================================
  wire list_write = tbl_req && tbl_we && (tbl_id == TBL_CPL);
  wire list_bank = tbl_addr[CPL_AW];
  wire pn_write = tbl_req && tbl_we && (tbl_id == TBL_PN);

  // the pilot bit of the carrier CTL_CPRNG labels ahead of this beat
  wire signed [K_W:0] ahead = k_s0 + $signed({10'd0, cp_range});
  wire ahead_in = !ahead[K_W] && (ahead < $signed({2'b0, ktot_q}));

  // The list of the symbol's bank is walked at the label ahead, as in the
  // carrier classifier: entry 0 is read at the first beat and the next entry
  // in the cycle in which the label in s1 reaches the current one.
  wire [CPL_W-1:0] list_word[0:1];
  wire sym_bank = tag_q[JT_BANK_LSB];
  wire walk_first = v_s0 && first_s0;
  wire walk_advance;
  reg [CPL_AW:0] walk_index_q;
  reg walk_bank_q;
  wire walk_read = walk_first || walk_advance;
  wire [CPL_AW:0] walk_addr = walk_first ? {(CPL_AW + 1) {1'b0}} : walk_index_q + 1'b1;
  wire walk_bank = walk_first ? sym_bank : walk_bank_q;

  // Written bits, cleared by reset only. A list whose entry 0 was never
  // written reads as empty, because the RAM itself is not reset.
  reg [1:0] list_valid_q;

  wire list_entry0 = list_write && (tbl_addr[CPL_AW-1:0] == {CPL_AW{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) list_valid_q <= 2'b00;
    else if (list_entry0) list_valid_q[list_bank] <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_index_q <= {(CPL_AW + 1) {1'b0}};
      walk_bank_q  <= 1'b0;
    end else begin
      if (walk_read) walk_index_q <= walk_addr;
      if (walk_first) walk_bank_q <= sym_bank;
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_list
      wire write_here = list_write && (list_bank == bank);
      wire walk_here = walk_read && (walk_bank == bank) && !walk_addr[CPL_AW];

      bol_ram_sp #(
          .DEPTH(CPL_DEPTH),
          .WIDTH(CPL_W)
      ) u_list (
          .clk  (clk),
          .ce   (write_here || walk_here),
          .we   (write_here),
          .addr (write_here ? tbl_addr[CPL_AW-1:0] : walk_addr[CPL_AW-1:0]),
          .wdata(tbl_wdata[CPL_W-1:0]),
          .rdata(list_word[bank])
      );
    end
  endgenerate

  // P2 pilots at k mod P2DX = 0, counted from label 0
  reg [CFG_P2DX_W-1:0] p2_count_q;
  wire [CFG_P2DX_W-1:0] p2_count = (ahead <= 0) ? {CFG_P2DX_W{1'b0}}
                                 : (p2_count_q == p2dx_q - 1'b1) ? {CFG_P2DX_W{1'b0}}
                                 : p2_count_q + 1'b1;
  wire p2_pilot = (p2_count == {CFG_P2DX_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) p2_count_q <= {CFG_P2DX_W{1'b0}};
    else if (v_s0) p2_count_q <= p2_count;
  end

  wire [31:0] pn_word;

  bol_ram_sp #(
      .DEPTH(PN_DEPTH),
      .WIDTH(32)
  ) u_pn (
      .clk  (clk),
      .ce   (pn_write || (v_s0 && first_s0)),
      .we   (pn_write),
      .addr (pn_write ? tbl_addr[6:0] : sym_index[11:5]),
      .wdata(tbl_wdata),
      .rdata(pn_word)
  );

  // ==========================================================================
  // s1, s2: CP flag ahead, bin power
  // ==========================================================================
  reg v_s1, first_s1, last_s1, ahead_in_s1, p2_pilot_s1, probe_s1, repeat_s1;
  reg [1:0] set_s1;
  reg [CFG_P2DX_W-1:0] p2dx_s1;
  reg signed [K_W:0] ahead_s1;
  reg signed [K_W-1:0] k_s1;
  reg signed [FFT_W-1:0] re_s1, im_s1;
  reg [30:0] rr_s1, ii_s1;
  // squares of 16-bit values fit in 31 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [31:0] rr_full = re_s0 * re_s0;
  wire signed [31:0] ii_full = im_s0 * im_s0;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_s1 <= 1'b0;
    else v_s1 <= v_s0 && !ctl_restart;
  end

  always @(posedge clk) begin
    first_s1    <= first_s0;
    last_s1     <= last_s0;
    ahead_in_s1 <= ahead_in;
    ahead_s1    <= ahead;
    p2_pilot_s1 <= p2_pilot;
    set_s1      <= set_q;
    probe_s1    <= sym_probe;
    repeat_s1   <= repeat_q;
    p2dx_s1     <= p2dx_q;
    k_s1        <= k_s0;
    re_s1       <= re_s0;
    im_s1       <= im_s0;
    rr_s1       <= rr_full[30:0];
    ii_s1       <= ii_full[30:0];
  end

  reg pn_bit_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pn_bit_q <= 1'b0;
    else if (v_s1 && first_s1) pn_bit_q <= !sym_dvbt && pn_word[sym_index[4:0]];
  end

  wire [CPL_W-1:0] entry = walk_bank_q ? list_word[1] : list_word[0];
  wire entry_live = list_valid_q[walk_bank_q] && !walk_index_q[CPL_AW] && !entry[CPL_END_BIT];
  wire signed [K_W:0] entry_k = $signed({{(K_W + 1 - CPL_END_BIT) {1'b0}}, entry[CPL_END_BIT-1:0]});
  wire list_pilot = entry_live && (ahead_s1 == entry_k);

  assign walk_advance = v_s1 && entry_live && (ahead_s1 >= entry_k);

  wire pilot_ahead_s1 = ahead_in_s1
                     && ((set_s1 == SET_LIST) ? list_pilot : (set_s1 == SET_P2) && p2_pilot_s1);

  reg v_s2, first_s2, last_s2, cp_ahead_s2, probe_s2, repeat_s2;
  reg [1:0] set_s2;
  reg [CFG_P2DX_W-1:0] p2dx_s2;
  reg signed [K_W-1:0] k_s2;
  reg signed [FFT_W-1:0] re_s2, im_s2;
  reg  [16:0] pw_s2;
  // bin power at 2^-16 for the CP power pattern
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] pw_sum = {1'b0, rr_s1} + {1'b0, ii_s1};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) v_s2 <= 1'b0;
    else v_s2 <= v_s1 && !ctl_restart;
  end

  always @(posedge clk) begin
    first_s2    <= first_s1;
    last_s2     <= last_s1;
    cp_ahead_s2 <= pilot_ahead_s1;
    set_s2      <= set_s1;
    probe_s2    <= probe_s1;
    repeat_s2   <= repeat_s1;
    p2dx_s2     <= p2dx_s1;
    k_s2        <= k_s1;
    re_s2       <= re_s1;
    im_s2       <= im_s1;
    pw_s2       <= {1'b0, pw_sum[31:16]};
  end

  // ==========================================================================
  // s3: CP flags of the labels around this beat
  // ==========================================================================
  // flags_q[j] is the CP bit of carrier k + CTL_CPRNG - j for the beat in s3
  reg [SR_W-1:0] flags_q;
  reg v_s3, first_s3, last_s3, probe_s3, repeat_s3;
  reg [1:0] set_s3;
  reg signed [K_W-1:0] k_s3;
  reg product_s3;
  reg signed [FFT_W-1:0] re_s3, im_s3;
  reg [16:0] pw_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_s3    <= 1'b0;
      flags_q <= {SR_W{1'b0}};
    end else begin
      v_s3 <= v_s2 && !ctl_restart;
      if (v_s2)
        flags_q <= first_s2 ? {{(SR_W - 1) {1'b0}}, cp_ahead_s2} : {flags_q[SR_W-2:0], cp_ahead_s2};
    end
  end

  always @(posedge clk) begin
    first_s3   <= first_s2;
    last_s3    <= last_s2;
    set_s3     <= set_s2;
    probe_s3   <= probe_s2;
    repeat_s3  <= repeat_s2;
    k_s3       <= k_s2;
    re_s3      <= re_s2;
    im_s3      <= im_s2;
    pw_s3      <= pw_s2;
    // of the P2 pilots only those with k mod 32 below P2DX form products
    product_s3 <= !probe_s2 && ((set_s2 != SET_P2) || ({1'b0, k_s2[4:0]} < {2'b0, p2dx_s2}));
  end

  // the integer check takes every pilot, the products fit the CP memory
  wire cp_s3 = flags_q[{1'b0, cp_range}] && product_s3;

  // ==========================================================================
  // Previous CP symbol
  // ==========================================================================
  reg prev_valid_q;
  reg signed [WOFF_W-1:0] prev_woff_q;
  reg [SYM_W-1:0] prev_sym_q;
  reg [FRM_W-1:0] prev_frm_q;
  reg [14:0] prev_ktot_q;
  reg [3:0] prev_log2_q;
  reg [1:0] prev_set_q;
  reg prev_pn_q;

  wire cp_applied;
  wire signed [31:0] w_pred;
  wire [5:0] win_shift = 6'd32 - {2'd0, log2_q};
  wire signed [31:0] woff_step = $signed(
      {{16{sym_woff[15]}}, sym_woff}
  ) - $signed(
      {{16{prev_woff_q[15]}}, prev_woff_q}
  );
  // A window move is only known against a symbol of this generation.
  reg prev_seen_q;
  wire signed [31:0] w_win = prev_seen_q ? (woff_step <<< win_shift) : 32'sd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) prev_seen_q <= 1'b0;
    else if (ctl_restart) prev_seen_q <= 1'b0;
    else if (v_s0 && last_s0 && !sym_probe) prev_seen_q <= 1'b1;
  end
  wire sym_prev_ok = prev_valid_q && (ktot_q == prev_ktot_q) && (log2_q == prev_log2_q)
                  && (set_q == prev_set_q) && (set_q != SET_NONE);
  wire sym_next = (sym_index == prev_sym_q + 1'b1) && (sym_frame == prev_frm_q);

  // per-symbol values for the sequencer, held from the last beat
  reg [31:0] info_w_rot_q, info_w_win_q;
  reg info_pn_flip_q, info_next_q;
  reg [14:0] info_ktot_q;
  reg [JT_W-1:0] info_tag_q;
  reg [31:0] sym_w_rot_q;
  reg sym_prev_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q   <= 1'b0;
      prev_woff_q    <= {WOFF_W{1'b0}};
      prev_sym_q     <= {SYM_W{1'b0}};
      prev_frm_q     <= {FRM_W{1'b0}};
      prev_ktot_q    <= 15'd0;
      prev_log2_q    <= 4'd0;
      prev_set_q     <= SET_NONE;
      prev_pn_q      <= 1'b0;
      info_w_rot_q   <= 32'd0;
      info_w_win_q   <= 32'd0;
      info_pn_flip_q <= 1'b0;
      info_next_q    <= 1'b0;
      info_ktot_q    <= 15'd0;
      info_tag_q     <= {JT_W{1'b0}};
      sym_w_rot_q    <= 32'd0;
      sym_prev_ok_q  <= 1'b0;
    end else if (ctl_restart || cp_applied) begin
      prev_valid_q <= 1'b0;
    end else begin
      if (v_s1 && first_s1) begin
        sym_w_rot_q   <= w_win + w_pred;
        sym_prev_ok_q <= sym_prev_ok && !sym_probe;
      end
      if (v_s0 && last_s0 && !sym_probe) begin
        prev_valid_q <= 1'b1;
        prev_woff_q  <= sym_woff;
        prev_sym_q   <= sym_index;
        prev_frm_q   <= sym_frame;
        prev_ktot_q  <= ktot_q;
        prev_log2_q  <= log2_q;
        prev_set_q   <= set_q;
        prev_pn_q    <= pn_bit_q;
      end
      // the sequencer reads only the tag of a probe
      if (v_s0 && last_s0) begin
        info_w_rot_q   <= sym_w_rot_q;
        info_w_win_q   <= w_win;
        info_pn_flip_q <= pn_bit_q ^ prev_pn_q;
        info_next_q    <= prev_valid_q && sym_next;
        info_ktot_q    <= ktot_q;
        info_tag_q     <= tag_q;
      end
    end
  end

  // ==========================================================================
  // Integer-offset check
  // ==========================================================================
  wire [1:0] cp_lean;

  bol_trk_cpchk u_cpchk (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_restart),
      .enable   (ctl_cp_en),
      .resweep  (cp_applied),
      .range_in (cp_range),
      .in_valid (v_s3),
      .in_first (first_s3),
      .in_last  (last_s3),
      .in_set   (set_s3 != SET_NONE),
      .in_p2    (set_s3 == SET_P2),
      .in_probe (probe_s3),
      .in_repeat(repeat_s3),
      .in_power (pw_s3),
      .in_flags (flags_q),
      .cp_valid (trk_cp_valid),
      .cp_ok    (trk_cp_ok),
      .cp_off   (trk_cp_off),
      .cp_lean  (cp_lean)
  );

  // ==========================================================================
  // CP products and sums
  // ==========================================================================
  wire sum_valid, sum_prev_ok, sum_over;
  wire [10:0] sum_ncp;
  wire [26:0] sum_ksum;
  wire signed [39:0] sum_s_re, sum_s_im;
  wire signed [55:0] sum_c_re, sum_c_im;
  wire [31:0] sum_dist;
  wire [23:0] sum_weight;
  wire [39:0] sum_pden;

  bol_trk_cpe #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2)
  ) u_cpe (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ctl_restart),
      .cp_dist    (cp_dist),
      .in_valid   (v_s3),
      .in_first   (first_s3),
      .in_last    (last_s3),
      .in_k       (k_s3),
      .in_re      (re_s3),
      .in_im      (im_s3),
      .in_cp      (cp_s3),
      .in_w_rot   (sym_w_rot_q),
      .in_prev_ok (sym_prev_ok_q),
      .in_keep    (probe_s3),
      .done       (sum_valid),
      .fin_prev_ok(sum_prev_ok),
      .fin_over   (sum_over),
      .fin_ncp    (sum_ncp),
      .fin_ksum   (sum_ksum),
      .fin_s_re   (sum_s_re),
      .fin_s_im   (sum_s_im),
      .fin_c_re   (sum_c_re),
      .fin_c_im   (sum_c_im),
      .fin_dist   (sum_dist),
      .fin_weight (sum_weight),
      .fin_pden   (sum_pden)
  );

  // ==========================================================================
  // Window placement from the impulse response
  // ==========================================================================
  wire fo_cir = fo_valid && (fo_tag[JT_CH_LSB+:CH_W] == ch_id)
             && (fo_tag[JT_KIND_LSB+:KIND_W] == KIND_CIR)
             && (fo_tag[JT_GEN_LSB+:GEN_W] == ctl_gen);

  // Each MISO pilot class is sampled at 2 Dx, which fits six bits for the
  // T2 spacings of 24 and below. A probe response is sampled at the P2
  // pilot spacing.
  wire [5:0] data_spacing = fo_cfg[CFG_MISO_LSB] ? {fo_cfg[CFG_DX_LSB+:CFG_DX_W-1], 1'b0}
                                                 : fo_cfg[CFG_DX_LSB+:CFG_DX_W];
  wire [5:0] p2_spacing = fo_cfg[CFG_MISO_LSB] ? {1'b0, fo_cfg[CFG_P2DX_LSB+:CFG_P2DX_W], 1'b0}
                                               : {2'b0, fo_cfg[CFG_P2DX_LSB+:CFG_P2DX_W]};
  wire [5:0] win_spacing = fo_probe ? p2_spacing : data_spacing;

  // An integer correction from the probe's own sweep, or made while its
  // response was formed, puts its pilots on the wrong bins, so its request
  // is dropped.
  reg probe_moved_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) probe_moved_q <= 1'b0;
    else if (ctl_restart) probe_moved_q <= 1'b0;
    else if (cp_applied) probe_moved_q <= 1'b1;
    else if (fo_mine && fo_first && fo_probe) probe_moved_q <= 1'b0;
  end

  // guard length for the fold bound of a probe, from the guard found
  reg [12:0] guard_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) guard_len_q <= 13'd0;
    else if (ctl_restart) guard_len_q <= 13'd0;
    else if (gi_found_valid) guard_len_q <= gi_found_len;
  end

  bol_trk_win u_win (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl_restart),
      .enable    (ctl_trk_en && !ctl_trk_freeze),
      .advance   (win_advance),
      .in_valid  (fo_cir),
      .in_first  (fo_first),
      .in_last   (fo_last),
      .in_k      (fo_k),
      .in_re     (fo_re),
      .in_im     (fo_im),
      .in_log2m  (fo_tag[JT_LOG2_LSB+:4]),
      .in_log2n  (fo_cfg[CFG_LOG2_LSB+:CFG_LOG2_W]),
      .in_dx     (win_spacing),
      .in_miso   (fo_cfg[CFG_MISO_LSB]),
      .in_woff   (fo_tag[JT_WOFF_LSB+:WOFF_W]),
      .in_frame  (fo_tag[JT_FRM_LSB+:FRM_W]),
      .in_probe  (fo_probe),
      .probe_off (probe_moved_q),
      .guard_len (guard_len_q),
      .win_valid (trk_win_valid),
      .win_off   (trk_win_off),
      .win_frame (trk_win_frame),
      .probe_done(trk_probe_done)
  );

  // ==========================================================================
  // Fraction from the guard correlation
  // ==========================================================================
  wire gif_valid;
  wire signed [31:0] gif_re;
  wire signed [31:0] gif_im;

  bol_trk_gifrac u_gifrac (
      .clk      (clk),
      .rst_n    (rst_n),
      .restart  (ctl_restart),
      .ctl_vec  (ctl_vec),
      .gi_corr  (gi_corr),
      .gif_valid(gif_valid),
      .gif_re   (gif_re),
      .gif_im   (gif_im)
  );

  // ==========================================================================
  // Estimates and loops
  // ==========================================================================
  wire [3:0] spacing_shift = (log2_q > 4'd10) ? log2_q - 4'd10 : 4'd0;
  reg  [3:0] found_shift_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) found_shift_q <= 4'd0;
    else if (gi_found_valid) found_shift_q <= (gi_found_log2 > 4'd10) ? gi_found_log2 - 4'd10 : 4'd0;
  end

  bol_trk_loop u_loop (
      .clk          (clk),
      .rst_n        (rst_n),
      .restart      (ctl_restart),
      .trk_en       (ctl_trk_en),
      .freeze       (ctl_trk_freeze),
      .cp_en        (ctl_cp_en),
      .cp_col       (cp_col),
      .fll_kp       (fll_kp),
      .fll_ki       (fll_ki),
      .sco_kp       (sco_kp),
      .sco_ki       (sco_ki),
      .spacing      (p1_spacing >> spacing_shift),
      .nom_step     (nom_step),
      .sum_valid    (sum_valid),
      .sum_prev_ok  (sum_prev_ok),
      .sum_over     (sum_over),
      .sum_ncp      (sum_ncp),
      .sum_ksum     (sum_ksum),
      .sum_s_re     (sum_s_re),
      .sum_s_im     (sum_s_im),
      .sum_c_re     (sum_c_re),
      .sum_c_im     (sum_c_im),
      .sum_dist     (sum_dist),
      .sum_weight   (sum_weight),
      .sum_pden     (sum_pden),
      .sym_w_rot    (info_w_rot_q),
      .sym_w_win    (info_w_win_q),
      .sym_pn_flip  (info_pn_flip_q),
      .sym_next     (info_next_q),
      .sym_ktot     (info_ktot_q),
      .sym_tag      (info_tag_q),
      .ring_widx    (ring_widx),
      .cur_log2     (log2_q),
      .cur_gi       (tag_q[JT_GI_LSB+:GI_LEN_W]),
      .cp_valid     (trk_cp_valid),
      .cp_ok        (trk_cp_ok),
      .cp_off       (trk_cp_off),
      .cp_lean      (cp_lean),
      .cp_applied   (cp_applied),
      .gif_valid    (gif_valid),
      .gif_re       (gif_re),
      .gif_im       (gif_im),
      .gi_found     (gi_found_valid),
      .gi_found_log2(gi_found_log2),
      .gi_found_len (gi_found_len),
      .gi_spacing   (p1_spacing >> found_shift_q),
      .rot_wait     (trk_rot_wait),
      .rot_valid    (trk_rot_valid),
      .rot_sidx     (trk_rot_sidx),
      .rot_step     (trk_rot_step),
      .rot_log2     (trk_rot_log2),
      .w_pred       (w_pred),
      .trk_frq      (trk_frq),
      .trk_tim      (trk_tim),
      .trk_cpe_valid(trk_cpe_valid),
      .trk_cpe      (trk_cpe),
      .trk_cpe_tag  (trk_cpe_tag),
      .trk_collapse (trk_collapse),
      .trk_col_valid(trk_col_valid),
      .trk_stat     (trk_stat)
  );

endmodule
