// ============================================================================
// lq_monitor.v : error power, histogram and PRBS31 monitor
// ============================================================================

module lq_monitor (
    clk,
    rst_n,
    cfg_mon_en,
    cfg_mon_window,
    cfg_prbs_en,
    reg_prbs_clear,
    reg_prbs_lo_read,
    ing_valid_i2,
    dec_valid_e,
    dec_level_e,
    dec_yhat_e,
    adp_levels,
    out_valid,
    out_data,
    mon_lane_f1,
    mon_errpow,
    mon_errcnt,
    mon_count,
    mon_hist,
    prbs_lock,
    prbs_count,
    prbs_hi_copy,
    prbs_err_event
);

  parameter integer LANES = 160;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer LANE_W      = $clog2(LANES);
  localparam integer LAST_LANE   = LANES - 1;
  localparam integer LANE_SLOTS  = 1 << LANE_W;
  localparam integer DEC_W       = LANES * LQ_SYM_W;
  localparam integer YHAT_BUS_W  = (LQ_ADAPT_LANES + 1) * LQ_YHAT_W;
  localparam integer MON_SLOT    = LQ_ADAPT_LANES;
  localparam integer ERR_W       = LQ_YHAT_W + 1;
  localparam integer SQUARE_W    = 2 * ERR_W - 1;
  localparam integer BIN_W       = $clog2(LQ_HIST_BINS);
  localparam integer COUNT_W     = 32;
  localparam integer POWERS_W    = LQ_LEVELS * LQ_ERRPOW_W;
  localparam integer COUNTS_W    = LQ_LEVELS * LQ_ERRCNT_W;
  localparam integer BINS_W      = LQ_HIST_BINS * LQ_HIST_BIN_W;
  localparam integer PRBS_HALF_W = LQ_PRBS_ERR_W / 2;

  localparam [LQ_MON_WINDOW_W-1:0] FIRST_WORD = 1;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire cfg_mon_en;
  input wire [LQ_MON_WINDOW_W-1:0] cfg_mon_window;
  input wire cfg_prbs_en;
  input wire reg_prbs_clear;
  input wire reg_prbs_lo_read;

  input wire ing_valid_i2;
  input wire dec_valid_e;
  input wire [DEC_W-1:0] dec_level_e;
  input wire [YHAT_BUS_W-1:0] dec_yhat_e;
  input wire [LQ_LEVELS_W-1:0] adp_levels;
  input wire out_valid;
  input wire [DEC_W-1:0] out_data;

  output reg [LANE_W-1:0] mon_lane_f1;
  output wire [POWERS_W-1:0] mon_errpow;
  output wire [COUNTS_W-1:0] mon_errcnt;
  output reg [COUNT_W-1:0] mon_count;
  output wire [BINS_W-1:0] mon_hist;
  output wire prbs_lock;
  output wire [LQ_PRBS_ERR_W-1:0] prbs_count;
  output wire [PRBS_HALF_W-1:0] prbs_hi_copy;
  output wire prbs_err_event;

  // ==========================================================================
  // Monitor lane
  // ==========================================================================
  // The F1 lane resets to the last lane so that the first word takes lane 0.
  // The decision stage returns the words in order, so a second count of the
  // words there gives each word's lane without a delay line of the decision
  // depth, which differs between the variants.
  reg [LANE_W-1:0] mon_lane_e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_lane_f1 <= LAST_LANE[LANE_W-1:0];
    end else if (ing_valid_i2) begin
      mon_lane_f1 <= (mon_lane_f1 == LAST_LANE[LANE_W-1:0]) ? {LANE_W{1'b0}} : mon_lane_f1 + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_lane_e <= {LANE_W{1'b0}};
    end else if (dec_valid_e) begin
      mon_lane_e <= (mon_lane_e == LAST_LANE[LANE_W-1:0]) ? {LANE_W{1'b0}} : mon_lane_e + 1'b1;
    end
  end

  // ==========================================================================
  // E: error and bin of the monitor lane
  // ==========================================================================
  wire        [LANE_SLOTS*LQ_SYM_W-1:0] mon_levels_e;
  wire        [           LQ_SYM_W-1:0] mon_level_e;
  wire signed [          LQ_YHAT_W-1:0] mon_y_e;
  wire signed [           LQ_LVL_W-1:0] mon_ref_e;
  wire signed [              ERR_W-1:0] mon_err_e;

  wire                                  mon_y_fits_e;
  wire        [             LQ_Z_W-1:0] mon_y_sat_e;
  wire        [              BIN_W-1:0] mon_bin_e;

  // Levels padded to a power of two, so the lane select never reads past the end
  assign mon_levels_e[DEC_W-1:0] = dec_level_e;

  generate
    if (LANE_SLOTS > LANES) begin : g_pad
      assign mon_levels_e[LANE_SLOTS*LQ_SYM_W-1:DEC_W] = {(LANE_SLOTS * LQ_SYM_W - DEC_W) {1'b0}};
    end
  endgenerate

  assign mon_level_e = mon_levels_e[mon_lane_e*LQ_SYM_W+:LQ_SYM_W];
  assign mon_y_e = dec_yhat_e[MON_SLOT*LQ_YHAT_W+:LQ_YHAT_W];
  assign mon_ref_e = adp_levels[mon_level_e*LQ_LVL_W+:LQ_LVL_W];
  assign mon_err_e   = {mon_y_e[LQ_YHAT_W-1], mon_y_e} -
      {{(ERR_W - LQ_LVL_W) {mon_ref_e[LQ_LVL_W-1]}}, mon_ref_e};

  // Bin is the top bits of sat10(y) with the sign bit inverted
  assign mon_y_fits_e = (mon_y_e[LQ_YHAT_W-1:LQ_Z_W-1] == {(LQ_YHAT_W - LQ_Z_W + 1) {1'b0}}) |
      (mon_y_e[LQ_YHAT_W-1:LQ_Z_W-1] == {(LQ_YHAT_W - LQ_Z_W + 1) {1'b1}});
  assign mon_y_sat_e = mon_y_fits_e ? mon_y_e[LQ_Z_W-1:0] :
      {mon_y_e[LQ_YHAT_W-1], {(LQ_Z_W - 1) {~mon_y_e[LQ_YHAT_W-1]}}};
  assign mon_bin_e = {~mon_y_sat_e[LQ_Z_W-1], mon_y_sat_e[LQ_Z_W-2:LQ_Z_W-BIN_W]};

  // ==========================================================================
  // E: window
  // ==========================================================================
  // The index is one-based, so the last word is found without a subtraction.
  // A window shortened below the running index ends on the next word taken.
  // The running values are cleared once, in the cycle EN falls, since nothing
  // is taken while EN is 0.
  reg  [LQ_MON_WINDOW_W-1:0] mon_index;
  reg                        mon_en_held;

  wire                       mon_take_e = dec_valid_e & cfg_mon_en;
  wire                       mon_last_e = mon_take_e & (mon_index >= cfg_mon_window);
  wire                       mon_stop_e = mon_en_held & ~cfg_mon_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_index <= FIRST_WORD;
    end else if (mon_take_e) begin
      mon_index <= mon_last_e ? FIRST_WORD : mon_index + 1'b1;
    end else if (mon_stop_e) begin
      mon_index <= FIRST_WORD;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_en_held <= 1'b0;
    end else begin
      mon_en_held <= cfg_mon_en;
    end
  end

  // ==========================================================================
  // E1 registers
  // ==========================================================================
  reg                       mon_take_e1;
  reg                       mon_last_e1;
  reg                       mon_stop_e1;
  reg signed [   ERR_W-1:0] mon_err_e1;
  reg        [LQ_SYM_W-1:0] mon_level_e1;
  reg        [   BIN_W-1:0] mon_bin_e1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_take_e1 <= 1'b0;
      mon_last_e1 <= 1'b0;
      mon_stop_e1 <= 1'b0;
    end else begin
      mon_take_e1 <= mon_take_e;
      mon_last_e1 <= mon_last_e;
      mon_stop_e1 <= mon_stop_e;
    end
  end

  always @(posedge clk) begin
    if (mon_take_e) begin
      mon_err_e1   <= mon_err_e;
      mon_level_e1 <= mon_level_e;
      mon_bin_e1   <= mon_bin_e;
    end
  end

  // ==========================================================================
  // E1: square, E2 registers
  // ==========================================================================
  wire signed [ 2*ERR_W-1:0] mon_product_e1 = mon_err_e1 * mon_err_e1;

  reg                        mon_take_e2;
  reg                        mon_last_e2;
  reg                        mon_stop_e2;
  reg         [SQUARE_W-1:0] mon_square_e2;
  reg         [LQ_SYM_W-1:0] mon_level_e2;
  reg         [   BIN_W-1:0] mon_bin_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_take_e2 <= 1'b0;
      mon_last_e2 <= 1'b0;
      mon_stop_e2 <= 1'b0;
    end else begin
      mon_take_e2 <= mon_take_e1;
      mon_last_e2 <= mon_last_e1;
      mon_stop_e2 <= mon_stop_e1;
    end
  end

  always @(posedge clk) begin
    if (mon_take_e1) begin
      mon_square_e2 <= mon_product_e1[SQUARE_W-1:0];
      mon_level_e2  <= mon_level_e1;
      mon_bin_e2    <= mon_bin_e1;
    end
  end

  // ==========================================================================
  // E2: accumulation and window copies
  // ==========================================================================
  lq_monitor_errpow u_errpow (
      .clk          (clk),
      .rst_n        (rst_n),
      .mon_take_e2  (mon_take_e2),
      .mon_last_e2  (mon_last_e2),
      .mon_stop_e2  (mon_stop_e2),
      .mon_level_e2 (mon_level_e2),
      .mon_square_e2(mon_square_e2),
      .mon_errpow   (mon_errpow),
      .mon_errcnt   (mon_errcnt)
  );

  lq_monitor_hist u_hist (
      .clk        (clk),
      .rst_n      (rst_n),
      .mon_take_e2(mon_take_e2),
      .mon_last_e2(mon_last_e2),
      .mon_stop_e2(mon_stop_e2),
      .mon_bin_e2 (mon_bin_e2),
      .mon_hist   (mon_hist)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_count <= {COUNT_W{1'b0}};
    end else if (mon_last_e2) begin
      mon_count <= mon_count + 1'b1;
    end
  end

  // ==========================================================================
  // PRBS31 checker
  // ==========================================================================
  lq_monitor_prbs #(
      .LANES(LANES)
  ) u_prbs (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_prbs_en     (cfg_prbs_en),
      .reg_prbs_clear  (reg_prbs_clear),
      .reg_prbs_lo_read(reg_prbs_lo_read),
      .out_valid       (out_valid),
      .out_data        (out_data),
      .prbs_lock       (prbs_lock),
      .prbs_count      (prbs_count),
      .prbs_hi_copy    (prbs_hi_copy),
      .prbs_err_event  (prbs_err_event)
  );

  // ==========================================================================
  // Unused inputs
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire mon_unused = &{1'b0, dec_yhat_e[MON_SLOT*LQ_YHAT_W-1:0], mon_product_e1[2*ERR_W-1]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
