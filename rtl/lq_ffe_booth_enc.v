// ============================================================================
// lq_ffe_booth_enc.v : radix-4 Booth recoding of the FFE coefficients
// ============================================================================

module lq_ffe_booth_enc (
    coef_next_coefs,
    coef_next_gated,
    ffe_next_one,
    ffe_next_two,
    ffe_next_neg
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer SELECT_W   = LQ_TAPS * LQ_BOOTH_DIGITS;
  localparam integer EXTENDED_W = 2 * LQ_BOOTH_DIGITS + 1;
  localparam integer SIGN_EXT   = EXTENDED_W - 1 - LQ_COEF_W;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire [LQ_COEFS_W-1:0] coef_next_coefs;
  input wire [LQ_TAPS-1:0] coef_next_gated;

  output wire [SELECT_W-1:0] ffe_next_one;
  output wire [SELECT_W-1:0] ffe_next_two;
  output wire [SELECT_W-1:0] ffe_next_neg;

  // ==========================================================================
  // Digit selects
  // ==========================================================================
  // A gated tap gets zero digits as well as zero operands, so its rows are
  // constant even if the set still carries a coefficient for it.
  genvar tap;
  genvar digit;

  generate
    for (tap = 0; tap < LQ_TAPS; tap = tap + 1) begin : g_tap
      wire [ LQ_COEF_W-1:0] ffe_coef = coef_next_coefs[tap*LQ_COEF_W+:LQ_COEF_W];
      wire [EXTENDED_W-1:0] ffe_extended = {{SIGN_EXT{ffe_coef[LQ_COEF_W-1]}}, ffe_coef, 1'b0};
      wire                  ffe_enable = ~coef_next_gated[tap];

      for (digit = 0; digit < LQ_BOOTH_DIGITS; digit = digit + 1) begin : g_digit
        wire [2:0] ffe_triplet = ffe_extended[2*digit+:3];

        assign ffe_next_one[digit*LQ_TAPS+tap] = ffe_enable & (ffe_triplet[1] ^ ffe_triplet[0]);
        assign ffe_next_two[digit*LQ_TAPS+tap] = ffe_enable &
            ((ffe_triplet[2] & ~ffe_triplet[1] & ~ffe_triplet[0]) |
             (~ffe_triplet[2] & ffe_triplet[1] & ffe_triplet[0]));
        assign ffe_next_neg[digit*LQ_TAPS+tap] = ffe_enable & ffe_triplet[2] &
            ~(ffe_triplet[1] & ffe_triplet[0]);
      end
    end
  endgenerate

endmodule
