// ============================================================================
// lq_sd_tree_formal.sv : span tree proof harness against the span products
// ============================================================================
module lq_sd_tree_formal #(
    parameter integer LANES       = 8,
    parameter integer BLOCK       = 4,
    parameter integer ADAPT_LANES = 8
) (
    clk,
    dp_rst_n,
    met_valid_m1,
    met_tag_m1,
    met_bm_m1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer WORD_BM_W = LANES * LQ_SD_ENTRIES * LQ_SD_BM_W;
  localparam integer HALF_BM_W = LQ_SD_HALF * LQ_SD_ENTRIES * LQ_SD_BM_W;
  localparam integer MATRIX_W  = LQ_SD_ENTRIES * LQ_SD_HM_W;
  localparam integer SURV_W    = LQ_SD_ENTRIES * LQ_SD_HS_W;
  localparam integer SPAN_W    = LQ_SD_HALVES * (MATRIX_W + SURV_W);
  localparam integer DELAY     = LQ_SD_LEVELS;
  // verilog_format: on

  input clk;
  input dp_rst_n;
  input met_valid_m1;
  input [LQ_SD_TAG_W-1:0] met_tag_m1;
  input [WORD_BM_W-1:0] met_bm_m1;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  wire                             tree_valid_t;
  wire [          LQ_SD_TAG_W-1:0] tree_tag_t;
  wire [LQ_SD_HALVES*MATRIX_W-1:0] tree_metric_t;
  wire [  LQ_SD_HALVES*SURV_W-1:0] tree_surv_t;

  lq_sd_tree #(
      .LANES      (LANES),
      .BLOCK      (BLOCK),
      .ADAPT_LANES(ADAPT_LANES)
  ) u_tree (
      .clk          (clk),
      .dp_rst_n     (dp_rst_n),
      .met_valid_m1 (met_valid_m1),
      .met_tag_m1   (met_tag_m1),
      .met_bm_m1    (met_bm_m1),
      .tree_valid_t (tree_valid_t),
      .tree_tag_t   (tree_tag_t),
      .tree_metric_t(tree_metric_t),
      .tree_surv_t  (tree_surv_t)
  );

  // ==========================================================================
  // Reference spans, delayed by the tree levels
  // ==========================================================================
  wire [LQ_SD_HALVES*MATRIX_W-1:0] ref_metric;
  wire [  LQ_SD_HALVES*SURV_W-1:0] ref_surv;
  wire [               SPAN_W-1:0] ref_span;

  genvar half;
  generate
    for (half = 0; half < LQ_SD_HALVES; half = half + 1) begin : g_half
      lq_sd_half_ref #(
          .HALF(LQ_SD_HALF)
      ) u_ref (
          .half_bm    (met_bm_m1[half*HALF_BM_W+:HALF_BM_W]),
          .half_metric(ref_metric[half*MATRIX_W+:MATRIX_W]),
          .half_surv  (ref_surv[half*SURV_W+:SURV_W])
      );
    end
  endgenerate

  lq_sd_formal_stream #(
      .WORD_W(SPAN_W),
      .TAG_W (LQ_SD_TAG_W),
      .DELAY (DELAY)
  ) u_stream (
      .clk      (clk),
      .dp_rst_n (dp_rst_n),
      .in_valid (met_valid_m1),
      .in_tag   (met_tag_m1),
      .in_word  ({ref_surv, ref_metric}),
      .in_metric(1'b0),
      .out_valid(tree_valid_t),
      .out_tag  (tree_tag_t),
      .ref_valid(),
      .ref_first(),
      .ref_word (ref_span)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  always @* begin
    if (dp_rst_n && tree_valid_t) begin
      assert (tree_metric_t == ref_span[0+:LQ_SD_HALVES*MATRIX_W]);
      assert (tree_surv_t == ref_span[LQ_SD_HALVES*MATRIX_W+:LQ_SD_HALVES*SURV_W]);
    end
  end

endmodule
