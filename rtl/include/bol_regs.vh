// ============================================================================
// bol_regs.vh : register map, configuration and control fields
// ============================================================================
// Included inside module bodies; every name is a localparam.
// The frame configuration vector CFG is the pending registers CFG_R0 to
// CFG_R11 concatenated, register n in bits [32*n+31:32*n]. The control vector
// CTL is the control registers CTL_R0 to CTL_R31 concatenated the same way.
// Each unit uses a subset of these names, so unused ones are not reported.
/* verilator lint_off UNUSEDPARAM */

// ---------------------------------------------------------------------------
// APB address fields
// ---------------------------------------------------------------------------
localparam APB_AW        = 24;
localparam ADR_SEL_LSB   = 21;     // 0..3 channel, 4 global, 7 table broadcast
localparam ADR_TBL_LSB   = 17;     // 0 registers, else table id
localparam [2:0] SEL_GLOBAL = 3'd4;
localparam [2:0] SEL_BCAST  = 3'd7;

// ---------------------------------------------------------------------------
// Global registers, byte offsets
// ---------------------------------------------------------------------------
localparam [11:0] G_ID        = 12'h000;   // RO 0x424F4C44
localparam [11:0] G_PARAM     = 12'h004;   // RO NCH, MAX_FFT_LOG2, ADC_W
localparam [11:0] G_IRQ       = 12'h008;   // RO per-channel pending
localparam [11:0] G_FFT_STAT  = 12'h00C;   // RO deadline misses, drops
localparam [11:0] G_SCRATCH   = 12'h010;   // RW
localparam [31:0] BOL_ID      = 32'h424F_4C44;

// ---------------------------------------------------------------------------
// Capture registers, global block
// ---------------------------------------------------------------------------
localparam [11:0] G_CIR_CTRL  = 12'h020;   // RW arm, mode, channel
localparam [11:0] G_CIR_STAT  = 12'h024;   // RO
localparam [11:0] G_CIR_TAG   = 12'h028;   // RO frame, symbol, size, exponent
localparam [11:0] G_CIR_WOFF  = 12'h02C;   // RO window offset
localparam [11:0] G_CIR_EXP2  = 12'h014;   // RO exponent of the odd MISO job
localparam [11:0] G_CON_CTRL  = 12'h030;   // RW arm, mode, channel, selection
localparam [11:0] G_CON_K0    = 12'h034;   // RW first carrier
localparam [11:0] G_CON_STAT  = 12'h038;   // RO
localparam [11:0] G_CON_TAG   = 12'h03C;   // RO frame, symbol, type

// G_CIR_CTRL and G_CON_CTRL
localparam CAP_ARM_LSB       = 0;      // write 1 arms, 0 disarms, reads armed
localparam CAP_CONT_LSB      = 1;      // 1 = continuous
localparam CAP_CH_LSB        = 2;      // channel, 2 bits
localparam CON_TYPE_LSB      = 4;      // symbol type, 3 bits, 1 to 4
localparam CON_ALL_LSB       = 7;      // 1 = every carrier, 0 = data cells
localparam CON_FRM_LSB       = 8;      // frame to match, 8 bits
localparam CON_SYM_LSB       = 16;     // symbol to match, 12 bits
localparam CON_MFRM_LSB      = 28;     // match the frame
localparam CON_MSYM_LSB      = 29;     // match the symbol
// G_CIR_STAT and G_CON_STAT
localparam CAP_ARMED_LSB     = 0;
localparam CAP_BUSY_LSB      = 1;
localparam CAP_DONE_LSB      = 2;
localparam CAP_CUT_LSB       = 3;      // words dropped, RAM full
localparam CAP_OVW_LSB       = 4;      // a capture started since the last status read
localparam CAP_SEQ_LSB       = 8;      // captures completed, 8 bits
localparam CAP_COUNT_LSB     = 16;     // taps or cells stored, 16 bits
// G_CIR_TAG and G_CON_TAG
localparam CAP_TAG_FRM_LSB   = 0;      // 8 bits
localparam CAP_TAG_SYM_LSB   = 8;      // 12 bits
localparam CIR_TAG_LOG2_LSB  = 20;     // 4 bits, transform size
localparam CIR_TAG_EXP_LSB   = 24;     // 8 bits, signed block exponent
localparam CON_TAG_STYPE_LSB = 20;     // 3 bits

