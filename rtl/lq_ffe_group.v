// ============================================================================
// lq_ffe_group.v : FFE trees of one lane group, bit-sliced
// ============================================================================

module lq_ffe_group (
    ffe_operand_i2,
    ffe_booth_one_i2,
    ffe_booth_two_i2,
    ffe_booth_neg_i2,
    ffe_fix_sum_i2,
    ffe_fix_carry_i2,
    ffe_z_i2
);

  parameter integer GROUP = 10;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer ROW_W      = LQ_ADC_W + 1;
  localparam integer ROWS_W     = ROW_W * LQ_TAPS * GROUP;
  localparam integer OPERAND_W  = LQ_TAPS * LQ_ADC_W * GROUP;
  localparam integer SELECT_W   = LQ_TAPS * LQ_BOOTH_DIGITS;
  localparam integer SELECTS_W  = SELECT_W * GROUP;
  localparam integer DIGIT_W    = LQ_TAPS * GROUP;
  localparam integer COLS       = LQ_SUM_W;
  localparam integer FIX_W      = COLS * GROUP;
  localparam integer HEIGHT_W   = 32;
  localparam integer QUOTIENT_W = LQ_SUM_W - LQ_Z_SHIFT;
  localparam integer GUARD_W    = QUOTIENT_W - LQ_Z_W + 1;
  localparam integer Z_W        = GROUP * LQ_Z_W;
  // verilog_format: on

  // ==========================================================================
  // Bit matrix shape
  // ==========================================================================
  // Rows below digit `row_digit` that reach column `column`
  function integer rows_below;
    input integer column;
    input integer row_digit;
    integer index;
    begin
      rows_below = 0;
      for (index = 0; index < row_digit; index = index + 1) begin
        if (column >= 2 * index && column < 2 * index + ROW_W) begin
          rows_below = rows_below + 1;
        end
      end
    end
  endfunction

  // Row bits of every digit that reaches the column, then the shared
  // correction sum and carry bits
  function integer matrix_height;
    input integer column;
    begin
      matrix_height = rows_below(column, LQ_BOOTH_DIGITS) * LQ_TAPS + 2;
    end
  endfunction

  function integer matrix_offset;
    input integer column;
    integer index;
    begin
      matrix_offset = 0;
      for (index = 0; index < column; index = index + 1) begin
        matrix_offset = matrix_offset + matrix_height(index);
      end
    end
  endfunction

  function [COLS*HEIGHT_W-1:0] matrix_heights;
    input integer cols;
    integer column;
    begin
      matrix_heights = {COLS * HEIGHT_W{1'b0}};
      for (column = 0; column < cols; column = column + 1) begin
        matrix_heights[column*HEIGHT_W+:HEIGHT_W] = matrix_height(column);
      end
    end
  endfunction

  // Bit c of lane l moves from [c*GROUP + l] to [l*COLS + c]
  function [COLS*GROUP-1:0] lane_major;
    input [COLS*GROUP-1:0] columns;
    integer index;
    integer column;
    begin
      lane_major = {COLS * GROUP{1'b0}};
      for (index = 0; index < GROUP; index = index + 1) begin
        for (column = 0; column < COLS; column = column + 1) begin
          lane_major[index*COLS+column] = columns[column*GROUP+index];
        end
      end
    end
  endfunction

  // verilog_format: off
  localparam [COLS*HEIGHT_W-1:0] HEIGHTS  = matrix_heights(COLS);
  localparam integer ENTRIES              = matrix_offset(COLS);
  localparam [LQ_Z_W-1:0] Z_MAX           = {1'b0, {LQ_Z_W - 1{1'b1}}};
  localparam [LQ_Z_W-1:0] Z_MIN           = {1'b1, {LQ_Z_W - 1{1'b0}}};
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  // Operand bit b of tap i for all lanes at [(i*LQ_ADC_W + b)*GROUP +: GROUP].
  // Booth selects are digit-major, digit d of tap i for all lanes at
  // [(d*LQ_TAPS + i)*GROUP +: GROUP], and correction bit c at [c*GROUP +: GROUP].
  input wire [OPERAND_W-1:0] ffe_operand_i2;
  input wire [SELECTS_W-1:0] ffe_booth_one_i2;
  input wire [SELECTS_W-1:0] ffe_booth_two_i2;
  input wire [SELECTS_W-1:0] ffe_booth_neg_i2;
  input wire [FIX_W-1:0] ffe_fix_sum_i2;
  input wire [FIX_W-1:0] ffe_fix_carry_i2;

  output wire [Z_W-1:0] ffe_z_i2;

  // ==========================================================================
  // Partial products into columns
  // ==========================================================================
  // Entries of a column: row bits by digit then tap, correction sum and
  // carry. The correction bits go last so that the tree reduces them last.
  wire [ENTRIES*GROUP-1:0] ffe_matrix_i2;

  genvar digit;
  genvar position;
  genvar weight;
  genvar lane;

  generate
    for (digit = 0; digit < LQ_BOOTH_DIGITS; digit = digit + 1) begin : g_digit
      wire [ROWS_W-1:0] ffe_rows_i2;

      lq_ffe_booth_pp #(
          .GROUP(GROUP)
      ) u_booth_pp (
          .ffe_operand_i2  (ffe_operand_i2),
          .ffe_booth_one_i2(ffe_booth_one_i2[digit*DIGIT_W+:DIGIT_W]),
          .ffe_booth_two_i2(ffe_booth_two_i2[digit*DIGIT_W+:DIGIT_W]),
          .ffe_booth_neg_i2(ffe_booth_neg_i2[digit*DIGIT_W+:DIGIT_W]),
          .ffe_rows_i2     (ffe_rows_i2)
      );

      for (position = 0; position < ROW_W; position = position + 1) begin : g_bit
        localparam integer COL = 2 * digit + position;
        localparam integer ENTRY = matrix_offset(COL) + rows_below(COL, digit) * LQ_TAPS;

        assign ffe_matrix_i2[ENTRY*GROUP+:LQ_TAPS*GROUP] =
            ffe_rows_i2[position*LQ_TAPS*GROUP+:LQ_TAPS*GROUP];
      end
    end

    for (weight = 0; weight < COLS; weight = weight + 1) begin : g_fix
      localparam integer ENTRY = matrix_offset(weight + 1) - 2;

      assign ffe_matrix_i2[ENTRY*GROUP+:2*GROUP] = {
        ffe_fix_carry_i2[weight*GROUP+:GROUP], ffe_fix_sum_i2[weight*GROUP+:GROUP]
      };
    end
  endgenerate

  // ==========================================================================
  // Tree
  // ==========================================================================
  wire [COLS*GROUP-1:0] ffe_sum_i2;
  wire [COLS*GROUP-1:0] ffe_carry_i2;

  lq_ffe_csa_tree #(
      .COLS   (COLS),
      .WIDTH  (GROUP),
      .HEIGHTS(HEIGHTS)
  ) u_tree (
      .ffe_bits_i2 (ffe_matrix_i2),
      .ffe_sum_i2  (ffe_sum_i2),
      .ffe_carry_i2(ffe_carry_i2)
  );

  // ==========================================================================
  // Final add, round and saturate per lane
  // ==========================================================================
  wire [COLS*GROUP-1:0] ffe_lane_sum_i2 = lane_major(ffe_sum_i2);
  wire [COLS*GROUP-1:0] ffe_lane_carry_i2 = lane_major(ffe_carry_i2);

  generate
    for (lane = 0; lane < GROUP; lane = lane + 1) begin : g_lane
      wire [COLS-1:0] ffe_sum = ffe_lane_sum_i2[lane*COLS+:COLS];
      wire [COLS-1:0] ffe_carry = ffe_lane_carry_i2[lane*COLS+:COLS];

      // S + 8 is exact here because |S| + 8 < 2^(LQ_SUM_W-1). The low bits
      // only feed the carry into the quotient.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COLS-1:0] ffe_total = ffe_sum + ffe_carry;
      /* verilator lint_on UNUSEDSIGNAL */

      wire [QUOTIENT_W-1:0] ffe_quotient = ffe_total[COLS-1:LQ_Z_SHIFT];
      wire [GUARD_W-1:0] ffe_guard = ffe_quotient[QUOTIENT_W-1:LQ_Z_W-1];
      wire ffe_in_range = (ffe_guard == {GUARD_W{1'b0}}) || (ffe_guard == {GUARD_W{1'b1}});

      assign ffe_z_i2[lane*LQ_Z_W+:LQ_Z_W] = ffe_in_range ? ffe_quotient[LQ_Z_W-1:0] :
          (ffe_quotient[QUOTIENT_W-1] ? Z_MIN : Z_MAX);
    end
  endgenerate

endmodule
