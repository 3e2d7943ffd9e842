// ============================================================================
// lq_tic_defs.vh : Lorca-TIC number formats and pipeline constants
// ============================================================================
// Needs the parameters LANES and SUBADCS of the including module.

// verilog_format: off
// ---------------------------------------------------------------------------
// Samples and codes
// ---------------------------------------------------------------------------
localparam integer LQ_TIC_SAMPLE_W    = 7;
localparam integer LQ_TIC_CODE_W      = 7;
localparam integer LQ_TIC_CODE_MAX    = 63;
localparam integer LQ_TIC_TRIMS       = 3;
localparam integer LQ_TIC_PER_SUB     = LANES / SUBADCS;
localparam integer LQ_TIC_SUB_W       = $clog2(SUBADCS);
localparam integer LQ_TIC_PER_SUB_LOG = $clog2(LQ_TIC_PER_SUB + 1) - 1;
localparam integer LQ_TIC_BUS_W       = SUBADCS * LQ_TIC_CODE_W;

// ---------------------------------------------------------------------------
// Statistics
// ---------------------------------------------------------------------------
// abs(x - x_prev) reaches 127. Window sums of every statistic share one
// width, signed for S1, that holds 2^16 words of N samples.
localparam integer LQ_TIC_ABS_W       = LQ_TIC_SAMPLE_W;
localparam integer LQ_TIC_DIFF_W      = LQ_TIC_SAMPLE_W;
localparam integer LQ_TIC_WORD_SUM_W  = LQ_TIC_SAMPLE_W + 1 + $clog2(LQ_TIC_PER_SUB);
localparam integer LQ_TIC_WINDOW_MIN  = 4;
localparam integer LQ_TIC_WINDOW_MAX  = 16;
localparam integer LQ_TIC_WINDOW_W    = 5;
localparam integer LQ_TIC_STAT_W      = LQ_TIC_WORD_SUM_W + LQ_TIC_WINDOW_MAX;
localparam integer LQ_TIC_SNAP_DELAY  = 5;

// ---------------------------------------------------------------------------
// Estimation
// ---------------------------------------------------------------------------
localparam integer LQ_TIC_MEAN_FRAC   = 8;
localparam integer LQ_TIC_M1_W        = 16;
localparam integer LQ_TIC_M2_W        = 15;
localparam integer LQ_TIC_M3_W        = 16;
localparam integer LQ_TIC_EO_W        = 17;
localparam integer LQ_TIC_EG_W        = 16;
localparam integer LQ_TIC_P_W         = 33;
localparam integer LQ_TIC_ET_W        = 34;
localparam integer LQ_TIC_LOS_W       = 10;
localparam integer LQ_TIC_LOS_SHIFT   = 4;

// ---------------------------------------------------------------------------
// Loops
// ---------------------------------------------------------------------------
localparam integer LQ_TIC_FRAC        = 12;
localparam integer LQ_TIC_ACC_W       = LQ_TIC_CODE_W + LQ_TIC_FRAC;
localparam integer LQ_TIC_ACC_MAX     = LQ_TIC_CODE_MAX << LQ_TIC_FRAC;
localparam integer LQ_TIC_UPD_W       = 21;
localparam integer LQ_TIC_STEP_W      = 4;
localparam integer LQ_TIC_STEP_T_MAX  = 8;
localparam integer LQ_TIC_MAX_STEP_W  = 6;

// ---------------------------------------------------------------------------
// Sequencer
// ---------------------------------------------------------------------------
localparam integer LQ_TIC_UPD_LAT     = 4 * SUBADCS + 16;
localparam integer LQ_TIC_TIMER_W     = $clog2(LQ_TIC_UPD_LAT + 1);
localparam integer LQ_TIC_DECIMATE_W  = 10;
localparam integer LQ_TIC_SETTLE_W    = 8;
localparam integer LQ_TIC_PHASE_WIN_W = 8;
localparam integer LQ_TIC_LOCK_W      = 8;
localparam integer LQ_TIC_COUNT_W     = 32;

localparam [1:0]   LQ_TIC_ST_IDLE     = 2'd0;
localparam [1:0]   LQ_TIC_ST_SETTLE   = 2'd1;
localparam [1:0]   LQ_TIC_ST_COLLECT  = 2'd2;
localparam [1:0]   LQ_TIC_ST_ESTIMATE = 2'd3;

localparam [2:0]   LQ_TIC_PH_IDLE     = 3'd0;
localparam [2:0]   LQ_TIC_PH_OFFSET   = 3'd1;
localparam [2:0]   LQ_TIC_PH_GAIN     = 3'd2;
localparam [2:0]   LQ_TIC_PH_SKEW     = 3'd3;
localparam [2:0]   LQ_TIC_PH_TRACK    = 3'd4;
localparam [2:0]   LQ_TIC_PH_MANUAL   = 3'd5;

// Loop bit order in every loop-enable vector
localparam integer LQ_TIC_LOOP_OFFSET = 0;
localparam integer LQ_TIC_LOOP_GAIN   = 1;
localparam integer LQ_TIC_LOOP_SKEW   = 2;
// verilog_format: on
