// ============================================================================
// lq_sd_regs.v : Lorca-SD APB3 register file
// ============================================================================

module lq_sd_regs #(
    parameter integer LANES       = 320,
    parameter integer BLOCK       = 32,
    parameter integer ADAPT_LANES = 10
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
    dp_in_reset,
    reg_ctrl_dp_reset,
    reg_ctrl_dp_reset_next,
    cfg_precode,
    cfg_run,
    cfg_track,
    cfg_step_acq,
    cfg_step_trk,
    cfg_commit_intvl,
    cfg_ref_unit,
    cfg_err_window,
    cfg_prbs_en,
    reg_shadow_we,
    reg_shadow_index,
    reg_shadow_value,
    reg_commit,
    reg_prbs_clear,
    reg_err_lo_read,
    reg_prbs_lo_read,
    adp_shadow_refs,
    adp_active_refs,
    adp_tag,
    adp_busy,
    adp_pending,
    adp_commit_count,
    adp_update_count,
    mon_err_power,
    mon_err_hi_copy,
    mon_err_windows,
    mon_prbs_lock,
    mon_prbs_count,
    mon_prbs_hi_copy
);

  // Shared constant tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  `include "lq_sd_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer INDEX_W       = $clog2(LQ_SD_REFS);
  localparam integer BYTE_W        = 8;
  localparam integer LANES_FIELD_W = 16;
  localparam integer REG_STRIDE    = 4;
  localparam integer ERR_HI_W      = LQ_SD_ERRPOW_W - LQ_SD_DATA_W;
  localparam integer PRBS_COUNT_W  = 2 * LQ_SD_DATA_W;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  // APB
  input wire [LQ_SD_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [LQ_SD_DATA_W-1:0] pwdata;
  output wire [LQ_SD_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // Datapath reset
  input wire dp_in_reset;
  output wire reg_ctrl_dp_reset;
  output wire reg_ctrl_dp_reset_next;

  // Configuration
  output wire cfg_precode;
  output wire cfg_run;
  output wire cfg_track;
  output wire [LQ_SD_STEP_W-1:0] cfg_step_acq;
  output wire [LQ_SD_STEP_W-1:0] cfg_step_trk;
  output wire [LQ_SD_INTVL_W-1:0] cfg_commit_intvl;
  output wire [LQ_SD_UNIT_W-1:0] cfg_ref_unit;
  output wire [LQ_SD_WINDOW_W-1:0] cfg_err_window;
  output wire cfg_prbs_en;

  // Strobes of accepted accesses
  output wire reg_shadow_we;
  output reg [INDEX_W-1:0] reg_shadow_index;
  output wire [LQ_SD_REF_W-1:0] reg_shadow_value;
  output wire reg_commit;
  output wire reg_prbs_clear;
  output wire reg_err_lo_read;
  output wire reg_prbs_lo_read;

  // Adaptation state
  input wire [LQ_SD_REFS_W-1:0] adp_shadow_refs;
  input wire [LQ_SD_REFS_W-1:0] adp_active_refs;
  input wire [LQ_SD_TAG_W-1:0] adp_tag;
  input wire adp_busy;
  input wire adp_pending;
  input wire [LQ_SD_COUNT_W-1:0] adp_commit_count;
  input wire [LQ_SD_COUNT_W-1:0] adp_update_count;

  // Monitor state; the high words are read through the copies
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LQ_SD_ERRPOW_W-1:0] mon_err_power;
  input wire [PRBS_COUNT_W-1:0] mon_prbs_count;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ERR_HI_W-1:0] mon_err_hi_copy;
  input wire [LQ_SD_WINCNT_W-1:0] mon_err_windows;
  input wire mon_prbs_lock;
  input wire [LQ_SD_DATA_W-1:0] mon_prbs_hi_copy;

  function [LQ_SD_ADDR_W-1:0] reg_addr;
    input [LQ_SD_ADDR_W-1:0] base;
    input [LQ_SD_ADDR_W-1:0] position;
    begin
      reg_addr = base + REG_STRIDE[LQ_SD_ADDR_W-1:0] * position;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  wire                  hit_id = (paddr == LQ_SD_REG_ID);
  wire                  hit_version = (paddr == LQ_SD_REG_VERSION);
  wire                  hit_config = (paddr == LQ_SD_REG_CONFIG);
  wire                  hit_ctrl = (paddr == LQ_SD_REG_CTRL);
  wire                  hit_cmd = (paddr == LQ_SD_REG_CMD);
  wire                  hit_status = (paddr == LQ_SD_REG_STATUS);

  wire                  hit_adapt = (paddr == LQ_SD_REG_ADAPT);
  wire                  hit_commit_intvl = (paddr == LQ_SD_REG_COMMIT_INTVL);
  wire                  hit_ref_unit = (paddr == LQ_SD_REG_REF_UNIT);
  wire                  hit_commit_count = (paddr == LQ_SD_REG_COMMIT_COUNT);
  wire                  hit_update_count = (paddr == LQ_SD_REG_UPDATE_COUNT);

  wire                  hit_err_window = (paddr == LQ_SD_REG_ERR_WINDOW);
  wire                  hit_err_power_lo = (paddr == LQ_SD_REG_ERR_POWER_LO);
  wire                  hit_err_power_hi = (paddr == LQ_SD_REG_ERR_POWER_HI);
  wire                  hit_err_windows = (paddr == LQ_SD_REG_ERR_WINDOWS);
  wire                  hit_prbs_ctrl = (paddr == LQ_SD_REG_PRBS_CTRL);
  wire                  hit_prbs_status = (paddr == LQ_SD_REG_PRBS_STATUS);
  wire                  hit_prbs_err_lo = (paddr == LQ_SD_REG_PRBS_ERR_LO);
  wire                  hit_prbs_err_hi = (paddr == LQ_SD_REG_PRBS_ERR_HI);

  wire [LQ_SD_REFS-1:0] hit_shadow_ref;
  wire [LQ_SD_REFS-1:0] hit_active_ref;

  genvar entry;
  generate
    for (entry = 0; entry < LQ_SD_REFS; entry = entry + 1) begin : g_ref_hit
      localparam [LQ_SD_ADDR_W-1:0] SHADOW_ADDR = reg_addr(LQ_SD_REG_SHADOW_REF0, entry);
      localparam [LQ_SD_ADDR_W-1:0] ACTIVE_ADDR = reg_addr(LQ_SD_REG_ACTIVE_REF0, entry);
      assign hit_shadow_ref[entry] = (paddr == SHADOW_ADDR);
      assign hit_active_ref[entry] = (paddr == ACTIVE_ADDR);
    end
  endgenerate

  wire hit_shadow = |hit_shadow_ref;

  wire dec_read_only = hit_id | hit_version | hit_config | hit_status | hit_commit_count |
      hit_update_count | (|hit_active_ref) | hit_err_power_lo | hit_err_power_hi |
      hit_err_windows | hit_prbs_status | hit_prbs_err_lo | hit_prbs_err_hi;

  wire dec_writable = hit_ctrl | hit_cmd | hit_adapt | hit_commit_intvl | hit_ref_unit |
      hit_shadow | hit_err_window | hit_prbs_ctrl;

  wire dec_mapped = dec_read_only | dec_writable;

  // ---------------------------------------------------------------------------
  // Write checks
  // ---------------------------------------------------------------------------
  wire cmd_commit = pwdata[LQ_SD_CMD_COMMIT];
  wire cmd_prbs_clear = pwdata[LQ_SD_CMD_PRBS_CLEAR];

  wire cmd_reserved = |(pwdata & ~LQ_SD_CMD_MASK);
  wire cmd_any = |(pwdata & LQ_SD_CMD_MASK);
  wire cmd_refused = cmd_reserved | (cmd_any & dp_in_reset) |
      (cmd_commit & (adp_busy | adp_pending));

  wire shadow_refused = adp_busy | adp_pending | dp_in_reset;

  wire [LQ_SD_STEP_W-1:0] wdata_step_acq = pwdata[LQ_SD_ADAPT_STEP_ACQ_LSB+:LQ_SD_STEP_W];
  wire [LQ_SD_STEP_W-1:0] wdata_step_trk = pwdata[LQ_SD_ADAPT_STEP_TRK_LSB+:LQ_SD_STEP_W];
  wire [LQ_SD_UNIT_W-1:0] wdata_ref_unit = pwdata[LQ_SD_UNIT_W-1:0];
  wire [LQ_SD_WINDOW_W-1:0] wdata_err_window = pwdata[LQ_SD_WINDOW_W-1:0];

  wire adapt_bad = (wdata_step_acq > LQ_SD_STEP_MAX[LQ_SD_STEP_W-1:0]) |
      (wdata_step_trk > LQ_SD_STEP_MAX[LQ_SD_STEP_W-1:0]);
  wire ref_unit_bad = (wdata_ref_unit > LQ_SD_UNIT_MAX[LQ_SD_UNIT_W-1:0]);
  wire err_window_bad = (wdata_err_window > LQ_SD_WINDOW_MAX[LQ_SD_WINDOW_W-1:0]);

  wire write_refused = (hit_cmd & cmd_refused) | (hit_shadow & shadow_refused) |
      (hit_adapt & adapt_bad) | (hit_ref_unit & ref_unit_bad) | (hit_err_window & err_window_bad);

  // ---------------------------------------------------------------------------
  // Access phase
  // ---------------------------------------------------------------------------
  wire apb_access = psel & penable & pready;
  wire apb_error = pwrite ? (~dec_writable | write_refused) : ~dec_mapped;
  wire apb_write = apb_access & pwrite & ~apb_error;
  wire apb_read = apb_access & ~pwrite & ~apb_error;

  // Accesses wait out the synchronized reset
  assign pready  = rst_n;
  assign pslverr = apb_access & apb_error;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  reg                      ctrl_dp_reset;
  reg                      ctrl_precode;
  reg                      adapt_run;
  reg                      adapt_track;
  reg [  LQ_SD_STEP_W-1:0] adapt_step_acq;
  reg [  LQ_SD_STEP_W-1:0] adapt_step_trk;
  reg [ LQ_SD_INTVL_W-1:0] commit_intvl;
  reg [  LQ_SD_UNIT_W-1:0] ref_unit;
  reg [LQ_SD_WINDOW_W-1:0] err_window;
  reg                      prbs_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_dp_reset  <= LQ_SD_CTRL_RESET[LQ_SD_CTRL_DP_RESET];
      ctrl_precode   <= LQ_SD_CTRL_RESET[LQ_SD_CTRL_PRECODE];
      adapt_run      <= LQ_SD_ADAPT_RESET[LQ_SD_ADAPT_RUN];
      adapt_track    <= LQ_SD_ADAPT_RESET[LQ_SD_ADAPT_TRACK];
      adapt_step_acq <= LQ_SD_ADAPT_RESET[LQ_SD_ADAPT_STEP_ACQ_LSB+:LQ_SD_STEP_W];
      adapt_step_trk <= LQ_SD_ADAPT_RESET[LQ_SD_ADAPT_STEP_TRK_LSB+:LQ_SD_STEP_W];
      commit_intvl   <= LQ_SD_COMMIT_INTVL_RESET[LQ_SD_INTVL_W-1:0];
      ref_unit       <= LQ_SD_UNIT_RESET[LQ_SD_UNIT_W-1:0];
      err_window     <= LQ_SD_ERR_WINDOW_RESET[LQ_SD_WINDOW_W-1:0];
      prbs_en        <= 1'b0;
    end else if (apb_write) begin
      if (hit_ctrl) begin
        ctrl_dp_reset <= pwdata[LQ_SD_CTRL_DP_RESET];
        ctrl_precode  <= pwdata[LQ_SD_CTRL_PRECODE];
      end
      if (hit_adapt) begin
        adapt_run      <= pwdata[LQ_SD_ADAPT_RUN];
        adapt_track    <= pwdata[LQ_SD_ADAPT_TRACK];
        adapt_step_acq <= wdata_step_acq;
        adapt_step_trk <= wdata_step_trk;
      end
      if (hit_commit_intvl) commit_intvl <= pwdata[LQ_SD_INTVL_W-1:0];
      if (hit_ref_unit) ref_unit <= wdata_ref_unit;
      if (hit_err_window) err_window <= wdata_err_window;
      if (hit_prbs_ctrl) prbs_en <= pwdata[LQ_SD_PRBS_CTRL_EN];
    end
  end

  // The value CTRL.DP_RESET takes at this edge, for the datapath reset
  assign reg_ctrl_dp_reset = ctrl_dp_reset;
  assign reg_ctrl_dp_reset_next = (apb_write & hit_ctrl) ? pwdata[LQ_SD_CTRL_DP_RESET] :
      ctrl_dp_reset;

  assign cfg_precode = ctrl_precode;
  assign cfg_run = adapt_run;
  assign cfg_track = adapt_track;
  assign cfg_step_acq = adapt_step_acq;
  assign cfg_step_trk = adapt_step_trk;
  assign cfg_commit_intvl = commit_intvl;
  assign cfg_ref_unit = ref_unit;
  assign cfg_err_window = err_window;
  assign cfg_prbs_en = prbs_en;

  // ---------------------------------------------------------------------------
  // Strobes to the datapath
  // ---------------------------------------------------------------------------
  wire cmd_write = apb_write & hit_cmd;

  assign reg_commit       = cmd_write & cmd_commit;
  assign reg_prbs_clear   = cmd_write & cmd_prbs_clear;
  assign reg_shadow_we    = apb_write & hit_shadow;
  assign reg_shadow_value = pwdata[LQ_SD_REF_W-1:0];
  assign reg_err_lo_read  = apb_read & hit_err_power_lo;
  assign reg_prbs_lo_read = apb_read & hit_prbs_err_lo;

  integer index;

  always @* begin
    reg_shadow_index = {INDEX_W{1'b0}};
    for (index = 0; index < LQ_SD_REFS; index = index + 1) begin
      if (hit_shadow_ref[index]) reg_shadow_index = index[INDEX_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Grid during the datapath reset
  // ---------------------------------------------------------------------------
  // Entry 4p + c of the grid is 2 U (p + c - 3). The set registers load it at
  // the end of each reset cycle, so the reads take it from REF_UNIT directly
  // to show the grid from the first reset cycle on.
  wire [ LQ_SD_REF_W-1:0] grid_unit2 = {2'b00, ref_unit, 1'b0};
  wire [ LQ_SD_REF_W-1:0] grid_unit4 = {1'b0, ref_unit, 2'b00};
  wire [LQ_SD_REFS_W-1:0] grid_refs;

  generate
    for (entry = 0; entry < LQ_SD_REFS; entry = entry + 1) begin : g_grid
      localparam integer SPAN = (entry / LQ_SD_STATES) + (entry % LQ_SD_STATES) - 3;
      localparam integer MAGNITUDE = (SPAN < 0) ? -SPAN : SPAN;
      wire [LQ_SD_REF_W-1:0] size = ((MAGNITUDE % 2 == 1) ? grid_unit2 : {LQ_SD_REF_W{1'b0}}) +
          ((MAGNITUDE >= 2) ? grid_unit4 : {LQ_SD_REF_W{1'b0}});
      assign grid_refs[entry*LQ_SD_REF_W+:LQ_SD_REF_W] = (SPAN < 0) ? -size : size;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // The datapath state is held in reset, except BUSY, which follows RUN
  wire                    dp_live = ~dp_in_reset;

  reg  [LQ_SD_DATA_W-1:0] version_value;
  reg  [LQ_SD_DATA_W-1:0] config_value;
  reg  [LQ_SD_DATA_W-1:0] ctrl_value;
  reg  [LQ_SD_DATA_W-1:0] status_value;
  reg  [LQ_SD_DATA_W-1:0] adapt_value;

  always @* begin
    version_value                                       = {LQ_SD_DATA_W{1'b0}};
    version_value[LQ_SD_VERSION_MINOR_LSB+:BYTE_W]      = LQ_SD_VERSION_MINOR[BYTE_W-1:0];
    version_value[LQ_SD_VERSION_MAJOR_LSB+:BYTE_W]      = LQ_SD_VERSION_MAJOR[BYTE_W-1:0];

    config_value                                        = {LQ_SD_DATA_W{1'b0}};
    config_value[LQ_SD_CONFIG_BLOCK_LSB+:BYTE_W]        = BLOCK[BYTE_W-1:0];
    config_value[LQ_SD_CONFIG_ADAPT_LSB+:BYTE_W]        = ADAPT_LANES[BYTE_W-1:0];
    config_value[LQ_SD_CONFIG_LANES_LSB+:LANES_FIELD_W] = LANES[LANES_FIELD_W-1:0];

    ctrl_value                                          = {LQ_SD_DATA_W{1'b0}};
    ctrl_value[LQ_SD_CTRL_DP_RESET]                     = ctrl_dp_reset;
    ctrl_value[LQ_SD_CTRL_PRECODE]                      = ctrl_precode;

    status_value                                        = {LQ_SD_DATA_W{1'b0}};
    status_value[LQ_SD_STATUS_DP_RESET]                 = dp_in_reset;
    status_value[LQ_SD_STATUS_BUSY]                     = dp_live & adp_busy;
    status_value[LQ_SD_STATUS_PENDING]                  = dp_live & adp_pending;
    status_value[LQ_SD_STATUS_TAG_LSB+:LQ_SD_TAG_W]     = {LQ_SD_TAG_W{dp_live}} & adp_tag;

    adapt_value                                         = {LQ_SD_DATA_W{1'b0}};
    adapt_value[LQ_SD_ADAPT_RUN]                        = adapt_run;
    adapt_value[LQ_SD_ADAPT_TRACK]                      = adapt_track;
    adapt_value[LQ_SD_ADAPT_STEP_ACQ_LSB+:LQ_SD_STEP_W] = adapt_step_acq;
    adapt_value[LQ_SD_ADAPT_STEP_TRK_LSB+:LQ_SD_STEP_W] = adapt_step_trk;
  end

  // Signed references sign-extended
  wire [LQ_SD_REFS_W-1:0] shadow_refs = dp_in_reset ? grid_refs : adp_shadow_refs;
  wire [LQ_SD_REFS_W-1:0] active_refs = dp_in_reset ? grid_refs : adp_active_refs;
  reg  [LQ_SD_DATA_W-1:0] shadow_read;
  reg  [LQ_SD_DATA_W-1:0] active_read;

  always @* begin
    shadow_read = {LQ_SD_DATA_W{1'b0}};
    active_read = {LQ_SD_DATA_W{1'b0}};
    for (index = 0; index < LQ_SD_REFS; index = index + 1) begin
      shadow_read = shadow_read | ({LQ_SD_DATA_W{hit_shadow_ref[index]}} & {
        {(LQ_SD_DATA_W - LQ_SD_REF_W) {shadow_refs[index*LQ_SD_REF_W+LQ_SD_REF_W-1]}},
        shadow_refs[index*LQ_SD_REF_W+:LQ_SD_REF_W]
      });
      active_read = active_read | ({LQ_SD_DATA_W{hit_active_ref[index]}} & {
        {(LQ_SD_DATA_W - LQ_SD_REF_W) {active_refs[index*LQ_SD_REF_W+LQ_SD_REF_W-1]}},
        active_refs[index*LQ_SD_REF_W+:LQ_SD_REF_W]
      });
    end
  end

  // Counters and monitor results of the datapath
  reg [LQ_SD_DATA_W-1:0] state_read;

  always @* begin
    state_read = {LQ_SD_DATA_W{1'b0}};
    state_read = state_read | ({LQ_SD_DATA_W{hit_commit_count}} & adp_commit_count) |
        ({LQ_SD_DATA_W{hit_update_count}} & adp_update_count) |
        ({LQ_SD_DATA_W{hit_err_power_lo}} & mon_err_power[LQ_SD_DATA_W-1:0]) |
        ({LQ_SD_DATA_W{hit_prbs_err_lo}} & mon_prbs_count[LQ_SD_DATA_W-1:0]) |
        ({LQ_SD_DATA_W{hit_prbs_err_hi}} & mon_prbs_hi_copy);
    state_read[ERR_HI_W-1:0] = state_read[ERR_HI_W-1:0] |
        ({ERR_HI_W{hit_err_power_hi}} & mon_err_hi_copy);
    state_read[LQ_SD_WINCNT_W-1:0] = state_read[LQ_SD_WINCNT_W-1:0] |
        ({LQ_SD_WINCNT_W{hit_err_windows}} & mon_err_windows);
    state_read[LQ_SD_PRBS_STATUS_LOCK] = state_read[LQ_SD_PRBS_STATUS_LOCK] |
        (hit_prbs_status & mon_prbs_lock);
  end

  // One-hot select, so the mux is an AND-OR tree
  reg [LQ_SD_DATA_W-1:0] read_value;

  always @* begin
    read_value = {LQ_SD_DATA_W{1'b0}};

    // Identification and control
    read_value = read_value | ({LQ_SD_DATA_W{hit_id}} & LQ_SD_ID_VALUE) |
        ({LQ_SD_DATA_W{hit_version}} & version_value) |
        ({LQ_SD_DATA_W{hit_config}} & config_value) | ({LQ_SD_DATA_W{hit_ctrl}} & ctrl_value) |
        ({LQ_SD_DATA_W{hit_status}} & status_value);

    // Adaptation and reference sets
    read_value = read_value | ({LQ_SD_DATA_W{hit_adapt}} & adapt_value) | shadow_read | active_read;
    read_value[LQ_SD_INTVL_W-1:0] = read_value[LQ_SD_INTVL_W-1:0] |
        ({LQ_SD_INTVL_W{hit_commit_intvl}} & commit_intvl);
    read_value[LQ_SD_UNIT_W-1:0] = read_value[LQ_SD_UNIT_W-1:0] |
        ({LQ_SD_UNIT_W{hit_ref_unit}} & ref_unit);

    // Monitor
    read_value[LQ_SD_WINDOW_W-1:0] = read_value[LQ_SD_WINDOW_W-1:0] |
        ({LQ_SD_WINDOW_W{hit_err_window}} & err_window);
    read_value[LQ_SD_PRBS_CTRL_EN] = read_value[LQ_SD_PRBS_CTRL_EN] | (hit_prbs_ctrl & prbs_en);

    read_value = read_value | ({LQ_SD_DATA_W{dp_live}} & state_read);
  end

  assign prdata = {LQ_SD_DATA_W{apb_read}} & read_value;

endmodule
