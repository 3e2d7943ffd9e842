// ============================================================================
// lq_regmap.vh : APB register map, fields and reset values
// ============================================================================

// verilog_format: off
localparam integer LQ_ADDR_W             = 12;
localparam integer LQ_DATA_W             = 32;

// ---------------------------------------------------------------------------
// Identification and control
// ---------------------------------------------------------------------------
localparam [11:0]  LQ_REG_ID             = 12'h000;
localparam [11:0]  LQ_REG_CONFIG         = 12'h004;
localparam [11:0]  LQ_REG_CTRL           = 12'h008;
localparam [11:0]  LQ_REG_CMD            = 12'h00C;
localparam [11:0]  LQ_REG_IRQ_STATUS     = 12'h010;
localparam [11:0]  LQ_REG_IRQ_ENABLE     = 12'h014;
localparam [11:0]  LQ_REG_STATUS         = 12'h018;

localparam [31:0]  LQ_ID_VALUE           = 32'h4C51_4551;
localparam integer LQ_VERSION_MAJOR      = 1;
localparam integer LQ_VERSION_MINOR      = 1;

// CONFIG fields
localparam integer LQ_CONFIG_DFE         = 0;
localparam integer LQ_CONFIG_LANES_LSB   = 8;
localparam integer LQ_CONFIG_MINOR_LSB   = 16;
localparam integer LQ_CONFIG_MAJOR_LSB   = 24;

// CTRL fields
localparam integer LQ_CTRL_DP_RESET      = 0;

// CMD fields, self-clearing
localparam integer LQ_CMD_COMMIT         = 0;
localparam integer LQ_CMD_SAT_CLEAR      = 1;
localparam integer LQ_CMD_CAL_START      = 2;
localparam integer LQ_CMD_GATE_CLEAR     = 3;
localparam integer LQ_CMD_PRBS_CLEAR     = 4;
localparam integer LQ_CMD_SEQ_START      = 5;
localparam [31:0]  LQ_CMD_MASK           = 32'h0000_003F;

// IRQ_STATUS and IRQ_ENABLE fields
localparam integer LQ_IRQ_LOS_SET        = 0;
localparam integer LQ_IRQ_LOS_CLEAR      = 1;
localparam integer LQ_IRQ_SAT            = 2;
localparam integer LQ_IRQ_CAL_DONE       = 3;
localparam integer LQ_IRQ_PHASE_RAIL     = 4;
localparam integer LQ_IRQ_SEQ_DONE       = 5;
localparam integer LQ_IRQ_PRBS_ERR       = 6;
localparam integer LQ_IRQ_N              = 7;
localparam [6:0]   LQ_IRQ_MASK           = 7'h7F;

// STATUS fields
localparam integer LQ_STATUS_LOS         = 0;
localparam integer LQ_STATUS_CAL_BUSY    = 1;
localparam integer LQ_STATUS_DP_RESET    = 2;
localparam integer LQ_STATUS_PENDING     = 3;
localparam integer LQ_STATUS_TAG_LSB     = 4;
localparam integer LQ_STATUS_ADAPT_RUN   = 6;
localparam integer LQ_STATUS_TIMING_RUN  = 7;

// ---------------------------------------------------------------------------
// Ingress
// ---------------------------------------------------------------------------
localparam [11:0]  LQ_REG_TRIM0          = 12'h040;
localparam [11:0]  LQ_REG_TRIM1          = 12'h044;
localparam [11:0]  LQ_REG_TRIM2          = 12'h048;
localparam [11:0]  LQ_REG_TRIM3          = 12'h04C;
localparam [11:0]  LQ_REG_SAT_COUNT      = 12'h050;
localparam [11:0]  LQ_REG_LOS_LEVEL      = 12'h054;
localparam [11:0]  LQ_REG_LOS_WINDOW     = 12'h058;
localparam [11:0]  LQ_REG_LOS_ON         = 12'h05C;
localparam [11:0]  LQ_REG_LOS_OFF        = 12'h060;
localparam [11:0]  LQ_REG_CAL_WORDS      = 12'h064;
localparam [11:0]  LQ_REG_CAL_SHIFT      = 12'h068;
localparam [11:0]  LQ_REG_CAL_AMPL       = 12'h06C;

localparam integer LQ_LOS_LEVEL_W        = 6;
localparam integer LQ_LOS_WINDOW_W       = 16;
localparam integer LQ_LOS_COUNT_W        = 24;
localparam integer LQ_CAL_WORDS_W        = 24;
localparam integer LQ_CAL_SHIFT_W        = 4;
localparam integer LQ_CAL_SHIFT_MAX      = 14;

localparam integer LQ_LOS_LEVEL_RESET    = 8;
localparam integer LQ_LOS_WINDOW_RESET   = 64;
localparam integer LQ_LOS_ON_PER_LANE    = 4;
localparam integer LQ_LOS_OFF_PER_LANE   = 16;
localparam integer LQ_CAL_WORDS_RESET    = 2048;
localparam integer LQ_CAL_SHIFT_RESET    = 14;
// CAL_AMPL fields
localparam integer LQ_CAL_AMPL_W         = 9;
localparam integer LQ_CAL_AMPL_VALID     = 16;

