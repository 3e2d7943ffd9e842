// ============================================================================
// lq_sd_defs.vh : Lorca-SD number formats and pipeline constants
// ============================================================================
// Needs the parameters LANES, BLOCK and ADAPT_LANES of the including module.

// verilog_format: off
// ---------------------------------------------------------------------------
// Samples, symbols and references
// ---------------------------------------------------------------------------
localparam integer LQ_SD_SAMPLE_W   = 8;
localparam integer LQ_SD_SYM_W      = 2;
localparam integer LQ_SD_STATES     = 4;
localparam integer LQ_SD_REFS       = 16;
localparam integer LQ_SD_REF_W      = 8;
localparam integer LQ_SD_REFS_W     = LQ_SD_REFS * LQ_SD_REF_W;
localparam integer LQ_SD_TAG_W      = 2;
localparam integer LQ_SD_UNIT_W     = 5;
localparam integer LQ_SD_UNIT_MAX   = 21;
localparam integer LQ_SD_UNIT_RESET = 16;

// ---------------------------------------------------------------------------
// Branch metrics and span matrices
// ---------------------------------------------------------------------------
// A span of 2^l steps has metrics of LQ_SD_BM_W + l bits and survivors of
// 2^l - 1 symbols; entry [s][e] sits at index 4s + e.
localparam integer LQ_SD_DIFF_W     = LQ_SD_SAMPLE_W + 1;
localparam integer LQ_SD_BM_W       = 7;
localparam integer LQ_SD_BM_SHIFT   = 4;
localparam integer LQ_SD_BM_MAX     = (1 << LQ_SD_BM_W) - 1;
localparam integer LQ_SD_ENTRIES    = LQ_SD_STATES * LQ_SD_STATES;
localparam integer LQ_SD_HALF       = BLOCK / 2;
localparam integer LQ_SD_LEVELS     = $clog2(LQ_SD_HALF);
localparam integer LQ_SD_HALVES     = 2 * LANES / BLOCK;
localparam integer LQ_SD_BLOCKS     = LANES / BLOCK;
localparam integer LQ_SD_HM_W       = LQ_SD_BM_W + LQ_SD_LEVELS;
localparam integer LQ_SD_HS_W       = LQ_SD_SYM_W * (LQ_SD_HALF - 1);
localparam integer LQ_SD_FOLD_W     = LQ_SD_HM_W + 1;
localparam integer LQ_SD_COST_W     = LQ_SD_HM_W + 2;

// ---------------------------------------------------------------------------
// Adaptation
// ---------------------------------------------------------------------------
localparam integer LQ_SD_ACC_W      = 20;
localparam integer LQ_SD_ACC_FRAC   = LQ_SD_ACC_W - LQ_SD_REF_W;
localparam integer LQ_SD_STEP_W     = 4;
localparam integer LQ_SD_STEP_MAX   = 11;
localparam integer LQ_SD_STRIDE     = LANES / ADAPT_LANES;
localparam integer LQ_SD_ROT_W      = (LQ_SD_STRIDE > 1) ? $clog2(LQ_SD_STRIDE) : 1;
localparam integer LQ_SD_ERR_W      = LQ_SD_SAMPLE_W + 1;
localparam integer LQ_SD_GRAD_W     = $clog2(ADAPT_LANES + 1) + 1;
localparam integer LQ_SD_TRACK_DIV  = 64;
localparam integer LQ_SD_TRACK_W    = 6;
localparam integer LQ_SD_INTVL_W    = 16;
localparam integer LQ_SD_DRAIN      = 16;
localparam integer LQ_SD_COUNT_W    = 32;

// ---------------------------------------------------------------------------
// Monitor
// ---------------------------------------------------------------------------
localparam integer LQ_SD_SQ_W       = 2 * LQ_SD_SAMPLE_W;
localparam integer LQ_SD_ERRPOW_W   = 48;
localparam integer LQ_SD_WINDOW_W   = 5;
localparam integer LQ_SD_WINDOW_MAX = 24;
localparam integer LQ_SD_WINCNT_W   = 16;

// ---------------------------------------------------------------------------
// Pipeline, port word to port word
// ---------------------------------------------------------------------------
// I1, M1, T1..T(levels), F1, F2, C1, O1
localparam integer LQ_SD_LATENCY    = 6 + LQ_SD_LEVELS;
localparam integer LQ_SD_UPD_DELAY  = LQ_SD_LATENCY + 3;
localparam integer LQ_SD_MON_DELAY  = LQ_SD_LATENCY + 4;
// verilog_format: on
