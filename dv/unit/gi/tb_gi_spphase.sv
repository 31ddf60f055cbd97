// ============================================================================
// tb_gi_spphase.sv : scattered-pilot phase detector testbench
// ============================================================================
`timescale 1ns / 1ps
module tb_gi_spphase;

  `include "bol_defs.vh"

  localparam KTOT = 1705;
  localparam CPRNG = 8;
  localparam DATA_AMP = 900;
  localparam WATCHDOG = 2_000_000;

  `include "dv/unit/gi/tb_gi_common.svh"

  reg                   ctl_restart = 1'b0;
  reg                   enable = 1'b1;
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
      .ch_id      (2'd1),
      .cfg_ktot   (15'(KTOT)),
      .ctl_restart(ctl_restart),
      .ctl_gen    (2'd2),
      .enable     (enable),
      .fo_valid   (fo_valid),
      .fo_k       (fo_k),
      .fo_re      (fo_re),
      .fo_im      (fo_im),
      .fo_last    (fo_last),
      .fo_tag     (fo_tag),
      .sp_valid   (sp_valid),
      .sp_phase   (sp_phase)
  );

  a_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) sp_valid |=> !sp_valid);

  integer seed = 11;

  // decisions in order
  integer n_dec = 0;
  integer dec_phase[0:63];
  integer dec_after[0:63];
  integer n_sym = 0;
  always @(posedge clk) begin
    if (rst_n && sp_valid) begin
      dec_phase[n_dec] = sp_phase;
      dec_after[n_dec] = n_sym;
      n_dec = n_dec + 1;
    end
  end

  // one symbol: true index l picks the pilot class, the tag carries tag_l
  task automatic send_symbol(input integer l, input integer tag_l, input integer boost,
                             input integer ch, input integer kind, input bit disc,
                             input integer snr_div);
    integer k, amp, re, im;
    fo_tag = '0;
    fo_tag[JT_CH_LSB+:CH_W]         = ch;
    fo_tag[JT_KIND_LSB+:KIND_W]     = kind;
    fo_tag[JT_STYPE_LSB+:STYPE_W]   = STYPE_TDATA;
    fo_tag[JT_SYM_LSB+:SYM_W]       = tag_l;
    fo_tag[JT_GEN_LSB+:GEN_W]       = 2;
    fo_tag[JT_DISC_LSB]             = disc;
    for (k = -CPRNG; k < KTOT + CPRNG; k = k + 1) begin
      @(posedge clk);
      #0.1;
      amp = (k >= 0 && k < KTOT && (k % 12) == 3 * (l % 4)) ? DATA_AMP * boost / 3 : DATA_AMP;
      if (k < 0 || k >= KTOT) amp = 0;
      re = (($random(seed) & 1) ? amp : -amp) + $signed($random(seed)) % (DATA_AMP / snr_div);
      im = (($random(seed) & 1) ? amp : -amp) + $signed($random(seed)) % (DATA_AMP / snr_div);
      fo_valid = 1'b1;
      fo_k     = k;
      fo_re    = re;
      fo_im    = im;
      fo_last  = (k == KTOT + CPRNG - 1);
    end
    @(posedge clk);
    #0.1;
    fo_valid = 1'b0;
    fo_last  = 1'b0;
    repeat (40) @(posedge clk);
    n_sym = n_sym + 1;
  endtask

  integer l, offset, tag_base, i, dec0;
  bit disc_next;

  initial begin
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // tag numbering behind the true index by 6, so the phase is 2
    offset = 6;
    for (l = 20; l < 26; l = l + 1) begin
      send_symbol(l, l - offset, 4, 1, KIND_DATA, 0, 3);
      if (l == 22) send_symbol(l + 1, l + 1, 4, 0, KIND_DATA, 0, 3);
    end
    if (n_dec != 1) fail($sformatf("%0d decisions after six symbols, expected 1", n_dec));
    else if (dec_phase[0] != 2) fail($sformatf("phase %0d, expected 2", dec_phase[0]));
    else if (dec_after[0] != 4) fail($sformatf("decision after %0d symbols, expected 4",
                                                dec_after[0]));
    $display("INFO first decision phase %0d after %0d symbols", dec_phase[0], dec_after[0]);

    // the numbering moves by the decision; symbols before JT_DISC are ignored
    send_symbol(26, 26 - offset, 4, 1, KIND_DATA, 0, 3);
    dec0 = n_dec;
    offset = offset - 2;
    disc_next = 1;
    for (l = 27; l < 39; l = l + 1) begin
      send_symbol(l, l - offset, 4, 1, KIND_DATA, disc_next, 3);
      disc_next = 0;
    end
    for (i = dec0; i < n_dec; i = i + 1)
      if (dec_phase[i] != 0) fail($sformatf("decision %0d phase %0d after the correction", i,
                                            dec_phase[i]));
    if (n_dec - dec0 < 2) fail($sformatf("%0d decisions in 12 corrected symbols", n_dec - dec0));

    // a wrong numbering found later is corrected again
    dec0 = n_dec;
    offset = offset + 1;
    for (l = 39; l < 44; l = l + 1) send_symbol(l, l - offset, 4, 1, KIND_DATA, 0, 3);
    if (n_dec == dec0 || dec_phase[n_dec-1] != 1)
      fail("no decision of phase 1 after the numbering slipped");

    // no boost, no margin, no decision
    ctl_restart = 1'b1;
    @(posedge clk);
    #0.1;
    ctl_restart = 1'b0;
    dec0 = n_dec;
    for (l = 50; l < 58; l = l + 1) send_symbol(l, l, 3, 1, KIND_DATA, 0, 3);
    if (n_dec != dec0) fail("decision without boosted pilots");

    // disabled detector is silent
    enable = 1'b0;
    for (l = 60; l < 65; l = l + 1) send_symbol(l, l + 1, 4, 1, KIND_DATA, 0, 3);
    if (n_dec != dec0) fail("decision while disabled");

    $display("FIGURE gi spphase symbols %0d decisions %0d", n_sym, n_dec);
    finish_test();
  end

endmodule
