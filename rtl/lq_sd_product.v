// ============================================================================
// lq_sd_product.v : min-plus product of two span matrices
// ============================================================================
module lq_sd_product #(
    parameter integer METRIC_W = 7,
    parameter integer SYMS     = 0
) (
    first_metric,
    first_surv,
    second_metric,
    second_surv,
    joint_metric,
    joint_surv
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // verilog_format: off
  localparam integer SYM_W       = 2;
  localparam integer STATES      = 4;
  localparam integer ENTRIES     = STATES * STATES;
  localparam integer SUM_W       = METRIC_W + 1;
  localparam integer SURV_W      = SYM_W * SYMS;
  localparam integer SURV_PORT_W = (SURV_W > 0) ? SURV_W : 1;
  localparam integer JOINT_SYMS  = 2 * SYMS + 1;
  localparam integer JOINT_W     = SYM_W * JOINT_SYMS;
  localparam integer PICK_W      = SUM_W;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire [ENTRIES*METRIC_W-1:0] first_metric;
  input wire [ENTRIES*METRIC_W-1:0] second_metric;

  // A single step has no survivor, so these ports are unused with SYMS = 0
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ENTRIES*SURV_PORT_W-1:0] first_surv;
  input wire [ENTRIES*SURV_PORT_W-1:0] second_surv;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire [ENTRIES*SUM_W-1:0] joint_metric;
  output wire [ENTRIES*JOINT_W-1:0] joint_surv;

  `include "lq_sd_pick.vh"

  // ==========================================================================
  // Entries
  // ==========================================================================
  genvar start;
  genvar stop;
  genvar middle;
  generate
    for (start = 0; start < STATES; start = start + 1) begin : g_start
      for (stop = 0; stop < STATES; stop = stop + 1) begin : g_stop
        wire [  STATES*SUM_W-1:0] sums;
        wire [STATES*JOINT_W-1:0] paths;
        wire [        STATES-1:0] pick;
        reg  [         SUM_W-1:0] best_metric;
        reg  [       JOINT_W-1:0] best_surv;

        // Candidates through each middle state
        for (middle = 0; middle < STATES; middle = middle + 1) begin : g_middle
          wire [METRIC_W-1:0] head;
          wire [METRIC_W-1:0] tail;
          wire [   SYM_W-1:0] state;

          assign head                      = first_metric[(STATES*start+middle)*METRIC_W+:METRIC_W];
          assign tail                      = second_metric[(STATES*middle+stop)*METRIC_W+:METRIC_W];
          assign state                     = middle;

          assign sums[middle*SUM_W+:SUM_W] = {1'b0, head} + {1'b0, tail};

          if (SYMS > 0) begin : g_path
            assign paths[middle*JOINT_W+:JOINT_W] = {
              second_surv[(STATES*middle+stop)*SURV_PORT_W+:SURV_W],
              state,
              first_surv[(STATES*start+middle)*SURV_PORT_W+:SURV_W]
            };
          end else begin : g_step
            assign paths[middle*JOINT_W+:JOINT_W] = state;
          end
        end

        // Lowest middle state
        assign pick = pick_lowest(sums);

        integer index;
        always @* begin
          best_metric = {SUM_W{1'b0}};
          best_surv   = {JOINT_W{1'b0}};
          for (index = 0; index < STATES; index = index + 1) begin
            best_metric = best_metric | ({SUM_W{pick[index]}} & sums[index*SUM_W+:SUM_W]);
            best_surv   = best_surv | ({JOINT_W{pick[index]}} & paths[index*JOINT_W+:JOINT_W]);
          end
        end

        assign joint_metric[(STATES*start+stop)*SUM_W+:SUM_W]   = best_metric;
        assign joint_surv[(STATES*start+stop)*JOINT_W+:JOINT_W] = best_surv;
      end
    end
  endgenerate

endmodule
