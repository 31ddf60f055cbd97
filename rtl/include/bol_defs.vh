// ============================================================================
// bol_defs.vh : shared widths, tags and codes
// ============================================================================
// Included inside module bodies; every name is a localparam.
// Each unit uses a subset of these names, so unused ones are not reported.
/* verilator lint_off UNUSEDPARAM */

// ---------------------------------------------------------------------------
// Data widths
// ---------------------------------------------------------------------------
localparam SMP_W       = 12;   // elementary-rate sample, per part
localparam RING_W      = 24;   // ring word, {q, i}
localparam HB_W        = 16;   // 24 MS/s stream, per part
localparam FFT_W       = 16;   // FFT mantissa, per part
localparam EXP_W       = 6;    // block exponent, signed
localparam CELL_W      = 16;   // equalized cell, per part, Q3.12
localparam CSI_W       = 16;   // CSI, IEEE 754 binary16
localparam SIDX_W      = 32;   // absolute sample index
localparam GAIN_W      = 10;   // tuner gain word, 1/16 dB
localparam FRQ_W       = 48;   // phase accumulators
localparam TRK_FRQ_W   = 48;   // loop corrections into the accumulators
localparam K_W         = 16;   // signed carrier index
localparam CIDX_W      = 15;   // data cell index within a symbol
localparam SYM_W       = 12;   // symbol index within a frame
localparam FRM_W       = 8;    // frame index
localparam GI_LEN_W    = 13;   // guard length in samples
localparam WOFF_W      = 16;   // signed window offset in samples
localparam PH_W        = 16;   // phase, 2*pi = 2^16
localparam BUDGET_W    = 24;   // job budget in core cycles
localparam GEN_W       = 2;    // acquisition generation of a channel
localparam CH_W        = 2;    // channel number

// ---------------------------------------------------------------------------
// Guard correlation beat, {valid, full, hypothesis, sidx, e, im, re}
// ---------------------------------------------------------------------------
localparam GIC_SUM_W     = 40;
localparam GIC_RE_LSB    = 0;
localparam GIC_IM_LSB    = GIC_SUM_W;
localparam GIC_E_LSB     = 2 * GIC_SUM_W;
localparam GIC_SIDX_LSB  = 3 * GIC_SUM_W;
localparam GIC_HYP_LSB   = GIC_SIDX_LSB + SIDX_W;
localparam GIC_HYP_W     = 3;
localparam GIC_FULL_BIT  = GIC_HYP_LSB + GIC_HYP_W;
localparam GIC_VALID_BIT = GIC_FULL_BIT + 1;
localparam GIC_W         = GIC_VALID_BIT + 1;

// ---------------------------------------------------------------------------
// Ring read port
// ---------------------------------------------------------------------------
localparam RING_RD_LAT = 2;    // ring grant to data, cycles
localparam RING_RR_LAT = 6;    // transform grant to data at bol_gi, cycles
localparam RING_RD_N   = 4;    // samples per read

// ---------------------------------------------------------------------------
// Symbol types
// ---------------------------------------------------------------------------
localparam STYPE_W     = 3;
localparam [2:0] STYPE_P1   = 3'd0;
localparam [2:0] STYPE_P2   = 3'd1;
localparam [2:0] STYPE_DATA = 3'd2;
localparam [2:0] STYPE_FC   = 3'd3;
localparam [2:0] STYPE_TDATA = 3'd4;   // DVB-T symbol
localparam [2:0] STYPE_CIR  = 3'd5;
localparam [2:0] STYPE_PROBE = 3'd6;  // P2 window transformed for its impulse response only

// ---------------------------------------------------------------------------
// Job kinds
// ---------------------------------------------------------------------------
localparam KIND_W      = 2;
localparam [1:0] KIND_P1   = 2'd0;
localparam [1:0] KIND_DATA = 2'd1;
localparam [1:0] KIND_CIR  = 2'd2;

// ---------------------------------------------------------------------------
// Carrier classes
// ---------------------------------------------------------------------------
localparam CLS_W       = 3;
localparam [2:0] CLS_DATA  = 3'd0;
localparam [2:0] CLS_SP    = 3'd1;   // scattered pilot
localparam [2:0] CLS_CP    = 3'd2;   // continual pilot
localparam [2:0] CLS_P2P   = 3'd3;   // P2 or frame-closing pilot
localparam [2:0] CLS_TPS   = 3'd4;
localparam [2:0] CLS_RT    = 3'd5;   // reserved tone
localparam [2:0] CLS_NULL  = 3'd6;   // outside the active carriers

