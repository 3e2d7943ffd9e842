// ============================================================================
// lq_tic_seq_formal.sv : sampling only after the settle count
// ============================================================================

module lq_tic_seq_formal #(
    parameter integer LANES   = 8,
    parameter integer SUBADCS = 4
) (
    clk,
    adc_valid,
    hold,
    cfg_run,
    cfg_manual,
    cfg_loops,
    cfg_manual_track,
    cfg_window,
    cfg_decimate,
    cfg_settle,
    cfg_phase_windows,
    cfg_lock_windows,
    est_valid,
    est_low_signal,
    loop_wide_move
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_tic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PW_W = 3 * LQ_TIC_PHASE_WIN_W;

  input clk;
  input adc_valid;
  input hold;
  input cfg_run;
  input cfg_manual;
  input [LQ_TIC_TRIMS-1:0] cfg_loops;
  input cfg_manual_track;
  input [LQ_TIC_WINDOW_W-1:0] cfg_window;
  input [LQ_TIC_DECIMATE_W-1:0] cfg_decimate;
  input [LQ_TIC_SETTLE_W-1:0] cfg_settle;
  input [PW_W-1:0] cfg_phase_windows;
  input [LQ_TIC_LOCK_W-1:0] cfg_lock_windows;
  input est_valid;
  input est_low_signal;
  input loop_wide_move;

  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  wire rst_n = ~init;

  // ==========================================================================
  // Register rules
  // ==========================================================================
  // SETTLE and the loop settings only change while RUN is 0, and WINDOW and
  // DECIMATE keep their legal ranges.
  reg [LQ_TIC_SETTLE_W-1:0] settle_held;
  reg run_held;
  always @(posedge clk) begin
    settle_held <= cfg_settle;
    run_held    <= cfg_run;
  end

  always @* begin
    assume (cfg_window >= LQ_TIC_WINDOW_MIN && cfg_window <= LQ_TIC_WINDOW_MAX);
    assume (cfg_decimate != {LQ_TIC_DECIMATE_W{1'b0}});
    assume (cfg_lock_windows != {LQ_TIC_LOCK_W{1'b0}});
    if (!init && run_held && cfg_run) assume (cfg_settle == settle_held);
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  wire                       seq_sample;
  wire                       seq_last;
  wire                       seq_discard;
  wire [LQ_TIC_WINDOW_W-1:0] seq_win_log;
  wire [   LQ_TIC_TRIMS-1:0] seq_loops;
  wire                       seq_track;
  wire                       seq_commit;
  wire [                1:0] seq_state;
  wire [                2:0] seq_phase;
  wire                       seq_lock;
  wire                       seq_low_signal;
  wire [ LQ_TIC_COUNT_W-1:0] seq_snapshots;
  wire [ LQ_TIC_COUNT_W-1:0] seq_updates;
  wire                       seq_int_track;
  wire                       seq_int_lock;
  wire                       seq_int_low_signal;

  lq_tic_seq #(
      .LANES  (LANES),
      .SUBADCS(SUBADCS)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .adc_valid         (adc_valid),
      .hold              (hold),
      .cfg_run           (cfg_run),
      .cfg_manual        (cfg_manual),
      .cfg_loops         (cfg_loops),
      .cfg_manual_track  (cfg_manual_track),
      .cfg_window        (cfg_window),
      .cfg_decimate      (cfg_decimate),
      .cfg_settle        (cfg_settle),
      .cfg_phase_windows (cfg_phase_windows),
      .cfg_lock_windows  (cfg_lock_windows),
      .est_valid         (est_valid),
      .est_low_signal    (est_low_signal),
      .loop_wide_move    (loop_wide_move),
      .seq_sample        (seq_sample),
      .seq_last          (seq_last),
      .seq_discard       (seq_discard),
      .seq_win_log       (seq_win_log),
      .seq_loops         (seq_loops),
      .seq_track         (seq_track),
      .seq_commit        (seq_commit),
      .seq_state         (seq_state),
      .seq_phase         (seq_phase),
      .seq_lock          (seq_lock),
      .seq_low_signal    (seq_low_signal),
      .seq_snapshots     (seq_snapshots),
      .seq_updates       (seq_updates),
      .seq_int_track     (seq_int_track),
      .seq_int_lock      (seq_int_lock),
      .seq_int_low_signal(seq_int_low_signal)
  );

  // ==========================================================================
  // Reference settle count
  // ==========================================================================
  // Counts the words accepted with hold at 0 since the codes last moved,
  // since hold and since the loops last ran. Codes move in the cycle after
  // the commit, and words from the cycle after that count. Code writes need
  // RUN at 0, so they restart the count too.
  reg [LQ_TIC_SETTLE_W:0] settled;
  reg commit_d;
  reg settle_seen;
  always @(posedge clk) begin
    if (init) begin
      settled     <= {(LQ_TIC_SETTLE_W + 1) {1'b0}};
      commit_d    <= 1'b0;
      settle_seen <= 1'b0;
    end else begin
      commit_d <= seq_commit;
      if (!cfg_run || hold || seq_commit || commit_d) begin
        settled <= {(LQ_TIC_SETTLE_W + 1) {1'b0}};
      end else if (adc_valid && !settled[LQ_TIC_SETTLE_W]) begin
        settled <= settled + 1'b1;
      end
      // A window starts only from the settle state
      if (seq_state == LQ_TIC_ST_SETTLE) settle_seen <= 1'b1;
    end
  end

  // ==========================================================================
  // Claims
  // ==========================================================================
  // Every sampled word lies in COLLECT, after at least SETTLE words since the
  // last code change, hold or stop, and a discard or the window's last word
  // only comes with a window in progress.
  always @(posedge clk) begin
    if (!init) begin
      if (seq_sample) begin
        assert (seq_state == LQ_TIC_ST_COLLECT);
        assert (settled >= {1'b0, cfg_settle});
        assert (!hold && cfg_run && adc_valid);
      end
      if (seq_commit) assert (seq_state == LQ_TIC_ST_ESTIMATE && !hold && cfg_run);
      if (seq_state == LQ_TIC_ST_COLLECT) assert (settle_seen);
    end
  end

  // Lemmas that make the claims inductive: the reference count is never
  // below the unit's own settle count, and stays at SETTLE or above from the
  // window's start to the update decision.
  always @(posedge clk) begin
    if (!init) begin
      if (seq_state == LQ_TIC_ST_SETTLE) assert (settled >= {1'b0, u_seq.seq_settle_count});
      if (seq_state == LQ_TIC_ST_COLLECT && cfg_run) assert (settled >= {1'b0, cfg_settle});
      if (seq_state == LQ_TIC_ST_ESTIMATE && cfg_run && u_seq.seq_timer < u_seq.TIMER_LAST)
        assert (settled >= {1'b0, cfg_settle});
      if (seq_state == LQ_TIC_ST_ESTIMATE) assert (u_seq.seq_timer >= 1 && u_seq.seq_timer <= u_seq.TIMER_LAST);
      if (commit_d) assert (seq_state == LQ_TIC_ST_ESTIMATE || seq_state == LQ_TIC_ST_SETTLE ||
                            seq_state == LQ_TIC_ST_IDLE);
    end
  end

endmodule
