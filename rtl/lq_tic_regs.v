// ============================================================================
// lq_tic_regs.v : Lorca-TIC APB3 register file
// ============================================================================

module lq_tic_regs #(
    parameter integer LANES   = 160,
    parameter integer SUBADCS = 16
) (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq,
    eng_in_reset,
    reg_ctrl_soft_reset,
    reg_ctrl_soft_reset_next,
    cfg_run,
    cfg_manual,
    cfg_loops,
    cfg_manual_track,
    cfg_window,
    cfg_decimate,
    cfg_settle,
    cfg_phase_windows,
    cfg_step_acq,
    cfg_step_trk,
    cfg_max_step,
    cfg_los_level,
    cfg_lock_windows,
    reg_code_we,
    reg_code_index,
    reg_code_value,
    trim_offset,
    trim_gain,
    trim_skew,
    seq_state,
    seq_phase,
    seq_lock,
    seq_low_signal,
    seq_snapshots,
    seq_updates,
    seq_int_track,
    seq_int_lock,
    seq_int_low_signal,
    loop_rail,
    stat_s1,
    stat_s2,
    stat_s3,
    stat_fs
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_tic_defs.vh"
  `include "lq_tic_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer Q             = LQ_TIC_SUB_W;
  localparam integer STEPS_W       = LQ_TIC_TRIMS * LQ_TIC_STEP_W;
  localparam integer PW_W          = 3 * LQ_TIC_PHASE_WIN_W;
  localparam integer STATS_W       = SUBADCS * LQ_TIC_STAT_W;
  localparam integer BYTE_W        = 8;
  localparam integer LANES_FIELD_W = 16;
  localparam integer BLOCK_LSB     = 6;
  localparam integer BLOCK_W       = LQ_TIC_ADDR_W - BLOCK_LSB;
  localparam integer ENTRY_W       = BLOCK_LSB - 2;
  localparam integer ENTRY_LAST    = SUBADCS - 1;

  localparam [ENTRY_W-1:0]           ENTRY_MASK = ENTRY_LAST[ENTRY_W-1:0];
  localparam [LQ_TIC_CODE_W-1:0]     CODE_MIN   = {1'b1, {(LQ_TIC_CODE_W - 1) {1'b0}}};
  localparam [LQ_TIC_WINDOW_W-1:0]   WINDOW_MIN = LQ_TIC_WINDOW_MIN[LQ_TIC_WINDOW_W-1:0];
  localparam [LQ_TIC_WINDOW_W-1:0]   WINDOW_MAX = LQ_TIC_WINDOW_MAX[LQ_TIC_WINDOW_W-1:0];
  localparam [LQ_TIC_STEP_W-1:0]     STEP_T_MAX = LQ_TIC_STEP_T_MAX[LQ_TIC_STEP_W-1:0];
  localparam [LQ_TIC_INT_N-1:0]      INT_NONE   = {LQ_TIC_INT_N{1'b0}};
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // APB
  input wire [LQ_TIC_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [LQ_TIC_DATA_W-1:0] pwdata;
  output wire [LQ_TIC_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // Engine reset
  input wire eng_in_reset;
  output wire reg_ctrl_soft_reset;
  output wire reg_ctrl_soft_reset_next;

  // Settings
  output wire cfg_run;
  output wire cfg_manual;
  output wire [LQ_TIC_TRIMS-1:0] cfg_loops;
  output wire cfg_manual_track;
  output wire [LQ_TIC_WINDOW_W-1:0] cfg_window;
  output wire [LQ_TIC_DECIMATE_W-1:0] cfg_decimate;
  output wire [LQ_TIC_SETTLE_W-1:0] cfg_settle;
  output wire [PW_W-1:0] cfg_phase_windows;
  output wire [STEPS_W-1:0] cfg_step_acq;
  output wire [STEPS_W-1:0] cfg_step_trk;
  output wire [LQ_TIC_MAX_STEP_W-1:0] cfg_max_step;
  output wire [LQ_TIC_LOS_W-1:0] cfg_los_level;
  output wire [LQ_TIC_LOCK_W-1:0] cfg_lock_windows;

  // Code writes, one enable per trim
  output wire [LQ_TIC_TRIMS-1:0] reg_code_we;
  output wire [Q-1:0] reg_code_index;
  output wire [LQ_TIC_CODE_W-1:0] reg_code_value;

  // Codes, engine state and snapshot
  input wire [LQ_TIC_BUS_W-1:0] trim_offset;
  input wire [LQ_TIC_BUS_W-1:0] trim_gain;
  input wire [LQ_TIC_BUS_W-1:0] trim_skew;
  input wire [1:0] seq_state;
  input wire [2:0] seq_phase;
  input wire seq_lock;
  input wire seq_low_signal;
  input wire [LQ_TIC_COUNT_W-1:0] seq_snapshots;
  input wire [LQ_TIC_COUNT_W-1:0] seq_updates;
  input wire seq_int_track;
  input wire seq_int_lock;
  input wire seq_int_low_signal;
  input wire [LQ_TIC_TRIMS-1:0] loop_rail;
  input wire [STATS_W-1:0] stat_s1;
  input wire [STATS_W-1:0] stat_s2;
  input wire [STATS_W-1:0] stat_s3;
  input wire [STATS_W-1:0] stat_fs;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  wire hit_id = (paddr == LQ_TIC_REG_ID);
  wire hit_version = (paddr == LQ_TIC_REG_VERSION);
  wire hit_config = (paddr == LQ_TIC_REG_CONFIG);
  wire hit_ctrl = (paddr == LQ_TIC_REG_CTRL);
  wire hit_status = (paddr == LQ_TIC_REG_STATUS);
  wire hit_int_status = (paddr == LQ_TIC_REG_INT_STATUS);
  wire hit_int_enable = (paddr == LQ_TIC_REG_INT_ENABLE);

  wire hit_window = (paddr == LQ_TIC_REG_WINDOW);
  wire hit_decimate = (paddr == LQ_TIC_REG_DECIMATE);
  wire hit_settle = (paddr == LQ_TIC_REG_SETTLE);
  wire hit_phase_windows = (paddr == LQ_TIC_REG_PHASE_WINDOWS);
  wire hit_step_acq = (paddr == LQ_TIC_REG_STEP_ACQ);
  wire hit_step_trk = (paddr == LQ_TIC_REG_STEP_TRK);
  wire hit_max_step = (paddr == LQ_TIC_REG_MAX_STEP);
  wire hit_los_level = (paddr == LQ_TIC_REG_LOS_LEVEL);
  wire hit_lock_windows = (paddr == LQ_TIC_REG_LOCK_WINDOWS);
  wire hit_snapshots = (paddr == LQ_TIC_REG_SNAPSHOTS);
  wire hit_updates = (paddr == LQ_TIC_REG_UPDATES);

  // Per sub-ADC blocks of 64 bytes, entries above SUBADCS unmapped
  wire [BLOCK_W-1:0] addr_block = paddr[LQ_TIC_ADDR_W-1:BLOCK_LSB];
  wire [ENTRY_W-1:0] addr_entry = paddr[BLOCK_LSB-1:2];
  wire entry_ok = (paddr[1:0] == 2'b00) & ~(|(addr_entry & ~ENTRY_MASK));

  wire hit_code_offset = entry_ok & (addr_block == LQ_TIC_REG_CODE_OFFSET0[LQ_TIC_ADDR_W-1:BLOCK_LSB]);
  wire hit_code_gain = entry_ok & (addr_block == LQ_TIC_REG_CODE_GAIN0[LQ_TIC_ADDR_W-1:BLOCK_LSB]);
  wire hit_code_skew = entry_ok & (addr_block == LQ_TIC_REG_CODE_SKEW0[LQ_TIC_ADDR_W-1:BLOCK_LSB]);
  wire hit_stat_s1 = entry_ok & (addr_block == LQ_TIC_REG_STAT_S10[LQ_TIC_ADDR_W-1:BLOCK_LSB]);
  wire hit_stat_s2 = entry_ok & (addr_block == LQ_TIC_REG_STAT_S20[LQ_TIC_ADDR_W-1:BLOCK_LSB]);
  wire hit_stat_s3 = entry_ok & (addr_block == LQ_TIC_REG_STAT_S30[LQ_TIC_ADDR_W-1:BLOCK_LSB]);
  wire hit_stat_fs = entry_ok & (addr_block == LQ_TIC_REG_STAT_FS0[LQ_TIC_ADDR_W-1:BLOCK_LSB]);

  wire hit_code = hit_code_offset | hit_code_gain | hit_code_skew;
  wire hit_stat = hit_stat_s1 | hit_stat_s2 | hit_stat_s3 | hit_stat_fs;
  wire [Q-1:0] addr_index = paddr[2+:Q];

  wire hit_run_locked = hit_code | hit_step_acq | hit_step_trk | hit_max_step | hit_settle |
      hit_los_level | hit_lock_windows | hit_phase_windows;

  wire dec_read_only = hit_id | hit_version | hit_config | hit_status | hit_snapshots |
      hit_updates | hit_stat;

  wire dec_writable = hit_ctrl | hit_int_status | hit_int_enable | hit_window | hit_decimate |
      hit_run_locked;

  wire dec_mapped = dec_read_only | dec_writable;

  // ==========================================================================
  // Write checks
  // ==========================================================================
  reg [LQ_TIC_DATA_W-1:0] ctrl_value;

  wire [LQ_TIC_CODE_W-1:0] wdata_code = pwdata[LQ_TIC_CODE_W-1:0];
  wire [LQ_TIC_WINDOW_W-1:0] wdata_window = pwdata[LQ_TIC_WINDOW_W-1:0];
  wire [LQ_TIC_DECIMATE_W-1:0] wdata_decimate = pwdata[LQ_TIC_DECIMATE_W-1:0];
  wire [STEPS_W-1:0] wdata_steps = pwdata[STEPS_W-1:0];
  wire [LQ_TIC_STEP_W-1:0] wdata_step_t = pwdata[LQ_TIC_STEP_SKEW_LSB+:LQ_TIC_STEP_W];
  wire [LQ_TIC_MAX_STEP_W-1:0] wdata_max_step = pwdata[LQ_TIC_MAX_STEP_W-1:0];
  wire [LQ_TIC_LOCK_W-1:0] wdata_lock_windows = pwdata[LQ_TIC_LOCK_W-1:0];

  wire ctrl_mode_change = |((pwdata ^ ctrl_value) & LQ_TIC_CTRL_MODE_MASK);

  wire field_bad = (hit_code & (wdata_code == CODE_MIN)) |
      (hit_window & ((wdata_window < WINDOW_MIN) | (wdata_window > WINDOW_MAX))) |
      (hit_decimate & (wdata_decimate == {LQ_TIC_DECIMATE_W{1'b0}})) |
      ((hit_step_acq | hit_step_trk) & (wdata_step_t > STEP_T_MAX)) |
      (hit_max_step & (wdata_max_step == {LQ_TIC_MAX_STEP_W{1'b0}})) |
      (hit_lock_windows & (wdata_lock_windows == {LQ_TIC_LOCK_W{1'b0}}));

  wire write_refused = field_bad | (cfg_run & (hit_run_locked | (hit_ctrl & ctrl_mode_change)));

  // ==========================================================================
  // Access phase
  // ==========================================================================
  wire apb_access = psel & penable & pready;
  wire apb_error = pwrite ? (~dec_writable | write_refused) : ~dec_mapped;
  wire apb_write = apb_access & pwrite & dec_writable & ~write_refused;

  // Read data does not wait for the write checks on pwdata
  wire apb_read = apb_access & ~pwrite & dec_mapped;

  // Accesses wait out the synchronized reset
  assign pready  = rst_n;
  assign pslverr = apb_access & apb_error;

  // ==========================================================================
  // Register file
  // ==========================================================================
  reg ctrl_soft_reset;
  reg ctrl_run;
  reg ctrl_manual;
  reg [LQ_TIC_TRIMS-1:0] ctrl_loops;
  reg ctrl_manual_track;
  reg [LQ_TIC_INT_N-1:0] int_enable;
  reg [LQ_TIC_WINDOW_W-1:0] window;
  reg [LQ_TIC_DECIMATE_W-1:0] decimate;
  reg [LQ_TIC_SETTLE_W-1:0] settle;
  reg [PW_W-1:0] phase_windows;
  reg [STEPS_W-1:0] step_acq;
  reg [STEPS_W-1:0] step_trk;
  reg [LQ_TIC_MAX_STEP_W-1:0] max_step;
  reg [LQ_TIC_LOS_W-1:0] los_level;
  reg [LQ_TIC_LOCK_W-1:0] lock_windows;

  wire [LQ_TIC_TRIMS-1:0] wdata_loops = {
    pwdata[LQ_TIC_CTRL_LOOP_SKEW], pwdata[LQ_TIC_CTRL_LOOP_GAIN], pwdata[LQ_TIC_CTRL_LOOP_OFFSET]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_soft_reset <= LQ_TIC_CTRL_RESET[LQ_TIC_CTRL_SOFT_RESET];
      ctrl_run <= LQ_TIC_CTRL_RESET[LQ_TIC_CTRL_RUN];
      ctrl_manual <= LQ_TIC_CTRL_RESET[LQ_TIC_CTRL_MANUAL];
      ctrl_loops <= {
        LQ_TIC_CTRL_RESET[LQ_TIC_CTRL_LOOP_SKEW],
        LQ_TIC_CTRL_RESET[LQ_TIC_CTRL_LOOP_GAIN],
        LQ_TIC_CTRL_RESET[LQ_TIC_CTRL_LOOP_OFFSET]
      };
      ctrl_manual_track <= LQ_TIC_CTRL_RESET[LQ_TIC_CTRL_MANUAL_TRACK];
      int_enable <= INT_NONE;
      window <= LQ_TIC_WINDOW_RESET[LQ_TIC_WINDOW_W-1:0];
      decimate <= LQ_TIC_DECIMATE_RESET[LQ_TIC_DECIMATE_W-1:0];
      settle <= LQ_TIC_SETTLE_RESET[LQ_TIC_SETTLE_W-1:0];
      phase_windows <= LQ_TIC_PHASE_WINDOWS_RESET[PW_W-1:0];
      step_acq <= LQ_TIC_STEP_ACQ_RESET[STEPS_W-1:0];
      step_trk <= LQ_TIC_STEP_TRK_RESET[STEPS_W-1:0];
      max_step <= LQ_TIC_MAX_STEP_RESET[LQ_TIC_MAX_STEP_W-1:0];
      los_level <= LQ_TIC_LOS_LEVEL_RESET[LQ_TIC_LOS_W-1:0];
      lock_windows <= LQ_TIC_LOCK_WINDOWS_RESET[LQ_TIC_LOCK_W-1:0];
    end else if (apb_write) begin
      if (hit_ctrl) begin
        ctrl_soft_reset   <= pwdata[LQ_TIC_CTRL_SOFT_RESET];
        ctrl_run          <= pwdata[LQ_TIC_CTRL_RUN];
        ctrl_manual       <= pwdata[LQ_TIC_CTRL_MANUAL];
        ctrl_loops        <= wdata_loops;
        ctrl_manual_track <= pwdata[LQ_TIC_CTRL_MANUAL_TRACK];
      end
      if (hit_int_enable) int_enable <= pwdata[LQ_TIC_INT_N-1:0];
      if (hit_window) window <= wdata_window;
      if (hit_decimate) decimate <= wdata_decimate;
      if (hit_settle) settle <= pwdata[LQ_TIC_SETTLE_W-1:0];
      if (hit_phase_windows) phase_windows <= pwdata[PW_W-1:0];
      if (hit_step_acq) step_acq <= wdata_steps;
      if (hit_step_trk) step_trk <= wdata_steps;
      if (hit_max_step) max_step <= wdata_max_step;
      if (hit_los_level) los_level <= pwdata[LQ_TIC_LOS_W-1:0];
      if (hit_lock_windows) lock_windows <= wdata_lock_windows;
    end
  end

  // The value SOFT_RESET takes at this edge, for the engine reset
  wire ctrl_write = apb_write & hit_ctrl;

  assign reg_ctrl_soft_reset = ctrl_soft_reset;
  assign reg_ctrl_soft_reset_next = ctrl_write ? pwdata[LQ_TIC_CTRL_SOFT_RESET] : ctrl_soft_reset;

  assign cfg_run = ctrl_run;
  assign cfg_manual = ctrl_manual;
  assign cfg_loops = ctrl_loops;
  assign cfg_manual_track = ctrl_manual_track;
  assign cfg_window = window;
  assign cfg_decimate = decimate;
  assign cfg_settle = settle;
  assign cfg_phase_windows = phase_windows;
  assign cfg_step_acq = step_acq;
  assign cfg_step_trk = step_trk;
  assign cfg_max_step = max_step;
  assign cfg_los_level = los_level;
  assign cfg_lock_windows = lock_windows;

  // Code writes
  assign reg_code_we[LQ_TIC_LOOP_OFFSET] = apb_write & hit_code_offset;
  assign reg_code_we[LQ_TIC_LOOP_GAIN] = apb_write & hit_code_gain;
  assign reg_code_we[LQ_TIC_LOOP_SKEW] = apb_write & hit_code_skew;
  assign reg_code_index = addr_index;
  assign reg_code_value = wdata_code;

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  reg [LQ_TIC_INT_N-1:0] int_status;
  wire [LQ_TIC_INT_N-1:0] int_set;
  wire [LQ_TIC_INT_N-1:0] int_clear = (apb_write & hit_int_status) ? pwdata[LQ_TIC_INT_N-1:0] :
      INT_NONE;

  assign int_set[LQ_TIC_INT_TRACK]       = seq_int_track;
  assign int_set[LQ_TIC_INT_LOCK]        = seq_int_lock;
  assign int_set[LQ_TIC_INT_LOW_SIGNAL]  = seq_int_low_signal;
  assign int_set[LQ_TIC_INT_RAIL_OFFSET] = loop_rail[LQ_TIC_LOOP_OFFSET];
  assign int_set[LQ_TIC_INT_RAIL_GAIN]   = loop_rail[LQ_TIC_LOOP_GAIN];
  assign int_set[LQ_TIC_INT_RAIL_SKEW]   = loop_rail[LQ_TIC_LOOP_SKEW];

  // A hardware set wins over a clear in the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status <= INT_NONE;
    end else begin
      int_status <= (int_status & ~int_clear) | int_set;
    end
  end

  assign irq = |(int_status & int_enable);

  // ==========================================================================
  // Read data
  // ==========================================================================
  // The engine state reads 0 during the soft reset; the codes are kept
  wire                     eng_live = ~eng_in_reset;

  reg  [LQ_TIC_DATA_W-1:0] version_value;
  reg  [LQ_TIC_DATA_W-1:0] config_value;
  reg  [LQ_TIC_DATA_W-1:0] status_value;
  reg  [LQ_TIC_DATA_W-1:0] phase_windows_value;
  reg  [LQ_TIC_DATA_W-1:0] field_value;

  always @* begin
    version_value = {LQ_TIC_DATA_W{1'b0}};
    version_value[LQ_TIC_VERSION_MINOR_LSB+:BYTE_W] = LQ_TIC_VERSION_MINOR[BYTE_W-1:0];
    version_value[LQ_TIC_VERSION_MAJOR_LSB+:BYTE_W] = LQ_TIC_VERSION_MAJOR[BYTE_W-1:0];

    config_value = {LQ_TIC_DATA_W{1'b0}};
    config_value[LQ_TIC_CONFIG_SUBADCS_LSB+:BYTE_W] = SUBADCS[BYTE_W-1:0];
    config_value[LQ_TIC_CONFIG_LANES_LSB+:LANES_FIELD_W] = LANES[LANES_FIELD_W-1:0];

    ctrl_value = {LQ_TIC_DATA_W{1'b0}};
    ctrl_value[LQ_TIC_CTRL_SOFT_RESET] = ctrl_soft_reset;
    ctrl_value[LQ_TIC_CTRL_RUN] = ctrl_run;
    ctrl_value[LQ_TIC_CTRL_MANUAL] = ctrl_manual;
    ctrl_value[LQ_TIC_CTRL_LOOP_OFFSET] = ctrl_loops[LQ_TIC_LOOP_OFFSET];
    ctrl_value[LQ_TIC_CTRL_LOOP_GAIN] = ctrl_loops[LQ_TIC_LOOP_GAIN];
    ctrl_value[LQ_TIC_CTRL_LOOP_SKEW] = ctrl_loops[LQ_TIC_LOOP_SKEW];
    ctrl_value[LQ_TIC_CTRL_MANUAL_TRACK] = ctrl_manual_track;

    status_value = {LQ_TIC_DATA_W{1'b0}};
    status_value[LQ_TIC_STATUS_SOFT_RESET] = eng_in_reset;
    status_value[LQ_TIC_STATUS_LOCK] = eng_live & seq_lock;
    status_value[LQ_TIC_STATUS_LOW_SIGNAL] = eng_live & seq_low_signal;
    status_value[LQ_TIC_STATUS_STATE_LSB+:2] = {2{eng_live}} & seq_state;
    status_value[LQ_TIC_STATUS_PHASE_LSB+:3] = {3{eng_live}} & seq_phase;

    phase_windows_value = {LQ_TIC_DATA_W{1'b0}};
    phase_windows_value[PW_W-1:0] = phase_windows;

    // Plain fields at bit 0, one-hot select
    field_value = {LQ_TIC_DATA_W{1'b0}};
    field_value[LQ_TIC_INT_N-1:0]                         = ({LQ_TIC_INT_N{hit_int_status}} &
        int_status) | ({LQ_TIC_INT_N{hit_int_enable}} & int_enable);
    field_value[LQ_TIC_WINDOW_W-1:0]                      = field_value[LQ_TIC_WINDOW_W-1:0] |
        ({LQ_TIC_WINDOW_W{hit_window}} & window);
    field_value[LQ_TIC_DECIMATE_W-1:0]                    = field_value[LQ_TIC_DECIMATE_W-1:0] |
        ({LQ_TIC_DECIMATE_W{hit_decimate}} & decimate);
    field_value[LQ_TIC_SETTLE_W-1:0]                      = field_value[LQ_TIC_SETTLE_W-1:0] |
        ({LQ_TIC_SETTLE_W{hit_settle}} & settle);
    field_value[STEPS_W-1:0]                              = field_value[STEPS_W-1:0] |
        ({STEPS_W{hit_step_acq}} & step_acq) | ({STEPS_W{hit_step_trk}} & step_trk);
    field_value[LQ_TIC_MAX_STEP_W-1:0]                    = field_value[LQ_TIC_MAX_STEP_W-1:0] |
        ({LQ_TIC_MAX_STEP_W{hit_max_step}} & max_step);
    field_value[LQ_TIC_LOS_W-1:0]                         = field_value[LQ_TIC_LOS_W-1:0] |
        ({LQ_TIC_LOS_W{hit_los_level}} & los_level);
    field_value[LQ_TIC_LOCK_W-1:0]                        = field_value[LQ_TIC_LOCK_W-1:0] |
        ({LQ_TIC_LOCK_W{hit_lock_windows}} & lock_windows);
  end

  // Codes, sign-extended
  wire [LQ_TIC_CODE_W-1:0] code_offset = trim_offset[addr_index*LQ_TIC_CODE_W+:LQ_TIC_CODE_W];
  wire [LQ_TIC_CODE_W-1:0] code_gain = trim_gain[addr_index*LQ_TIC_CODE_W+:LQ_TIC_CODE_W];
  wire [LQ_TIC_CODE_W-1:0] code_skew = trim_skew[addr_index*LQ_TIC_CODE_W+:LQ_TIC_CODE_W];
  wire [LQ_TIC_CODE_W-1:0] code_read = ({LQ_TIC_CODE_W{hit_code_offset}} & code_offset) |
      ({LQ_TIC_CODE_W{hit_code_gain}} & code_gain) | ({LQ_TIC_CODE_W{hit_code_skew}} & code_skew);

  // Snapshot, S1 sign-extended
  wire [LQ_TIC_STAT_W-1:0] stat_read = ({LQ_TIC_STAT_W{hit_stat_s1}} &
      stat_s1[addr_index*LQ_TIC_STAT_W+:LQ_TIC_STAT_W]) | ({LQ_TIC_STAT_W{hit_stat_s2}} &
      stat_s2[addr_index*LQ_TIC_STAT_W+:LQ_TIC_STAT_W]) | ({LQ_TIC_STAT_W{hit_stat_s3}} &
      stat_s3[addr_index*LQ_TIC_STAT_W+:LQ_TIC_STAT_W]) | ({LQ_TIC_STAT_W{hit_stat_fs}} &
      stat_fs[addr_index*LQ_TIC_STAT_W+:LQ_TIC_STAT_W]);
  wire stat_sign = hit_stat_s1 & stat_read[LQ_TIC_STAT_W-1];

  reg [LQ_TIC_DATA_W-1:0] code_value;
  reg [LQ_TIC_DATA_W-1:0] stat_value;
  integer bit_index;

  always @* begin
    code_value = {LQ_TIC_DATA_W{1'b0}};
    stat_value = {LQ_TIC_DATA_W{1'b0}};
    for (bit_index = 0; bit_index < LQ_TIC_DATA_W; bit_index = bit_index + 1) begin
      code_value[bit_index] = (bit_index < LQ_TIC_CODE_W) ? code_read[bit_index] :
          code_read[LQ_TIC_CODE_W-1];
      stat_value[bit_index] = (bit_index < LQ_TIC_STAT_W) ? stat_read[bit_index] : stat_sign;
    end
  end

  reg [LQ_TIC_DATA_W-1:0] read_value;

  always @* begin
    read_value = ({LQ_TIC_DATA_W{hit_id}} & LQ_TIC_ID_VALUE) |
        ({LQ_TIC_DATA_W{hit_version}} & version_value) |
        ({LQ_TIC_DATA_W{hit_config}} & config_value) | ({LQ_TIC_DATA_W{hit_ctrl}} & ctrl_value) |
        ({LQ_TIC_DATA_W{hit_status}} & status_value) |
        ({LQ_TIC_DATA_W{hit_phase_windows}} & phase_windows_value) | field_value | code_value;

    read_value = read_value | ({LQ_TIC_DATA_W{eng_live}} & (stat_value |
        ({LQ_TIC_DATA_W{hit_snapshots}} & seq_snapshots) |
        ({LQ_TIC_DATA_W{hit_updates}} & seq_updates)));
  end

  assign prdata = {LQ_TIC_DATA_W{apb_read}} & read_value;

endmodule
