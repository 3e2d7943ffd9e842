// ============================================================================
// lq_adapt_formal.sv : token and commit proof harness for adaptation
// ============================================================================
module lq_adapt_formal #(
    parameter integer DFE     = 1,
    parameter integer COMMITS = 1
) (
    clk,
    rst_n,
    run_a,
    run_t,
    freeze,
    hold,
    ing_los,
    ctl_track,
    ctl_en_ffe,
    ctl_en_h1,
    ctl_en_level,
    cfg_adapt_seed,
    cfg_step_acq,
    cfg_step_trk,
    cfg_commit_intvl,
    cfg_level_init,
    cfg_thresh_init,
    cfg_gate_en,
    cfg_gate_period,
    cfg_gate_length,
    cfg_gate_thresh,
    cfg_main_pos,
    reg_shadow_wr,
    reg_shadow_idx,
    reg_wdata,
    reg_commit,
    reg_gate_clear,
    ing_valid_i1,
    ing_cal_seed,
    ing_cal_ampl,
    ffe_ext,
    dec_valid_e,
    dec_level_e,
    dec_yhat_e,
    dec_prev_e
);

  `include "lq_defs.vh"
  `include "lq_regmap.vh"

  // verilog_format: off
  localparam integer LANES      = 20;
  localparam integer DELAY      = (DFE != 0) ? LQ_ERR_DFE : LQ_ERR_FFE;
  localparam integer STRIDE     = LANES / LQ_ADAPT_LANES;
  localparam integer SEL_W      = (STRIDE > 1) ? $clog2(STRIDE) : 1;
  localparam integer EXT_W      = (LANES + LQ_HIST) * LQ_ADC_W;
  localparam integer DEC_W      = LANES * LQ_SYM_W;
  localparam integer YHAT_W     = (LQ_ADAPT_LANES + 1) * LQ_YHAT_W;
  localparam integer TIM_X_W    = LQ_ADAPT_LANES * 2 * LQ_ADC_W;
  localparam integer TIM_DEC_W  = LQ_ADAPT_LANES * 2 * LQ_SYM_W;
  localparam integer STEP_CFG_W = 4 * LQ_STEP_W;
  localparam integer COUNT_W    = 32;
  localparam integer GATE_W     = 16;
  localparam integer IDX_W      = 5;
  // verilog_format: on

  input clk;
  input rst_n;
  input run_a;
  input run_t;
  input freeze;
  input hold;
  input ing_los;
  input ctl_track;
  input ctl_en_ffe;
  input ctl_en_h1;
  input ctl_en_level;
  input cfg_adapt_seed;
  input [STEP_CFG_W-1:0] cfg_step_acq;
  input [STEP_CFG_W-1:0] cfg_step_trk;
  input [LQ_INTVL_W-1:0] cfg_commit_intvl;
  input [LQ_LEVELS_W-1:0] cfg_level_init;
  input [LQ_THRS_W-1:0] cfg_thresh_init;
  input cfg_gate_en;
  input [GATE_W-1:0] cfg_gate_period;
  input [GATE_W-1:0] cfg_gate_length;
  input [LQ_GATE_THRESH_W-1:0] cfg_gate_thresh;
  input [LQ_MAIN_W-1:0] cfg_main_pos;
  input reg_shadow_wr;
  input [IDX_W-1:0] reg_shadow_idx;
  input [LQ_DATA_W-1:0] reg_wdata;
  input reg_commit;
  input reg_gate_clear;
  input ing_valid_i1;
  input ing_cal_seed;
  input [LQ_CAL_AMPL_W-1:0] ing_cal_ampl;
  input [EXT_W-1:0] ffe_ext;
  input dec_valid_e;
  input [DEC_W-1:0] dec_level_e;
  input [YHAT_W-1:0] dec_yhat_e;
  input [LQ_SYM_W-1:0] dec_prev_e;

  // ==========================================================================
  // Design under proof
  // ==========================================================================
  // Halts follow the control table of the specification
  wire                   ctl_halt_a = !run_a || freeze || ing_los;
  wire                   ctl_halt_t = !run_t || hold || ing_los;

  reg                    ing_valid_i2;

  wire [      SEL_W-1:0] adp_sel_f1;
  wire                   adp_shadow_wr;
  wire [ LQ_COEFS_W-1:0] adp_shadow_coefs;
  wire [    LQ_H1_W-1:0] adp_shadow_h1;
  wire [  LQ_THRS_W-1:0] adp_shadow_thr;
  wire                   adp_commit;
  wire                   adp_gate_en;
  wire                   adp_gate_clear;
  wire [LQ_LEVELS_W-1:0] adp_levels;
  wire [    COUNT_W-1:0] adp_update_count;
  wire                   adp_acq_done;
  wire                   adp_release;
  wire                   adp_tim_valid_e1;
  wire                   adp_tim_track_e1;
  wire [    TIM_X_W-1:0] adp_tim_x_e1;
  wire [  TIM_DEC_W-1:0] adp_tim_dec_e1;

  wire [ LQ_COEFS_W-1:0] coef_coefs;
  wire [    LQ_TAPS-1:0] coef_gated;
  wire [   LQ_TAG_W-1:0] coef_tag;
  wire [   LQ_SET_W-1:0] coef_set;
  wire [ LQ_COEFS_W-1:0] coef_shadow_coefs;
  wire [    LQ_H1_W-1:0] coef_shadow_h1;
  wire [  LQ_THRS_W-1:0] coef_shadow_thr;
  wire [    LQ_TAPS-1:0] coef_shadow_gated;
  wire                   coef_pending;
  wire [    COUNT_W-1:0] coef_commit_count;
  wire [  LQ_MAIN_W-1:0] coef_main_pos;
  wire                   coef_adp_accept;
  wire [ LQ_COEFS_W-1:0] coef_next_coefs;
  wire [    LQ_TAPS-1:0] coef_next_gated;
  wire                   coef_load;

  lq_adapt #(
      .LANES(LANES),
      .DFE  (DFE)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_halt_a       (ctl_halt_a),
      .ctl_halt_t       (ctl_halt_t),
      .ctl_track        (ctl_track),
      .ctl_en_ffe       (ctl_en_ffe),
      .ctl_en_h1        (ctl_en_h1),
      .ctl_en_level     (ctl_en_level),
      .ctl_run_a        (run_a),
      .cfg_adapt_seed   (cfg_adapt_seed),
      .cfg_step_acq     (cfg_step_acq),
      .cfg_step_trk     (cfg_step_trk),
      .cfg_commit_intvl (cfg_commit_intvl),
      .cfg_level_init   (cfg_level_init),
      .cfg_thresh_init  (cfg_thresh_init),
      .cfg_gate_en      (cfg_gate_en),
      .cfg_gate_period  (cfg_gate_period),
      .cfg_gate_length  (cfg_gate_length),
      .cfg_main_pos     (cfg_main_pos),
      .coef_main_pos    (coef_main_pos),
      .coef_shadow_gated(coef_shadow_gated),
      .coef_adp_accept  (coef_adp_accept),
      .reg_shadow_wr    (reg_shadow_wr),
      .reg_shadow_idx   (reg_shadow_idx),
      .reg_wdata        (reg_wdata),
      .ing_valid_i2     (ing_valid_i2),
      .ing_cal_seed     (ing_cal_seed),
      .ing_cal_ampl     (ing_cal_ampl),
      .ffe_ext          (ffe_ext),
      .dec_valid_e      (dec_valid_e),
      .dec_level_e      (dec_level_e),
      .dec_yhat_e       (dec_yhat_e),
      .dec_prev_e       (dec_prev_e),
      .adp_sel_f1       (adp_sel_f1),
      .adp_shadow_wr    (adp_shadow_wr),
      .adp_shadow_coefs (adp_shadow_coefs),
      .adp_shadow_h1    (adp_shadow_h1),
      .adp_shadow_thr   (adp_shadow_thr),
      .adp_commit       (adp_commit),
      .adp_gate_en      (adp_gate_en),
      .adp_gate_clear   (adp_gate_clear),
      .adp_levels       (adp_levels),
      .adp_update_count (adp_update_count),
      .adp_acq_done     (adp_acq_done),
      .adp_release      (adp_release),
      .adp_tim_valid_e1 (adp_tim_valid_e1),
      .adp_tim_track_e1 (adp_tim_track_e1),
      .adp_tim_x_e1     (adp_tim_x_e1),
      .adp_tim_dec_e1   (adp_tim_dec_e1)
  );

  lq_coef #(
      .DFE(DFE)
  ) u_coef (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_main_pos     (cfg_main_pos),
      .cfg_thresh_init  (cfg_thresh_init),
      .cfg_gate_thresh  (cfg_gate_thresh),
      .cfg_gate_en      (cfg_gate_en),
      .reg_shadow_wr    (reg_shadow_wr),
      .reg_shadow_idx   (reg_shadow_idx),
      .reg_wdata        (reg_wdata),
      .reg_commit       (reg_commit),
      .reg_gate_clear   (reg_gate_clear),
      .adp_commit       (adp_commit),
      .adp_gate_en      (adp_gate_en),
      .adp_gate_clear   (adp_gate_clear),
      .adp_shadow_wr    (adp_shadow_wr),
      .adp_shadow_coefs (adp_shadow_coefs),
      .adp_shadow_h1    (adp_shadow_h1),
      .adp_shadow_thr   (adp_shadow_thr),
      .ing_los          (ing_los),
      .ing_valid_i1     (ing_valid_i1),
      .coef_coefs       (coef_coefs),
      .coef_gated       (coef_gated),
      .coef_tag         (coef_tag),
      .coef_set         (coef_set),
      .coef_shadow_coefs(coef_shadow_coefs),
      .coef_shadow_h1   (coef_shadow_h1),
      .coef_shadow_thr  (coef_shadow_thr),
      .coef_shadow_gated(coef_shadow_gated),
      .coef_pending     (coef_pending),
      .coef_commit_count(coef_commit_count),
      .coef_main_pos    (coef_main_pos),
      .coef_adp_accept  (coef_adp_accept),
      .coef_next_coefs  (coef_next_coefs),
      .coef_next_gated  (coef_next_gated),
      .coef_load        (coef_load)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // The input register feeds the second ingress stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ing_valid_i2 <= 1'b0;
    else ing_valid_i2 <= ing_valid_i1;
  end

  // Software writes and commits are refused while a commit is pending or
  // adaptation runs, and P stays in 1 to 4
  reg ref_pending;

  always @* begin
    if (!started) assume (!rst_n);
    if (reg_commit || reg_shadow_wr) assume (!ref_pending && !run_a);
    assume (cfg_main_pos >= LQ_MAIN_MIN && cfg_main_pos <= LQ_MAIN_MAX);
  end

  // ==========================================================================
  // Token selection and tags
  // ==========================================================================
  reg  [LQ_TRACK_DIV_W-1:0] word;
  reg  [         SEL_W-1:0] rotation;
  reg  [      LQ_ADC_W-1:0] serial;

  wire                      pick = ing_valid_i2 && (!ctl_track || word == {LQ_TRACK_DIV_W{1'b0}});
  wire                      new_a = pick && !ctl_halt_a;
  wire                      new_t = pick && !ctl_halt_t;
  wire                      new_update = new_a || new_t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word     <= {LQ_TRACK_DIV_W{1'b0}};
      rotation <= {SEL_W{1'b0}};
      serial   <= {LQ_ADC_W{1'b0}};
    end else begin
      if (ing_valid_i2) word <= word + 1'b1;
      if (new_update) begin
        rotation <= (rotation == STRIDE - 1) ? {SEL_W{1'b0}} : rotation + 1'b1;
        serial   <= serial + 1'b1;
      end
    end
  end

  // The oldest sample of the first selected lane carries the word tag, so a
  // window read for a token names the word it was captured from.
  always @* begin
    if (new_update) assume (ffe_ext[rotation*LQ_ADC_W+:LQ_ADC_W] == serial);
  end

  // ==========================================================================
  // Tokens in flight
  // ==========================================================================
  // Entry k holds the tokens of the update word selected k cycles ago that
  // no halt has dropped yet.
  reg     [     DELAY:1] age_a;
  reg     [     DELAY:1] age_t;
  reg     [     DELAY:1] age_mode;
  reg     [LQ_ADC_W-1:0] age_tag  [1:DELAY];

  integer                age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_a <= {DELAY{1'b0}};
      age_t <= {DELAY{1'b0}};
    end else begin
      age_a <= {age_a[DELAY-1:1] & {(DELAY - 1) {!ctl_halt_a}}, new_a};
      age_t <= {age_t[DELAY-1:1] & {(DELAY - 1) {!ctl_halt_t}}, new_t};
    end
  end

  always @(posedge clk) begin
    age_mode   <= {age_mode[DELAY-1:1], ctl_track};
    age_tag[1] <= serial;
    for (age = 2; age <= DELAY; age = age + 1) begin
      age_tag[age] <= age_tag[age-1];
    end
  end

  wire               ref_apply = age_a[DELAY] && !ctl_halt_a;
  wire               ref_read = age_a[DELAY-1] || age_t[DELAY-1];
  wire               ref_timing = age_t[DELAY-1] && !ctl_halt_t;

  // Token counts: created, applied by the design, dropped by a halt
  reg  [COUNT_W-1:0] created;
  reg  [COUNT_W-1:0] dropped;
  reg  [COUNT_W-1:0] in_flight;

  always @* begin
    in_flight = {COUNT_W{1'b0}};
    for (age = 1; age <= DELAY; age = age + 1) begin
      in_flight = in_flight + age_a[age];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      created <= {COUNT_W{1'b0}};
      dropped <= {COUNT_W{1'b0}};
    end else begin
      created <= created + new_a;
      if (ctl_halt_a) dropped <= dropped + in_flight;
    end
  end

  // ==========================================================================
  // Commit interval, requests and acceptance
  // ==========================================================================
  reg  [LQ_INTVL_W-1:0] interval;
  reg                   write_due;
  reg                   request_due;

  wire [  LQ_INTVL_W:0] interval_next = {1'b0, interval} + 1'b1;
  wire                  interval_on = cfg_commit_intvl != {LQ_INTVL_W{1'b0}};
  wire                  reach = interval_on && interval_next >= {1'b0, cfg_commit_intvl};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval    <= {LQ_INTVL_W{1'b0}};
      write_due   <= 1'b0;
      request_due <= 1'b0;
    end else begin
      if (!run_a || !interval_on) interval <= {LQ_INTVL_W{1'b0}};
      else if (ref_apply) interval <= reach ? {LQ_INTVL_W{1'b0}} : interval_next[LQ_INTVL_W-1:0];
      write_due   <= ref_apply && reach;
      request_due <= write_due;
    end
  end

  wire ref_write = write_due && !ctl_halt_a;
  wire ref_request = request_due && !ctl_halt_a;
  wire ref_apply_set = ref_pending && ing_valid_i1;
  wire ref_accept = ref_request && !ing_los && (!ref_pending || ref_apply_set);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_pending <= 1'b0;
    else ref_pending <= reg_commit || ref_accept || (ref_pending && !ing_valid_i1);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @* begin
    if (rst_n) begin
      // Each token is applied once at t + D + 2 unless a halt dropped it
      assert (u_dut.adp_apply_e2 == ref_apply);
      assert (adp_update_count == created - dropped - in_flight);
      assert (adp_tim_valid_e1 == ref_timing);

      // A token reads the window of its own word and keeps its own mode
      if (ref_read) assert (u_dut.adp_window_e1[LQ_ADC_W-1:0] == age_tag[DELAY-1]);
      if (ref_timing) assert (adp_tim_track_e1 == age_mode[DELAY-1]);
      if (ref_apply) assert (u_dut.adp_mode_e2 == age_mode[DELAY]);

      // Lemmas for the induction
      assert (u_dut.adp_word == word);
      assert (u_dut.adp_rot == rotation);
      assert (u_dut.adp_slot < DELAY - 1);
    end
  end

  // Shadow write, request and acceptance follow the token that ends the
  // interval, and only a halt, loss of signal or an unapplied pending commit
  // stops them
  generate
    if (COMMITS != 0) begin : g_commits
      always @* begin
        if (rst_n) begin
          assert (adp_shadow_wr == ref_write);
          assert (adp_commit == ref_request);
          assert (coef_adp_accept == ref_accept);
          assert (coef_pending == ref_pending);
          assert (u_dut.u_commit.adp_interval == interval);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Reachability
  // ==========================================================================
  reg applied_once;
  reg dropped_once;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_once <= 1'b0;
      dropped_once <= 1'b0;
    end else begin
      applied_once <= applied_once | ref_apply;
      dropped_once <= dropped_once | (ctl_halt_a && (|age_a));
    end
  end

  always @* begin
    cover (rst_n && applied_once && dropped_once && ref_apply);
    cover (rst_n && ref_accept && ref_apply_set);
    cover (rst_n && ref_request && ref_pending && !ing_valid_i1);
    cover (rst_n && write_due && ctl_halt_a);
  end

endmodule
