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
localparam integer LQ_AMPL_LANES   = 16;
localparam integer LQ_AMPL_WORDS_W = 10;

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
localparam integer LQ_H1_FRAC      = 2;
localparam integer LQ_H1_W         = 9 + LQ_H1_FRAC;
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

// h1 offsets in z LSBs: ceil(h1), floor(h1), ceil(3 h1), floor(3 h1)
localparam integer LQ_OFF_UP_ONCE     = 0;
localparam integer LQ_OFF_DOWN_ONCE   = 1;
localparam integer LQ_OFF_UP_THRICE   = 2;
localparam integer LQ_OFF_DOWN_THRICE = 3;
localparam integer LQ_OFF_N           = 4;
localparam integer LQ_OFFS_W          = LQ_OFF_N * LQ_ADJ_W;

// Set bundle carried with a word past the FFE:
// {tag, h1, offsets, thresholds, adjusted}
localparam integer LQ_SET_ADJ_LSB  = 0;
localparam integer LQ_SET_THR_LSB  = LQ_SET_ADJ_LSB + LQ_ADJS_W;
localparam integer LQ_SET_OFF_LSB  = LQ_SET_THR_LSB + LQ_THRS_W;
localparam integer LQ_SET_H1_LSB   = LQ_SET_OFF_LSB + LQ_OFFS_W;
localparam integer LQ_SET_TAG_LSB  = LQ_SET_H1_LSB + LQ_H1_W;
localparam integer LQ_SET_W        = LQ_SET_TAG_LSB + LQ_TAG_W;

// ---------------------------------------------------------------------------
// Adaptation, timing and monitor
// ---------------------------------------------------------------------------
localparam integer LQ_ACC_W        = 22;
localparam integer LQ_COEF_FRAC_ACC = LQ_ACC_W - LQ_COEF_W;
localparam integer LQ_LVL_FRAC_ACC = LQ_ACC_W - LQ_LVL_W;
localparam integer LQ_LEVELS_W     = LQ_LEVELS * LQ_LVL_W;
localparam integer LQ_ADAPT_LANES  = 10;
localparam integer LQ_TRACK_DIV    = 64;
localparam integer LQ_TRACK_DIV_W  = 6;
localparam integer LQ_GRAD_W       = 11;
localparam integer LQ_TED_W        = 15;
localparam integer LQ_PHASE_W      = 7;
localparam integer LQ_PHASE_MID    = 64;
localparam integer LQ_PHASE_FRAC   = 12;
localparam integer LQ_PHASE_ACC_W  = LQ_PHASE_W + LQ_PHASE_FRAC;
localparam integer LQ_INTEG_W      = 32;
localparam integer LQ_HIST_BINS    = 64;
localparam integer LQ_HIST_BIN_W   = 16;
localparam integer LQ_ERRPOW_W     = 48;
localparam integer LQ_ERRCNT_W     = 20;
localparam integer LQ_PRBS_ERR_W   = 64;
localparam integer LQ_PRBS_LOCK_RUN = 4;

// Sequencer steps
localparam [2:0]   LQ_SEQ_IDLE     = 3'd0;
localparam [2:0]   LQ_SEQ_OFFSET   = 3'd1;
localparam [2:0]   LQ_SEQ_TIMING   = 3'd2;
localparam [2:0]   LQ_SEQ_FFE      = 3'd3;
localparam [2:0]   LQ_SEQ_DFE      = 3'd4;
localparam [2:0]   LQ_SEQ_TRACK    = 3'd5;
localparam integer LQ_SEQ_STEP_W   = 3;
localparam integer LQ_SEQ_DONE_W   = 4;

// ---------------------------------------------------------------------------
// Pipeline depth, port word to port word
// ---------------------------------------------------------------------------
localparam integer LQ_LAT_FFE      = 5;
localparam integer LQ_LAT_DFE      = 8;
localparam integer LQ_LOS_DELAY    = 5;

// Decision-stage output, adaptation update and monitor delays from the port
localparam integer LQ_ERR_FFE      = 4;
localparam integer LQ_ERR_DFE      = 7;
localparam integer LQ_UPDATE_DELAY = 2;
localparam integer LQ_PRBS_DELAY   = 4;
// verilog_format: on
