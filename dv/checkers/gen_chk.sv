// ============================================================================
// gen_chk.sv : generations in flight on the datapath of each channel
// ============================================================================
module gen_chk #(
    parameter NCH        = 2,
    parameter JT_W_P     = 204,
    parameter GEN_LSB    = 0,
    parameter CH_LSB     = 0,
    parameter STAT_W_P   = 64,
    parameter NUNIT      = 8,
    parameter CTL_UNIT   = 7
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [     NCH*2-1:0] ctl_gen,
    input wire [NCH*NUNIT*STAT_W_P-1:0] ch_stat,
    input wire [       NCH-1:0] eq_beat,
    input wire [  NCH*JT_W_P-1:0] eq_tag,
    input wire                  fo_valid,
    input wire [      JT_W_P-1:0] fo_tag
);

  localparam [3:0] S_RESTART = 4'd1;
  localparam [3:0] S_AGC = 4'd2;

  genvar c;
  generate
    for (c = 0; c < NCH; c = c + 1) begin : g_ch
      wire [1:0] gen = ctl_gen[c*2+:2];
      wire [1:0] gen_prev = gen - 2'd1;
      wire [3:0] state = ch_stat[(c*NUNIT+CTL_UNIT)*STAT_W_P+:4];
      wire [1:0] eq_gen = eq_tag[c*JT_W_P+GEN_LSB+:2];
      wire [1:0] fo_gen = fo_tag[GEN_LSB+:2];
      wire       fo_mine = fo_valid && (fo_tag[CH_LSB+:2] == c);

      // older generation window
      // The window opens with a generation step and closes when RESTART is
      // left, which only a drained channel does. A RESTART abandoned through
      // IDLE keeps it open, because its generation had no symbol.
      reg  [1:0] gen_q;
      reg  [3:0] state_q;
      reg        window_q;
      reg  [7:0] steps_q;
      wire       step = (gen != gen_q);
      wire       leave = (state_q == S_RESTART) && (state == S_AGC);
      wire       window = step || window_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gen_q    <= 2'd0;
          state_q  <= 4'd0;
          window_q <= 1'b0;
          steps_q  <= 8'd0;
        end else begin
          gen_q   <= gen;
          state_q <= state;
          if (step) window_q <= 1'b1;
          else if (leave) window_q <= 1'b0;
          if (step && steps_q != 8'hFF) steps_q <= steps_q + 8'd1;
        end
      end

      // one step at a time
      a_gen_step_one :
      assert property (@(posedge clk) disable iff (!rst_n) step |-> gen == gen_q + 2'd1)
      else $error("ch%0d: generation moved from %0d to %0d", c, gen_q, gen);

      // a step never happens with the older window still open
      a_gen_step_closed :
      assert property (@(posedge clk) disable iff (!rst_n) step |-> !window_q)
      else $error("ch%0d: generation stepped to %0d before the channel drained", c, gen);

      // cells into the cell mapper
      a_gen_eq :
      assert property (@(posedge clk) disable iff (!rst_n)
          eq_beat[c] |-> (eq_gen == gen) || (window && (eq_gen == gen_prev)))
      else $error("ch%0d: equalized cell of generation %0d, current %0d, window %0d", c,
                  eq_gen, gen, window);

      // transform unload beats
      a_gen_fo :
      assert property (@(posedge clk) disable iff (!rst_n)
          fo_mine |-> (fo_gen == gen) || (window && (fo_gen == gen_prev)))
      else $error("ch%0d: unload beat of generation %0d, current %0d, window %0d", c, fo_gen,
                  gen, window);

      c_gen_old_cell :
      cover property (@(posedge clk) disable iff (!rst_n) eq_beat[c] && (eq_gen == gen_prev));
      c_gen_four_steps :
      cover property (@(posedge clk) disable iff (!rst_n) step && (steps_q == 8'd3));
    end
  endgenerate

endmodule

bind bol_demod gen_chk #(
    .NCH       (NCH),
    .JT_W_P    (JT_W),
    .GEN_LSB   (JT_GEN_LSB),
    .CH_LSB    (JT_CH_LSB),
    .STAT_W_P  (STAT_W),
    .NUNIT     (ST_NUNIT),
    .CTL_UNIT  (ST_CTL)
) u_gen_chk (
    .clk     (clk),
    .rst_n   (rst_core_n),
    .ctl_gen (cap_ctl_gen),
    .ch_stat (ch_stat),
    .eq_beat (cap_eq_beat),
    .eq_tag  (cap_eq_tag),
    .fo_valid(fo_valid),
    .fo_tag  (fo_tag)
);
