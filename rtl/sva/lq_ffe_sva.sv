// ============================================================================
// lq_ffe_sva.sv : FFE recoded set, operand gating and F1 checks
// ============================================================================

module lq_ffe_sva (
    clk,
    rst_n,
    ing_valid_i2,
    coef_load,
    coef_next_coefs,
    coef_next_gated,
    ffe_one_i2,
    ffe_two_i2,
    ffe_neg_i2,
    ffe_fix_sum_i2,
    ffe_fix_carry_i2,
    ffe_enable_i2,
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
  localparam int SELECT_W   = LQ_TAPS * LQ_BOOTH_DIGITS;
  localparam int SELECTS_W  = SELECT_W * LANES;
  localparam int FIXES_W    = LQ_SUM_W * LANES;
  localparam int ENABLES_W  = LQ_TAPS * LANES;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  /* verilator lint_off SYNCASYNCNET */
  input logic clk;
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  input logic ing_valid_i2;
  input logic coef_load;
  input logic [LQ_COEFS_W-1:0] coef_next_coefs;
  input logic [LQ_TAPS-1:0] coef_next_gated;
  input logic [SELECTS_W-1:0] ffe_one_i2;
  input logic [SELECTS_W-1:0] ffe_two_i2;
  input logic [SELECTS_W-1:0] ffe_neg_i2;
  input logic [FIXES_W-1:0] ffe_fix_sum_i2;
  input logic [FIXES_W-1:0] ffe_fix_carry_i2;
  input logic [ENABLES_W-1:0] ffe_enable_i2;
  input logic [OPERANDS_W-1:0] ffe_operand_i2;
  input logic [HIST_W-1:0] ffe_hist_f1;
  input logic ffe_valid_f1;
  input logic [Z_W-1:0] ffe_z_f1;

  // ==========================================================================
  // Reference active set
  // ==========================================================================
  // Loaded like the active set of the coefficient unit, reset or not. The
  // copies hold no set before the first load, which the cold start gives
  // during reset, so the checks below wait for it. This keeps the random
  // state at time zero out of the reports.
  logic [LQ_COEFS_W-1:0] active_coefs;
  logic [   LQ_TAPS-1:0] active_gated;
  bit                    loaded = 1'b0;

  always @(posedge clk) begin
    if (coef_load) begin
      active_coefs <= coef_next_coefs;
      active_gated <= coef_next_gated;
      loaded       <= 1'b1;
    end
  end

  // Value of five Booth digits, most significant first
  function automatic int digits_value(input logic [LQ_BOOTH_DIGITS-1:0] one,
                                      input logic [LQ_BOOTH_DIGITS-1:0] two,
                                      input logic [LQ_BOOTH_DIGITS-1:0] neg);
    int value = 0;
    for (int digit = LQ_BOOTH_DIGITS - 1; digit >= 0; digit--) begin
      int magnitude = (one[digit] ? 1 : 0) + (two[digit] ? 2 : 0);
      value = 4 * value + (neg[digit] ? -magnitude : magnitude);
    end
    return value;
  endfunction

  // Rounding offset, negate bits and -2^LQ_ADC_W per row at digit weight
  function automatic logic [LQ_SUM_W-1:0] fix_value(input logic [SELECT_W-1:0] neg);
    int value = 1 << (LQ_Z_SHIFT - 1);
    for (int digit = 0; digit < LQ_BOOTH_DIGITS; digit++) begin
      for (int tap = 0; tap < LQ_TAPS; tap++) begin
        value += (neg[digit*LQ_TAPS+tap] ? 1 : 0) << (2 * digit);
        value -= 1 << (LQ_ADC_W + 2 * digit);
      end
    end
    return LQ_SUM_W'(value);
  endfunction

  // ==========================================================================
  // Lanes agree
  // ==========================================================================
  // Every field of the recoded set is equal in all lanes, so no lane can see
  // another set than its neighbours.
  logic [SELECT_W-1:0] select_split;
  logic [LQ_SUM_W-1:0] fix_split;
  logic [ LQ_TAPS-1:0] enable_split;
  logic [SELECT_W-1:0] lane_neg;
  logic [LQ_SUM_W-1:0] lane_fix_sum;
  logic [LQ_SUM_W-1:0] lane_fix_carry;

  genvar field;

  generate
    for (field = 0; field < SELECT_W; field = field + 1) begin : g_select
      wire [LANES-1:0] one = ffe_one_i2[field*LANES+:LANES];
      wire [LANES-1:0] two = ffe_two_i2[field*LANES+:LANES];
      wire [LANES-1:0] neg = ffe_neg_i2[field*LANES+:LANES];

      assign select_split[field] = ((|one) && !(&one)) || ((|two) && !(&two)) ||
          ((|neg) && !(&neg));
      assign lane_neg[field] = neg[0];
    end

    for (field = 0; field < LQ_SUM_W; field = field + 1) begin : g_fix
      wire [LANES-1:0] fix_sum = ffe_fix_sum_i2[field*LANES+:LANES];
      wire [LANES-1:0] fix_carry = ffe_fix_carry_i2[field*LANES+:LANES];

      assign fix_split[field]      = ((|fix_sum) && !(&fix_sum)) || ((|fix_carry) && !(&fix_carry));
      assign lane_fix_sum[field]   = fix_sum[0];
      assign lane_fix_carry[field] = fix_carry[0];
    end

    for (field = 0; field < LQ_TAPS; field = field + 1) begin : g_enable
      wire [LANES-1:0] enable = ffe_enable_i2[field*LANES+:LANES];

      assign enable_split[field] = (|enable) && !(&enable);
    end
  endgenerate

  a_lanes_agree :
  assert property (@(posedge clk) disable iff (!rst_n || !loaded)
      !(|select_split) && !(|fix_split) && !(|enable_split))
  else $error("recoded set differs between lanes");

  // ==========================================================================
  // Recoded set against the reference
  // ==========================================================================
  logic fix_match;

  assign fix_match = (lane_fix_sum + lane_fix_carry) == fix_value(lane_neg);

  a_fix_rows :
  assert property (@(posedge clk) disable iff (!rst_n || !loaded) fix_match)
  else $error("correction rows do not match the negate bits");

  genvar tap;
  genvar digit;

  generate
    for (tap = 0; tap < LQ_TAPS; tap = tap + 1) begin : g_tap
      logic [LQ_BOOTH_DIGITS-1:0] one;
      logic [LQ_BOOTH_DIGITS-1:0] two;
      logic [LQ_BOOTH_DIGITS-1:0] neg;

      for (digit = 0; digit < LQ_BOOTH_DIGITS; digit = digit + 1) begin : g_digit
        assign one[digit] = ffe_one_i2[(digit*LQ_TAPS+tap)*LANES];
        assign two[digit] = ffe_two_i2[(digit*LQ_TAPS+tap)*LANES];
        assign neg[digit] = ffe_neg_i2[(digit*LQ_TAPS+tap)*LANES];
      end

      logic signed [LQ_COEF_W-1:0] coef;
      int                          value;
      logic                        digits_match;
      logic                        ffe_any;

      assign coef         = active_coefs[tap*LQ_COEF_W+:LQ_COEF_W];
      assign value        = digits_value(one, two, neg);
      assign digits_match = active_gated[tap] ? ({one, two, neg} == '0) : (value == int'(coef));
      assign ffe_any      = |ffe_operand_i2[tap*TAP_OPS_W+:TAP_OPS_W];

      a_digits :
      assert property (@(posedge clk) disable iff (!rst_n || !loaded) digits_match)
      else $error("Booth digits of tap %0d do not give the active coefficient", tap);

      a_enable :
      assert property (@(posedge clk) disable iff (!rst_n || !loaded)
          ffe_enable_i2[tap*LANES] == !active_gated[tap])
      else $error("operand enable of tap %0d does not follow its gate flag", tap);

      // Every operand bit of a gated tap, in every lane, is zero. Checked on
      // the combinational value at each edge, so the tap's tree inputs cannot
      // toggle.
      a_gated_zero :
      assert property (@(posedge clk) disable iff (!rst_n || !loaded)
          active_gated[tap] |-> !ffe_any)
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
