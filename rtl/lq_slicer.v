// ============================================================================
// lq_slicer.v : three-threshold PAM4 slicer for the FFE-only variant
// ============================================================================

module lq_slicer (
    clk,
    rst_n,
    ffe_valid_f1,
    ffe_z_f1,
    ffe_tag_f1,
    ffe_set_f1,
    adp_sel_f1,
    mon_lane_f1,
    slc_valid_s1,
    slc_dec_s1,
    slc_tag_s1,
    slc_yhat_s1,
    slc_prev_s1
);

  parameter integer LANES = 160;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer STRIDE  = LANES / LQ_ADAPT_LANES;
  localparam integer SEL_W   = (STRIDE > 1) ? $clog2(STRIDE) : 1;
  localparam integer LANE_W  = $clog2(LANES);
  localparam integer PICKS   = LQ_ADAPT_LANES + 1;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire ffe_valid_f1;
  input wire [LANES*LQ_Z_W-1:0] ffe_z_f1;
  input wire [LQ_TAG_W-1:0] ffe_tag_f1;
  input wire [LQ_SET_W-1:0] ffe_set_f1;
  input wire [SEL_W-1:0] adp_sel_f1;
  input wire [LANE_W-1:0] mon_lane_f1;

  output reg slc_valid_s1;
  output reg [LANES*LQ_SYM_W-1:0] slc_dec_s1;
  output reg [LQ_TAG_W-1:0] slc_tag_s1;
  output reg [PICKS*LQ_YHAT_W-1:0] slc_yhat_s1;
  output reg [LQ_SYM_W-1:0] slc_prev_s1;

  // ==========================================================================
  // Decisions
  // ==========================================================================
  wire [LANES*LQ_SYM_W-1:0] slc_level;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [  LQ_Z_W-1:0] z;
      wire        [LQ_THR_N-1:0] above;

      assign z = ffe_z_f1[lane*LQ_Z_W+:LQ_Z_W];

      genvar thr;
      for (thr = 0; thr < LQ_THR_N; thr = thr + 1) begin : g_thr
        wire signed [LQ_THR_W-1:0] threshold;

        assign threshold  = ffe_set_f1[LQ_SET_THR_LSB+thr*LQ_THR_W+:LQ_THR_W];
        assign above[thr] = (z >= threshold);
      end

      assign slc_level[lane*LQ_SYM_W+:LQ_SYM_W] =
          {1'b0, above[0]} + {1'b0, above[1]} + {1'b0, above[2]};
    end
  endgenerate

  // ==========================================================================
  // Adaptation and monitor lanes
  // ==========================================================================
  reg     [PICKS*LQ_Z_W-1:0] slc_pick;
  integer                    pick;
  integer                    offset;
  integer                    index;

  always @(*) begin
    slc_pick = {PICKS * LQ_Z_W{1'b0}};
    for (pick = 0; pick < LQ_ADAPT_LANES; pick = pick + 1) begin
      for (offset = 0; offset < STRIDE; offset = offset + 1) begin
        if (adp_sel_f1 == offset[SEL_W-1:0]) begin
          slc_pick[pick*LQ_Z_W+:LQ_Z_W] = ffe_z_f1[(offset+pick*STRIDE)*LQ_Z_W+:LQ_Z_W];
        end
      end
    end
    for (index = 0; index < LANES; index = index + 1) begin
      if (mon_lane_f1 == index[LANE_W-1:0]) begin
        slc_pick[LQ_ADAPT_LANES*LQ_Z_W+:LQ_Z_W] = ffe_z_f1[index*LQ_Z_W+:LQ_Z_W];
      end
    end
  end

  // ==========================================================================
  // S1 registers
  // ==========================================================================
  reg [LQ_SYM_W-1:0] slc_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slc_valid_s1 <= 1'b0;
    end else begin
      slc_valid_s1 <= ffe_valid_f1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slc_tag_s1  <= {LQ_TAG_W{1'b0}};
      slc_last    <= {LQ_SYM_W{1'b0}};
      slc_prev_s1 <= {LQ_SYM_W{1'b0}};
    end else if (ffe_valid_f1) begin
      slc_tag_s1  <= ffe_tag_f1;
      slc_last    <= slc_level[(LANES-1)*LQ_SYM_W+:LQ_SYM_W];
      slc_prev_s1 <= slc_last;
    end
  end

  genvar item;
  generate
    for (item = 0; item < PICKS; item = item + 1) begin : g_yhat
      always @(posedge clk) begin
        if (ffe_valid_f1) begin
          slc_yhat_s1[item*LQ_YHAT_W+:LQ_YHAT_W] <= {
            {(LQ_YHAT_W - LQ_Z_W) {slc_pick[item*LQ_Z_W+LQ_Z_W-1]}}, slc_pick[item*LQ_Z_W+:LQ_Z_W]
          };
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (ffe_valid_f1) begin
      slc_dec_s1 <= slc_level;
    end
  end

  // ==========================================================================
  // Unused set fields
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire slc_unused = &{
    1'b0,
    ffe_set_f1[LQ_SET_W-1:LQ_SET_THR_LSB+LQ_THRS_W],
    ffe_set_f1[LQ_SET_THR_LSB-1:0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
