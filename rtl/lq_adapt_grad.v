// ============================================================================
// lq_adapt_grad.v : gradient sums over the selected lanes
// ============================================================================

module lq_adapt_grad (
    clk,
    adp_live_a_e1,
    adp_window_e1,
    adp_sign_e1,
    adp_level_e1,
    adp_prev_e1,
    adp_thr_sign_e1,
    adp_tap_step_e2,
    adp_h1_step_e2,
    adp_level_step_e2,
    adp_thr_sign_e2
);

  parameter integer DFE = 1;
  parameter integer H1_STEP_W = 6;
  parameter integer LEVEL_STEP_W = 5;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer WINDOW_W    = LQ_TAPS * LQ_ADC_W;
  localparam integer ENTRY_W     = LQ_ADAPT_LANES * WINDOW_W;
  localparam integer PICK_W      = LQ_ADAPT_LANES * LQ_SYM_W;
  localparam integer COUNT_W     = 4;
  localparam integer TAP_TERMS   = LQ_ADAPT_LANES + 1;
  localparam integer TAP_STEPS_W = LQ_TAPS * LQ_GRAD_W;
  localparam integer LEVEL_STEPS_W = LQ_LEVELS * LEVEL_STEP_W;
  localparam integer A_W         = 3;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;

  input wire adp_live_a_e1;
  input wire [ENTRY_W-1:0] adp_window_e1;
  input wire [LQ_ADAPT_LANES-1:0] adp_sign_e1;
  input wire [PICK_W-1:0] adp_level_e1;
  input wire [PICK_W-1:0] adp_prev_e1;
  input wire [LQ_THR_N-1:0] adp_thr_sign_e1;

  output reg [TAP_STEPS_W-1:0] adp_tap_step_e2;
  output wire [H1_STEP_W-1:0] adp_h1_step_e2;
  output reg [LEVEL_STEPS_W-1:0] adp_level_step_e2;
  output reg [LQ_THR_N-1:0] adp_thr_sign_e2;

  // ==========================================================================
  // Tap steps
  // ==========================================================================
  // The tap accumulators subtract sgn(e) x w, so the terms are -sgn(e) x w.
  // A term with sgn(e) = +1 is inverted here, and the +1 of every such
  // negation is added once as the count of positive signs, which comes last
  // because it is formed beside the ring read.
  reg     [COUNT_W-1:0] adp_positive_e1;
  integer               lane;

  always @(*) begin
    adp_positive_e1 = {COUNT_W{1'b0}};
    for (lane = 0; lane < LQ_ADAPT_LANES; lane = lane + 1) begin
      adp_positive_e1 = adp_positive_e1 + {{(COUNT_W - 1) {1'b0}}, adp_sign_e1[lane]};
    end
  end

  wire [TAP_STEPS_W-1:0] adp_tap_step_e1;

  genvar tap;
  genvar pick;
  generate
    for (tap = 0; tap < LQ_TAPS; tap = tap + 1) begin : g_tap
      wire [TAP_TERMS*LQ_GRAD_W-1:0] adp_terms;

      for (pick = 0; pick < LQ_ADAPT_LANES; pick = pick + 1) begin : g_term
        wire [LQ_ADC_W-1:0] adp_sample =
            adp_window_e1[pick*WINDOW_W+(LQ_TAPS-1-tap)*LQ_ADC_W+:LQ_ADC_W];

        assign adp_terms[pick*LQ_GRAD_W+:LQ_GRAD_W] =
            {{(LQ_GRAD_W - LQ_ADC_W) {adp_sample[LQ_ADC_W-1]}}, adp_sample} ^
            {LQ_GRAD_W{adp_sign_e1[pick]}};
      end

      assign adp_terms[LQ_ADAPT_LANES*LQ_GRAD_W+:LQ_GRAD_W] = {
        {(LQ_GRAD_W - COUNT_W) {1'b0}}, adp_positive_e1
      };

      lq_adapt_sum #(
          .TERMS(TAP_TERMS),
          .WIDTH(LQ_GRAD_W)
      ) u_sum (
          .adp_terms(adp_terms),
          .adp_total(adp_tap_step_e1[tap*LQ_GRAD_W+:LQ_GRAD_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Level steps
  // ==========================================================================
  wire [LEVEL_STEPS_W-1:0] adp_level_step_e1;

  genvar level;
  generate
    for (level = 0; level < LQ_LEVELS; level = level + 1) begin : g_level
      localparam [LQ_SYM_W-1:0] LEVEL_ID = level;

      wire [LQ_ADAPT_LANES*LEVEL_STEP_W-1:0] adp_terms;

      // +1, -1 or 0 per lane
      for (pick = 0; pick < LQ_ADAPT_LANES; pick = pick + 1) begin : g_term
        wire adp_match = (adp_level_e1[pick*LQ_SYM_W+:LQ_SYM_W] == LEVEL_ID);

        assign adp_terms[pick*LEVEL_STEP_W+:LEVEL_STEP_W] = {
          {(LEVEL_STEP_W - 1) {adp_match & ~adp_sign_e1[pick]}}, adp_match
        };
      end

      lq_adapt_sum #(
          .TERMS(LQ_ADAPT_LANES),
          .WIDTH(LEVEL_STEP_W)
      ) u_sum (
          .adp_terms(adp_terms),
          .adp_total(adp_level_step_e1[level*LEVEL_STEP_W+:LEVEL_STEP_W])
      );
    end
  endgenerate

  // ==========================================================================
  // E2 registers
  // ==========================================================================
  always @(posedge clk) begin
    if (adp_live_a_e1) begin
      adp_tap_step_e2   <= adp_tap_step_e1;
      adp_level_step_e2 <= adp_level_step_e1;
      adp_thr_sign_e2   <= adp_thr_sign_e1;
    end
  end

  // ==========================================================================
  // DFE tap step
  // ==========================================================================
  // sgn(e) x A[a_(n-1)] is A[a_(n-1)] for +1 and A[3 - a_(n-1)] for -1, and
  // A[s] = 2s - 3 is {~s[1], s[0], 1} in three bits.
  generate
    if (DFE != 0) begin : g_h1
      wire [LQ_ADAPT_LANES*H1_STEP_W-1:0] adp_terms;
      wire [               H1_STEP_W-1:0] adp_h1_step_e1;
      reg  [               H1_STEP_W-1:0] adp_h1_step;

      for (pick = 0; pick < LQ_ADAPT_LANES; pick = pick + 1) begin : g_term
        wire [LQ_SYM_W-1:0] adp_index =
            adp_prev_e1[pick*LQ_SYM_W+:LQ_SYM_W] ^ {LQ_SYM_W{~adp_sign_e1[pick]}};
        wire [A_W-1:0] adp_value = {~adp_index[1], adp_index[0], 1'b1};

        assign adp_terms[pick*H1_STEP_W+:H1_STEP_W] = {
          {(H1_STEP_W - A_W) {adp_value[A_W-1]}}, adp_value
        };
      end

      lq_adapt_sum #(
          .TERMS(LQ_ADAPT_LANES),
          .WIDTH(H1_STEP_W)
      ) u_sum (
          .adp_terms(adp_terms),
          .adp_total(adp_h1_step_e1)
      );

      always @(posedge clk) begin
        if (adp_live_a_e1) begin
          adp_h1_step <= adp_h1_step_e1;
        end
      end

      assign adp_h1_step_e2 = adp_h1_step;
    end else begin : g_no_h1
      assign adp_h1_step_e2 = {H1_STEP_W{1'b0}};

      /* verilator lint_off UNUSEDSIGNAL */
      wire adp_unused = &{1'b0, adp_prev_e1};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