// ---------------------------------------------------------------------------
// Coefficient sets
// ---------------------------------------------------------------------------
localparam [11:0]  LQ_REG_SHADOW_C0      = 12'h100;
localparam [11:0]  LQ_REG_SHADOW_H1      = 12'h140;
localparam [11:0]  LQ_REG_SHADOW_T0      = 12'h144;
localparam [11:0]  LQ_REG_MAIN_POS       = 12'h150;
localparam [11:0]  LQ_REG_GATE_THRESH    = 12'h154;
localparam [11:0]  LQ_REG_GATE_CTRL      = 12'h158;
localparam [11:0]  LQ_REG_THRESH_INIT0   = 12'h15C;
localparam [11:0]  LQ_REG_ACTIVE_C0      = 12'h180;
localparam [11:0]  LQ_REG_ACTIVE_H1      = 12'h1C0;
localparam [11:0]  LQ_REG_ACTIVE_T0      = 12'h1C4;
localparam [11:0]  LQ_REG_ACTIVE_GATED   = 12'h1D0;
localparam [11:0]  LQ_REG_SHADOW_GATED   = 12'h1D4;
localparam [11:0]  LQ_REG_COMMIT_COUNT   = 12'h1D8;

// SHADOW_H1 and ACTIVE_H1 hold h1 with LQ_H1_FIELD_FRAC fractional bits
localparam integer LQ_H1_FIELD_W         = 11;
localparam integer LQ_H1_FIELD_FRAC      = 2;

localparam integer LQ_GATE_THRESH_W      = 8;
localparam integer LQ_GATE_CTRL_EN       = 0;

localparam integer LQ_MAIN_POS_RESET     = 2;
localparam integer LQ_GATE_THRESH_RESET  = 2;
localparam integer LQ_GATE_CTRL_RESET    = 1;
localparam integer LQ_THRESH_INIT0_RESET = -200;
localparam integer LQ_THRESH_INIT1_RESET = 0;
localparam integer LQ_THRESH_INIT2_RESET = 200;

// ---------------------------------------------------------------------------
// Adaptation
// ---------------------------------------------------------------------------
localparam [11:0]  LQ_REG_ADAPT_CTRL     = 12'h200;
localparam [11:0]  LQ_REG_STEP_ACQ       = 12'h204;
localparam [11:0]  LQ_REG_STEP_TRK       = 12'h208;
localparam [11:0]  LQ_REG_COMMIT_INTVL   = 12'h20C;
localparam [11:0]  LQ_REG_LEVEL_INIT0    = 12'h210;
localparam [11:0]  LQ_REG_LEVEL0         = 12'h220;
localparam [11:0]  LQ_REG_GATE_PERIOD    = 12'h230;
localparam [11:0]  LQ_REG_GATE_LENGTH    = 12'h234;
localparam [11:0]  LQ_REG_UPDATE_COUNT   = 12'h238;
localparam [11:0]  LQ_REG_ADAPT_STATUS   = 12'h23C;

// ADAPT_CTRL fields
localparam integer LQ_ADAPT_CTRL_RUN     = 0;
localparam integer LQ_ADAPT_CTRL_TRACK   = 1;
localparam integer LQ_ADAPT_CTRL_FREEZE  = 2;
localparam integer LQ_ADAPT_CTRL_FFE     = 4;
localparam integer LQ_ADAPT_CTRL_H1      = 5;
localparam integer LQ_ADAPT_CTRL_LEVEL   = 6;
localparam integer LQ_ADAPT_CTRL_SEED    = 7;

// STEP_ACQ and STEP_TRK fields, one left shift per group
localparam integer LQ_STEP_W             = 4;
localparam integer LQ_STEP_FFE_LSB       = 0;
localparam integer LQ_STEP_H1_LSB        = 4;
localparam integer LQ_STEP_LEVEL_LSB     = 8;
localparam integer LQ_STEP_THRESH_LSB    = 12;

// ADAPT_STATUS fields
localparam integer LQ_ADAPT_STATUS_ACQ_DONE = 0;
localparam integer LQ_ADAPT_STATUS_RELEASE  = 1;

localparam integer LQ_INTVL_W            = 16;

localparam [31:0]  LQ_ADAPT_CTRL_RESET   = 32'h0000_00F0;
localparam [31:0]  LQ_STEP_ACQ_RESET     = 32'h0000_8872;
localparam [31:0]  LQ_STEP_TRK_RESET     = 32'h0000_6651;
localparam integer LQ_COMMIT_INTVL_RESET = 4;
localparam integer LQ_GATE_PERIOD_RESET  = 256;
localparam integer LQ_GATE_LENGTH_RESET  = 256;
localparam integer LQ_LEVEL_INIT0_RESET  = -300;
localparam integer LQ_LEVEL_INIT1_RESET  = -100;
localparam integer LQ_LEVEL_INIT2_RESET  = 100;
localparam integer LQ_LEVEL_INIT3_RESET  = 300;

