// ============================================================================
// lq_sd_serial_ref.v : serial add-compare-select over one block window
// ============================================================================

module lq_sd_serial_ref #(
    parameter integer HALF = 2
) (
    window_bm,
    decided_level,
    serial_cost,
    decided_cost,
    serial_unique,
    serial_level
);

  // verilog_format: off
  localparam integer STEPS  = 4 * HALF;
  localparam integer DEC_N  = 2 * HALF;
  localparam integer BM_W   = 7;
  localparam integer SYM_W  = 2;
  localparam integer COST_W = BM_W + $clog2(STEPS) + 1;
  localparam integer CNT_W  = 2;
  localparam integer SUM_W  = CNT_W + 2;
  // verilog_format: on

  // Step k (from 0) entry 4p + c at [(16k+4p+c)*BM_W +: BM_W]
  input wire [STEPS*16*BM_W-1:0] window_bm;
  input wire [DEC_N*SYM_W-1:0] decided_level;

  output reg [COST_W-1:0] serial_cost;
  output reg [COST_W-1:0] decided_cost;
  output reg serial_unique;
  output reg [DEC_N*SYM_W-1:0] serial_level;

  // ==========================================================================
  // Forward recursion with path counts
  // ==========================================================================
  // Path metric of state s after k steps at [(4k+s)*COST_W], uniform start.
  // Counts saturate at 2, which is all that uniqueness needs.
  reg     [(STEPS+1)*4*COST_W-1:0] fwd_metric;
  reg     [ (STEPS+1)*4*CNT_W-1:0] fwd_count;
  reg     [     STEPS*4*SYM_W-1:0] fwd_pointer;
  reg     [            COST_W-1:0] fwd_best;
  reg     [            COST_W-1:0] fwd_sum;
  reg     [             SYM_W-1:0] fwd_from;
  reg     [             SUM_W-1:0] fwd_paths;

  integer                          i;
  integer                          j;
  integer                          k;

  always @* begin
    fwd_metric  = {((STEPS + 1) * 4 * COST_W) {1'b0}};
    fwd_count   = {((STEPS + 1) * 4 * CNT_W) {1'b0}};
    fwd_pointer = {(STEPS * 4 * SYM_W) {1'b0}};
    fwd_best    = {COST_W{1'b0}};
    fwd_sum     = {COST_W{1'b0}};
    fwd_from    = {SYM_W{1'b0}};
    fwd_paths   = {SUM_W{1'b0}};

    for (i = 0; i < 4; i = i + 1) begin
      fwd_count[i*CNT_W+:CNT_W] = 2'd1;
    end

    // Lowest predecessor on ties
    for (k = 1; k <= STEPS; k = k + 1) begin
      for (i = 0; i < 4; i = i + 1) begin
        fwd_best = {COST_W{1'b1}};
        fwd_from = {SYM_W{1'b0}};
        for (j = 0; j < 4; j = j + 1) begin
          fwd_sum = fwd_metric[((k-1)*4+j)*COST_W+:COST_W] + step_bm(k - 1, j, i);
          if (fwd_sum < fwd_best) begin
            fwd_best = fwd_sum;
            fwd_from = j[SYM_W-1:0];
          end
        end

        fwd_paths = {SUM_W{1'b0}};
        for (j = 0; j < 4; j = j + 1) begin
          fwd_sum = fwd_metric[((k-1)*4+j)*COST_W+:COST_W] + step_bm(k - 1, j, i);
          if (fwd_sum == fwd_best) begin
            fwd_paths = fwd_paths + {{(SUM_W - CNT_W) {1'b0}}, fwd_count[((k-1)*4+j)*CNT_W+:CNT_W]};
          end
        end

        fwd_metric[(k*4+i)*COST_W+:COST_W]    = fwd_best;
        fwd_count[(k*4+i)*CNT_W+:CNT_W]       = (fwd_paths > 2) ? 2'd2 : fwd_paths[CNT_W-1:0];
        fwd_pointer[((k-1)*4+i)*SYM_W+:SYM_W] = fwd_from;
      end
    end
  end

  function [COST_W-1:0] step_bm;
    input integer step;
    input integer from;
    input integer to;
    begin
      step_bm = {{(COST_W - BM_W) {1'b0}}, window_bm[(16*step+4*from+to)*BM_W+:BM_W]};
    end
  endfunction

  // ==========================================================================
  // Least cost, uniqueness and traceback
  // ==========================================================================
  reg     [SYM_W-1:0] back_state;
  reg     [SYM_W-1:0] back_next;
  reg     [SUM_W-1:0] end_paths;

  integer             m;
  integer             n;

  always @* begin
    serial_cost = {COST_W{1'b1}};
    back_state  = {SYM_W{1'b0}};
    for (m = 0; m < 4; m = m + 1) begin
      if (fwd_metric[(STEPS*4+m)*COST_W+:COST_W] < serial_cost) begin
        serial_cost = fwd_metric[(STEPS*4+m)*COST_W+:COST_W];
        back_state  = m[SYM_W-1:0];
      end
    end

    end_paths = {SUM_W{1'b0}};
    for (m = 0; m < 4; m = m + 1) begin
      if (fwd_metric[(STEPS*4+m)*COST_W+:COST_W] == serial_cost) begin
        end_paths = end_paths + {{(SUM_W - CNT_W) {1'b0}}, fwd_count[(STEPS*4+m)*CNT_W+:CNT_W]};
      end
    end
    serial_unique = (end_paths == 1);

    // The state after step n is the level of step n; steps HALF to 3*HALF-1 are decided
    serial_level  = {(DEC_N * SYM_W) {1'b0}};
    back_next     = {SYM_W{1'b0}};
    for (n = STEPS - 1; n >= 0; n = n - 1) begin
      if (n >= HALF && n < 3 * HALF) begin
        serial_level[(n-HALF)*SYM_W+:SYM_W] = back_state;
      end
      for (m = 0; m < 4; m = m + 1) begin
        if (back_state == m[SYM_W-1:0]) begin
          back_next = fwd_pointer[(n*4+m)*SYM_W+:SYM_W];
        end
      end
      back_state = back_next;
    end
  end

  // ==========================================================================
  // Cost of the decided path
  // ==========================================================================
  // The warm-up start and the tail end are free: the forward metric reaches
  // the first decision and a backward recursion leaves the last one.
  reg     [(STEPS+1)*4*COST_W-1:0] bwd_metric;
  reg     [            COST_W-1:0] bwd_best;
  reg     [            COST_W-1:0] bwd_sum;
  reg     [             SYM_W-1:0] level;
  reg     [             SYM_W-1:0] level_prev;

  integer                          a;
  integer                          b;
  integer                          c;

  always @* begin
    bwd_metric = {((STEPS + 1) * 4 * COST_W) {1'b0}};
    bwd_best   = {COST_W{1'b0}};
    bwd_sum    = {COST_W{1'b0}};
    for (c = STEPS; c >= 1; c = c - 1) begin
      for (a = 0; a < 4; a = a + 1) begin
        bwd_best = {COST_W{1'b1}};
        for (b = 0; b < 4; b = b + 1) begin
          bwd_sum = bwd_metric[(c*4+b)*COST_W+:COST_W] + step_bm(c - 1, a, b);
          if (bwd_sum < bwd_best) begin
            bwd_best = bwd_sum;
          end
        end
        bwd_metric[((c-1)*4+a)*COST_W+:COST_W] = bwd_best;
      end
    end

    // Constant selects only, which keeps the solver away from shifters
    decided_cost = {COST_W{1'b0}};
    level        = decided_level[0+:SYM_W];
    level_prev   = {SYM_W{1'b0}};
    for (a = 0; a < 4; a = a + 1) begin
      if (level == a[SYM_W-1:0]) begin
        decided_cost = fwd_metric[((HALF+1)*4+a)*COST_W+:COST_W];
      end
    end
    for (c = 1; c < DEC_N; c = c + 1) begin
      level_prev = decided_level[(c-1)*SYM_W+:SYM_W];
      level      = decided_level[c*SYM_W+:SYM_W];
      for (a = 0; a < 4; a = a + 1) begin
        for (b = 0; b < 4; b = b + 1) begin
          if (level_prev == a[SYM_W-1:0] && level == b[SYM_W-1:0]) begin
            decided_cost = decided_cost + step_bm(HALF + c, a, b);
          end
        end
      end
    end
    for (a = 0; a < 4; a = a + 1) begin
      if (level == a[SYM_W-1:0]) begin
        decided_cost = decided_cost + bwd_metric[(3*HALF*4+a)*COST_W+:COST_W];
      end
    end
  end

endmodule
