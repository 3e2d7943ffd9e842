// ============================================================================
// lq_tic_regmap.vh : Lorca-TIC APB register map, fields and resets
// ============================================================================

// verilog_format: off
localparam integer LQ_TIC_ADDR_W              = 12;
localparam integer LQ_TIC_DATA_W              = 32;

// ---------------------------------------------------------------------------
// Identification, control and interrupts
// ---------------------------------------------------------------------------
localparam [11:0]  LQ_TIC_REG_ID              = 12'h000;
localparam [11:0]  LQ_TIC_REG_VERSION         = 12'h004;
localparam [11:0]  LQ_TIC_REG_CONFIG          = 12'h008;
localparam [11:0]  LQ_TIC_REG_CTRL            = 12'h00C;
localparam [11:0]  LQ_TIC_REG_STATUS          = 12'h010;
localparam [11:0]  LQ_TIC_REG_INT_STATUS      = 12'h014;
localparam [11:0]  LQ_TIC_REG_INT_ENABLE      = 12'h018;

localparam [31:0]  LQ_TIC_ID_VALUE            = 32'h4C51_5443;
localparam integer LQ_TIC_VERSION_MAJOR       = 1;
localparam integer LQ_TIC_VERSION_MINOR       = 0;

// VERSION fields
localparam integer LQ_TIC_VERSION_MINOR_LSB   = 0;
localparam integer LQ_TIC_VERSION_MAJOR_LSB   = 8;

// CONFIG fields
localparam integer LQ_TIC_CONFIG_SUBADCS_LSB  = 0;
localparam integer LQ_TIC_CONFIG_LANES_LSB    = 16;

// CTRL fields
localparam integer LQ_TIC_CTRL_SOFT_RESET     = 0;
localparam integer LQ_TIC_CTRL_RUN            = 1;
localparam integer LQ_TIC_CTRL_MANUAL         = 2;
localparam integer LQ_TIC_CTRL_LOOP_OFFSET    = 4;
localparam integer LQ_TIC_CTRL_LOOP_GAIN      = 5;
localparam integer LQ_TIC_CTRL_LOOP_SKEW      = 6;
localparam integer LQ_TIC_CTRL_MANUAL_TRACK   = 7;
localparam [31:0]  LQ_TIC_CTRL_MODE_MASK      = 32'h0000_00F4;
localparam [31:0]  LQ_TIC_CTRL_RESET          = 32'h0000_0002;

// STATUS fields
localparam integer LQ_TIC_STATUS_SOFT_RESET   = 0;
localparam integer LQ_TIC_STATUS_LOCK         = 1;
localparam integer LQ_TIC_STATUS_LOW_SIGNAL   = 2;
localparam integer LQ_TIC_STATUS_STATE_LSB    = 4;
localparam integer LQ_TIC_STATUS_PHASE_LSB    = 8;

// INT_STATUS and INT_ENABLE fields
localparam integer LQ_TIC_INT_TRACK           = 0;
localparam integer LQ_TIC_INT_LOCK            = 1;
localparam integer LQ_TIC_INT_LOW_SIGNAL      = 2;
localparam integer LQ_TIC_INT_RAIL_OFFSET     = 3;
localparam integer LQ_TIC_INT_RAIL_GAIN       = 4;
localparam integer LQ_TIC_INT_RAIL_SKEW       = 5;
localparam integer LQ_TIC_INT_N               = 6;

// ---------------------------------------------------------------------------
// Windows, sequencer and loop settings
// ---------------------------------------------------------------------------
localparam [11:0]  LQ_TIC_REG_WINDOW          = 12'h020;
localparam [11:0]  LQ_TIC_REG_DECIMATE        = 12'h024;
localparam [11:0]  LQ_TIC_REG_SETTLE          = 12'h028;
localparam [11:0]  LQ_TIC_REG_PHASE_WINDOWS   = 12'h02C;
localparam [11:0]  LQ_TIC_REG_STEP_ACQ        = 12'h030;
localparam [11:0]  LQ_TIC_REG_STEP_TRK        = 12'h034;
localparam [11:0]  LQ_TIC_REG_MAX_STEP        = 12'h038;
localparam [11:0]  LQ_TIC_REG_LOS_LEVEL       = 12'h03C;
localparam [11:0]  LQ_TIC_REG_LOCK_WINDOWS    = 12'h040;
localparam [11:0]  LQ_TIC_REG_SNAPSHOTS       = 12'h044;
localparam [11:0]  LQ_TIC_REG_UPDATES         = 12'h048;

// PHASE_WINDOWS fields
localparam integer LQ_TIC_PHASE_OFFSET_LSB    = 0;
localparam integer LQ_TIC_PHASE_GAIN_LSB      = 8;
localparam integer LQ_TIC_PHASE_SKEW_LSB      = 16;

// STEP_ACQ and STEP_TRK fields
localparam integer LQ_TIC_STEP_OFFSET_LSB     = 0;
localparam integer LQ_TIC_STEP_GAIN_LSB       = 4;
localparam integer LQ_TIC_STEP_SKEW_LSB       = 8;

localparam integer LQ_TIC_WINDOW_RESET        = 7;
localparam integer LQ_TIC_DECIMATE_RESET      = 64;
localparam integer LQ_TIC_SETTLE_RESET        = 64;
localparam [31:0]  LQ_TIC_PHASE_WINDOWS_RESET = 32'h00FF_2010;
localparam [31:0]  LQ_TIC_STEP_ACQ_RESET      = 32'h0000_0156;
localparam [31:0]  LQ_TIC_STEP_TRK_RESET      = 32'h0000_0478;
localparam integer LQ_TIC_MAX_STEP_RESET      = 8;
localparam integer LQ_TIC_LOS_LEVEL_RESET     = 64;
localparam integer LQ_TIC_LOCK_WINDOWS_RESET  = 4;

// ---------------------------------------------------------------------------
// Codes and snapshot, entry k at base + 4k
// ---------------------------------------------------------------------------
localparam [11:0]  LQ_TIC_REG_CODE_OFFSET0    = 12'h100;
localparam [11:0]  LQ_TIC_REG_CODE_GAIN0      = 12'h140;
localparam [11:0]  LQ_TIC_REG_CODE_SKEW0      = 12'h180;
localparam [11:0]  LQ_TIC_REG_STAT_S10        = 12'h200;
localparam [11:0]  LQ_TIC_REG_STAT_S20        = 12'h240;
localparam [11:0]  LQ_TIC_REG_STAT_S30        = 12'h280;
localparam [11:0]  LQ_TIC_REG_STAT_FS0        = 12'h2C0;
// verilog_format: on