// ---------------------------------------------------------------------------
// Channel frame configuration, pending copy, byte offsets
// ---------------------------------------------------------------------------
localparam [11:0] C_CFG_MODE   = 12'h000;
localparam [11:0] C_CFG_GUARD  = 12'h004;
localparam [11:0] C_CFG_PILOT  = 12'h008;
localparam [11:0] C_CFG_FRAME  = 12'h00C;
localparam [11:0] C_CFG_KTOT   = 12'h010;
localparam [11:0] C_CFG_FEF    = 12'h014;
localparam [11:0] C_CFG_AMP0   = 12'h018;
localparam [11:0] C_CFG_AMP1   = 12'h01C;
localparam [11:0] C_CFG_SEED   = 12'h020;
localparam [11:0] C_CFG_CELLS  = 12'h024;
localparam [11:0] C_CFG_P2     = 12'h028;
localparam [11:0] C_CFG_NOISE  = 12'h02C;
localparam CFG_NREG = 12;
localparam CFG_W    = 32 * CFG_NREG;

// CFG_MODE
localparam CFG_DVBT_LSB      = 0;     // 1 = DVB-T
localparam CFG_LOG2_LSB      = 1;     // FFT size, log2, 10..15
localparam CFG_LOG2_W        = 4;
localparam CFG_EXT_LSB       = 5;     // extended carrier mode
localparam CFG_MISO_LSB      = 6;
localparam CFG_CONST_LSB     = 7;     // 0 QPSK, 1 16QAM, 2 64QAM, 3 256QAM
localparam CFG_CONST_W       = 2;
localparam CFG_CAUSAL_LSB    = 9;     // time filter, 1 = causal
localparam CFG_WBANK_LSB     = 10;    // Wiener bank
localparam CFG_WBANK_W       = 3;
localparam CFG_ALPHA_LSB     = 13;    // causal filter, shift
localparam CFG_ALPHA_W       = 4;
localparam CFG_FC_LSB        = 17;    // frame-closing symbol present
localparam CFG_RT_LSB        = 18;    // reserved tones in use
// CFG_GUARD
localparam CFG_GI_LSB        = 32 * 1 + 0;
localparam CFG_GI_W          = 13;
// CFG_PILOT
localparam CFG_DX_LSB        = 32 * 2 + 0;
localparam CFG_DX_W          = 6;
localparam CFG_DY_LSB        = 32 * 2 + 6;
localparam CFG_DY_W          = 5;
localparam CFG_P2DX_LSB      = 32 * 2 + 11;   // P2 pilot spacing
localparam CFG_P2DX_W        = 4;
// CFG_FRAME
localparam CFG_LDATA_LSB     = 32 * 3 + 0;    // data symbols, closing one included
localparam CFG_LDATA_W       = 12;
localparam CFG_NP2_LSB       = 32 * 3 + 12;   // P2 symbols, 0 to 16
localparam CFG_NP2_W         = 5;
localparam CFG_FEFINT_LSB    = 32 * 3 + 24;   // T2 frames between FEF parts, 0 none
localparam CFG_FEFINT_W      = 8;
// CFG_KTOT
localparam CFG_KTOT_LSB      = 32 * 4 + 0;    // active carriers
localparam CFG_KTOT_W        = 15;
// CFG_FEF
localparam CFG_FEFLEN_LSB    = 32 * 5 + 0;    // FEF part length in samples
localparam CFG_FEFLEN_W      = 24;
// CFG_AMP0, CFG_AMP1, unsigned Q2.14
localparam CFG_ASP_LSB       = 32 * 6 + 0;
localparam CFG_ACP_LSB       = 32 * 6 + 16;
localparam CFG_AP2_LSB       = 32 * 7 + 0;
localparam CFG_AFC_LSB       = 32 * 7 + 16;
localparam CFG_AMP_W         = 16;
// CFG_SEED
localparam CFG_SEED_LSB      = 32 * 8 + 0;    // reference sequence seed
localparam CFG_SEED_W        = 11;
// CFG_CELLS
localparam CFG_CDATA_LSB     = 32 * 9 + 0;    // data cells of a data symbol
localparam CFG_CFC_LSB       = 32 * 9 + 16;   // data cells of the closing symbol
// CFG_P2
localparam CFG_CP2_LSB       = 32 * 10 + 0;   // data cells of a P2 symbol
localparam CFG_CIDX_W        = 15;
// CFG_NOISE, unsigned Q1.15, zero takes the Wiener bank's factor
localparam CFG_NFDATA_LSB    = 32 * 11 + 0;   // data noise factor
localparam CFG_NFP2_LSB      = 32 * 11 + 16;  // P2 noise factor
localparam CFG_NF_W          = 16;

