// ============================================================================
// lq_adapt_acc.v : 22-bit saturating adaptation accumulator
// ============================================================================

module lq_adapt_acc (
    clk,
    rst_n,
    adp_load,
    adp_load_value,
    adp_update,
    adp_delta,
    adp_shift,
    adp_acc
);

  parameter integer DELTA_W = 11;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer SHIFT_MAX = (1 << LQ_STEP_W) - 1;
  localparam integer SHIFTED_W = DELTA_W + SHIFT_MAX;
  localparam integer SUM_W     = ((SHIFTED_W > LQ_ACC_W) ? SHIFTED_W : LQ_ACC_W) + 1;
  localparam integer TOP_W     = SUM_W - LQ_ACC_W + 1;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire adp_load;
  input wire [LQ_ACC_W-1:0] adp_load_value;
  input wire adp_update;
  input wire [DELTA_W-1:0] adp_delta;
  input wire [LQ_STEP_W-1:0] adp_shift;

  output reg [LQ_ACC_W-1:0] adp_acc;

  // ==========================================================================
  // Saturating add
  // ==========================================================================
  // The sum is formed wide enough to be exact, then clipped to 22 bits.
  wire [SUM_W-1:0] adp_step = {{(SUM_W - DELTA_W) {adp_delta[DELTA_W-1]}}, adp_delta} << adp_shift;
  wire [SUM_W-1:0] adp_sum = {{(SUM_W - LQ_ACC_W) {adp_acc[LQ_ACC_W-1]}}, adp_acc} + adp_step;
  wire [TOP_W-1:0] adp_top = adp_sum[SUM_W-1:LQ_ACC_W-1];
  wire adp_fits = (adp_top == {TOP_W{1'b0}}) || (adp_top == {TOP_W{1'b1}});

  reg [LQ_ACC_W-1:0] adp_next;

  always @(*) begin
    if (adp_fits) begin
      adp_next = adp_sum[LQ_ACC_W-1:0];
    end else if (adp_sum[SUM_W-1]) begin
      adp_next = {1'b1, {(LQ_ACC_W - 1) {1'b0}}};
    end else begin
      adp_next = {1'b0, {(LQ_ACC_W - 1) {1'b1}}};
    end
  end

  // ==========================================================================
  // Register
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_acc <= {LQ_ACC_W{1'b0}};
    end else if (adp_load) begin
      adp_acc <= adp_load_value;
    end else if (adp_update) begin
      adp_acc <= adp_next;
    end
  end

endmodule
