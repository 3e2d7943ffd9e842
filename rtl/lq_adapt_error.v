// ============================================================================
// lq_adapt_error.v : error signs and decisions of the selected lanes
// ============================================================================

module lq_adapt_error (
    clk,
    adp_live_e,
    adp_live_a_e,
    adp_rot_e,
    dec_level_e,
    dec_prev_e,
    dec_yhat_e,
    adp_level_values,
    adp_thr_values,
    adp_level_e1,
    adp_prev_e1,
    adp_sign_e1,
    adp_thr_sign_e1
);

  parameter integer LANES = 160;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer STRIDE    = LANES / LQ_ADAPT_LANES;
  localparam integer SEL_W     = (STRIDE > 1) ? $clog2(STRIDE) : 1;
  localparam integer DEC_W     = LANES * LQ_SYM_W;
  localparam integer PICK_W    = LQ_ADAPT_LANES * LQ_SYM_W;
  localparam integer YHAT_W    = (LQ_ADAPT_LANES + 1) * LQ_YHAT_W;
  localparam integer MID_W     = LQ_LVL_W + 1;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;

  input wire adp_live_e;
  input wire adp_live_a_e;
  input wire [SEL_W-1:0] adp_rot_e;

  input wire [DEC_W-1:0] dec_level_e;
  input wire [LQ_SYM_W-1:0] dec_prev_e;
  input wire [YHAT_W-1:0] dec_yhat_e;

  input wire [LQ_LEVELS_W-1:0] adp_level_values;
  input wire [LQ_THRS_W-1:0] adp_thr_values;

  output reg [PICK_W-1:0] adp_level_e1;
  output reg [PICK_W-1:0] adp_prev_e1;
  output reg [LQ_ADAPT_LANES-1:0] adp_sign_e1;
  output reg [LQ_THR_N-1:0] adp_thr_sign_e1;

  // ==========================================================================
  // Decisions of the selected lanes
  // ==========================================================================
  // The lane before lane 0 is the last lane of the previous valid word.
  reg     [PICK_W-1:0] adp_level_e;
  reg     [PICK_W-1:0] adp_prev_e;
  integer              pick;
  integer              offset;
  integer              lane;

  always @(*) begin
    adp_level_e = {PICK_W{1'b0}};
    adp_prev_e  = {PICK_W{1'b0}};
    lane        = 0;
    for (pick = 0; pick < LQ_ADAPT_LANES; pick = pick + 1) begin
      for (offset = 0; offset < STRIDE; offset = offset + 1) begin
        lane = offset + pick * STRIDE;
        if (adp_rot_e == offset[SEL_W-1:0]) begin
          adp_level_e[pick*LQ_SYM_W+:LQ_SYM_W] = dec_level_e[lane*LQ_SYM_W+:LQ_SYM_W];
          if (lane == 0) begin
            adp_prev_e[pick*LQ_SYM_W+:LQ_SYM_W] = dec_prev_e;
          end else begin
            adp_prev_e[pick*LQ_SYM_W+:LQ_SYM_W] = dec_level_e[(lane-1)*LQ_SYM_W+:LQ_SYM_W];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Error signs
  // ==========================================================================
  // sgn(y - L[a]) is +1 for y >= L[a], kept as bit 1
  wire [LQ_ADAPT_LANES-1:0] adp_sign_e;

  genvar slot;
  generate
    for (slot = 0; slot < LQ_ADAPT_LANES; slot = slot + 1) begin : g_sign
      wire        [ LQ_SYM_W-1:0] adp_decision = adp_level_e[slot*LQ_SYM_W+:LQ_SYM_W];
      wire signed [LQ_YHAT_W-1:0] adp_yhat = dec_yhat_e[slot*LQ_YHAT_W+:LQ_YHAT_W];
      reg         [ LQ_LVL_W-1:0] adp_target;

      always @(*) begin
        case (adp_decision)
          2'd0:    adp_target = adp_level_values[0*LQ_LVL_W+:LQ_LVL_W];
          2'd1:    adp_target = adp_level_values[1*LQ_LVL_W+:LQ_LVL_W];
          2'd2:    adp_target = adp_level_values[2*LQ_LVL_W+:LQ_LVL_W];
          default: adp_target = adp_level_values[3*LQ_LVL_W+:LQ_LVL_W];
        endcase
      end

      wire signed [LQ_YHAT_W-1:0] adp_target_wide = {
        {(LQ_YHAT_W - LQ_LVL_W) {adp_target[LQ_LVL_W-1]}}, adp_target
      };

      assign adp_sign_e[slot] = (adp_yhat >= adp_target_wide);
    end
  endgenerate

  // ==========================================================================
  // Threshold signs
  // ==========================================================================
  // sgn(m_j - T_j) with m_j = floor((L_j + L_(j+1)) / 2)
  wire [LQ_THR_N-1:0] adp_thr_sign_e;

  genvar thr;
  generate
    for (thr = 0; thr < LQ_THR_N; thr = thr + 1) begin : g_thr
      wire [LQ_LVL_W-1:0] adp_lower = adp_level_values[thr*LQ_LVL_W+:LQ_LVL_W];
      wire [LQ_LVL_W-1:0] adp_upper = adp_level_values[(thr+1)*LQ_LVL_W+:LQ_LVL_W];
      wire [LQ_THR_W-1:0] adp_thr = adp_thr_values[thr*LQ_THR_W+:LQ_THR_W];
      wire [   MID_W-1:0] adp_pair_sum = {adp_lower[LQ_LVL_W-1], adp_lower} +
          {adp_upper[LQ_LVL_W-1], adp_upper};
      wire signed [MID_W-1:0] adp_middle = {adp_pair_sum[MID_W-1], adp_pair_sum[MID_W-1:1]};
      wire signed [MID_W-1:0] adp_thr_wide = {{(MID_W - LQ_THR_W) {adp_thr[LQ_THR_W-1]}}, adp_thr};

      assign adp_thr_sign_e[thr] = (adp_middle >= adp_thr_wide);
    end
  endgenerate

  // ==========================================================================
  // E1 registers
  // ==========================================================================
  always @(posedge clk) begin
    if (adp_live_e) begin
      adp_level_e1 <= adp_level_e;
      adp_prev_e1  <= adp_prev_e;
    end
  end

  always @(posedge clk) begin
    if (adp_live_a_e) begin
      adp_sign_e1     <= adp_sign_e;
      adp_thr_sign_e1 <= adp_thr_sign_e;
    end
  end

  // Slot 10 is the monitor lane
  /* verilator lint_off UNUSEDSIGNAL */
  wire adp_unused = &{1'b0, dec_yhat_e[YHAT_W-1:LQ_ADAPT_LANES*LQ_YHAT_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