// ---------------------------------------------------------------------------
// Channel control registers, byte offsets
// ---------------------------------------------------------------------------
localparam [11:0] C_CTRL       = 12'h040;  // [0] run, [1] restart W1
localparam [11:0] C_COMMIT     = 12'h044;  // W1 commit, reads pending flag
localparam [11:0] C_NOMF_LO    = 12'h048;
localparam [11:0] C_NOMF_HI    = 12'h04C;
localparam [11:0] C_NOMT_LO    = 12'h050;
localparam [11:0] C_NOMT_HI    = 12'h054;
localparam [11:0] C_P1SP_LO    = 12'h058;
localparam [11:0] C_P1SP_HI    = 12'h05C;
localparam [11:0] C_CPS        = 12'h060;
localparam [11:0] C_AGC        = 12'h064;
localparam [11:0] C_FELOOP     = 12'h068;
localparam [11:0] C_P1DET      = 12'h06C;
localparam [11:0] C_P1DEC      = 12'h070;
localparam [11:0] C_GIHYP0     = 12'h074;  // eight registers to 0x090
localparam [11:0] C_GICFG      = 12'h094;
localparam [11:0] C_WIN        = 12'h098;
localparam [11:0] C_TRK0       = 12'h09C;
localparam [11:0] C_TRK1       = 12'h0A0;
localparam [11:0] C_TOUT       = 12'h0A4;
localparam [11:0] C_LOSS       = 12'h0A8;
localparam [11:0] C_MERCFG     = 12'h0AC;
localparam [11:0] C_EQCFG      = 12'h0B0;
localparam [11:0] C_IRQEN      = 12'h0B4;
localparam [11:0] C_IRQST      = 12'h0B8;  // W1C
localparam [11:0] C_TALIGN     = 12'h0BC;
localparam CTL_BASE = 12'h040;
localparam CTL_NREG = 32;
localparam CTL_W    = 32 * CTL_NREG;

