// ============================================================================
// tb_fv_fft_sched.sv : random stimulus for the scheduler assertions
// ============================================================================
module tb_fv_fft_sched;

  parameter NCH = 2;
  parameter CYCLES = 30000;

  `include "bol_defs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [    NCH-1:0] p1_job_valid = '0;
  logic [    NCH-1:0] dat_job_valid = '0;
  logic [    NCH-1:0] cir_job_valid = '0;
  logic [NCH*JT_W-1:0] p1_job_tag = '0;
  logic [NCH*JT_W-1:0] dat_job_tag = '0;
  logic [NCH*JT_W-1:0] cir_job_tag = '0;
  wire  [    NCH-1:0] p1_job_ready;
  wire  [    NCH-1:0] dat_job_ready;
  wire  [    NCH-1:0] cir_job_ready;
  logic [    NCH-1:0] p1_room = '1;
  logic [    NCH-1:0] dat_room = '1;
  logic [    NCH-1:0] cir_room = '1;
  logic [    NCH-1:0] ch_flush = '0;
  wire  [        1:0] slot_act;
  logic               fin_valid = 1'b0;
  logic               fin_slot = 1'b0;
  wire                launch_valid;
  wire                launch_slot;
  wire  [   JT_W-1:0] launch_tag;
  wire  [        1:0] abort;
  wire                small_wait;
  wire                fft_ev_deadline;
  wire  [   CH_W-1:0] fft_ev_ch;
  wire  [ STAT_W-1:0] fft_stat;

  bol_fft_sched #(
      .NCH(NCH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .p1_job_valid   (p1_job_valid),
      .p1_job_ready   (p1_job_ready),
      .p1_job_tag     (p1_job_tag),
      .dat_job_valid  (dat_job_valid),
      .dat_job_ready  (dat_job_ready),
      .dat_job_tag    (dat_job_tag),
      .cir_job_valid  (cir_job_valid),
      .cir_job_ready  (cir_job_ready),
      .cir_job_tag    (cir_job_tag),
      .p1_room        (p1_room),
      .dat_room       (dat_room),
      .dat_empty      (dat_room),
      .dat_break      (),
      .cir_room       (cir_room),
      .ch_flush       (ch_flush),
      .slot_act       (slot_act),
      .fin_valid      (fin_valid),
      .fin_slot       (fin_slot),
      .fin_drop       (1'b0),
      .eng_busy       (|slot_act),
      .launch_valid   (launch_valid),
      .launch_slot    (launch_slot),
      .launch_tag     (launch_tag),
      .abort          (abort),
      .small_wait     (small_wait),
      .fft_ev_deadline(fft_ev_deadline),
      .fft_ev_ch      (fft_ev_ch),
      .fft_stat       (fft_stat)
  );

  // ==========================================================================
  // Requesters hold a job until it is accepted
  // ==========================================================================
  // With +toggle_room the room bits change every few cycles, otherwise a room
  // bit falls only while its entry is empty.
  bit toggle_room;
  int launches = 0;
  logic [1:0] run_q = '0;
  int left_q[2];

  function automatic logic [JT_W-1:0] random_tag(input int kind);
    logic [JT_W-1:0] tag;
    for (int w = 0; w < JT_W; w += 32) tag[w+:32] = $urandom;
    tag[JT_LOG2_LSB+:4] = (kind == 0) ? 4'd10 : 4'($urandom_range(10, 15));
    tag[JT_BUDGET_LSB+:BUDGET_W] = BUDGET_W'($urandom_range(400));
    return tag;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_job_valid  <= '0;
      dat_job_valid <= '0;
      cir_job_valid <= '0;
    end else begin
      for (int c = 0; c < NCH; c++) begin
        if (!p1_job_valid[c] || p1_job_ready[c]) begin
          p1_job_valid[c] <= ($urandom_range(99) < 10);
          p1_job_tag[c*JT_W+:JT_W] <= random_tag(0);
        end
        if (!dat_job_valid[c] || dat_job_ready[c]) begin
          dat_job_valid[c] <= ($urandom_range(99) < 20);
          dat_job_tag[c*JT_W+:JT_W] <= random_tag(1);
        end
        if (!cir_job_valid[c] || cir_job_ready[c]) begin
          cir_job_valid[c] <= ($urandom_range(99) < 10);
          cir_job_tag[c*JT_W+:JT_W] <= random_tag(2);
        end
        if (toggle_room || !dut.q_valid[c]) p1_room[c] <= ($urandom_range(99) < 80);
        if (toggle_room || !dut.q_valid[NCH+c]) dat_room[c] <= ($urandom_range(99) < 80);
        if (toggle_room || !dut.q_valid[2*NCH+c]) cir_room[c] <= ($urandom_range(99) < 80);
        ch_flush[c] <= ($urandom_range(999) < 2);
      end
    end
  end

  // ==========================================================================
  // Engine: runs each launched job for a random time
  // ==========================================================================
  always @(posedge clk) begin
    fin_valid <= 1'b0;
    if (!rst_n) begin
      run_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (abort[k]) run_q[k] <= 1'b0;
        else if (run_q[k]) begin
          left_q[k] <= left_q[k] - 1;
          if (left_q[k] == 0 && !fin_valid) begin
            fin_valid <= 1'b1;
            fin_slot  <= k[0];
            run_q[k]  <= 1'b0;
          end
        end
      end
      if (launch_valid) begin
        run_q[launch_slot]  <= 1'b1;
        left_q[launch_slot] <= $urandom_range(3, 60);
        launches++;
      end
    end
  end

  assign slot_act = run_q;

  initial begin
    toggle_room = $test$plusargs("toggle_room");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("launches %0d", launches);
    if (launches > CYCLES / 100) $display("TEST PASSED");
    else $error("too few launches");
    $finish;
  end

endmodule
