// ============================================================================
// lq_sd_warm_tail.v : best warm-up and tail metrics of each state
// ============================================================================

module lq_sd_warm_tail #(
    parameter integer METRIC_W = 7
) (
    warm_metric,
    tail_metric,
    alpha,
    beta
);

  // Entry 4s + e at [(4s+e)*METRIC_W +: METRIC_W]
  input wire [16*METRIC_W-1:0] warm_metric;
  input wire [16*METRIC_W-1:0] tail_metric;
  output reg [4*METRIC_W-1:0] alpha;
  output reg [4*METRIC_W-1:0] beta;

  integer s;
  integer e;

  // Column minimums of the warm-up and row minimums of the tail
  always @* begin
    alpha = {(4 * METRIC_W) {1'b1}};
    beta  = {(4 * METRIC_W) {1'b1}};
    for (s = 0; s < 4; s = s + 1) begin
      for (e = 0; e < 4; e = e + 1) begin
        if (warm_metric[(4*s+e)*METRIC_W+:METRIC_W] < alpha[e*METRIC_W+:METRIC_W]) begin
          alpha[e*METRIC_W+:METRIC_W] = warm_metric[(4*s+e)*METRIC_W+:METRIC_W];
        end
        if (tail_metric[(4*s+e)*METRIC_W+:METRIC_W] < beta[s*METRIC_W+:METRIC_W]) begin
          beta[s*METRIC_W+:METRIC_W] = tail_metric[(4*s+e)*METRIC_W+:METRIC_W];
        end
      end
    end
  end

endmodule
