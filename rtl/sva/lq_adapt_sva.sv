// ============================================================================
// lq_adapt_sva.sv : ring, cadence, main tap and commit checks
// ============================================================================

module lq_adapt_sva #(
    parameter integer LANES = 160,
    parameter integer DFE   = 1
) (
    clk,
    rst_n,
    ctl_halt_a,
    ctl_halt_t,
    ctl_track,
    cfg_commit_intvl,
    coef_main_pos,
    coef_adp_accept,
    reg_shadow_wr,
    reg_shadow_idx,
    ing_valid_i2,
    dec_valid_e,
    adp_cold,
    adp_update_i2,
    adp_slot,
    adp_live_e,
    adp_tok_a_e1,
    adp_tok_t_e1,
    adp_slot_e1,
    adp_apply_e2,
    adp_tap_acc,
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
    adp_tim_dec_e1,
    ctl_run_a,
    ffe_ext,
    adp_window_e1,
    adp_mode_e2,
    coef_pending,
    ing_los,
    ing_valid_i1,
    cfg_adapt_seed,
    ctl_en_level,
    ing_cal_seed,
    ing_cal_ampl,
    adp_level_acc,
    adp_thr_acc
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam int DELAY     = (DFE != 0) ? LQ_ERR_DFE : LQ_ERR_FFE;
  localparam int SLOTS     = DELAY - 1;
  localparam int RING_AGE  = DELAY - 1;
  localparam int STRIDE    = LANES / LQ_ADAPT_LANES;
  localparam int SEL_W     = (STRIDE > 1) ? $clog2(STRIDE) : 1;
  localparam int SLOT_W    = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int TIM_X_W   = LQ_ADAPT_LANES * 2 * LQ_ADC_W;
  localparam int TIM_DEC_W = LQ_ADAPT_LANES * 2 * LQ_SYM_W;
  localparam int COUNT_W   = 32;
  localparam int WORDS_W   = 8;
  localparam int IDX_W     = 5;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  /* verilator lint_off SYNCASYNCNET */
  input logic clk;
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  input logic ctl_halt_a;
  input logic ctl_halt_t;
  input logic ctl_track;
  input logic [LQ_INTVL_W-1:0] cfg_commit_intvl;
  input logic [LQ_MAIN_W-1:0] coef_main_pos;
  input logic coef_adp_accept;
  input logic reg_shadow_wr;
  input logic [IDX_W-1:0] reg_shadow_idx;
  input logic ing_valid_i2;
  input logic dec_valid_e;

  input logic adp_cold;
  input logic adp_update_i2;
  input logic [SLOT_W-1:0] adp_slot;
  input logic adp_live_e;
  input logic adp_tok_a_e1;
  input logic adp_tok_t_e1;
  input logic [SLOT_W-1:0] adp_slot_e1;
  input logic adp_apply_e2;
  input logic [LQ_TAPS*LQ_ACC_W-1:0] adp_tap_acc;

  input logic [SEL_W-1:0] adp_sel_f1;
  input logic adp_shadow_wr;
  input logic [LQ_COEFS_W-1:0] adp_shadow_coefs;
  input logic [LQ_H1_W-1:0] adp_shadow_h1;
  input logic [LQ_THRS_W-1:0] adp_shadow_thr;
  input logic adp_commit;
  input logic adp_gate_en;
  input logic adp_gate_clear;
  input logic [LQ_LEVELS_W-1:0] adp_levels;
  input logic [COUNT_W-1:0] adp_update_count;
  input logic adp_acq_done;
  input logic adp_release;
  input logic adp_tim_valid_e1;
  input logic adp_tim_track_e1;
  input logic [TIM_X_W-1:0] adp_tim_x_e1;
  input logic [TIM_DEC_W-1:0] adp_tim_dec_e1;

  input logic ctl_run_a;
  input logic [(LANES+LQ_HIST)*LQ_ADC_W-1:0] ffe_ext;
  input logic [LQ_ADAPT_LANES*LQ_TAPS*LQ_ADC_W-1:0] adp_window_e1;
  input logic adp_mode_e2;
  input logic coef_pending;
  input logic ing_los;
  input logic ing_valid_i1;

  input logic cfg_adapt_seed;
  input logic ctl_en_level;
  input logic ing_cal_seed;
  input logic [LQ_CAL_AMPL_W-1:0] ing_cal_ampl;
  input logic [LQ_LEVELS*LQ_ACC_W-1:0] adp_level_acc;
  input logic [LQ_THR_N*LQ_ACC_W-1:0] adp_thr_acc;

  // ==========================================================================
  // Ring slots
  // ==========================================================================
  // Each written slot is followed with its own tokens and the halts. Entry s
  // was written s + 1 cycles ago, and the last entry is due for its read in
  // this cycle (t + D + 1) if a token of it is still alive.
  logic [RING_AGE-1:0] ring_a;
  logic [RING_AGE-1:0] ring_t;
  logic [  SLOT_W-1:0] ring_slot [RING_AGE];
  logic [   SLOTS-1:0] ring_busy;
  logic                ring_due;
  logic                ring_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_a <= '0;
      ring_t <= '0;
      for (int age = 0; age < RING_AGE; age++) begin
        ring_slot[age] <= '0;
      end
    end else begin
      ring_a[0]    <= adp_update_i2 && !ctl_halt_a;
      ring_t[0]    <= adp_update_i2 && !ctl_halt_t;
      ring_slot[0] <= adp_slot;
      for (int age = 1; age < RING_AGE; age++) begin
        ring_a[age]    <= ring_a[age-1] && !ctl_halt_a;
        ring_t[age]    <= ring_t[age-1] && !ctl_halt_t;
        ring_slot[age] <= ring_slot[age-1];
      end
    end
  end

  // Slots still needed after this cycle, the one due now excluded
  always_comb begin
    ring_busy = '0;
    for (int age = 0; age < RING_AGE - 1; age++) begin
      if ((ring_a[age] && !ctl_halt_a) || (ring_t[age] && !ctl_halt_t)) begin
        ring_busy[ring_slot[age]] = 1'b1;
      end
    end
  end

  assign ring_due  = ring_a[RING_AGE-1] || ring_t[RING_AGE-1];
  assign ring_read = adp_tok_a_e1 || adp_tok_t_e1;

  a_ring_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) adp_update_i2 |-> !ring_busy[adp_slot])
  else $error("ring slot %0d written while its word is still in flight", adp_slot);

  a_ring_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) adp_update_i2 |-> (adp_slot < SLOTS))
  else $error("ring slot %0d out of range", adp_slot);

  a_ring_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) ring_read == ring_due)
  else $error("ring read %0d where the written slots expect %0d", ring_read, ring_due);

  a_ring_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_read |-> (adp_slot_e1 == ring_slot[RING_AGE-1]))
  else $error("ring read slot %0d, written slot %0d", adp_slot_e1, ring_slot[RING_AGE-1]);

  // ==========================================================================
  // Update cadence
  // ==========================================================================
  // Words are counted here on their own, and in tracking an update word must
  // be a multiple of 64 words after the previous one.
  logic [LQ_TRACK_DIV_W-1:0] word_index;
  logic [       WORDS_W-1:0] words_since;
  logic                      track_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_index  <= '0;
      words_since <= '0;
      track_seen  <= 1'b0;
    end else begin
      if (ing_valid_i2) begin
        word_index <= word_index + 1'b1;
      end
      if (adp_update_i2 && ctl_track) begin
        words_since <= WORDS_W'(1);
        track_seen  <= 1'b1;
      end else if (ing_valid_i2 && (words_since != '1)) begin
        words_since <= words_since + 1'b1;
      end
    end
  end

  a_update_on_word :
  assert property (@(posedge clk) disable iff (!rst_n) adp_update_i2 |-> ing_valid_i2)
  else $error("update word selected without a valid word at I2");

  a_track_cadence :
  assert property (@(posedge clk) disable iff (!rst_n)
      (adp_update_i2 && ctl_track) |-> (word_index == '0))
  else $error("tracking update on word index %0d modulo 64", word_index);

  a_track_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (adp_update_i2 && ctl_track && track_seen) |-> (words_since >= LQ_TRACK_DIV))
  else $error("tracking updates %0d words apart", words_since);

  a_word_at_e :
  assert property (@(posedge clk) disable iff (!rst_n) adp_live_e |-> dec_valid_e)
  else $error("token at the decision stage without a valid word");

  // ==========================================================================
  // Pinned main tap
  // ==========================================================================
  logic [ LQ_ACC_W-1:0] main_acc;
  logic [ LQ_ACC_W-1:0] main_acc_last;
  logic [LQ_MAIN_W-1:0] main_pos_last;
  logic                 main_load_last;

  assign main_acc = adp_tap_acc[coef_main_pos*LQ_ACC_W+:LQ_ACC_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_acc_last  <= '0;
      main_pos_last  <= '0;
      main_load_last <= 1'b1;
    end else begin
      main_acc_last  <= main_acc;
      main_pos_last  <= coef_main_pos;
      main_load_last <= adp_cold || (reg_shadow_wr && (reg_shadow_idx == IDX_W'(coef_main_pos)));
    end
  end

  a_main_pinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((coef_main_pos == main_pos_last) && (main_acc != main_acc_last)) |-> main_load_last)
  else
    $error("main tap %0d accumulator changed without cold start or software write", coef_main_pos);

  // ==========================================================================
  // Commit requests
  // ==========================================================================
  // Applied tokens are counted from the token of the last issued request. A
  // request two cycles after its token must have at least COMMIT_INTVL of
  // them, the interval as held when that token was applied.
  logic [   COUNT_W-1:0] applied;
  logic [   COUNT_W-1:0] applied_at_commit;
  logic [   COUNT_W-1:0] applied_before;
  logic                  apply_last;
  logic [LQ_INTVL_W-1:0] intvl_last;
  logic [LQ_INTVL_W-1:0] intvl_token;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied           <= '0;
      applied_at_commit <= '0;
      apply_last        <= 1'b0;
      intvl_last        <= '0;
      intvl_token       <= '0;
    end else begin
      applied     <= applied + adp_apply_e2;
      apply_last  <= adp_apply_e2;
      intvl_last  <= cfg_commit_intvl;
      intvl_token <= intvl_last;
      if (adp_commit) begin
        applied_at_commit <= applied_before;
      end
    end
  end

  assign applied_before = applied - apply_last;

  a_write_after_token :
  assert property (@(posedge clk) disable iff (!rst_n) adp_shadow_wr |-> $past(adp_apply_e2))
  else $error("shadow write without a token applied in the cycle before");

  a_commit_after_token :
  assert property (@(posedge clk) disable iff (!rst_n) adp_commit |-> $past(adp_apply_e2, 2))
  else $error("commit request without a token applied two cycles before");

  a_commit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      adp_commit |-> ((intvl_token != '0) && ((applied_before - applied_at_commit) >= intvl_token)))
  else
    $error(
        "commit request after %0d applied tokens, interval %0d",
        applied_before - applied_at_commit,
        intvl_token
    );

  a_quiet_when_halted :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_halt_a |-> !(adp_shadow_wr || adp_commit))
  else $error("shadow write or commit request while adaptation is halted");

  a_accept_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) coef_adp_accept |-> adp_commit)
  else $error("commit accepted without a request");

  a_clear_with_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      adp_gate_clear |-> (coef_adp_accept && adp_gate_en))
  else $error("gate clear without an accepted gated commit");

  // ==========================================================================
  // Defined outputs
  // ==========================================================================
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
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
        adp_tim_valid_e1
      }
  ))
  else $error("adaptation output unknown after reset");

  a_token_known :
  assert property (@(posedge clk) disable iff (!rst_n) adp_tim_valid_e1 |-> !$isunknown(
      {adp_tim_track_e1, adp_tim_x_e1, adp_tim_dec_e1}
  ))
  else $error("timing token unknown");

  // ==========================================================================
  // Token accounting and commit chain
  // ==========================================================================
  // Every update word is followed here with its tokens, the window of its
  // first selected lane and its mode. A token must be applied at t + D + 2
  // unless a halt dropped it, and the applied count must balance the
  // created, dropped and in-flight tokens.
  localparam int WINDOW_W = LQ_TAPS * LQ_ADC_W;

  logic                token_pick;
  logic                token_new_a;
  logic                token_new_t;
  logic                token_apply;
  logic                token_timing;
  logic                token_read;
  logic [   SEL_W-1:0] token_rotation;
  logic [     DELAY:1] token_a;
  logic [     DELAY:1] token_t;
  logic [     DELAY:1] token_mode;
  logic [WINDOW_W-1:0] token_window    [1:DELAY];
  logic [ COUNT_W-1:0] token_created;
  logic [ COUNT_W-1:0] token_dropped;
  logic [ COUNT_W-1:0] token_in_flight;

  assign token_pick   = ing_valid_i2 && (!ctl_track || word_index == '0);
  assign token_new_a  = token_pick && !ctl_halt_a;
  assign token_new_t  = token_pick && !ctl_halt_t;
  assign token_apply  = token_a[DELAY] && !ctl_halt_a;
  assign token_timing = token_t[DELAY-1] && !ctl_halt_t;
  assign token_read   = token_a[DELAY-1] || token_t[DELAY-1];

  always_comb begin
    token_in_flight = '0;
    for (int age = 1; age <= DELAY; age++) begin
      token_in_flight = token_in_flight + COUNT_W'(token_a[age]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_rotation <= '0;
      token_a        <= '0;
      token_t        <= '0;
      token_created  <= '0;
      token_dropped  <= '0;
    end else begin
      if (token_new_a || token_new_t) begin
        token_rotation <= (token_rotation == SEL_W'(STRIDE - 1)) ? '0 : token_rotation + 1'b1;
      end
      token_a       <= {token_a[DELAY-1:1] & {(DELAY - 1) {!ctl_halt_a}}, token_new_a};
      token_t       <= {token_t[DELAY-1:1] & {(DELAY - 1) {!ctl_halt_t}}, token_new_t};
      token_created <= token_created + COUNT_W'(token_new_a);
      if (ctl_halt_a) begin
        token_dropped <= token_dropped + token_in_flight;
      end
    end
  end

  always_ff @(posedge clk) begin
    token_mode      <= {token_mode[DELAY-1:1], ctl_track};
    token_window[1] <= ffe_ext[token_rotation*LQ_ADC_W+:WINDOW_W];
    for (int age = 2; age <= DELAY; age++) begin
      token_window[age] <= token_window[age-1];
    end
  end

  a_token_applied_once :
  assert property (@(posedge clk) disable iff (!rst_n) adp_apply_e2 == token_apply)
  else $error("token applied %0d where the halts leave %0d", adp_apply_e2, token_apply);

  a_token_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      adp_update_count == token_created - token_dropped - token_in_flight)
  else
    $error(
        "%0d applied tokens, %0d created, %0d dropped, %0d in flight",
        adp_update_count,
        token_created,
        token_dropped,
        token_in_flight
    );

  a_token_timing :
  assert property (@(posedge clk) disable iff (!rst_n) adp_tim_valid_e1 == token_timing)
  else $error("timing token %0d where the halts leave %0d", adp_tim_valid_e1, token_timing);

  a_token_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_read |-> adp_window_e1[WINDOW_W-1:0] == token_window[DELAY-1])
  else $error("token read a window other than its own word's");

  a_token_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      (token_apply |-> adp_mode_e2 == token_mode[DELAY]) and
      (token_timing |-> adp_tim_track_e1 == token_mode[DELAY-1]))
  else $error("token applied with a mode other than its own");

  // Shadow write and request follow the token that ends the interval, and
  // a request is dropped only by loss of signal or an unapplied pending
  // commit.
  logic [LQ_INTVL_W-1:0] commit_interval;
  logic [  LQ_INTVL_W:0] commit_interval_next;
  logic                  commit_reach;
  logic                  commit_write_due;
  logic                  commit_request_due;

  assign commit_interval_next = {1'b0, commit_interval} + 1'b1;
  assign commit_reach = (cfg_commit_intvl != '0) &&
      (commit_interval_next >= {1'b0, cfg_commit_intvl});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_interval    <= '0;
      commit_write_due   <= 1'b0;
      commit_request_due <= 1'b0;
    end else begin
      if (!ctl_run_a || cfg_commit_intvl == '0) begin
        commit_interval <= '0;
      end else if (token_apply) begin
        commit_interval <= commit_reach ? '0 : commit_interval_next[LQ_INTVL_W-1:0];
      end
      commit_write_due   <= token_apply && commit_reach;
      commit_request_due <= commit_write_due;
    end
  end

  a_write_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      adp_shadow_wr == (commit_write_due && !ctl_halt_a))
  else $error("shadow write %0d against the commit interval", adp_shadow_wr);

  a_request_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) adp_shadow_wr |=> adp_commit || ctl_halt_a)
  else $error("commit request lost after the shadow write");

  a_request_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      adp_commit == (commit_request_due && !ctl_halt_a))
  else $error("commit request %0d against the commit interval", adp_commit);

  a_request_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      adp_commit |-> coef_adp_accept == (!ing_los && (!coef_pending || ing_valid_i1)))
  else $error("commit request accepted %0d against the pending commit", coef_adp_accept);

  // ==========================================================================
  // Seed from the measured amplitude
  // ==========================================================================
  // The levels move only by the cold start, the seed or an applied token,
  // and a seed loads the PAM4 levels and thresholds of the amplitude.
  function automatic logic [LQ_ACC_W-1:0] seed_value(input longint value);
    longint limited;
    limited = value > 511 ? 511 : (value < -512 ? -512 : value);
    return LQ_ACC_W'(limited * 4096);
  endfunction

  logic                            seed_due;
  longint                          seed_ampl;
  logic   [LQ_LEVELS*LQ_ACC_W-1:0] seed_levels;
  logic   [ LQ_THR_N*LQ_ACC_W-1:0] seed_thresholds;

  assign seed_due = ing_cal_seed && cfg_adapt_seed && !ctl_run_a;
  assign seed_ampl = longint'(ing_cal_ampl);
  assign seed_levels = {
    seed_value(3 * seed_ampl),
    seed_value(seed_ampl),
    seed_value(-seed_ampl),
    seed_value(-3 * seed_ampl)
  };
  assign seed_thresholds = {seed_value(2 * seed_ampl), seed_value(0), seed_value(-2 * seed_ampl)};

  a_level_source :
  assert property (@(posedge clk) disable iff (!rst_n) adp_level_acc != $past(
      adp_level_acc
  ) |-> $past(
      adp_cold || seed_due || (adp_apply_e2 && ctl_en_level)
  ))
  else $error("level accumulator changed without cold start, seed or token");

  a_seed_levels :
  assert property (@(posedge clk) disable iff (!rst_n) seed_due && !adp_cold |=>
      adp_level_acc == $past(
      seed_levels
  ))
  else $error("seed of amplitude %0d loaded wrong levels", $past(seed_ampl));

  genvar seed_thr;
  generate
    for (seed_thr = 0; seed_thr < LQ_THR_N; seed_thr = seed_thr + 1) begin : g_seed_thr
      a_seed_threshold :
      assert property (@(posedge clk) disable iff (!rst_n) seed_due && !adp_cold &&
          !(reg_shadow_wr && reg_shadow_idx == IDX_W'(16 + seed_thr)) |=>
          adp_thr_acc[seed_thr*LQ_ACC_W+:LQ_ACC_W] ==
          $past(
          seed_thresholds[seed_thr*LQ_ACC_W+:LQ_ACC_W]
      ))
      else $error("seed loaded a wrong threshold %0d", seed_thr);
    end
  endgenerate

endmodule
