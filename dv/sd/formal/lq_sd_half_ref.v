// ============================================================================
// lq_sd_half_ref.v : bracketed span product of one half-block
// ============================================================================

module lq_sd_half_ref #(
    parameter integer HALF = 2
) (
    half_bm,
    half_metric,
    half_surv
);

  // verilog_format: off
  localparam integer BM_W   = 7;
  localparam integer SYM_W  = 2;
  localparam integer LEVELS = $clog2(HALF);
  localparam integer HM_W   = BM_W + LEVELS;
  localparam integer HS_W   = SYM_W * (HALF - 1);
  localparam integer NODES  = 2 * HALF;
  // verilog_format: on

  // Step k entry 4p + c at [(16k+4p+c)*BM_W +: BM_W]
  input wire [HALF*16*BM_W-1:0] half_bm;
  output reg [16*HM_W-1:0] half_metric;
  output reg [16*HS_W-1:0] half_surv;

  // ==========================================================================
  // Products in heap order
  // ==========================================================================
  // The steps are the leaves HALF to 2*HALF-1 and node n is the product of
  // nodes 2n and 2n+1, so the root, node 1, follows the pairwise bracketing.
  reg     [NODES*16*HM_W-1:0] node_metric;
  reg     [NODES*16*HS_W-1:0] node_surv;
  reg     [         HM_W-1:0] span_best;
  reg     [         HM_W-1:0] span_sum;
  reg     [         HS_W-1:0] span_path;

  integer                     n;
  integer                     s;
  integer                     e;
  integer                     m;
  integer                     len;

  always @* begin
    node_metric = {(NODES * 16 * HM_W) {1'b0}};
    node_surv   = {(NODES * 16 * HS_W) {1'b0}};
    span_best   = {HM_W{1'b0}};
    span_sum    = {HM_W{1'b0}};
    span_path   = {HS_W{1'b0}};
    len         = 1;

    for (n = 0; n < HALF; n = n + 1) begin
      for (s = 0; s < 16; s = s + 1) begin
        node_metric[((HALF+n)*16+s)*HM_W+:HM_W] = {
          {(HM_W - BM_W) {1'b0}}, half_bm[(16*n+s)*BM_W+:BM_W]
        };
      end
    end

    for (n = HALF - 1; n >= 1; n = n - 1) begin
      // Steps covered by each child of node n
      len = HALF;
      for (m = n; m > 1; m = m / 2) begin
        len = len / 2;
      end
      len = len / 2;

      // Lowest middle state on equal sums
      for (s = 0; s < 4; s = s + 1) begin
        for (e = 0; e < 4; e = e + 1) begin
          span_best = {HM_W{1'b1}};
          span_path = {HS_W{1'b0}};
          for (m = 0; m < 4; m = m + 1) begin
            span_sum = node_metric[(2*n*16+4*s+m)*HM_W+:HM_W] +
                node_metric[((2*n+1)*16+4*m+e)*HM_W+:HM_W];
            if (span_sum < span_best) begin
              span_best = span_sum;
              span_path = node_surv[(2*n*16+4*s+m)*HS_W+:HS_W] |
                  ({{(HS_W - SYM_W) {1'b0}}, m[SYM_W-1:0]} << (SYM_W * (len - 1))) |
                  (node_surv[((2*n+1)*16+4*m+e)*HS_W+:HS_W] << (SYM_W * len));
            end
          end
          node_metric[(n*16+4*s+e)*HM_W+:HM_W] = span_best;
          node_surv[(n*16+4*s+e)*HS_W+:HS_W]   = span_path;
        end
      end
    end

    half_metric = node_metric[16*HM_W+:16*HM_W];
    half_surv   = node_surv[16*HS_W+:16*HS_W];
  end

endmodule
