// ============================================================================
// fft_chk.sv : bound assertions for bol_fft
// ============================================================================
// Plusarg +fft_all_ready states that every destination is always ready, so
// a completion after its deadline is an error.
module fft_chk #(
    parameter NCH          = 2,
    parameter MAX_FFT_LOG2 = 15
) (
    input logic              clk,
    input logic              rst_n,
    input logic              rd_valid,
    input logic [       3:0] rd_en,
    input logic [       7:0] rd_bank,
    input logic              rd_set,
    input logic              rd_mem,
    input logic              wr_valid,
    input logic [       3:0] wr_en,
    input logic [       7:0] wr_bank,
    input logic              wr_set,
    input logic              wr_mem,
    input logic              launch_valid,
    input logic [       1:0] launch_ch,
    input logic [       1:0] launch_kind,
    input logic [       3:0] launch_log2,
    input logic [   NCH-1:0] p1_room,
    input logic [   NCH-1:0] dat_room,
    input logic [   NCH-1:0] dat_empty,
    input logic              launch_disc,
    input logic [   NCH-1:0] cir_room,
    input logic              fft_ev_deadline,
    input logic              fo_valid,
    input logic              fo_first,
    input logic              fo_last,
    input logic [       3:0] fo_stream,
    input logic [   NCH-1:0] rr_req,
    input logic [NCH*32-1:0] rr_sidx,
    input logic [   NCH-1:0] rr_gnt,
    input logic              withdraw
);

  bit all_ready;
  initial all_ready = $test$plusargs("fft_all_ready");

  // bank use in one cycle
  function automatic bit lanes_clash(input logic [3:0] en, input logic [7:0] bank);
    for (int a = 0; a < 4; a++)
    for (int b = a + 1; b < 4; b++)
    if (en[a] && en[b] && (bank[2*a+:2] == bank[2*b+:2])) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit read_write_clash();
    for (int a = 0; a < 4; a++)
    for (int b = 0; b < 4; b++)
    if (rd_en[a] && wr_en[b] && (rd_bank[2*a+:2] == wr_bank[2*b+:2]) &&
            (rd_set == wr_set) && (rd_mem == wr_mem))
      return 1'b1;
    return 1'b0;
  endfunction

  a_read_banks :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> !lanes_clash(rd_en, rd_bank))
  else $error("fft_chk: two reads in one bank");

  a_write_banks :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !lanes_clash(wr_en, wr_bank))
  else $error("fft_chk: two writes in one bank");

  a_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_valid && wr_valid) |-> !read_write_clash())
  else $error("fft_chk: read and write of one memory");

  // The launch is registered in the scheduler, so room is taken one cycle back.
  logic [NCH-1:0] p1_room_d;
  logic [NCH-1:0] dat_room_d;
  logic [NCH-1:0] dat_empty_d;
  logic [NCH-1:0] cir_room_d;
  always @(posedge clk) begin
    p1_room_d  <= p1_room;
    dat_room_d <= dat_room;
    dat_empty_d <= dat_empty;
    cir_room_d <= cir_room;
  end

  logic room_of_launch;
  always_comb begin
    case (launch_kind)
      2'd0:    room_of_launch = p1_room_d[launch_ch];
      2'd1:    room_of_launch = dat_room_d[launch_ch];
      default: room_of_launch = cir_room_d[launch_ch];
    endcase
  end

  a_launch_room :
  assert property (@(posedge clk) disable iff (!rst_n) launch_valid |-> room_of_launch)
  else $error("fft_chk: job started without room");

  a_launch_break :
  assert property (@(posedge clk) disable iff (!rst_n)
      (launch_valid && (launch_kind == 2'd1) && launch_disc) |-> dat_empty_d[launch_ch])
  else $error("fft_chk: data job with a discontinuity started before the delay was empty");

  a_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) !(fft_ev_deadline && all_ready))
  else $error("fft_chk: job completed after its deadline");

  // unload framing, per channel and kind because a small job may cut into
  // a large job's unload
  logic [15:0] in_job;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_job <= '0;
    else if (fo_valid && fo_last) in_job[fo_stream] <= 1'b0;
    else if (fo_valid && fo_first) in_job[fo_stream] <= 1'b1;
  end

  a_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fo_valid && !fo_first) |-> in_job[fo_stream])
  else $error("fft_chk: unload beat outside a job");

  // ring request held with its index until granted, unless the job is
  // aborted or dropped
  genvar c;
  generate
    for (c = 0; c < NCH; c++) begin : g_ring
      a_ring_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          (rr_req[c] && !rr_gnt[c] && !withdraw) |=>
              (rr_req[c] && $stable(
          rr_sidx[c*32+:32]
      )))
      else $error("fft_chk: ring request withdrawn before its grant");
    end
  endgenerate

endmodule

bind bol_fft fft_chk #(
    .NCH         (NCH),
    .MAX_FFT_LOG2(MAX_FFT_LOG2)
) u_fft_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rd_valid       (u_core.u_datapath.u_banks.rd_valid),
    .rd_en          (u_core.u_datapath.u_banks.rd_en),
    .rd_bank        (u_core.u_datapath.u_banks.rd_bank),
    .rd_set         (u_core.u_datapath.u_banks.rd_set),
    .rd_mem         (u_core.u_datapath.u_banks.rd_mem),
    .wr_valid       (u_core.u_datapath.u_banks.wr_valid),
    .wr_en          (u_core.u_datapath.u_banks.wr_en),
    .wr_bank        (u_core.u_datapath.u_banks.wr_bank),
    .wr_set         (u_core.u_datapath.u_banks.wr_set),
    .wr_mem         (u_core.u_datapath.u_banks.wr_mem),
    .launch_valid   (launch_valid),
    .launch_ch      (launch_tag[1:0]),
    .launch_kind    (launch_tag[3:2]),
    .launch_log2    (launch_tag[7:4]),
    .p1_room        (p1_room),
    .dat_room       (dat_room),
    .dat_empty      (dat_empty),
    .launch_disc    (launch_tag[JT_DISC_LSB]),
    .cir_room       (cir_room),
    .fft_ev_deadline(fft_ev_deadline),
    .fo_valid       (fo_valid),
    .fo_first       (fo_first),
    .fo_last        (fo_last),
    .fo_stream      (fo_tag[3:0]),
    .rr_req         (rr_req),
    .rr_sidx        (rr_sidx),
    .rr_gnt         (rr_gnt),
    .withdraw       (u_core.kill_running)
);
