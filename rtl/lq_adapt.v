// ============================================================================
// lq_adapt.v : sign-sign adaptation of taps, h1, levels, thresholds
// ============================================================================

module lq_adapt (
    clk,
    rst_n,
    ctl_halt_a,
    ctl_halt_t,
    ctl_track,
    ctl_en_ffe,
    ctl_en_h1,
    ctl_en_level,
    ctl_run_a,
    cfg_adapt_seed,
    cfg_step_acq,
    cfg_step_trk,
    cfg_commit_intvl,
    cfg_level_init,
    cfg_thresh_init,
    cfg_gate_en,
    cfg_gate_period,
    cfg_gate_length,
    cfg_main_pos,
    coef_main_pos,
    coef_shadow_gated,
    coef_adp_accept,
    reg_shadow_wr,
    reg_shadow_idx,
    reg_wdata,
    ing_cal_seed,
    ing_cal_ampl,
    ing_valid_i2,
    ffe_ext,
    dec_valid_e,
    dec_level_e,
    dec_yhat_e,
    dec_prev_e,
    adp_sel_f1,
    adp_shadow_wr,
    adp_shadow_coefs,
    adp_shadow_h1,
    adp_shadow_thr,
    adp_commit,
    adp_gate_en,
    adp_gate_clear,
    adp_levels,
    adp_update_count,
    adp_acq_done,
    adp_release,
    adp_tim_valid_e1,
    adp_tim_track_e1,
    adp_tim_x_e1,
    adp_tim_dec_e1
);

  parameter integer LANES = 160;
  parameter integer DFE = 1;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer DELAY        = (DFE != 0) ? LQ_ERR_DFE : LQ_ERR_FFE;
  localparam integer SLOTS        = DELAY - 1;
  localparam integer STAGES       = DELAY - 2;
  localparam integer STRIDE       = LANES / LQ_ADAPT_LANES;
  localparam integer SEL_W        = (STRIDE > 1) ? $clog2(STRIDE) : 1;
  localparam integer SLOT_W       = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam integer EXT_W        = (LANES + LQ_HIST) * LQ_ADC_W;
  localparam integer DEC_W        = LANES * LQ_SYM_W;
  localparam integer YHAT_W       = (LQ_ADAPT_LANES + 1) * LQ_YHAT_W;
  localparam integer WINDOW_W     = LQ_TAPS * LQ_ADC_W;
  localparam integer ENTRY_W      = LQ_ADAPT_LANES * WINDOW_W;
  localparam integer PICK_W       = LQ_ADAPT_LANES * LQ_SYM_W;
  localparam integer TIM_X_W      = LQ_ADAPT_LANES * 2 * LQ_ADC_W;
  localparam integer TIM_DEC_W    = LQ_ADAPT_LANES * 2 * LQ_SYM_W;
  localparam integer COUNT_W      = 32;
  localparam integer GATE_W       = 16;
  localparam integer IDX_W        = 5;
  localparam integer IDX_H1       = 15;
  localparam integer IDX_THR      = 16;
  localparam integer H1_STEP_W    = 6;
  localparam integer LEVEL_STEP_W = 5;
  localparam integer THR_STEP_W   = 2;
  localparam integer STEP_CFG_W   = 4 * LQ_STEP_W;
  localparam integer COEF_FRAC    = LQ_ACC_W - LQ_COEF_W;
  localparam integer LVL_FRAC     = LQ_ACC_W - LQ_LVL_W;
  localparam integer THR_FRAC     = LQ_ACC_W - LQ_THR_W;
  localparam integer H1_FRAC      = LQ_ACC_W - LQ_H1_W;
  localparam integer MAIN_ACC     = LQ_COEF_UNITY << COEF_FRAC;
  localparam integer AMPL3_W      = LQ_CAL_AMPL_W + 2;
  localparam integer ROT_LAST_N   = STRIDE - 1;
  localparam integer SLOT_LAST_N  = SLOTS - 1;
  // verilog_format: on

  localparam [SEL_W-1:0] ROT_LAST = ROT_LAST_N[SEL_W-1:0];
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_N[SLOT_W-1:0];
  localparam [LQ_LVL_W-1:0] LVL_MAX = {1'b0, {(LQ_LVL_W - 1) {1'b1}}};
  localparam [LQ_LVL_W-1:0] LVL_MIN = {1'b1, {(LQ_LVL_W - 1) {1'b0}}};

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire ctl_halt_a;
  input wire ctl_halt_t;
  input wire ctl_track;
  input wire ctl_en_ffe;
  input wire ctl_en_h1;
  input wire ctl_en_level;
  input wire ctl_run_a;

  input wire cfg_adapt_seed;
  input wire [STEP_CFG_W-1:0] cfg_step_acq;
  input wire [STEP_CFG_W-1:0] cfg_step_trk;
  input wire [LQ_INTVL_W-1:0] cfg_commit_intvl;
  input wire [LQ_LEVELS_W-1:0] cfg_level_init;
  input wire [LQ_THRS_W-1:0] cfg_thresh_init;
  input wire cfg_gate_en;
  input wire [GATE_W-1:0] cfg_gate_period;
  input wire [GATE_W-1:0] cfg_gate_length;
  input wire [LQ_MAIN_W-1:0] cfg_main_pos;

  input wire [LQ_MAIN_W-1:0] coef_main_pos;
  input wire [LQ_TAPS-1:0] coef_shadow_gated;
  input wire coef_adp_accept;

  input wire reg_shadow_wr;
  input wire [IDX_W-1:0] reg_shadow_idx;
  input wire [LQ_DATA_W-1:0] reg_wdata;

  input wire ing_cal_seed;
  input wire [LQ_CAL_AMPL_W-1:0] ing_cal_ampl;

  input wire ing_valid_i2;
  input wire [EXT_W-1:0] ffe_ext;

  input wire dec_valid_e;
  input wire [DEC_W-1:0] dec_level_e;
  input wire [YHAT_W-1:0] dec_yhat_e;
  input wire [LQ_SYM_W-1:0] dec_prev_e;

  output reg [SEL_W-1:0] adp_sel_f1;

  output wire adp_shadow_wr;
  output wire [LQ_COEFS_W-1:0] adp_shadow_coefs;
  output wire [LQ_H1_W-1:0] adp_shadow_h1;
  output wire [LQ_THRS_W-1:0] adp_shadow_thr;
  output wire adp_commit;
  output wire adp_gate_en;
  output wire adp_gate_clear;

  output wire [LQ_LEVELS_W-1:0] adp_levels;
  output wire [COUNT_W-1:0] adp_update_count;
  output wire adp_acq_done;
  output wire adp_release;

  output wire adp_tim_valid_e1;
  output wire adp_tim_track_e1;
  output reg [TIM_X_W-1:0] adp_tim_x_e1;
  output wire [TIM_DEC_W-1:0] adp_tim_dec_e1;

  // ==========================================================================
  // Cold start
  // ==========================================================================
  // Set through the reset and the first cycle after it, in which the
  // accumulators load the cold values.
  reg adp_cold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_cold <= 1'b1;
    end else begin
      adp_cold <= 1'b0;
    end
  end

  // ==========================================================================
  // Seed from the measured amplitude
  // ==========================================================================
  // Levels -3A, -A, A, 3A and thresholds -2A, 0, 2A, saturated to 10 bits.
  // Only -3A, 3A, -2A and 2A can leave the range.
  wire                   adp_seed;
  wire [    AMPL3_W-1:0] adp_ampl3;
  wire                   adp_ampl3_over;
  wire                   adp_ampl2_over;
  wire [   LQ_LVL_W-1:0] adp_ampl1;
  wire [   LQ_LVL_W-1:0] adp_ampl2;
  wire [   LQ_LVL_W-1:0] adp_ampl3_low;
  wire [LQ_LEVELS_W-1:0] adp_seed_level;
  wire [  LQ_THRS_W-1:0] adp_seed_thr;

  assign adp_seed = ing_cal_seed && cfg_adapt_seed && !ctl_run_a;
  assign adp_ampl3 = {2'b00, ing_cal_ampl} + {1'b0, ing_cal_ampl, 1'b0};
  assign adp_ampl3_over = |adp_ampl3[AMPL3_W-1:LQ_LVL_W-1];
  assign adp_ampl2_over = ing_cal_ampl[LQ_CAL_AMPL_W-1];
  assign adp_ampl1 = {1'b0, ing_cal_ampl};
  assign adp_ampl2 = {1'b0, ing_cal_ampl[LQ_CAL_AMPL_W-2:0], 1'b0};
  assign adp_ampl3_low = adp_ampl3[LQ_LVL_W-1:0];

  assign adp_seed_level = {
    adp_ampl3_over ? LVL_MAX : adp_ampl3_low,
    adp_ampl1,
    -adp_ampl1,
    adp_ampl3_over ? LVL_MIN : -adp_ampl3_low
  };

  assign adp_seed_thr = {
    adp_ampl2_over ? LVL_MAX : adp_ampl2, {LQ_THR_W{1'b0}}, adp_ampl2_over ? LVL_MIN : -adp_ampl2
  };

  // ==========================================================================
  // Update-word selection (I2)
  // ==========================================================================
  reg  [LQ_TRACK_DIV_W-1:0] adp_word;
  reg  [         SEL_W-1:0] adp_rot;
  reg  [        SLOT_W-1:0] adp_slot;

  wire                      adp_pick_i2;
  wire                      adp_tok_a_i2;
  wire                      adp_tok_t_i2;
  wire                      adp_update_i2;

  assign adp_pick_i2   = ing_valid_i2 && (!ctl_track || (adp_word == {LQ_TRACK_DIV_W{1'b0}}));
  assign adp_tok_a_i2  = adp_pick_i2 && !ctl_halt_a;
  assign adp_tok_t_i2  = adp_pick_i2 && !ctl_halt_t;
  assign adp_update_i2 = adp_tok_a_i2 || adp_tok_t_i2;

  // Word index k mod 64
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_word <= {LQ_TRACK_DIV_W{1'b0}};
    end else if (ing_valid_i2) begin
      adp_word <= adp_word + 1'b1;
    end
  end

  // Rotation and ring slot, both advanced by update words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_rot  <= {SEL_W{1'b0}};
      adp_slot <= {SLOT_W{1'b0}};
    end else if (adp_update_i2) begin
      if (adp_rot == ROT_LAST) begin
        adp_rot <= {SEL_W{1'b0}};
      end else begin
        adp_rot <= adp_rot + 1'b1;
      end
      if (adp_slot == SLOT_LAST) begin
        adp_slot <= {SLOT_W{1'b0}};
      end else begin
        adp_slot <= adp_slot + 1'b1;
      end
    end
  end

  // Rotation of the word entering F1, for the decision stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_sel_f1 <= {SEL_W{1'b0}};
    end else if (ing_valid_i2) begin
      adp_sel_f1 <= adp_rot;
    end
  end

  // ==========================================================================
  // Tokens waiting for the decisions (F1 to E)
  // ==========================================================================
  // Element s holds the tokens of the word that is in cycle t + 3 + s, so
  // the last element is stage E. A halt in any cycle drops the token.
  reg  [       STAGES-1:0] adp_tok_a_w;
  reg  [       STAGES-1:0] adp_tok_t_w;
  reg  [       STAGES-1:0] adp_mode_w;
  reg  [STAGES*SLOT_W-1:0] adp_slot_w;
  reg  [ STAGES*SEL_W-1:0] adp_rot_w;

  wire [       STAGES-1:0] adp_live_a_w = adp_tok_a_w & {STAGES{!ctl_halt_a}};
  wire [       STAGES-1:0] adp_live_t_w = adp_tok_t_w & {STAGES{!ctl_halt_t}};
  wire [       STAGES-1:0] adp_live_w = adp_live_a_w | adp_live_t_w;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_tok_a_w <= {STAGES{1'b0}};
      adp_tok_t_w <= {STAGES{1'b0}};
    end else begin
      adp_tok_a_w <= {adp_live_a_w[STAGES-2:0], adp_tok_a_i2};
      adp_tok_t_w <= {adp_live_t_w[STAGES-2:0], adp_tok_t_i2};
    end
  end

  always @(posedge clk) begin
    if (adp_update_i2) begin
      adp_mode_w[0]         <= ctl_track;
      adp_slot_w[0+:SLOT_W] <= adp_slot;
      adp_rot_w[0+:SEL_W]   <= adp_rot;
    end
  end

  genvar stage;
  generate
    for (stage = 1; stage < STAGES; stage = stage + 1) begin : g_wait
      always @(posedge clk) begin
        if (adp_live_w[stage-1]) begin
          adp_mode_w[stage]                <= adp_mode_w[stage-1];
          adp_slot_w[stage*SLOT_W+:SLOT_W] <= adp_slot_w[(stage-1)*SLOT_W+:SLOT_W];
          adp_rot_w[stage*SEL_W+:SEL_W]    <= adp_rot_w[(stage-1)*SEL_W+:SEL_W];
        end
      end
    end
  endgenerate

  wire               adp_live_a_e = adp_live_a_w[STAGES-1];
  wire               adp_live_t_e = adp_live_t_w[STAGES-1];
  wire               adp_live_e = adp_live_w[STAGES-1];
  wire               adp_mode_e = adp_mode_w[STAGES-1];
  wire [ SLOT_W-1:0] adp_slot_e = adp_slot_w[(STAGES-1)*SLOT_W+:SLOT_W];
  wire [  SEL_W-1:0] adp_rot_e = adp_rot_w[(STAGES-1)*SEL_W+:SEL_W];

  // ==========================================================================
  // Capture ring
  // ==========================================================================
  reg  [ SLOT_W-1:0] adp_slot_e1;
  wire [ENTRY_W-1:0] adp_window_e1;

  lq_adapt_ring #(
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_ring (
      .clk          (clk),
      .adp_write_i2 (adp_update_i2),
      .adp_rot_i2   (adp_rot),
      .adp_slot_i2  (adp_slot),
      .ffe_ext      (ffe_ext),
      .adp_slot_e1  (adp_slot_e1),
      .adp_window_e1(adp_window_e1)
  );

  // ==========================================================================
  // Errors (E)
  // ==========================================================================
  wire [   LQ_LEVELS_W-1:0] adp_level_values;
  wire [     LQ_THRS_W-1:0] adp_thr_values;
  wire [        PICK_W-1:0] adp_level_e1;
  wire [        PICK_W-1:0] adp_prev_e1;
  wire [LQ_ADAPT_LANES-1:0] adp_sign_e1;
  wire [      LQ_THR_N-1:0] adp_thr_sign_e1;

  lq_adapt_error #(
      .LANES(LANES)
  ) u_error (
      .clk             (clk),
      .adp_live_e      (adp_live_e),
      .adp_live_a_e    (adp_live_a_e),
      .adp_rot_e       (adp_rot_e),
      .dec_level_e     (dec_level_e),
      .dec_prev_e      (dec_prev_e),
      .dec_yhat_e      (dec_yhat_e),
      .adp_level_values(adp_level_values),
      .adp_thr_values  (adp_thr_values),
      .adp_level_e1    (adp_level_e1),
      .adp_prev_e1     (adp_prev_e1),
      .adp_sign_e1     (adp_sign_e1),
      .adp_thr_sign_e1 (adp_thr_sign_e1)
  );

  reg adp_tok_a_e1;
  reg adp_tok_t_e1;
  reg adp_mode_e1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_tok_a_e1 <= 1'b0;
      adp_tok_t_e1 <= 1'b0;
    end else begin
      adp_tok_a_e1 <= adp_live_a_e;
      adp_tok_t_e1 <= adp_live_t_e;
    end
  end

  always @(posedge clk) begin
    if (adp_live_e) begin
      adp_mode_e1 <= adp_mode_e;
      adp_slot_e1 <= adp_slot_e;
    end
  end

  wire adp_live_a_e1 = adp_tok_a_e1 && !ctl_halt_a;

  // ==========================================================================
  // Timing token (E1)
  // ==========================================================================
  // Window tap i is sample 14 - i, so w[P] and w[P + 1] are samples 14 - P
  // and 13 - P.
  assign adp_tim_valid_e1 = adp_tok_t_e1 && !ctl_halt_t;
  assign adp_tim_track_e1 = adp_mode_e1;

  integer pick;
  integer position;

  always @(*) begin
    adp_tim_x_e1 = {TIM_X_W{1'b0}};
    for (pick = 0; pick < LQ_ADAPT_LANES; pick = pick + 1) begin
      for (position = LQ_MAIN_MIN; position <= LQ_MAIN_MAX; position = position + 1) begin
        if (coef_main_pos == position[LQ_MAIN_W-1:0]) begin
          adp_tim_x_e1[2*pick*LQ_ADC_W+:LQ_ADC_W] =
              adp_window_e1[pick*WINDOW_W+(LQ_TAPS-1-position)*LQ_ADC_W+:LQ_ADC_W];
          adp_tim_x_e1[(2*pick+1)*LQ_ADC_W+:LQ_ADC_W] =
              adp_window_e1[pick*WINDOW_W+(LQ_TAPS-2-position)*LQ_ADC_W+:LQ_ADC_W];
        end
      end
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < LQ_ADAPT_LANES; slot = slot + 1) begin : g_tim_dec
      assign adp_tim_dec_e1[2*slot*LQ_SYM_W+:LQ_SYM_W]     = adp_level_e1[slot*LQ_SYM_W+:LQ_SYM_W];
      assign adp_tim_dec_e1[(2*slot+1)*LQ_SYM_W+:LQ_SYM_W] = adp_prev_e1[slot*LQ_SYM_W+:LQ_SYM_W];
    end
  endgenerate

  // ==========================================================================
  // Gradients (E1)
  // ==========================================================================
  wire [     LQ_TAPS*LQ_GRAD_W-1:0] adp_tap_step_e2;
  wire [             H1_STEP_W-1:0] adp_h1_step_e2;
  wire [LQ_LEVELS*LEVEL_STEP_W-1:0] adp_level_step_e2;
  wire [              LQ_THR_N-1:0] adp_thr_sign_e2;

  lq_adapt_grad #(
      .DFE         (DFE),
      .H1_STEP_W   (H1_STEP_W),
      .LEVEL_STEP_W(LEVEL_STEP_W)
  ) u_grad (
      .clk              (clk),
      .adp_live_a_e1    (adp_live_a_e1),
      .adp_window_e1    (adp_window_e1),
      .adp_sign_e1      (adp_sign_e1),
      .adp_level_e1     (adp_level_e1),
      .adp_prev_e1      (adp_prev_e1),
      .adp_thr_sign_e1  (adp_thr_sign_e1),
      .adp_tap_step_e2  (adp_tap_step_e2),
      .adp_h1_step_e2   (adp_h1_step_e2),
      .adp_level_step_e2(adp_level_step_e2),
      .adp_thr_sign_e2  (adp_thr_sign_e2)
  );

  reg adp_tok_a_e2;
  reg adp_mode_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_tok_a_e2 <= 1'b0;
    end else begin
      adp_tok_a_e2 <= adp_live_a_e1;
    end
  end

  always @(posedge clk) begin
    if (adp_live_a_e1) begin
      adp_mode_e2 <= adp_mode_e1;
    end
  end

  // ==========================================================================
  // Accumulators (E2)
  // ==========================================================================
  wire                          adp_apply_e2 = adp_tok_a_e2 && !ctl_halt_a;
  wire [        STEP_CFG_W-1:0] adp_steps_e2 = adp_mode_e2 ? cfg_step_trk : cfg_step_acq;
  wire [         LQ_STEP_W-1:0] adp_step_tap = adp_steps_e2[LQ_STEP_FFE_LSB+:LQ_STEP_W];
  wire [         LQ_STEP_W-1:0] adp_step_h1 = adp_steps_e2[LQ_STEP_H1_LSB+:LQ_STEP_W];
  wire [         LQ_STEP_W-1:0] adp_step_level = adp_steps_e2[LQ_STEP_LEVEL_LSB+:LQ_STEP_W];
  wire [         LQ_STEP_W-1:0] adp_step_thr = adp_steps_e2[LQ_STEP_THRESH_LSB+:LQ_STEP_W];

  // Software writes load the matching accumulator and win over the cold start
  wire [          LQ_ACC_W-1:0] adp_wdata_coef = {reg_wdata[LQ_COEF_W-1:0], {COEF_FRAC{1'b0}}};
  wire [          LQ_ACC_W-1:0] adp_wdata_thr = {reg_wdata[LQ_THR_W-1:0], {THR_FRAC{1'b0}}};

  wire [  LQ_TAPS*LQ_ACC_W-1:0] adp_tap_acc;
  wire [ LQ_THR_N*LQ_ACC_W-1:0] adp_thr_acc;
  wire [LQ_LEVELS*LQ_ACC_W-1:0] adp_level_acc;
  wire [          LQ_ACC_W-1:0] adp_h1_acc;

  genvar tap;
  generate
    for (tap = 0; tap < LQ_TAPS; tap = tap + 1) begin : g_tap
      localparam [IDX_W-1:0] FIELD = tap;
      localparam [LQ_MAIN_W:0] TAP_ID = tap;

      wire adp_write = reg_shadow_wr && (reg_shadow_idx == FIELD);
      wire adp_main_cold = ({1'b0, cfg_main_pos} == TAP_ID);
      wire adp_main = ({1'b0, coef_main_pos} == TAP_ID);
      wire [LQ_ACC_W-1:0] adp_cold_value = adp_main_cold ? MAIN_ACC[LQ_ACC_W-1:0] :
          {LQ_ACC_W{1'b0}};

      lq_adapt_acc #(
          .DELTA_W(LQ_GRAD_W)
      ) u_acc (
          .clk           (clk),
          .rst_n         (rst_n),
          .adp_load      (adp_write || adp_cold),
          .adp_load_value(adp_write ? adp_wdata_coef : adp_cold_value),
          .adp_update    (adp_apply_e2 && ctl_en_ffe && !adp_main && !coef_shadow_gated[tap]),
          .adp_delta     (adp_tap_step_e2[tap*LQ_GRAD_W+:LQ_GRAD_W]),
          .adp_shift     (adp_step_tap),
          .adp_acc       (adp_tap_acc[tap*LQ_ACC_W+:LQ_ACC_W])
      );

      lq_adapt_round #(
          .WIDTH(LQ_COEF_W)
      ) u_round (
          .adp_acc  (adp_tap_acc[tap*LQ_ACC_W+:LQ_ACC_W]),
          .adp_value(adp_shadow_coefs[tap*LQ_COEF_W+:LQ_COEF_W])
      );
    end
  endgenerate

  genvar thr;
  generate
    for (thr = 0; thr < LQ_THR_N; thr = thr + 1) begin : g_thr
      localparam integer FIELD_NUMBER = IDX_THR + thr;
      localparam [IDX_W-1:0] FIELD = FIELD_NUMBER[IDX_W-1:0];

      wire adp_write = reg_shadow_wr && (reg_shadow_idx == FIELD);
      wire [LQ_ACC_W-1:0] adp_cold_value = {
        cfg_thresh_init[thr*LQ_THR_W+:LQ_THR_W], {THR_FRAC{1'b0}}
      };
      wire [LQ_ACC_W-1:0] adp_seed_value = {adp_seed_thr[thr*LQ_THR_W+:LQ_THR_W], {THR_FRAC{1'b0}}};
      wire [LQ_ACC_W-1:0] adp_load_value = adp_write ? adp_wdata_thr :
          adp_cold ? adp_cold_value : adp_seed_value;

      // +1 or -1 toward the middle of the two levels
      wire [THR_STEP_W-1:0] adp_delta = {~adp_thr_sign_e2[thr], 1'b1};

      lq_adapt_acc #(
          .DELTA_W(THR_STEP_W)
      ) u_acc (
          .clk           (clk),
          .rst_n         (rst_n),
          .adp_load      (adp_write || adp_cold || adp_seed),
          .adp_load_value(adp_load_value),
          .adp_update    (adp_apply_e2 && ctl_en_level),
          .adp_delta     (adp_delta),
          .adp_shift     (adp_step_thr),
          .adp_acc       (adp_thr_acc[thr*LQ_ACC_W+:LQ_ACC_W])
      );

      lq_adapt_round #(
          .WIDTH(LQ_THR_W)
      ) u_round (
          .adp_acc  (adp_thr_acc[thr*LQ_ACC_W+:LQ_ACC_W]),
          .adp_value(adp_thr_values[thr*LQ_THR_W+:LQ_THR_W])
      );
    end
  endgenerate

  assign adp_shadow_thr = adp_thr_values;

  genvar level;
  generate
    for (level = 0; level < LQ_LEVELS; level = level + 1) begin : g_level
      wire [LQ_ACC_W-1:0] adp_cold_value = {
        cfg_level_init[level*LQ_LVL_W+:LQ_LVL_W], {LVL_FRAC{1'b0}}
      };
      wire [LQ_ACC_W-1:0] adp_seed_value = {
        adp_seed_level[level*LQ_LVL_W+:LQ_LVL_W], {LVL_FRAC{1'b0}}
      };

      lq_adapt_acc #(
          .DELTA_W(LEVEL_STEP_W)
      ) u_acc (
          .clk           (clk),
          .rst_n         (rst_n),
          .adp_load      (adp_cold || adp_seed),
          .adp_load_value(adp_cold ? adp_cold_value : adp_seed_value),
          .adp_update    (adp_apply_e2 && ctl_en_level),
          .adp_delta     (adp_level_step_e2[level*LEVEL_STEP_W+:LEVEL_STEP_W]),
          .adp_shift     (adp_step_level),
          .adp_acc       (adp_level_acc[level*LQ_ACC_W+:LQ_ACC_W])
      );

      lq_adapt_round #(
          .WIDTH(LQ_LVL_W)
      ) u_round (
          .adp_acc  (adp_level_acc[level*LQ_ACC_W+:LQ_ACC_W]),
          .adp_value(adp_level_values[level*LQ_LVL_W+:LQ_LVL_W])
      );
    end
  endgenerate

  assign adp_levels = adp_level_values;

  generate
    if (DFE != 0) begin : g_h1
      wire                adp_write = reg_shadow_wr && (reg_shadow_idx == IDX_H1[IDX_W-1:0]);
      wire [LQ_ACC_W-1:0] adp_wdata_h1 = {reg_wdata[LQ_H1_W-1:0], {H1_FRAC{1'b0}}};

      lq_adapt_acc #(
          .DELTA_W(H1_STEP_W)
      ) u_acc (
          .clk           (clk),
          .rst_n         (rst_n),
          .adp_load      (adp_write || adp_cold),
          .adp_load_value(adp_write ? adp_wdata_h1 : {LQ_ACC_W{1'b0}}),
          .adp_update    (adp_apply_e2 && ctl_en_h1),
          .adp_delta     (adp_h1_step_e2),
          .adp_shift     (adp_step_h1),
          .adp_acc       (adp_h1_acc)
      );

      lq_adapt_round #(
          .WIDTH(LQ_H1_W)
      ) u_round (
          .adp_acc  (adp_h1_acc),
          .adp_value(adp_shadow_h1)
      );
    end else begin : g_no_h1
      assign adp_h1_acc    = {LQ_ACC_W{1'b0}};
      assign adp_shadow_h1 = {LQ_H1_W{1'b0}};

      /* verilator lint_off UNUSEDSIGNAL */
      wire adp_h1_unused = &{1'b0, ctl_en_h1, adp_step_h1, adp_h1_step_e2, adp_h1_acc};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // ==========================================================================
  // Commits and tap release
  // ==========================================================================
  lq_adapt_commit u_commit (
      .clk             (clk),
      .rst_n           (rst_n),
      .adp_apply_e2    (adp_apply_e2),
      .adp_mode_e2     (adp_mode_e2),
      .ctl_run_a       (ctl_run_a),
      .ctl_halt_a      (ctl_halt_a),
      .ctl_track       (ctl_track),
      .cfg_commit_intvl(cfg_commit_intvl),
      .cfg_gate_en     (cfg_gate_en),
      .cfg_gate_period (cfg_gate_period),
      .cfg_gate_length (cfg_gate_length),
      .coef_adp_accept (coef_adp_accept),
      .adp_shadow_wr   (adp_shadow_wr),
      .adp_commit      (adp_commit),
      .adp_gate_en     (adp_gate_en),
      .adp_gate_clear  (adp_gate_clear),
      .adp_update_count(adp_update_count),
      .adp_acq_done    (adp_acq_done),
      .adp_release     (adp_release)
  );

  // ==========================================================================
  // Unused inputs
  // ==========================================================================
  // The word's valid bit at E is read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire adp_unused = &{1'b0, dec_valid_e, reg_wdata[LQ_DATA_W-1:LQ_THR_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
