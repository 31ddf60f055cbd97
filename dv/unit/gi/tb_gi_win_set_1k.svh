// ============================================================================
// tb_gi_win_set_1k.svh : 1K settings of the window testbenches
// ============================================================================
  `include "bol_defs.vh"
  `include "bol_regs.vh"

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam MAX_FFT_LOG2 = 13;
  localparam LOG2 = 10;
  localparam G = 64;
  localparam WADV = 32;
  localparam CPS = 16'h2200;
  localparam KTOT = 853;
  localparam NP2 = 2;
  localparam LDATA = 6;
  localparam STEP_CYC = 5;
  localparam WATCHDOG = 3_000_000;
  localparam MAXJ = 256;

  // P1 detector latencies from the P1 start, in samples
  localparam DET_LAT = 4790;
  localparam DEC_LAT = DET_LAT + 1867;
