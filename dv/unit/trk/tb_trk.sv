// ============================================================================
// tb_trk.sv : tracking testbench, unload beats and results through files
// ============================================================================
module tb_trk;

`include "bol_defs.vh"
`include "bol_regs.vh"

  localparam MAX_BEATS = 400000;
  localparam MAX_WORDS = 8192;
  localparam MAX_GIC = 600000;
  localparam AGE_UNIT = 64;
  localparam WATCHDOG = 8000000;
  localparam GAP = 600;

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  reg  [CTL_W-1:0]      ctl_vec;
  reg  [2*CFG_W-1:0]    cfg_banks;
  reg                   ctl_restart = 1'b0;
  reg                   ctl_cp_en = 1'b0;
  reg                   ctl_trk_en = 1'b0;
  reg                   ctl_trk_freeze = 1'b0;
  reg                   tbl_req = 1'b0;
  reg                   tbl_we = 1'b0;
  reg  [TBL_ID_W-1:0]   tbl_id = '0;
  reg  [TBL_ADDR_W-1:0] tbl_addr = '0;
  reg  [31:0]           tbl_wdata = '0;
  wire                  tbl_ack;
  wire [31:0]           tbl_rdata;

  reg                   fo_valid = 1'b0;
  reg  signed [15:0]    fo_k = '0;
  reg  signed [15:0]    fo_re = '0;
  reg  signed [15:0]    fo_im = '0;
  reg                   fo_first = 1'b0;
  reg                   fo_last = 1'b0;
  reg  [JT_W-1:0]       fo_tag = '0;
  reg  [GIC_W-1:0]      gi_corr = '0;
  reg                   gi_found_valid = 1'b0;
  reg  [3:0]            gi_found_log2 = '0;
  reg  [12:0]           gi_found_len = '0;
  wire [31:0]           ring_widx = cycle;

  wire signed [47:0]    trk_frq, trk_tim;
  wire                  trk_cp_valid, trk_cp_ok;
  wire signed [7:0]     trk_cp_off;
  wire                  trk_cpe_valid;
  wire signed [15:0]    trk_cpe;
  wire [JT_W-1:0]       trk_cpe_tag;
  wire                  trk_win_valid;
  wire signed [15:0]    trk_win_off;
  wire [7:0]            trk_win_frame;
  wire                  trk_probe_done;
  wire                  trk_col_valid;
  wire                  trk_rot_wait;
  wire                  trk_rot_valid;
  wire [31:0]           trk_rot_sidx;
  wire signed [15:0]    trk_rot_step;
  wire [3:0]            trk_rot_log2;
  wire                  trk_collapse;
  wire [63:0]           trk_stat;

  bol_trk #(
      .MAX_FFT_LOG2(15)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ch_id         (2'd0),
      .ctl_vec       (ctl_vec),
      .cfg_banks     (cfg_banks),
      .ctl_restart   (ctl_restart),
      .ctl_gen       (2'd1),
      .ctl_cp_en     (ctl_cp_en),
      .ctl_trk_en    (ctl_trk_en),
      .ctl_trk_freeze(ctl_trk_freeze),
      .gi_corr       (gi_corr),
      .gi_found_valid(gi_found_valid),
      .gi_found_log2 (gi_found_log2),
      .gi_found_len  (gi_found_len),
      .ring_widx     (ring_widx),
      .tbl_req       (tbl_req),
      .tbl_we        (tbl_we),
      .tbl_id        (tbl_id),
      .tbl_addr      (tbl_addr),
      .tbl_wdata     (tbl_wdata),
      .tbl_ack       (tbl_ack),
      .tbl_rdata     (tbl_rdata),
      .fo_valid      (fo_valid),
      .fo_k          (fo_k),
      .fo_re         (fo_re),
      .fo_im         (fo_im),
      .fo_exp        (6'sd0),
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
      .trk_stat      (trk_stat)
  );

  // ==========================================================================
  // Settings and files
  // ==========================================================================
  reg [127:0] stim[0:MAX_BEATS-1];
  reg [31:0] cflag[0:MAX_WORDS-1];
  reg [31:0] pn[0:127];
  reg [159:0] gic[0:MAX_GIC-1];
  integer gic_block, gic_blocks, gic_next;
  string gic_path;
  reg [31:0] wstart_cur;
  integer n_beats, n_cflag, ktot, cprng, cpdist, cpcol, fll_kp, fll_ki, sco_kp, sco_ki;
  integer log2n, dx, wadv, miso, p2dx, ldata, gap, gi_len, gic_late, found_len;
  longint p1sp, nomt;
  integer out_fd;
  string stim_path, cflag_path, pn_path, out_path;
  integer cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog: %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // ==========================================================================
  // Sequencer run length
  // ==========================================================================
  integer seq_run = 0;
  integer seq_longest = 0;

  always @(posedge clk) begin
    if (u_dut.u_loop.state_q != 5'd0) seq_run <= seq_run + 1;
    else seq_run <= 0;
    if (seq_run > seq_longest) seq_longest <= seq_run;
  end

  // ==========================================================================
  // Result log
  // ==========================================================================
  wire signed [15:0] stat_step = trk_stat[15:0];
  wire signed [15:0] stat_drift = trk_stat[31:16];
  wire signed [15:0] stat_centre = trk_stat[47:32];
  wire [7:0] stat_rho = trk_stat[55:48];
  wire [SYM_W-1:0] cpe_sym = trk_cpe_tag[JT_SYM_LSB+:SYM_W];

  wire [STYPE_W-1:0] cpe_stype = trk_cpe_tag[JT_STYPE_LSB+:STYPE_W];

  // trk_col_valid comes with trk_cpe_valid, and its E line records it
  always @(posedge clk) begin
    if (rst_n && trk_col_valid && !trk_cpe_valid) $fwrite(out_fd, "X\n");
    if (rst_n && trk_cpe_valid)
      $fwrite(out_fd, "E %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, cpe_sym, trk_cpe,
              stat_step, stat_drift, stat_centre, stat_rho, trk_frq, trk_tim, trk_collapse,
              trk_col_valid, cpe_stype);
    if (rst_n && trk_probe_done) $fwrite(out_fd, "D %0d %0d\n", cycle, trk_win_frame);
    if (rst_n && trk_cp_valid) $fwrite(out_fd, "P %0d %0d %0d\n", cycle, trk_cp_ok, trk_cp_off);
    if (rst_n && trk_win_valid) $fwrite(out_fd, "W %0d %0d %0d\n", cycle, trk_win_off, trk_win_frame);
    if (rst_n && trk_rot_valid)
      $fwrite(out_fd, "T %0d %0d %0d %0d\n", cycle, trk_rot_sidx, trk_rot_step, trk_rot_log2);
    if (rst_n && (tbl_ack || tbl_rdata != 0)) begin
      $display("ERROR unexpected table ack");
      $fwrite(out_fd, "X\n");
    end
  end

  // ==========================================================================
  // Table writes, held two cycles as the register block would
  // ==========================================================================
  task automatic table_write(input [3:0] id, input integer addr, input [31:0] data);
    begin
      tbl_req   <= 1'b1;
      tbl_we    <= 1'b1;
      tbl_id    <= id;
      tbl_addr  <= addr[TBL_ADDR_W-1:0];
      tbl_wdata <= data;
      repeat (2) @(posedge clk);
      tbl_req <= 1'b0;
      tbl_we  <= 1'b0;
      @(posedge clk);
    end
  endtask

  // ==========================================================================
  // Beat driver
  // ==========================================================================
  task automatic drive(input integer index);
    reg [127:0] word;
    begin
      word = stim[index];
      fo_valid <= 1'b1;
      fo_re    <= word[15:0];
      fo_im    <= word[31:16];
      fo_k     <= word[47:32];
      fo_first <= word[48];
      fo_last  <= word[49];
      fo_tag   <= '0;
      fo_tag[JT_CH_LSB+:CH_W]       <= word[85] ? 2'd1 : 2'd0;
      fo_tag[JT_KIND_LSB+:KIND_W]   <= word[100] ? KIND_CIR : KIND_DATA;
      fo_tag[JT_GEN_LSB+:GEN_W]     <= 2'd1;
      fo_tag[JT_SYM_LSB+:SYM_W]     <= word[61:50];
      fo_tag[JT_WOFF_LSB+:WOFF_W]   <= word[77:62];
      fo_tag[JT_STYPE_LSB+:STYPE_W] <= word[80:78];
      fo_tag[JT_LOG2_LSB+:4]        <= word[84:81];
      fo_tag[JT_FRM_LSB+:FRM_W]     <= word[99:92];
      fo_tag[JT_GI_LSB+:GI_LEN_W]   <= word[113:101];
      // a symbol taken from the ring started age x 64 samples before its unload
      if (word[48]) wstart_cur = cycle - AGE_UNIT * word[127:114];
      fo_tag[JT_WSTART_LSB+:SIDX_W] <= wstart_cur;
    end
  endtask

  integer i, j;
  reg [127:0] w;

  initial begin
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim");
    if (!$value$plusargs("cflag=%s", cflag_path)) $fatal(1, "no +cflag");
    if (!$value$plusargs("pn=%s", pn_path)) $fatal(1, "no +pn");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "no +out");
    if (!$value$plusargs("beats=%d", n_beats)) $fatal(1, "no +beats");
    if (!$value$plusargs("words=%d", n_cflag)) $fatal(1, "no +words");
    if (!$value$plusargs("ktot=%d", ktot)) $fatal(1, "no +ktot");
    if (!$value$plusargs("cprng=%d", cprng)) cprng = 8;
    if (!$value$plusargs("cpdist=%d", cpdist)) cpdist = 128;
    if (!$value$plusargs("cpcol=%d", cpcol)) cpcol = 64;
    if (!$value$plusargs("fllkp=%d", fll_kp)) fll_kp = 2;
    if (!$value$plusargs("fllki=%d", fll_ki)) fll_ki = 4;
    if (!$value$plusargs("scokp=%d", sco_kp)) sco_kp = 2;
    if (!$value$plusargs("scoki=%d", sco_ki)) sco_ki = 4;
    if (!$value$plusargs("log2n=%d", log2n)) log2n = 10;
    if (!$value$plusargs("dx=%d", dx)) dx = 3;
    if (!$value$plusargs("wadv=%d", wadv)) wadv = 0;
    if (!$value$plusargs("miso=%d", miso)) miso = 0;
    if (!$value$plusargs("p2dx=%d", p2dx)) p2dx = 0;
    if (!$value$plusargs("ldata=%d", ldata)) ldata = 100;
    if (!$value$plusargs("gap=%d", gap)) gap = GAP;
    if (!$value$plusargs("gi_len=%d", gi_len)) gi_len = 0;
    if (!$value$plusargs("p1sp=%d", p1sp)) p1sp = 64'd137438953472;
    if (!$value$plusargs("gic_block=%d", gic_block)) gic_block = 0;
    if (!$value$plusargs("gic_blocks=%d", gic_blocks)) gic_blocks = 0;
    if (!$value$plusargs("gic_late=%d", gic_late)) gic_late = 0;
    if (!$value$plusargs("found_len=%d", found_len)) found_len = 0;
    gic_next = 0;
    wstart_cur = 0;
    if (gic_blocks > 0) begin
      if (!$value$plusargs("gic=%s", gic_path)) $fatal(1, "no +gic");
      $readmemh(gic_path, gic);
    end
    if (!$value$plusargs("nomt=%d", nomt)) nomt = 64'd45812984490667;
    $readmemh(stim_path, stim);
    $readmemh(cflag_path, cflag);
    $readmemh(pn_path, pn);
    out_fd = $fopen(out_path, "w");

    ctl_vec = '0;
    ctl_vec[CTL_CPRNG_LSB+:7] = cprng[6:0];
    ctl_vec[CTL_CPDIST_LSB+:8] = cpdist[7:0];
    ctl_vec[CTL_CPCOL_LSB+:8] = cpcol[7:0];
    ctl_vec[CTL_FLL_KP_LSB+:5] = fll_kp[4:0];
    ctl_vec[CTL_FLL_KI_LSB+:5] = fll_ki[4:0];
    ctl_vec[CTL_SCO_KP_LSB+:5] = sco_kp[4:0];
    ctl_vec[CTL_SCO_KI_LSB+:5] = sco_ki[4:0];
    ctl_vec[CTL_P1SP_LSB+:48] = p1sp[47:0];
    ctl_vec[CTL_NOMT_LSB+:48] = nomt[47:0];
    ctl_vec[CTL_WADV_LSB+:13] = wadv[12:0];
    // guard hypothesis 0, which the correlation beats name
    ctl_vec[CTL_GIHYP_LSB+:GI_LEN_W] = gi_len[GI_LEN_W-1:0];
    ctl_vec[CTL_GIHYP_LSB+GI_LEN_W+:4] = log2n[3:0];
    cfg_banks = '0;
    cfg_banks[CFG_KTOT_LSB+:CFG_KTOT_W] = ktot[14:0];
    cfg_banks[CFG_W+CFG_KTOT_LSB+:CFG_KTOT_W] = ktot[14:0];
    cfg_banks[CFG_LOG2_LSB+:CFG_LOG2_W] = log2n[3:0];
    cfg_banks[CFG_W+CFG_LOG2_LSB+:CFG_LOG2_W] = log2n[3:0];
    cfg_banks[CFG_DX_LSB+:CFG_DX_W] = dx[5:0];
    cfg_banks[CFG_W+CFG_DX_LSB+:CFG_DX_W] = dx[5:0];
    cfg_banks[CFG_MISO_LSB] = miso[0];
    cfg_banks[CFG_LDATA_LSB+:CFG_LDATA_W] = ldata[CFG_LDATA_W-1:0];
    cfg_banks[CFG_W+CFG_LDATA_LSB+:CFG_LDATA_W] = ldata[CFG_LDATA_W-1:0];
    cfg_banks[CFG_P2DX_LSB+:CFG_P2DX_W] = p2dx[CFG_P2DX_W-1:0];
    cfg_banks[CFG_W+CFG_P2DX_LSB+:CFG_P2DX_W] = p2dx[CFG_P2DX_W-1:0];
    cfg_banks[CFG_W+CFG_MISO_LSB] = miso[0];

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    // the same continual-pilot list in both banks, a full list without its
    // end word
    for (i = 0; i < n_cflag && i < (1 << 10); i = i + 1) begin
      table_write(TBL_CPL, i, cflag[i]);
      table_write(TBL_CPL, (1 << 10) + i, cflag[i]);
    end
    for (i = 0; i < 128; i = i + 1) table_write(TBL_PN, i, pn[i]);
    repeat (10) @(posedge clk);

    i = 0;
    while (i < n_beats) begin
      w = stim[i];
      if (w[48]) begin
        ctl_trk_en     <= w[86];
        ctl_trk_freeze <= w[87];
        ctl_cp_en      <= w[89];
        if (w[88]) begin
          ctl_restart <= 1'b1;
          @(posedge clk);
          ctl_restart <= 1'b0;
          $fwrite(out_fd, "R %0d\n", cycle);
          // the guard correlation of this acquisition, one beat a cycle; with
          // gic_late the guard is found before the first beat
          if (gic_next < gic_blocks) begin
            if (gic_late) begin
              gi_found_valid <= 1'b1;
              gi_found_log2  <= log2n[3:0];
              gi_found_len   <= gi_len[12:0];
              @(posedge clk);
              gi_found_valid <= 1'b0;
            end
            for (j = 0; j < gic_block; j = j + 1) begin
              gi_corr <= gic[gic_next*gic_block+j][GIC_W-1:0];
              @(posedge clk);
            end
            gi_corr <= '0;
            gic_next = gic_next + 1;
            // the guard is found after its last beat, as in the guard metric
            repeat (8) @(posedge clk);
            gi_found_valid <= !gic_late;
            gi_found_log2  <= log2n[3:0];
            gi_found_len   <= gi_len[12:0];
            @(posedge clk);
            gi_found_valid <= 1'b0;
            repeat (200) @(posedge clk);
            $fwrite(out_fd, "G %0d\n", cycle);
          end else if (found_len > 0) begin
            // a guard found without its correlation, for the probe bound
            gi_found_valid <= 1'b1;
            gi_found_log2  <= log2n[3:0];
            gi_found_len   <= found_len[12:0];
            @(posedge clk);
            gi_found_valid <= 1'b0;
          end
        end
      end
      if (w[90]) begin
        // reset in mid-symbol; the next symbol starts in the first cycle after
        #1 rst_n = 1'b0;
        fo_valid = 1'b0;
        repeat (3) @(posedge clk);
        #1 rst_n = 1'b1;
        $fwrite(out_fd, "Z %0d\n", cycle);
        i = i + 1;
        while (!stim[i][48]) i = i + 1;
        w = stim[i];
        ctl_trk_en     <= w[86];
        ctl_trk_freeze <= w[87];
        ctl_cp_en      <= w[89];
      end
      drive(i);
      @(posedge clk);
      if (w[91] && gap > 0) begin
        fo_valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
      i = i + 1;
    end
    fo_valid <= 1'b0;
    repeat (GAP) @(posedge clk);
    $fclose(out_fd);
    $display("FIGURE trk sequencer longest run %0d cycles (bound 400)", seq_longest);
    $display("tb_trk: stream done, %0d cycles", cycle);
    $finish;
  end

endmodule
