// ============================================================================
// lq_cover_sva.sv : cover points of the test plan
// ============================================================================

// Every checker starts counting at the first reset, because a cover hit from
// the random state before it would mean nothing.

// ============================================================================
// Register file
// ============================================================================
module lq_regs_cover (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic        pslverr,
    input logic        dp_rst_active,
    input logic        ing_cal_busy,
    input logic        coef_pending,
    input logic        ing_los_set,
    input logic        ing_los_clear,
    input logic        ing_sat_event,
    input logic        ing_cal_done,
    input logic        tim_rail_event,
    input logic        seq_done_event,
    input logic        prbs_err_event
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [11:0] TRIM_LAST = LQ_REG_TRIM0 + 12'h00C;
  localparam logic [11:0] SHADOW_LAST = LQ_REG_SHADOW_T0 + 12'h008;

  bit                  armed = 1'b0;

  logic                write_access;
  logic                refused_write;
  logic                hit_trim;
  logic                hit_shadow;
  logic                hit_cmd;
  logic [LQ_IRQ_N-1:0] irq_events;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b1;
  end

  assign write_access                  = psel && penable && pready && pwrite;
  assign refused_write                 = write_access && pslverr;
  assign hit_trim                      = (paddr >= LQ_REG_TRIM0) && (paddr <= TRIM_LAST);
  assign hit_shadow                    = (paddr >= LQ_REG_SHADOW_C0) && (paddr <= SHADOW_LAST);
  assign hit_cmd                       = (paddr == LQ_REG_CMD);

  assign irq_events[LQ_IRQ_LOS_SET]    = ing_los_set;
  assign irq_events[LQ_IRQ_LOS_CLEAR]  = ing_los_clear;
  assign irq_events[LQ_IRQ_SAT]        = ing_sat_event;
  assign irq_events[LQ_IRQ_CAL_DONE]   = ing_cal_done;
  assign irq_events[LQ_IRQ_PHASE_RAIL] = tim_rail_event;
  assign irq_events[LQ_IRQ_SEQ_DONE]   = seq_done_event;
  assign irq_events[LQ_IRQ_PRBS_ERR]   = prbs_err_event;

  // Interrupt status
  c_irq_clear_at_set :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      write_access && (paddr == LQ_REG_IRQ_STATUS) && |(pwdata[LQ_IRQ_N-1:0] & irq_events));

  // Refused writes
  c_trim_refused_busy :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      refused_write && hit_trim && ing_cal_busy && !dp_rst_active);

  c_cal_start_refused_busy :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      refused_write && hit_cmd && pwdata[LQ_CMD_CAL_START] && ing_cal_busy && !dp_rst_active);

  c_shadow_refused_pending :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      refused_write && hit_shadow && coef_pending && !dp_rst_active);

  c_dp_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      refused_write && (hit_trim || hit_shadow || hit_cmd) && dp_rst_active);

  // Soft reset release
  c_access_after_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      dp_rst_active ##1 psel && !dp_rst_active);

endmodule

// ============================================================================
// Ingress
// ============================================================================
module lq_ingress_cover #(
    parameter integer LANES = 160
) (
    input logic               clk,
    input logic               rst_n,
    input logic               adc_valid,
    input logic [LANES*7-1:0] adc_data,
    input logic               ing_valid_i1,
    input logic [        3:0] ing_phase_i1,
    input logic [      111:0] ing_trim,
    input logic               reg_sat_clear,
    input logic               ing_sat_event,
    input logic               ing_los_set,
    input logic               ing_los_clear
);

  bit                 armed = 1'b0;

  logic [LANES*7-1:0] raw_i1;
  logic [  LANES-1:0] over_high;
  logic [  LANES-1:0] over_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (adc_valid) raw_i1 <= adc_data;
  end

  // Trimmed sample out of range
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      int sub;
      int difference;
      sub             = (int'(ing_phase_i1) + lane) % 16;
      difference      = int'($signed(raw_i1[lane*7+:7])) - int'($signed(ing_trim[sub*7+:7]));
      over_high[lane] = difference > 63;
      over_low[lane]  = difference < -64;
    end
  end

  c_trim_sat_high :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) ing_valid_i1 && |over_high);

  c_trim_sat_low :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) ing_valid_i1 && |over_low);

  // Loss of signal at a window end
  c_los_rise :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) ing_los_set);

  c_los_fall :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) ing_los_clear);

  // A clear in the cycle a saturated word is counted wins over the word
  c_sat_clear_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) reg_sat_clear ##1 ing_sat_event);

endmodule

