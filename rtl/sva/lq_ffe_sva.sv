// ============================================================================
// lq_ffe_sva.sv : FFE operand gating and F1 register checks
// ============================================================================

module lq_ffe_sva (
    clk,
    rst_n,
    ing_valid_i2,
    coef_gated,
    ffe_operand_i2,
    ffe_hist_f1,
    ffe_valid_f1,
    ffe_z_f1
);

  parameter int LANES = 160;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam int TAP_OPS_W  = LQ_ADC_W * LANES;
  localparam int OPERANDS_W = LQ_TAPS * TAP_OPS_W;
  localparam int HIST_W     = LQ_HIST * LQ_ADC_W;
  localparam int Z_W        = LANES * LQ_Z_W;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  /* verilator lint_off SYNCASYNCNET */
  input logic clk;
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  input logic ing_valid_i2;
  input logic [LQ_TAPS-1:0] coef_gated;
  input logic [OPERANDS_W-1:0] ffe_operand_i2;
  input logic [HIST_W-1:0] ffe_hist_f1;
  input logic ffe_valid_f1;
  input logic [Z_W-1:0] ffe_z_f1;

  // ==========================================================================
  // Gated operands
  // ==========================================================================
  // Every operand bit of a gated tap, in every lane, is zero. Checked on the
  // combinational value at each edge, so the tap's tree inputs cannot toggle.
  genvar tap;

  generate
    for (tap = 0; tap < LQ_TAPS; tap = tap + 1) begin : g_tap
      wire ffe_any = |ffe_operand_i2[tap*TAP_OPS_W+:TAP_OPS_W];

      a_gated_zero :
      assert property (@(posedge clk) disable iff (!rst_n) coef_gated[tap] |-> !ffe_any)
      else $error("gated tap %0d has a nonzero operand", tap);
    end
  endgenerate

  // ==========================================================================
  // F1 registers
  // ==========================================================================
  a_valid_set :
  assert property (@(posedge clk) disable iff (!rst_n) ing_valid_i2 |=> ffe_valid_f1)
  else $error("ffe_valid_f1 missed a valid word");

  a_valid_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !ing_valid_i2 |=> !ffe_valid_f1)
  else $error("ffe_valid_f1 set without a valid word");

  a_hist_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !ing_valid_i2 |=> $stable(ffe_hist_f1))
  else $error("history moved on an invalid word");

  a_z_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !ing_valid_i2 |=> $stable(ffe_z_f1))
  else $error("ffe_z_f1 loaded on an invalid word");

endmodule
