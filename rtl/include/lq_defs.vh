// ============================================================================
// lq_defs.vh : number formats and pipeline constants
// ============================================================================

// verilog_format: off
// ---------------------------------------------------------------------------
// Samples and trims
// ---------------------------------------------------------------------------
localparam integer LQ_ADC_W        = 7;
localparam integer LQ_ADC_MIN      = -64;
localparam integer LQ_ADC_MAX      = 63;
localparam integer LQ_TRIM_W       = 7;
localparam integer LQ_SUBADC       = 16;
localparam integer LQ_SUBADC_W     = 4;

// ---------------------------------------------------------------------------
// FFE
// ---------------------------------------------------------------------------
localparam integer LQ_TAPS         = 15;
localparam integer LQ_TAP_W        = 4;
localparam integer LQ_HIST         = 14;
localparam integer LQ_COEF_W       = 9;
localparam integer LQ_COEF_FRAC    = 7;
localparam integer LQ_COEF_UNITY   = 128;
localparam integer LQ_BOOTH_DIGITS = 5;
localparam integer LQ_SUM_W        = 19;
localparam integer LQ_Z_SHIFT      = 4;
localparam integer LQ_Z_W          = 10;
localparam integer LQ_Z_MIN        = -512;
localparam integer LQ_Z_MAX        = 511;
localparam integer LQ_MAIN_MIN     = 1;
localparam integer LQ_MAIN_MAX     = 4;
localparam integer LQ_MAIN_W       = 3;

// ---------------------------------------------------------------------------
// Decisions, DFE and slicer
// ---------------------------------------------------------------------------
localparam integer LQ_SYM_W        = 2;
localparam integer LQ_LEVELS       = 4;
localparam integer LQ_THR_N        = 3;
localparam integer LQ_H1_W         = 9;
localparam integer LQ_THR_W        = 10;
localparam integer LQ_LVL_W        = 10;
localparam integer LQ_ADJ_W        = 12;
localparam integer LQ_ADJ_N        = LQ_THR_N * LQ_LEVELS;
localparam integer LQ_YHAT_W       = 12;

// ---------------------------------------------------------------------------
// Coefficient sets
// ---------------------------------------------------------------------------
localparam integer LQ_TAG_W        = 2;
localparam integer LQ_COEFS_W      = LQ_TAPS * LQ_COEF_W;
localparam integer LQ_THRS_W       = LQ_THR_N * LQ_THR_W;
localparam integer LQ_ADJS_W       = LQ_ADJ_N * LQ_ADJ_W;

// Set bundle carried with a word past the FFE: {tag, h1, thresholds, adjusted}
localparam integer LQ_SET_ADJ_LSB  = 0;
localparam integer LQ_SET_THR_LSB  = LQ_SET_ADJ_LSB + LQ_ADJS_W;
localparam integer LQ_SET_H1_LSB   = LQ_SET_THR_LSB + LQ_THRS_W;
localparam integer LQ_SET_TAG_LSB  = LQ_SET_H1_LSB + LQ_H1_W;
localparam integer LQ_SET_W        = LQ_SET_TAG_LSB + LQ_TAG_W;

// ---------------------------------------------------------------------------
// Adaptation, timing and monitor
// ---------------------------------------------------------------------------
localparam integer LQ_ACC_W        = 22;
localparam integer LQ_ADAPT_LANES  = 10;
localparam integer LQ_TRACK_DIV    = 64;
localparam integer LQ_PHASE_W      = 7;
localparam integer LQ_PHASE_MID    = 64;
localparam integer LQ_HIST_BINS    = 64;

// ---------------------------------------------------------------------------
// Pipeline depth, port word to port word
// ---------------------------------------------------------------------------
localparam integer LQ_LAT_FFE      = 5;
localparam integer LQ_LAT_DFE      = 8;
localparam integer LQ_LOS_DELAY    = 5;
// verilog_format: on