// ============================================================================
// Coefficient sets
// ============================================================================
module lq_coef_cover (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] cfg_gate_thresh,
    input logic         cfg_gate_en,
    input logic         reg_commit,
    input logic         adp_gate_en,
    input logic         ing_los,
    input logic         ing_valid_i1,
    input logic [134:0] coef_shadow_coefs,
    input logic [ 14:0] coef_shadow_gated,
    input logic [  1:0] coef_tag,
    input logic         coef_pending,
    input logic [  2:0] coef_main_pos,
    input logic         coef_adp_accept
);

  bit          armed = 1'b0;

  logic        los_last;
  logic        applied;
  logic        applied_last_word;
  logic        evaluated;
  logic [14:0] below;
  logic [14:0] equal;
  logic [14:0] main_tap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed             <= 1'b1;
      los_last          <= 1'b0;
      applied_last_word <= 1'b0;
    end else begin
      los_last <= ing_los;
      if (ing_valid_i1) applied_last_word <= applied;
    end
  end

  assign applied   = coef_pending && ing_valid_i1;
  assign evaluated = reg_commit ? cfg_gate_en : (coef_adp_accept && adp_gate_en);

  // Tap magnitudes against the gate threshold
  always_comb begin
    for (int tap = 0; tap < 15; tap++) begin
      int value;
      int magnitude;
      value         = int'($signed(coef_shadow_coefs[tap*9+:9]));
      magnitude     = (value < 0) ? -value : value;
      below[tap]    = magnitude < int'(cfg_gate_thresh);
      equal[tap]    = magnitude == int'(cfg_gate_thresh);
      main_tap[tap] = int'(coef_main_pos) == tap;
    end
  end

  // Commits and tags
  c_commit_next_word :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) reg_commit ##1 applied);

  // Valid gaps may lie between the two words
  c_commit_consecutive_words :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) applied && applied_last_word);

  c_tag_wrap :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) coef_tag == 2'd3 ##1 coef_tag == 2'd0);

  // Loss of signal
  c_commit_los_rise :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) reg_commit && ing_los && !los_last);

  c_commit_during_los :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) reg_commit && ing_los && los_last);

  // Gate evaluation
  c_gate_below :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      evaluated && |(below & ~main_tap & ~coef_shadow_gated));

  c_gate_equal :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      evaluated && |(equal & ~main_tap & ~coef_shadow_gated));

  c_main_below :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) evaluated && |(below & main_tap));

  // Main tap positions
  c_main_pos_1 :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) ing_valid_i1 && coef_main_pos == 3'd1);

  c_main_pos_2 :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) ing_valid_i1 && coef_main_pos == 3'd2);

  c_main_pos_3 :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) ing_valid_i1 && coef_main_pos == 3'd3);

  c_main_pos_4 :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) ing_valid_i1 && coef_main_pos == 3'd4);

endmodule

// ============================================================================
// FFE
// ============================================================================
module lq_ffe_cover #(
    parameter integer LANES = 160
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ing_valid_i2,
    input logic [(LANES+14)*7-1:0] ffe_ext,
    input logic                    ffe_valid_f1,
    input logic [    LANES*10-1:0] ffe_z_f1
);

  bit                  armed = 1'b0;

  logic [LANES+14-1:0] full_scale;
  logic [   LANES-1:0] z_low;
  logic [   LANES-1:0] z_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b1;
  end

  always_comb begin
    for (int sample = 0; sample < LANES + 14; sample ++) begin
      full_scale[sample] = (ffe_ext[sample*7+:7] == 7'h40) || (ffe_ext[sample*7+:7] == 7'h3F);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      z_low[lane]  = ffe_z_f1[lane*10+:10] == 10'h200;
      z_high[lane] = ffe_z_f1[lane*10+:10] == 10'h1FF;
    end
  end

  // Every tap of every lane at a full-scale code
  c_full_scale_every_tap :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) ing_valid_i2 && &full_scale);

  c_z_low_rail :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) ffe_valid_f1 && |z_low);

  c_z_high_rail :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) ffe_valid_f1 && |z_high);

endmodule

// ============================================================================
// DFE
// ============================================================================
module lq_dfe_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       dfe_valid_d4,
    input logic [1:0] dfe_carry_d4
);

  bit         armed = 1'b0;

  logic       valid_last;
  logic [1:0] carry_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed      <= 1'b1;
      valid_last <= 1'b0;
      carry_last <= '0;
    end else begin
      valid_last <= dfe_valid_d4;
      carry_last <= dfe_carry_d4;
    end
  end

  // Last-lane decision of a word differs from that of the word before
  c_carry_flip :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      dfe_valid_d4 && valid_last && (dfe_carry_d4 != carry_last));

endmodule

