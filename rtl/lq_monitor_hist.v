// ============================================================================
// lq_monitor_hist.v : 64-bin saturating histogram of the monitor lane
// ============================================================================

module lq_monitor_hist (
    clk,
    rst_n,
    mon_take_e2,
    mon_last_e2,
    mon_stop_e2,
    mon_bin_e2,
    mon_hist
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer BIN_W  = $clog2(LQ_HIST_BINS);
  localparam integer BINS_W = LQ_HIST_BINS * LQ_HIST_BIN_W;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire mon_take_e2;
  input wire mon_last_e2;
  input wire mon_stop_e2;
  input wire [BIN_W-1:0] mon_bin_e2;

  output reg [BINS_W-1:0] mon_hist;

  // ==========================================================================
  // Shared saturating increment
  // ==========================================================================
  reg  [       BINS_W-1:0] mon_bins_run;

  wire [LQ_HIST_BIN_W-1:0] mon_bin_old;
  wire [LQ_HIST_BIN_W-1:0] mon_bin_new;

  assign mon_bin_old = mon_bins_run[mon_bin_e2*LQ_HIST_BIN_W+:LQ_HIST_BIN_W];
  assign mon_bin_new = (&mon_bin_old) ? mon_bin_old : mon_bin_old + 1'b1;

  // ==========================================================================
  // Running bins and copies
  // ==========================================================================
  genvar bin;
  generate
    for (bin = 0; bin < LQ_HIST_BINS; bin = bin + 1) begin : g_bin
      wire hit = mon_take_e2 & (mon_bin_e2 == bin);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mon_bins_run[bin*LQ_HIST_BIN_W+:LQ_HIST_BIN_W] <= {LQ_HIST_BIN_W{1'b0}};
        end else if (mon_last_e2 | mon_stop_e2) begin
          mon_bins_run[bin*LQ_HIST_BIN_W+:LQ_HIST_BIN_W] <= {LQ_HIST_BIN_W{1'b0}};
        end else if (hit) begin
          mon_bins_run[bin*LQ_HIST_BIN_W+:LQ_HIST_BIN_W] <= mon_bin_new;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mon_hist[bin*LQ_HIST_BIN_W+:LQ_HIST_BIN_W] <= {LQ_HIST_BIN_W{1'b0}};
        end else if (mon_last_e2) begin
          mon_hist[bin*LQ_HIST_BIN_W+:LQ_HIST_BIN_W] <=
              hit ? mon_bin_new : mon_bins_run[bin*LQ_HIST_BIN_W+:LQ_HIST_BIN_W];
        end
      end
    end
  endgenerate

endmodule
