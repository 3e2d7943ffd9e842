// ============================================================================
// lq_sd_fold_formal.sv : span tree and fold proof harness
// ============================================================================
module lq_sd_fold_formal #(
    parameter integer LANES       = 8,
    parameter integer BLOCK       = 4,
    parameter integer ADAPT_LANES = 8,
    parameter integer CHECK_FOLD  = 1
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
  localparam integer LANE_BM_W = LQ_SD_ENTRIES * LQ_SD_BM_W;
  localparam integer EXT_BM_W  = (LANES + BLOCK) * LANE_BM_W;
  localparam integer WIN_BM_W  = 2 * BLOCK * LANE_BM_W;
  localparam integer DEC_W     = LANES * LQ_SD_SYM_W;
  localparam integer BLK_DEC_W = BLOCK * LQ_SD_SYM_W;
  localparam integer COST_W    = LQ_SD_BM_W + $clog2(2 * BLOCK) + 1;
  localparam integer TREE_LAT  = LQ_SD_LEVELS;
  localparam integer DELAY     = LQ_SD_LEVELS + 3;
  // verilog_format: on

  input clk;
  input dp_rst_n;
  input met_valid_m1;
  input [LQ_SD_TAG_W-1:0] met_tag_m1;
  input [WORD_BM_W-1:0] met_bm_m1;

  // ==========================================================================
  // Units under proof
  // ==========================================================================
  wire                                  tree_valid_t;
  wire [               LQ_SD_TAG_W-1:0] tree_tag_t;
  wire [LQ_SD_HALVES*16*LQ_SD_HM_W-1:0] tree_metric_t;
  wire [LQ_SD_HALVES*16*LQ_SD_HS_W-1:0] tree_surv_t;

  wire                                  dec_valid_c1;
  wire [               LQ_SD_TAG_W-1:0] dec_tag_c1;
  wire [                     DEC_W-1:0] dec_level_c1;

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
  // Environment
  // ==========================================================================
  // The M1 register is cleared by the datapath reset, so no word arrives in it.
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) begin
      assume (!dp_rst_n);
    end
    if (!dp_rst_n) begin
      assume (!met_valid_m1);
    end
  end

  // ==========================================================================
  // Reference words
  // ==========================================================================
  // Each word is held with the branch metrics of the last BLOCK lanes of the
  // valid word before it, zero after a reset, as its extended word.
  reg     [BLOCK*LANE_BM_W-1:0] ref_prev_bm;
  reg     [          DELAY-1:0] ref_valid;
  reg     [          DELAY-1:0] ref_first;
  reg     [    LQ_SD_TAG_W-1:0] ref_tag     [DELAY];
  reg     [       EXT_BM_W-1:0] ref_ext_bm  [DELAY];
  reg                           ref_seen;

  integer                       d;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      ref_prev_bm <= {(BLOCK * LANE_BM_W) {1'b0}};
      ref_valid   <= {DELAY{1'b0}};
      ref_first   <= {DELAY{1'b0}};
      ref_seen    <= 1'b0;
    end else begin
      ref_valid <= {ref_valid[DELAY-2:0], met_valid_m1};
      ref_first <= {ref_first[DELAY-2:0], met_valid_m1 & !ref_seen};
      if (met_valid_m1) begin
        ref_prev_bm <= met_bm_m1[WORD_BM_W-1-:BLOCK*LANE_BM_W];
        ref_seen    <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    ref_tag[0]    <= met_tag_m1;
    ref_ext_bm[0] <= {met_bm_m1, ref_prev_bm};
    for (d = 1; d < DELAY; d = d + 1) begin
      ref_tag[d]    <= ref_tag[d-1];
      ref_ext_bm[d] <= ref_ext_bm[d-1];
    end
  end

  // ==========================================================================
  // Stream checks
  // ==========================================================================
  always @* begin
    if (dp_rst_n) begin
      assert (tree_valid_t == ref_valid[TREE_LAT-1]);
      assert (dec_valid_c1 == ref_valid[DELAY-1]);
      if (dec_valid_c1) begin
        assert (dec_tag_c1 == ref_tag[DELAY-1]);
      end
    end
  end

  // ==========================================================================
  // Window cost and decisions against the serial recursion
  // ==========================================================================
  genvar blk;
  generate
    if (CHECK_FOLD != 0) begin : g_fold
      for (blk = 0; blk < LQ_SD_BLOCKS; blk = blk + 1) begin : g_block
        wire [   COST_W-1:0] serial_cost;
        wire [   COST_W-1:0] decided_cost;
        wire                 serial_unique;
        wire [BLK_DEC_W-1:0] serial_level;
        wire [BLK_DEC_W-1:0] decided_level;

        assign decided_level = dec_level_c1[blk*BLK_DEC_W+:BLK_DEC_W];

        lq_sd_serial_ref #(
            .HALF(LQ_SD_HALF)
        ) u_ref (
            .window_bm    (ref_ext_bm[DELAY-1][blk*BLOCK*LANE_BM_W+:WIN_BM_W]),
            .decided_level(decided_level),
            .serial_cost  (serial_cost),
            .decided_cost (decided_cost),
            .serial_unique(serial_unique),
            .serial_level (serial_level)
        );

        always @* begin
          if (dp_rst_n && dec_valid_c1) begin
            assert (decided_cost == serial_cost);
            if (serial_unique) begin
              assert (decided_level == serial_level);
            end
          end
        end
      end

      // Cleared carry: the first word's leading survivor symbols are 0
      if (LQ_SD_HALF > 1) begin : g_first
        always @* begin
          if (dp_rst_n && dec_valid_c1 && ref_first[DELAY-1]) begin
            assert (dec_level_c1[0+:(LQ_SD_HALF-1)*LQ_SD_SYM_W] == 0);
          end
        end
      end
    end
  endgenerate

endmodule