// ============================================================================
// Adaptation
// ============================================================================
module lq_adapt_cover (
    input logic         clk,
    input logic         rst_n,
    input logic         ing_valid_i2,
    input logic         adp_apply_e2,
    input logic         coef_adp_accept,
    input logic [  2:0] coef_main_pos,
    input logic [329:0] adp_tap_acc
);

  bit          armed = 1'b0;

  logic        token_e3;
  logic        token_e4;
  logic        token_committed;
  logic [14:0] adapted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed           <= 1'b1;
      token_e3        <= 1'b0;
      token_e4        <= 1'b0;
      token_committed <= 1'b0;
    end else begin
      token_e3 <= adp_apply_e2;
      token_e4 <= token_e3;
      if (token_e4) token_committed <= coef_adp_accept;
    end
  end

  always_comb begin
    for (int tap = 0; tap < 15; tap++) begin
      adapted[tap] = (int'(coef_main_pos) != tap) && (adp_tap_acc[tap*22+:22] != '0);
    end
  end

  // Commit requests leave two cycles after their token
  c_commit_every_update :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      token_e4 && coef_adp_accept && token_committed);

  // Reset under traffic, so no disable on reset
  c_reset_adapted :
  cover property (@(posedge clk) disable iff (!armed) rst_n && ing_valid_i2 && |adapted ##1 !rst_n);

endmodule

// ============================================================================
// Timing recovery
// ============================================================================
module lq_timing_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [6:0] phase_code
);

  bit armed = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b1;
  end

  c_phase_held_low :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) phase_code == 7'd0 ##1 phase_code == 7'd0);

  c_phase_held_high :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      phase_code == 7'd127 ##1 phase_code == 7'd127);

endmodule

// ============================================================================
// Sequencer
// ============================================================================
module lq_seq_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       ing_los,
    input logic [2:0] seq_step,
    input logic       seq_frozen
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  bit armed = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b1;
  end

  c_restart_offset :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      seq_frozen && !ing_los ##1 !seq_frozen && seq_step == LQ_SEQ_OFFSET);

  c_restart_timing :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      seq_frozen && !ing_los ##1 !seq_frozen && seq_step == LQ_SEQ_TIMING);

endmodule

// ============================================================================
// PRBS checker
// ============================================================================
module lq_prbs_cover #(
    parameter integer LANES = 160
) (
    input logic               clk,
    input logic               rst_n,
    input logic               out_valid,
    input logic               prbs_lock,
    input logic [LANES*2-1:0] prbs_check
);

  bit armed = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b1;
  end

  c_prbs_error_last_lane :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      out_valid && prbs_lock && |prbs_check[LANES*2-1-:2]);

endmodule

// ============================================================================
// Core
// ============================================================================
module lq_core_cover #(
    parameter integer DFE = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        core_rst_n,
    input logic        core_dp_rst_n,
    input logic        reg_ctrl_dp_reset,
    input logic        psel,
    input logic        penable,
    input logic        pready,
    input logic        adc_valid,
    input logic        ing_los_set,
    input logic        adp_request,
    input logic        adp_gate_clear,
    input logic        adp_gate_en,
    input logic        coef_adp_accept,
    input logic [14:0] coef_shadow_gated,
    input logic [ 2:0] seq_step
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GAP = ((DFE != 0) ? LQ_LAT_DFE : LQ_LAT_FFE) + 1;

  bit          armed = 1'b0;

  logic        release_open;
  logic [14:0] released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Taps gated when a release starts, until the next gated commit
  always_ff @(posedge clk or negedge core_dp_rst_n) begin
    if (!core_dp_rst_n) begin
      release_open <= 1'b0;
      released     <= '0;
    end else if (adp_gate_clear) begin
      release_open <= 1'b1;
      released     <= coef_shadow_gated;
    end else if (coef_adp_accept && adp_gate_en) begin
      release_open <= 1'b0;
    end
  end

  // Hard reset
  c_access_wait_reset :
  cover property (@(posedge clk) disable iff (!armed) psel && penable && !rst_n);

  c_access_after_reset :
  cover property (@(posedge clk) disable iff (!armed) !pready ##1 psel && pready);

  // Valid gaps
  c_gap_one_cycle :
  cover property (@(posedge clk) disable iff (!core_dp_rst_n || !armed)
      adc_valid ##1 !adc_valid ##1 adc_valid);

  c_gap_over_latency :
  cover property (@(posedge clk) disable iff (!core_dp_rst_n || !armed)
      adc_valid ##1 !adc_valid [* GAP] ##1 adc_valid);

  // Adaptation commit request dropped by loss of signal
  c_adapt_commit_los_rise :
  cover property (@(posedge clk) disable iff (!core_dp_rst_n || !armed) adp_request && ing_los_set);

  // A released tap stays ungated at the first gated commit after the release
  c_gate_release_return :
  cover property (@(posedge clk) disable iff (!core_dp_rst_n || !armed)
      release_open && coef_adp_accept && adp_gate_en ##1 |(released & ~coef_shadow_gated));

  // Soft reset while tracking
  c_soft_reset_track :
  cover property (@(posedge clk) disable iff (!armed)
      seq_step == LQ_SEQ_TRACK && core_dp_rst_n && !reg_ctrl_dp_reset ##1
      reg_ctrl_dp_reset && core_rst_n);

endmodule