// ---------------------------------------------------------------------------
// Job tag, FFT request to unload
// ---------------------------------------------------------------------------
localparam JT_CH_LSB      = 0;
localparam JT_KIND_LSB    = JT_CH_LSB + CH_W;
localparam JT_LOG2_LSB    = JT_KIND_LSB + KIND_W;
localparam JT_FRM_LSB     = JT_LOG2_LSB + 4;
localparam JT_SYM_LSB     = JT_FRM_LSB + FRM_W;
localparam JT_STYPE_LSB   = JT_SYM_LSB + SYM_W;
localparam JT_BANK_LSB    = JT_STYPE_LSB + STYPE_W;
localparam JT_WSTART_LSB  = JT_BANK_LSB + 1;
localparam JT_WOFF_LSB    = JT_WSTART_LSB + SIDX_W;
localparam JT_GI_LSB      = JT_WOFF_LSB + WOFF_W;
localparam JT_DISC_LSB    = JT_GI_LSB + GI_LEN_W;
localparam JT_FRAC_LSB    = JT_DISC_LSB + 1;
localparam JT_BUDGET_LSB  = JT_FRAC_LSB + PH_W;
localparam JT_GEN_LSB     = JT_BUDGET_LSB + BUDGET_W;
localparam JT_BIN0_LSB    = JT_GEN_LSB + GEN_W;        // first bin to unload, mod N
localparam JT_NOUT_LSB    = JT_BIN0_LSB + 16;          // bins to unload
localparam JT_K0_LSB      = JT_NOUT_LSB + 16;          // signed label of the first bin
localparam JT_NOPHASE_LSB = JT_K0_LSB + K_W;           // DVB-T pilot phase not confirmed
localparam JT_W           = JT_NOPHASE_LSB + 1;

// ---------------------------------------------------------------------------
// Output stream fields
// ---------------------------------------------------------------------------
localparam OUT_DATA_W    = 48;
localparam OUT_I_LSB     = 0;
localparam OUT_Q_LSB     = 16;
localparam OUT_CSI_LSB   = 32;
localparam OUT_USER_W    = 48;
localparam OU_CIDX_LSB   = 0;
localparam OU_SYM_LSB    = OU_CIDX_LSB + CIDX_W;
localparam OU_STYPE_LSB  = OU_SYM_LSB + SYM_W;
localparam OU_FRM_LSB    = OU_STYPE_LSB + STYPE_W;
localparam OU_DISC_LSB   = OU_FRM_LSB + FRM_W;
localparam OU_MISO_LSB   = OU_DISC_LSB + 1;
localparam OU_INVALID_LSB = OU_MISO_LSB + 1;
localparam OU_SPLIT_LSB  = OU_INVALID_LSB + 1;

// ---------------------------------------------------------------------------
// Channel events, one pulse bit each
// ---------------------------------------------------------------------------
localparam EV_W           = 16;
localparam EV_P1_FOUND    = 0;
localparam EV_P1_MISS     = 1;
localparam EV_GI_FOUND    = 2;
localparam EV_LOCK        = 3;
localparam EV_LOSS        = 4;
localparam EV_TIMEOUT     = 5;
localparam EV_FEF         = 6;
localparam EV_OVERRUN     = 7;
localparam EV_DEADLINE    = 8;
localparam EV_DISCONT     = 9;
localparam EV_FIFO_OVF    = 10;
localparam EV_P1_BAD      = 11;
localparam EV_CFG_LOAD    = 12;
localparam EV_CP_FOUND    = 13;
localparam EV_L1_READY    = 14;
localparam EV_SIG_LOSS    = 15;

// ---------------------------------------------------------------------------
// Table bus
// ---------------------------------------------------------------------------
localparam TBL_ID_W      = 4;
localparam TBL_ADDR_W    = 15;
localparam [3:0] TBL_P1_MAP   = 4'd1;   // P1 carrier bitmap, 32 words
localparam [3:0] TBL_S12      = 4'd2;   // S1 and S2 patterns, 144 words
localparam [3:0] TBL_P1_SCR   = 4'd3;   // P1 scrambling sequence, 12 words
localparam [3:0] TBL_CFLAG    = 4'd4;   // carrier flags, 8 carriers a word
localparam [3:0] TBL_PN       = 4'd5;   // frame pilot signs, 128 words
localparam [3:0] TBL_WIENER   = 4'd6;   // Wiener banks, 2048 words
localparam [3:0] TBL_CHFILT   = 4'd7;   // channel filter, 32 words
localparam [3:0] TBL_MER      = 4'd8;   // MER accumulators, read only
localparam [3:0] TBL_CIR_CAP  = 4'd9;   // impulse response capture, reserved
localparam [3:0] TBL_CON_CAP  = 4'd10;  // constellation capture, reserved
localparam [3:0] TBL_CPL      = 4'd11;  // continual-pilot lists, one a bank
localparam TBL_WAIT_MAX  = 64;          // cycles an access may wait

// carrier flag bits, four per carrier
localparam CF_RT  = 1;
localparam CF_TPS = 2;

// continual-pilot list entry
localparam CPL_W       = 16;
localparam CPL_END_BIT = 15;

// ---------------------------------------------------------------------------
// Unit status words
// ---------------------------------------------------------------------------
localparam STAT_W = 64;
/* verilator lint_on UNUSEDPARAM */
