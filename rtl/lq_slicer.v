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
  localparam integer STEP    = LANES / LQ_ADAPT_LANES;
  localparam integer SEL_W   = (STEP > 1) ? $clog2(STEP) : 1;
  localparam integer LANE_W  = $clog2(LANES);
  localparam integer SEL_N   = 1 << SEL_W;
  localparam integer MON_N   = 1 << LANE_W;
  localparam integer PICKS   = LQ_ADAPT_LANES + 1;
  // verilog_format: on

  // Lane that a pick slot reads (adaptation slots, then the monitor) for a code.
  // The sum stays below twice LANES for every legal size, so one wrap is enough.
  function integer pick_lane;
    input integer slot;
    input integer code;
    integer lane;
    begin
      if (slot < LQ_ADAPT_LANES) begin
        lane = code + slot * STEP;
      end else begin
        lane = code;
      end
      if (lane >= LANES) begin
        lane = lane - LANES;
      end
      pick_lane = lane;
    end
  endfunction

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

  genvar n;
  generate
    for (n = 0; n < LANES; n = n + 1) begin : g_lane
      wire signed [  LQ_Z_W-1:0] z;
      wire        [LQ_THR_N-1:0] above;

      assign z = ffe_z_f1[n*LQ_Z_W+:LQ_Z_W];

      genvar thr;
      for (thr = 0; thr < LQ_THR_N; thr = thr + 1) begin : g_thr
        wire signed [LQ_THR_W-1:0] threshold;

        assign threshold  = ffe_set_f1[LQ_SET_THR_LSB+thr*LQ_THR_W+:LQ_THR_W];
        assign above[thr] = (z >= threshold);
      end

      assign slc_level[n*LQ_SYM_W+:LQ_SYM_W] =
          {1'b0, above[0]} + {1'b0, above[1]} + {1'b0, above[2]};
    end
  endgenerate

  // ==========================================================================
  // Adaptation and monitor lanes
  // ==========================================================================
  reg     [PICKS*LQ_Z_W-1:0] slc_pick;
  integer                    slot_f1;
  integer                    code_f1;

  always @(*) begin
    slc_pick = {PICKS * LQ_Z_W{1'b0}};
    for (slot_f1 = 0; slot_f1 < PICKS; slot_f1 = slot_f1 + 1) begin
      if (slot_f1 < LQ_ADAPT_LANES) begin
        for (code_f1 = 0; code_f1 < SEL_N; code_f1 = code_f1 + 1) begin
          if (adp_sel_f1 == code_f1[SEL_W-1:0]) begin
            slc_pick[slot_f1*LQ_Z_W+:LQ_Z_W] = ffe_z_f1[pick_lane(slot_f1, code_f1)*LQ_Z_W+:LQ_Z_W];
          end
        end
      end else begin
        for (code_f1 = 0; code_f1 < MON_N; code_f1 = code_f1 + 1) begin
          if (mon_lane_f1 == code_f1[LANE_W-1:0]) begin
            slc_pick[slot_f1*LQ_Z_W+:LQ_Z_W] = ffe_z_f1[pick_lane(slot_f1, code_f1)*LQ_Z_W+:LQ_Z_W];
          end
        end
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
