// ============================================================================
// lq_sd_tree.v : min-plus span tree over each half-block
// ============================================================================
module lq_sd_tree #(
    parameter integer LANES       = 320,
    parameter integer BLOCK       = 32,
    parameter integer ADAPT_LANES = 10
) (
    clk,
    dp_rst_n,
    met_valid_m1,
    met_tag_m1,
    met_bm_m1,
    tree_valid_t,
    tree_tag_t,
    tree_metric_t,
    tree_surv_t
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // Level l holds LANES >> l spans of 2^l steps. Every level sits in one flat
  // bus for metrics and one for survivors, at the offsets below.

  // Spans of a level
  function integer spans;
    input integer depth;
    begin
      spans = LANES >> depth;
    end
  endfunction

  // Metric bits of a level
  function integer metric_bits;
    input integer depth;
    begin
      metric_bits = spans(depth) * LQ_SD_ENTRIES * (LQ_SD_BM_W + depth);
    end
  endfunction

  // Survivor bits of a level
  function integer surv_bits;
    input integer depth;
    begin
      surv_bits = spans(depth) * LQ_SD_ENTRIES * LQ_SD_SYM_W * ((1 << depth) - 1);
    end
  endfunction

  function integer metric_base;
    input integer depth;
    integer below;
    begin
      metric_base = 0;
      for (below = 0; below < depth; below = below + 1) begin
        metric_base = metric_base + metric_bits(below);
      end
    end
  endfunction

  function integer surv_base;
    input integer depth;
    integer below;
    begin
      surv_base = 0;
      for (below = 0; below < depth; below = below + 1) begin
        surv_base = surv_base + surv_bits(below);
      end
    end
  endfunction

  // verilog_format: off
  localparam integer BM_BUS_W     = LANES * LQ_SD_ENTRIES * LQ_SD_BM_W;
  localparam integer OUT_METRIC_W = LQ_SD_HALVES * LQ_SD_ENTRIES * LQ_SD_HM_W;
  localparam integer OUT_SURV_W   = LQ_SD_HALVES * LQ_SD_ENTRIES * LQ_SD_HS_W;
  localparam integer METRIC_BUS_W = metric_base(LQ_SD_LEVELS + 1);
  localparam integer SURV_BUS_W   = surv_base(LQ_SD_LEVELS + 1);
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire dp_rst_n;

  input wire met_valid_m1;
  input wire [LQ_SD_TAG_W-1:0] met_tag_m1;
  input wire [BM_BUS_W-1:0] met_bm_m1;

  output wire tree_valid_t;
  output wire [LQ_SD_TAG_W-1:0] tree_tag_t;
  output wire [OUT_METRIC_W-1:0] tree_metric_t;
  output wire [OUT_SURV_W-1:0] tree_surv_t;

  // ==========================================================================
  // Level buses
  // ==========================================================================
  wire [                  LQ_SD_LEVELS:0] level_valid;
  wire [(LQ_SD_LEVELS+1)*LQ_SD_TAG_W-1:0] level_tag;
  wire [                METRIC_BUS_W-1:0] level_metric;
  wire [                  SURV_BUS_W-1:0] level_surv;

  assign level_valid[0]            = met_valid_m1;
  assign level_tag[0+:LQ_SD_TAG_W] = met_tag_m1;
  assign level_metric[0+:BM_BUS_W] = met_bm_m1;

  assign tree_valid_t              = level_valid[LQ_SD_LEVELS];
  assign tree_tag_t                = level_tag[LQ_SD_LEVELS*LQ_SD_TAG_W+:LQ_SD_TAG_W];
  assign tree_metric_t             = level_metric[metric_base(LQ_SD_LEVELS)+:OUT_METRIC_W];
  assign tree_surv_t               = level_surv[surv_base(LQ_SD_LEVELS)+:OUT_SURV_W];

  // ==========================================================================
  // T1..Tn : one product level per stage
  // ==========================================================================
  // Level l pairs the spans 2g and 2g + 1 of level l - 1. Half-blocks are
  // aligned to 2^levels lanes, so no pair crosses a half-block.
  genvar level;
  genvar pair;
  generate
    for (level = 1; level <= LQ_SD_LEVELS; level = level + 1) begin : g_level
      // verilog_format: off
      localparam integer COUNT       = spans(level);
      localparam integer IN_W        = LQ_SD_BM_W + level - 1;
      localparam integer OUT_W       = IN_W + 1;
      localparam integer IN_SYMS     = (1 << (level - 1)) - 1;
      localparam integer IN_SURV_W   = LQ_SD_SYM_W * IN_SYMS;
      localparam integer IN_PORT_W   = (IN_SURV_W > 0) ? IN_SURV_W : 1;
      localparam integer JOINT_W     = LQ_SD_SYM_W * (2 * IN_SYMS + 1);
      localparam integer IN_MBASE    = metric_base(level - 1);
      localparam integer OUT_MBASE   = metric_base(level);
      localparam integer IN_SBASE    = surv_base(level - 1);
      localparam integer OUT_SBASE   = surv_base(level);
      localparam integer IN_SPAN_M   = LQ_SD_ENTRIES * IN_W;
      localparam integer IN_SPAN_S   = LQ_SD_ENTRIES * IN_SURV_W;
      localparam integer OUT_SPAN_M  = LQ_SD_ENTRIES * OUT_W;
      localparam integer OUT_SPAN_S  = LQ_SD_ENTRIES * JOINT_W;
      localparam integer STAGE_M     = COUNT * OUT_SPAN_M;
      localparam integer STAGE_S     = COUNT * OUT_SPAN_S;
      // verilog_format: on

      wire [    STAGE_M-1:0] product_metric;
      wire [    STAGE_S-1:0] product_surv;

      reg                    stage_valid;
      reg  [LQ_SD_TAG_W-1:0] stage_tag;
      reg  [    STAGE_M-1:0] stage_metric;
      reg  [    STAGE_S-1:0] stage_surv;

      for (pair = 0; pair < COUNT; pair = pair + 1) begin : g_pair
        wire [LQ_SD_ENTRIES*IN_PORT_W-1:0] first_surv;
        wire [LQ_SD_ENTRIES*IN_PORT_W-1:0] second_surv;

        if (IN_SURV_W > 0) begin : g_surv
          assign first_surv  = level_surv[IN_SBASE+(2*pair)*IN_SPAN_S+:IN_SPAN_S];
          assign second_surv = level_surv[IN_SBASE+(2*pair+1)*IN_SPAN_S+:IN_SPAN_S];
        end else begin : g_step
          // Single steps carry no survivor, and the product leaves these open
          localparam [LQ_SD_ENTRIES*IN_PORT_W-1:0] NO_SURV = 0;

          assign first_surv  = NO_SURV;
          assign second_surv = NO_SURV;
        end

        lq_sd_product #(
            .METRIC_W(IN_W),
            .SYMS    (IN_SYMS)
        ) u_product (
            .first_metric (level_metric[IN_MBASE+(2*pair)*IN_SPAN_M+:IN_SPAN_M]),
            .first_surv   (first_surv),
            .second_metric(level_metric[IN_MBASE+(2*pair+1)*IN_SPAN_M+:IN_SPAN_M]),
            .second_surv  (second_surv),
            .joint_metric (product_metric[pair*OUT_SPAN_M+:OUT_SPAN_M]),
            .joint_surv   (product_surv[pair*OUT_SPAN_S+:OUT_SPAN_S])
        );
      end

      always @(posedge clk or negedge dp_rst_n) begin
        if (!dp_rst_n) begin
          stage_valid <= 1'b0;
        end else begin
          stage_valid <= level_valid[level-1];
        end
      end

      always @(posedge clk) begin
        if (level_valid[level-1]) begin
          stage_tag    <= level_tag[(level-1)*LQ_SD_TAG_W+:LQ_SD_TAG_W];
          stage_metric <= product_metric;
          stage_surv   <= product_surv;
        end
      end

      assign level_valid[level]                        = stage_valid;
      assign level_tag[level*LQ_SD_TAG_W+:LQ_SD_TAG_W] = stage_tag;
      assign level_metric[OUT_MBASE+:STAGE_M]          = stage_metric;
      assign level_surv[OUT_SBASE+:STAGE_S]            = stage_surv;
    end
  endgenerate

endmodule
