// ============================================================================
// lq_ingress_los.v : windowed loss-of-signal detector with hysteresis
// ============================================================================

module lq_ingress_los #(
    parameter integer LANES = 160
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               ing_valid_i2,
    input  wire [LANES*7-1:0] ing_data_i2,
    input  wire [        5:0] cfg_los_level,
    input  wire [       15:0] cfg_los_window,
    input  wire [       23:0] cfg_los_on,
    input  wire [       23:0] cfg_los_off,
    output reg                ing_los,
    output reg                ing_los_set,
    output reg                ing_los_clear
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer TOTAL_W  = $clog2(LANES + 1);
  localparam integer ACC_W    = LQ_LOS_WINDOW_W + TOTAL_W;
  localparam integer WIDE_W   = (ACC_W > LQ_LOS_COUNT_W) ? ACC_W : LQ_LOS_COUNT_W;
  localparam integer MARGIN_W = WIDE_W + 2;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Level thresholds
  // ---------------------------------------------------------------------------
  // A negative sample is compared in one's complement (|x| - 1), so it needs
  // the level less one. Both are registered to cut the fanout path to the lanes.
  reg [LQ_LOS_LEVEL_W-1:0] los_level_pos;
  reg [LQ_LOS_LEVEL_W-1:0] los_level_neg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      los_level_pos <= {LQ_LOS_LEVEL_W{1'b0}};
      los_level_neg <= {LQ_LOS_LEVEL_W{1'b0}};
    end else begin
      los_level_pos <= cfg_los_level;
      los_level_neg <= (cfg_los_level == {LQ_LOS_LEVEL_W{1'b0}}) ? {LQ_LOS_LEVEL_W{1'b0}}
                                                                  : cfg_los_level - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane flags at I2
  // ---------------------------------------------------------------------------
  reg     [LANES-1:0] los_flag_i2;
  integer             n;

  always @* begin
    for (n = 0; n < LANES; n = n + 1) begin
      if (ing_data_i2[LQ_ADC_W*n+LQ_ADC_W-1]) begin
        los_flag_i2[n] = ~ing_data_i2[LQ_ADC_W*n+:LQ_LOS_LEVEL_W] >= los_level_neg;
      end else begin
        los_flag_i2[n] = ing_data_i2[LQ_ADC_W*n+:LQ_LOS_LEVEL_W] >= los_level_pos;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window word count
  // ---------------------------------------------------------------------------
  // The index is one-based, so the last word is found without a subtraction.
  // A window shortened below the running index ends on the next word.
  reg  [LQ_LOS_WINDOW_W-1:0] los_index;
  wire                       los_last_i2 = los_index >= cfg_los_window;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      los_index <= {{(LQ_LOS_WINDOW_W - 1) {1'b0}}, 1'b1};
    end else if (ing_valid_i2) begin
      los_index <= los_last_i2 ? {{(LQ_LOS_WINDOW_W - 1) {1'b0}}, 1'b1} : los_index + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pipelined count, I3 and I4
  // ---------------------------------------------------------------------------
  wire               los_valid_i4;
  wire [TOTAL_W-1:0] los_total_i4;
  wire               los_last_i4;

  lq_popcount #(
      .WIDTH(LANES),
      .TAG_W(1)
  ) u_count (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_valid_in (ing_valid_i2),
      .cnt_flags_in (los_flag_i2),
      .cnt_tag_in   (los_last_i2),
      .cnt_valid_out(los_valid_i4),
      .cnt_total_out(los_total_i4),
      .cnt_tag_out  (los_last_i4)
  );

  // ---------------------------------------------------------------------------
  // Window accumulation
  // ---------------------------------------------------------------------------
  // The margins hold each threshold less the count so far, recomputed every
  // cycle. The window's last word then needs only one compare against its own
  // count, which keeps the adder off the path into the los flop.
  reg [ACC_W-1:0] los_acc;
  reg [MARGIN_W-1:0] los_margin_on;
  reg [MARGIN_W-1:0] los_margin_off;

  wire los_end_i4 = los_valid_i4 & los_last_i4;
  wire [   ACC_W-1:0] los_add_i4 = los_valid_i4 ? {{(ACC_W - TOTAL_W) {1'b0}}, los_total_i4}
                                                : {ACC_W{1'b0}};
  wire [MARGIN_W-1:0] los_on_ext = {{(MARGIN_W - LQ_LOS_COUNT_W) {1'b0}}, cfg_los_on};
  wire [MARGIN_W-1:0] los_off_ext = {{(MARGIN_W - LQ_LOS_COUNT_W) {1'b0}}, cfg_los_off};
  wire [MARGIN_W-1:0] los_acc_ext = {{(MARGIN_W - ACC_W) {1'b0}}, los_acc};
  wire [MARGIN_W-1:0] los_add_ext = {{(MARGIN_W - ACC_W) {1'b0}}, los_add_i4};
  wire [MARGIN_W-1:0] los_total_ext = {{(MARGIN_W - TOTAL_W) {1'b0}}, los_total_i4};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      los_acc        <= {ACC_W{1'b0}};
      los_margin_on  <= {MARGIN_W{1'b0}};
      los_margin_off <= {MARGIN_W{1'b0}};
    end else begin
      los_acc        <= los_end_i4 ? {ACC_W{1'b0}} : los_acc + los_add_i4;
      los_margin_on  <= los_end_i4 ? los_on_ext : los_on_ext - los_acc_ext - los_add_ext;
      los_margin_off <= los_end_i4 ? los_off_ext : los_off_ext - los_acc_ext - los_add_ext;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision at the end of a window
  // ---------------------------------------------------------------------------
  wire los_reach_off = $signed(los_total_ext) >= $signed(los_margin_off);
  wire los_below_on = $signed(los_total_ext) < $signed(los_margin_on);
  wire los_do_clear = los_end_i4 & ing_los & los_reach_off;
  wire los_do_set = los_end_i4 & ~ing_los & los_below_on;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_los       <= 1'b1;
      ing_los_set   <= 1'b0;
      ing_los_clear <= 1'b0;
    end else begin
      ing_los_set   <= los_do_set;
      ing_los_clear <= los_do_clear;
      if (los_do_set) begin
        ing_los <= 1'b1;
      end else if (los_do_clear) begin
        ing_los <= 1'b0;
      end
    end
  end

endmodule
