// ============================================================================
// lq_tic_estimate.v : offset, gain and skew errors per sub-ADC
// ============================================================================
module lq_tic_estimate #(
    parameter integer LANES   = 160,
    parameter integer SUBADCS = 16
) (
    clk,
    eng_rst_n,
    stat_s1,
    stat_s2,
    stat_s3,
    stat_snap,
    seq_win_log,
    cfg_los_level,
    est_valid,
    est_index,
    est_err_offset,
    est_err_gain,
    est_sign_skew,
    est_low_signal,
    est_last
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_tic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // Slots 0 to SUBADCS - 1 sum the means, slots SUBADCS to 2 SUBADCS form the
  // pair statistics of sub-ADCs 0, 1, ..., SUBADCS - 1 and 0 again, so that
  // every eT sees both of its neighbours in order.
  // verilog_format: off
  localparam integer SUB_W      = LQ_TIC_SUB_W;
  localparam integer BUS_W      = SUBADCS * LQ_TIC_STAT_W;
  localparam integer SLOTS      = 2 * SUBADCS + 1;
  localparam integer SLOT_W     = $clog2(SLOTS);
  localparam integer PAD        = LQ_TIC_MEAN_FRAC - LQ_TIC_WINDOW_MIN;
  localparam integer SHIFT_IN_W = LQ_TIC_STAT_W + PAD;
  localparam integer SHIFT_W    = LQ_TIC_WINDOW_W;
  localparam integer OFFSET_N   = (1 << SHIFT_W) + LQ_TIC_PER_SUB_LOG - LQ_TIC_WINDOW_MIN;
  localparam integer SUM2_W     = LQ_TIC_M2_W + SUB_W;
  localparam integer SUM3_W     = LQ_TIC_M3_W + SUB_W;
  localparam integer PAIR_W     = LQ_TIC_M2_W + 1;
  localparam integer SPLIT      = 8;
  localparam integer HI2_W      = LQ_TIC_M2_W - SPLIT;
  localparam integer HI3_W      = LQ_TIC_M3_W - SPLIT;
  localparam integer PART_AL_W  = LQ_TIC_M3_W + SPLIT;
  localparam integer PART_AH_W  = LQ_TIC_M3_W + HI2_W;
  localparam integer PART_B_W   = PAIR_W + SPLIT;
  localparam integer PROD_A_W   = LQ_TIC_M3_W + LQ_TIC_M2_W;
  localparam integer PROD_B_W   = PAIR_W + LQ_TIC_M3_W;
  localparam integer LOS_FULL_W = LQ_TIC_LOS_W + LQ_TIC_LOS_SHIFT;
  // verilog_format: on

  // G - 4 modulo 2^5, so that WL + SHIFT_OFFSET wraps to WL + G - 4 when G < 4
  localparam [SHIFT_W-1:0] SHIFT_OFFSET = OFFSET_N[SHIFT_W-1:0];
  localparam [SLOT_W-1:0] SLOT_PASS = SUBADCS[SLOT_W-1:0];
  localparam [SLOT_W-1:0] SLOT_LAST = SLOTS[SLOT_W-1:0] - 1'b1;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire eng_rst_n;

  input wire [BUS_W-1:0] stat_s1;
  input wire [BUS_W-1:0] stat_s2;
  input wire [BUS_W-1:0] stat_s3;
  input wire stat_snap;

  input wire [LQ_TIC_WINDOW_W-1:0] seq_win_log;
  input wire [LQ_TIC_LOS_W-1:0] cfg_los_level;

  output reg est_valid;
  output reg [SUB_W-1:0] est_index;
  output reg [LQ_TIC_EO_W-1:0] est_err_offset;
  output reg [LQ_TIC_EG_W-1:0] est_err_gain;
  output reg [1:0] est_sign_skew;
  output reg est_low_signal;
  output reg est_last;

  // ==========================================================================
  // Slot counter
  // ==========================================================================
  reg               est_busy;
  reg  [SLOT_W-1:0] est_count;
  wire              est_issue;
  wire [SLOT_W-1:0] est_slot;

  assign est_issue = stat_snap || est_busy;
  assign est_slot  = stat_snap ? {SLOT_W{1'b0}} : est_count;

  always @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      est_busy  <= 1'b0;
      est_count <= {SLOT_W{1'b0}};
    end else if (stat_snap) begin
      est_busy  <= 1'b1;
      est_count <= {{(SLOT_W - 1) {1'b0}}, 1'b1};
    end else if (est_busy) begin
      if (est_count == SLOT_LAST) begin
        est_busy <= 1'b0;
      end else begin
        est_count <= est_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // N1 : normalized means
  // ==========================================================================
  // One shifter serves every sub-ADC. The sums enter with PAD zero bits
  // appended, so that the scale by 2^8 and the division by 2^(WL + G) become
  // one right shift that is never negative.
  wire [        SUB_W-1:0] est_sub;
  wire [LQ_TIC_STAT_W-1:0] est_pick_s1;
  wire [LQ_TIC_STAT_W-1:0] est_pick_s2;
  wire [LQ_TIC_STAT_W-1:0] est_pick_s3;
  wire [      SHIFT_W-1:0] est_shift;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [   SHIFT_IN_W-1:0] est_shifted_s1;
  wire [   SHIFT_IN_W-1:0] est_shifted_s2;
  wire [   SHIFT_IN_W-1:0] est_shifted_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  assign est_sub        = est_slot[SUB_W-1:0];
  assign est_pick_s1    = stat_s1[est_sub*LQ_TIC_STAT_W+:LQ_TIC_STAT_W];
  assign est_pick_s2    = stat_s2[est_sub*LQ_TIC_STAT_W+:LQ_TIC_STAT_W];
  assign est_pick_s3    = stat_s3[est_sub*LQ_TIC_STAT_W+:LQ_TIC_STAT_W];
  assign est_shift      = seq_win_log + SHIFT_OFFSET;

  assign est_shifted_s1 = $signed({est_pick_s1, {PAD{1'b0}}}) >>> est_shift;
  assign est_shifted_s2 = {est_pick_s2, {PAD{1'b0}}} >> est_shift;
  assign est_shifted_s3 = {est_pick_s3, {PAD{1'b0}}} >> est_shift;

  reg                   est_valid_n1;
  reg                   est_pass_n1;
  reg                   est_emit_n1;
  reg                   est_first_n1;
  reg [      SUB_W-1:0] est_sub_n1;
  reg [LQ_TIC_M1_W-1:0] est_m1_n1;
  reg [LQ_TIC_M2_W-1:0] est_m2_n1;
  reg [LQ_TIC_M3_W-1:0] est_m3_n1;

  always @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      est_valid_n1 <= 1'b0;
    end else begin
      est_valid_n1 <= est_issue;
    end
  end

  always @(posedge clk) begin
    if (est_issue) begin
      est_pass_n1  <= (est_slot >= SLOT_PASS);
      est_emit_n1  <= (est_slot > SLOT_PASS);
      est_first_n1 <= (est_slot == {SLOT_W{1'b0}});
      est_sub_n1   <= est_sub;
      est_m1_n1    <= est_shifted_s1[LQ_TIC_M1_W-1:0];
      est_m2_n1    <= est_shifted_s2[LQ_TIC_M2_W-1:0];
      est_m3_n1    <= est_shifted_s3[LQ_TIC_M3_W-1:0];
    end
  end

  // ==========================================================================
  // Mean2, mean3 and low signal
  // ==========================================================================
  // The low bits of the sums are the remainder of the division by SUBADCS
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [     SUM2_W-1:0] est_sum2;
  reg  [     SUM3_W-1:0] est_sum3;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [LQ_TIC_M2_W-1:0] est_m2_before;
  wire [LQ_TIC_M2_W-1:0] est_mean2;
  wire [LQ_TIC_M3_W-1:0] est_mean3;
  wire [LQ_TIC_M2_W-1:0] est_los_level;

  assign est_mean2 = est_sum2[SUB_W+:LQ_TIC_M2_W];
  assign est_mean3 = est_sum3[SUB_W+:LQ_TIC_M3_W];
  assign est_los_level = {
    {(LQ_TIC_M2_W - LOS_FULL_W) {1'b0}}, cfg_los_level, {LQ_TIC_LOS_SHIFT{1'b0}}
  };

  always @(posedge clk) begin
    if (est_valid_n1 && !est_pass_n1) begin
      if (est_first_n1) begin
        est_sum2 <= {{SUB_W{1'b0}}, est_m2_n1};
        est_sum3 <= {{SUB_W{1'b0}}, est_m3_n1};
      end else begin
        est_sum2 <= est_sum2 + {{SUB_W{1'b0}}, est_m2_n1};
        est_sum3 <= est_sum3 + {{SUB_W{1'b0}}, est_m3_n1};
      end
    end
  end

  // m2 of the sub-ADC before, which is m2[SUBADCS - 1] from the first pass
  // when the second pass starts at sub-ADC 0
  always @(posedge clk) begin
    if (est_valid_n1) begin
      est_m2_before <= est_m2_n1;
    end
  end

  // The sums are complete when the first slot of the second pass is at N1
  always @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      est_low_signal <= 1'b0;
    end else if (est_valid_n1 && est_pass_n1 && !est_emit_n1) begin
      est_low_signal <= (est_mean2 < est_los_level);
    end
  end

  // ==========================================================================
  // M1 : partial products
  // ==========================================================================
  // Each product is split at bit SPLIT of the window constant, mean2 or mean3,
  // and the halves are added at M2, which keeps a 16 x 8 multiply per stage.
  wire [PAIR_W-1:0] est_pair_n1;

  assign est_pair_n1 = {1'b0, est_m2_n1} + {1'b0, est_m2_before};

  reg                   est_valid_m1;
  reg                   est_emit_m1;
  reg [      SUB_W-1:0] est_sub_m1;
  reg [LQ_TIC_M1_W-1:0] est_m1_m1;
  reg [LQ_TIC_M2_W-1:0] est_m2_m1;
  reg [  PART_AL_W-1:0] est_a_low_m1;
  reg [  PART_AH_W-1:0] est_a_high_m1;
  reg [   PART_B_W-1:0] est_b_low_m1;
  reg [   PART_B_W-1:0] est_b_high_m1;

  always @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      est_valid_m1 <= 1'b0;
    end else begin
      est_valid_m1 <= est_valid_n1 && est_pass_n1;
    end
  end

  always @(posedge clk) begin
    if (est_valid_n1 && est_pass_n1) begin
      est_emit_m1 <= est_emit_n1;
      est_sub_m1 <= est_sub_n1;
      est_m1_m1 <= est_m1_n1;
      est_m2_m1 <= est_m2_n1;
      est_a_low_m1 <= {{SPLIT{1'b0}}, est_m3_n1} * {{LQ_TIC_M3_W{1'b0}}, est_mean2[SPLIT-1:0]};
      est_a_high_m1 <= {{HI2_W{1'b0}}, est_m3_n1} *
          {{LQ_TIC_M3_W{1'b0}}, est_mean2[LQ_TIC_M2_W-1:SPLIT]};
      est_b_low_m1 <= {{SPLIT{1'b0}}, est_pair_n1} * {{PAIR_W{1'b0}}, est_mean3[SPLIT-1:0]};
      est_b_high_m1 <= {{SPLIT{1'b0}}, est_pair_n1} *
          {{(PART_B_W - HI3_W) {1'b0}}, est_mean3[LQ_TIC_M3_W-1:SPLIT]};
    end
  end

  // ==========================================================================
  // M2 : products
  // ==========================================================================
  reg                   est_valid_m2;
  reg                   est_emit_m2;
  reg [      SUB_W-1:0] est_sub_m2;
  reg [LQ_TIC_M1_W-1:0] est_m1_m2;
  reg [LQ_TIC_M2_W-1:0] est_m2_m2;
  reg [   PROD_A_W-1:0] est_a_m2;
  reg [   PROD_B_W-1:0] est_b_m2;

  always @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      est_valid_m2 <= 1'b0;
    end else begin
      est_valid_m2 <= est_valid_m1;
    end
  end

  always @(posedge clk) begin
    if (est_valid_m1) begin
      est_emit_m2 <= est_emit_m1;
      est_sub_m2 <= est_sub_m1;
      est_m1_m2 <= est_m1_m1;
      est_m2_m2 <= est_m2_m1;
      est_a_m2 <= {est_a_high_m1, {SPLIT{1'b0}}} + {{(PROD_A_W - PART_AL_W) {1'b0}}, est_a_low_m1};
      est_b_m2 <= {est_b_high_m1, {SPLIT{1'b0}}} + {{(PROD_B_W - PART_B_W) {1'b0}}, est_b_low_m1};
    end
  end

  // ==========================================================================
  // P1 : pair statistic
  // ==========================================================================
  reg                   est_valid_p1;
  reg                   est_emit_p1;
  reg [      SUB_W-1:0] est_sub_p1;
  reg [LQ_TIC_M1_W-1:0] est_m1_p1;
  reg [LQ_TIC_M2_W-1:0] est_m2_p1;
  reg [ LQ_TIC_P_W-1:0] est_p_p1;

  always @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      est_valid_p1 <= 1'b0;
    end else begin
      est_valid_p1 <= est_valid_m2;
    end
  end

  always @(posedge clk) begin
    if (est_valid_m2) begin
      est_emit_p1 <= est_emit_m2;
      est_sub_p1  <= est_sub_m2;
      est_m1_p1   <= est_m1_m2;
      est_m2_p1   <= est_m2_m2;
      est_p_p1    <= {1'b0, est_a_m2, 1'b0} - {{(LQ_TIC_P_W - PROD_B_W) {1'b0}}, est_b_m2};
    end
  end

  // ==========================================================================
  // E1 : errors of the sub-ADC before
  // ==========================================================================
  // The errors leave one slot late, when P of the next sub-ADC is known
  reg  [ LQ_TIC_P_W-1:0] est_p_before;
  reg  [LQ_TIC_M1_W-1:0] est_m1_before;
  reg  [LQ_TIC_M2_W-1:0] est_m2_held;
  wire                   est_emit;

  assign est_emit = est_valid_p1 && est_emit_p1;

  always @(posedge clk) begin
    if (est_valid_p1) begin
      est_p_before  <= est_p_p1;
      est_m1_before <= est_m1_p1;
      est_m2_held   <= est_m2_p1;
    end
  end

  always @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      est_valid <= 1'b0;
      est_last  <= 1'b0;
    end else begin
      est_valid <= est_emit;
      est_last  <= est_emit && (est_sub_p1 == {SUB_W{1'b0}});
    end
  end

  always @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      est_index      <= {SUB_W{1'b0}};
      est_err_offset <= {LQ_TIC_EO_W{1'b0}};
      est_err_gain   <= {LQ_TIC_EG_W{1'b0}};
      est_sign_skew  <= 2'b00;
    end else if (est_emit) begin
      est_index      <= est_sub_p1 - 1'b1;
      est_err_offset <= -{est_m1_before[LQ_TIC_M1_W-1], est_m1_before};
      est_err_gain   <= {1'b0, est_mean2} - {1'b0, est_m2_held};
      if (est_p_p1 == est_p_before) begin
        est_sign_skew <= 2'b00;
      end else if ($signed(est_p_p1) > $signed(est_p_before)) begin
        est_sign_skew <= 2'b01;
      end else begin
        est_sign_skew <= 2'b11;
      end
    end
  end

endmodule
