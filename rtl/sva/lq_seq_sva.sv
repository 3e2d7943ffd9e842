// ============================================================================
// lq_seq_sva.sv : step, freeze and DONE checks for lq_seq
// ============================================================================

module lq_seq_sva #(
    parameter integer DFE = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        cfg_seq_en,
    input logic        cfg_adapt_freeze,
    input logic        cfg_timing_hold,
    input logic        seq_start,
    input logic        ing_los,
    input logic        ing_cal_busy,
    input logic        seq_cal_start,
    input logic        ctl_run_a,
    input logic        ctl_run_t,
    input logic        ctl_en_h1,
    input logic        ctl_halt_a,
    input logic        ctl_halt_t,
    input logic [ 2:0] seq_step,
    input logic [ 3:0] seq_done,
    input logic        seq_frozen,
    input logic        seq_done_event,
    input logic        cfg_adapt_ffe,
    input logic        cfg_adapt_h1,
    input logic        ctl_en_ffe,
    input logic        ctl_bias_en,
    input logic        ing_valid_i1,
    input logic [23:0] cfg_len_offset,
    input logic [23:0] cfg_len_timing,
    input logic [23:0] cfg_len_ffe,
    input logic [23:0] cfg_len_dfe
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [2:0] AFTER_FFE = (DFE != 0) ? LQ_SEQ_DFE : LQ_SEQ_TRACK;
  localparam int BIAS_LOG = (DFE != 0) ? 3 : 1;

  // Checks start with the first reset, so the random state before it is
  // never judged.
  bit         armed = 1'b0;

  // Previous cycle
  logic [2:0] step_last;
  logic [3:0] done_last;
  logic       start_last;
  logic       frozen_last;
  logic       los_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_last   <= LQ_SEQ_IDLE;
      done_last   <= '0;
      start_last  <= 1'b0;
      frozen_last <= 1'b0;
      los_last    <= 1'b0;
      armed       <= 1'b1;
    end else begin
      step_last   <= seq_step;
      done_last   <= seq_done;
      start_last  <= seq_start;
      frozen_last <= seq_frozen;
      los_last    <= ing_los;
    end
  end

  // Steps reachable from the previous one without a start or a restart
  function automatic logic [2:0] successor(input logic [2:0] step);
    case (step)
      LQ_SEQ_OFFSET: successor = LQ_SEQ_TIMING;
      LQ_SEQ_TIMING: successor = LQ_SEQ_FFE;
      LQ_SEQ_FFE:    successor = AFTER_FFE;
      LQ_SEQ_DFE:    successor = LQ_SEQ_TRACK;
      default:       successor = step;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  a_step_encoding :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) seq_step <= LQ_SEQ_TRACK &&
      (DFE != 0 || seq_step != LQ_SEQ_DFE))
  else $error("illegal step %0d", seq_step);

  a_step_transition :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) seq_step != step_last |->
      (seq_step == LQ_SEQ_IDLE && !cfg_seq_en) ||
      (seq_step == LQ_SEQ_OFFSET && (start_last || frozen_last)) ||
      (seq_step == LQ_SEQ_TIMING && frozen_last) ||
      (seq_step == successor(
      step_last
  ) && !start_last && !frozen_last))
  else $error("illegal step change %0d to %0d", step_last, seq_step);

  a_restart_step :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) frozen_last && !los_last && !start_last &&
      cfg_seq_en |-> !seq_frozen &&
      seq_step == (done_last[0] ? LQ_SEQ_TIMING : LQ_SEQ_OFFSET))
  else $error("restart after loss of signal entered step %0d", seq_step);

  a_start_enters_offset :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) start_last && cfg_seq_en |->
      seq_step == LQ_SEQ_OFFSET && seq_done == '0)
  else $error("start did not enter OFFSET with the DONE bits clear");

  // ---------------------------------------------------------------------------
  // Freeze
  // ---------------------------------------------------------------------------
  a_frozen_after_los :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) seq_frozen |-> los_last &&
      seq_step != LQ_SEQ_IDLE)
  else $error("frozen without loss of signal in the previous cycle");

  a_los_holds_step :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) los_last && !start_last && cfg_seq_en |->
      seq_step == step_last && seq_done == done_last)
  else $error("step or DONE bits changed under loss of signal");

  // ---------------------------------------------------------------------------
  // DONE bits and event
  // ---------------------------------------------------------------------------
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < 4; bit_index = bit_index + 1) begin : g_done
      localparam logic [2:0] STEP = 3'(bit_index + 1);

      a_done_on_completion :
      assert property (@(posedge clk) disable iff (!rst_n || !armed) seq_done[bit_index] &&
          !done_last[bit_index] |-> step_last == STEP && !start_last && !frozen_last &&
          (seq_step == successor(
          STEP
      ) || !cfg_seq_en))
      else $error("DONE bit %0d set without completing its step", bit_index);

      a_done_cleared_by_start :
      assert property (@(posedge clk) disable iff (!rst_n || !armed) !seq_done[bit_index] &&
          done_last[bit_index] |-> start_last)
      else $error("DONE bit %0d cleared without a start", bit_index);
    end
  endgenerate

  a_dfe_done_unused :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) DFE != 0 || !seq_done[3])
  else $error("DFE DONE bit set in the FFE-only variant");

  // ---------------------------------------------------------------------------
  // Timing bias enable
  // ---------------------------------------------------------------------------
  // Reference count of the FFE step: a word at I1 counts in a cycle without
  // los or freeze, and every other step starts it again from 0
  logic [23:0] ffe_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_words <= '0;
    end else if (seq_step != LQ_SEQ_FFE) begin
      ffe_words <= '0;
    end else if (ing_valid_i1 && !ing_los && !seq_frozen && ffe_words != '1) begin
      ffe_words <= ffe_words + 1'b1;
    end
  end

  a_bias_software :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !cfg_seq_en |-> ctl_bias_en)
  else $error("timing bias held off in software mode");

  a_bias_steps :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) cfg_seq_en |->
      ctl_bias_en == (seq_step == LQ_SEQ_DFE || seq_step == LQ_SEQ_TRACK ||
      (seq_step == LQ_SEQ_FFE && ffe_words >= (cfg_len_ffe >> BIAS_LOG))))
  else
    $error(
        "timing bias enable %0d in step %0d after %0d FFE words", ctl_bias_en, seq_step, ffe_words
    );

  a_done_event :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) seq_done_event |->
      (step_last == LQ_SEQ_FFE || step_last == LQ_SEQ_DFE) &&
      (seq_step == LQ_SEQ_TRACK || !cfg_seq_en))
  else $error("SEQ_DONE event without entering TRACK");

  a_track_raises_event :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) seq_step == LQ_SEQ_TRACK &&
      step_last != LQ_SEQ_TRACK |-> seq_done_event)
  else $error("TRACK entered without the SEQ_DONE event");

  // ---------------------------------------------------------------------------
  // Calibration start and controls
  // ---------------------------------------------------------------------------
  a_cal_start_in_offset :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) seq_cal_start |->
      seq_step == LQ_SEQ_OFFSET && !ing_cal_busy && !ing_los && !seq_frozen)
  else $error("calibration started outside a running OFFSET step");

  a_stopped_steps :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) cfg_seq_en &&
      (seq_step == LQ_SEQ_IDLE || seq_step == LQ_SEQ_OFFSET) |-> !ctl_run_a && !ctl_run_t)
  else $error("adaptation or timing runs in IDLE or OFFSET");

  a_halts :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      ctl_halt_a == (!ctl_run_a || cfg_adapt_freeze || ing_los) &&
      ctl_halt_t == (!ctl_run_t || cfg_timing_hold || ing_los))
  else $error("halt controls do not follow run, FREEZE, HOLD and los");

  a_no_h1_without_dfe :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) DFE != 0 || !ctl_en_h1)
  else $error("h1 enabled in the FFE-only variant");

  // ---------------------------------------------------------------------------
  // Adaptation groups of the steps
  // ---------------------------------------------------------------------------
  // The FFE and h1 groups run together from the FFE step on, each also
  // gated by its own ADAPT_CTRL bit.
  logic tap_steps;

  assign tap_steps = seq_step == LQ_SEQ_FFE || seq_step == LQ_SEQ_DFE || seq_step == LQ_SEQ_TRACK;

  a_groups_by_step :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) cfg_seq_en |->
      ctl_en_ffe == (tap_steps && cfg_adapt_ffe) &&
      ctl_en_h1 == (tap_steps && cfg_adapt_h1 && DFE != 0))
  else $error("FFE or h1 group enable wrong in step %0d", seq_step);

  // ---------------------------------------------------------------------------
  // Step ends and freeze
  // ---------------------------------------------------------------------------
  // Words are counted here from the entry of each step, so a step must end
  // in the cycle its count and calibration complete and in no other. The
  // bring-up bound follows from this rule.
  logic        entered;
  logic        counting;
  logic [24:0] words_base;
  logic [24:0] words_now;
  logic [24:0] words_held;
  logic        cal_base;
  logic        cal_held;
  logic [23:0] step_length;
  logic        step_due;
  logic        step_due_last;

  assign entered    = (seq_step != step_last) || start_last || (frozen_last && !los_last);
  assign counting   = seq_step inside {LQ_SEQ_OFFSET, LQ_SEQ_TIMING, LQ_SEQ_FFE, LQ_SEQ_DFE};
  assign words_base = entered ? '0 : words_held;
  assign words_now  = words_base + 25'(ing_valid_i1);
  assign cal_base   = !entered && cal_held;

  always_comb begin
    case (seq_step)
      LQ_SEQ_OFFSET: step_length = cfg_len_offset;
      LQ_SEQ_TIMING: step_length = cfg_len_timing;
      LQ_SEQ_FFE:    step_length = cfg_len_ffe;
      default:       step_length = cfg_len_dfe;
    endcase
  end

  assign step_due = cfg_seq_en && !seq_start && !ing_los && !seq_frozen && counting &&
      (words_now >= {1'b0, step_length}) &&
      (seq_step != LQ_SEQ_OFFSET || (cal_base && !ing_cal_busy));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_held    <= '0;
      cal_held      <= 1'b0;
      step_due_last <= 1'b0;
    end else begin
      words_held    <= ing_los ? words_base : words_now;
      cal_held      <= cal_base || seq_cal_start;
      step_due_last <= step_due;
    end
  end

  a_step_ends_when_due :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) step_due |=> seq_step == successor(
      step_last
  ) || !cfg_seq_en)
  else $error("step %0d did not end with its count and calibration complete", step_last);

  a_step_ends_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) seq_step != step_last &&
      seq_step == successor(
      step_last
  ) && !start_last && !frozen_last |-> step_due_last)
  else $error("step %0d ended before its count or calibration", step_last);

  a_frozen_by_los :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) ing_los && cfg_seq_en &&
      !seq_start && seq_step != LQ_SEQ_IDLE |=> seq_frozen || !cfg_seq_en)
  else $error("loss of signal in step %0d did not freeze the sequencer", step_last);

endmodule
