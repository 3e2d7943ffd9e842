// ============================================================================
// lq_regs_adapt.v : adaptation and timing recovery registers
// ============================================================================

module lq_regs_adapt #(
    parameter integer TIMING_BIAS_RESET = 0
) (
    clk,
    rst_n,
    bus_addr,
    bus_wdata,
    bus_write,
    bus_read,
    bus_dp_reset,
    blk_hit,
    blk_error,
    blk_rdata,
    cfg_adapt_run,
    cfg_adapt_track,
    cfg_adapt_freeze,
    cfg_adapt_ffe,
    cfg_adapt_h1,
    cfg_adapt_level,
    cfg_adapt_seed,
    cfg_step_acq,
    cfg_step_trk,
    cfg_commit_intvl,
    cfg_level_init,
    cfg_gate_period,
    cfg_gate_length,
    cfg_timing_run,
    cfg_timing_hold,
    cfg_gain,
    cfg_phase_step,
    cfg_timing_bias,
    reg_phase_wr,
    reg_rail_clear,
    ctl_run_t,
    adp_levels,
    adp_update_count,
    adp_acq_done,
    adp_release,
    phase_code,
    tim_rail,
    tim_integ
);

  // Shared constant tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lq_reg_addr.vh"

  // verilog_format: off
  localparam integer COUNT_W        = 32;
  localparam integer SHIFTS_W       = 4 * LQ_STEP_W;
  localparam integer GAINS_W        = 4 * LQ_GAIN_W;
  localparam integer GATE_COUNT_W   = 16;
  localparam integer RAIL_W         = 2;
  localparam integer ADAPT_CTRL_W   = LQ_ADAPT_CTRL_SEED + 1;
  localparam integer TIMING_CTRL_W  = LQ_TIMING_CTRL_HOLD + 1;
  localparam integer ADAPT_STATUS_W = LQ_ADAPT_STATUS_RELEASE + 1;

  localparam [LQ_TIMING_BIAS_W-1:0] BIAS_RESET = TIMING_BIAS_RESET[LQ_TIMING_BIAS_W-1:0];

  localparam [ADAPT_CTRL_W-1:0] CTRL_BIT = 1;
  localparam [ADAPT_CTRL_W-1:0] ADAPT_CTRL_FIELDS =
      (CTRL_BIT << LQ_ADAPT_CTRL_RUN)    | (CTRL_BIT << LQ_ADAPT_CTRL_TRACK) |
      (CTRL_BIT << LQ_ADAPT_CTRL_FREEZE) | (CTRL_BIT << LQ_ADAPT_CTRL_FFE)   |
      (CTRL_BIT << LQ_ADAPT_CTRL_H1)     | (CTRL_BIT << LQ_ADAPT_CTRL_LEVEL) |
      (CTRL_BIT << LQ_ADAPT_CTRL_SEED);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  // Register bus
  input wire [LQ_ADDR_W-1:0] bus_addr;
  // Every field of this block lies in the low half of the data bus
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LQ_DATA_W-1:0] bus_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire bus_write;
  input wire bus_read;
  input wire bus_dp_reset;
  output wire blk_hit;
  output wire blk_error;
  output wire [LQ_DATA_W-1:0] blk_rdata;

  // Adaptation
  output wire cfg_adapt_run;
  output wire cfg_adapt_track;
  output wire cfg_adapt_freeze;
  output wire cfg_adapt_ffe;
  output wire cfg_adapt_h1;
  output wire cfg_adapt_level;
  output wire cfg_adapt_seed;
  output wire [SHIFTS_W-1:0] cfg_step_acq;
  output wire [SHIFTS_W-1:0] cfg_step_trk;
  output wire [LQ_INTVL_W-1:0] cfg_commit_intvl;
  output wire [LQ_LEVELS_W-1:0] cfg_level_init;
  output wire [GATE_COUNT_W-1:0] cfg_gate_period;
  output wire [GATE_COUNT_W-1:0] cfg_gate_length;
  input wire [LQ_LEVELS_W-1:0] adp_levels;
  input wire [COUNT_W-1:0] adp_update_count;
  input wire adp_acq_done;
  input wire adp_release;

  // Timing recovery
  output wire cfg_timing_run;
  output wire cfg_timing_hold;
  output wire [GAINS_W-1:0] cfg_gain;
  output wire [LQ_PHASE_STEP_W-1:0] cfg_phase_step;
  output wire [LQ_TIMING_BIAS_W-1:0] cfg_timing_bias;
  output wire reg_phase_wr;
  output wire [RAIL_W-1:0] reg_rail_clear;
  input wire ctl_run_t;
  input wire [LQ_PHASE_W-1:0] phase_code;
  input wire [RAIL_W-1:0] tim_rail;
  input wire [LQ_INTEG_W-1:0] tim_integ;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  wire                 hit_adapt_ctrl = (bus_addr == LQ_REG_ADAPT_CTRL);
  wire                 hit_step_acq = (bus_addr == LQ_REG_STEP_ACQ);
  wire                 hit_step_trk = (bus_addr == LQ_REG_STEP_TRK);
  wire                 hit_commit_intvl = (bus_addr == LQ_REG_COMMIT_INTVL);
  wire                 hit_gate_period = (bus_addr == LQ_REG_GATE_PERIOD);
  wire                 hit_gate_length = (bus_addr == LQ_REG_GATE_LENGTH);
  wire                 hit_update_count = (bus_addr == LQ_REG_UPDATE_COUNT);
  wire                 hit_adapt_status = (bus_addr == LQ_REG_ADAPT_STATUS);

  wire                 hit_timing_ctrl = (bus_addr == LQ_REG_TIMING_CTRL);
  wire                 hit_timing_gain = (bus_addr == LQ_REG_TIMING_GAIN);
  wire                 hit_phase_step = (bus_addr == LQ_REG_PHASE_STEP);
  wire                 hit_phase_code = (bus_addr == LQ_REG_PHASE_CODE);
  wire                 hit_timing_status = (bus_addr == LQ_REG_TIMING_STATUS);
  wire                 hit_timing_integ = (bus_addr == LQ_REG_TIMING_INTEG);
  wire                 hit_timing_bias = (bus_addr == LQ_REG_TIMING_BIAS);

  wire [LQ_LEVELS-1:0] hit_level_init;
  wire [LQ_LEVELS-1:0] hit_level;

  genvar index;
  generate
    for (index = 0; index < LQ_LEVELS; index = index + 1) begin : g_level_hit
      localparam [LQ_ADDR_W-1:0] INIT_ADDR = reg_addr(LQ_REG_LEVEL_INIT0, index);
      localparam [LQ_ADDR_W-1:0] LEVEL_ADDR = reg_addr(LQ_REG_LEVEL0, index);
      assign hit_level_init[index] = (bus_addr == INIT_ADDR);
      assign hit_level[index]      = (bus_addr == LEVEL_ADDR);
    end
  endgenerate

  wire dec_read_only = (|hit_level) | hit_update_count | hit_adapt_status | hit_timing_integ;

  wire dec_writable = hit_adapt_ctrl | hit_step_acq | hit_step_trk | hit_commit_intvl |
      (|hit_level_init) | hit_gate_period | hit_gate_length | hit_timing_ctrl | hit_timing_gain |
      hit_phase_step | hit_phase_code | hit_timing_status | hit_timing_bias;

  // ---------------------------------------------------------------------------
  // Write checks
  // ---------------------------------------------------------------------------
  reg [TIMING_CTRL_W-1:0] timing_ctrl;

  wire timing_hold = timing_ctrl[LQ_TIMING_CTRL_HOLD];
  wire phase_refused = bus_dp_reset | (ctl_run_t & ~timing_hold);
  wire write_refused = (hit_phase_code & phase_refused) | (hit_timing_status & bus_dp_reset);

  assign blk_hit   = dec_read_only | dec_writable;
  assign blk_error = bus_write & (dec_read_only | write_refused);

  wire                           accept = bus_write & ~blk_error;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  reg     [    ADAPT_CTRL_W-1:0] adapt_ctrl;
  reg     [        SHIFTS_W-1:0] step_acq;
  reg     [        SHIFTS_W-1:0] step_trk;
  reg     [      LQ_INTVL_W-1:0] commit_intvl;
  reg     [     LQ_LEVELS_W-1:0] level_init;
  reg     [    GATE_COUNT_W-1:0] gate_period;
  reg     [    GATE_COUNT_W-1:0] gate_length;
  reg     [         GAINS_W-1:0] timing_gain;
  reg     [ LQ_PHASE_STEP_W-1:0] phase_step;
  reg     [LQ_TIMING_BIAS_W-1:0] timing_bias;

  integer                        level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_ctrl <= LQ_ADAPT_CTRL_RESET[ADAPT_CTRL_W-1:0];
      step_acq <= LQ_STEP_ACQ_RESET[SHIFTS_W-1:0];
      step_trk <= LQ_STEP_TRK_RESET[SHIFTS_W-1:0];
      commit_intvl <= LQ_COMMIT_INTVL_RESET[LQ_INTVL_W-1:0];
      level_init <= {
        LQ_LEVEL_INIT3_RESET[LQ_LVL_W-1:0],
        LQ_LEVEL_INIT2_RESET[LQ_LVL_W-1:0],
        LQ_LEVEL_INIT1_RESET[LQ_LVL_W-1:0],
        LQ_LEVEL_INIT0_RESET[LQ_LVL_W-1:0]
      };
      gate_period <= LQ_GATE_PERIOD_RESET[GATE_COUNT_W-1:0];
      gate_length <= LQ_GATE_LENGTH_RESET[GATE_COUNT_W-1:0];
      timing_ctrl <= {TIMING_CTRL_W{1'b0}};
      timing_gain <= LQ_TIMING_GAIN_RESET[GAINS_W-1:0];
      phase_step <= LQ_PHASE_STEP_RESET[LQ_PHASE_STEP_W-1:0];
      timing_bias <= BIAS_RESET;
    end else if (accept) begin
      if (hit_adapt_ctrl) adapt_ctrl <= bus_wdata[ADAPT_CTRL_W-1:0] & ADAPT_CTRL_FIELDS;
      if (hit_step_acq) step_acq <= bus_wdata[SHIFTS_W-1:0];
      if (hit_step_trk) step_trk <= bus_wdata[SHIFTS_W-1:0];
      if (hit_commit_intvl) commit_intvl <= bus_wdata[LQ_INTVL_W-1:0];
      for (level = 0; level < LQ_LEVELS; level = level + 1) begin
        if (hit_level_init[level]) level_init[level*LQ_LVL_W+:LQ_LVL_W] <= bus_wdata[LQ_LVL_W-1:0];
      end
      if (hit_gate_period) gate_period <= bus_wdata[GATE_COUNT_W-1:0];
      if (hit_gate_length) gate_length <= bus_wdata[GATE_COUNT_W-1:0];
      if (hit_timing_ctrl) timing_ctrl <= bus_wdata[TIMING_CTRL_W-1:0];
      if (hit_timing_gain) timing_gain <= bus_wdata[GAINS_W-1:0];
      if (hit_phase_step) phase_step <= bus_wdata[LQ_PHASE_STEP_W-1:0];
      if (hit_timing_bias) timing_bias <= bus_wdata[LQ_TIMING_BIAS_W-1:0];
    end
  end

  assign cfg_adapt_run    = adapt_ctrl[LQ_ADAPT_CTRL_RUN];
  assign cfg_adapt_track  = adapt_ctrl[LQ_ADAPT_CTRL_TRACK];
  assign cfg_adapt_freeze = adapt_ctrl[LQ_ADAPT_CTRL_FREEZE];
  assign cfg_adapt_ffe    = adapt_ctrl[LQ_ADAPT_CTRL_FFE];
  assign cfg_adapt_h1     = adapt_ctrl[LQ_ADAPT_CTRL_H1];
  assign cfg_adapt_level  = adapt_ctrl[LQ_ADAPT_CTRL_LEVEL];
  assign cfg_adapt_seed   = adapt_ctrl[LQ_ADAPT_CTRL_SEED];
  assign cfg_step_acq     = step_acq;
  assign cfg_step_trk     = step_trk;
  assign cfg_commit_intvl = commit_intvl;
  assign cfg_level_init   = level_init;
  assign cfg_gate_period  = gate_period;
  assign cfg_gate_length  = gate_length;
  assign cfg_timing_run   = timing_ctrl[LQ_TIMING_CTRL_RUN];
  assign cfg_timing_hold  = timing_hold;
  assign cfg_gain         = timing_gain;
  assign cfg_phase_step   = phase_step;
  assign cfg_timing_bias  = timing_bias;

  // ---------------------------------------------------------------------------
  // Strobes to timing recovery
  // ---------------------------------------------------------------------------
  assign reg_phase_wr     = accept & hit_phase_code;
  assign reg_rail_clear   = {RAIL_W{accept & hit_timing_status}} & bus_wdata[RAIL_W-1:0];

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  wire [LQ_LEVELS*LQ_DATA_W-1:0] level_init_read;
  wire [LQ_LEVELS*LQ_DATA_W-1:0] level_read;

  generate
    for (index = 0; index < LQ_LEVELS; index = index + 1) begin : g_level_read
      wire [LQ_LVL_W-1:0] init = level_init[index*LQ_LVL_W+:LQ_LVL_W];
      wire [LQ_LVL_W-1:0] current = adp_levels[index*LQ_LVL_W+:LQ_LVL_W];
      assign level_init_read[index*LQ_DATA_W+:LQ_DATA_W] = {
        {(LQ_DATA_W - LQ_LVL_W) {init[LQ_LVL_W-1]}}, init
      };
      assign level_read[index*LQ_DATA_W+:LQ_DATA_W] = {
        {(LQ_DATA_W - LQ_LVL_W) {current[LQ_LVL_W-1]}}, current
      };
    end
  endgenerate

  wire [ADAPT_STATUS_W-1:0] adapt_status;
  assign adapt_status[LQ_ADAPT_STATUS_ACQ_DONE] = adp_acq_done;
  assign adapt_status[LQ_ADAPT_STATUS_RELEASE]  = adp_release;

  wire [LQ_DATA_W-1:0] integ_read = {
    {(LQ_DATA_W - LQ_INTEG_W) {tim_integ[LQ_INTEG_W-1]}}, tim_integ
  };
  wire [LQ_DATA_W-1:0] bias_read = {
    {(LQ_DATA_W - LQ_TIMING_BIAS_W) {timing_bias[LQ_TIMING_BIAS_W-1]}}, timing_bias
  };

  // One-hot select, so the mux is an AND-OR tree
  reg [LQ_DATA_W-1:0] read_value;

  always @* begin
    read_value = {LQ_DATA_W{1'b0}};

    // Adaptation
    read_value[ADAPT_CTRL_W-1:0] = read_value[ADAPT_CTRL_W-1:0] |
        ({ADAPT_CTRL_W{hit_adapt_ctrl}} & adapt_ctrl);
    read_value[SHIFTS_W-1:0] = read_value[SHIFTS_W-1:0] | ({SHIFTS_W{hit_step_acq}} & step_acq) |
        ({SHIFTS_W{hit_step_trk}} & step_trk);
    read_value[LQ_INTVL_W-1:0] = read_value[LQ_INTVL_W-1:0] |
        ({LQ_INTVL_W{hit_commit_intvl}} & commit_intvl);
    for (level = 0; level < LQ_LEVELS; level = level + 1) begin
      read_value = read_value |
          ({LQ_DATA_W{hit_level_init[level]}} & level_init_read[level*LQ_DATA_W+:LQ_DATA_W]) |
          ({LQ_DATA_W{hit_level[level]}} & level_read[level*LQ_DATA_W+:LQ_DATA_W]);
    end
    read_value[GATE_COUNT_W-1:0] = read_value[GATE_COUNT_W-1:0] |
        ({GATE_COUNT_W{hit_gate_period}} & gate_period) |
        ({GATE_COUNT_W{hit_gate_length}} & gate_length);
    read_value = read_value | ({LQ_DATA_W{hit_update_count}} & adp_update_count);
    read_value[ADAPT_STATUS_W-1:0] = read_value[ADAPT_STATUS_W-1:0] |
        ({ADAPT_STATUS_W{hit_adapt_status}} & adapt_status);

    // Timing recovery
    read_value[TIMING_CTRL_W-1:0] = read_value[TIMING_CTRL_W-1:0] |
        ({TIMING_CTRL_W{hit_timing_ctrl}} & timing_ctrl);
    read_value[GAINS_W-1:0] = read_value[GAINS_W-1:0] | ({GAINS_W{hit_timing_gain}} & timing_gain);
    read_value[LQ_PHASE_STEP_W-1:0] = read_value[LQ_PHASE_STEP_W-1:0] |
        ({LQ_PHASE_STEP_W{hit_phase_step}} & phase_step);
    read_value[LQ_PHASE_W-1:0] = read_value[LQ_PHASE_W-1:0] |
        ({LQ_PHASE_W{hit_phase_code}} & phase_code);
    read_value[RAIL_W-1:0] = read_value[RAIL_W-1:0] | ({RAIL_W{hit_timing_status}} & tim_rail);
    read_value = read_value | ({LQ_DATA_W{hit_timing_integ}} & integ_read) |
        ({LQ_DATA_W{hit_timing_bias}} & bias_read);
  end

  assign blk_rdata = {LQ_DATA_W{bus_read & blk_hit}} & read_value;

endmodule
