// ============================================================================
// lq_tic_seq.v : Lorca-TIC window state, phases and counts
// ============================================================================

module lq_tic_seq #(
    parameter integer LANES   = 160,
    parameter integer SUBADCS = 16
) (
    clk,
    rst_n,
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
    loop_wide_move,
    seq_sample,
    seq_last,
    seq_discard,
    seq_win_log,
    seq_loops,
    seq_track,
    seq_commit,
    seq_state,
    seq_phase,
    seq_lock,
    seq_low_signal,
    seq_snapshots,
    seq_updates,
    seq_int_track,
    seq_int_lock,
    seq_int_low_signal
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_tic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer WIN_COUNT_W = LQ_TIC_WINDOW_MAX;
  localparam integer PW_W        = 3 * LQ_TIC_PHASE_WIN_W;

  localparam [LQ_TIC_TIMER_W-1:0]    TIMER_DECIDE = LQ_TIC_UPD_LAT[LQ_TIC_TIMER_W-1:0] - 1'b1;
  localparam [LQ_TIC_TIMER_W-1:0]    TIMER_LAST   = LQ_TIC_UPD_LAT[LQ_TIC_TIMER_W-1:0];
  localparam [LQ_TIC_SETTLE_W-1:0]   SETTLE_MAX   = {LQ_TIC_SETTLE_W{1'b1}};
  localparam [LQ_TIC_LOCK_W-1:0]     LOCK_MAX     = {LQ_TIC_LOCK_W{1'b1}};
  localparam [LQ_TIC_TRIMS-1:0]      LOOPS_OFFSET = 3'b001;
  localparam [LQ_TIC_TRIMS-1:0]      LOOPS_GAIN   = 3'b011;
  localparam [LQ_TIC_TRIMS-1:0]      LOOPS_ALL    = 3'b111;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // Stream, already gated by the engine reset
  input wire adc_valid;
  input wire hold;

  // Settings
  input wire cfg_run;
  input wire cfg_manual;
  input wire [LQ_TIC_TRIMS-1:0] cfg_loops;
  input wire cfg_manual_track;
  input wire [LQ_TIC_WINDOW_W-1:0] cfg_window;
  input wire [LQ_TIC_DECIMATE_W-1:0] cfg_decimate;
  input wire [LQ_TIC_SETTLE_W-1:0] cfg_settle;
  input wire [PW_W-1:0] cfg_phase_windows;
  input wire [LQ_TIC_LOCK_W-1:0] cfg_lock_windows;

  // Estimation and loops
  input wire est_valid;
  input wire est_low_signal;
  input wire loop_wide_move;

  // Sampling
  output wire seq_sample;
  output wire seq_last;
  output wire seq_discard;
  output wire [LQ_TIC_WINDOW_W-1:0] seq_win_log;

  // Window settings and update strobe
  output wire [LQ_TIC_TRIMS-1:0] seq_loops;
  output wire seq_track;
  output wire seq_commit;

  // Status and counts
  output reg [1:0] seq_state;
  output reg [2:0] seq_phase;
  output wire seq_lock;
  output reg seq_low_signal;
  output reg [LQ_TIC_COUNT_W-1:0] seq_snapshots;
  output reg [LQ_TIC_COUNT_W-1:0] seq_updates;

  // Interrupt events
  output wire seq_int_track;
  output wire seq_int_lock;
  output wire seq_int_low_signal;

  // ==========================================================================
  // Eligibility
  // ==========================================================================
  reg seq_accept_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_accept_prev <= 1'b0;
    end else begin
      seq_accept_prev <= adc_valid;
    end
  end

  wire                         seq_eligible = adc_valid & seq_accept_prev & ~hold;

  // ==========================================================================
  // Window settings
  // ==========================================================================
  // The settings are taken as held in the first cycle of COLLECT, so that
  // cycle uses the registers directly and the copies hold them afterwards.
  reg                          seq_win_first;
  reg  [  LQ_TIC_WINDOW_W-1:0] seq_win_log_held;
  reg  [LQ_TIC_DECIMATE_W-1:0] seq_win_decimate_held;
  reg                          seq_win_track_held;
  reg  [     LQ_TIC_TRIMS-1:0] seq_win_loops_held;

  wire                         seq_phase_track = (seq_phase == LQ_TIC_PH_TRACK);
  wire                         seq_track_live = cfg_manual ? cfg_manual_track : seq_phase_track;
  reg  [     LQ_TIC_TRIMS-1:0] seq_loops_live;

  always @* begin
    case (seq_phase)
      LQ_TIC_PH_OFFSET: seq_loops_live = LOOPS_OFFSET;
      LQ_TIC_PH_GAIN:   seq_loops_live = LOOPS_GAIN;
      LQ_TIC_PH_SKEW:   seq_loops_live = LOOPS_ALL;
      LQ_TIC_PH_TRACK:  seq_loops_live = LOOPS_ALL;
      default:          seq_loops_live = cfg_loops;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_win_log_held      <= {LQ_TIC_WINDOW_W{1'b0}};
      seq_win_decimate_held <= {LQ_TIC_DECIMATE_W{1'b0}};
      seq_win_track_held    <= 1'b0;
      seq_win_loops_held    <= {LQ_TIC_TRIMS{1'b0}};
    end else if (seq_win_first) begin
      seq_win_log_held      <= cfg_window;
      seq_win_decimate_held <= cfg_decimate;
      seq_win_track_held    <= seq_track_live;
      seq_win_loops_held    <= seq_loops_live;
    end
  end

  wire [LQ_TIC_DECIMATE_W-1:0] seq_win_decimate;

  assign seq_win_log      = seq_win_first ? cfg_window : seq_win_log_held;
  assign seq_win_decimate = seq_win_first ? cfg_decimate : seq_win_decimate_held;
  assign seq_track        = seq_win_first ? seq_track_live : seq_win_track_held;
  assign seq_loops        = seq_win_first ? seq_loops_live : seq_win_loops_held;

  // ==========================================================================
  // Sampling and decimation
  // ==========================================================================
  reg [WIN_COUNT_W-1:0] seq_win_count;
  reg [LQ_TIC_DECIMATE_W-1:0] seq_dec_count;

  wire seq_collect = (seq_state == LQ_TIC_ST_COLLECT);
  wire seq_dec_due = ~seq_track | (seq_dec_count == seq_win_decimate - 1'b1);
  wire [WIN_COUNT_W-1:0] seq_win_last_count = ~({WIN_COUNT_W{1'b1}} << seq_win_log);

  assign seq_sample  = seq_eligible & seq_collect & cfg_run & seq_dec_due;
  assign seq_last    = seq_sample & (seq_win_count == seq_win_last_count);

  // A window with no sampled word has nothing to drop, and the last word of
  // the window before may still be in the statistics pipeline.
  assign seq_discard = seq_collect & (hold | ~cfg_run) & (seq_win_count != {WIN_COUNT_W{1'b0}});

  // ==========================================================================
  // Window state
  // ==========================================================================
  reg [LQ_TIC_SETTLE_W-1:0] seq_settle_count;
  reg [LQ_TIC_TIMER_W-1:0] seq_timer;

  wire [LQ_TIC_SETTLE_W:0] seq_settle_sum = {1'b0, seq_settle_count} + adc_valid;
  wire seq_settle_done = (seq_settle_sum >= {1'b0, cfg_settle});
  wire [       LQ_TIC_SETTLE_W-1:0] seq_settle_next = seq_settle_sum[LQ_TIC_SETTLE_W] ?
      SETTLE_MAX : seq_settle_sum[LQ_TIC_SETTLE_W-1:0];

  reg [1:0] seq_state_next;

  always @* begin
    seq_state_next = seq_state;
    if (!cfg_run) begin
      seq_state_next = LQ_TIC_ST_IDLE;
    end else if (hold) begin
      seq_state_next = LQ_TIC_ST_SETTLE;
    end else begin
      case (seq_state)
        LQ_TIC_ST_IDLE:    seq_state_next = LQ_TIC_ST_SETTLE;
        LQ_TIC_ST_SETTLE:  if (seq_settle_done) seq_state_next = LQ_TIC_ST_COLLECT;
        LQ_TIC_ST_COLLECT: if (seq_last) seq_state_next = LQ_TIC_ST_ESTIMATE;
        default:           if (seq_timer == TIMER_LAST) seq_state_next = LQ_TIC_ST_SETTLE;
      endcase
    end
  end

  wire seq_enter_settle = (seq_state_next == LQ_TIC_ST_SETTLE) & (seq_state != LQ_TIC_ST_SETTLE);
  wire seq_win_start = (seq_state_next == LQ_TIC_ST_COLLECT) & ~seq_collect;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state        <= LQ_TIC_ST_IDLE;
      seq_settle_count <= {LQ_TIC_SETTLE_W{1'b0}};
      seq_timer        <= {LQ_TIC_TIMER_W{1'b0}};
      seq_win_first    <= 1'b0;
    end else begin
      seq_state     <= seq_state_next;
      seq_win_first <= seq_win_start;

      if (hold || seq_enter_settle) begin
        seq_settle_count <= {LQ_TIC_SETTLE_W{1'b0}};
      end else if (seq_state == LQ_TIC_ST_SETTLE) begin
        seq_settle_count <= seq_settle_next;
      end

      if (seq_state != LQ_TIC_ST_ESTIMATE) begin
        seq_timer <= {{(LQ_TIC_TIMER_W - 1) {1'b0}}, 1'b1};
      end else begin
        seq_timer <= seq_timer + 1'b1;
      end
    end
  end

  // Sampled words and decimation count of the window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_win_count <= {WIN_COUNT_W{1'b0}};
      seq_dec_count <= {LQ_TIC_DECIMATE_W{1'b0}};
    end else if (seq_win_start) begin
      seq_win_count <= {WIN_COUNT_W{1'b0}};
      seq_dec_count <= {LQ_TIC_DECIMATE_W{1'b0}};
    end else if (seq_collect) begin
      if (seq_sample) begin
        seq_win_count <= seq_win_count + 1'b1;
        seq_dec_count <= {LQ_TIC_DECIMATE_W{1'b0}};
      end else if (seq_eligible) begin
        seq_dec_count <= seq_dec_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Update decision
  // ==========================================================================
  // Being in ESTIMATE at this timer value means hold, RUN and the engine
  // reset allowed the update in every cycle before.
  reg seq_low_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_low_held <= 1'b0;
    end else if (est_valid) begin
      seq_low_held <= est_low_signal;
    end
  end

  wire seq_decide = (seq_state == LQ_TIC_ST_ESTIMATE) & (seq_timer == TIMER_DECIDE) & ~hold &
      cfg_run;

  assign seq_commit = seq_decide & ~seq_low_held;

  reg seq_applied;
  reg seq_low_window;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_applied    <= 1'b0;
      seq_low_window <= 1'b0;
    end else begin
      seq_applied    <= seq_commit;
      seq_low_window <= seq_decide & seq_low_held;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_low_signal <= 1'b0;
    end else if (seq_low_window) begin
      seq_low_signal <= 1'b1;
    end else if (seq_applied) begin
      seq_low_signal <= 1'b0;
    end
  end

  assign seq_int_low_signal = seq_low_window;

  // ==========================================================================
  // Phases
  // ==========================================================================
  wire [LQ_TIC_PHASE_WIN_W-1:0] seq_pw_offset = cfg_phase_windows[0+:LQ_TIC_PHASE_WIN_W];
  wire [LQ_TIC_PHASE_WIN_W-1:0] seq_pw_gain = cfg_phase_windows[LQ_TIC_PHASE_WIN_W+:LQ_TIC_PHASE_WIN_W];
  wire [LQ_TIC_PHASE_WIN_W-1:0] seq_pw_skew = cfg_phase_windows[2*LQ_TIC_PHASE_WIN_W+:LQ_TIC_PHASE_WIN_W];

  wire seq_has_offset = (seq_pw_offset != {LQ_TIC_PHASE_WIN_W{1'b0}});
  wire seq_has_gain = (seq_pw_gain != {LQ_TIC_PHASE_WIN_W{1'b0}});
  wire seq_has_skew = (seq_pw_skew != {LQ_TIC_PHASE_WIN_W{1'b0}});

  wire [2:0] seq_after_gain = seq_has_skew ? LQ_TIC_PH_SKEW : LQ_TIC_PH_TRACK;
  wire [2:0] seq_after_offset = seq_has_gain ? LQ_TIC_PH_GAIN : seq_after_gain;
  wire [2:0] seq_first_phase = seq_has_offset ? LQ_TIC_PH_OFFSET : seq_after_offset;

  reg [LQ_TIC_PHASE_WIN_W-1:0] seq_phase_count;
  reg [LQ_TIC_PHASE_WIN_W-1:0] seq_phase_windows;
  reg [2:0] seq_phase_after;
  reg seq_phase_counted;

  always @* begin
    seq_phase_windows = {LQ_TIC_PHASE_WIN_W{1'b0}};
    seq_phase_after   = LQ_TIC_PH_TRACK;
    seq_phase_counted = 1'b0;
    case (seq_phase)
      LQ_TIC_PH_OFFSET: begin
        seq_phase_windows = seq_pw_offset;
        seq_phase_after   = seq_after_offset;
        seq_phase_counted = 1'b1;
      end
      LQ_TIC_PH_GAIN: begin
        seq_phase_windows = seq_pw_gain;
        seq_phase_after   = seq_after_gain;
        seq_phase_counted = 1'b1;
      end
      LQ_TIC_PH_SKEW: begin
        seq_phase_windows = seq_pw_skew;
        seq_phase_counted = 1'b1;
      end
      default: ;
    endcase
  end

  wire [LQ_TIC_PHASE_WIN_W:0] seq_phase_count_inc = {1'b0, seq_phase_count} + 1'b1;
  wire seq_phase_done = seq_applied & seq_phase_counted &
      (seq_phase_count_inc == {1'b0, seq_phase_windows});

  // The phase follows the window state into and out of IDLE
  reg [2:0] seq_phase_next;

  always @* begin
    seq_phase_next = seq_phase;
    if (seq_state_next == LQ_TIC_ST_IDLE) begin
      seq_phase_next = LQ_TIC_PH_IDLE;
    end else if (seq_state == LQ_TIC_ST_IDLE) begin
      seq_phase_next = cfg_manual ? LQ_TIC_PH_MANUAL : seq_first_phase;
    end else if (seq_phase_done) begin
      seq_phase_next = seq_phase_after;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_phase       <= LQ_TIC_PH_IDLE;
      seq_phase_count <= {LQ_TIC_PHASE_WIN_W{1'b0}};
    end else begin
      seq_phase <= seq_phase_next;
      if (seq_phase_next != seq_phase) begin
        seq_phase_count <= {LQ_TIC_PHASE_WIN_W{1'b0}};
      end else if (seq_applied && seq_phase_counted) begin
        seq_phase_count <= seq_phase_count_inc[LQ_TIC_PHASE_WIN_W-1:0];
      end
    end
  end

  // The next-state logic runs on while the engine is held in reset, so the
  // event is masked by the reset itself.
  assign seq_int_track = rst_n & (seq_phase_next == LQ_TIC_PH_TRACK) & ~seq_phase_track;

  // ==========================================================================
  // Lock
  // ==========================================================================
  reg [LQ_TIC_LOCK_W-1:0] seq_lock_count;
  reg [LQ_TIC_LOCK_W-1:0] seq_lock_next;

  always @* begin
    seq_lock_next = seq_lock_count;
    if (seq_state_next == LQ_TIC_ST_IDLE) begin
      seq_lock_next = {LQ_TIC_LOCK_W{1'b0}};
    end else if (seq_applied) begin
      if (loop_wide_move) begin
        seq_lock_next = {LQ_TIC_LOCK_W{1'b0}};
      end else if (seq_lock_count != LOCK_MAX) begin
        seq_lock_next = seq_lock_count + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_lock_count <= {LQ_TIC_LOCK_W{1'b0}};
    end else begin
      seq_lock_count <= seq_lock_next;
    end
  end

  assign seq_lock     = (seq_lock_count >= cfg_lock_windows);
  assign seq_int_lock = (seq_lock_next >= cfg_lock_windows) & ~seq_lock;

  // ==========================================================================
  // Counts
  // ==========================================================================
  // SNAPSHOTS reads one more in the first cycle of the new snapshot, so it
  // follows the last word down a copy of the statistics pipeline.
  reg [LQ_TIC_SNAP_DELAY-2:0] seq_snap_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_snap_pipe <= {(LQ_TIC_SNAP_DELAY - 1) {1'b0}};
    end else begin
      seq_snap_pipe <= {seq_snap_pipe[LQ_TIC_SNAP_DELAY-3:0], seq_last};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_snapshots <= {LQ_TIC_COUNT_W{1'b0}};
    end else if (seq_snap_pipe[LQ_TIC_SNAP_DELAY-2]) begin
      seq_snapshots <= seq_snapshots + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_updates <= {LQ_TIC_COUNT_W{1'b0}};
    end else if (seq_applied) begin
      seq_updates <= seq_updates + 1'b1;
    end
  end

endmodule
