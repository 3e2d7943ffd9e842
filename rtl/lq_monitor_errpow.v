// ============================================================================
// lq_monitor_errpow.v : per-level error power and sample counts
// ============================================================================

module lq_monitor_errpow (
    clk,
    rst_n,
    mon_take_e2,
    mon_last_e2,
    mon_stop_e2,
    mon_level_e2,
    mon_square_e2,
    mon_errpow,
    mon_errcnt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer SQUARE_W = 2 * (LQ_YHAT_W + 1) - 1;
  localparam integer POWERS_W = LQ_LEVELS * LQ_ERRPOW_W;
  localparam integer COUNTS_W = LQ_LEVELS * LQ_ERRCNT_W;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire mon_take_e2;
  input wire mon_last_e2;
  input wire mon_stop_e2;
  input wire [LQ_SYM_W-1:0] mon_level_e2;
  input wire [SQUARE_W-1:0] mon_square_e2;

  output reg [POWERS_W-1:0] mon_errpow;
  output reg [COUNTS_W-1:0] mon_errcnt;

  // ==========================================================================
  // Shared adders
  // ==========================================================================
  // Only the level of the sample is read and added, so one adder of each
  // width serves the four levels. A window never holds more than 2^20 - 1
  // samples, so neither sum can overflow.
  reg  [   POWERS_W-1:0] mon_power_run;
  reg  [   COUNTS_W-1:0] mon_count_run;

  wire [LQ_ERRPOW_W-1:0] mon_power_sum;
  wire [LQ_ERRCNT_W-1:0] mon_count_sum;

  assign mon_power_sum = mon_power_run[mon_level_e2*LQ_ERRPOW_W+:LQ_ERRPOW_W] +
      {{(LQ_ERRPOW_W - SQUARE_W) {1'b0}}, mon_square_e2};
  assign mon_count_sum = mon_count_run[mon_level_e2*LQ_ERRCNT_W+:LQ_ERRCNT_W] + 1'b1;

  // ==========================================================================
  // Running values and copies per level
  // ==========================================================================
  genvar level;
  generate
    for (level = 0; level < LQ_LEVELS; level = level + 1) begin : g_level
      wire hit = mon_take_e2 & (mon_level_e2 == level);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mon_power_run[level*LQ_ERRPOW_W+:LQ_ERRPOW_W] <= {LQ_ERRPOW_W{1'b0}};
          mon_count_run[level*LQ_ERRCNT_W+:LQ_ERRCNT_W] <= {LQ_ERRCNT_W{1'b0}};
        end else if (mon_last_e2 | mon_stop_e2) begin
          mon_power_run[level*LQ_ERRPOW_W+:LQ_ERRPOW_W] <= {LQ_ERRPOW_W{1'b0}};
          mon_count_run[level*LQ_ERRCNT_W+:LQ_ERRCNT_W] <= {LQ_ERRCNT_W{1'b0}};
        end else if (hit) begin
          mon_power_run[level*LQ_ERRPOW_W+:LQ_ERRPOW_W] <= mon_power_sum;
          mon_count_run[level*LQ_ERRCNT_W+:LQ_ERRCNT_W] <= mon_count_sum;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mon_errpow[level*LQ_ERRPOW_W+:LQ_ERRPOW_W] <= {LQ_ERRPOW_W{1'b0}};
          mon_errcnt[level*LQ_ERRCNT_W+:LQ_ERRCNT_W] <= {LQ_ERRCNT_W{1'b0}};
        end else if (mon_last_e2) begin
          mon_errpow[level*LQ_ERRPOW_W+:LQ_ERRPOW_W] <=
              hit ? mon_power_sum : mon_power_run[level*LQ_ERRPOW_W+:LQ_ERRPOW_W];
          mon_errcnt[level*LQ_ERRCNT_W+:LQ_ERRCNT_W] <=
              hit ? mon_count_sum : mon_count_run[level*LQ_ERRCNT_W+:LQ_ERRCNT_W];
        end
      end
    end
  endgenerate

endmodule
