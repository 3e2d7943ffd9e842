// ============================================================================
// lq_sd_regmap.vh : Lorca-SD APB register map, fields and resets
// ============================================================================

// verilog_format: off
localparam integer LQ_SD_ADDR_W             = 12;
localparam integer LQ_SD_DATA_W             = 32;

// ---------------------------------------------------------------------------
// Identification and control
// ---------------------------------------------------------------------------
localparam [11:0]  LQ_SD_REG_ID             = 12'h000;
localparam [11:0]  LQ_SD_REG_VERSION        = 12'h004;
localparam [11:0]  LQ_SD_REG_CONFIG         = 12'h008;
localparam [11:0]  LQ_SD_REG_CTRL           = 12'h00C;
localparam [11:0]  LQ_SD_REG_CMD            = 12'h010;
localparam [11:0]  LQ_SD_REG_STATUS         = 12'h014;

localparam [31:0]  LQ_SD_ID_VALUE           = 32'h4C51_5344;
localparam integer LQ_SD_VERSION_MAJOR      = 1;
localparam integer LQ_SD_VERSION_MINOR      = 0;

// VERSION fields
localparam integer LQ_SD_VERSION_MINOR_LSB  = 0;
localparam integer LQ_SD_VERSION_MAJOR_LSB  = 8;

// CONFIG fields
localparam integer LQ_SD_CONFIG_BLOCK_LSB   = 0;
localparam integer LQ_SD_CONFIG_ADAPT_LSB   = 8;
localparam integer LQ_SD_CONFIG_LANES_LSB   = 16;

// CTRL fields
localparam integer LQ_SD_CTRL_DP_RESET      = 0;
localparam integer LQ_SD_CTRL_PRECODE       = 1;
localparam [31:0]  LQ_SD_CTRL_RESET         = 32'h0000_0000;

// CMD fields, self-clearing
localparam integer LQ_SD_CMD_COMMIT         = 0;
localparam integer LQ_SD_CMD_PRBS_CLEAR     = 1;
localparam [31:0]  LQ_SD_CMD_MASK           = 32'h0000_0003;

// STATUS fields
localparam integer LQ_SD_STATUS_DP_RESET    = 0;
localparam integer LQ_SD_STATUS_BUSY        = 1;
localparam integer LQ_SD_STATUS_PENDING     = 2;
localparam integer LQ_SD_STATUS_TAG_LSB     = 4;

// ---------------------------------------------------------------------------
// Adaptation
// ---------------------------------------------------------------------------
localparam [11:0]  LQ_SD_REG_ADAPT          = 12'h020;
localparam [11:0]  LQ_SD_REG_COMMIT_INTVL   = 12'h024;
localparam [11:0]  LQ_SD_REG_REF_UNIT       = 12'h028;
localparam [11:0]  LQ_SD_REG_COMMIT_COUNT   = 12'h02C;
localparam [11:0]  LQ_SD_REG_UPDATE_COUNT   = 12'h030;

// ADAPT fields
localparam integer LQ_SD_ADAPT_RUN          = 0;
localparam integer LQ_SD_ADAPT_TRACK        = 1;
localparam integer LQ_SD_ADAPT_STEP_ACQ_LSB = 4;
localparam integer LQ_SD_ADAPT_STEP_TRK_LSB = 8;
localparam [31:0]  LQ_SD_ADAPT_RESET        = 32'h0000_0471;

localparam integer LQ_SD_COMMIT_INTVL_RESET = 16;

// ---------------------------------------------------------------------------
// Reference sets, entry i = 4 p + c
// ---------------------------------------------------------------------------
localparam [11:0]  LQ_SD_REG_SHADOW_REF0    = 12'h040;
localparam [11:0]  LQ_SD_REG_ACTIVE_REF0    = 12'h080;

// ---------------------------------------------------------------------------
// Monitor
// ---------------------------------------------------------------------------
localparam [11:0]  LQ_SD_REG_ERR_WINDOW     = 12'h0C0;
localparam [11:0]  LQ_SD_REG_ERR_POWER_LO   = 12'h0C4;
localparam [11:0]  LQ_SD_REG_ERR_POWER_HI   = 12'h0C8;
localparam [11:0]  LQ_SD_REG_ERR_WINDOWS    = 12'h0CC;
localparam [11:0]  LQ_SD_REG_PRBS_CTRL      = 12'h0D0;
localparam [11:0]  LQ_SD_REG_PRBS_STATUS    = 12'h0D4;
localparam [11:0]  LQ_SD_REG_PRBS_ERR_LO    = 12'h0D8;
localparam [11:0]  LQ_SD_REG_PRBS_ERR_HI    = 12'h0DC;

localparam integer LQ_SD_ERR_WINDOW_RESET   = 10;
localparam integer LQ_SD_PRBS_CTRL_EN       = 0;
localparam integer LQ_SD_PRBS_STATUS_LOCK   = 0;
// verilog_format: on
