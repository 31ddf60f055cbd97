// ============================================================================
// bol_tb_topverb.svh : port holds, level steps and early DVB-T commits
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  int     vt_hold_port;
  int     vt_hold_frame;
  int     vt_hold_sym;
  int     vt_hold_cidx;
  real    vt_hold_syms;
  int     vt_after_pct;
  bit     vt_hold_cell;
  bit     vt_hold_l1;
  bit     vt_hold_done;
  longint vt_cycle;
  longint vt_hold_start;
  longint vt_hold_end;

  real    vt_level_db;
  int     vt_level_frame;
  int     vt_level_frames;
  int     vt_level_steps;
  int     vt_level_done;

  real    vt_tuner_db;
  bit     vt_tuner_fixed;

  bit     vt_dvbt_early;
  int     vt_realign_lo;
  int     vt_realign_hi;
  int     vt_realign_delay;

  longint vt_cell_first_cycle;
  int     vt_cell_first_frm;
  int     vt_cell_first_sym;
  int     vt_cell_first_type;
  int     vt_cell_first_disc;
  longint vt_lock_seen;
  int     vt_sym_outside;
  string  vt_sym_outside_first;

  initial begin
    vt_hold_port    = 0;
    vt_hold_cell    = 1'b0;
    vt_hold_l1      = 1'b0;
    vt_hold_done    = 1'b0;
    vt_cycle        = 0;
    vt_level_done   = 0;
    vt_tuner_fixed  = 1'b0;
    vt_dvbt_early   = 1'b0;
    vt_realign_lo   = 30;
    vt_realign_hi   = 40;
    vt_realign_delay = 0;
    vt_cell_first_cycle = -1;
    vt_lock_seen    = -1;
    vt_sym_outside  = 0;
    wait (models_ready);
    vt_hold_port    = arg_int("vt_hold_port", 0);
    vt_hold_frame   = arg_int("vt_hold_frame", 0);
    vt_hold_sym     = arg_int("vt_hold_sym", 0);
    vt_hold_cidx    = arg_int("vt_hold_cidx", -1);
    vt_hold_syms    = arg_real("vt_hold_syms", 0.0);
    vt_after_pct    = arg_int("vt_after_pct", -1);
    vt_level_db     = arg_real("vt_level_db", 0.0);
    vt_level_frame  = arg_int("vt_level_frame", -1);
    vt_level_frames = arg_int("vt_level_frames", 2);
    vt_level_steps  = arg_int("vt_level_steps", 3);
    vt_tuner_db     = arg_real("vt_tuner_db", -300.0);
    vt_dvbt_early   = arg_int("vt_dvbt_early", 0) != 0;
    vt_realign_lo   = arg_int("vt_realign_lo", 30);
    vt_realign_hi   = arg_int("vt_realign_hi", 40);
    vt_realign_delay = arg_int("vt_realign_delay", 0);

    // The tuner ignores the gain word and stays at the set gain
    if (vt_tuner_db > -200.0) begin
      vt_tuner_fixed = 1'b1;
      for (int c = 0; c < NCH; c++) gain_db[c] = vt_tuner_db;
      $display("TB tuner gain fixed at %0.1f dB", vt_tuner_db);
    end
  end

  always @(posedge clk) vt_cycle <= vt_cycle + 1;

  // ==========================================================================
  // Port hold from a chosen cell
  // ==========================================================================
  // One port of channel 0 is held low from the given cell of the given sent
  // frame and symbol for a number of symbol times of N + N_G samples. The
  // sent frame is the frame tag plus the offset that the scoreboard of that
  // port has matched. Both ports are then ready the given percentage of
  // cycles.
  always @(posedge clk) begin
    bit [47:0] user;
    bit        valid;
    bit        ready;
    bol_tb_sb  sb;
    int        frm;
    int        sym;
    int        cidx;
    int        at;
    longint    len;
    if (models_ready && vt_hold_port != 0 && !vt_hold_done) begin
      if (vt_hold_port == 1) begin
        valid = cell_tvalid;
        ready = cell_tready;
        user  = 48'(cell_tuser);
        sb    = sb_cell[0];
      end else begin
        valid = l1_tvalid;
        ready = l1_tready;
        user  = 48'(l1_tuser);
        sb    = sb_l1[0];
      end
      if (!vt_hold_cell && !vt_hold_l1 && valid && ready && sb.have_offset) begin
        frm  = int'(user[OU_FRM_LSB+:FRM_W]) + sb.frame_offset;
        sym  = user[OU_SYM_LSB+:SYM_W];
        cidx = user[OU_CIDX_LSB+:CIDX_W];
        at   = vt_hold_cidx;
        if (at < 0) at = tx[0].cfg.cdata / 2;
        if (frm == vt_hold_frame && sym == vt_hold_sym && cidx == at) begin
          len = longint'(vt_hold_syms * real'(tx[0].cfg.fft_size() + tx[0].cfg.guard) *
                         400.0e6 / ELEM_RATE);
          vt_hold_start = vt_cycle;
          vt_hold_end   = vt_cycle + len;
          if (vt_hold_port == 1) vt_hold_cell <= 1'b1;
          else vt_hold_l1 <= 1'b1;
          $display("TB %s port held at cycle %0d from cell %0d of sent frame %0d symbol %0d for %0.1f symbol times (%0d cycles)",
                   (vt_hold_port == 1) ? "cell" : "L1", vt_cycle, cidx, frm, sym, vt_hold_syms,
                   len);
        end
      end
      if ((vt_hold_cell || vt_hold_l1) && vt_cycle >= vt_hold_end) begin
        vt_hold_cell <= 1'b0;
        vt_hold_l1   <= 1'b0;
        vt_hold_done <= 1'b1;
        if (vt_after_pct >= 0) ready_pct = vt_after_pct;
        $display("TB %s port released at cycle %0d, ports then ready %0d %% of cycles",
                 (vt_hold_port == 1) ? "cell" : "L1", vt_cycle, ready_pct);
      end
    end
  end

  // ==========================================================================
  // Signal level steps at P1 starts
  // ==========================================================================
  // The level steps by vt_level_db at the P1 start of the given frame and
  // then back and forth every vt_level_frames frames, vt_level_steps steps
  // in all. The step is taken when the channel model reaches the first
  // sample of that P1.
  always @(posedge adc_clk[0]) begin
    int frame;
    if (models_ready && vt_level_frame >= 0 && vt_level_done < vt_level_steps) begin
      frame = vt_level_frame + vt_level_done * vt_level_frames;
      if (tx[0].p1_starts.size() > frame && chan[0].n >= tx[0].p1_starts[frame]) begin
        level_db = (vt_level_done % 2 == 0) ? vt_level_db : 0.0;
        vt_level_done++;
        $display("TB signal level %0.1f dB from the P1 of frame %0d (channel sample %0d)",
                 level_db, frame, chan[0].n);
      end
    end
  end

  // ==========================================================================
  // DVB-T configuration committed ahead of alignment
  // ==========================================================================
  // With vt_dvbt_early the stand-in commits the full configuration of the
  // sent signal, CFG_LDATA included, before RUN and again in the acquisition
  // table window, which the control unit leaves free.
  function automatic bol_tb_cfg vt_dvbt_cfg(int c, bol_tb_cfg plain);
    bol_tb_cfg full;
    if (!vt_dvbt_early) return plain;
    full = fw_dvbt_cfg(tx[c].cfg.log2n, tx[c].cfg.guard, tx[c].cfg.ldata, tx[c].cfg.constel);
    $display("fw ch%0d: full configuration, CFG_LDATA %0d, committed in acquisition", c,
             full.ldata);
    return full;
  endfunction

  // Tags of the first cell-port symbol, and cell-port symbols whose symbol
  // field lies outside the DVB-T frame
  always @(posedge clk) begin
    int sym;
    if (models_ready && dut.rst_core_n === 1'b1 && vt_lock_seen < 0 &&
        dut.ch_ev[EV_LOCK] === 1'b1)
      vt_lock_seen <= vt_cycle;
    if (models_ready && cell_tvalid && cell_tready && cell_tid == 0 &&
        cell_tuser[OU_CIDX_LSB+:CIDX_W] == 0) begin
      sym = cell_tuser[OU_SYM_LSB+:SYM_W];
      if (vt_cell_first_cycle < 0) begin
        vt_cell_first_cycle = vt_cycle;
        vt_cell_first_frm   = cell_tuser[OU_FRM_LSB+:FRM_W];
        vt_cell_first_sym   = sym;
        vt_cell_first_type  = cell_tuser[OU_STYPE_LSB+:STYPE_W];
        vt_cell_first_disc  = cell_tuser[OU_DISC_LSB];
      end
      if (tx[0].cfg.dvbt && sym >= tx[0].cfg.ldata) begin
        if (vt_sym_outside == 0)
          vt_sym_outside_first = $sformatf("f%0d s%0d at cycle %0d",
                                           cell_tuser[OU_FRM_LSB+:FRM_W], sym, vt_cycle);
        vt_sym_outside++;
      end
    end
  end

  function automatic void vt_report();
    if (vt_cell_first_cycle >= 0)
      $display("FIGURE %s ch0 first cell-port symbol f%0d s%0d type %0d discont %0d at cycle %0d, first EV_LOCK at cycle %0d",
               test_name, vt_cell_first_frm, vt_cell_first_sym, vt_cell_first_type,
               vt_cell_first_disc, vt_cell_first_cycle, vt_lock_seen);
    if (tx[0].cfg.dvbt)
      $display("FIGURE %s ch0 cell-port symbols with a symbol field past the frame %0d%s",
               test_name, vt_sym_outside,
               (vt_sym_outside != 0) ? {", first ", vt_sym_outside_first} : "");
  endfunction
