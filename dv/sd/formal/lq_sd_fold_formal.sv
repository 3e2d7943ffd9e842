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
  localparam integer WORD_BM_W   = LANES * LQ_SD_ENTRIES * LQ_SD_BM_W;
  localparam integer LANE_BM_W   = LQ_SD_ENTRIES * LQ_SD_BM_W;
  localparam integer EXT_BM_W    = (LANES + BLOCK) * LANE_BM_W;
  localparam integer WIN_BM_W    = 2 * BLOCK * LANE_BM_W;
  localparam integer DEC_W       = LANES * LQ_SD_SYM_W;
  localparam integer BLK_DEC_W   = BLOCK * LQ_SD_SYM_W;
  localparam integer COST_W      = LQ_SD_BM_W + $clog2(2 * BLOCK) + 1;
  localparam integer TREE_LAT    = LQ_SD_LEVELS;
  localparam integer DELAY       = LQ_SD_LEVELS + 3;
  localparam integer VALUE_BITS  = LQ_SD_BM_W;
  localparam integer CHECK_FIRST = CHECK_FOLD;
  // verilog_format: on

  input clk;
  input dp_rst_n;
  input met_valid_m1;
  input [LQ_SD_TAG_W-1:0] met_tag_m1;
  input [WORD_BM_W-1:0] met_bm_m1;

  `include "lq_sd_fold_chain.svh"

  // ==========================================================================
  // Tree output
  // ==========================================================================
  always @* begin
    if (dp_rst_n) begin
      assert (tree_valid_t == ref_valid[TREE_LAT-1]);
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
            .window_bm    (ref_word_bm[blk*BLOCK*LANE_BM_W+:WIN_BM_W]),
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
    end
  endgenerate

endmodule
