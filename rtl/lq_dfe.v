// ============================================================================
// lq_dfe.v : look-ahead PAM4 DFE with pipelined prefix
// ============================================================================
module lq_dfe #(
    parameter integer LANES = 160
) (
    clk,
    rst_n,
    ffe_valid_f1,
    ffe_z_f1,
    ffe_tag_f1,
    ffe_set_f1,
    adp_sel_f1,
    mon_lane_f1,
    dfe_valid_d4,
    dfe_dec_d4,
    dfe_tag_d4,
    dfe_yhat_d4,
    dfe_prev_d4
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer STEP       = LANES / LQ_ADAPT_LANES;
  localparam integer SEL_W      = (STEP > 1) ? $clog2(STEP) : 1;
  localparam integer LANE_W     = $clog2(LANES);
  localparam integer SEL_N      = 1 << SEL_W;
  localparam integer MON_N      = 1 << LANE_W;
  localparam integer PICK_N     = LQ_ADAPT_LANES + 1;
  localparam integer MAP_W      = LQ_LEVELS * LQ_SYM_W;
  localparam integer BUS_W      = LANES * MAP_W;
  localparam integer DEC_W      = LANES * LQ_SYM_W;
  localparam integer PICK_Z_W   = PICK_N * LQ_Z_W;
  localparam integer PICK_LVL_W = PICK_N * LQ_SYM_W;
  localparam integer YHAT_W     = PICK_N * LQ_YHAT_W;
  localparam integer LEVELS     = $clog2(LANES);
  localparam integer D2_LEVELS  = (LEVELS + 1) / 2;
  localparam integer D3_LEVELS  = LEVELS - D2_LEVELS;
  // verilog_format: on

  input clk;
  input rst_n;
  input ffe_valid_f1;
  input [LANES*LQ_Z_W-1:0] ffe_z_f1;
  input [LQ_TAG_W-1:0] ffe_tag_f1;
  input [LQ_SET_W-1:0] ffe_set_f1;
  input [SEL_W-1:0] adp_sel_f1;
  input [LANE_W-1:0] mon_lane_f1;
  output dfe_valid_d4;
  output [DEC_W-1:0] dfe_dec_d4;
  output [LQ_TAG_W-1:0] dfe_tag_d4;
  output [YHAT_W-1:0] dfe_yhat_d4;
  output [LQ_SYM_W-1:0] dfe_prev_d4;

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

  // Entry of a selection map, one 4:1 mux
  function [LQ_SYM_W-1:0] map_entry;
    input [MAP_W-1:0] map;
    input [LQ_SYM_W-1:0] level;
    begin
      case (level)
        2'd0:    map_entry = map[0*LQ_SYM_W+:LQ_SYM_W];
        2'd1:    map_entry = map[1*LQ_SYM_W+:LQ_SYM_W];
        2'd2:    map_entry = map[2*LQ_SYM_W+:LQ_SYM_W];
        default: map_entry = map[3*LQ_SYM_W+:LQ_SYM_W];
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // D1 : selection maps and picked lanes
  // ---------------------------------------------------------------------------
  wire [LQ_ADJS_W-1:0] set_adj_f1;
  wire [LQ_OFFS_W-1:0] set_off_f1;
  wire [ LQ_TAG_W-1:0] set_tag_f1;
  wire [    BUS_W-1:0] map_f1;
  reg  [ PICK_Z_W-1:0] pick_z_f1;

  reg                  dfe_valid_d1;
  reg  [    BUS_W-1:0] dfe_map_d1;
  reg  [ LQ_TAG_W-1:0] dfe_tag_d1;
  reg  [ LQ_TAG_W-1:0] dfe_set_tag_d1;
  reg  [LQ_OFFS_W-1:0] dfe_off_d1;
  reg  [ PICK_Z_W-1:0] dfe_z_d1;
  reg  [    SEL_W-1:0] dfe_sel_d1;
  reg  [   LANE_W-1:0] dfe_mon_d1;

  assign set_adj_f1 = ffe_set_f1[LQ_SET_ADJ_LSB+:LQ_ADJS_W];
  assign set_off_f1 = ffe_set_f1[LQ_SET_OFF_LSB+:LQ_OFFS_W];
  assign set_tag_f1 = ffe_set_f1[LQ_SET_TAG_LSB+:LQ_TAG_W];

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_map
      lq_dfe_map u_map (
          .lane_z  (ffe_z_f1[g*LQ_Z_W+:LQ_Z_W]),
          .set_adj (set_adj_f1),
          .lane_map(map_f1[g*MAP_W+:MAP_W])
      );
    end
  endgenerate

  integer slot_f1;
  integer code_f1;

  always @* begin
    pick_z_f1 = {PICK_Z_W{1'b0}};
    for (slot_f1 = 0; slot_f1 < PICK_N; slot_f1 = slot_f1 + 1) begin
      if (slot_f1 < LQ_ADAPT_LANES) begin
        for (code_f1 = 0; code_f1 < SEL_N; code_f1 = code_f1 + 1) begin
          if (adp_sel_f1 == code_f1[SEL_W-1:0]) begin
            pick_z_f1[slot_f1*LQ_Z_W+:LQ_Z_W] =
                ffe_z_f1[pick_lane(slot_f1, code_f1)*LQ_Z_W+:LQ_Z_W];
          end
        end
      end else begin
        for (code_f1 = 0; code_f1 < MON_N; code_f1 = code_f1 + 1) begin
          if (mon_lane_f1 == code_f1[LANE_W-1:0]) begin
            pick_z_f1[slot_f1*LQ_Z_W+:LQ_Z_W] =
                ffe_z_f1[pick_lane(slot_f1, code_f1)*LQ_Z_W+:LQ_Z_W];
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfe_valid_d1 <= 1'b0;
    end else begin
      dfe_valid_d1 <= ffe_valid_f1;
    end
  end

  always @(posedge clk) begin
    if (ffe_valid_f1) begin
      dfe_map_d1     <= map_f1;
      dfe_tag_d1     <= ffe_tag_f1;
      dfe_set_tag_d1 <= set_tag_f1;
      dfe_off_d1     <= set_off_f1;
      dfe_z_d1       <= pick_z_f1;
      dfe_sel_d1     <= adp_sel_f1;
      dfe_mon_d1     <= mon_lane_f1;
    end
  end

  // ---------------------------------------------------------------------------
  // D2 : first prefix levels
  // ---------------------------------------------------------------------------
  wire [    BUS_W-1:0] prefix_d1;

  reg                  dfe_valid_d2;
  reg  [    BUS_W-1:0] dfe_prefix_d2;
  reg  [ LQ_TAG_W-1:0] dfe_tag_d2;
  reg  [ LQ_TAG_W-1:0] dfe_set_tag_d2;
  reg  [LQ_OFFS_W-1:0] dfe_off_d2;
  reg  [ PICK_Z_W-1:0] dfe_z_d2;
  reg  [    SEL_W-1:0] dfe_sel_d2;
  reg  [   LANE_W-1:0] dfe_mon_d2;

  lq_dfe_prefix #(
      .LANES      (LANES),
      .FIRST_LEVEL(0),
      .LEVEL_COUNT(D2_LEVELS)
  ) u_prefix_d2 (
      .map_in (dfe_map_d1),
      .map_out(prefix_d1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfe_valid_d2 <= 1'b0;
    end else begin
      dfe_valid_d2 <= dfe_valid_d1;
    end
  end

  always @(posedge clk) begin
    if (dfe_valid_d1) begin
      dfe_prefix_d2  <= prefix_d1;
      dfe_tag_d2     <= dfe_tag_d1;
      dfe_set_tag_d2 <= dfe_set_tag_d1;
      dfe_off_d2     <= dfe_off_d1;
      dfe_z_d2       <= dfe_z_d1;
      dfe_sel_d2     <= dfe_sel_d1;
      dfe_mon_d2     <= dfe_mon_d1;
    end
  end

  // ---------------------------------------------------------------------------
  // D3 : remaining prefix levels
  // ---------------------------------------------------------------------------
  wire [    BUS_W-1:0] prefix_d2;

  reg                  dfe_valid_d3;
  reg  [    BUS_W-1:0] dfe_prefix_d3;
  reg  [ LQ_TAG_W-1:0] dfe_tag_d3;
  reg  [ LQ_TAG_W-1:0] dfe_set_tag_d3;
  reg  [LQ_OFFS_W-1:0] dfe_off_d3;
  reg  [ PICK_Z_W-1:0] dfe_z_d3;
  reg  [    SEL_W-1:0] dfe_sel_d3;
  reg  [   LANE_W-1:0] dfe_mon_d3;

  lq_dfe_prefix #(
      .LANES      (LANES),
      .FIRST_LEVEL(D2_LEVELS),
      .LEVEL_COUNT(D3_LEVELS)
  ) u_prefix_d3 (
      .map_in (dfe_prefix_d2),
      .map_out(prefix_d2)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfe_valid_d3 <= 1'b0;
    end else begin
      dfe_valid_d3 <= dfe_valid_d2;
    end
  end

  always @(posedge clk) begin
    if (dfe_valid_d2) begin
      dfe_prefix_d3  <= prefix_d2;
      dfe_tag_d3     <= dfe_tag_d2;
      dfe_set_tag_d3 <= dfe_set_tag_d2;
      dfe_off_d3     <= dfe_off_d2;
      dfe_z_d3       <= dfe_z_d2;
      dfe_sel_d3     <= dfe_sel_d2;
      dfe_mon_d3     <= dfe_mon_d2;
    end
  end

  // ---------------------------------------------------------------------------
  // D4 : resolve with the carry
  // ---------------------------------------------------------------------------
  reg     [     DEC_W-1:0] level_d3;
  wire    [     DEC_W-1:0] before_d3;
  reg     [PICK_LVL_W-1:0] pick_before_d3;

  reg                      dfe_valid_d4;
  reg     [  LQ_SYM_W-1:0] dfe_carry_d4;
  reg     [     DEC_W-1:0] dfe_dec_d4;
  reg     [  LQ_SYM_W-1:0] dfe_prev_d4;
  reg     [  LQ_TAG_W-1:0] dfe_tag_d4;
  reg     [  LQ_TAG_W-1:0] dfe_set_tag_d4;
  reg     [  LQ_ADJ_W-1:0] dfe_up_once_d4;
  reg     [  LQ_ADJ_W-1:0] dfe_down_once_d4;
  reg     [  LQ_ADJ_W-1:0] dfe_up_thrice_d4;
  reg     [  LQ_ADJ_W-1:0] dfe_down_thrice_d4;
  reg     [  PICK_Z_W-1:0] dfe_z_d4;
  reg     [PICK_LVL_W-1:0] dfe_before_d4;

  integer                  lane_d3;

  always @* begin
    for (lane_d3 = 0; lane_d3 < LANES; lane_d3 = lane_d3 + 1) begin
      level_d3[lane_d3*LQ_SYM_W+:LQ_SYM_W] =
          map_entry(dfe_prefix_d3[lane_d3*MAP_W+:MAP_W], dfe_carry_d4);
    end
  end

  // Decision of the lane before each lane, the carry for lane 0
  assign before_d3 = {level_d3[0+:DEC_W-LQ_SYM_W], dfe_carry_d4};

  integer slot_d3;
  integer code_d3;

  always @* begin
    pick_before_d3 = {PICK_LVL_W{1'b0}};
    for (slot_d3 = 0; slot_d3 < PICK_N; slot_d3 = slot_d3 + 1) begin
      if (slot_d3 < LQ_ADAPT_LANES) begin
        for (code_d3 = 0; code_d3 < SEL_N; code_d3 = code_d3 + 1) begin
          if (dfe_sel_d3 == code_d3[SEL_W-1:0]) begin
            pick_before_d3[slot_d3*LQ_SYM_W+:LQ_SYM_W] =
                before_d3[pick_lane(slot_d3, code_d3)*LQ_SYM_W+:LQ_SYM_W];
          end
        end
      end else begin
        for (code_d3 = 0; code_d3 < MON_N; code_d3 = code_d3 + 1) begin
          if (dfe_mon_d3 == code_d3[LANE_W-1:0]) begin
            pick_before_d3[slot_d3*LQ_SYM_W+:LQ_SYM_W] =
                before_d3[pick_lane(slot_d3, code_d3)*LQ_SYM_W+:LQ_SYM_W];
          end
        end
      end
    end
  end

  // The carry loop is the last lane's 4:1 mux and nothing else
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfe_valid_d4 <= 1'b0;
      dfe_carry_d4 <= {LQ_SYM_W{1'b0}};
    end else begin
      dfe_valid_d4 <= dfe_valid_d3;
      if (dfe_valid_d3) begin
        dfe_carry_d4 <= level_d3[(LANES-1)*LQ_SYM_W+:LQ_SYM_W];
      end
    end
  end

  always @(posedge clk) begin
    if (dfe_valid_d3) begin
      dfe_dec_d4         <= level_d3;
      dfe_prev_d4        <= dfe_carry_d4;
      dfe_tag_d4         <= dfe_tag_d3;
      dfe_set_tag_d4     <= dfe_set_tag_d3;
      dfe_up_once_d4     <= dfe_off_d3[LQ_OFF_UP_ONCE*LQ_ADJ_W+:LQ_ADJ_W];
      dfe_down_once_d4   <= dfe_off_d3[LQ_OFF_DOWN_ONCE*LQ_ADJ_W+:LQ_ADJ_W];
      dfe_up_thrice_d4   <= dfe_off_d3[LQ_OFF_UP_THRICE*LQ_ADJ_W+:LQ_ADJ_W];
      dfe_down_thrice_d4 <= dfe_off_d3[LQ_OFF_DOWN_THRICE*LQ_ADJ_W+:LQ_ADJ_W];
      dfe_z_d4           <= dfe_z_d3;
      dfe_before_d4      <= pick_before_d3;
    end
  end

  // ---------------------------------------------------------------------------
  // Corrected samples of the picked lanes
  // ---------------------------------------------------------------------------
  wire signed [LQ_YHAT_W-1:0] up_once_d4;
  wire signed [LQ_YHAT_W-1:0] down_once_d4;
  wire signed [LQ_YHAT_W-1:0] up_thrice_d4;
  wire signed [LQ_YHAT_W-1:0] down_thrice_d4;
  reg signed  [LQ_YHAT_W-1:0] z_wide_d4;
  reg         [   YHAT_W-1:0] yhat_d4;

  assign up_once_d4 = {{(LQ_YHAT_W - LQ_ADJ_W) {dfe_up_once_d4[LQ_ADJ_W-1]}}, dfe_up_once_d4};
  assign down_once_d4 = {{(LQ_YHAT_W - LQ_ADJ_W) {dfe_down_once_d4[LQ_ADJ_W-1]}}, dfe_down_once_d4};
  assign up_thrice_d4 = {{(LQ_YHAT_W - LQ_ADJ_W) {dfe_up_thrice_d4[LQ_ADJ_W-1]}}, dfe_up_thrice_d4};
  assign down_thrice_d4 = {
    {(LQ_YHAT_W - LQ_ADJ_W) {dfe_down_thrice_d4[LQ_ADJ_W-1]}}, dfe_down_thrice_d4
  };
  assign dfe_yhat_d4 = yhat_d4;

  // Thresholds belong to the slicer, h1 arrives as its offsets, and the set
  // tag is for the bound checker
  wire unused_d4 = ^{
    ffe_set_f1[LQ_SET_THR_LSB+:LQ_THRS_W], ffe_set_f1[LQ_SET_H1_LSB+:LQ_H1_W], dfe_set_tag_d4
  };

  integer slot_d4;

  // y_hat = z - ceil(h1 * A) with A = -3, -1, +1, +3 for levels 0 to 3
  always @* begin
    for (slot_d4 = 0; slot_d4 < PICK_N; slot_d4 = slot_d4 + 1) begin
      z_wide_d4 = {
        {(LQ_YHAT_W - LQ_Z_W) {dfe_z_d4[slot_d4*LQ_Z_W+LQ_Z_W-1]}}, dfe_z_d4[slot_d4*LQ_Z_W+:LQ_Z_W]
      };
      case (dfe_before_d4[slot_d4*LQ_SYM_W+:LQ_SYM_W])
        2'd0:    yhat_d4[slot_d4*LQ_YHAT_W+:LQ_YHAT_W] = z_wide_d4 + down_thrice_d4;
        2'd1:    yhat_d4[slot_d4*LQ_YHAT_W+:LQ_YHAT_W] = z_wide_d4 + down_once_d4;
        2'd2:    yhat_d4[slot_d4*LQ_YHAT_W+:LQ_YHAT_W] = z_wide_d4 - up_once_d4;
        default: yhat_d4[slot_d4*LQ_YHAT_W+:LQ_YHAT_W] = z_wide_d4 - up_thrice_d4;
      endcase
    end
  end

endmodule
