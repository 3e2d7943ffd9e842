// ============================================================================
// lq_sd_metric.v : input register and branch metrics
// ============================================================================
module lq_sd_metric #(
    parameter integer LANES       = 320,
    parameter integer BLOCK       = 32,
    parameter integer ADAPT_LANES = 10
) (
    clk,
    rst_n,
    dp_rst_n,
    in_valid,
    in_data,
    adp_set_load,
    adp_set_refs,
    adp_set_tag,
    met_valid_i1,
    met_tag_i1,
    met_data_i1,
    met_valid_m1,
    met_tag_m1,
    met_bm_m1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // verilog_format: off
  localparam integer GROUP_LANES = 32;
  localparam integer GROUPS      = (LANES + GROUP_LANES - 1) / GROUP_LANES;
  localparam integer DATA_W      = LANES * LQ_SD_SAMPLE_W;
  localparam integer LANE_BM_W   = LQ_SD_ENTRIES * LQ_SD_BM_W;
  localparam integer BM_BUS_W    = LANES * LANE_BM_W;
  localparam integer MAG_W       = LQ_SD_DIFF_W - 1;
  localparam integer NEAR_W     = 6;
  localparam integer SQUARE_W    = 2 * NEAR_W;
  localparam integer CLIP_MAG    = 46;
  // verilog_format: on

  // Grid of a unit, entry 4p + c = unit * (A[c] + A[p]), A = {-3, -1, +1, +3}
  function [LQ_SD_REFS_W-1:0] grid_set;
    input integer unit;
    integer index;
    /* verilator lint_off UNUSEDSIGNAL */
    integer value;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      grid_set = {LQ_SD_REFS_W{1'b0}};
      for (index = 0; index < LQ_SD_ENTRIES; index = index + 1) begin
        value = unit * (2 * (index % LQ_SD_STATES) - 3 + 2 * (index / LQ_SD_STATES) - 3);
        grid_set[index*LQ_SD_REF_W+:LQ_SD_REF_W] = value[LQ_SD_REF_W-1:0];
      end
    end
  endfunction

  localparam [LQ_SD_REFS_W-1:0] GRID_RESET = grid_set(LQ_SD_UNIT_RESET);

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire dp_rst_n;

  input wire in_valid;
  input wire [DATA_W-1:0] in_data;

  input wire adp_set_load;
  input wire [LQ_SD_REFS_W-1:0] adp_set_refs;
  input wire [LQ_SD_TAG_W-1:0] adp_set_tag;

  output reg met_valid_i1;
  output reg [LQ_SD_TAG_W-1:0] met_tag_i1;
  output reg [DATA_W-1:0] met_data_i1;

  output reg met_valid_m1;
  output reg [LQ_SD_TAG_W-1:0] met_tag_m1;
  output reg [BM_BUS_W-1:0] met_bm_m1;

  // ==========================================================================
  // I1 : input register
  // ==========================================================================
  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      met_valid_i1 <= 1'b0;
    end else begin
      met_valid_i1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      met_tag_i1  <= adp_set_tag;
      met_data_i1 <= in_data;
    end
  end

  // ==========================================================================
  // I1 : reference copies and branch metrics
  // ==========================================================================
  // One registered copy of the set per group of lanes keeps the fanout of the
  // set local. The copies follow the hard reset only, because the datapath
  // reset loads them through adp_set_load.
  wire [BM_BUS_W-1:0] bm_i1;

  genvar group;
  genvar lane;
  genvar entry;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam integer FIRST = group * GROUP_LANES;
      localparam integer COUNT = (LANES - FIRST < GROUP_LANES) ? LANES - FIRST : GROUP_LANES;

      reg [LQ_SD_REFS_W-1:0] met_refs_i1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          met_refs_i1 <= GRID_RESET;
        end else if (adp_set_load) begin
          met_refs_i1 <= adp_set_refs;
        end
      end

      for (lane = FIRST; lane < FIRST + COUNT; lane = lane + 1) begin : g_lane
        wire signed [LQ_SD_SAMPLE_W-1:0] sample;

        assign sample = met_data_i1[lane*LQ_SD_SAMPLE_W+:LQ_SD_SAMPLE_W];

        for (entry = 0; entry < LQ_SD_ENTRIES; entry = entry + 1) begin : g_entry
          wire signed [ LQ_SD_REF_W-1:0] ref_level;
          wire signed [LQ_SD_DIFF_W-1:0] diff;
          wire        [       MAG_W-1:0] mag;
          wire        [      NEAR_W-1:0] near;
          /* verilator lint_off UNUSEDSIGNAL */
          wire        [    SQUARE_W-1:0] square;
          /* verilator lint_on UNUSEDSIGNAL */
          wire        [  LQ_SD_BM_W-1:0] metric;

          assign ref_level = met_refs_i1[entry*LQ_SD_REF_W+:LQ_SD_REF_W];
          assign diff = {sample[LQ_SD_SAMPLE_W-1], sample} - {ref_level[LQ_SD_REF_W-1], ref_level};

          // |d| reaches 255 at most, so eight bits hold it without a sign
          assign mag = diff[LQ_SD_DIFF_W-1] ? -diff[MAG_W-1:0] : diff[MAG_W-1:0];
          assign near = mag[NEAR_W-1:0];
          assign square = near * near;

          assign metric    = (mag >= CLIP_MAG[MAG_W-1:0]) ?
              LQ_SD_BM_MAX[LQ_SD_BM_W-1:0] : square[LQ_SD_BM_SHIFT+:LQ_SD_BM_W];

          assign bm_i1[(lane*LQ_SD_ENTRIES+entry)*LQ_SD_BM_W+:LQ_SD_BM_W] = metric;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // M1 : branch metric register
  // ==========================================================================
  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      met_valid_m1 <= 1'b0;
    end else begin
      met_valid_m1 <= met_valid_i1;
    end
  end

  always @(posedge clk) begin
    if (met_valid_i1) begin
      met_tag_m1 <= met_tag_i1;
      met_bm_m1  <= bm_i1;
    end
  end

endmodule
