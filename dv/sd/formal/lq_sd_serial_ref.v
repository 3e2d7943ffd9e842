// ============================================================================
// lq_sd_serial_ref.v : serial add-compare-select over one block window
// ============================================================================

module lq_sd_serial_ref #(
    parameter integer HALF       = 2,
    parameter integer VALUE_BITS = 7
) (
    window_bm,
    fwd_metric,
    bwd_metric,
    serial_cost,
    serial_through,
    serial_unique,
    serial_trace
);

  // verilog_format: off
  localparam integer STEPS     = 4 * HALF;
  localparam integer POSITIONS = STEPS + 1;
  localparam integer BM_W      = 7;
  localparam integer SYM_W     = 2;
  localparam integer COST_W    = VALUE_BITS + $clog2(STEPS) + 1;
  // verilog_format: on

  // Step k (from 0) entry 4p + c at [(16k+4p+c)*BM_W +: BM_W], of which the
  // low VALUE_BITS bits are read
  input wire [STEPS*16*BM_W-1:0] window_bm;

  // Position p is the state after p steps, metric of state s at [(4p+s)*COST_W]
  output reg [POSITIONS*4*COST_W-1:0] fwd_metric;
  output reg [POSITIONS*4*COST_W-1:0] bwd_metric;
  output reg [COST_W-1:0] serial_cost;
  output reg [POSITIONS*4*(COST_W+1)-1:0] serial_through;
  output reg serial_unique;
  output reg [POSITIONS*SYM_W-1:0] serial_trace;

  function [COST_W-1:0] step_bm;
    input integer step;
    input integer from;
    input integer to;
    begin
      step_bm = {{(COST_W - VALUE_BITS) {1'b0}}, window_bm[(16*step+4*from+to)*BM_W+:VALUE_BITS]};
    end
  endfunction

  // ==========================================================================
  // Forward recursion from a uniform start
  // ==========================================================================
  reg     [STEPS*4*SYM_W-1:0] fwd_pointer;
  reg     [       COST_W-1:0] fwd_best;
  reg     [       COST_W-1:0] fwd_sum;
  reg     [        SYM_W-1:0] fwd_from;

  integer                     i;
  integer                     j;
  integer                     k;

  // Lowest predecessor on ties
  always @* begin
    fwd_metric  = {(POSITIONS * 4 * COST_W) {1'b0}};
    fwd_pointer = {(STEPS * 4 * SYM_W) {1'b0}};
    fwd_best    = {COST_W{1'b0}};
    fwd_sum     = {COST_W{1'b0}};
    fwd_from    = {SYM_W{1'b0}};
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
        fwd_metric[(k*4+i)*COST_W+:COST_W]    = fwd_best;
        fwd_pointer[((k-1)*4+i)*SYM_W+:SYM_W] = fwd_from;
      end
    end
  end

  // ==========================================================================
  // Backward recursion to a free end
  // ==========================================================================
  reg     [COST_W-1:0] bwd_best;
  reg     [COST_W-1:0] bwd_sum;

  integer              a;
  integer              b;
  integer              c;

  always @* begin
    bwd_metric = {(POSITIONS * 4 * COST_W) {1'b0}};
    bwd_best   = {COST_W{1'b0}};
    bwd_sum    = {COST_W{1'b0}};
    for (c = STEPS - 1; c >= 0; c = c - 1) begin
      for (a = 0; a < 4; a = a + 1) begin
        bwd_best = {COST_W{1'b1}};
        for (b = 0; b < 4; b = b + 1) begin
          bwd_sum = bwd_metric[((c+1)*4+b)*COST_W+:COST_W] + step_bm(c, a, b);
          if (bwd_sum < bwd_best) begin
            bwd_best = bwd_sum;
          end
        end
        bwd_metric[(c*4+a)*COST_W+:COST_W] = bwd_best;
      end
    end
  end

  // ==========================================================================
  // Least cost and traceback
  // ==========================================================================
  reg     [COST_W-1:0] back_cost;
  reg     [ SYM_W-1:0] back_state;
  reg     [ SYM_W-1:0] back_next;

  integer              m;
  integer              n;

  always @* begin
    back_cost  = {COST_W{1'b1}};
    back_state = {SYM_W{1'b0}};
    for (m = 0; m < 4; m = m + 1) begin
      if (fwd_metric[(STEPS*4+m)*COST_W+:COST_W] < back_cost) begin
        back_cost  = fwd_metric[(STEPS*4+m)*COST_W+:COST_W];
        back_state = m[SYM_W-1:0];
      end
    end
    serial_cost  = back_cost;

    serial_trace = {(POSITIONS * SYM_W) {1'b0}};
    back_next    = {SYM_W{1'b0}};
    for (n = STEPS; n >= 0; n = n - 1) begin
      serial_trace[n*SYM_W+:SYM_W] = back_state;
      if (n > 0) begin
        for (m = 0; m < 4; m = m + 1) begin
          if (back_state == m[SYM_W-1:0]) begin
            back_next = fwd_pointer[((n-1)*4+m)*SYM_W+:SYM_W];
          end
        end
        back_state = back_next;
      end
    end
  end

  // ==========================================================================
  // Least cost through each state and uniqueness
  // ==========================================================================
  // Exactly one path reaches the least cost when every position has exactly
  // one state through which the least cost is reached, because those are
  // the states of every such path. No path through a state costs less than
  // the least cost, so a sum at or below it marks such a state.
  reg     [COST_W:0] through;
  reg     [     2:0] reached;

  integer            q;
  integer            r;

  always @* begin
    serial_through = {(POSITIONS * 4 * (COST_W + 1)) {1'b0}};
    serial_unique  = 1'b1;
    through        = {(COST_W + 1) {1'b0}};
    reached        = 3'd0;
    for (q = 0; q <= STEPS; q = q + 1) begin
      reached = 3'd0;
      for (r = 0; r < 4; r = r + 1) begin
        through = {1'b0, fwd_metric[(q*4+r)*COST_W+:COST_W]} +
            {1'b0, bwd_metric[(q*4+r)*COST_W+:COST_W]};
        serial_through[(q*4+r)*(COST_W+1)+:COST_W+1] = through;
        if (through <= {1'b0, serial_cost}) begin
          reached = reached + 3'd1;
        end
      end
      if (reached != 3'd1) begin
        serial_unique = 1'b0;
      end
    end
  end

endmodule
