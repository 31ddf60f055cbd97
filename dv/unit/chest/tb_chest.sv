// ============================================================================
// tb_chest.sv : bol_chest testbench driven by a command file
// ============================================================================
module tb_chest;

  `include "bol_defs.vh"
  `include "bol_regs.vh"

  localparam MAX_FFT_LOG2 = 13;

  // --------------------------------------------------------------------------
  // Command codes of the stimulus file
  // --------------------------------------------------------------------------
  localparam OP_END = 0;
  localparam OP_CFG = 1;
  localparam OP_RUN = 2;
  localparam OP_TABLE = 3;
  localparam OP_UNLOAD = 4;
  localparam OP_DROP = 5;
  localparam OP_RESTART = 6;
  localparam OP_WAIT = 7;
  localparam OP_DRAIN = 8;
  localparam OP_RESET = 9;
  localparam OP_READY = 10;
  localparam OP_STALL = 11;
  localparam OP_WADV = 12;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // --------------------------------------------------------------------------
  // Stimulus registers
  // --------------------------------------------------------------------------
  reg [CTL_W-1:0] ctl_vec = {CTL_W{1'b0}};
  reg [2*CFG_W-1:0] cfg_banks = {2 * CFG_W{1'b0}};
  reg ctl_restart = 1'b0;
  reg [GEN_W-1:0] ctl_gen = {GEN_W{1'b0}};
  reg tbl_req = 1'b0;
  reg tbl_we = 1'b0;
  reg [TBL_ID_W-1:0] tbl_id = {TBL_ID_W{1'b0}};
  reg [TBL_ADDR_W-1:0] tbl_addr = {TBL_ADDR_W{1'b0}};
  reg [31:0] tbl_wdata = 32'd0;
  wire tbl_ack;
  wire [31:0] tbl_rdata;
  wire chest_wiener_wr;
  integer wiener_writes = 0;
  integer wiener_strobes = 0;

  // one strobe to the equalizer for every Wiener write
  always @(posedge clk) if (rst_n && chest_wiener_wr) wiener_strobes <= wiener_strobes + 1;
  reg fo_valid = 1'b0;
  reg signed [K_W-1:0] fo_k = {K_W{1'b0}};
  reg signed [FFT_W-1:0] fo_re = {FFT_W{1'b0}};
  reg signed [FFT_W-1:0] fo_im = {FFT_W{1'b0}};
  reg signed [EXP_W-1:0] fo_exp = {EXP_W{1'b0}};
  reg fo_first = 1'b0;
  reg fo_last = 1'b0;
  reg [JT_W-1:0] fo_tag = {JT_W{1'b0}};
  reg fo_drop_valid = 1'b0;
  reg [JT_W-1:0] fo_drop_tag = {JT_W{1'b0}};
  wire dat_room;
  wire dat_empty;
  reg dat_break = 1'b0;
  wire cir_room;
  reg cir_job_ready = 1'b0;
  reg cl_ready = 1'b0;
  reg trk_cpe_valid = 1'b0;
  reg signed [PH_W-1:0] trk_cpe = {PH_W{1'b0}};
  reg [JT_W-1:0] trk_cpe_tag = {JT_W{1'b0}};
  wire cir_job_valid;
  wire [JT_W-1:0] cir_job_tag;
  wire cl_valid;
  wire signed [FFT_W-1:0] cl_re;
  wire signed [FFT_W-1:0] cl_im;
  wire ce_valid;
  reg ce_ready = 1'b1;
  wire signed [FFT_W-1:0] ce_cell_re;
  wire signed [FFT_W-1:0] ce_cell_im;
  wire signed [FFT_W-1:0] ce_h_re;
  wire signed [FFT_W-1:0] ce_h_im;
  wire signed [FFT_W-1:0] ce_h2_re;
  wire signed [FFT_W-1:0] ce_h2_im;
  wire signed [EXP_W-1:0] ce_exp_cell;
  wire signed [EXP_W-1:0] ce_exp_h;
  wire [CLS_W-1:0] ce_cls;
  wire signed [FFT_W-1:0] ce_ref;
  wire signed [K_W-1:0] ce_k;
  wire ce_first;
  wire ce_last;
  wire [JT_W-1:0] ce_tag;
  wire ce_gap;
  wire [STAT_W-1:0] chest_stat;
  reg [15:0] rsmp_phase = 16'd0;
  reg [31:0] rsmp_freq = 32'd0;
  wire chest_img_valid;
  wire chest_img_use;
  wire [3:0] chest_img_log2;
  wire signed [15:0] chest_img_re;
  wire signed [15:0] chest_img_im;

  bol_chest #(
      .MAX_FFT_LOG2(MAX_FFT_LOG2)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ch_id        (2'd1),
      .ctl_vec      (ctl_vec),
      .cfg_banks    (cfg_banks),
      .ctl_restart  (ctl_restart),
      .ctl_gen      (ctl_gen),
      .tbl_req      (tbl_req),
      .tbl_we       (tbl_we),
      .tbl_id       (tbl_id),
      .tbl_addr     (tbl_addr),
      .tbl_wdata    (tbl_wdata),
      .tbl_ack      (tbl_ack),
      .tbl_rdata    (tbl_rdata),
      .chest_wiener_wr(chest_wiener_wr),
      .fo_valid     (fo_valid),
      .fo_k         (fo_k),
      .fo_re        (fo_re),
      .fo_im        (fo_im),
      .fo_exp       (fo_exp),
      .fo_first     (fo_first),
      .fo_last      (fo_last),
      .fo_tag       (fo_tag),
      .fo_drop_valid(fo_drop_valid),
      .fo_drop_tag  (fo_drop_tag),
      .dat_room     (dat_room),
      .dat_empty    (dat_empty),
      .dat_break    (dat_break),
      .cir_room     (cir_room),
      .trk_cpe_valid(trk_cpe_valid),
      .trk_cpe      (trk_cpe),
      .trk_cpe_tag  (trk_cpe_tag),
      .cir_job_valid(cir_job_valid),
      .cir_job_ready(cir_job_ready),
      .cir_job_tag  (cir_job_tag),
      .cl_ready     (cl_ready),
      .cl_valid     (cl_valid),
      .cl_re        (cl_re),
      .cl_im        (cl_im),
      .ce_valid     (ce_valid),
      .ce_ready     (ce_ready),
      .ce_cell_re   (ce_cell_re),
      .ce_cell_im   (ce_cell_im),
      .ce_h_re      (ce_h_re),
      .ce_h_im      (ce_h_im),
      .ce_h2_re     (ce_h2_re),
      .ce_h2_im     (ce_h2_im),
      .ce_exp_cell  (ce_exp_cell),
      .ce_exp_h     (ce_exp_h),
      .ce_cls       (ce_cls),
      .ce_ref       (ce_ref),
      .ce_k         (ce_k),
      .ce_first     (ce_first),
      .ce_last      (ce_last),
      .ce_tag       (ce_tag),
      .ce_gap       (ce_gap),
      .chest_stat   (chest_stat),
      .rsmp_phase   (rsmp_phase),
      .rsmp_freq    (rsmp_freq),
      .chest_img_valid(chest_img_valid),
      .chest_img_use  (chest_img_use),
      .chest_img_log2 (chest_img_log2),
      .chest_img_re   (chest_img_re),
      .chest_img_im   (chest_img_im)
  );

  // --------------------------------------------------------------------------
  // Watchdog, output capture and backpressure
  // --------------------------------------------------------------------------
  integer cycle = 0;
  integer watchdog = 2000000;
  integer ready_percent = 100;
  integer stall_left = 0;
  integer beats = 0;
  integer beats_base = 0;
  integer out_fd;
  integer room_cycles = 0;
  integer errors = 0;
  integer stalled_jobs = 0;
  integer stall_cycles = 0;

  // image reports of the mirror-pair measurement
  wire signed [31:0] img_re_print = {{16{chest_img_re[15]}}, chest_img_re};
  wire signed [31:0] img_im_print = {{16{chest_img_im[15]}}, chest_img_im};

  always @(posedge clk) begin
    if (rst_n && chest_img_valid)
      $fdisplay(out_fd, "IMG %0d %0d %0d %0d %0d", chest_img_use, chest_img_log2, img_re_print,
                img_im_print, cycle);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog) begin
      $display("ERROR watchdog expired at cycle %0d after %0d beats", cycle, beats);
      $fatal(1, "watchdog");
    end
  end

  // explicit sign extension of every printed field
  wire signed [31:0] k_print = {{(32 - K_W) {ce_k[K_W-1]}}, ce_k};
  wire signed [31:0] ref_print = {{16{ce_ref[15]}}, ce_ref};
  wire signed [31:0] cell_re_print = {{16{ce_cell_re[15]}}, ce_cell_re};
  wire signed [31:0] cell_im_print = {{16{ce_cell_im[15]}}, ce_cell_im};
  wire signed [31:0] h_re_print = {{16{ce_h_re[15]}}, ce_h_re};
  wire signed [31:0] h_im_print = {{16{ce_h_im[15]}}, ce_h_im};
  wire signed [31:0] h2_re_print = {{16{ce_h2_re[15]}}, ce_h2_re};
  wire signed [31:0] h2_im_print = {{16{ce_h2_im[15]}}, ce_h2_im};
  wire signed [31:0] exp_cell_print = {{(32 - EXP_W) {ce_exp_cell[EXP_W-1]}}, ce_exp_cell};
  wire signed [31:0] exp_h_print = {{(32 - EXP_W) {ce_exp_h[EXP_W-1]}}, ce_exp_h};

  always @(posedge clk) begin
    if (rst_n && ce_valid && ce_ready) begin
      $fdisplay(out_fd, "B %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %h %0d %0d %0d", k_print,
                ce_cls, ref_print, cell_re_print, cell_im_print, h_re_print, h_im_print,
                exp_cell_print, exp_h_print, ce_first, ce_last, ce_tag, h2_re_print, h2_im_print,
                ce_gap);
      beats <= beats + 1;
    end
    if (dat_room) room_cycles <= room_cycles + 1;
  end

  always @(posedge clk) begin
    if (stall_left > 0) begin
      stall_left <= stall_left - 1;
      ce_ready   <= 1'b0;
    end else begin
      ce_ready <= ($urandom_range(99) < ready_percent);
    end
  end

  // --------------------------------------------------------------------------
  // Transform engine stand-in for CIR jobs: accept after a random delay, then
  // pull the samples with a random ready
  // --------------------------------------------------------------------------
  integer cir_state = 0;
  integer cir_delay = 0;
  integer cir_size = 0;
  integer cir_count = 0;
  integer cir_jobs = 0;
  // a fixed accept delay, as a transform of another channel would hold a job
  integer cir_hold = 0;
  wire signed [31:0] cl_re_print = {{16{cl_re[15]}}, cl_re};
  wire signed [31:0] cl_im_print = {{16{cl_im[15]}}, cl_im};

  always @(posedge clk) begin
    cir_job_ready <= 1'b0;
    if (!rst_n) begin
      cir_state <= 0;
      cl_ready  <= 1'b0;
    end else if (ctl_restart) begin
      // the channel flush aborts a CIR job in flight
      if (cir_state >= 2) $fdisplay(out_fd, "CABORT");
      cir_state <= 0;
      cl_ready  <= 1'b0;
    end else begin
      case (cir_state)
        0:
        if (cir_job_valid && !cir_job_ready) begin
          cir_state <= 1;
          cir_delay <= (cir_hold != 0) ? cir_hold : $urandom_range(200);
        end
        1:
        if (cir_delay > 0) cir_delay <= cir_delay - 1;
        else begin
          cir_job_ready <= 1'b1;
          cir_size <= 1 << cir_job_tag[JT_LOG2_LSB+:4];
          cir_count <= 0;
          cir_jobs <= cir_jobs + 1;
          $fdisplay(out_fd, "CIR %h", cir_job_tag);
          cir_state <= 2;
          cir_delay <= $urandom_range(300);
        end
        2:
        if (cir_delay > 0) cir_delay <= cir_delay - 1;
        else cir_state <= 3;
        default: begin
          if (cl_ready && cl_valid) begin
            $fdisplay(out_fd, "L %0d %0d", cl_re_print, cl_im_print);
            cir_count <= cir_count + 1;
            if (cir_count == cir_size - 1) begin
              cir_state <= 0;
              cl_ready  <= 1'b0;
            end else begin
              cl_ready <= ($urandom_range(99) < 70);
            end
          end else begin
            cl_ready <= ($urandom_range(99) < 70);
          end
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Command tasks
  // --------------------------------------------------------------------------
  task automatic table_access(input [TBL_ID_W-1:0] id, input [TBL_ADDR_W-1:0] addr, input we,
                              input [31:0] data);
    integer waited;
    begin
      tbl_req   <= 1'b1;
      tbl_id    <= id;
      tbl_addr  <= addr;
      tbl_we    <= we;
      tbl_wdata <= data;
      waited = 0;
      if ((id == TBL_WIENER) && we) wiener_writes = wiener_writes + 1;
      @(posedge clk);
      if ((id == TBL_CFLAG) || (id == TBL_CPL)) begin
        // the classifier copy in this unit writes without an acknowledge
        @(posedge clk);
      end else begin
        while (!tbl_ack) begin
          waited = waited + 1;
          if (waited > TBL_WAIT_MAX) begin
            $display("ERROR table access waited %0d cycles", waited);
            errors = errors + 1;
          end
          @(posedge clk);
        end
        if (!we && (tbl_rdata !== data)) begin
          $display("ERROR table read id %0d addr %0d: %h, expected %h", id, addr, tbl_rdata, data);
          errors = errors + 1;
        end
      end
      tbl_req <= 1'b0;
      @(posedge clk);
    end
  endtask

  integer fd;
  integer op;
  integer arg0;
  integer arg1;
  integer arg2;
  integer arg3;
  integer status;
  reg [31:0] word;
  reg [47:0] nomt;
  reg [JT_W-1:0] tag;
  integer ncells;
  integer beat_index;
  integer cell_k;
  integer cell_re;
  integer cell_im;
  integer cpe_value;
  integer gap;
  integer cut;
  integer index;
  string stim_name;
  string out_name;

  initial begin
    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "no +stim");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "no +out");
    if ($value$plusargs("watchdog=%d", arg0)) watchdog = arg0;
    if ($value$plusargs("cir_hold=%d", arg0)) cir_hold = arg0;
    if ($value$plusargs("img_phase=%d", arg0)) rsmp_phase = arg0[15:0];
    if ($value$plusargs("img_freq=%d", arg0)) rsmp_freq = arg0;
    if ($value$plusargs("img_nomt=%h", nomt)) ctl_vec[CTL_NOMT_LSB+:48] = nomt;
    fd = $fopen(stim_name, "r");
    out_fd = $fopen(out_name, "w");
    if (fd == 0 || out_fd == 0) $fatal(1, "cannot open files");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    op = -1;
    while (op != OP_END) begin
      status = $fscanf(fd, "%d", op);
      if (status != 1) op = OP_END;
      case (op)
        OP_CFG: begin
          status = $fscanf(fd, "%d", arg0);
          for (index = 0; index < CFG_NREG; index = index + 1) begin
            status = $fscanf(fd, "%h", word);
            cfg_banks[arg0*CFG_W+32*index+:32] = word;
          end
        end
        OP_RUN: begin
          status = $fscanf(fd, "%d", arg0);
          ctl_vec[CTL_RUN_LSB] = arg0[0];
        end
        OP_WADV: begin
          status = $fscanf(fd, "%d", arg0);
          ctl_vec[CTL_WADV_LSB+:32] = arg0;
        end
        OP_TABLE: begin
          status = $fscanf(fd, "%d %d %d %h", arg0, arg1, arg2, word);
          table_access(arg0[TBL_ID_W-1:0], arg1[TBL_ADDR_W-1:0], arg2[0], word);
        end
        OP_UNLOAD: begin
          status = $fscanf(fd, "%h %d %d %d %d %d", tag, arg0, ncells, cpe_value, gap, cut);
          repeat (gap) @(posedge clk);
          // as the scheduler does, a job with JT_DISC waits for an empty
          // delay and releases the waiting symbols meanwhile
          if (tag[JT_DISC_LSB]) begin
            if (!dat_empty) stalled_jobs = stalled_jobs + 1;
            dat_break <= 1'b1;
            @(posedge clk);
            while (!dat_empty) begin
              stall_cycles = stall_cycles + 1;
              @(posedge clk);
            end
            dat_break <= 1'b0;
          end else begin
            if (!dat_room) stalled_jobs = stalled_jobs + 1;
            while (!dat_room) begin
              stall_cycles = stall_cycles + 1;
              @(posedge clk);
            end
          end
          for (beat_index = 0; beat_index < ncells; beat_index = beat_index + 1) begin
            status = $fscanf(fd, "%d %d %d", cell_k, cell_re, cell_im);
            fo_valid <= 1'b1;
            fo_k     <= cell_k[K_W-1:0];
            fo_re    <= cell_re[FFT_W-1:0];
            fo_im    <= cell_im[FFT_W-1:0];
            fo_exp   <= arg0[EXP_W-1:0];
            fo_tag   <= tag;
            fo_first <= (beat_index == 0);
            fo_last  <= (beat_index == ncells - 1);
            // a restart in mid-unload; the rest of the job is of the old generation
            if (beat_index == cut) begin
              ctl_restart <= 1'b1;
              ctl_gen     <= ctl_gen + 1'b1;
            end else begin
              ctl_restart <= 1'b0;
            end
            @(posedge clk);
          end
          ctl_restart <= 1'b0;
          fo_valid <= 1'b0;
          fo_first <= 1'b0;
          fo_last <= 1'b0;
          repeat (3) @(posedge clk);
          trk_cpe_valid <= 1'b1;
          trk_cpe       <= cpe_value[PH_W-1:0];
          trk_cpe_tag   <= tag;
          @(posedge clk);
          trk_cpe_valid <= 1'b0;
        end
        OP_DROP: begin
          status = $fscanf(fd, "%h", tag);
          fo_drop_valid <= 1'b1;
          fo_drop_tag   <= tag;
          @(posedge clk);
          fo_drop_valid <= 1'b0;
        end
        OP_RESTART: begin
          ctl_restart <= 1'b1;
          ctl_gen     <= ctl_gen + 1'b1;
          @(posedge clk);
          ctl_restart <= 1'b0;
        end
        OP_WAIT: begin
          status = $fscanf(fd, "%d", arg0);
          repeat (arg0) @(posedge clk);
        end
        OP_DRAIN: begin
          status = $fscanf(fd, "%d", arg0);
          while (beats - beats_base < arg0) @(posedge clk);
        end
        OP_RESET: begin
          status = $fscanf(fd, "%d %h", arg0, word);
          rst_n <= 1'b0;
          @(posedge clk);
          // the marker follows every beat taken before the reset
          $fdisplay(out_fd, "RESET");
          beats_base = beats;
          repeat (arg0) @(posedge clk);
          rst_n   <= 1'b1;
          ctl_gen <= {GEN_W{1'b0}};
          // an access in the first cycle after the reset, which rewrites the
          // word it holds because the unit performs every access it is given
          table_access(TBL_PN, 15'd0, 1'b1, word);
        end
        OP_READY: begin
          status = $fscanf(fd, "%d", arg0);
          ready_percent = arg0;
        end
        OP_STALL: begin
          status = $fscanf(fd, "%d", arg0);
          stall_left = arg0;
        end
        default: op = OP_END;
      endcase
    end
    $fdisplay(out_fd, "STAT %h", chest_stat);
    $fdisplay(out_fd, "ROOM %0d", room_cycles);
    $fdisplay(out_fd, "STALLED %0d", stalled_jobs);
    $fdisplay(out_fd, "STALLCYCLES %0d", stall_cycles);
    $fdisplay(out_fd, "CYCLES %0d", cycle);
    $fdisplay(out_fd, "CIRJOBS %0d", cir_jobs);
    $fclose(out_fd);
    if (wiener_strobes != wiener_writes) begin
      $display("ERROR %0d Wiener write strobes for %0d writes", wiener_strobes, wiener_writes);
      errors = errors + 1;
    end
    if (errors != 0) $fatal(1, "%0d testbench errors", errors);
    $display("tb_chest: stimulus done after %0d cycles, %0d beats", cycle, beats);
    $finish;
  end

endmodule
