// ============================================================================
// lq_regs_mon.v : monitor, PRBS checker and sequencer registers
// ============================================================================

module lq_regs_mon #(
    parameter integer DFE = 1
) (
    clk,
    rst_n,
    bus_addr,
    bus_wdata,
    bus_write,
    bus_read,
    blk_hit,
    blk_error,
    blk_rdata,
    cfg_mon_en,
    cfg_mon_window,
    cfg_prbs_en,
    cfg_seq_en,
    cfg_seq_auto,
    cfg_len_offset,
    cfg_len_timing,
    cfg_len_ffe,
    cfg_len_dfe,
    reg_prbs_lo_read,
    mon_errpow,
    mon_errcnt,
    mon_count,
    mon_hist,
    prbs_lock,
    prbs_count,
    prbs_hi_copy,
    seq_step,
    seq_done,
    seq_frozen
);

  // Shared constant tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "lq_reg_addr.vh"

  // verilog_format: off
  localparam integer COUNT_W     = 32;
  localparam integer ERRPOW_HI_W = LQ_ERRPOW_W - LQ_DATA_W;
  localparam integer BIN_W       = $clog2(LQ_HIST_BINS);
  localparam integer WORD_SHIFT  = 2;
  localparam integer SEQ_CTRL_W  = LQ_SEQ_CTRL_AUTO + 1;
  localparam integer HAS_DFE     = (DFE != 0) ? 1 : 0;
  localparam integer ABOVE_W     = LQ_ADDR_W - WORD_SHIFT - BIN_W;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  // Register bus
  input wire [LQ_ADDR_W-1:0] bus_addr;
  input wire [LQ_DATA_W-1:0] bus_wdata;
  input wire bus_write;
  input wire bus_read;
  output wire blk_hit;
  output wire blk_error;
  output wire [LQ_DATA_W-1:0] blk_rdata;

  // Monitor and PRBS checker
  output wire cfg_mon_en;
  output wire [LQ_MON_WINDOW_W-1:0] cfg_mon_window;
  output wire cfg_prbs_en;
  output wire reg_prbs_lo_read;
  input wire [LQ_LEVELS*LQ_ERRPOW_W-1:0] mon_errpow;
  input wire [LQ_LEVELS*LQ_ERRCNT_W-1:0] mon_errcnt;
  input wire [COUNT_W-1:0] mon_count;
  input wire [LQ_HIST_BINS*LQ_HIST_BIN_W-1:0] mon_hist;
  input wire prbs_lock;
  input wire [LQ_DATA_W-1:0] prbs_hi_copy;

  // The upper half is read through the monitor's copy
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LQ_PRBS_ERR_W-1:0] prbs_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sequencer
  output wire cfg_seq_en;
  output wire cfg_seq_auto;
  output wire [LQ_SEQ_LEN_W-1:0] cfg_len_offset;
  output wire [LQ_SEQ_LEN_W-1:0] cfg_len_timing;
  output wire [LQ_SEQ_LEN_W-1:0] cfg_len_ffe;
  output wire [LQ_SEQ_LEN_W-1:0] cfg_len_dfe;
  input wire [LQ_SEQ_STEP_W-1:0] seq_step;
  input wire [LQ_SEQ_DONE_W-1:0] seq_done;
  input wire seq_frozen;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  wire hit_mon_ctrl = (bus_addr == LQ_REG_MON_CTRL);
  wire hit_mon_window = (bus_addr == LQ_REG_MON_WINDOW);
  wire hit_mon_count = (bus_addr == LQ_REG_MON_COUNT);
  wire hit_prbs_ctrl = (bus_addr == LQ_REG_PRBS_CTRL);
  wire hit_prbs_status = (bus_addr == LQ_REG_PRBS_STATUS);
  wire hit_prbs_err_lo = (bus_addr == LQ_REG_PRBS_ERR_LO);
  wire hit_prbs_err_hi = (bus_addr == LQ_REG_PRBS_ERR_HI);

  wire hit_seq_ctrl = (bus_addr == LQ_REG_SEQ_CTRL);
  wire hit_seq_state = (bus_addr == LQ_REG_SEQ_STATE);
  wire hit_len_offset = (bus_addr == LQ_REG_SEQ_LEN_OFFSET);
  wire hit_len_timing = (bus_addr == LQ_REG_SEQ_LEN_TIMING);
  wire hit_len_ffe = (bus_addr == LQ_REG_SEQ_LEN_FFE);

  // The DFE step and its length exist only with the DFE
  wire hit_len_dfe = (HAS_DFE != 0) && (bus_addr == LQ_REG_SEQ_LEN_DFE);

  // The bin is the word offset from the first bin, and any other address
  // leaves bits above the range set
  wire [LQ_ADDR_W-1:0] hist_offset = bus_addr - LQ_REG_HIST0;
  wire [BIN_W-1:0] hist_bin = hist_offset[WORD_SHIFT+:BIN_W];
  wire hit_hist = (hist_offset[LQ_ADDR_W-1:WORD_SHIFT+BIN_W] == {ABOVE_W{1'b0}}) &&
      (hist_offset[WORD_SHIFT-1:0] == {WORD_SHIFT{1'b0}});

  wire [LQ_LEVELS-1:0] hit_errpow_lo;
  wire [LQ_LEVELS-1:0] hit_errpow_hi;
  wire [LQ_LEVELS-1:0] hit_errcnt;

  genvar index;
  generate
    for (index = 0; index < LQ_LEVELS; index = index + 1) begin : g_level_hit
      localparam integer LO_OFFSET = index * LQ_ERRPOW_STRIDE;
      localparam integer HI_OFFSET = LO_OFFSET + LQ_REG_STRIDE;
      localparam [LQ_ADDR_W-1:0] LO_ADDR = LQ_REG_ERRPOW0_LO + LO_OFFSET[LQ_ADDR_W-1:0];
      localparam [LQ_ADDR_W-1:0] HI_ADDR = LQ_REG_ERRPOW0_LO + HI_OFFSET[LQ_ADDR_W-1:0];
      localparam [LQ_ADDR_W-1:0] COUNT_ADDR = reg_addr(LQ_REG_ERRCNT0, index);
      assign hit_errpow_lo[index] = (bus_addr == LO_ADDR);
      assign hit_errpow_hi[index] = (bus_addr == HI_ADDR);
      assign hit_errcnt[index]    = (bus_addr == COUNT_ADDR);
    end
  endgenerate

  wire dec_read_only = (|hit_errpow_lo) | (|hit_errpow_hi) | (|hit_errcnt) | hit_mon_count |
      hit_prbs_status | hit_prbs_err_lo | hit_prbs_err_hi | hit_seq_state | hit_hist;

  wire dec_writable = hit_mon_ctrl | hit_mon_window | hit_prbs_ctrl | hit_seq_ctrl |
      hit_len_offset | hit_len_timing | hit_len_ffe | hit_len_dfe;

  // ---------------------------------------------------------------------------
  // Write checks
  // ---------------------------------------------------------------------------
  wire [LQ_MON_WINDOW_W-1:0] wdata_mon_window = bus_wdata[LQ_MON_WINDOW_W-1:0];
  wire mon_window_bad = (wdata_mon_window == {LQ_MON_WINDOW_W{1'b0}});

  assign blk_hit   = dec_read_only | dec_writable;
  assign blk_error = bus_write & (dec_read_only | (hit_mon_window & mon_window_bad));

  wire                       accept = bus_write & ~blk_error;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  reg                        mon_en;
  reg  [LQ_MON_WINDOW_W-1:0] mon_window;
  reg                        prbs_en;
  reg  [     SEQ_CTRL_W-1:0] seq_ctrl;
  reg  [   LQ_SEQ_LEN_W-1:0] len_offset;
  reg  [   LQ_SEQ_LEN_W-1:0] len_timing;
  reg  [   LQ_SEQ_LEN_W-1:0] len_ffe;
  reg  [   LQ_SEQ_LEN_W-1:0] len_dfe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_en     <= 1'b0;
      mon_window <= LQ_MON_WINDOW_RESET[LQ_MON_WINDOW_W-1:0];
      prbs_en    <= 1'b0;
      seq_ctrl   <= {SEQ_CTRL_W{1'b0}};
      len_offset <= LQ_SEQ_LEN_OFFSET_RESET[LQ_SEQ_LEN_W-1:0];
      len_timing <= LQ_SEQ_LEN_TIMING_RESET[LQ_SEQ_LEN_W-1:0];
      len_ffe    <= LQ_SEQ_LEN_FFE_RESET[LQ_SEQ_LEN_W-1:0];
      len_dfe    <= LQ_SEQ_LEN_DFE_RESET[LQ_SEQ_LEN_W-1:0];
    end else if (accept) begin
      if (hit_mon_ctrl) mon_en <= bus_wdata[LQ_MON_CTRL_EN];
      if (hit_mon_window) mon_window <= wdata_mon_window;
      if (hit_prbs_ctrl) prbs_en <= bus_wdata[LQ_PRBS_CTRL_EN];
      if (hit_seq_ctrl) seq_ctrl <= bus_wdata[SEQ_CTRL_W-1:0];
      if (hit_len_offset) len_offset <= bus_wdata[LQ_SEQ_LEN_W-1:0];
      if (hit_len_timing) len_timing <= bus_wdata[LQ_SEQ_LEN_W-1:0];
      if (hit_len_ffe) len_ffe <= bus_wdata[LQ_SEQ_LEN_W-1:0];
      if (hit_len_dfe) len_dfe <= bus_wdata[LQ_SEQ_LEN_W-1:0];
    end
  end

  assign cfg_mon_en       = mon_en;
  assign cfg_mon_window   = mon_window;
  assign cfg_prbs_en      = prbs_en;
  assign cfg_seq_en       = seq_ctrl[LQ_SEQ_CTRL_EN];
  assign cfg_seq_auto     = seq_ctrl[LQ_SEQ_CTRL_AUTO];
  assign cfg_len_offset   = len_offset;
  assign cfg_len_timing   = len_timing;
  assign cfg_len_ffe      = len_ffe;
  assign cfg_len_dfe      = len_dfe;

  // A read of the low count word makes the monitor copy the high word
  assign reg_prbs_lo_read = bus_read & hit_prbs_err_lo;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  wire [LQ_LEVELS*LQ_DATA_W-1:0] errpow_lo_read;
  wire [LQ_LEVELS*LQ_DATA_W-1:0] errpow_hi_read;
  wire [LQ_LEVELS*LQ_DATA_W-1:0] errcnt_read;

  generate
    for (index = 0; index < LQ_LEVELS; index = index + 1) begin : g_level_read
      wire [LQ_ERRPOW_W-1:0] power = mon_errpow[index*LQ_ERRPOW_W+:LQ_ERRPOW_W];
      wire [LQ_ERRCNT_W-1:0] count = mon_errcnt[index*LQ_ERRCNT_W+:LQ_ERRCNT_W];
      assign errpow_lo_read[index*LQ_DATA_W+:LQ_DATA_W] = power[LQ_DATA_W-1:0];
      assign errpow_hi_read[index*LQ_DATA_W+:LQ_DATA_W] = {
        {(LQ_DATA_W - ERRPOW_HI_W) {1'b0}}, power[LQ_ERRPOW_W-1:LQ_DATA_W]
      };
      assign errcnt_read[index*LQ_DATA_W+:LQ_DATA_W] = {{(LQ_DATA_W - LQ_ERRCNT_W) {1'b0}}, count};
    end
  endgenerate

  wire [LQ_DATA_W-1:0] seq_state;
  assign seq_state[LQ_SEQ_STATE_STEP_LSB+:LQ_SEQ_STEP_W] = seq_step;
  assign seq_state[LQ_SEQ_STATE_DONE_LSB-1:LQ_SEQ_STEP_W] = {
    (LQ_SEQ_STATE_DONE_LSB - LQ_SEQ_STEP_W) {1'b0}
  };
  assign seq_state[LQ_SEQ_STATE_DONE_LSB+:LQ_SEQ_DONE_W] = seq_done;
  assign seq_state[LQ_SEQ_STATE_FROZEN-1:LQ_SEQ_STATE_DONE_LSB+LQ_SEQ_DONE_W] = {
    (LQ_SEQ_STATE_FROZEN - LQ_SEQ_STATE_DONE_LSB - LQ_SEQ_DONE_W) {1'b0}
  };
  assign seq_state[LQ_SEQ_STATE_FROZEN] = seq_frozen;
  assign seq_state[LQ_DATA_W-1:LQ_SEQ_STATE_FROZEN+1] = {
    (LQ_DATA_W - LQ_SEQ_STATE_FROZEN - 1) {1'b0}
  };

  wire    [LQ_HIST_BIN_W-1:0] hist_value = mon_hist[hist_bin*LQ_HIST_BIN_W+:LQ_HIST_BIN_W];

  // One-hot select, so the mux is an AND-OR tree
  reg     [    LQ_DATA_W-1:0] read_value;

  integer                     level;

  always @* begin
    read_value = {LQ_DATA_W{1'b0}};

    // Monitor
    read_value[LQ_MON_CTRL_EN] = read_value[LQ_MON_CTRL_EN] | (hit_mon_ctrl & mon_en);
    read_value[LQ_MON_WINDOW_W-1:0] = read_value[LQ_MON_WINDOW_W-1:0] |
        ({LQ_MON_WINDOW_W{hit_mon_window}} & mon_window);
    for (level = 0; level < LQ_LEVELS; level = level + 1) begin
      read_value = read_value |
          ({LQ_DATA_W{hit_errpow_lo[level]}} & errpow_lo_read[level*LQ_DATA_W+:LQ_DATA_W]) |
          ({LQ_DATA_W{hit_errpow_hi[level]}} & errpow_hi_read[level*LQ_DATA_W+:LQ_DATA_W]) |
          ({LQ_DATA_W{hit_errcnt[level]}} & errcnt_read[level*LQ_DATA_W+:LQ_DATA_W]);
    end
    read_value = read_value | ({LQ_DATA_W{hit_mon_count}} & mon_count);
    read_value[LQ_HIST_BIN_W-1:0] = read_value[LQ_HIST_BIN_W-1:0] |
        ({LQ_HIST_BIN_W{hit_hist}} & hist_value);

    // PRBS checker
    read_value[LQ_PRBS_CTRL_EN] = read_value[LQ_PRBS_CTRL_EN] | (hit_prbs_ctrl & prbs_en);
    read_value[LQ_PRBS_STATUS_LOCK] = read_value[LQ_PRBS_STATUS_LOCK] |
        (hit_prbs_status & prbs_lock);
    read_value = read_value | ({LQ_DATA_W{hit_prbs_err_lo}} & prbs_count[LQ_DATA_W-1:0]) |
        ({LQ_DATA_W{hit_prbs_err_hi}} & prbs_hi_copy);

    // Sequencer
    read_value[SEQ_CTRL_W-1:0] = read_value[SEQ_CTRL_W-1:0] | ({SEQ_CTRL_W{hit_seq_ctrl}} & seq_ctrl);
    read_value = read_value | ({LQ_DATA_W{hit_seq_state}} & seq_state);
    read_value[LQ_SEQ_LEN_W-1:0] = read_value[LQ_SEQ_LEN_W-1:0] |
        ({LQ_SEQ_LEN_W{hit_len_offset}} & len_offset) |
        ({LQ_SEQ_LEN_W{hit_len_timing}} & len_timing) | ({LQ_SEQ_LEN_W{hit_len_ffe}} & len_ffe) |
        ({LQ_SEQ_LEN_W{hit_len_dfe}} & len_dfe);
  end

  assign blk_rdata = {LQ_DATA_W{bus_read & blk_hit}} & read_value;

endmodule
