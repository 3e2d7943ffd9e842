// ============================================================================
// lq_sd_path_formal.sv : fold proof against every path of the window
// ============================================================================
module lq_sd_path_formal #(
    parameter integer LANES       = 8,
    parameter integer BLOCK       = 4,
    parameter integer ADAPT_LANES = 8,
    parameter integer VALUE_BITS  = 16
) (
    clk,
    dp_rst_n,
    met_valid_m1,
    met_tag_m1,
    met_bm_m1,
    path_start,
    path_level
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer WORD_BM_W   = LANES * LQ_SD_ENTRIES * LQ_SD_BM_W;
  localparam integer LANE_BM_W   = LQ_SD_ENTRIES * LQ_SD_BM_W;
  localparam integer EXT_BM_W    = (LANES + BLOCK) * LANE_BM_W;
  localparam integer WIN_BM_W    = 2 * BLOCK * LANE_BM_W;
  localparam integer HALF_BM_W   = LQ_SD_HALF * LANE_BM_W;
  localparam integer STEPS       = 2 * BLOCK;
  localparam integer DEC_W       = LANES * LQ_SD_SYM_W;
  localparam integer BLK_DEC_W   = BLOCK * LQ_SD_SYM_W;
  localparam integer WIN_SYM_W   = STEPS * LQ_SD_SYM_W;
  localparam integer HALF_SYM_W  = LQ_SD_HALF * LQ_SD_SYM_W;
  localparam integer DELAY       = LQ_SD_LEVELS + 3;
  localparam integer CHECK_FIRST = 1;
  // verilog_format: on

  input clk;
  input dp_rst_n;
  input met_valid_m1;
  input [LQ_SD_TAG_W-1:0] met_tag_m1;
  input [WORD_BM_W-1:0] met_bm_m1;
  input [LQ_SD_BLOCKS*LQ_SD_SYM_W-1:0] path_start;
  input [LQ_SD_BLOCKS*WIN_SYM_W-1:0] path_level;

  `include "lq_sd_fold_chain.svh"

  // ==========================================================================
  // Decided path against a free path
  // ==========================================================================
  // The decided cost takes the best warm-up into the first decision and the
  // best tail out of the last one. It must not exceed the cost of the free
  // path, which the solver may choose, so it is the least cost of the window.
  // Sums follow the bracketing of the span products and of the fold, which
  // spares the solver any re-association.
  genvar blk;
  genvar part;
  genvar state;
  generate
    for (blk = 0; blk < LQ_SD_BLOCKS; blk = blk + 1) begin : g_block
      wire    [     WIN_BM_W-1:0] window_bm;
      wire    [  LQ_SD_SYM_W-1:0] free_start;
      wire    [    WIN_SYM_W-1:0] free_level;
      wire    [    BLK_DEC_W-1:0] decided_level;
      wire    [ 4*LQ_SD_HM_W-1:0] free_half;
      wire    [16*LQ_SD_HM_W-1:0] warm_metric;
      wire    [16*LQ_SD_HS_W-1:0] warm_surv;
      wire    [16*LQ_SD_HM_W-1:0] tail_metric;
      wire    [16*LQ_SD_HS_W-1:0] tail_surv;
      wire    [ 4*LQ_SD_HM_W-1:0] first_half;
      wire    [   LQ_SD_HM_W-1:0] second_half;
      wire    [ LQ_SD_COST_W-1:0] free_cost;
      reg     [ LQ_SD_COST_W-1:0] decided_cost;
      wire    [ 4*LQ_SD_HM_W-1:0] alpha;
      wire    [ 4*LQ_SD_HM_W-1:0] beta;
      reg     [ LQ_SD_FOLD_W-1:0] first_cost;
      reg     [ LQ_SD_FOLD_W-1:0] first_sum;
      reg     [ LQ_SD_FOLD_W-1:0] second_cost;

      integer                     i;

      assign window_bm     = ref_word_bm[blk*BLOCK*LANE_BM_W+:WIN_BM_W];
      assign free_start    = path_start[blk*LQ_SD_SYM_W+:LQ_SD_SYM_W];
      assign free_level    = path_level[blk*WIN_SYM_W+:WIN_SYM_W];
      assign decided_level = dec_level_c1[blk*BLK_DEC_W+:BLK_DEC_W];

      // Free path, one sum per half-block
      for (part = 0; part < 4; part = part + 1) begin : g_free
        lq_sd_path_sum #(
            .HALF(LQ_SD_HALF)
        ) u_sum (
            .half_bm(window_bm[part*HALF_BM_W+:HALF_BM_W]),
            .start  ((part == 0) ? free_start :
                     free_level[(part*LQ_SD_HALF-1)*LQ_SD_SYM_W+:LQ_SD_SYM_W]),
            .level(free_level[part*HALF_SYM_W+:HALF_SYM_W]),
            .cost(free_half[part*LQ_SD_HM_W+:LQ_SD_HM_W])
        );
      end

      assign free_cost = ({1'b0, free_half[0+:LQ_SD_HM_W]} + {1'b0, free_half[LQ_SD_HM_W+:LQ_SD_HM_W]}) +
          ({1'b0, free_half[2*LQ_SD_HM_W+:LQ_SD_HM_W]} + {1'b0, free_half[3*LQ_SD_HM_W+:LQ_SD_HM_W]});

      // Warm-up and tail spans
      lq_sd_half_ref #(
          .HALF(LQ_SD_HALF)
      ) u_warm (
          .half_bm    (window_bm[0+:HALF_BM_W]),
          .half_metric(warm_metric),
          .half_surv  (warm_surv)
      );

      lq_sd_half_ref #(
          .HALF(LQ_SD_HALF)
      ) u_tail (
          .half_bm    (window_bm[3*HALF_BM_W+:HALF_BM_W]),
          .half_metric(tail_metric),
          .half_surv  (tail_surv)
      );

      lq_sd_warm_tail #(
          .METRIC_W(LQ_SD_HM_W)
      ) u_edges (
          .warm_metric(warm_metric),
          .tail_metric(tail_metric),
          .alpha      (alpha),
          .beta       (beta)
      );

      // Decided half-blocks, the first from each state it can start in
      for (state = 0; state < 4; state = state + 1) begin : g_first
        lq_sd_path_sum #(
            .HALF(LQ_SD_HALF)
        ) u_sum (
            .half_bm(window_bm[HALF_BM_W+:HALF_BM_W]),
            .start  (state[LQ_SD_SYM_W-1:0]),
            .level  (decided_level[0+:HALF_SYM_W]),
            .cost   (first_half[state*LQ_SD_HM_W+:LQ_SD_HM_W])
        );
      end

      lq_sd_path_sum #(
          .HALF(LQ_SD_HALF)
      ) u_second (
          .half_bm(window_bm[2*HALF_BM_W+:HALF_BM_W]),
          .start  (decided_level[(LQ_SD_HALF-1)*LQ_SD_SYM_W+:LQ_SD_SYM_W]),
          .level  (decided_level[HALF_SYM_W+:HALF_SYM_W]),
          .cost   (second_half)
      );

      always @* begin
        first_cost  = {LQ_SD_FOLD_W{1'b1}};
        first_sum   = {LQ_SD_FOLD_W{1'b0}};
        second_cost = {1'b0, second_half};
        for (i = 0; i < 4; i = i + 1) begin
          first_sum = {1'b0, alpha[i*LQ_SD_HM_W+:LQ_SD_HM_W]} + {1'b0, first_half[i*LQ_SD_HM_W+:LQ_SD_HM_W]};
          if (first_sum < first_cost) begin
            first_cost = first_sum;
          end
          if (decided_level[BLK_DEC_W-LQ_SD_SYM_W+:LQ_SD_SYM_W] == i[LQ_SD_SYM_W-1:0]) begin
            second_cost = {1'b0, second_half} + {1'b0, beta[i*LQ_SD_HM_W+:LQ_SD_HM_W]};
          end
        end
        decided_cost = {1'b0, first_cost} + {1'b0, second_cost};
      end

      always @* begin
        if (dp_rst_n && dec_valid_c1) begin
          assert (decided_cost <= free_cost);
        end
      end
    end
  endgenerate

endmodule
