// ============================================================================
// lq_timing.v : Mueller-Muller timing detector and phase loop
// ============================================================================

module lq_timing (
    clk,
    rst_n,
    ctl_halt_t,
    ctl_bias_en,
    cfg_gain,
    cfg_phase_step,
    cfg_timing_bias,
    ing_cal_ampl,
    ing_cal_ampl_valid,
    reg_phase_wr,
    reg_wdata,
    reg_rail_clear,
    adp_tim_valid_e1,
    adp_tim_track_e1,
    adp_tim_x_e1,
    adp_tim_dec_e1,
    phase_code,
    tim_rail,
    tim_rail_event,
    tim_integ
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer PAIR_W    = 2 * LQ_ADC_W;
  localparam integer DECS_W    = 2 * LQ_SYM_W;
  localparam integer AMP_W     = 3;
  localparam integer TERM_W    = LQ_ADC_W + AMP_W;
  localparam integer TERM_EXT  = LQ_TED_W - TERM_W;
  localparam integer SCALE_W   = LQ_CAL_AMPL_W + 1;
  localparam integer SCALE_LOG = 7;
  localparam integer PRODUCT_W = LQ_TIMING_BIAS_W + LQ_CAL_AMPL_W;
  localparam integer BIAS_W    = PRODUCT_W - SCALE_LOG;
  localparam integer BIAS_EXT  = LQ_TED_W - BIAS_W;
  localparam integer GAINS_W   = 4 * LQ_GAIN_W;
  localparam integer SUM_W     = LQ_INTEG_W + 1;
  localparam integer TED_EXT   = SUM_W - LQ_TED_W;
  localparam integer STEP_W    = LQ_PHASE_ACC_W + 2;
  localparam integer LIMIT_W   = LQ_PHASE_STEP_W + LQ_PHASE_FRAC;
  localparam integer RAILS     = 2;

  localparam [SCALE_W-1:0]        SCALE_ONE = 1 << SCALE_LOG;
  localparam [LQ_PHASE_ACC_W-1:0] PA_COLD = {LQ_PHASE_MID[LQ_PHASE_W-1:0], {LQ_PHASE_FRAC{1'b0}}};
  localparam [LQ_PHASE_ACC_W-1:0] PA_MAX  = {LQ_PHASE_ACC_W{1'b1}};
  localparam [LQ_INTEG_W-1:0]     I_MAX   = {1'b0, {(LQ_INTEG_W - 1) {1'b1}}};
  localparam [LQ_INTEG_W-1:0]     I_MIN   = {1'b1, {(LQ_INTEG_W - 1) {1'b0}}};
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire ctl_halt_t;
  input wire ctl_bias_en;
  input wire [GAINS_W-1:0] cfg_gain;
  input wire [LQ_PHASE_STEP_W-1:0] cfg_phase_step;
  input wire [LQ_TIMING_BIAS_W-1:0] cfg_timing_bias;
  input wire [LQ_CAL_AMPL_W-1:0] ing_cal_ampl;
  input wire ing_cal_ampl_valid;
  input wire reg_phase_wr;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the code field of the PHASE_CODE write is used
  input wire [LQ_DATA_W-1:0] reg_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [RAILS-1:0] reg_rail_clear;

  input wire adp_tim_valid_e1;
  input wire adp_tim_track_e1;
  input wire [LQ_ADAPT_LANES*PAIR_W-1:0] adp_tim_x_e1;
  input wire [LQ_ADAPT_LANES*DECS_W-1:0] adp_tim_dec_e1;

  output wire [LQ_PHASE_W-1:0] phase_code;
  output reg [RAILS-1:0] tim_rail;
  output reg tim_rail_event;
  output wire [LQ_INTEG_W-1:0] tim_integ;

  // ==========================================================================
  // Detector, t+D+1
  // ==========================================================================
  // Symbol amplitude A = 2a - 3 as a 3-bit signed value
  function signed [AMP_W-1:0] amplitude;
    input [LQ_SYM_W-1:0] level;
    begin
      amplitude = {~level[1], level[0], 1'b1};
    end
  endfunction

  // A bias held off by the sequencer still acts where it points back to the
  // cold code, because there it cannot carry the loop toward a rail
  wire                        tim_bias_negative = cfg_timing_bias[LQ_TIMING_BIAS_W-1];
  wire                        tim_code_below = phase_code < LQ_PHASE_MID[LQ_PHASE_W-1:0];
  wire                        tim_code_above = phase_code > LQ_PHASE_MID[LQ_PHASE_W-1:0];
  wire                        tim_bias_inward = tim_bias_negative ? tim_code_above : tim_code_below;
  wire                        tim_bias_on = ctl_bias_en | tim_bias_inward;

  // Bias scaled by the amplitude, with 128 while no amplitude is measured,
  // and 0 while it is off. Both operands are registers, so the product forms
  // beside the detector terms. It fits 21 bits because the amplitude is at
  // most 511.
  wire        [  SCALE_W-1:0] tim_scale = ing_cal_ampl_valid ? {1'b0, ing_cal_ampl} : SCALE_ONE;
  wire signed [PRODUCT_W-1:0] tim_product = $signed(cfg_timing_bias) * $signed(tim_scale);
  wire signed [   BIAS_W-1:0] tim_bias_full = tim_product[PRODUCT_W-1:SCALE_LOG];
  wire signed [   BIAS_W-1:0] tim_bias = tim_bias_on ? tim_bias_full : {BIAS_W{1'b0}};

  /* verilator lint_off UNUSEDSIGNAL */
  wire                        tim_product_unused = &{1'b0, tim_product[SCALE_LOG-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed  [ LQ_ADC_W-1:0] tim_x_now;
  reg signed  [ LQ_ADC_W-1:0] tim_x_late;
  reg signed  [   TERM_W-1:0] tim_term_now;
  reg signed  [   TERM_W-1:0] tim_term_late;
  reg signed  [ LQ_TED_W-1:0] tim_ted_comb;
  integer                     j;

  always @* begin
    tim_ted_comb = {{BIAS_EXT{tim_bias[BIAS_W-1]}}, tim_bias};
    for (j = 0; j < LQ_ADAPT_LANES; j = j + 1) begin
      tim_x_now = adp_tim_x_e1[j*PAIR_W+:LQ_ADC_W];
      tim_x_late = adp_tim_x_e1[j*PAIR_W+LQ_ADC_W+:LQ_ADC_W];
      tim_term_now = tim_x_now * amplitude(adp_tim_dec_e1[j*DECS_W+LQ_SYM_W+:LQ_SYM_W]);
      tim_term_late = tim_x_late * amplitude(adp_tim_dec_e1[j*DECS_W+:LQ_SYM_W]);
      tim_ted_comb  = tim_ted_comb + {{TERM_EXT{tim_term_now[TERM_W-1]}}, tim_term_now}
                                   - {{TERM_EXT{tim_term_late[TERM_W-1]}}, tim_term_late};
    end
  end

  reg                       tim_valid_e2;
  reg                       tim_track_e2;
  reg signed [LQ_TED_W-1:0] tim_ted_e2;
  wire                      tim_take_e1 = adp_tim_valid_e1 & ~ctl_halt_t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_valid_e2 <= 1'b0;
    end else begin
      tim_valid_e2 <= tim_take_e1;
    end
  end

  always @(posedge clk) begin
    if (tim_take_e1) begin
      tim_ted_e2   <= tim_ted_comb;
      tim_track_e2 <= adp_tim_track_e1;
    end
  end

  // ==========================================================================
  // Loop filter, t+D+2
  // ==========================================================================
  reg        [LQ_PHASE_ACC_W-1:0] tim_pa;
  reg signed [    LQ_INTEG_W-1:0] tim_integral;

  wire                            tim_update = tim_valid_e2 & ~ctl_halt_t;
  wire       [     LQ_GAIN_W-1:0] tim_kp;
  wire       [     LQ_GAIN_W-1:0] tim_ki;

  assign tim_kp = tim_track_e2 ? cfg_gain[LQ_GAIN_KP_TRK_LSB+:LQ_GAIN_W]
                               : cfg_gain[LQ_GAIN_KP_ACQ_LSB+:LQ_GAIN_W];
  assign tim_ki = tim_track_e2 ? cfg_gain[LQ_GAIN_KI_TRK_LSB+:LQ_GAIN_W]
                               : cfg_gain[LQ_GAIN_KI_ACQ_LSB+:LQ_GAIN_W];

  // Integral path
  wire signed [SUM_W-1:0] tim_ted_ext = {{TED_EXT{tim_ted_e2[LQ_TED_W-1]}}, tim_ted_e2};
  wire signed [SUM_W-1:0] tim_integ_sum = {tim_integral[LQ_INTEG_W-1], tim_integral} + tim_ted_ext;
  wire tim_integ_high = ~tim_integ_sum[SUM_W-1] & tim_integ_sum[SUM_W-2];
  wire tim_integ_low = tim_integ_sum[SUM_W-1] & ~tim_integ_sum[SUM_W-2];
  wire signed [LQ_INTEG_W-1:0] tim_integ_next = tim_integ_high ? I_MAX
                                               : tim_integ_low ? I_MIN
                                               : tim_integ_sum[LQ_INTEG_W-1:0];

  // Loop drive and step limit
  wire signed [LQ_INTEG_W-1:0] tim_integ_part = tim_integ_next >>> tim_ki;
  wire signed [LQ_TED_W-1:0] tim_prop = tim_ted_e2 >>> tim_kp;
  wire signed [     SUM_W-1:0] tim_drive = {{TED_EXT{tim_prop[LQ_TED_W-1]}}, tim_prop} +
                                           {tim_integ_part[LQ_INTEG_W-1], tim_integ_part};
  wire [LIMIT_W-1:0] tim_limit = {cfg_phase_step, {LQ_PHASE_FRAC{1'b0}}};
  wire signed [SUM_W-1:0] tim_limit_pos = {{(SUM_W - LIMIT_W) {1'b0}}, tim_limit};
  wire signed [SUM_W-1:0] tim_limit_neg = -tim_limit_pos;
  wire tim_over = tim_drive > tim_limit_pos;
  wire tim_under = tim_drive < tim_limit_neg;
  wire signed [STEP_W-1:0] tim_step = tim_over ? tim_limit_pos[STEP_W-1:0]
                                     : tim_under ? tim_limit_neg[STEP_W-1:0]
                                     : tim_drive[STEP_W-1:0];

  // Phase accumulator and rails
  wire signed [STEP_W-1:0] tim_pa_sum = $signed({2'b00, tim_pa}) + tim_step;
  wire tim_low = tim_pa_sum[STEP_W-1];
  wire tim_high = ~tim_pa_sum[STEP_W-1] & tim_pa_sum[STEP_W-2];

  // The integral holds while the detector pushes against a limit met in
  // this update, whether the step limit or a rail.
  wire tim_ted_neg = tim_ted_e2[LQ_TED_W-1];
  wire tim_ted_pos = ~tim_ted_neg & (tim_ted_e2 != {LQ_TED_W{1'b0}});
  wire tim_stop = (tim_ted_neg & (tim_under | tim_low)) | (tim_ted_pos & (tim_over | tim_high));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_pa       <= PA_COLD;
      tim_integral <= {LQ_INTEG_W{1'b0}};
    end else if (reg_phase_wr) begin
      tim_pa       <= {reg_wdata[LQ_PHASE_W-1:0], {LQ_PHASE_FRAC{1'b0}}};
      tim_integral <= {LQ_INTEG_W{1'b0}};
    end else if (tim_update) begin
      if (tim_low) begin
        tim_pa <= {LQ_PHASE_ACC_W{1'b0}};
      end else if (tim_high) begin
        tim_pa <= PA_MAX;
      end else begin
        tim_pa <= tim_pa_sum[LQ_PHASE_ACC_W-1:0];
      end
      if (!tim_stop) begin
        tim_integral <= tim_integ_next;
      end
    end
  end

  // ==========================================================================
  // Rail status
  // ==========================================================================
  // A rail reached in the cycle of a W1C write keeps its bit set
  wire [RAILS-1:0] tim_rail_hit = {RAILS{tim_update}} & {tim_high, tim_low};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_rail       <= {RAILS{1'b0}};
      tim_rail_event <= 1'b0;
    end else begin
      tim_rail       <= tim_rail_hit | (tim_rail & ~reg_rail_clear);
      tim_rail_event <= |tim_rail_hit;
    end
  end

  assign phase_code = tim_pa[LQ_PHASE_ACC_W-1-:LQ_PHASE_W];
  assign tim_integ  = tim_integral;

endmodule