// control vector fields, bit positions in CTL
localparam CTL_RUN_LSB       = 32 * 0 + 0;
localparam CTL_NOMF_LSB      = 32 * 2;        // 48 bits across NOMF_LO, NOMF_HI
localparam CTL_NOMT_LSB      = 32 * 4;        // 48 bits, Farrow step, unsigned Q4.44
localparam CTL_P1SP_LSB      = 32 * 6;        // 48 bits, derotator word of one P1 spacing
localparam CTL_CPS_LSB       = 32 * 8;        // core cycles a sample, Q8.8
localparam CTL_CPS_W         = 16;
localparam CTL_AGC_TGT_LSB   = 32 * 9 + 0;    // target RMS, 16 bits
localparam CTL_AGC_FAST_LSB  = 32 * 9 + 16;   // fast loop shift, 4 bits
localparam CTL_AGC_SLOW_LSB  = 32 * 9 + 20;   // slow loop shift, 4 bits
localparam CTL_DC_SH_LSB     = 32 * 10 + 0;   // 4 bits
localparam CTL_IQ_SH_LSB     = 32 * 10 + 4;   // 4 bits
localparam CTL_IQ_EN_LSB     = 32 * 10 + 8;
localparam CTL_DC_EN_LSB     = 32 * 10 + 9;
localparam CTL_P1THR_LSB     = 32 * 11 + 0;   // detection threshold, U1.15
localparam CTL_P1FRAC_LSB    = 32 * 11 + 16;  // split-peak fraction, U0.8
localparam CTL_P1LIM_LSB     = 32 * 11 + 24;  // bin power limit, U4.4 of the mean
localparam CTL_P1Q_LSB       = 32 * 12 + 0;   // decode quality threshold, 16 bits
localparam CTL_GIHYP_LSB     = 32 * 13;       // eight words {log2[16:13], gi_len[12:0]}
localparam CTL_GIN_LSB       = 32 * 21 + 0;   // hypotheses in use, 4 bits
localparam CTL_GITHR_LSB     = 32 * 21 + 4;   // metric threshold, 12 bits
localparam CTL_GIAVG_LSB     = 32 * 21 + 16;  // quality average, log2 symbols, 4 bits
localparam CTL_WADV_LSB      = 32 * 22 + 0;   // window advance into the guard, 13 bits
localparam CTL_CCEN_LSB      = 32 * 22 + 16;  // centre-carrier correction enable
localparam CTL_CCSH_LSB      = 32 * 22 + 20;  // centre-carrier average shift, 4 bits
localparam CTL_TRK_LSB       = 32 * 23;       // loop gains, see below
localparam CTL_FLL_KP_LSB    = 32 * 23 + 0;   // 5 bits each, right shifts
localparam CTL_FLL_KI_LSB    = 32 * 23 + 5;
localparam CTL_SCO_KP_LSB    = 32 * 23 + 10;
localparam CTL_SCO_KI_LSB    = 32 * 23 + 15;
localparam CTL_CPRNG_LSB     = 32 * 23 + 20;  // CP search range, 0..64, 7 bits
localparam CTL_SH_W          = 5;

localparam CTL_CPDIST_LSB     = 32 * 24 + 0;   // CP slope distance in carriers, 8 bits
localparam CTL_CPCOL_LSB      = 32 * 24 + 8;   // CP collapse threshold, 8 bits
localparam CTL_TOUT_P1_LSB    = 32 * 25 + 0;   // P1 search timeout, 65,536-cycle units
localparam CTL_TOUT_LOCK_LSB  = 32 * 25 + 16;  // lock timeout, 65,536-cycle units
localparam CTL_LOSS_LSB       = 32 * 26 + 0;   // consecutive P1 misses for loss, 8 bits
localparam CTL_MERN_LSB       = 32 * 27 + 0;   // symbols to accumulate, 16 bits
localparam CTL_NVSH_LSB       = 32 * 28 + 0;   // noise averaging shift, 4 bits
localparam CTL_TALIGN_SYM_LSB = 32 * 31 + 0;   // DVB-T alignment, symbol field of a tag
localparam CTL_TALIGN_FRM_LSB = 32 * 31 + 12;  // frame field of the same tag
localparam CTL_TALIGN_POS_LSB = 32 * 31 + 20;  // position in the DVB-T frame, 11 bits
localparam CTL_TALIGN_POS_W   = 11;
localparam CTL_TALIGN_SEQ_LSB = 32 * 31 + 31;  // toggled by every write

// ---------------------------------------------------------------------------
// Channel status, read only
// ---------------------------------------------------------------------------
localparam [11:0] C_ST_STATE   = 12'h0C0;  // ctl state, lock, banks
localparam [11:0] C_ST_EVCNT   = 12'h0E0;  // eight words, two 16-bit counters each
localparam [11:0] C_ST_UNIT    = 12'h100;  // two words a unit, in the order below
localparam ST_ADC   = 0;
localparam ST_RSMP  = 1;
localparam ST_P1    = 2;
localparam ST_GI    = 3;
localparam ST_TRK   = 4;
localparam ST_CHEST = 5;
localparam ST_EQ    = 6;
localparam ST_CTL   = 7;
localparam ST_NUNIT = 8;
/* verilator lint_on UNUSEDPARAM */
