// ============================================================================
// lq_sd_path_sum.v : half-block cost of one path, pairwise bracketed
// ============================================================================

module lq_sd_path_sum #(
    parameter integer HALF = 2
) (
    half_bm,
    start,
    level,
    cost
);

  // verilog_format: off
  localparam integer BM_W   = 7;
  localparam integer SYM_W  = 2;
  localparam integer LEVELS = $clog2(HALF);
  localparam integer HM_W   = BM_W + LEVELS;
  localparam integer NODES  = 2 * HALF;
  // verilog_format: on

  // Step k entry 4p + c at [(16k+4p+c)*BM_W +: BM_W]
  input wire [HALF*16*BM_W-1:0] half_bm;
  input wire [SYM_W-1:0] start;
  input wire [HALF*SYM_W-1:0] level;
  output wire [HM_W-1:0] cost;

  // ==========================================================================
  // Sums in heap order
  // ==========================================================================
  // Steps are the leaves HALF to 2*HALF-1 and node n adds nodes 2n and 2n+1,
  // which is the bracketing of the span products.
  reg     [NODES*HM_W-1:0] node_cost;
  reg     [     SYM_W-1:0] from;
  reg     [     SYM_W-1:0] to;

  integer                  n;
  integer                  i;

  always @* begin
    node_cost = {(NODES * HM_W) {1'b0}};
    from      = start;
    to        = {SYM_W{1'b0}};

    // Constant selects only, which keeps the solver away from shifters
    for (n = 0; n < HALF; n = n + 1) begin
      to = level[n*SYM_W+:SYM_W];
      for (i = 0; i < 16; i = i + 1) begin
        if ({from, to} == i[2*SYM_W-1:0]) begin
          node_cost[(HALF+n)*HM_W+:HM_W] = {{(HM_W - BM_W) {1'b0}}, half_bm[(16*n+i)*BM_W+:BM_W]};
        end
      end
      from = to;
    end

    for (n = HALF - 1; n >= 1; n = n - 1) begin
      node_cost[n*HM_W+:HM_W] = node_cost[2*n*HM_W+:HM_W] + node_cost[(2*n+1)*HM_W+:HM_W];
    end
  end

  assign cost = node_cost[HM_W+:HM_W];

endmodule
