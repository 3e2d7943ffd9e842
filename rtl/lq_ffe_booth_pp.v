// ============================================================================
// lq_ffe_booth_pp.v : Booth partial-product rows of one digit
// ============================================================================

module lq_ffe_booth_pp (
    ffe_operand_i2,
    ffe_booth_one_i2,
    ffe_booth_two_i2,
    ffe_booth_neg_i2,
    ffe_rows_i2
);

  parameter integer GROUP = 10;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer ROW_W     = LQ_ADC_W + 1;
  localparam integer OPERAND_W = LQ_TAPS * LQ_ADC_W * GROUP;
  localparam integer ROWS_W    = ROW_W * LQ_TAPS * GROUP;
  localparam integer SELECTS_W = LQ_TAPS * GROUP;
  localparam integer SIGN      = LQ_ADC_W - 1;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  // Operand bit b of tap i for all lanes at [(i*LQ_ADC_W + b)*GROUP +: GROUP],
  // and the selects of tap i for all lanes at [i*GROUP +: GROUP]
  input wire [OPERAND_W-1:0] ffe_operand_i2;
  input wire [SELECTS_W-1:0] ffe_booth_one_i2;
  input wire [SELECTS_W-1:0] ffe_booth_two_i2;
  input wire [SELECTS_W-1:0] ffe_booth_neg_i2;

  // Row bit b of tap i for all lanes at [(b*LQ_TAPS + i)*GROUP +: GROUP]
  output wire [ROWS_W-1:0] ffe_rows_i2;

  // ==========================================================================
  // Row bits
  // ==========================================================================
  // A row holds digit * sample minus its negate bit, which the tree adds at
  // the row LSB. The row sign bit leaves inverted and the correction constant
  // adds -2^(ROW_W-1) per row, so rows need no sign extension.
  genvar tap;
  genvar position;

  generate
    for (tap = 0; tap < LQ_TAPS; tap = tap + 1) begin : g_tap
      wire [GROUP-1:0] ffe_one = ffe_booth_one_i2[tap*GROUP+:GROUP];
      wire [GROUP-1:0] ffe_two = ffe_booth_two_i2[tap*GROUP+:GROUP];
      wire [GROUP-1:0] ffe_neg = ffe_booth_neg_i2[tap*GROUP+:GROUP];

      for (position = 0; position < ROW_W; position = position + 1) begin : g_bit
        localparam integer SINGLE = (position > SIGN) ? SIGN : position;

        wire [GROUP-1:0] ffe_single = ffe_one & ffe_operand_i2[(tap*LQ_ADC_W+SINGLE)*GROUP+:GROUP];
        wire [GROUP-1:0] ffe_double;
        wire [GROUP-1:0] ffe_row;

        if (position == 0) begin : g_low
          assign ffe_double = {GROUP{1'b0}};
        end else begin : g_shift
          assign ffe_double = ffe_two & ffe_operand_i2[(tap*LQ_ADC_W+position-1)*GROUP+:GROUP];
        end

        assign ffe_row = (ffe_single | ffe_double) ^ ffe_neg;

        if (position == ROW_W - 1) begin : g_sign
          assign ffe_rows_i2[(position*LQ_TAPS+tap)*GROUP+:GROUP] = ~ffe_row;
        end else begin : g_plain
          assign ffe_rows_i2[(position*LQ_TAPS+tap)*GROUP+:GROUP] = ffe_row;
        end
      end
    end
  endgenerate

endmodule