// ---------------------------------------------------------------------------
// Timing recovery
// ---------------------------------------------------------------------------
localparam [11:0]  LQ_REG_TIMING_CTRL    = 12'h280;
localparam [11:0]  LQ_REG_TIMING_GAIN    = 12'h284;
localparam [11:0]  LQ_REG_PHASE_STEP     = 12'h288;
localparam [11:0]  LQ_REG_PHASE_CODE     = 12'h28C;
localparam [11:0]  LQ_REG_TIMING_STATUS  = 12'h290;
localparam [11:0]  LQ_REG_TIMING_INTEG   = 12'h294;
localparam [11:0]  LQ_REG_TIMING_BIAS    = 12'h298;
localparam integer LQ_TIMING_BIAS_W      = 12;

// TIMING_CTRL fields
localparam integer LQ_TIMING_CTRL_RUN    = 0;
localparam integer LQ_TIMING_CTRL_HOLD   = 1;

// TIMING_GAIN fields, right shifts of the detector output
localparam integer LQ_GAIN_W             = 4;
localparam integer LQ_GAIN_KP_ACQ_LSB    = 0;
localparam integer LQ_GAIN_KI_ACQ_LSB    = 4;
localparam integer LQ_GAIN_KP_TRK_LSB    = 8;
localparam integer LQ_GAIN_KI_TRK_LSB    = 12;

// TIMING_STATUS fields, write one to clear
localparam integer LQ_TIMING_RAIL_LOW    = 0;
localparam integer LQ_TIMING_RAIL_HIGH   = 1;

localparam integer LQ_PHASE_STEP_W       = 4;

localparam [31:0]  LQ_TIMING_GAIN_RESET  = 32'h0000_E3C2;
localparam integer LQ_PHASE_STEP_RESET   = 1;

// ---------------------------------------------------------------------------
// Monitor
// ---------------------------------------------------------------------------
localparam [11:0]  LQ_REG_MON_CTRL       = 12'h300;
localparam [11:0]  LQ_REG_MON_WINDOW     = 12'h304;
localparam [11:0]  LQ_REG_ERRPOW0_LO     = 12'h308;
localparam [11:0]  LQ_REG_ERRCNT0        = 12'h328;
localparam [11:0]  LQ_REG_MON_COUNT      = 12'h338;
localparam [11:0]  LQ_REG_PRBS_CTRL      = 12'h340;
localparam [11:0]  LQ_REG_PRBS_STATUS    = 12'h344;
localparam [11:0]  LQ_REG_PRBS_ERR_LO    = 12'h348;
localparam [11:0]  LQ_REG_PRBS_ERR_HI    = 12'h34C;
localparam [11:0]  LQ_REG_HIST0          = 12'h400;

// ERRPOW registers are LO, HI pairs, one pair per level
localparam integer LQ_ERRPOW_STRIDE      = 8;

localparam integer LQ_MON_CTRL_EN        = 0;
localparam integer LQ_PRBS_CTRL_EN       = 0;
localparam integer LQ_PRBS_STATUS_LOCK   = 0;

localparam integer LQ_MON_WINDOW_W       = 20;
localparam integer LQ_MON_WINDOW_RESET   = 4096;

// ---------------------------------------------------------------------------
// Sequencer
// ---------------------------------------------------------------------------
localparam [11:0]  LQ_REG_SEQ_CTRL       = 12'h380;
localparam [11:0]  LQ_REG_SEQ_STATE      = 12'h384;
localparam [11:0]  LQ_REG_SEQ_LEN_OFFSET = 12'h388;
localparam [11:0]  LQ_REG_SEQ_LEN_TIMING = 12'h38C;
localparam [11:0]  LQ_REG_SEQ_LEN_FFE    = 12'h390;
localparam [11:0]  LQ_REG_SEQ_LEN_DFE    = 12'h394;

// SEQ_CTRL fields
localparam integer LQ_SEQ_CTRL_EN        = 0;
localparam integer LQ_SEQ_CTRL_AUTO      = 1;

// SEQ_STATE fields
localparam integer LQ_SEQ_STATE_STEP_LSB = 0;
localparam integer LQ_SEQ_STATE_DONE_LSB = 8;
localparam integer LQ_SEQ_STATE_FROZEN   = 16;

localparam integer LQ_SEQ_LEN_W          = 24;

localparam integer LQ_SEQ_LEN_OFFSET_RESET = 256;
localparam integer LQ_SEQ_LEN_TIMING_RESET = 256;
localparam integer LQ_SEQ_LEN_FFE_RESET    = 8192;
localparam integer LQ_SEQ_LEN_DFE_RESET    = 2048;
// verilog_format: on
