// ============================================================================
// lq_dfe_offset.v : rounded h1 offsets of the DFE
// ============================================================================
module lq_dfe_offset (
    h1_value,
    h1_up_once,
    h1_down_once,
    h1_up_thrice,
    h1_down_thrice
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer PROD_W  = LQ_H1_W + 2;
  localparam integer WHOLE_W = PROD_W - LQ_H1_FRAC;
  localparam integer ROUND   = (1 << LQ_H1_FRAC) - 1;
  // verilog_format: on

  input [LQ_H1_W-1:0] h1_value;
  output [LQ_ADJ_W-1:0] h1_up_once;
  output [LQ_ADJ_W-1:0] h1_down_once;
  output [LQ_ADJ_W-1:0] h1_up_thrice;
  output [LQ_ADJ_W-1:0] h1_down_thrice;

  // One and three times h1
  wire [PROD_W-1:0] once;
  wire [PROD_W-1:0] thrice;
  wire [PROD_W-1:0] once_up;
  wire [PROD_W-1:0] thrice_up;

  assign once      = {{(PROD_W - LQ_H1_W) {h1_value[LQ_H1_W-1]}}, h1_value};
  assign thrice    = once + {once[PROD_W-2:0], 1'b0};
  assign once_up   = once + ROUND[PROD_W-1:0];
  assign thrice_up = thrice + ROUND[PROD_W-1:0];

  // Floor and ceiling in whole LSBs, by arithmetic shift
  wire [WHOLE_W-1:0] up_once = once_up[PROD_W-1:LQ_H1_FRAC];
  wire [WHOLE_W-1:0] down_once = once[PROD_W-1:LQ_H1_FRAC];
  wire [WHOLE_W-1:0] up_thrice = thrice_up[PROD_W-1:LQ_H1_FRAC];
  wire [WHOLE_W-1:0] down_thrice = thrice[PROD_W-1:LQ_H1_FRAC];

  assign h1_up_once     = {{(LQ_ADJ_W - WHOLE_W) {up_once[WHOLE_W-1]}}, up_once};
  assign h1_down_once   = {{(LQ_ADJ_W - WHOLE_W) {down_once[WHOLE_W-1]}}, down_once};
  assign h1_up_thrice   = {{(LQ_ADJ_W - WHOLE_W) {up_thrice[WHOLE_W-1]}}, up_thrice};
  assign h1_down_thrice = {{(LQ_ADJ_W - WHOLE_W) {down_thrice[WHOLE_W-1]}}, down_thrice};

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = &{1'b0, once_up[LQ_H1_FRAC-1:0], once[LQ_H1_FRAC-1:0], thrice_up[LQ_H1_FRAC-1:0],
                  thrice[LQ_H1_FRAC-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
