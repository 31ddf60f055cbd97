// ============================================================================
// bol_tb_pkg.sv : top-level testbench models and helpers
// ============================================================================
`timescale 1ps / 1ps

package bol_tb_pkg;

`include "bol_defs.vh"
`include "bol_regs.vh"

  typedef struct {
    real re;
    real im;
  } cplx_t;

  localparam real PI         = 3.14159265358979323846;
  localparam real ADC_RATE   = 48.0e6;
  real            ELEM_RATE  = 64.0e6 / 7.0;
  localparam int  P1_LEN     = 2048;
  localparam int  P1_C_LEN   = 542;
  localparam int  P1_B_LEN   = 482;
  localparam int  P1_ACTIVE  = 384;
  localparam int  P1_CENTRE  = 426;
  localparam int  S1_FEF     = 2;
  localparam int  S1_MISO    = 1;
  localparam int  L1_BITS    = 160;
  localparam int  L1_REPEAT  = 4;
  localparam int  L1_CELLS   = L1_BITS * L1_REPEAT;
  localparam real L1_CLIP    = 2.0;
  // cells either side that give an L1 cell without CSI its weight, and the
  // error floor of that weight (50 dB)
  localparam int  L1_SPREAD  = 2;
  localparam real L1_ERROR_FLOOR = 1.0e-5;
  localparam int  L1_SCR_SEED = 11'h2A5;

  // CSI field of a cell, IEEE 754 binary16 with the sign bit zero
  function automatic real csi_value(logic [15:0] word);
    // Scaled by shifts, because one simulator fails on a real power operator
    if (word[14:10] == 5'd0) return real'(word[9:0]) / 16777216.0;
    return (1024.0 + real'(word[9:0])) * real'(64'd1 << word[14:10]) / 33554432.0;
  endfunction

  // Copies of the L1 bits that the data cells of P2 symbol 0 hold. A MISO P2
  // symbol at 1K has its pilots three carriers apart and holds three.
  function automatic int l1_copies(int cells);
    return (cells / L1_BITS < L1_REPEAT) ? cells / L1_BITS : L1_REPEAT;
  endfunction

  function automatic cplx_t cmul(cplx_t a, cplx_t b);
    cplx_t r;
    r.re = a.re * b.re - a.im * b.im;
    r.im = a.re * b.im + a.im * b.re;
    return r;
  endfunction

  function automatic cplx_t cexp(real phase);
    cplx_t r;
    r.re = $cos(phase);
    r.im = $sin(phase);
    return r;
  endfunction

  function automatic cplx_t cscale(cplx_t a, real s);
    cplx_t r;
    r.re = a.re * s;
    r.im = a.im * s;
    return r;
  endfunction

  function automatic cplx_t cadd(cplx_t a, cplx_t b);
    cplx_t r;
    r.re = a.re + b.re;
    r.im = a.im + b.im;
    return r;
  endfunction

  // Bit carried by L1 cell index. Copy r of bit b lies on cell
  // L1_BITS r + (L1_MULT[r] b + L1_ADD[r]) mod L1_BITS. With the copies in
  // plain order all four lay 192 carriers apart at 1K, so a 0 dB echo of 16
  // or 48 samples put every copy of some bits in a notch.
  localparam int L1_MULT[L1_REPEAT] = '{1, 67, 113, 29};
  localparam int L1_ADD[L1_REPEAT]  = '{0, 53, 107, 31};

  function automatic int l1_bit_of(int index);
    static int bit_of[L1_CELLS];
    static bit ready = 0;
    if (!ready) begin
      for (int r = 0; r < L1_REPEAT; r++)
        for (int b = 0; b < L1_BITS; b++)
          bit_of[L1_BITS * r + (L1_MULT[r] * b + L1_ADD[r]) % L1_BITS] = b;
      ready = 1;
    end
    return bit_of[index];
  endfunction

  // L1 cell scrambling, the reference-sequence register loaded with its own
  // seed. Without it the mostly positive L1 cells add up to a peak at the
  // start of P2 symbol 0 that clips in the ADC.
  function automatic bit l1_scramble(int index);
    static bit scr[L1_CELLS];
    static bit ready = 0;
    bit [10:0] state;
    if (!ready) begin
      state = L1_SCR_SEED;
      for (int i = 0; i < L1_CELLS; i++) begin
        scr[i] = state[10];
        state = {state[9:0], state[10] ^ state[1]};
      end
      ready = 1;
    end
    return scr[index];
  endfunction

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  // The models draw from their own generator so that both simulators produce
  // the same stimulus from the same seed.
  class bol_tb_rng;
    bit [63:0] state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
      repeat (4) void'(next());
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function real uniform();
      longint unsigned bits;
      bits = next() >> 11;
      return real'(longint'(bits)) / 9007199254740992.0;
    endfunction

    function int below(int limit);
      return int'((next() >> 33) % longint'(limit));
    endfunction

    function real gauss();
      real u1;
      real u2;
      u1 = uniform();
      if (u1 < 1.0e-300) u1 = 1.0e-300;
      u2 = uniform();
      return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
    endfunction

    function cplx_t cgauss(real sigma);
      cplx_t r;
      r.re = gauss() * sigma * 0.70710678118654752;
      r.im = gauss() * sigma * 0.70710678118654752;
      return r;
    endfunction
  endclass

  // ==========================================================================
  // Transform
  // ==========================================================================
  class bol_tb_fft;
    real tw_re[];
    real tw_im[];
    int  tw_size;

    function void twiddles(int n);
      if (tw_size == n) return;
      tw_size = n;
      tw_re = new[n / 2];
      tw_im = new[n / 2];
      for (int k = 0; k < n / 2; k++) begin
        tw_re[k] = $cos(2.0 * PI * k / n);
        tw_im[k] = -$sin(2.0 * PI * k / n);
      end
    endfunction

    // unnormalized, X[k] = sum x[n] exp(-+j 2 pi n k / N)
    function void run(ref cplx_t x[], input bit inverse);
      int    n;
      int    j;
      int    bit_;
      int    half;
      int    step;
      cplx_t t;
      cplx_t w;
      cplx_t u;
      n = x.size();
      twiddles(n);

      // bit reversal
      j = 0;
      for (int i = 1; i < n; i++) begin
        bit_ = n >> 1;
        while (j & bit_) begin
          j = j ^ bit_;
          bit_ = bit_ >> 1;
        end
        j = j ^ bit_;
        if (i < j) begin
          t    = x[i];
          x[i] = x[j];
          x[j] = t;
        end
      end

      // butterflies
      for (int len = 2; len <= n; len = len << 1) begin
        half = len >> 1;
        step = n / len;
        for (int base = 0; base < n; base += len) begin
          for (int m = 0; m < half; m++) begin
            w.re = tw_re[m * step];
            w.im = inverse ? -tw_im[m * step] : tw_im[m * step];
            u = x[base + m];
            t = cmul(x[base + m + half], w);
            x[base + m].re        = u.re + t.re;
            x[base + m].im        = u.im + t.im;
            x[base + m + half].re = u.re - t.re;
            x[base + m + half].im = u.im - t.im;
          end
        end
      end
    endfunction
  endclass

  // ==========================================================================
  // Table set
  // ==========================================================================
  class bol_tb_tables;
    bit [31:0] p1_map[32];
    bit [31:0] s12[144];
    bit [31:0] p1_scr[12];
    bit [31:0] pn[128];
    bit [31:0] cflag[4096];
    bit [31:0] wiener[2048];
    bit [31:0] chfilt[32];
    bit [31:0] tps_sync[1];
    int        cflag_words;
    // continual-pilot lists by pilot pattern, 0 the DVB-T set, with the end word
    bit [31:0] cpl[9][$];
    bit        cp_map[9][];

    function void load(string dir, int log2n, bit ext, int wiener_dx, bit miso = 0,
                       bit dvbt = 0);
      string name;
      $readmemh({dir, "/p1_map.hex"}, p1_map);
      $readmemh({dir, "/s12.hex"}, s12);
      $readmemh({dir, "/p1_scr.hex"}, p1_scr);
      $readmemh({dir, "/pn.hex"}, pn);
      name = ext ? $sformatf("%s/cflag_%0d_ext.hex", dir, log2n)
                 : $sformatf("%s/cflag_%0d.hex", dir, log2n);
      if (dvbt) name = $sformatf("%s/cflag_%0d_dvbt.hex", dir, log2n);
      cflag_words = (k_total(log2n, ext) + 7) / 8;
      $readmemh(name, cflag);
      for (int pp = 0; pp < 9; pp++) load_list(dir, log2n, ext && !dvbt, pp);
      $readmemh({dir, "/tps_sync.hex"}, tps_sync);
      if (miso) $readmemh($sformatf("%s/wiener_miso_dx%0d.hex", dir, wiener_dx), wiener);
      else $readmemh($sformatf("%s/wiener_dx%0d.hex", dir, wiener_dx), wiener);
      $readmemh({dir, "/chfilt.hex"}, chfilt);
    endfunction

    function void load_list(string dir, int log2n, bit ext, int pp);
      string name;
      int fd;
      bit [31:0] word;
      string suffix;
      suffix = "";
      if (ext) suffix = "_ext";
      name = $sformatf("%s/cpl_%0d%s_pp%0d.hex", dir, log2n, suffix, pp);
      fd = $fopen(name, "r");
      if (fd == 0) $fatal(1, "cannot read %s", name);
      cpl[pp].delete();
      cp_map[pp] = new[k_total(log2n, ext)];
      while ($fscanf(fd, "%h", word) == 1) begin
        cpl[pp].push_back(word);
        if (!word[15]) cp_map[pp][word[14:0]] = 1'b1;
      end
      $fclose(fd);
      if (cpl[pp].size() == 0 || !cpl[pp][cpl[pp].size()-1][15])
        $fatal(1, "%s has no end word", name);
    endfunction

    // pilot pattern of a T2 spacing, 0 for DVB-T and for a spacing of no pattern
    static function int pattern(int dx, int dy, bit dvbt);
      if (dvbt) return 0;
      case ({dx[7:0], dy[7:0]})
        {8'd3, 8'd4}:   return 1;
        {8'd6, 8'd2}:   return 2;
        {8'd6, 8'd4}:   return 3;
        {8'd12, 8'd2}:  return 4;
        {8'd12, 8'd4}:  return 5;
        {8'd24, 8'd2}:  return 6;
        {8'd24, 8'd4}:  return 7;
        {8'd6, 8'd16}:  return 8;
        default:        return 0;
      endcase
    endfunction

    static function int k_total(int log2n, bit ext);
      if (ext) begin
        case (log2n)
          13:      return 6913;
          14:      return 13921;
          default: return 27841;
        endcase
      end
      case (log2n)
        10:      return 853;
        11:      return 1705;
        12:      return 3409;
        13:      return 6817;
        14:      return 13633;
        default: return 27265;
      endcase
    endfunction

    static function int s2_for_log2(int log2n);
      case (log2n)
        11:      return 0;
        13:      return 2;
        12:      return 4;
        10:      return 6;
        14:      return 8;
        default: return 10;
      endcase
    endfunction

    // The 4-bit CFG_NP2 field cannot hold the sixteen P2 symbols that the
    // standard gives 1K, so 1K frames of the testbench carry eight.
    static function int n_p2(int log2n);
      case (log2n)
        10:      return 8;
        11:      return 8;
        12:      return 4;
        13:      return 2;
        default: return 1;
      endcase
    endfunction

    function bit p1_active(int k);
      return p1_map[k / 32][k % 32];
    endfunction

    function bit s1_bit(int s1, int b);
      return s12[s1 * 2 + b / 32][b % 32];
    endfunction

    function bit s2_bit(int s2, int b);
      return s12[16 + s2 * 8 + b / 32][b % 32];
    endfunction

    function bit scr_bit(int b);
      return p1_scr[b / 32][b % 32];
    endfunction

    function bit pn_bit(int l);
      return pn[(l % 4096) / 32][l % 32];
    endfunction

    function int flags(int k);
      return int'((cflag[k / 8] >> (4 * (k % 8))) & 32'hF);
    endfunction
  endclass

  // ==========================================================================
  // Frame configuration
  // ==========================================================================
  class bol_tb_cfg;
    int log2n    = 10;
    bit ext      = 0;
    int guard    = 128;
    int dx       = 6;
    int dy       = 2;
    int p2dx     = 6;
    int np2      = 16;
    int ldata    = 16;
    bit fc       = 0;
    int constel  = 2;
    bit causal   = 0;
    int wbank    = 3;
    int alpha    = 2;
    bit rt       = 0;
    int seed     = 11'h7FF;
    int s1       = 0;
    int ktot     = 853;
    int asp      = 21845;
    int acp      = 21845;
    int ap2      = 18245;
    int afc      = 17271;
    int cdata    = 0;
    int cfc      = 0;
    int cp2      = 0;
    int fefint   = 0;
    int feflen   = 0;
    bit miso     = 0;
    bit dvbt     = 0;

    function int fft_size();
      return 1 << log2n;
    endfunction

    function bol_tb_cfg copy();
      bol_tb_cfg c = new();
      c.log2n = log2n;
      c.ext = ext;
      c.guard = guard;
      c.dx = dx;
      c.dy = dy;
      c.p2dx = p2dx;
      c.np2 = np2;
      c.ldata = ldata;
      c.fc = fc;
      c.constel = constel;
      c.causal = causal;
      c.wbank = wbank;
      c.alpha = alpha;
      c.rt = rt;
      c.seed = seed;
      c.s1 = s1;
      c.ktot = ktot;
      c.asp = asp;
      c.acp = acp;
      c.ap2 = ap2;
      c.afc = afc;
      c.cdata = cdata;
      c.cfc = cfc;
      c.cp2 = cp2;
      c.fefint = fefint;
      c.feflen = feflen;
      c.miso = miso;
      c.dvbt = dvbt;
      return c;
    endfunction

    // register images of the pending copy
    function bit [31:0] reg_word(int index);
      bit [31:0] w;
      w = 0;
      case (index)
        0: begin
          w[CFG_LOG2_LSB+:CFG_LOG2_W]   = log2n[CFG_LOG2_W-1:0];
          w[CFG_EXT_LSB]                = ext;
          w[CFG_CONST_LSB+:CFG_CONST_W] = constel[CFG_CONST_W-1:0];
          w[CFG_CAUSAL_LSB]             = causal;
          w[CFG_WBANK_LSB+:CFG_WBANK_W] = wbank[CFG_WBANK_W-1:0];
          w[CFG_ALPHA_LSB+:CFG_ALPHA_W] = alpha[CFG_ALPHA_W-1:0];
          w[CFG_FC_LSB]                 = fc;
          w[CFG_RT_LSB]                 = rt;
          w[CFG_MISO_LSB]               = miso;
          w[CFG_DVBT_LSB]               = dvbt;
        end
        1: w[CFG_GI_W-1:0] = guard[CFG_GI_W-1:0];
        2: begin
          w[CFG_DX_LSB-64+:CFG_DX_W]     = dx[CFG_DX_W-1:0];
          w[CFG_DY_LSB-64+:CFG_DY_W]     = dy[CFG_DY_W-1:0];
          w[CFG_P2DX_LSB-64+:CFG_P2DX_W] = p2dx[CFG_P2DX_W-1:0];
        end
        3: begin
          w[CFG_LDATA_LSB-96+:CFG_LDATA_W] = ldata[CFG_LDATA_W-1:0];
          w[CFG_NP2_LSB-96+:CFG_NP2_W]     = np2[CFG_NP2_W-1:0];
          w[CFG_FEFINT_LSB-96+:CFG_FEFINT_W] = fefint[CFG_FEFINT_W-1:0];
        end
        4: w[CFG_KTOT_W-1:0] = ktot[CFG_KTOT_W-1:0];
        5: w[CFG_FEFLEN_W-1:0] = feflen[CFG_FEFLEN_W-1:0];
        6: w = {acp[15:0], asp[15:0]};
        7: w = {afc[15:0], ap2[15:0]};
        8: w[CFG_SEED_W-1:0] = seed[CFG_SEED_W-1:0];
        9: w = {cfc[15:0], cdata[15:0]};
        10: w = {16'd0, cp2[15:0]};
        default: w = 0;
      endcase
      return w;
    endfunction

    function void from_words(bit [31:0] words[5]);
      log2n   = words[0][CFG_LOG2_LSB+:CFG_LOG2_W];
      ext     = words[0][CFG_EXT_LSB];
      constel = words[0][CFG_CONST_LSB+:CFG_CONST_W];
      causal  = words[0][CFG_CAUSAL_LSB];
      wbank   = words[0][CFG_WBANK_LSB+:CFG_WBANK_W];
      alpha   = words[0][CFG_ALPHA_LSB+:CFG_ALPHA_W];
      fc      = words[0][CFG_FC_LSB];
      rt      = words[0][CFG_RT_LSB];
      miso    = words[0][CFG_MISO_LSB];
      dvbt    = words[0][CFG_DVBT_LSB];
      guard   = words[1][CFG_GI_W-1:0];
      dx      = words[2][CFG_DX_W-1:0];
      dy      = words[2][CFG_DY_LSB-64+:CFG_DY_W];
      p2dx    = words[2][CFG_P2DX_LSB-64+:CFG_P2DX_W];
      ldata   = words[3][CFG_LDATA_W-1:0];
      np2     = words[3][CFG_NP2_LSB-96+:CFG_NP2_W];
      fefint  = words[3][CFG_FEFINT_LSB-96+:CFG_FEFINT_W];
      ktot    = words[4][CFG_KTOT_W-1:0];
    endfunction

    function string describe();
      return $sformatf("%0dK gi=%0d PP dx=%0d dy=%0d p2dx=%0d np2=%0d ldata=%0d fc=%0d qam=%0d causal=%0d wbank=%0d miso=%0d",
                       fft_size() / 1024, guard, dx, dy, p2dx, np2, ldata, fc, constel,
                       causal, wbank, miso);
    endfunction
  endclass

  // ==========================================================================
  // Carrier map of one symbol
  // ==========================================================================
  // 0 data, 1 scattered or edge pilot, 2 continual pilot, 3 P2 or closing pilot,
  // 4 TPS, 5 reserved tone
  function automatic void carrier_classes(bol_tb_tables tables, bol_tb_cfg cfg, int stype,
                                          int symbol, ref byte cls[]);
    int k;
    int fl;
    cls = new[cfg.ktot];
    for (k = 0; k < cfg.ktot; k++) begin
      cls[k] = CLS_DATA;
      fl = tables.flags(k);
      if (stype == STYPE_P2 && ((k % cfg.p2dx) == 0 || k == cfg.ktot - 1)) cls[k] = CLS_P2P;
      else if (stype == STYPE_FC && ((k % cfg.dx) == 0 || k == cfg.ktot - 1)) cls[k] = CLS_P2P;
      else if ((stype == STYPE_DATA || stype == STYPE_TDATA) &&
               ((k % (cfg.dx * cfg.dy)) == cfg.dx * (symbol % cfg.dy) ||
                k == 0 || k == cfg.ktot - 1))
        cls[k] = CLS_SP;
      else if ((stype == STYPE_DATA || stype == STYPE_TDATA) &&
               tables.cp_map[bol_tb_tables::pattern(cfg.dx, cfg.dy, cfg.dvbt)][k])
        cls[k] = CLS_CP;
      else if (stype == STYPE_TDATA && fl[CF_TPS]) cls[k] = CLS_TPS;
      else if (cfg.rt && fl[CF_RT]) cls[k] = CLS_RT;
    end
  endfunction

  function automatic int count_data(bol_tb_tables tables, bol_tb_cfg cfg, int stype,
                                    int symbol);
    byte cls[];
    int  n;
    carrier_classes(tables, cfg, stype, symbol, cls);
    n = 0;
    foreach (cls[k]) if (cls[k] == CLS_DATA) n++;
    return n;
  endfunction

  // ==========================================================================
  // Second transmitter in MISO
  // ==========================================================================
  // The second transmitter sends the pilot of carrier k times
  // (-1)^floor(k / S), so columns of even index carry H1 + H2 and odd ones
  // H1 - H2. Pilots off the column grid follow the column at or below them.
  function automatic bit tx2_inverts(bol_tb_cfg cfg, int stype, byte cls, int k);
    int spacing;
    if (cls != CLS_SP && cls != CLS_CP && cls != CLS_P2P) return 0;
    spacing = (stype == STYPE_P2) ? cfg.p2dx : cfg.dx;
    return ((k / spacing) % 2) == 1;
  endfunction

  // ==========================================================================
  // Transmitted symbol record
  // ==========================================================================
  class bol_tb_sym;
    int    frame;
    int    symbol;
    int    stype;
    int    constel;
    int    np2;
    int    nsym;
    int    taken;
    bit    miso;
    longint start;
    longint len;
    cplx_t cells[];
    cplx_t tps[];
    int    tps_taken;
  endclass

  // ==========================================================================
  // OFDM frame transmitter
  // ==========================================================================
  class bol_tb_tx;
    bol_tb_tables tables;
    bol_tb_cfg    cfg;
    bol_tb_cfg    cfg_after;
    int           change_frame;
    bol_tb_cfg    cfg_back;
    int           back_frame;
    // second transmitter, sent on its own paths by the channel
    bit           two_tx;
    cplx_t        out2[$];
    cplx_t        last2;
    bol_tb_rng    rng;
    bol_tb_fft    fft;
    cplx_t        out[$];
    bol_tb_sym    history[$];
    int           frame;
    int           fd_cells;
    longint       sample_count;
    longint       p1_starts[$];
    real          ref_prbs_cache[];
    int           prbs_seed_cached;
    bit           w_bits[];
    // FEF parts and blanked P1s
    int           fef_count;
    longint       fef_starts[$];
    int           blank_t2_p1[$];
    int           blank_fef_p1[$];
    int           garble_t2_p1[$];
    // T2 P1s sent as silence from a frame, every so many frames, and the S2
    // of a FEF P1 where it is not the size's
    int           quiet_t2_p1_from;
    int           quiet_t2_p1_every;
    int           quiet_t2_p1_count;
    int           fef_s2;
    // transmitted samples that the channel cut, set by the channel
    longint       fade_first;
    longint       fade_last;
    // DVB-T: differential TPS state of the symbol being sent
    bit           tps_state;

    function new(bol_tb_tables tables_in, bol_tb_cfg cfg_in, longint unsigned seed);
      tables   = tables_in;
      cfg      = cfg_in;
      rng      = new(seed);
      fft      = new();
      frame    = 0;
      fd_cells = 0;
      prbs_seed_cached = -1;
      change_frame = -1;
      back_frame = -1;
      fade_first = -1;
      fade_last = -1;
      quiet_t2_p1_from = -1;
      quiet_t2_p1_every = 1;
      quiet_t2_p1_count = 0;
      fef_s2 = -1;
    endfunction

    function bit quiet_p1(int number);
      if (quiet_t2_p1_from < 0 || number < quiet_t2_p1_from) return 0;
      if ((number - quiet_t2_p1_from) % quiet_t2_p1_every != 0) return 0;
      return (number - quiet_t2_p1_from) / quiet_t2_p1_every < quiet_t2_p1_count;
    endfunction

    // reference sequence, 11-bit register loaded with the seed
    function void ref_bits(int ktot, int seed);
      bit [10:0] state;
      bit        msb;
      if (prbs_seed_cached == seed && w_bits.size() == ktot) return;
      prbs_seed_cached = seed;
      w_bits = new[ktot];
      state = seed[10:0];
      for (int k = 0; k < ktot; k++) begin
        msb = state[10];
        w_bits[k] = msb;
        state = {state[9:0], msb ^ state[1]};
      end
    endfunction

    function cplx_t qam(int constel);
      int    levels;
      real   norm;
      cplx_t c;
      case (constel)
        0: begin levels = 2;  norm = 1.0 / $sqrt(2.0);   end
        1: begin levels = 4;  norm = 1.0 / $sqrt(10.0);  end
        2: begin levels = 8;  norm = 1.0 / $sqrt(42.0);  end
        default: begin levels = 16; norm = 1.0 / $sqrt(170.0); end
      endcase
      c.re = (2 * rng.below(levels) - levels + 1) * norm;
      c.im = (2 * rng.below(levels) - levels + 1) * norm;
      return c;
    endfunction

    // ------------------------------------------------------------------------
    // P1
    // ------------------------------------------------------------------------
    // A garbled P1 keeps the C-A-B structure but carries random carrier
    // signs, so it is detected and fails to decode.
    // A quiet P1 sends nothing in its slot, so the channel's noise alone is received.
    function void emit_p1(int s1, int s2, bit blank = 0, bit garble = 0, bit quiet = 0);
      cplx_t a[];
      cplx_t s;
      int    i;
      int    bit_;
      real   d;
      real   scale;
      a = new[1024];
      foreach (a[n]) begin
        a[n].re = 0.0;
        a[n].im = 0.0;
      end
      d = 1.0;
      i = 0;
      for (int k = 0; k < 853; k++) begin
        if (tables.p1_active(k)) begin
          if (i < 64) bit_ = tables.s1_bit(s1, i);
          else if (i < 320) bit_ = tables.s2_bit(s2, i - 64);
          else bit_ = tables.s1_bit(s1, i - 320);
          bit_ = bit_ ^ tables.scr_bit(i);
          if (garble) bit_ = rng.below(2);
          if (bit_) d = -d;
          a[(k - P1_CENTRE + 1024) % 1024].re = d;
          i++;
        end
      end
      fft.run(a, 1'b1);
      scale = 1.0 / $sqrt(real'(P1_ACTIVE));
      // a blanked P1 keeps its slot but carries noise of the same power
      for (int n = 0; n < P1_LEN; n++) begin
        if (blank) s = rng.cgauss(1.0 / scale);
        else if (n < P1_C_LEN) s = cmul(a[n], cexp(2.0 * PI * n / 1024.0));
        else if (n < P1_C_LEN + 1024) s = a[n - P1_C_LEN];
        else s = cmul(a[n - 1024], cexp(2.0 * PI * n / 1024.0));
        if (quiet) s = cscale(s, 0.0);
        out.push_back(cscale(s, scale));
        if (two_tx) out2.push_back(cscale(s, scale));
      end
      sample_count += P1_LEN;
    endfunction

    // ------------------------------------------------------------------------
    // One OFDM symbol
    // ------------------------------------------------------------------------
    function void emit_symbol(int stype, int symbol, bit [31:0] l1_words[5]);
      byte       cls[];
      cplx_t     freq[];
      cplx_t     freq2[];
      int        data_k[$];
      cplx_t     cval;
      bol_tb_sym rec;
      int        n;
      int        ndata;
      int        amp;
      real       scale;
      bit        sign;
      int        constel;
      int        l1_cells;
      int        l1_bit;
      cplx_t     tps[$];
      n = cfg.fft_size();
      carrier_classes(tables, cfg, stype, symbol, cls);
      ref_bits(cfg.ktot, cfg.seed);
      freq = new[n];
      foreach (freq[b]) begin
        freq[b].re = 0.0;
        freq[b].im = 0.0;
      end
      ndata = 0;
      foreach (cls[k]) if (cls[k] == CLS_DATA) ndata++;
      rec = new();
      rec.frame = frame;
      rec.symbol = symbol;
      rec.stype = stype;
      rec.np2 = cfg.np2;
      rec.nsym = cfg.np2 + cfg.ldata;
      rec.start = sample_count;
      rec.len = n + cfg.guard;
      rec.cells = new[ndata];
      l1_cells = L1_BITS * l1_copies(ndata);
      constel = (stype == STYPE_P2) ? 0 : cfg.constel;
      rec.constel = constel;
      ndata = 0;
      for (int k = 0; k < cfg.ktot; k++) begin
        cval.re = 0.0;
        cval.im = 0.0;
        // DVB-T pilots have no frame sign
        sign = w_bits[k] ^ ((stype == STYPE_TDATA) ? 1'b0 : tables.pn_bit(symbol));
        case (cls[k])
          CLS_DATA: begin
            // L1 repeated l1_copies times
            if (stype == STYPE_P2 && symbol == 0 && ndata < l1_cells) begin
              l1_bit = l1_bit_of(ndata);
              cval.re = (l1_words[l1_bit / 32][l1_bit % 32] ^ l1_scramble(ndata)) ? -1.0 : 1.0;
            end else begin
              cval = qam(constel);
            end
            rec.cells[ndata] = cval;
            data_k.push_back(k);
            ndata++;
          end
          CLS_SP:  cval.re = (sign ? -1.0 : 1.0) * cfg.asp / 16384.0;
          CLS_CP:  cval.re = (sign ? -1.0 : 1.0) * cfg.acp / 16384.0;
          CLS_TPS: begin
            cval.re = (w_bits[k] ^ tps_state) ? -1.0 : 1.0;
            tps.push_back(cval);
          end
          CLS_P2P: begin
            amp = (stype == STYPE_P2) ? cfg.ap2 : cfg.afc;
            cval.re = (sign ? -1.0 : 1.0) * amp / 16384.0;
          end
          default: ;
        endcase
        freq[(k - (cfg.ktot - 1) / 2 + n) % n] = cval;
      end
      rec.miso = cfg.miso;

      // second transmitter: the same symbol in SISO, Alamouti pairs and
      // inverted odd pilot columns in MISO
      if (two_tx) begin
        freq2 = new[n];
        foreach (freq2[b]) freq2[b] = freq[b];
        if (cfg.miso) begin
          for (int k = 0; k < cfg.ktot; k++) begin
            int bin;
            bin = (k - (cfg.ktot - 1) / 2 + n) % n;
            if (tx2_inverts(cfg, stype, cls[k], k)) freq2[bin] = cscale(freq[bin], -1.0);
          end
          for (int i = 0; i < data_k.size(); i += 2) begin
            int    bin_a;
            int    bin_b;
            cplx_t xa;
            cplx_t xb;
            bin_a = (data_k[i] - (cfg.ktot - 1) / 2 + n) % n;
            xa = rec.cells[i];
            if (i + 1 == data_k.size()) begin
              // an unpaired last cell leaves the first transmitter alone
              freq2[bin_a].re = 0.0;
              freq2[bin_a].im = 0.0;
              break;
            end
            bin_b = (data_k[i + 1] - (cfg.ktot - 1) / 2 + n) % n;
            xb = rec.cells[i + 1];
            freq2[bin_a].re = -xb.re;
            freq2[bin_a].im = xb.im;
            freq2[bin_b].re = xa.re;
            freq2[bin_b].im = -xa.im;
          end
        end
      end
      rec.tps = tps;
      history.push_back(rec);
      if (fd_cells != 0) begin
        $fwrite(fd_cells, "S %0d %0d %0d %0d %0d\n", frame, symbol, stype, constel, ndata);
        foreach (rec.cells[c]) $fwrite(fd_cells, "%.7f %.7f\n", rec.cells[c].re, rec.cells[c].im);
        if (tps.size() != 0) begin
          $fwrite(fd_cells, "T %0d %0d %0d\n", frame, symbol, tps.size());
          foreach (tps[c]) $fwrite(fd_cells, "%.7f %.7f\n", tps[c].re, tps[c].im);
        end
      end
      fft.run(freq, 1'b1);
      scale = 1.0 / $sqrt(real'(cfg.ktot));
      for (int i = n - cfg.guard; i < n; i++) out.push_back(cscale(freq[i], scale));
      for (int i = 0; i < n; i++) out.push_back(cscale(freq[i], scale));
      if (two_tx) begin
        fft.run(freq2, 1'b1);
        for (int i = n - cfg.guard; i < n; i++) out2.push_back(cscale(freq2[i], scale));
        for (int i = 0; i < n; i++) out2.push_back(cscale(freq2[i], scale));
      end
      sample_count += n + cfg.guard;
    endfunction

    // ------------------------------------------------------------------------
    // One T2 frame
    // ------------------------------------------------------------------------
    function void emit_frame();
      bit [31:0] words[5];
      int        last;
      if (cfg.dvbt) begin
        emit_dvbt_frame();
        return;
      end
      // The L1 of a frame announces the configuration of the next frame.
      if (cfg_after != null && frame == change_frame) cfg = cfg_after;
      if (cfg_back != null && frame == back_frame) cfg = cfg_back;
      for (int w = 0; w < 5; w++)
        words[w] = (cfg_after != null && frame + 1 >= change_frame) ? cfg_after.reg_word(w)
                                                                    : cfg.reg_word(w);
      if (cfg_back != null && frame + 1 >= back_frame)
        for (int w = 0; w < 5; w++) words[w] = cfg_back.reg_word(w);
      if (fd_cells != 0)
        $fwrite(fd_cells, "F %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", frame, cfg.log2n,
                cfg.guard, cfg.dx, cfg.dy, cfg.p2dx, cfg.np2, cfg.ldata, cfg.fc, cfg.constel,
                sample_count, cfg.miso);
      p1_starts.push_back(sample_count);
      emit_p1(cfg.miso ? S1_MISO : cfg.s1, bol_tb_tables::s2_for_log2(cfg.log2n),
              frame inside {blank_t2_p1}, frame inside {garble_t2_p1}, quiet_p1(frame));
      for (int l = 0; l < cfg.np2; l++) emit_symbol(STYPE_P2, l, words);
      last = cfg.np2 + cfg.ldata - 1;
      for (int l = cfg.np2; l <= last; l++)
        emit_symbol((cfg.fc && l == last) ? STYPE_FC : STYPE_DATA, l, words);
      while (history.size() > 4 * (cfg.np2 + cfg.ldata)) void'(history.pop_front());
      frame++;
      if (cfg.fefint > 0 && cfg.feflen > P1_LEN && frame % cfg.fefint == 0) emit_fef();
    endfunction

    // ------------------------------------------------------------------------
    // One DVB-T frame
    // ------------------------------------------------------------------------
    // TPS bit l is sent differentially from symbol l - 1 on every TPS
    // carrier, and symbol 0 carries the reference bit w_k alone.
    function void tps_frame_bits(int number, output bit bits[68]);
      int values[8];
      int first[8];
      int width[8];
      int n;
      n = cfg.fft_size();
      bits = '{default: 1'b0};
      for (int i = 0; i < 16; i++) bits[1 + i] = tables.tps_sync[0][i] ^ number[0];
      first = '{17, 23, 25, 27, 30, 33, 36, 38};
      width = '{6, 2, 2, 3, 3, 3, 2, 2};
      values[0] = 23;
      values[1] = number % 4;
      values[2] = cfg.constel;
      values[3] = 0;
      values[4] = 0;
      values[5] = 0;
      case (n / cfg.guard)
        32:      values[6] = 0;
        16:      values[6] = 1;
        8:       values[6] = 2;
        default: values[6] = 3;
      endcase
      values[7] = (cfg.log2n == 13) ? 1 : 0;
      for (int f = 0; f < 8; f++)
        for (int b = 0; b < width[f]; b++) bits[first[f] + b] = values[f][width[f] - 1 - b];
    endfunction

    function void emit_dvbt_frame();
      bit [31:0] words[5];
      bit        bits[68];
      tps_frame_bits(frame, bits);
      words = '{default: 32'd0};
      if (fd_cells != 0)
        $fwrite(fd_cells, "F %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", frame, cfg.log2n,
                cfg.guard, cfg.dx, cfg.dy, cfg.p2dx, cfg.np2, cfg.ldata, cfg.fc, cfg.constel,
                sample_count);
      p1_starts.push_back(sample_count);
      tps_state = 1'b0;
      for (int l = 0; l < cfg.ldata; l++) begin
        if (l > 0 && l < 68) tps_state = tps_state ^ bits[l];
        emit_symbol(STYPE_TDATA, l, words);
      end
      while (history.size() > 4 * cfg.ldata) void'(history.pop_front());
      frame++;
    endfunction

    // ------------------------------------------------------------------------
    // FEF part
    // ------------------------------------------------------------------------
    // A P1 with S1 = 2 and the size's S2, then noise of the signal's power up
    // to CFG_FEFLEN samples from the P1 start.
    function void emit_fef();
      if (fd_cells != 0)
        $fwrite(fd_cells, "E %0d %0d %0d %0d\n", fef_count, frame, sample_count, cfg.feflen);
      fef_starts.push_back(sample_count);
      emit_p1(S1_FEF, (fef_s2 >= 0) ? fef_s2 : bol_tb_tables::s2_for_log2(cfg.log2n),
              fef_count inside {blank_fef_p1});
      for (int n = P1_LEN; n < cfg.feflen; n++) begin
        out.push_back(rng.cgauss(1.0));
        if (two_tx) out2.push_back(out[$]);
      end
      sample_count += cfg.feflen - P1_LEN;
      fef_count++;
    endfunction

    function cplx_t next();
      if (out.size() == 0) emit_frame();
      if (two_tx) last2 = out2.pop_front();
      return out.pop_front();
    endfunction

    function bol_tb_sym find(int frame_in, int symbol);
      foreach (history[i])
        if (history[i].frame == frame_in && history[i].symbol == symbol) return history[i];
      return null;
    endfunction
  endclass

  // ==========================================================================
  // Propagation channel at the elementary rate
  // ==========================================================================
  class bol_tb_chan;
    bol_tb_tx  tx;
    bol_tb_rng rng;
    // echoes, delay in samples (negative for a pre-echo) and complex gain
    int        echo_delay[$];
    cplx_t     echo_gain[$];
    // paths of the second transmitter
    int        echo2_delay[$];
    cplx_t     echo2_gain[$];
    cplx_t     hist2[];
    real       doppler_hz;
    int        doppler_waves;
    real       dop_freq[$];
    real       dop_phase[$];
    real       cfo_hz;
    real       cw_hz;
    real       cw_db;
    bit        cw_on;
    real       pn_linewidth_hz;
    real       snr_db;
    real       noise_sigma;
    real       phase;
    real       pn_phase;
    longint    n;
    longint    loss_start;
    longint    loss_len;
    real       cfo_after_loss;
    int        shift_after_loss;
    // carrier offset step at one sample
    longint    cfo_step_at;
    real       cfo_step_hz;
    cplx_t     hist[];
    int        hist_len;
    int        hist_pos;
    int        main_delay;
    real       sig_power;

    function new(bol_tb_tx tx_in, longint unsigned seed);
      tx = tx_in;
      rng = new(seed);
      snr_db = 200.0;
      loss_start = -1;
      cfo_step_at = -1;
      hist_len = 0;
      sig_power = 1.0;
    endfunction

    function void add_echo(int delay, real gain_db, real phase_deg);
      cplx_t g;
      g = cscale(cexp(phase_deg * PI / 180.0), $pow(10.0, gain_db / 20.0));
      echo_delay.push_back(delay);
      echo_gain.push_back(g);
    endfunction

    function void add_echo2(int delay, real gain_db, real phase_deg);
      cplx_t g;
      g = cscale(cexp(phase_deg * PI / 180.0), $pow(10.0, gain_db / 20.0));
      echo2_delay.push_back(delay);
      echo2_gain.push_back(g);
      tx.two_tx = 1;
    endfunction

    function void prepare();
      int min_delay;
      int max_delay;
      real total;
      int nfft;
      if (echo_delay.size() == 0) add_echo(0, 0.0, 0.0);
      min_delay = 0;
      max_delay = 0;
      foreach (echo_delay[i]) begin
        if (echo_delay[i] < min_delay) min_delay = echo_delay[i];
        if (echo_delay[i] > max_delay) max_delay = echo_delay[i];
      end
      foreach (echo2_delay[i]) begin
        if (echo2_delay[i] < min_delay) min_delay = echo2_delay[i];
        if (echo2_delay[i] > max_delay) max_delay = echo2_delay[i];
      end
      main_delay = -min_delay;
      hist_len = max_delay - min_delay + 1;
      hist = new[hist_len];
      hist2 = new[hist_len];
      foreach (hist[i]) begin
        hist[i].re = 0.0;
        hist[i].im = 0.0;
        hist2[i] = hist[i];
      end
      hist_pos = 0;
      total = 0.0;
      foreach (echo_gain[i]) total += echo_gain[i].re ** 2 + echo_gain[i].im ** 2;
      foreach (echo2_gain[i]) total += echo2_gain[i].re ** 2 + echo2_gain[i].im ** 2;
      // noise over the whole elementary band for the SNR in the signal band
      nfft = tx.cfg.fft_size();
      noise_sigma = $sqrt(total * sig_power * nfft / tx.cfg.ktot * $pow(10.0, -snr_db / 10.0));
      if (loss_start >= 0) begin
        tx.fade_first = loss_start - hist_len;
        tx.fade_last = loss_start + loss_len + shift_after_loss + hist_len;
      end
      for (int w = 0; w < doppler_waves; w++) begin
        dop_freq.push_back(doppler_hz * $cos(2.0 * PI * (w + 0.5) / doppler_waves));
        dop_phase.push_back(2.0 * PI * rng.uniform());
      end
    endfunction

    // transmitted sample index that channel sample n carries on its first path
    function longint tx_index(longint sample);
      if (loss_start >= 0 && sample >= loss_start + loss_len) return sample + shift_after_loss;
      return sample;
    endfunction

    function cplx_t next();
      cplx_t x;
      cplx_t y;
      cplx_t g;
      cplx_t d;
      real   t;
      int    idx;
      if (hist_len == 0) prepare();
      x = tx.next();
      hist[hist_pos] = x;
      t = real'(n) / ELEM_RATE;
      y.re = 0.0;
      y.im = 0.0;
      foreach (echo_delay[i]) begin
        idx = (hist_pos - (echo_delay[i] + main_delay) + 2 * hist_len) % hist_len;
        g = echo_gain[i];
        if (doppler_waves > 0 && i > 0) begin
          d.re = 0.0;
          d.im = 0.0;
          foreach (dop_freq[w])
            d = cadd(d, cexp(2.0 * PI * dop_freq[w] * t + dop_phase[w] + i * 1.7));
          g = cmul(g, cscale(d, 1.0 / $sqrt(real'(doppler_waves))));
        end
        y = cadd(y, cmul(hist[idx], g));
      end
      if (tx.two_tx) begin
        hist2[hist_pos] = tx.last2;
        foreach (echo2_delay[i]) begin
          idx = (hist_pos - (echo2_delay[i] + main_delay) + 2 * hist_len) % hist_len;
          y = cadd(y, cmul(hist2[idx], echo2_gain[i]));
        end
      end
      hist_pos = (hist_pos + 1) % hist_len;

      if (loss_start >= 0 && n >= loss_start && n < loss_start + loss_len) begin
        y.re = 0.0;
        y.im = 0.0;
      end
      if (loss_start >= 0 && n == loss_start + loss_len) begin
        cfo_hz = cfo_after_loss;
        repeat (shift_after_loss) void'(tx.next());
      end

      if (n == cfo_step_at) cfo_hz += cfo_step_hz;
      phase = phase + 2.0 * PI * cfo_hz / ELEM_RATE;
      if (phase > PI) phase -= 2.0 * PI;
      if (phase < -PI) phase += 2.0 * PI;
      if (pn_linewidth_hz > 0.0)
        pn_phase += rng.gauss() * $sqrt(2.0 * PI * pn_linewidth_hz / ELEM_RATE);
      y = cmul(y, cexp(phase + pn_phase));
      if (cw_on)
        y = cadd(y, cscale(cexp(2.0 * PI * cw_hz * t), $pow(10.0, cw_db / 20.0)));
      if (noise_sigma > 0.0) y = cadd(y, rng.cgauss(noise_sigma));
      n++;
      return y;
    endfunction
  endclass

  // ==========================================================================
  // Resampler to the ADC rate
  // ==========================================================================
  // Kaiser-windowed sinc over 64 input samples, tabulated at 1024 phases and
  // interpolated linearly between them.
  class bol_tb_resampler;
    localparam int TAPS = 64;
    localparam int PHASES = 1024;
    bol_tb_chan chan;
    real        table_[];
    cplx_t      buf_[];
    longint     buf_base;
    longint     buf_count;
    real        t;
    real        step;
    int         fd_elem;
    // sampling offset change, a ramp from one channel sample over a count
    longint     change_at;
    longint     change_len;
    real        step_from;
    real        step_to;

    function real bessel_i0(real x);
      real sum;
      real term;
      sum = 1.0;
      term = 1.0;
      for (int k = 1; k < 40; k++) begin
        term = term * (x / (2.0 * k)) * (x / (2.0 * k));
        sum += term;
      end
      return sum;
    endfunction

    function new(bol_tb_chan chan_in, real sampling_ppm);
      real tau;
      real w;
      real h;
      real beta;
      real r;
      chan = chan_in;
      beta = 8.0;
      table_ = new[(PHASES + 1) * TAPS];
      for (int p = 0; p <= PHASES; p++) begin
        for (int j = 0; j < TAPS; j++) begin
          tau = real'(j - TAPS / 2 + 1) - real'(p) / PHASES;
          h = (tau == 0.0) ? 1.0 : $sin(PI * tau) / (PI * tau);
          r = tau / (TAPS / 2);
          w = (r * r < 1.0) ? bessel_i0(beta * $sqrt(1.0 - r * r)) / bessel_i0(beta) : 0.0;
          table_[p * TAPS + j] = h * w;
        end
      end
      buf_ = new[256];
      buf_base = 0;
      buf_count = 0;
      t = TAPS;
      step = ELEM_RATE / ADC_RATE * (1.0 + sampling_ppm * 1.0e-6);
      change_at = -1;
    endfunction

    function void change_ppm(longint at, longint len, real sampling_ppm);
      change_at = at;
      change_len = len;
      step_from = step;
      step_to = ELEM_RATE / ADC_RATE * (1.0 + sampling_ppm * 1.0e-6);
    endfunction

    function cplx_t at(longint index);
      return buf_[index % 256];
    endfunction

    function cplx_t next();
      longint n0;
      real    frac;
      real    pos;
      int     p;
      real    a;
      real    c;
      cplx_t  y;
      cplx_t  x;
      if (change_at >= 0 && buf_count >= change_at) begin
        if (buf_count >= change_at + change_len) begin
          step = step_to;
          change_at = -1;
        end else begin
          step = step_from + (step_to - step_from) * real'(buf_count - change_at) / real'(change_len);
        end
      end

      n0 = longint'($floor(t));
      frac = t - real'(n0);
      while (buf_count <= n0 + TAPS / 2) begin
        buf_[buf_count % 256] = chan.next();
        if (fd_elem != 0)
          $fwrite(fd_elem, "%.9f %.9f\n", buf_[buf_count % 256].re, buf_[buf_count % 256].im);
        buf_count++;
      end
      pos = frac * PHASES;
      p = int'($floor(pos));
      a = pos - p;
      y.re = 0.0;
      y.im = 0.0;
      for (int j = 0; j < TAPS; j++) begin
        x = at(n0 - TAPS / 2 + 1 + j);
        c = table_[p * TAPS + j] * (1.0 - a) + table_[(p + 1) * TAPS + j] * a;
        y.re += x.re * c;
        y.im += x.im * c;
      end
      t += step;
      return y;
    endfunction
  endclass

endpackage
