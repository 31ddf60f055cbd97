// ============================================================================
// tb_gi_spphase_echo.sv : pilot phase under a 0 dB echo inside the guard
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_spphase_echo;

  `include "bol_defs.vh"

  localparam CPRNG = 8;
  localparam real AMP = 2000.0;
  localparam real BOOST = 4.0 / 3.0;
  localparam real PI = 3.14159265358979;
  localparam MAX_SYMS = 8;
  localparam real SNR_DB = 25.0;
  localparam GAUSS_SEEDS = 3;
  localparam WATCHDOG = 20_000_000;

  `include "dv/unit/gi/tb_gi_common.svh"

  reg                   ctl_restart = 1'b0;
  reg        [    14:0] ktot = 15'd6817;
  reg                   fo_valid = 1'b0;
  reg signed [    15:0] fo_k = 0;
  reg signed [    15:0] fo_re = 0;
  reg signed [    15:0] fo_im = 0;
  reg                   fo_last = 1'b0;
  reg        [JT_W-1:0] fo_tag = '0;
  wire                  sp_valid;
  wire       [     1:0] sp_phase;

  bol_gi_spphase dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .ch_id      (2'd0),
      .cfg_ktot   (ktot),
      .ctl_restart(ctl_restart),
      .ctl_gen    (2'd0),
      .enable     (1'b1),
      .fo_valid   (fo_valid),
      .fo_k       (fo_k),
      .fo_re      (fo_re),
      .fo_im      (fo_im),
      .fo_last    (fo_last),
      .fo_tag     (fo_tag),
      .sp_valid   (sp_valid),
      .sp_phase   (sp_phase)
  );

  integer seed = 23;

  // continual pilots from the project's DVB-T lists, one carrier a word and
  // an end word
  reg [31:0] list8k[0:255];
  reg [31:0] list2k[0:255];
  reg cp8k[0:6816];
  reg cp2k[0:1704];

  function automatic bit continual(input integer log2n, input integer k);
    continual = (log2n == 13) ? cp8k[k] : cp2k[k];
  endfunction

  task automatic read_lists;
    integer i;
    begin
      for (i = 0; i < 6817; i = i + 1) cp8k[i] = 1'b0;
      for (i = 0; i < 1705; i = i + 1) cp2k[i] = 1'b0;
      $readmemh("build/tables/cpl_13_pp0.hex", list8k);
      $readmemh("build/tables/cpl_11_pp0.hex", list2k);
      if (list8k[0] === 32'bx || list2k[0] === 32'bx) fail("continual-pilot lists not read");
      for (i = 0; i < 256 && list8k[i] !== 32'bx && !list8k[i][15]; i = i + 1)
        cp8k[list8k[i][14:0]] = 1'b1;
      for (i = 0; i < 256 && list2k[i] !== 32'bx && !list2k[i][15]; i = i + 1)
        cp2k[list2k[i][14:0]] = 1'b1;
    end
  endtask

  integer n_dec = 0;
  integer dec_phase = 0;
  integer n_sym = 0;
  always @(posedge clk) begin
    if (rst_n && sp_valid) begin
      if (n_dec == 0) dec_phase = sp_phase;
      n_dec = n_dec + 1;
    end
  end

  // complex Gaussian sample of unit variance per component
  task automatic gauss(output real g_re, output real g_im);
    real u1, u2;
    u1   = ($unsigned($random(seed)) + 1.0) / 4294967297.0;
    u2   = $unsigned($random(seed)) / 4294967296.0;
    g_re = $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
    g_im = $sqrt(-2.0 * $ln(u1)) * $sin(2.0 * PI * u2);
  endtask

  // one symbol through a two-path channel of equal power
  task automatic send_symbol(input integer log2n, input integer l, input integer tag_l,
                             input real delay, input real echo_deg, input bit gaussian);
    integer k, total;
    real ang, h_re, h_im, x_re, x_im, n_re, n_im, sigma;
    sigma = gaussian ? AMP * 1.41421356 * $pow(10.0, -SNR_DB / 20.0) : 0.0;
    total = ktot;
    fo_tag = '0;
    fo_tag[JT_CH_LSB+:CH_W]       = 0;
    fo_tag[JT_KIND_LSB+:KIND_W]   = KIND_DATA;
    fo_tag[JT_STYPE_LSB+:STYPE_W] = STYPE_TDATA;
    fo_tag[JT_SYM_LSB+:SYM_W]     = tag_l;
    for (k = -CPRNG; k < total + CPRNG; k = k + 1) begin
      ang  = echo_deg * PI / 180.0 - 2.0 * PI * delay * k / (1 << log2n);
      h_re = 1.0 + $cos(ang);
      h_im = $sin(ang);
      if (k < 0 || k >= total) begin
        x_re = 0.0;
        x_im = 0.0;
      end else if (continual(log2n, k) || ((k % 12) == 3 * (l % 4))) begin
        x_re = (($random(seed) & 1) ? 1.0 : -1.0) * BOOST * AMP * 1.41421356;
        x_im = 0.0;
      end else if (gaussian) begin
        gauss(x_re, x_im);
        x_re = x_re * AMP;
        x_im = x_im * AMP;
      end else begin
        x_re = (($random(seed) & 1) ? 1.0 : -1.0) * AMP;
        x_im = (($random(seed) & 1) ? 1.0 : -1.0) * AMP;
      end
      gauss(n_re, n_im);
      @(posedge clk);
      #0.1;
      fo_valid = 1'b1;
      fo_k     = k;
      fo_re    = $rtoi(h_re * x_re - h_im * x_im + sigma * n_re);
      fo_im    = $rtoi(h_re * x_im + h_im * x_re + sigma * n_im);
      fo_last  = (k == total + CPRNG - 1);
    end
    @(posedge clk);
    #0.1;
    fo_valid = 1'b0;
    fo_last  = 1'b0;
    repeat (40) @(posedge clk);
    n_sym = n_sym + 1;
  endtask

  // symbols until the first decision, which must come within MAX_SYMS
  task automatic run_case(input integer log2n, input integer size, input real delay,
                          input real echo_deg, input integer offset, input bit gaussian);
    integer l, used;
    ktot = size;
    @(posedge clk);
    #0.1;
    ctl_restart = 1'b1;
    @(posedge clk);
    #0.1;
    ctl_restart = 1'b0;
    n_dec = 0;
    used  = 0;
    for (l = 40; (l < 40 + MAX_SYMS) && (n_dec == 0); l = l + 1) begin
      send_symbol(log2n, l, l - offset, delay, echo_deg, gaussian);
      used = used + 1;
    end
    if (n_dec == 0)
      fail($sformatf("%0dK echo %0.0f at %0.0f deg%s: no decision in %0d symbols",
                     (1 << log2n) / 1024, delay, echo_deg, gaussian ? " Gaussian" : "", MAX_SYMS));
    else if (dec_phase != offset % 4)
      fail($sformatf("%0dK echo %0.0f at %0.0f deg%s: phase %0d, expected %0d",
                     (1 << log2n) / 1024, delay, echo_deg, gaussian ? " Gaussian" : "", dec_phase,
                     offset % 4));
    else
      $display("FIGURE gi spphase echo %0dK delay %0.0f phase %0.0f deg %s decided after %0d symbols",
               (1 << log2n) / 1024, delay, echo_deg, gaussian ? "Gaussian 25 dB" : "QPSK", used);
  endtask

  integer c, r;

  initial begin
    read_lists();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    for (c = 0; c < 4; c = c + 1) run_case(13, 6817, 682.0, 90.0 * c, c + 1, 1'b0);
    for (c = 0; c < 4; c = c + 1) run_case(11, 1705, 170.0, 90.0 * c, c + 2, 1'b0);

    // Gaussian data at 25 dB, a new data draw for every repeat
    for (r = 0; r < GAUSS_SEEDS; r = r + 1)
      for (c = 0; c < 4; c = c + 1) begin
        run_case(13, 6817, 682.0, 90.0 * c, c + r + 1, 1'b1);
        run_case(11, 1705, 170.0, 90.0 * c, c + r + 2, 1'b1);
      end

    finish_test();
  end

endmodule
