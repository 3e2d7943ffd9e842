// ============================================================================
// lq_adapt_round.v : rounded and saturated parameter of an accumulator
// ============================================================================

module lq_adapt_round (
    adp_acc,
    adp_value
);

  parameter integer WIDTH = 9;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer FRAC  = LQ_ACC_W - WIDTH;
  localparam integer SUM_W = LQ_ACC_W + 1;
  localparam integer Q_W   = SUM_W - FRAC;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire [LQ_ACC_W-1:0] adp_acc;
  output reg [WIDTH-1:0] adp_value;

  // ==========================================================================
  // Round half up, then saturate
  // ==========================================================================
  localparam [SUM_W-1:0] HALF = {{(SUM_W - FRAC) {1'b0}}, 1'b1, {(FRAC - 1) {1'b0}}};

  wire [SUM_W-1:0] adp_sum = {adp_acc[LQ_ACC_W-1], adp_acc} + HALF;
  wire [  Q_W-1:0] adp_quotient = adp_sum[SUM_W-1:FRAC];

  always @(*) begin
    if (adp_quotient[Q_W-1] == adp_quotient[Q_W-2]) begin
      adp_value = adp_quotient[WIDTH-1:0];
    end else if (adp_quotient[Q_W-1]) begin
      adp_value = {1'b1, {(WIDTH - 1) {1'b0}}};
    end else begin
      adp_value = {1'b0, {(WIDTH - 1) {1'b1}}};
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire adp_unused = &{1'b0, adp_sum[FRAC-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
