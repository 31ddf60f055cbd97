// ============================================================================
// bol_tb.sv : top-level testbench of the demodulator
// ============================================================================
`timescale 1ps / 1ps

module bol_tb;

  import bol_tb_pkg::*;
  import bol_tb_sb_pkg::*;

`include "bol_defs.vh"
`include "bol_regs.vh"

`ifdef TB_NCH
  localparam int NCH = `TB_NCH;
`else
  localparam int NCH = 2;
`endif
`ifdef TB_MAX_FFT_LOG2
  localparam int MAX_FFT_LOG2 = `TB_MAX_FFT_LOG2;
`else
  localparam int MAX_FFT_LOG2 = 15;
`endif
`ifdef TB_ADC_W
  localparam int ADC_W = `TB_ADC_W;
`else
  localparam int ADC_W = 12;
`endif

  localparam int CORE_HALF_PS = 1250;

  // ==========================================================================
  // Ports of the block
  // ==========================================================================
  logic                 clk;
  logic                 rst_n;
  logic [NCH-1:0]       adc_clk;
  logic [NCH-1:0]       adc_rst_n;
  wire  [NCH*ADC_W-1:0] adc_i;
  wire  [NCH*ADC_W-1:0] adc_q;
  wire  [NCH*10-1:0]    tuner_gain;
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic [23:0]          paddr;
  logic [31:0]          pwdata;
  logic [3:0]           pstrb;
  logic [2:0]           pprot;
  wire  [31:0]          prdata;
  wire                  pready;
  wire                  pslverr;
  wire                  cell_tvalid;
  logic                 cell_tready;
  wire  [47:0]          cell_tdata;
  wire  [OUT_USER_W-1:0] cell_tuser;
  wire  [1:0]           cell_tid;
  wire                  cell_tlast;
  wire                  l1_tvalid;
  logic                 l1_tready;
  wire  [47:0]          l1_tdata;
  wire  [OUT_USER_W-1:0] l1_tuser;
  wire  [1:0]           l1_tid;
  wire                  l1_tlast;
  wire                  irq;

  bol_demod #(
      .NCH         (NCH),
      .MAX_FFT_LOG2(MAX_FFT_LOG2),
      .ADC_W       (ADC_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_clk    (adc_clk),
      .adc_rst_n  (adc_rst_n),
      .adc_i      (adc_i),
      .adc_q      (adc_q),
      .tuner_gain (tuner_gain),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .cell_tvalid(cell_tvalid),
      .cell_tready(cell_tready),
      .cell_tdata (cell_tdata),
      .cell_tuser (cell_tuser),
      .cell_tid   (cell_tid),
      .cell_tlast (cell_tlast),
      .l1_tvalid  (l1_tvalid),
      .l1_tready  (l1_tready),
      .l1_tdata   (l1_tdata),
      .l1_tuser   (l1_tuser),
      .l1_tid     (l1_tid),
      .l1_tlast   (l1_tlast),
      .irq        (irq)
  );

  // ==========================================================================
  // Test settings
  // ==========================================================================
  string        tables_dir;
  string        out_dir;
  string        test_name;
  int           seed;
  int           active_ch;
  int           frames_needed;
  longint       max_cycles;
  int           ready_pct;
  int           stall_every;
  int           stall_len;
  real          snr_db;
  real          level_db;
  real          cfo_carriers;
  real          sro_ppm;
  real          cw_hz;
  real          cw_db;
  real          pn_hz;
  real          doppler_hz;
  int           echo_delay;
  real          echo_db;
  real          dc_offset;
  real          iq_gain_db;
  real          iq_phase_deg;
  int           change_frame;
  int           reset_mode;
  bit           fw_wait_l1_ready;
  int           l1_votes;
  bit           stop_after_l1;
  longint       tail_cycles;
  longint       reset_latest;
  logic [31:0]  trk_fll_kp;
  logic [31:0]  trk_fll_ki;
  logic [31:0]  trk_sco_kp;
  logic [31:0]  trk_sco_ki;
  bol_tb_cfg    cfg0;
  bol_tb_cfg    cfg1;
  bol_tb_tables tables;
  bol_tb_tables tables_by_key[string];

  // ==========================================================================
  // Models per channel
  // ==========================================================================
  bol_tb_tx        tx       [NCH];
  bol_tb_chan      chan     [NCH];
  bol_tb_resampler rsmp     [NCH];
  bol_tb_sb        sb_cell  [NCH];
  bol_tb_sb        sb_l1    [NCH];
  real             gain_db  [NCH];
  int              fd_adc   [NCH];
  bit              models_ready;
  longint          adc_count[NCH];

  `include "bol_tb_topverb.svh"

  // ==========================================================================
  // Clocks
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #(CORE_HALF_PS) clk = ~clk;
  end

  // 48 MHz from periods of 20,833 and 20,834 ps
  genvar gc;
  generate
    for (gc = 0; gc < NCH; gc++) begin : g_adc_clk
      initial begin
        int phase;
        adc_clk[gc] = 1'b0;
        #(3000 + 1700 * gc);
        phase = 0;
        forever begin
          #10416 adc_clk[gc] = 1'b1;
          if (phase == 2) #10418 adc_clk[gc] = 1'b0;
          else #10417 adc_clk[gc] = 1'b0;
          phase = (phase + 1) % 3;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Tuner and dual ADC
  // ==========================================================================
  // The tuner follows its gain word with a first-order lag of 2 us. The ADC
  // adds DC offset and IQ gain and phase errors, then quantizes and clips.
  function automatic int quantize(real v);
    int code;
    int top;
    top = (1 << (ADC_W - 1)) - 1;
    code = int'($floor(v * (1 << (ADC_W - 1)) + 0.5));
    if (code > top) code = top;
    if (code < -top - 1) code = -top - 1;
    return code;
  endfunction

  logic [ADC_W-1:0] adc_i_ch[NCH];
  logic [ADC_W-1:0] adc_q_ch[NCH];

  generate
    for (gc = 0; gc < NCH; gc++) begin : g_adc
      assign adc_i[gc*ADC_W+:ADC_W] = adc_i_ch[gc];
      assign adc_q[gc*ADC_W+:ADC_W] = adc_q_ch[gc];

      always @(posedge adc_clk[gc]) begin
        cplx_t x;
        real   target;
        real   amp;
        real   vi;
        real   vq;
        real   g;
        real   ph;
        int    ci;
        int    cq;
        if (models_ready) begin
          target = real'(tuner_gain[gc*10+:10]) / 16.0;
          if ($isunknown(tuner_gain[gc*10+:10]) || vt_tuner_fixed) target = gain_db[gc];
          gain_db[gc] += (target - gain_db[gc]) * (1.0 - $exp(-1.0 / (ADC_RATE * 2.0e-6)));
          if (gc < active_ch) x = rsmp[gc].next();
          else begin
            x.re = 0.0;
            x.im = 0.0;
          end
          amp = $pow(10.0, (gain_db[gc] - 40.0 + level_db) / 20.0);
          g = $pow(10.0, iq_gain_db / 40.0);
          ph = iq_phase_deg * PI / 180.0;
          vi = amp * x.re * g + dc_offset;
          vq = amp * (x.im * $cos(ph) + x.re * $sin(ph)) / g - 0.5 * dc_offset;
          ci = quantize(vi);
          cq = quantize(vq);
          adc_i_ch[gc] <= ci[ADC_W-1:0];
          adc_q_ch[gc] <= cq[ADC_W-1:0];
          if (fd_adc[gc] != 0) $fwrite(fd_adc[gc], "%0d %0d %0d\n", ci, cq, tuner_gain[gc*10+:10]);
          adc_count[gc]++;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // APB master
  // ==========================================================================
  longint cycle;
  int     apb_errors;

  always @(posedge clk) cycle <= cycle + 1;

  // The firmware threads of several channels share the bus, one access at a
  // time. A single channel keeps the bus free of the lock, so that the reset
  // tests can start their access in the first cycle after a reset.
  bit apb_held;
  bit apb_shared;

  task automatic apb_access(input bit write, input logic [23:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    if (active_ch > 1 || apb_shared) begin
      wait (!apb_held);
      apb_held = 1'b1;
    end
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    pstrb   <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    forever begin
      @(posedge clk);
      if (pready) break;
    end
    rdata = prdata;
    err   = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    if (active_ch > 1 || apb_shared) apb_held = 1'b0;
  endtask

  function automatic logic [23:0] reg_addr(int sel, int offset);
    return 24'(sel << ADR_SEL_LSB) | 24'(offset);
  endfunction

  function automatic logic [23:0] tbl_addr(int sel, int id, int word);
    return 24'(sel << ADR_SEL_LSB) | 24'(id << ADR_TBL_LSB) | 24'(word << 2);
  endfunction

  task automatic wr(int sel, int offset, logic [31:0] data);
    logic [31:0] unused;
    bit          err;
    apb_access(1'b1, reg_addr(sel, offset), data, unused, err);
    if (err) begin
      apb_errors++;
      $error("APB write to %0d:%03x refused", sel, offset);
    end
  endtask

  task automatic rd(int sel, int offset, output logic [31:0] data);
    bit err;
    apb_access(1'b0, reg_addr(sel, offset), 32'd0, data, err);
    if (err) begin
      apb_errors++;
      $error("APB read of %0d:%03x refused", sel, offset);
    end
  endtask

  task automatic wr_table(int sel, int id, int word, logic [31:0] data);
    logic [31:0] unused;
    bit          err;
    apb_access(1'b1, tbl_addr(sel, id, word), data, unused, err);
    if (err) begin
      apb_errors++;
      $error("APB table write %0d:%0d:%0d refused", sel, id, word);
    end
  endtask

  // ==========================================================================
  // Output ports
  // ==========================================================================
  bol_tb_rng ready_rng;
  bit        hold_ports;
  int        stall_count;
  longint    cell_beats;
  longint    l1_beats;
  bit [47:0] l1_data_q [NCH][$];
  bit [47:0] l1_user_q [NCH][$];

  always @(posedge clk) begin
    if (models_ready) begin
      stall_count <= stall_count + 1;
      if (hold_ports || stall_every > 0 && (stall_count % stall_every) < stall_len) begin
        cell_tready <= 1'b0;
        l1_tready   <= 1'b0;
      end else begin
        cell_tready <= (ready_rng.below(100) < ready_pct) && !vt_hold_cell;
        l1_tready   <= (ready_rng.below(100) < ready_pct) && !vt_hold_l1;
      end
    end
  end

  always @(posedge clk) begin
    if (cell_tvalid && cell_tready && models_ready) begin
      cell_beats++;
      if (cell_tid >= NCH) $error("cell port TID %0d out of range", cell_tid);
      else sb_cell[cell_tid].beat(cell_tdata, 48'(cell_tuser), cell_tlast);
    end
    if (l1_tvalid && l1_tready && models_ready) begin
      l1_beats++;
      if (l1_tid >= NCH) $error("L1 port TID %0d out of range", l1_tid);
      else begin
        sb_l1[l1_tid].in_acq = (dut.ctl_acq[l1_tid] === 1'b1);
        sb_l1[l1_tid].beat(l1_tdata, 48'(l1_tuser), l1_tlast);
        l1_data_q[l1_tid].push_back(l1_tdata);
        l1_user_q[l1_tid].push_back(48'(l1_tuser));
      end
    end
  end

  // AXI4-Stream rules and reset behaviour of the ports
  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n)
    valid && !ready |=> valid && $stable(payload);
  endproperty

  a_cell_hold :
  assert property (p_hold(cell_tvalid, cell_tready, {cell_tdata, cell_tuser, cell_tid, cell_tlast}))
  else $error("cell port changed a beat before it was taken");
  a_l1_hold :
  assert property (p_hold(l1_tvalid, l1_tready, {l1_tdata, l1_tuser, l1_tid, l1_tlast}))
  else $error("L1 port changed a beat before it was taken");
  // The first two core edges are excluded: from a random initial state the
  // synchronized core reset can start low, and a reset net without a falling
  // edge only takes effect at the first clock edge in simulation.
  a_reset_quiet :
  assert property (@(posedge clk) cycle >= 2 && !dut.rst_core_n |-> !cell_tvalid && !l1_tvalid && !pready)
  else $error("a port offered a transfer during core reset");

  // ==========================================================================
  // Configuration changes only at a frame start
  // ==========================================================================
  int since_start [NCH];
  int cfg_switches[NCH];

  generate
    for (gc = 0; gc < NCH; gc++) begin : g_cfg_chk
      logic cur_q;
      always @(posedge clk) begin
        if (!dut.rst_core_n) begin
          since_start[gc] <= 1000;
          cur_q <= 1'b0;
        end else begin
          cur_q <= dut.csr_cfg_cur[gc];
          if (dut.gi_frame_start[gc] || dut.ctl_acq[gc]) since_start[gc] <= 0;
          else if (since_start[gc] < 1000) since_start[gc] <= since_start[gc] + 1;
          if (cur_q !== dut.csr_cfg_cur[gc]) begin
            cfg_switches[gc]++;
            if (since_start[gc] > 4)
              $error("ch%0d: configuration bank switched %0d cycles after a frame start", gc,
                     since_start[gc]);
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Event trace
  // ==========================================================================
  // Channel events are read from the top-level event nets for the log only.
  localparam string EV_NAME[16] = '{"P1_FOUND", "P1_MISS", "GI_FOUND", "LOCK", "LOSS",
                                    "TIMEOUT", "FEF", "OVERRUN", "DEADLINE", "DISCONT",
                                    "FIFO_OVF", "P1_BAD", "CFG_LOAD", "CP_FOUND", "L1_READY",
                                    "SIG_LOSS"};
  int ev_count[NCH][16];
  bit trace_events;
  longint gi_event_cycle[NCH];

  generate
    for (gc = 0; gc < NCH; gc++) begin : g_ev_trace
      always @(posedge clk) begin
        if (dut.rst_core_n === 1'b1) begin
          for (int e = 0; e < 16; e++) begin
            if (dut.ch_ev[gc*EV_W+e] === 1'b1) begin
              ev_count[gc][e]++;
              if (e == EV_GI_FOUND && gi_event_cycle[gc] == 0) gi_event_cycle[gc] = cycle;
              if (trace_events && (ev_count[gc][e] <= 3 || e == EV_LOCK || e == EV_LOSS))
                $display("event ch%0d %s at cycle %0d (%0.3f ms)", gc, EV_NAME[e], cycle,
                         cycle * 2.5e-6);
            end
          end
        end
      end
    end
  endgenerate

  // tracking trace of channel 0, from its top-level nets
  bit trace_trk;
  always @(posedge clk) begin
    if (trace_trk && dut.rst_core_n === 1'b1 && dut.g_ch[0].trk_cpe_valid === 1'b1)
      $display("trk ch0 f%0d s%0d cpe %0.4f rad frq %0d tim %0d woff %0d at %0.3f ms",
               dut.g_ch[0].trk_cpe_tag[JT_FRM_LSB+:FRM_W],
               dut.g_ch[0].trk_cpe_tag[JT_SYM_LSB+:SYM_W],
               $signed(dut.g_ch[0].trk_cpe) * 2.0 * PI / 65536.0, $signed(dut.g_ch[0].trk_frq),
               $signed(dut.g_ch[0].trk_tim), $signed(dut.g_ch[0].trk_cpe_tag[JT_WOFF_LSB+:WOFF_W]),
               cycle * 2.5e-6);
  end

  // window of every symbol of channel 0 at the channel-estimator output
  bit trace_woff;
  always @(posedge clk) begin
    if (trace_woff && dut.rst_core_n === 1'b1 && dut.g_ch[0].ce_valid === 1'b1 &&
        dut.g_ch[0].ce_ready === 1'b1 && dut.g_ch[0].ce_first === 1'b1)
      $display("woff ch0 f%0d s%0d type %0d disc %0d nophase %0d wstart %0d woff %0d at cycle %0d",
               dut.g_ch[0].ce_tag[JT_FRM_LSB+:FRM_W], dut.g_ch[0].ce_tag[JT_SYM_LSB+:SYM_W],
               dut.g_ch[0].ce_tag[JT_STYPE_LSB+:STYPE_W], dut.g_ch[0].ce_tag[JT_DISC_LSB],
               dut.g_ch[0].ce_tag[JT_NOPHASE_LSB], dut.g_ch[0].ce_tag[JT_WSTART_LSB+:SIDX_W],
               $signed(dut.g_ch[0].ce_tag[JT_WOFF_LSB+:WOFF_W]), cycle);
  end

  // guard-metric trace of channel 0, one line per evaluation and P1 detection
  bit trace_gi;
  always @(posedge clk) begin
    if (trace_gi && dut.rst_core_n === 1'b1) begin
      if (dut.g_ch[0].u_gi.u_metric.ev_st_q == dut.g_ch[0].u_gi.u_metric.EV_FIN)
        $display("gim ev h%0d sidx %0d q %0d pred %0d hits %0d miss %0d len %0d rho %0d cons %0d jump %0d same %0d skip %0d hit %0d pass %0d shrink %0d pend %0d cut %0d",
                 dut.g_ch[0].u_gi.u_metric.ev_h_q,
                 dut.g_ch[0].u_gi.u_metric.ev_sidx_q[dut.g_ch[0].u_gi.u_metric.ev_h_q],
                 dut.g_ch[0].u_gi.u_metric.ev_q_q,
                 dut.g_ch[0].u_gi.u_metric.pred_q[dut.g_ch[0].u_gi.u_metric.ev_h_q],
                 dut.g_ch[0].u_gi.u_metric.hits_q[dut.g_ch[0].u_gi.u_metric.ev_h_q],
                 dut.g_ch[0].u_gi.u_metric.miss_q[dut.g_ch[0].u_gi.u_metric.ev_h_q],
                 dut.g_ch[0].u_gi.u_metric.len_q[dut.g_ch[0].u_gi.u_metric.ev_h_q],
                 dut.g_ch[0].u_gi.u_metric.rho_new_q,
                 dut.g_ch[0].u_gi.u_metric.ev_cons_q, dut.g_ch[0].u_gi.u_metric.ev_jump_q,
                 dut.g_ch[0].u_gi.u_metric.ev_same_q, dut.g_ch[0].u_gi.u_metric.ev_skip_q,
                 dut.g_ch[0].u_gi.u_metric.ev_hit, dut.g_ch[0].u_gi.u_metric.ev_pass,
                 dut.g_ch[0].u_gi.u_metric.ev_shrink, dut.g_ch[0].u_gi.u_metric.pend_q[dut.g_ch[0].u_gi.u_metric.ev_h_q],
                 dut.g_ch[0].u_gi.u_metric.ev_cut_q[dut.g_ch[0].u_gi.u_metric.ev_h_q]);
      if (dut.g_ch[0].u_gi.u_metric.p1_det_valid === 1'b1)
        $display("gim det sidx %0d", dut.g_ch[0].u_gi.u_metric.p1_det_sidx);
      if (dut.g_ch[0].u_gi.u_metric.en_rise === 1'b1)
        $display("gim en at sidx %0d", dut.g_ch[0].u_gi.u_metric.in_sidx);
    end
  end

  // ==========================================================================
  // Accuracy taps of channel 0
  // ==========================================================================
  // With +tap=1 the front-end output, the resampler output and every beat
  // from the channel estimator to the equalizer are written to tap_*.txt, so
  // that each stage can be compared with the float receiver at the same
  // point.
  int tap_fd_fe;
  int tap_fd_smp;
  int tap_fd_ce;

  initial begin
    tap_fd_fe  = 0;
    tap_fd_smp = 0;
    tap_fd_ce  = 0;
    #1;
    if (arg_int("tap", 0) != 0) begin
      tap_fd_fe  = $fopen($sformatf("%s/tap_fe_ch0.txt", out_dir), "w");
      tap_fd_smp = $fopen($sformatf("%s/tap_smp_ch0.txt", out_dir), "w");
      tap_fd_ce  = $fopen($sformatf("%s/tap_ce_ch0.txt", out_dir), "w");
    end
  end

  // front end and resampler outputs
  always @(posedge clk) begin
    if (tap_fd_fe != 0 && dut.rst_core_n === 1'b1 && dut.g_ch[0].adc_valid === 1'b1 &&
        dut.g_ch[0].adc_ready === 1'b1)
      $fwrite(tap_fd_fe, "%0d %0d %0d\n", cycle, dut.g_ch[0].adc_out_i, dut.g_ch[0].adc_out_q);
    if (tap_fd_smp != 0 && dut.rst_core_n === 1'b1 && dut.g_ch[0].smp_valid === 1'b1 &&
        dut.g_ch[0].smp_ready === 1'b1)
      $fwrite(tap_fd_smp, "%0d %0d %0d\n", dut.g_ch[0].smp_sidx, dut.g_ch[0].smp_i,
              dut.g_ch[0].smp_q);
  end

  // received cell and channel estimate of every carrier
  always @(posedge clk) begin
    if (tap_fd_ce != 0 && dut.rst_core_n === 1'b1 && dut.g_ch[0].ce_valid === 1'b1 &&
        dut.g_ch[0].ce_ready === 1'b1) begin
      if (dut.g_ch[0].ce_first === 1'b1)
        $fwrite(tap_fd_ce, "T %0d %0d %0d %0d %0d %0d\n",
                dut.g_ch[0].ce_tag[JT_FRM_LSB+:FRM_W], dut.g_ch[0].ce_tag[JT_SYM_LSB+:SYM_W],
                dut.g_ch[0].ce_tag[JT_STYPE_LSB+:STYPE_W], dut.g_ch[0].ce_exp_cell,
                dut.g_ch[0].ce_exp_h, $signed(dut.g_ch[0].ce_tag[JT_WOFF_LSB+:WOFF_W]));
      $fwrite(tap_fd_ce, "%0d %0d %0d %0d %0d %0d %0d\n", dut.g_ch[0].ce_k, dut.g_ch[0].ce_cls,
              dut.g_ch[0].ce_cell_re, dut.g_ch[0].ce_cell_im, dut.g_ch[0].ce_h_re,
              dut.g_ch[0].ce_h_im, dut.g_ch[0].ce_ref);
    end
  end

  // ==========================================================================
  // Settings and models
  // ==========================================================================
  function automatic real arg_real(string name, real dflt);
    real v;
    if ($value$plusargs({name, "=%f"}, v)) return v;
    return dflt;
  endfunction

  function automatic int arg_int(string name, int dflt);
    int v;
    if ($value$plusargs({name, "=%d"}, v)) return v;
    return dflt;
  endfunction

  function automatic bol_tb_cfg make_cfg(string prefix, int log2n_default);
    bol_tb_cfg c;
    int        n;
    c = new();
    c.log2n   = arg_int({prefix, "fft"}, log2n_default);
    c.ext     = arg_int({prefix, "ext"}, 0);
    n         = 1 << c.log2n;
    c.guard   = arg_int({prefix, "guard"}, n / 8);
    // PP1 at 32K, so that the P2 and scattered pilots share one spacing
    c.dx      = arg_int({prefix, "dx"}, (c.log2n == 15) ? 3 : 6);
    c.dy      = arg_int({prefix, "dy"}, (c.log2n == 15) ? 4 : 2);
    c.p2dx    = arg_int({prefix, "p2dx"}, (c.log2n == 15 && !c.ext) ? 3 : 6);
    c.np2     = bol_tb_tables::n_p2(c.log2n);
    c.ldata   = arg_int({prefix, "ldata"}, 16);
    c.fc      = arg_int({prefix, "fc"}, 0);
    c.constel = arg_int({prefix, "qam"}, 2);
    c.causal  = arg_int({prefix, "causal"}, 0);
    c.wbank   = arg_int({prefix, "wbank"}, 1);
    c.seed    = arg_int({prefix, "prbs"}, 11'h7FF);
    c.miso    = arg_int({prefix, "miso"}, 0);
    c.ktot    = bol_tb_tables::k_total(c.log2n, c.ext);
    c.asp     = 21845;
    c.acp     = 21845;
    c.ap2     = 18245;
    c.afc     = 17271;

    // DVB-T: 68 symbols a frame, scattered pilots of Dx 3 and Dy 4
    c.dvbt    = arg_int({prefix, "dvbt"}, 0);
    if (c.dvbt) begin
      c.dx    = 3;
      c.dy    = 4;
      c.np2   = 0;
      c.ldata = 68;
      c.fc    = 0;
    end
    return c;
  endfunction

  // Table sets are loaded once per FFT size, carrier mode and pilot spacing,
  // so that channels of different sizes each get their own carrier flags. A
  // MISO configuration takes the MISO Wiener banks of its spacing.
  function automatic bol_tb_tables tables_for(bol_tb_cfg c);
    string key;
    key = $sformatf("%0d_%0d_%0d_%0d_%0d", c.log2n, c.ext, c.dx, c.miso, c.dvbt);
    if (!tables_by_key.exists(key)) begin
      tables_by_key[key] = new();
      tables_by_key[key].load(tables_dir, c.log2n, c.ext, c.dx, c.miso, c.dvbt);
      add_cp_run(tables_by_key[key]);
    end
    return tables_by_key[key];
  endfunction

  // A run of continual pilots from carrier +cp_run, +cp_run_len long, added to
  // every table set, leaves a gap of that many carriers between two data cells
  function automatic void add_cp_run(bol_tb_tables t);
    int first;
    int count;
    first = arg_int("cp_run", -1);
    count = arg_int("cp_run_len", 8);
    if (first < 0) return;
    for (int k = first; k < first + count; k++) t.cflag[k / 8] |= 32'(1) << (4 * (k % 8));
  endfunction

  function automatic void derive_cells(bol_tb_cfg c);
    bol_tb_tables t;
    t = tables_for(c);
    if (c.dvbt) begin
      c.cdata = count_data(t, c, STYPE_TDATA, 0);
      c.cfc   = 0;
      c.cp2   = 0;
      return;
    end
    c.cdata = count_data(t, c, STYPE_DATA, c.np2);
    c.cfc   = c.fc ? count_data(t, c, STYPE_FC, c.np2 + c.ldata - 1) : 0;
    c.cp2   = count_data(t, c, STYPE_P2, 0);
  endfunction

  // own frame configuration of channel c, from plusargs +chC_fft and the like
  function automatic bol_tb_cfg channel_cfg(int c);
    bol_tb_cfg cc;
    string     prefix;
    prefix = $sformatf("ch%0d_", c);
    if (c == 0 || !$test$plusargs({prefix, "fft"})) return cfg0.copy();
    cc = make_cfg(prefix, cfg0.log2n);
    derive_cells(cc);
    return cc;
  endfunction

  initial begin
    if (!$value$plusargs("tables=%s", tables_dir)) tables_dir = "build/top/tables";
    if (!$value$plusargs("out=%s", out_dir)) out_dir = "build/top";
    if (!$value$plusargs("test=%s", test_name)) test_name = "t2";
    seed          = arg_int("seed", 1);
    active_ch     = arg_int("channels", 1);
    frames_needed = arg_int("frames", 2);
    max_cycles    = longint'(arg_real("max_cycles", 40.0e6));
    ready_pct     = arg_int("ready_pct", 100);
    stall_every   = arg_int("stall_every", 0);
    stall_len     = arg_int("stall_len", 0);
    snr_db        = arg_real("snr", 200.0);
    level_db      = arg_real("level", 0.0);
    cfo_carriers  = arg_real("cfo", 0.0);
    sro_ppm       = arg_real("sro_ppm", 0.0);
    cw_hz         = arg_real("cw_hz", 0.0);
    cw_db         = arg_real("cw_db", -300.0);
    pn_hz         = arg_real("pn_hz", 0.0);
    doppler_hz    = arg_real("doppler_hz", 0.0);
    echo_delay    = arg_int("echo_delay", 0);
    echo_db       = arg_real("echo_db", -300.0);
    dc_offset     = arg_real("dc", 0.01);
    iq_gain_db    = arg_real("iq_gain_db", 0.1);
    iq_phase_deg  = arg_real("iq_phase_deg", 0.5);
    change_frame  = arg_int("change_frame", -1);
    reset_mode    = arg_int("reset_mode", 0);
    trace_events  = arg_int("trace", 1);
    trace_trk     = arg_int("trace_trk", 0);
    trace_gi      = arg_int("trace_gi", 0);
    trace_woff    = arg_int("trace_woff", 0);
    fw_wait_l1_ready = arg_int("fw_l1_ready", 0);
    l1_votes      = arg_int("l1_votes", 1);
    stop_after_l1 = arg_int("stop_after_l1", 0);
    tail_cycles   = longint'(arg_real("tail_cycles", 1.5e6));
    reset_latest  = longint'(arg_real("reset_latest", 6.0e6));
    trk_fll_kp    = arg_int("fll_kp", 8);
    trk_fll_ki    = arg_int("fll_ki", 14);
    trk_sco_kp    = arg_int("sco_kp", 12);
    trk_sco_ki    = arg_int("sco_ki", 18);

    ELEM_RATE = arg_real("elem_rate", ELEM_RATE);
    cfg0 = make_cfg("", 10);
    cfg1 = (change_frame >= 0) ? make_cfg("b_", cfg0.log2n) : null;
    tables = tables_for(cfg0);
    derive_cells(cfg0);
    if (cfg1 != null) derive_cells(cfg1);
    ready_rng = new(longint'(seed) * 7919 + 3);

    for (int c = 0; c < NCH; c++) begin
      bol_tb_cfg cc;
      longint    ch_seed;
      string     prefix;
      prefix = $sformatf("ch%0d_", c);
      cc = channel_cfg(c);
      ch_seed = longint'(arg_int({prefix, "seed"}, seed)) * 1000 + c;
      tx[c] = new(tables_for(cc), cc, ch_seed);
      if (cfg1 != null) begin
        tx[c].cfg_after = cfg1.copy();
        tx[c].change_frame = change_frame;
      end
      if (cfg1 != null && arg_int("back_frame", -1) > change_frame) begin
        tx[c].cfg_back = cc.copy();
        tx[c].back_frame = arg_int("back_frame", -1);
      end
      chan[c] = new(tx[c], ch_seed + 100);
      chan[c].snr_db = arg_real({prefix, "snr"}, snr_db);
      chan[c].cfo_hz = arg_real({prefix, "cfo"}, cfo_carriers) * ELEM_RATE / cc.fft_size();
      chan[c].cw_hz = cw_hz;
      chan[c].cw_db = cw_db;
      chan[c].cw_on = (cw_db > -200.0);
      chan[c].pn_linewidth_hz = pn_hz;
      chan[c].doppler_hz = doppler_hz;
      chan[c].doppler_waves = (doppler_hz > 0.0) ? 8 : 0;
      chan[c].add_echo(0, 0.0, 0.0);
      if (echo_db > -200.0) chan[c].add_echo(echo_delay, echo_db, arg_real("echo_phase", 62.0));
      // second transmitter on its own path
      if (arg_real("tx2_db", -300.0) > -200.0)
        chan[c].add_echo2(arg_int("tx2_delay", 0), arg_real("tx2_db", 0.0),
                          arg_real("tx2_phase", 0.0));
      if (arg_real("loss_at_ms", -1.0) >= 0.0) begin
        chan[c].loss_start = longint'(arg_real("loss_at_ms", 0.0) * 1.0e-3 * ELEM_RATE);
        chan[c].loss_len = longint'(arg_real("loss_ms", 1.0) * 1.0e-3 * ELEM_RATE);
        chan[c].cfo_after_loss = arg_real("loss_cfo", 0.0) * ELEM_RATE / cfg0.fft_size();
        chan[c].shift_after_loss = arg_int("loss_shift", 0);
      end
      if (arg_real("cfo_step_at_ms", -1.0) >= 0.0) begin
        chan[c].cfo_step_at = longint'(arg_real("cfo_step_at_ms", 0.0) * 1.0e-3 * ELEM_RATE);
        chan[c].cfo_step_hz = arg_real("cfo_step", 0.0) * ELEM_RATE / cfg0.fft_size();
      end
      rsmp[c] = new(chan[c], sro_ppm);
      if (arg_real("sro_change_at_ms", -1.0) >= 0.0)
        rsmp[c].change_ppm(longint'(arg_real("sro_change_at_ms", 0.0) * 1.0e-3 * ELEM_RATE),
                           longint'(arg_real("sro_change_ms", 0.0) * 1.0e-3 * ELEM_RATE),
                           arg_real("sro_to_ppm", sro_ppm));
      if (c == 0 && $test$plusargs("dump_elem"))
        rsmp[c].fd_elem = $fopen($sformatf("%s/elem_ch0.txt", out_dir), "w");
      sb_cell[c] = new("cell", c, tx[c]);
      sb_l1[c] = new("l1", c, tx[c]);
      sb_cell[c].partner = sb_l1[c];
      gain_db[c] = 20.0;
      fd_adc[c] = (c < active_ch) ? $fopen($sformatf("%s/adc_ch%0d.txt", out_dir, c), "w") : 0;
      tx[c].fd_cells = (c < active_ch) ? $fopen($sformatf("%s/tx_ch%0d.txt", out_dir, c), "w") : 0;
      sb_cell[c].fd_dump = (c < active_ch) ? $fopen($sformatf("%s/cells_ch%0d.txt", out_dir, c), "w") : 0;
      sb_l1[c].fd_dump = (c < active_ch) ? $fopen($sformatf("%s/l1_ch%0d.txt", out_dir, c), "w") : 0;
      sb_l1[c].dump_wait = arg_int("dump_acq", 0) != 0;
    end
    $display("TB config %s", cfg0.describe());
    for (int c = 1; c < active_ch; c++)
      if ($test$plusargs($sformatf("ch%0d_", c)))
        $display("TB ch%0d config %s, snr %0.1f dB, cfo %0.2f carriers", c, tx[c].cfg.describe(),
                 chan[c].snr_db, chan[c].cfo_hz * tx[c].cfg.fft_size() / ELEM_RATE);
    $display("TB elementary rate %0.4f MS/s, %0d active channels", ELEM_RATE / 1.0e6, active_ch);
    $display("TB channel snr %0.1f dB, echo %0d samples at %0.1f dB, cfo %0.2f carriers, sro %0.1f ppm",
             snr_db, echo_delay, echo_db, cfo_carriers, sro_ppm);
    if (arg_real("sro_change_at_ms", -1.0) >= 0.0)
      $display("TB sampling offset moves to %0.1f ppm from %0.3f ms over %0.3f ms",
               arg_real("sro_to_ppm", sro_ppm), arg_real("sro_change_at_ms", 0.0),
               arg_real("sro_change_ms", 0.0));
    if (tx[0].two_tx)
      $display("TB second transmitter at %0d samples, %0.1f dB, %0.1f degrees",
               arg_int("tx2_delay", 0), arg_real("tx2_db", 0.0), arg_real("tx2_phase", 0.0));
    if (cfg1 != null)
      $display("TB from frame %0d %s%s", change_frame, cfg1.describe(),
               (tx[0].cfg_back != null) ? $sformatf(", back from frame %0d", tx[0].back_frame) : "");
    models_ready = 1;
  end

  // ==========================================================================
  // Firmware stand-in
  // ==========================================================================
  bit [31:0] l1_words [NCH][5];
  bit        l1_decoded[NCH];
  bit        locked   [NCH];
  int        fw_epoch;
  longint    reset_cycle;
  int        resets_done;
  int        p1_found [NCH];
  int        losses   [NCH];
  longint    l1_cycle [NCH];
  int        l1_rejected[NCH];
  int        l1_frames[NCH];
  int        l1_wrong_frames[NCH];
  int        l1_wrong_bits[NCH];
  int        p1_int   [NCH];
  int        p1_frac  [NCH];
  longint    lock_cycle[NCH];
  longint    first_p1_cycle[NCH];
  bol_tb_cfg fw_cfg   [NCH];
  bit        fw_dvbt  [NCH];

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // Acquisition states of channel 0 are sampled at each change of state, so
  // that a transition bin spans the two states whatever their length.
  wire [3:0] acq_state = dut.g_ch[0].u_ctl.state_q;
  reg  [3:0] acq_state_q = 4'd0;

  covergroup cg_acq;
    coverpoint acq_state {
      bins state[]     = {[0:10]};
      bins t2_entry    = (2 => 3);
      bins dvbt_entry  = (2 => 6);
      bins lock        = (9 => 10);
      bins loss        = (10 => 1);
      bins acq_restart = (3, 4, 5, 6, 7, 8, 9 => 1);
    }
  endgroup
  cg_acq acq_cover = new();

  always @(posedge clk) begin
    acq_state_q <= acq_state;
    if (rst_n && (acq_state != acq_state_q)) acq_cover.sample();
  end

  `include "bol_tb_cap.svh"
  `include "bol_tb_topvera.svh"
  `include "bol_tb_topgen.svh"
  `include "bol_tb_fw.svh"
  `include "bol_tb_fw_dvbt.svh"

  // ==========================================================================
  // Channels of their own size
  // ==========================================================================
  // The broadcast tables are those of channel 0. A channel of another size or
  // pilot spacing then gets its own carrier flags and Wiener banks.
  task automatic tb_channel_tables();
    bol_tb_tables t;
    for (int c = 1; c < active_ch; c++) begin
      t = tables_for(tx[c].cfg);
      if (t == tables) continue;
      for (int w = 0; w < t.cflag_words; w++) wr_table(c, TBL_CFLAG, w, t.cflag[w]);
      for (int w = 0; w < 2048; w++) wr_table(c, TBL_WIENER, w, t.wiener[w]);
    end
  endtask

  // ==========================================================================
  // Scheduler events
  // ==========================================================================
  // Ring overruns and late FFT jobs, read from the event counters and the FFT
  // status word at the end of the run, and counted on the event nets.
  task automatic tb_sched_events();
    logic [31:0] v;
    int          overrun;
    int          deadline;
    rd(SEL_GLOBAL, G_FFT_STAT, v);
    $display("FIGURE %s FFT status: %0d late jobs, %0d dropped jobs", test_name, v[15:0],
             v[31:16]);
    for (int c = 0; c < active_ch; c++) begin
      rd(c, C_ST_EVCNT + 4 * (EV_OVERRUN / 2), v);
      overrun = (EV_OVERRUN % 2) ? v[31:16] : v[15:0];
      rd(c, C_ST_EVCNT + 4 * (EV_DEADLINE / 2), v);
      deadline = (EV_DEADLINE % 2) ? v[31:16] : v[15:0];
      $display("FIGURE %s ch%0d scheduler events: %0d overrun, %0d deadline (counters), %0d and %0d on the event nets",
               test_name, c, overrun, deadline, ev_count[c][EV_OVERRUN],
               ev_count[c][EV_DEADLINE]);
    end
  endtask

  // ==========================================================================
  // Sequence and watchdog
  // ==========================================================================
  // Both resets start high for one picosecond, so that their falling edge
  // reaches every asynchronous reset even from a random initial state.
  initial begin
    rst_n     = 1'b1;
    adc_rst_n = '1;
    #1;
    rst_n     = 1'b0;
    adc_rst_n = '0;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = '0;
    pwdata    = '0;
    pstrb     = '0;
    pprot     = '0;
    cell_tready = 1'b0;
    l1_tready   = 1'b0;
    #100ns;
    adc_rst_n = '1;
    #50ns;
    rst_n = 1'b1;
  end

  initial begin
    int tx_frames;
    wait (models_ready);
    wait (rst_n === 1'b1);
    repeat (8) @(posedge clk);
    tx_frames = arg_int("tx_only", 0);
    if (tx_frames > 0) begin
      // models alone: run the transmitter, channel and ADC for some frames
      while (tx[0].frame <= tx_frames) @(posedge clk);
      for (int c = 0; c < active_ch; c++) begin
        $fclose(fd_adc[c]);
        $fclose(tx[c].fd_cells);
      end
      $display("FIGURE %s ADC samples %0d for %0d frames", test_name, adc_count[0], tx_frames);
      $display("TB CHECKS PASSED");
      $finish;
    end
    fw_main();
  end

  // watchdog on core cycles
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $error("watchdog: %0d core cycles without completing the test", cycle);
      for (int c = 0; c < active_ch; c++)
        $display("FIGURE %s ch%0d scheduler events on the event nets at the watchdog: %0d overrun, %0d deadline",
                 test_name, c, ev_count[c][EV_OVERRUN], ev_count[c][EV_DEADLINE]);
      report();
      $fatal(1, "watchdog");
    end
  end

endmodule
