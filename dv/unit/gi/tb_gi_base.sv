// ============================================================================
// tb_gi_base.sv : window base against requests and restarts
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_base;

  localparam N = 1024;
  localparam G = 64;
  localparam NG = N + G;
  localparam WATCHDOG = 20_000;
  localparam LAND_MAX = 8;

  `include "dv/unit/gi/tb_gi_common.svh"

  reg                ctl_restart = 1'b0;
  reg                clear = 1'b0;
  reg                abort = 1'b0;
  reg                start = 1'b0;
  reg signed  [31:0] diff = 32'sd0;
  reg signed  [15:0] off = 16'sd0;
  reg         [ 7:0] frame = 8'd0;
  reg                req_valid = 1'b0;
  reg signed  [15:0] req_off = 16'sd0;
  reg         [ 7:0] req_frame = 8'd0;
  wire               apply;
  wire signed [15:0] apply_off;
  wire               busy;
  wire               moved;
  wire signed [16:0] base;

  bol_gi_base dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_restart(ctl_restart),
      .clear      (clear),
      .clear_frame(frame),
      .abort      (abort),
      .start      (start),
      .diff       (diff),
      .link       (1'b0),
      .acq        (1'b0),
      .link_base  (16'sd0),
      .period     (17'(NG)),
      .tol        (13'(G)),
      .take       (1'b1),
      .locked     (1'b1),
      .off        (off),
      .frame      (frame),
      .req_valid  (req_valid),
      .req_off    (req_off),
      .req_frame  (req_frame),
      .apply      (apply),
      .apply_off  (apply_off),
      .busy       (busy),
      .moved      (moved),
      .base       (base)
  );

  // offset register as the P1 event block keeps it
  always @(posedge clk) if (apply) off <= apply_off;

  // window place as the window pipeline forms it
  wire signed [17:0] place = {{2{off[15]}}, off} - {base[16], base};

  // ==========================================================================
  // Steps
  // ==========================================================================
  task automatic fresh();
    @(negedge clk);
    ctl_restart = 1'b1;
    @(negedge clk);
    ctl_restart = 1'b0;
    @(negedge clk);
  endtask

  // Frame start with P1 distance d and offset o. A request to o_new lands
  // `land` cycles after the start, or never when land is negative.
  task automatic start_frame(input integer d, input integer o, input integer o_new, input integer land);
    integer k;
    @(negedge clk);
    off   = 16'(o);
    diff  = 32'(d);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    for (k = 0; k < 40; k = k + 1) begin
      if (k == land) off = 16'(o_new);
      @(negedge clk);
    end
    if (busy) fail("base still busy 40 cycles after the start");
  endtask

  // ==========================================================================
  // Computation against a request
  // ==========================================================================
  // The offset at the frame start decides between b + d and a reset, so the
  // outcome must not depend on the cycle in which a request lands.
  task automatic case_order();
    integer land;
    for (land = -1; land <= LAND_MAX; land = land + 1) begin
      fresh();
      start_frame(10, 90, 20, land);
      if (base !== 17'sd90)
        fail($sformatf("reset branch, request in cycle %0d: base %0d, expected 90", land, base));
      fresh();
      start_frame(10, 30, 50, land);
      if (base !== 17'sd10)
        fail($sformatf("keep branch, request in cycle %0d: base %0d, expected 10", land, base));
    end
  endtask

  // A restart or re-anchor inside the computation leaves the base cleared.
  task automatic case_abort();
    integer land;
    integer k;
    integer which;
    for (which = 0; which < 2; which = which + 1) begin
      for (land = 0; land <= LAND_MAX; land = land + 1) begin
        fresh();
        @(negedge clk);
        off   = 16'sd30;
        diff  = 32'sd10;
        start = 1'b1;
        @(negedge clk);
        start = 1'b0;
        for (k = 0; k < 40; k = k + 1) begin
          if (k == land) begin
            if (which == 0) ctl_restart = 1'b1;
            else clear = 1'b1;
          end else begin
            ctl_restart = 1'b0;
            clear       = 1'b0;
          end
          @(negedge clk);
          if ((k >= land) && moved) fail($sformatf("base moved after the clear in cycle %0d", land));
        end
        if (base !== 17'sd0)
          fail($sformatf("%s in cycle %0d: base %0d, expected 0", which ? "re-anchor" : "restart",
                         land, base));
      end
    end
  endtask

  // ==========================================================================
  // Request of the previous frame after a reset
  // ==========================================================================
  // Frame start at frame count 5 with a P1 distance d and offset o, and a
  // request to o_new from a job of frame req_tag landing `land` cycles
  // after the start.
  task automatic frame_req(input integer d, input integer o, input integer o_new,
                           input integer req_tag, input integer land);
    integer k;
    @(negedge clk);
    frame = 8'd5;
    off   = 16'(o);
    diff  = 32'(d);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    frame = 8'd6;
    for (k = 0; k < 40; k = k + 1) begin
      req_valid = (k == land);
      req_off   = 16'(o_new);
      req_frame = 8'(req_tag);
      @(negedge clk);
    end
    req_valid = 1'b0;
    @(negedge clk);
  endtask

  task automatic request(input integer o_new, input integer req_tag);
    @(negedge clk);
    req_valid = 1'b1;
    req_off   = 16'(o_new);
    req_frame = 8'(req_tag);
    @(negedge clk);
    req_valid = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // The old frame's last request measured a move of -30 against the window
  // that the reset discards. The new frame must keep its windows at its own
  // P1 timing until the tracking unit measures them.
  task automatic case_epoch();
    integer land;
    for (land = 0; land <= LAND_MAX + 30; land = land + 6) begin
      fresh();
      frame_req(0, 90, 60, 5, land);
      if (place !== 18'sd0)
        fail($sformatf("old request in cycle %0d: window at %0d from the P1 timing, expected 0",
                       land, place));

      // a request of the new frame moves the window
      request(70, 6);
      if (place !== -18'sd20) fail($sformatf("new request: window at %0d, expected -20", place));

      // without a reset the old request keeps the window where it was
      fresh();
      frame_req(10, 30, 50, 5, land);
      if ((base !== 17'sd10) || (place !== 18'sd40))
        fail($sformatf("keep branch, request in cycle %0d: base %0d place %0d, expected 10 and 40",
                       land, base, place));
    end

    // 64 frames after the reset every tag is taken again, across the wrap
    fresh();
    frame_req(0, 90, 90, 6, 20);
    for (land = 7; land <= 300; land = land + 1) begin
      @(negedge clk);
      frame = 8'(land);
    end
    request(80, 300);
    if (place !== -18'sd10) fail($sformatf("request after the wrap: window at %0d, expected -10", place));
  endtask

  // ==========================================================================
  // Scenario
  // ==========================================================================
  string which_case;

  initial begin
    if (!$value$plusargs("case=%s", which_case)) which_case = "order";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    if (which_case == "order") begin
      case_order();
      case_abort();
    end else if (which_case == "epoch") begin
      case_epoch();
    end else begin
      fail($sformatf("unknown case %s", which_case));
    end
    finish_test();
  end

endmodule
