// ============================================================================
// lq_ffe_correction.v : shared negate and sign-correction rows
// ============================================================================

module lq_ffe_correction (
    ffe_next_neg,
    ffe_next_fix_sum,
    ffe_next_fix_carry
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer ROW_W    = LQ_ADC_W + 1;
  localparam integer SELECT_W = LQ_TAPS * LQ_BOOTH_DIGITS;
  localparam integer COLS     = LQ_SUM_W;
  localparam integer HEIGHT_W = 32;
  // verilog_format: on

  // ==========================================================================
  // Bit matrix shape
  // ==========================================================================
  // Rounding offset plus -2^(ROW_W-1) * 4^d for row d of every tap
  function [COLS-1:0] correction;
    input integer taps;
    integer row_digit;
    integer value;
    begin
      value = 1 << (LQ_Z_SHIFT - 1);
      for (row_digit = 0; row_digit < LQ_BOOTH_DIGITS; row_digit = row_digit + 1) begin
        value = value - taps * (1 << (ROW_W - 1 + 2 * row_digit));
      end
      correction = value[COLS-1:0];
    end
  endfunction

  localparam [COLS-1:0] CORRECTION = correction(LQ_TAPS);

  // Negate bits of digit d sit in column 2d, then the constant bit
  function integer fix_height;
    input integer column;
    begin
      fix_height = ((column % 2 == 0 && column < 2 * LQ_BOOTH_DIGITS) ? LQ_TAPS : 0) +
          (CORRECTION[column] ? 1 : 0);
    end
  endfunction

  function integer fix_offset;
    input integer column;
    integer index;
    begin
      fix_offset = 0;
      for (index = 0; index < column; index = index + 1) begin
        fix_offset = fix_offset + fix_height(index);
      end
    end
  endfunction

  function [COLS*HEIGHT_W-1:0] fix_heights;
    input integer cols;
    integer column;
    begin
      fix_heights = {COLS * HEIGHT_W{1'b0}};
      for (column = 0; column < cols; column = column + 1) begin
        fix_heights[column*HEIGHT_W+:HEIGHT_W] = fix_height(column);
      end
    end
  endfunction

  // verilog_format: off
  localparam [COLS*HEIGHT_W-1:0] HEIGHTS = fix_heights(COLS);
  localparam integer ENTRIES             = fix_offset(COLS);
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire [SELECT_W-1:0] ffe_next_neg;

  output wire [COLS-1:0] ffe_next_fix_sum;
  output wire [COLS-1:0] ffe_next_fix_carry;

  // ==========================================================================
  // Negate bits and constant into columns
  // ==========================================================================
  wire [ENTRIES-1:0] ffe_fix_matrix;

  genvar digit;
  genvar weight;

  generate
    for (digit = 0; digit < LQ_BOOTH_DIGITS; digit = digit + 1) begin : g_digit
      assign ffe_fix_matrix[fix_offset(2*digit)+:LQ_TAPS] = ffe_next_neg[digit*LQ_TAPS+:LQ_TAPS];
    end

    for (weight = 0; weight < COLS; weight = weight + 1) begin : g_constant
      if (CORRECTION[weight]) begin : g_one
        assign ffe_fix_matrix[fix_offset(weight+1)-1] = 1'b1;
      end
    end
  endgenerate

  // ==========================================================================
  // Tree
  // ==========================================================================
  lq_ffe_csa_tree #(
      .COLS   (COLS),
      .WIDTH  (1),
      .HEIGHTS(HEIGHTS)
  ) u_tree (
      .ffe_bits_i2 (ffe_fix_matrix),
      .ffe_sum_i2  (ffe_next_fix_sum),
      .ffe_carry_i2(ffe_next_fix_carry)
  );

endmodule
