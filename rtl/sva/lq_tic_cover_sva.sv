// ============================================================================
// lq_tic_cover_sva.sv : Lorca-TIC cover points of the test plan
// ============================================================================

// Every checker starts counting at its first reset, because a hit from the
// random power-up state would mean nothing. Each point is a single-cycle
// expression on the bound unit's own signals.

// ============================================================================
// Top: resets and stream
// ============================================================================
module lq_tic_top_cover #(
    parameter integer LANES   = 160,
    parameter integer SUBADCS = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               eng_rst_n,
    input logic               soft_reset,
    input logic               soft_reset_next,
    input logic [        1:0] seq_state,
    input logic               seq_sample,
    input logic               seq_commit,
    input logic [LANES*7-1:0] adc_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_tic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  bit   armed = 1'b0;

  logic full_scale;
  logic soft_reset_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b1;
  end

  always_comb begin
    full_scale = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (adc_data[lane*7+:7] == 7'h40 || adc_data[lane*7+:7] == 7'h3F) full_scale = 1'b1;
    end
  end

  assign soft_reset_write = eng_rst_n && !soft_reset && soft_reset_next;

  // Full-scale sample in a sampled word
  c_full_scale_sample :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed) seq_sample && full_scale);

  // Soft reset written during an update
  c_soft_reset_estimate :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      soft_reset_write && (seq_state == LQ_TIC_ST_ESTIMATE));

  // Soft reset asserting in the cycle the codes would move
  c_soft_reset_code_step :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) soft_reset_write && seq_commit);

`ifdef LQ_TIC_COVERAGE
  // The testbench writes the coverage data of the run when the model ends
  import "DPI-C" function void lq_tic_coverage_write();

  final lq_tic_coverage_write();
`endif

endmodule

// ============================================================================
// Sequencer: window state, phases, sampling and lock
// ============================================================================
module lq_tic_seq_cover #(
    parameter integer LANES   = 160,
    parameter integer SUBADCS = 16
) (
    clk,
    eng_rst_n,
    adc_valid,
    hold,
    cfg_run,
    seq_accept_prev,
    seq_state,
    seq_state_next,
    seq_phase,
    seq_phase_next,
    seq_timer,
    seq_win_count,
    seq_track,
    seq_win_decimate,
    seq_sample,
    seq_discard,
    seq_decide,
    seq_low_held,
    seq_applied,
    seq_int_lock
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_tic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int TIMER_DECIDE = LQ_TIC_UPD_LAT - 1;

  input logic clk;
  input logic eng_rst_n;
  input logic adc_valid;
  input logic hold;
  input logic cfg_run;
  input logic seq_accept_prev;
  input logic [1:0] seq_state;
  input logic [1:0] seq_state_next;
  input logic [2:0] seq_phase;
  input logic [2:0] seq_phase_next;
  input logic [LQ_TIC_TIMER_W-1:0] seq_timer;
  input logic [LQ_TIC_WINDOW_MAX-1:0] seq_win_count;
  input logic seq_track;
  input logic [LQ_TIC_DECIMATE_W-1:0] seq_win_decimate;
  input logic seq_sample;
  input logic seq_discard;
  input logic seq_decide;
  input logic seq_low_held;
  input logic seq_applied;
  input logic seq_int_lock;

  bit   armed = 1'b0;

  logic idle;
  logic settle;
  logic collect;
  logic estimate;

  always_ff @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) armed <= 1'b1;
  end

  assign idle     = (seq_state == LQ_TIC_ST_IDLE);
  assign settle   = (seq_state == LQ_TIC_ST_SETTLE);
  assign collect  = (seq_state == LQ_TIC_ST_COLLECT);
  assign estimate = (seq_state == LQ_TIC_ST_ESTIMATE);

  // Window state transitions
  c_idle_to_settle :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      idle && (seq_state_next == LQ_TIC_ST_SETTLE));

  c_settle_to_collect :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      settle && (seq_state_next == LQ_TIC_ST_COLLECT));

  c_collect_to_estimate :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      collect && (seq_state_next == LQ_TIC_ST_ESTIMATE));

  c_estimate_to_settle :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      estimate && !hold && (seq_state_next == LQ_TIC_ST_SETTLE));

  c_collect_to_settle_hold :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      collect && (seq_state_next == LQ_TIC_ST_SETTLE));

  c_estimate_to_settle_hold :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      estimate && hold && (seq_state_next == LQ_TIC_ST_SETTLE));

  c_settle_to_idle :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      settle && (seq_state_next == LQ_TIC_ST_IDLE));

  c_collect_to_idle :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      collect && (seq_state_next == LQ_TIC_ST_IDLE));

  c_estimate_to_idle :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      estimate && (seq_state_next == LQ_TIC_ST_IDLE));

  // Updates applied in each phase
  c_phase_offset :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      seq_applied && (seq_phase == LQ_TIC_PH_OFFSET));

  c_phase_gain :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      seq_applied && (seq_phase == LQ_TIC_PH_GAIN));

  c_phase_skew :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      seq_applied && (seq_phase == LQ_TIC_PH_SKEW));

  c_phase_track :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      seq_applied && (seq_phase == LQ_TIC_PH_TRACK));

  c_phase_manual :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      seq_applied && (seq_phase == LQ_TIC_PH_MANUAL));

  // Start past a phase of 0 windows
  c_phase_skipped :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      idle && (seq_phase_next != LQ_TIC_PH_IDLE) && (seq_phase_next != LQ_TIC_PH_OFFSET) &&
      (seq_phase_next != LQ_TIC_PH_MANUAL));

  // Sampling
  c_decimated_sample :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      seq_sample && seq_track && (seq_win_decimate > 1));

  c_valid_gap_window :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      collect && cfg_run && !hold && adc_valid && !seq_accept_prev && (seq_win_count != '0));

  // Discarded windows and cancelled updates
  c_discard_hold :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed) seq_discard && hold);

  c_discard_run :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed) seq_discard && !cfg_run);

  c_cancel_hold :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      estimate && (int'(seq_timer) <= TIMER_DECIDE) && hold && cfg_run);

  c_cancel_run :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed)
      estimate && (int'(seq_timer) <= TIMER_DECIDE) && !cfg_run);

  // Low-signal window and lock
  c_low_signal_window :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed) seq_decide && seq_low_held);

  c_lock_rise :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed) seq_int_lock);

endmodule

// ============================================================================
// Loops: rails
// ============================================================================
module lq_tic_loop_cover (
    input logic       clk,
    input logic       eng_rst_n,
    input logic [2:0] loop_rail
);

  bit armed = 1'b0;

  always_ff @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) armed <= 1'b1;
  end

  // Each rail
  c_rail_offset :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed) loop_rail[0]);

  c_rail_gain :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed) loop_rail[1]);

  c_rail_skew :
  cover property (@(posedge clk) disable iff (!eng_rst_n || !armed) loop_rail[2]);

endmodule

// ============================================================================
// Register file: code writes and interrupts
// ============================================================================
module lq_tic_regs_cover (
    input logic clk,
    input logic rst_n,
    input logic apb_access,
    input logic pwrite,
    input logic pslverr,
    input logic hit_code,
    input logic [5:0] int_set,
    input logic [5:0] int_clear
);

  bit armed = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Code writes
  c_code_write_accepted :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      apb_access && pwrite && hit_code && !pslverr);

  c_code_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      apb_access && pwrite && hit_code && pslverr);

  // W1C clear meeting a hardware set of the same bit
  c_w1c_meets_set :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) |(int_set & int_clear));

endmodule
