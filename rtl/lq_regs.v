// ============================================================================
// lq_regs.v : APB3 register file and interrupts
// ============================================================================

module lq_regs #(
    parameter integer LANES = 160,
    parameter integer DFE   = 1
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
    reg_ctrl_dp_reset,
    reg_ctrl_dp_reset_next,
    dp_rst_active,
    cfg_los_level,
    cfg_los_window,
    cfg_los_on,
    cfg_los_off,
    cfg_cal_words,
    cfg_cal_shift,
    reg_trim_wr,
    reg_wdata,
    reg_sat_clear,
    reg_cal_start,
    ing_trim,
    ing_sat_count,
    ing_sat_event,
    ing_los,
    ing_los_set,
    ing_los_clear,
    ing_cal_busy,
    ing_cal_done,
    ing_cal_ampl,
    ing_cal_ampl_valid,
    cfg_main_pos,
    cfg_thresh_init,
    cfg_gate_thresh,
    cfg_gate_en,
    reg_shadow_wr,
    reg_shadow_idx,
    reg_commit,
    reg_gate_clear,
    coef_coefs,
    coef_gated,
    coef_tag,
    coef_set,
    coef_shadow_coefs,
    coef_shadow_h1,
    coef_shadow_thr,
    coef_shadow_gated,
    coef_cold,
    coef_pending,
    coef_commit_count,
    reg_prbs_clear,
    reg_seq_start,
    cfg_seq_en,
    tim_rail_event,
    seq_done_event,
    prbs_err_event,
    ctl_run_a,
    ctl_run_t,
    bus_addr,
    bus_wdata,
    bus_write,
    bus_read,
    bus_dp_reset,
    blk_adapt_hit,
    blk_adapt_error,
    blk_adapt_rdata,
    blk_mon_hit,
    blk_mon_error,
    blk_mon_rdata
);

  // Shared constant tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lq_reg_addr.vh"

  // verilog_format: off
  localparam integer COUNT_W       = 32;
  localparam integer SHADOW_IDX_W  = 5;
  localparam integer SHADOW_IDX_H1 = LQ_TAPS;
  localparam integer SHADOW_IDX_T0 = LQ_TAPS + 1;
  localparam integer TRIM_REGS     = LQ_SUBADC / 4;
  localparam integer TRIMS_W       = LQ_SUBADC * LQ_TRIM_W;
  localparam integer BYTE_W        = 8;
  localparam integer LANES_FIELD_W = 8;
  localparam integer VERSION_W     = 8;

  localparam integer LOS_ON_RESET  = LANES * LQ_LOS_ON_PER_LANE;
  localparam integer LOS_OFF_RESET = LANES * LQ_LOS_OFF_PER_LANE;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  // APB
  input wire [LQ_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [LQ_DATA_W-1:0] pwdata;
  output wire [LQ_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // Control
  output wire reg_ctrl_dp_reset;
  output wire reg_ctrl_dp_reset_next;
  input wire dp_rst_active;

  // Ingress
  output wire [LQ_LOS_LEVEL_W-1:0] cfg_los_level;
  output wire [LQ_LOS_WINDOW_W-1:0] cfg_los_window;
  output wire [LQ_LOS_COUNT_W-1:0] cfg_los_on;
  output wire [LQ_LOS_COUNT_W-1:0] cfg_los_off;
  output wire [LQ_CAL_WORDS_W-1:0] cfg_cal_words;
  output wire [LQ_CAL_SHIFT_W-1:0] cfg_cal_shift;
  output wire [TRIM_REGS-1:0] reg_trim_wr;
  output wire [LQ_DATA_W-1:0] reg_wdata;
  output wire reg_sat_clear;
  output wire reg_cal_start;
  input wire [TRIMS_W-1:0] ing_trim;
  input wire [COUNT_W-1:0] ing_sat_count;
  input wire ing_sat_event;
  input wire ing_los;
  input wire ing_los_set;
  input wire ing_los_clear;
  input wire ing_cal_busy;
  input wire ing_cal_done;
  input wire [LQ_CAL_AMPL_W-1:0] ing_cal_ampl;
  input wire ing_cal_ampl_valid;

  // Coefficient sets
  output wire [LQ_MAIN_W-1:0] cfg_main_pos;
  output wire [LQ_THRS_W-1:0] cfg_thresh_init;
  output wire [LQ_GATE_THRESH_W-1:0] cfg_gate_thresh;
  output wire cfg_gate_en;
  output wire reg_shadow_wr;
  output reg [SHADOW_IDX_W-1:0] reg_shadow_idx;
  output wire reg_commit;
  output wire reg_gate_clear;
  input wire [LQ_COEFS_W-1:0] coef_coefs;
  input wire [LQ_TAPS-1:0] coef_gated;
  input wire [LQ_TAG_W-1:0] coef_tag;
  input wire [LQ_COEFS_W-1:0] coef_shadow_coefs;
  input wire [LQ_THRS_W-1:0] coef_shadow_thr;
  input wire [LQ_TAPS-1:0] coef_shadow_gated;
  input wire coef_cold;
  input wire coef_pending;
  input wire [COUNT_W-1:0] coef_commit_count;

  // The bundle is read only for h1 and thresholds, and h1 not at all in the
  // FFE-only variant
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LQ_SET_W-1:0] coef_set;
  input wire [LQ_H1_W-1:0] coef_shadow_h1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Adaptation, timing recovery, monitor and sequencer
  output wire reg_prbs_clear;
  output wire reg_seq_start;
  input wire cfg_seq_en;
  input wire tim_rail_event;
  input wire seq_done_event;
  input wire prbs_err_event;
  input wire ctl_run_a;
  input wire ctl_run_t;

  // Register bus to the sub-blocks
  output wire [LQ_ADDR_W-1:0] bus_addr;
  output wire [LQ_DATA_W-1:0] bus_wdata;
  output wire bus_write;
  output wire bus_read;
  output wire bus_dp_reset;
  input wire blk_adapt_hit;
  input wire blk_adapt_error;
  input wire [LQ_DATA_W-1:0] blk_adapt_rdata;
  input wire blk_mon_hit;
  input wire blk_mon_error;
  input wire [LQ_DATA_W-1:0] blk_mon_rdata;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  wire                 hit_id = (paddr == LQ_REG_ID);
  wire                 hit_config = (paddr == LQ_REG_CONFIG);
  wire                 hit_ctrl = (paddr == LQ_REG_CTRL);
  wire                 hit_cmd = (paddr == LQ_REG_CMD);
  wire                 hit_irq_status = (paddr == LQ_REG_IRQ_STATUS);
  wire                 hit_irq_enable = (paddr == LQ_REG_IRQ_ENABLE);
  wire                 hit_status = (paddr == LQ_REG_STATUS);

  wire                 hit_sat_count = (paddr == LQ_REG_SAT_COUNT);
  wire                 hit_los_level = (paddr == LQ_REG_LOS_LEVEL);
  wire                 hit_los_window = (paddr == LQ_REG_LOS_WINDOW);
  wire                 hit_los_on = (paddr == LQ_REG_LOS_ON);
  wire                 hit_los_off = (paddr == LQ_REG_LOS_OFF);
  wire                 hit_cal_words = (paddr == LQ_REG_CAL_WORDS);
  wire                 hit_cal_shift = (paddr == LQ_REG_CAL_SHIFT);
  wire                 hit_cal_ampl = (paddr == LQ_REG_CAL_AMPL);

  wire                 hit_main_pos = (paddr == LQ_REG_MAIN_POS);
  wire                 hit_gate_thresh = (paddr == LQ_REG_GATE_THRESH);
  wire                 hit_gate_ctrl = (paddr == LQ_REG_GATE_CTRL);
  wire                 hit_active_gated = (paddr == LQ_REG_ACTIVE_GATED);
  wire                 hit_shadow_gated = (paddr == LQ_REG_SHADOW_GATED);
  wire                 hit_commit_count = (paddr == LQ_REG_COMMIT_COUNT);

  // h1 registers exist only with the DFE
  wire                 hit_shadow_h1 = (DFE != 0) && (paddr == LQ_REG_SHADOW_H1);
  wire                 hit_active_h1 = (DFE != 0) && (paddr == LQ_REG_ACTIVE_H1);

  wire [TRIM_REGS-1:0] hit_trim;
  wire [  LQ_TAPS-1:0] hit_shadow_coef;
  wire [  LQ_TAPS-1:0] hit_active_coef;
  wire [ LQ_THR_N-1:0] hit_shadow_thr;
  wire [ LQ_THR_N-1:0] hit_active_thr;
  wire [ LQ_THR_N-1:0] hit_thresh_init;

  genvar index;
  generate
    for (index = 0; index < TRIM_REGS; index = index + 1) begin : g_trim_hit
      localparam [LQ_ADDR_W-1:0] ADDR = reg_addr(LQ_REG_TRIM0, index);
      assign hit_trim[index] = (paddr == ADDR);
    end

    for (index = 0; index < LQ_TAPS; index = index + 1) begin : g_coef_hit
      localparam [LQ_ADDR_W-1:0] SHADOW_ADDR = reg_addr(LQ_REG_SHADOW_C0, index);
      localparam [LQ_ADDR_W-1:0] ACTIVE_ADDR = reg_addr(LQ_REG_ACTIVE_C0, index);
      assign hit_shadow_coef[index] = (paddr == SHADOW_ADDR);
      assign hit_active_coef[index] = (paddr == ACTIVE_ADDR);
    end

    for (index = 0; index < LQ_THR_N; index = index + 1) begin : g_thr_hit
      localparam [LQ_ADDR_W-1:0] SHADOW_ADDR = reg_addr(LQ_REG_SHADOW_T0, index);
      localparam [LQ_ADDR_W-1:0] ACTIVE_ADDR = reg_addr(LQ_REG_ACTIVE_T0, index);
      localparam [LQ_ADDR_W-1:0] INIT_ADDR = reg_addr(LQ_REG_THRESH_INIT0, index);
      assign hit_shadow_thr[index]  = (paddr == SHADOW_ADDR);
      assign hit_active_thr[index]  = (paddr == ACTIVE_ADDR);
      assign hit_thresh_init[index] = (paddr == INIT_ADDR);
    end
  endgenerate

  wire hit_shadow = (|hit_shadow_coef) | hit_shadow_h1 | (|hit_shadow_thr);

  wire dec_read_only = hit_id | hit_config | hit_status | hit_sat_count | hit_cal_ampl |
      (|hit_active_coef) | hit_active_h1 | (|hit_active_thr) | hit_active_gated |
      hit_shadow_gated | hit_commit_count;

  wire dec_writable = hit_ctrl | hit_cmd | hit_irq_status | hit_irq_enable | (|hit_trim) |
      hit_los_level | hit_los_window | hit_los_on | hit_los_off | hit_cal_words | hit_cal_shift |
      hit_shadow | hit_main_pos | hit_gate_thresh | hit_gate_ctrl | (|hit_thresh_init);

  wire dec_mapped = dec_read_only | dec_writable;

  // ---------------------------------------------------------------------------
  // Write checks
  // ---------------------------------------------------------------------------
  wire cmd_commit = pwdata[LQ_CMD_COMMIT];
  wire cmd_sat_clear = pwdata[LQ_CMD_SAT_CLEAR];
  wire cmd_cal_start = pwdata[LQ_CMD_CAL_START];
  wire cmd_gate_clear = pwdata[LQ_CMD_GATE_CLEAR];
  wire cmd_prbs_clear = pwdata[LQ_CMD_PRBS_CLEAR];
  wire cmd_seq_start = pwdata[LQ_CMD_SEQ_START];

  // Any command bit is refused during the datapath reset
  wire cmd_reserved = |(pwdata & ~LQ_CMD_MASK);
  wire cmd_refused = cmd_reserved | ((|(pwdata & LQ_CMD_MASK)) & dp_rst_active) |
      (cmd_commit & (coef_pending | ctl_run_a)) | (cmd_cal_start & ing_cal_busy) |
      (cmd_seq_start & ~cfg_seq_en);

  wire trim_refused = ing_cal_busy | dp_rst_active;
  wire shadow_refused = coef_pending | ctl_run_a | dp_rst_active;

  wire [LQ_MAIN_W-1:0] wdata_main_pos = pwdata[LQ_MAIN_W-1:0];
  wire [LQ_LOS_WINDOW_W-1:0] wdata_los_window = pwdata[LQ_LOS_WINDOW_W-1:0];
  wire [LQ_CAL_SHIFT_W-1:0] wdata_cal_shift = pwdata[LQ_CAL_SHIFT_W-1:0];

  wire main_pos_bad = (wdata_main_pos < LQ_MAIN_MIN[LQ_MAIN_W-1:0]) |
      (wdata_main_pos > LQ_MAIN_MAX[LQ_MAIN_W-1:0]);
  wire los_window_bad = (wdata_los_window == {LQ_LOS_WINDOW_W{1'b0}});
  wire cal_shift_bad = (wdata_cal_shift > LQ_CAL_SHIFT_MAX[LQ_CAL_SHIFT_W-1:0]);

  wire write_refused = (hit_cmd & cmd_refused) | ((|hit_trim) & trim_refused) |
      (hit_shadow & shadow_refused) | (hit_main_pos & main_pos_bad) |
      (hit_los_window & los_window_bad) | (hit_cal_shift & cal_shift_bad);

  // ---------------------------------------------------------------------------
  // Access phase
  // ---------------------------------------------------------------------------
  wire apb_access = psel & penable & pready;
  wire blk_hit = blk_adapt_hit | blk_mon_hit;
  wire blk_error = blk_adapt_error | blk_mon_error;
  wire own_error = pwrite ? (~dec_writable | write_refused) : ~dec_mapped;
  wire apb_error = blk_hit ? blk_error : own_error;
  wire apb_write = apb_access & pwrite & ~apb_error;
  wire apb_read = apb_access & ~pwrite & ~apb_error;

  // The sub-blocks decide their own errors and apply their own writes
  assign bus_addr     = paddr;
  assign bus_wdata    = pwdata;
  assign bus_write    = apb_access & pwrite;
  assign bus_read     = apb_access & ~pwrite;
  assign bus_dp_reset = dp_rst_active;

  // Accesses wait out the synchronized reset
  assign pready       = rst_n;
  assign pslverr      = apb_access & apb_error;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  reg                        ctrl_dp_reset;
  reg [        LQ_IRQ_N-1:0] irq_status;
  reg [        LQ_IRQ_N-1:0] irq_enable;
  reg [  LQ_LOS_LEVEL_W-1:0] los_level;
  reg [ LQ_LOS_WINDOW_W-1:0] los_window;
  reg [  LQ_LOS_COUNT_W-1:0] los_on;
  reg [  LQ_LOS_COUNT_W-1:0] los_off;
  reg [  LQ_CAL_WORDS_W-1:0] cal_words;
  reg [  LQ_CAL_SHIFT_W-1:0] cal_shift;
  reg [       LQ_MAIN_W-1:0] main_pos;
  reg [LQ_GATE_THRESH_W-1:0] gate_thresh;
  reg                        gate_en;
  reg [       LQ_THRS_W-1:0] thresh_init;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_dp_reset <= 1'b0;
      irq_enable <= {LQ_IRQ_N{1'b0}};
      los_level <= LQ_LOS_LEVEL_RESET[LQ_LOS_LEVEL_W-1:0];
      los_window <= LQ_LOS_WINDOW_RESET[LQ_LOS_WINDOW_W-1:0];
      los_on <= LOS_ON_RESET[LQ_LOS_COUNT_W-1:0];
      los_off <= LOS_OFF_RESET[LQ_LOS_COUNT_W-1:0];
      cal_words <= LQ_CAL_WORDS_RESET[LQ_CAL_WORDS_W-1:0];
      cal_shift <= LQ_CAL_SHIFT_RESET[LQ_CAL_SHIFT_W-1:0];
      main_pos <= LQ_MAIN_POS_RESET[LQ_MAIN_W-1:0];
      gate_thresh <= LQ_GATE_THRESH_RESET[LQ_GATE_THRESH_W-1:0];
      gate_en <= LQ_GATE_CTRL_RESET[LQ_GATE_CTRL_EN];
      thresh_init <= {
        LQ_THRESH_INIT2_RESET[LQ_THR_W-1:0],
        LQ_THRESH_INIT1_RESET[LQ_THR_W-1:0],
        LQ_THRESH_INIT0_RESET[LQ_THR_W-1:0]
      };
    end else if (apb_write) begin
      if (hit_ctrl) ctrl_dp_reset <= pwdata[LQ_CTRL_DP_RESET];
      if (hit_irq_enable) irq_enable <= pwdata[LQ_IRQ_N-1:0] & LQ_IRQ_MASK;
      if (hit_los_level) los_level <= pwdata[LQ_LOS_LEVEL_W-1:0];
      if (hit_los_window) los_window <= wdata_los_window;
      if (hit_los_on) los_on <= pwdata[LQ_LOS_COUNT_W-1:0];
      if (hit_los_off) los_off <= pwdata[LQ_LOS_COUNT_W-1:0];
      if (hit_cal_words) cal_words <= pwdata[LQ_CAL_WORDS_W-1:0];
      if (hit_cal_shift) cal_shift <= wdata_cal_shift;
      if (hit_main_pos) main_pos <= wdata_main_pos;
      if (hit_gate_thresh) gate_thresh <= pwdata[LQ_GATE_THRESH_W-1:0];
      if (hit_gate_ctrl) gate_en <= pwdata[LQ_GATE_CTRL_EN];
      if (hit_thresh_init[0]) thresh_init[0*LQ_THR_W+:LQ_THR_W] <= pwdata[LQ_THR_W-1:0];
      if (hit_thresh_init[1]) thresh_init[1*LQ_THR_W+:LQ_THR_W] <= pwdata[LQ_THR_W-1:0];
      if (hit_thresh_init[2]) thresh_init[2*LQ_THR_W+:LQ_THR_W] <= pwdata[LQ_THR_W-1:0];
    end
  end

  // The value CTRL.DP_RESET takes at this edge, for the datapath reset
  assign reg_ctrl_dp_reset = ctrl_dp_reset;
  assign reg_ctrl_dp_reset_next = (apb_write & hit_ctrl) ? pwdata[LQ_CTRL_DP_RESET] : ctrl_dp_reset;

  assign cfg_los_level   = los_level;
  assign cfg_los_window  = los_window;
  assign cfg_los_on      = los_on;
  assign cfg_los_off     = los_off;
  assign cfg_cal_words   = cal_words;
  assign cfg_cal_shift   = cal_shift;
  assign cfg_main_pos    = main_pos;
  assign cfg_gate_thresh = gate_thresh;
  assign cfg_gate_en     = gate_en;
  assign cfg_thresh_init = thresh_init;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  wire [LQ_IRQ_N-1:0] irq_set;
  wire [LQ_IRQ_N-1:0] irq_clear;

  assign irq_set[LQ_IRQ_LOS_SET]    = ing_los_set;
  assign irq_set[LQ_IRQ_LOS_CLEAR]  = ing_los_clear;
  assign irq_set[LQ_IRQ_SAT]        = ing_sat_event;
  assign irq_set[LQ_IRQ_CAL_DONE]   = ing_cal_done;
  assign irq_set[LQ_IRQ_PHASE_RAIL] = tim_rail_event;
  assign irq_set[LQ_IRQ_SEQ_DONE]   = seq_done_event;
  assign irq_set[LQ_IRQ_PRBS_ERR]   = prbs_err_event;

  assign irq_clear                  = {LQ_IRQ_N{apb_write & hit_irq_status}} & pwdata[LQ_IRQ_N-1:0];

  // A hardware set in the same cycle as a clear wins
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {LQ_IRQ_N{1'b0}};
    end else begin
      irq_status <= ((irq_status & ~irq_clear) | irq_set) & LQ_IRQ_MASK;
    end
  end

  assign irq = |(irq_status & irq_enable);

  // ---------------------------------------------------------------------------
  // Strobes to the datapath
  // ---------------------------------------------------------------------------
  wire cmd_write = apb_write & hit_cmd;

  assign reg_wdata      = pwdata;
  assign reg_trim_wr    = {TRIM_REGS{apb_write}} & hit_trim;
  assign reg_sat_clear  = cmd_write & cmd_sat_clear;
  assign reg_cal_start  = cmd_write & cmd_cal_start;
  assign reg_commit     = cmd_write & cmd_commit;
  assign reg_gate_clear = cmd_write & cmd_gate_clear;
  assign reg_prbs_clear = cmd_write & cmd_prbs_clear;
  assign reg_seq_start  = cmd_write & cmd_seq_start;
  assign reg_shadow_wr  = apb_write & hit_shadow;

  integer tap;
  integer thr;

  always @* begin
    reg_shadow_idx = {SHADOW_IDX_W{1'b0}};
    for (tap = 0; tap < LQ_TAPS; tap = tap + 1) begin
      if (hit_shadow_coef[tap]) reg_shadow_idx = tap[SHADOW_IDX_W-1:0];
    end
    if (hit_shadow_h1) reg_shadow_idx = SHADOW_IDX_H1[SHADOW_IDX_W-1:0];
    for (thr = 0; thr < LQ_THR_N; thr = thr + 1) begin
      if (hit_shadow_thr[thr])
        reg_shadow_idx = SHADOW_IDX_T0[SHADOW_IDX_W-1:0] + thr[SHADOW_IDX_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  wire [LQ_DATA_W-1:0] config_value = {
    LQ_VERSION_MAJOR[VERSION_W-1:0],
    LQ_VERSION_MINOR[VERSION_W-1:0],
    LANES[LANES_FIELD_W-1:0],
    {(BYTE_W - 1) {1'b0}},
    (DFE != 0)
  };

  wire [LQ_DATA_W-1:0] status_value;
  assign status_value[LQ_STATUS_LOS] = ing_los;
  assign status_value[LQ_STATUS_CAL_BUSY] = ing_cal_busy;
  assign status_value[LQ_STATUS_DP_RESET] = dp_rst_active;
  assign status_value[LQ_STATUS_PENDING] = coef_pending;
  assign status_value[LQ_STATUS_TAG_LSB+:LQ_TAG_W] = coef_tag;
  assign status_value[LQ_STATUS_ADAPT_RUN] = ctl_run_a;
  assign status_value[LQ_STATUS_TIMING_RUN] = ctl_run_t;
  assign status_value[LQ_DATA_W-1:LQ_STATUS_TIMING_RUN+1] = {
    (LQ_DATA_W - LQ_STATUS_TIMING_RUN - 1) {1'b0}
  };

  // The software field of h1 is kept as literals for the header generator. A
  // mismatch with the datapath format instantiates a missing module, so
  // elaboration stops.
  generate
    if ((LQ_H1_FIELD_W != LQ_H1_W) || (LQ_H1_FIELD_FRAC != LQ_H1_FRAC)) begin : g_h1_field_check
      lq_error_h1_field_mismatch u_h1_field_check ();
    end
  endgenerate

  // The sets read as the cold start (shadow) and 0 (active) while the cold
  // start is loaded, as the set registers have no reset of their own
  wire [  LQ_H1_W-1:0] shadow_h1 = {LQ_H1_W{~coef_cold}} & coef_shadow_h1;
  wire [  LQ_H1_W-1:0] active_h1 = {LQ_H1_W{~coef_cold}} & coef_set[LQ_SET_H1_LSB+:LQ_H1_W];
  wire [LQ_THRS_W-1:0] active_thr = coef_set[LQ_SET_THR_LSB+:LQ_THRS_W];

  // Signed fields sign-extended, trim bytes with bit 7 at zero
  wire [TRIM_REGS*LQ_DATA_W-1:0] trim_read;
  wire [  LQ_TAPS*LQ_DATA_W-1:0] shadow_coef_read;
  wire [  LQ_TAPS*LQ_DATA_W-1:0] active_coef_read;
  wire [ LQ_THR_N*LQ_DATA_W-1:0] shadow_thr_read;
  wire [ LQ_THR_N*LQ_DATA_W-1:0] active_thr_read;
  wire [ LQ_THR_N*LQ_DATA_W-1:0] thresh_init_read;

  generate
    for (index = 0; index < LQ_SUBADC; index = index + 1) begin : g_trim_read
      wire [LQ_TRIM_W-1:0] trim = ing_trim[index*LQ_TRIM_W+:LQ_TRIM_W];
      assign trim_read[index*BYTE_W+:BYTE_W] = {1'b0, trim};
    end

    for (index = 0; index < LQ_TAPS; index = index + 1) begin : g_coef_read
      localparam [LQ_TAP_W-1:0] TAP_ID = index;
      wire [LQ_COEF_W-1:0] cold = ({1'b0, main_pos} == TAP_ID) ? LQ_COEF_UNITY[LQ_COEF_W-1:0] :
          {LQ_COEF_W{1'b0}};
      wire [LQ_COEF_W-1:0] shadow = coef_cold ? cold : coef_shadow_coefs[index*LQ_COEF_W+:LQ_COEF_W];
      wire [LQ_COEF_W-1:0] active = {LQ_COEF_W{~coef_cold}} & coef_coefs[index*LQ_COEF_W+:LQ_COEF_W];
      assign shadow_coef_read[index*LQ_DATA_W+:LQ_DATA_W] = {
        {(LQ_DATA_W - LQ_COEF_W) {shadow[LQ_COEF_W-1]}}, shadow
      };
      assign active_coef_read[index*LQ_DATA_W+:LQ_DATA_W] = {
        {(LQ_DATA_W - LQ_COEF_W) {active[LQ_COEF_W-1]}}, active
      };
    end

    for (index = 0; index < LQ_THR_N; index = index + 1) begin : g_thr_read
      wire [LQ_THR_W-1:0] init = thresh_init[index*LQ_THR_W+:LQ_THR_W];
      wire [LQ_THR_W-1:0] shadow = coef_cold ? init : coef_shadow_thr[index*LQ_THR_W+:LQ_THR_W];
      wire [LQ_THR_W-1:0] active = {LQ_THR_W{~coef_cold}} & active_thr[index*LQ_THR_W+:LQ_THR_W];
      assign shadow_thr_read[index*LQ_DATA_W+:LQ_DATA_W] = {
        {(LQ_DATA_W - LQ_THR_W) {shadow[LQ_THR_W-1]}}, shadow
      };
      assign active_thr_read[index*LQ_DATA_W+:LQ_DATA_W] = {
        {(LQ_DATA_W - LQ_THR_W) {active[LQ_THR_W-1]}}, active
      };
      assign thresh_init_read[index*LQ_DATA_W+:LQ_DATA_W] = {
        {(LQ_DATA_W - LQ_THR_W) {init[LQ_THR_W-1]}}, init
      };
    end
  endgenerate

  wire [LQ_DATA_W-1:0] shadow_h1_read = {{(LQ_DATA_W - LQ_H1_W) {shadow_h1[LQ_H1_W-1]}}, shadow_h1};
  wire [LQ_DATA_W-1:0] active_h1_read = {{(LQ_DATA_W - LQ_H1_W) {active_h1[LQ_H1_W-1]}}, active_h1};

  // One-hot select, so the mux is an AND-OR tree
  reg [LQ_DATA_W-1:0] read_value;

  always @* begin
    read_value = {LQ_DATA_W{1'b0}};

    // Identification and control
    read_value = read_value | ({LQ_DATA_W{hit_id}} & LQ_ID_VALUE);
    read_value = read_value | ({LQ_DATA_W{hit_config}} & config_value);
    read_value = read_value | ({LQ_DATA_W{hit_status}} & status_value);
    read_value[LQ_CTRL_DP_RESET] = read_value[LQ_CTRL_DP_RESET] | (hit_ctrl & ctrl_dp_reset);
    read_value[LQ_IRQ_N-1:0] = read_value[LQ_IRQ_N-1:0] |
        ({LQ_IRQ_N{hit_irq_status}} & irq_status) | ({LQ_IRQ_N{hit_irq_enable}} & irq_enable);

    // Ingress
    for (tap = 0; tap < TRIM_REGS; tap = tap + 1) begin
      read_value = read_value | ({LQ_DATA_W{hit_trim[tap]}} & trim_read[tap*LQ_DATA_W+:LQ_DATA_W]);
    end
    read_value = read_value | ({LQ_DATA_W{hit_sat_count}} & ing_sat_count);
    read_value[LQ_LOS_LEVEL_W-1:0] = read_value[LQ_LOS_LEVEL_W-1:0] |
        ({LQ_LOS_LEVEL_W{hit_los_level}} & los_level);
    read_value[LQ_LOS_WINDOW_W-1:0] = read_value[LQ_LOS_WINDOW_W-1:0] |
        ({LQ_LOS_WINDOW_W{hit_los_window}} & los_window);
    read_value[LQ_LOS_COUNT_W-1:0] = read_value[LQ_LOS_COUNT_W-1:0] |
        ({LQ_LOS_COUNT_W{hit_los_on}} & los_on) | ({LQ_LOS_COUNT_W{hit_los_off}} & los_off);
    read_value[LQ_CAL_WORDS_W-1:0] = read_value[LQ_CAL_WORDS_W-1:0] |
        ({LQ_CAL_WORDS_W{hit_cal_words}} & cal_words);
    read_value[LQ_CAL_SHIFT_W-1:0] = read_value[LQ_CAL_SHIFT_W-1:0] |
        ({LQ_CAL_SHIFT_W{hit_cal_shift}} & cal_shift);
    read_value[LQ_CAL_AMPL_W-1:0] = read_value[LQ_CAL_AMPL_W-1:0] |
        ({LQ_CAL_AMPL_W{hit_cal_ampl}} & ing_cal_ampl);
    read_value[LQ_CAL_AMPL_VALID] = read_value[LQ_CAL_AMPL_VALID] |
        (hit_cal_ampl & ing_cal_ampl_valid);

    // Coefficient sets
    for (tap = 0; tap < LQ_TAPS; tap = tap + 1) begin
      read_value = read_value |
          ({LQ_DATA_W{hit_shadow_coef[tap]}} & shadow_coef_read[tap*LQ_DATA_W+:LQ_DATA_W]) |
          ({LQ_DATA_W{hit_active_coef[tap]}} & active_coef_read[tap*LQ_DATA_W+:LQ_DATA_W]);
    end
    for (thr = 0; thr < LQ_THR_N; thr = thr + 1) begin
      read_value = read_value |
          ({LQ_DATA_W{hit_shadow_thr[thr]}} & shadow_thr_read[thr*LQ_DATA_W+:LQ_DATA_W]) |
          ({LQ_DATA_W{hit_active_thr[thr]}} & active_thr_read[thr*LQ_DATA_W+:LQ_DATA_W]) |
          ({LQ_DATA_W{hit_thresh_init[thr]}} & thresh_init_read[thr*LQ_DATA_W+:LQ_DATA_W]);
    end
    read_value = read_value | ({LQ_DATA_W{hit_shadow_h1}} & shadow_h1_read) |
        ({LQ_DATA_W{hit_active_h1}} & active_h1_read) |
        ({LQ_DATA_W{hit_commit_count}} & coef_commit_count);
    read_value[LQ_MAIN_W-1:0] = read_value[LQ_MAIN_W-1:0] | ({LQ_MAIN_W{hit_main_pos}} & main_pos);
    read_value[LQ_GATE_THRESH_W-1:0] = read_value[LQ_GATE_THRESH_W-1:0] |
        ({LQ_GATE_THRESH_W{hit_gate_thresh}} & gate_thresh);
    read_value[LQ_GATE_CTRL_EN] = read_value[LQ_GATE_CTRL_EN] | (hit_gate_ctrl & gate_en);
    read_value[LQ_TAPS-1:0] = read_value[LQ_TAPS-1:0] |
        ({LQ_TAPS{hit_active_gated & ~coef_cold}} & coef_gated) |
        ({LQ_TAPS{hit_shadow_gated & ~coef_cold}} & coef_shadow_gated);
  end

  assign prdata = ({LQ_DATA_W{apb_read}} & read_value) | blk_adapt_rdata | blk_mon_rdata;

endmodule
