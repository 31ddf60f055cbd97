// ============================================================================
// ctl_chk.sv : bound assertions for the acquisition state machine
// ============================================================================
module ctl_chk (
    input wire        clk,
    input wire        rst_n,
    input wire [ 3:0] state_q,
    input wire        run,
    input wire        csr_drained,
    input wire        adc_sig_present,
    input wire        ctl_restart,
    input wire [ 1:0] ctl_gen,
    input wire        ctl_acq,
    input wire        dvbt,
    input wire        gi_frame_start,
    input wire        ctl_out_en,
    input wire        ctl_win_en,
    input wire        ctl_trk_en,
    input wire        ctl_gi_en,
    input wire [47:0] ctl_frq_off,
    input wire        ctl_frq_load,
    input wire [15:0] ctl_ev,
    input wire        fef_on,
    input wire        gi_fef_ok,
    input wire [ 3:0] cp_fail_q,
    input wire [23:0] wait_q,
    input wire        trk_cp_valid,
    input wire        trk_cp_ok,
    input wire        gi_sp_ok,
    input wire        smp_take,
    input wire        loaded_q
);

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_RESTART = 4'd1;
  localparam [3:0] S_AGC = 4'd2;
  // Four released 32K slots of 27,841 carriers at one carrier every four
  // cycles take 445,456 cycles, so the bound is the next power of two.
  localparam DRAIN_MAX = 524288;
  localparam WAIT_W = 20;
  localparam [3:0] S_WAIT_CFG = 4'd5;
  localparam EV_LOSS_BIT = 4;
  localparam EV_TIMEOUT_BIT = 5;
  localparam EV_SIG_LOSS_BIT = 15;
  localparam [3:0] S_WINDOWS = 4'd7;
  localparam [3:0] S_TRACK = 4'd8;
  localparam [3:0] S_WAIT_L1 = 4'd9;
  localparam [3:0] S_LOCK = 4'd10;

  // generation bookkeeping, section below
  reg   [3:0] live;
  reg         used;
  reg  [WAIT_W-1:0] wait_cycles;
  reg   [1:0] gen_q;
  reg   [3:0] state_prev;
  reg  [23:0] cfg_samples;
  wire        leave = (state_q == S_AGC) && (state_prev == S_RESTART);
  wire        step = ctl_restart && (ctl_gen != gen_q);

  // legal encoding
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state_q <= S_LOCK);

  // restart is a pulse and steps the generation, unless the generation
  // never left RESTART
  a_restart_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_restart |=> !ctl_restart);
  a_gen_step :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_restart |-> (ctl_gen == $past(
      ctl_gen
  ) + 2'd1) || ((ctl_gen == $past(
      ctl_gen
  )) && !used));

  // ==========================================================================
  // No generation reused while it may be in the channel
  // ==========================================================================
  // A generation is used once RESTART is left. At a step the used
  // generation becomes live, and leaving RESTART, which needs the drain,
  // retires every live one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live        <= 4'd0;
      used        <= 1'b1;
      wait_cycles <= {WAIT_W{1'b0}};
      gen_q       <= 2'd0;
      state_prev  <= S_IDLE;
      cfg_samples <= 24'd0;
    end else begin
      gen_q      <= ctl_gen;
      state_prev <= state_q;
      if (step) begin
        live[gen_q] <= used;
        used        <= 1'b0;
      end else if (ctl_restart) begin
        used <= 1'b0;
      end else if (leave) begin
        live <= 4'd0;
        used <= 1'b1;
      end
      if ((state_q == S_RESTART) && adc_sig_present && !csr_drained)
        wait_cycles <= wait_cycles + 1'b1;
      else wait_cycles <= {WAIT_W{1'b0}};
      if (state_q != S_WAIT_CFG) cfg_samples <= 24'd0;
      else if (smp_take && !cfg_samples[23]) cfg_samples <= cfg_samples + 1'b1;
    end
  end

  a_gen_not_live :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> !live[ctl_gen]);
  a_leave_drained :
  assert property (@(posedge clk) disable iff (!rst_n) leave |-> $past(csr_drained));
  a_drain_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles < DRAIN_MAX - 1);
  a_gen_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !ctl_restart && $past(
      rst_n
  ) |-> ctl_gen == $past(
      ctl_gen
  ));

  // only run leaves idle
  a_idle_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == S_IDLE) && !run |=> state_q == S_IDLE);

  // the offset is nominal after every restart
  a_offset_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_restart |-> ctl_frq_off == 48'd0);

  // the load pulse marks every other change of the offset
  a_offset_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_frq_load |=> !ctl_frq_load);
  a_offset_load_marked :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (ctl_frq_off != $past(
      ctl_frq_off
  )) |-> ctl_frq_load || (ctl_frq_off == 48'd0));

  // acquisition flag low in IDLE, in T2 WAIT_L1 and with the output on
  a_acq_out :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_out_en |-> !ctl_acq);
  a_acq_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && ($past(
      state_q
  ) == S_IDLE) |-> !ctl_acq);
  a_acq_wait_l1 :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && ($past(
      state_q
  ) == S_WAIT_L1) && !$past(
      dvbt
  ) |-> !ctl_acq);

  // lock follows a frame start by three cycles
  a_lock_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == S_WAIT_L1) ##1 (state_q == S_LOCK) |-> $past(
      gi_frame_start, 3
  ));
  a_out_needs_loops :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_out_en |-> ctl_win_en && ctl_trk_en);
  a_gi_not_windows :
  assert property (@(posedge clk) disable iff (!rst_n) !(ctl_gi_en && ctl_win_en));

  // with FEF parts, T2 lock only with the phase confirmed by a gate
  a_lock_fef_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == S_WAIT_L1) ##1 (state_q == S_LOCK) |-> $past(
      dvbt || !fef_on || gi_fef_ok
  ));

  // the window step ends at the eighth failed CP sweep
  a_cp_fail_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cp_fail_q < 4'd8);
  a_cp_fail_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == S_WINDOWS) && (cp_fail_q == 4'd7) && trk_cp_valid && !trk_cp_ok
                   && run |=> state_q == S_RESTART);

  // and after 2^23 samples without a CP result, unless a good one comes in
  // the last cycle
  wire cp_enter = trk_cp_valid && trk_cp_ok && (!dvbt || gi_sp_ok);

  a_cp_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q <= 24'h80_0000);
  a_cp_wait_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == S_WINDOWS) && wait_q[23] && run && !cp_enter
                   |=> state_q == S_RESTART);

  // In DVB-T a good result with the phase known in the last cycle enters
  // TRACK. Only a timeout, a loss of signal or a host restart can still
  // restart the channel in that cycle.
  a_cp_wait_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dvbt && (state_q == S_WINDOWS) && wait_q[23] && run && cp_enter
                   |=> (state_q == S_TRACK) || ctl_ev[EV_TIMEOUT_BIT] || ctl_ev[EV_SIG_LOSS_BIT]
                   || (ctl_restart && !ctl_ev[EV_LOSS_BIT]));

  // in DVB-T the count runs from the entry, whatever the CP results
  a_cp_wait_dvbt :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dvbt && (state_q == S_WINDOWS) && $past(
      dvbt && (state_q == S_WINDOWS)
  ) |-> wait_q >= $past(
      wait_q
  ));

  // WAIT_CFG is left in the cycle after its 2^23-th sample, counted here
  // apart from the design
  a_cfg_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == S_WAIT_CFG) && cfg_samples[23] |=> state_q != S_WAIT_CFG);
  a_cfg_wait_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q == S_WAIT_CFG) && cfg_samples[23] && run && !loaded_q
                   |=> (state_q == S_RESTART) && ctl_ev[EV_LOSS_BIT]);

  // a restart pulse leaves the RESTART state entered
  a_restart_state :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_restart |-> state_q == S_RESTART);

endmodule

bind bol_ctl ctl_chk u_ctl_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .state_q       (state_q),
    .run           (run),
    .csr_drained   (csr_drained),
    .adc_sig_present(adc_sig_present),
    .ctl_restart   (ctl_restart),
    .ctl_gen       (ctl_gen),
    .ctl_acq       (ctl_acq),
    .dvbt          (dvbt),
    .gi_frame_start(gi_frame_start),
    .ctl_out_en    (ctl_out_en),
    .ctl_win_en    (ctl_win_en),
    .ctl_trk_en    (ctl_trk_en),
    .ctl_gi_en     (ctl_gi_en),
    .ctl_frq_off   (ctl_frq_off),
    .ctl_frq_load  (ctl_frq_load),
    .ctl_ev        (ctl_ev),
    .fef_on        (fef_on),
    .gi_fef_ok     (gi_fef_ok),
    .cp_fail_q     (cp_fail_q),
    .wait_q        (wait_q),
    .trk_cp_valid  (trk_cp_valid),
    .trk_cp_ok     (trk_cp_ok),
    .gi_sp_ok      (gi_sp_ok),
    .smp_take      (smp_take),
    .loaded_q      (loaded_q)
);
