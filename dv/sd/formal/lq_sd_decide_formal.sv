// ============================================================================
// lq_sd_decide_formal.sv : fold proof from free half-block matrices
// ============================================================================
module lq_sd_decide_formal #(
    parameter integer LANES       = 8,
    parameter integer BLOCK       = 4,
    parameter integer ADAPT_LANES = 8,
    parameter integer VALUE_BITS  = 16
) (
    clk,
    dp_rst_n,
    tree_valid_t,
    tree_tag_t,
    tree_metric_t,
    tree_surv_t,
    path_start,
    path_state
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer MATRIX_W   = LQ_SD_ENTRIES * LQ_SD_HM_W;
  localparam integer SURV_W     = LQ_SD_ENTRIES * LQ_SD_HS_W;
  localparam integer WORD_HM_W  = LQ_SD_HALVES * MATRIX_W;
  localparam integer WORD_HS_W  = LQ_SD_HALVES * SURV_W;
  localparam integer EXT_HM_W   = WORD_HM_W + 2 * MATRIX_W;
  localparam integer EXT_HS_W   = WORD_HS_W + 2 * SURV_W;
  localparam integer HALF_W     = MATRIX_W + SURV_W;
  localparam integer WORD_W     = LQ_SD_HALVES * HALF_W;
  localparam integer EXT_HALVES = LQ_SD_HALVES + 2;
  localparam integer DEC_W      = LANES * LQ_SD_SYM_W;
  localparam integer BLK_DEC_W  = BLOCK * LQ_SD_SYM_W;
  localparam integer HALF_SYM_W = LQ_SD_HALF * LQ_SD_SYM_W;
  localparam integer DELAY      = 3;
  // verilog_format: on

  input clk;
  input dp_rst_n;
  input tree_valid_t;
  input [LQ_SD_TAG_W-1:0] tree_tag_t;
  input [WORD_HM_W-1:0] tree_metric_t;
  input [WORD_HS_W-1:0] tree_surv_t;
  input [LQ_SD_BLOCKS*LQ_SD_SYM_W-1:0] path_start;
  input [LQ_SD_BLOCKS*4*LQ_SD_SYM_W-1:0] path_state;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  wire                   dec_valid_c1;
  wire [LQ_SD_TAG_W-1:0] dec_tag_c1;
  wire [      DEC_W-1:0] dec_level_c1;

  lq_sd_decide #(
      .LANES      (LANES),
      .BLOCK      (BLOCK),
      .ADAPT_LANES(ADAPT_LANES)
  ) u_decide (
      .clk          (clk),
      .dp_rst_n     (dp_rst_n),
      .tree_valid_t (tree_valid_t),
      .tree_tag_t   (tree_tag_t),
      .tree_metric_t(tree_metric_t),
      .tree_surv_t  (tree_surv_t),
      .dec_valid_c1 (dec_valid_c1),
      .dec_tag_c1   (dec_tag_c1),
      .dec_level_c1 (dec_level_c1)
  );

  // ==========================================================================
  // Reference words with the carried halves
  // ==========================================================================
  // The stream word holds each half-block matrix beside its survivors, so the
  // carry of the last two halves takes both.
  wire [           WORD_W-1:0] stream_word;
  wire [            DELAY-1:0] ref_valid;
  wire [EXT_HALVES*HALF_W-1:0] ref_word;
  wire [         EXT_HM_W-1:0] ref_word_metric;
  wire [         EXT_HS_W-1:0] ref_word_surv;

  genvar half;
  generate
    for (half = 0; half < LQ_SD_HALVES; half = half + 1) begin : g_stream
      assign stream_word[half*HALF_W+:HALF_W] = {
        tree_surv_t[half*SURV_W+:SURV_W], tree_metric_t[half*MATRIX_W+:MATRIX_W]
      };
    end

    for (half = 0; half < EXT_HALVES; half = half + 1) begin : g_ref
      assign ref_word_metric[half*MATRIX_W+:MATRIX_W] = ref_word[half*HALF_W+:MATRIX_W];
      assign ref_word_surv[half*SURV_W+:SURV_W]       = ref_word[half*HALF_W+MATRIX_W+:SURV_W];
    end
  endgenerate

  lq_sd_formal_stream #(
      .WORD_W    (WORD_W),
      .CARRY_W   (2 * HALF_W),
      .TAG_W     (LQ_SD_TAG_W),
      .DELAY     (DELAY),
      .METRICS   (LQ_SD_HALVES * LQ_SD_ENTRIES),
      .METRIC_W  (LQ_SD_HM_W),
      .VALUE_BITS(VALUE_BITS)
  ) u_stream (
      .clk      (clk),
      .dp_rst_n (dp_rst_n),
      .in_valid (tree_valid_t),
      .in_tag   (tree_tag_t),
      .in_word  (stream_word),
      .in_metric(tree_metric_t),
      .out_valid(dec_valid_c1),
      .out_tag  (dec_tag_c1),
      .ref_valid(ref_valid),
      .ref_first(),
      .ref_word (ref_word)
  );

  // ==========================================================================
  // Decided entries against a free state sequence
  // ==========================================================================
  // Window half-blocks X, Y, Z, T are extended halves 2b to 2b + 3. The free
  // sequence (s0, s, m, e, e1) crosses them, and the decided one is any s
  // whose survivor into m* was output, then m* and e_v from the output.
  genvar blk;
  generate
    for (blk = 0; blk < LQ_SD_BLOCKS; blk = blk + 1) begin : g_block
      wire    [   4*MATRIX_W-1:0] window_metric;
      wire    [     4*SURV_W-1:0] window_surv;
      wire    [    BLK_DEC_W-1:0] decided_level;
      wire    [  LQ_SD_SYM_W-1:0] decided_mid;
      wire    [  LQ_SD_SYM_W-1:0] decided_end;
      wire    [   LQ_SD_HS_W-1:0] decided_first_surv;
      wire    [   LQ_SD_HS_W-1:0] decided_second_surv;
      wire    [  LQ_SD_SYM_W-1:0] free_start;
      wire    [4*LQ_SD_SYM_W-1:0] free_state;
      wire    [ LQ_SD_COST_W-1:0] free_cost;
      wire    [ 4*LQ_SD_HM_W-1:0] alpha;
      wire    [ 4*LQ_SD_HM_W-1:0] beta;
      reg     [ LQ_SD_FOLD_W-1:0] first_cost;
      reg     [ LQ_SD_FOLD_W-1:0] first_sum;
      reg                         first_found;
      reg     [ LQ_SD_FOLD_W-1:0] second_cost;
      reg     [   LQ_SD_HS_W-1:0] second_surv;
      reg     [ LQ_SD_COST_W-1:0] decided_cost;

      integer                     ds;
      integer                     de;

      assign window_metric = ref_word_metric[blk*2*MATRIX_W+:4*MATRIX_W];
      assign window_surv = ref_word_surv[blk*2*SURV_W+:4*SURV_W];
      assign decided_level = dec_level_c1[blk*BLK_DEC_W+:BLK_DEC_W];
      assign decided_mid = decided_level[(LQ_SD_HALF-1)*LQ_SD_SYM_W+:LQ_SD_SYM_W];
      assign decided_end = decided_level[BLK_DEC_W-LQ_SD_SYM_W+:LQ_SD_SYM_W];
      assign decided_first_surv = decided_level[0+:LQ_SD_HS_W];
      assign decided_second_surv = decided_level[HALF_SYM_W+:LQ_SD_HS_W];
      assign free_start = path_start[blk*LQ_SD_SYM_W+:LQ_SD_SYM_W];
      assign free_state = path_state[blk*4*LQ_SD_SYM_W+:4*LQ_SD_SYM_W];

      // Free sequence, bracketed as the fold
      assign free_cost = ({1'b0, entry(
          window_metric, 0, free_start, free_state[0+:LQ_SD_SYM_W]
      )} + {1'b0, entry(
          window_metric, 1, free_state[0+:LQ_SD_SYM_W], free_state[LQ_SD_SYM_W+:LQ_SD_SYM_W]
      )}) + ({1'b0, entry(
          window_metric,
          2,
          free_state[LQ_SD_SYM_W+:LQ_SD_SYM_W],
          free_state[2*LQ_SD_SYM_W+:LQ_SD_SYM_W]
      )} + {1'b0, entry(
          window_metric,
          3,
          free_state[2*LQ_SD_SYM_W+:LQ_SD_SYM_W],
          free_state[3*LQ_SD_SYM_W+:LQ_SD_SYM_W]
      )});

      // Best warm-up into each state and best tail out of it
      lq_sd_warm_tail #(
          .METRIC_W(LQ_SD_HM_W)
      ) u_edges (
          .warm_metric(window_metric[0+:MATRIX_W]),
          .tail_metric(window_metric[3*MATRIX_W+:MATRIX_W]),
          .alpha      (alpha),
          .beta       (beta)
      );

      // Decided cost over the start states whose survivor was output
      always @* begin
        first_cost  = {LQ_SD_FOLD_W{1'b1}};
        first_sum   = {LQ_SD_FOLD_W{1'b0}};
        first_found = 1'b0;
        second_cost = {LQ_SD_FOLD_W{1'b0}};
        second_surv = {LQ_SD_HS_W{1'b0}};
        for (ds = 0; ds < 4; ds = ds + 1) begin
          for (de = 0; de < 4; de = de + 1) begin
            if (decided_mid == de[LQ_SD_SYM_W-1:0]
                && window_surv[(16+4*ds+de)*LQ_SD_HS_W+:LQ_SD_HS_W] == decided_first_surv) begin
              first_found = 1'b1;
              first_sum   = {1'b0, alpha[ds*LQ_SD_HM_W+:LQ_SD_HM_W]} +
                  {1'b0, window_metric[(16+4*ds+de)*LQ_SD_HM_W+:LQ_SD_HM_W]};
              if (first_sum < first_cost) begin
                first_cost = first_sum;
              end
            end
            if (decided_mid == ds[LQ_SD_SYM_W-1:0] && decided_end == de[LQ_SD_SYM_W-1:0]) begin
              second_cost = {1'b0, window_metric[(32+4*ds+de)*LQ_SD_HM_W+:LQ_SD_HM_W]} +
                  {1'b0, beta[de*LQ_SD_HM_W+:LQ_SD_HM_W]};
              second_surv = window_surv[(32+4*ds+de)*LQ_SD_HS_W+:LQ_SD_HS_W];
            end
          end
        end
        decided_cost = {1'b0, first_cost} + {1'b0, second_cost};
      end

      always @* begin
        if (dp_rst_n && dec_valid_c1) begin
          assert (first_found);
          assert (decided_second_surv == second_surv);
          assert (decided_cost <= free_cost);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Metric of one window matrix entry
  // ==========================================================================
  // Constant selects only, which keeps the solver away from shifters
  function automatic [LQ_SD_HM_W-1:0] entry;
    input [4*MATRIX_W-1:0] metric;
    input integer half;
    input [LQ_SD_SYM_W-1:0] from;
    input [LQ_SD_SYM_W-1:0] to;
    integer i;
    begin
      entry = {LQ_SD_HM_W{1'b0}};
      for (i = 0; i < LQ_SD_ENTRIES; i = i + 1) begin
        if ({from, to} == i[2*LQ_SD_SYM_W-1:0]) begin
          entry = metric[(half*LQ_SD_ENTRIES+i)*LQ_SD_HM_W+:LQ_SD_HM_W];
        end
      end
    end
  endfunction

endmodule
