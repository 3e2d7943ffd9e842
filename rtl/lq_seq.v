// ============================================================================
// lq_seq.v : bring-up sequencer and effective adaptation controls
// ============================================================================

module lq_seq (
    clk,
    rst_n,
    cfg_seq_en,
    cfg_seq_auto,
    reg_seq_start,
    cfg_len_offset,
    cfg_len_timing,
    cfg_len_ffe,
    cfg_len_dfe,
    cfg_adapt_run,
    cfg_adapt_track,
    cfg_adapt_freeze,
    cfg_adapt_ffe,
    cfg_adapt_h1,
    cfg_adapt_level,
    cfg_timing_run,
    cfg_timing_hold,
    ing_valid_i1,
    ing_los,
    ing_cal_busy,
    seq_cal_start,
    ctl_run_a,
    ctl_run_t,
    ctl_track,
    ctl_en_ffe,
    ctl_en_h1,
    ctl_en_level,
    ctl_halt_a,
    ctl_halt_t,
    ctl_bias_en,
    seq_step,
    seq_done,
    seq_frozen,
    seq_done_event
);

  parameter integer DFE = 1;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam         HAS_H1    = (DFE != 0) ? 1'b1 : 1'b0;
  localparam [2:0]   AFTER_FFE = (DFE != 0) ? LQ_SEQ_DFE : LQ_SEQ_TRACK;
  localparam integer BIAS_LOG  = (DFE != 0) ? 3 : 1;
  localparam [LQ_SEQ_LEN_W-1:0] COUNT_MAX = {LQ_SEQ_LEN_W{1'b1}};
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire cfg_seq_en;
  input wire cfg_seq_auto;
  input wire reg_seq_start;
  input wire [LQ_SEQ_LEN_W-1:0] cfg_len_offset;
  input wire [LQ_SEQ_LEN_W-1:0] cfg_len_timing;
  input wire [LQ_SEQ_LEN_W-1:0] cfg_len_ffe;
  input wire [LQ_SEQ_LEN_W-1:0] cfg_len_dfe;

  input wire cfg_adapt_run;
  input wire cfg_adapt_track;
  input wire cfg_adapt_freeze;
  input wire cfg_adapt_ffe;
  input wire cfg_adapt_h1;
  input wire cfg_adapt_level;
  input wire cfg_timing_run;
  input wire cfg_timing_hold;

  input wire ing_valid_i1;
  input wire ing_los;
  input wire ing_cal_busy;

  output wire seq_cal_start;
  output wire ctl_run_a;
  output wire ctl_run_t;
  output wire ctl_track;
  output wire ctl_en_ffe;
  output wire ctl_en_h1;
  output wire ctl_en_level;
  output wire ctl_halt_a;
  output wire ctl_halt_t;
  output wire ctl_bias_en;

  output wire [LQ_SEQ_STEP_W-1:0] seq_step;
  output reg [LQ_SEQ_DONE_W-1:0] seq_done;
  output wire seq_frozen;
  output reg seq_done_event;

  // ==========================================================================
  // Step state
  // ==========================================================================
  reg [LQ_SEQ_STEP_W-1:0] seq_state;
  reg [ LQ_SEQ_LEN_W-1:0] seq_count;
  reg                     seq_cal_started;
  reg                     seq_frozen_state;
  reg                     seq_first;

  // First cycle after the datapath reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_first <= 1'b1;
    end else begin
      seq_first <= 1'b0;
    end
  end

  // Step lengths, successors and DONE bits
  reg [ LQ_SEQ_LEN_W-1:0] seq_length;
  reg [LQ_SEQ_STEP_W-1:0] seq_next;
  reg [LQ_SEQ_DONE_W-1:0] seq_done_bit;

  always @* begin
    case (seq_state)
      LQ_SEQ_OFFSET: begin
        seq_length   = cfg_len_offset;
        seq_next     = LQ_SEQ_TIMING;
        seq_done_bit = 4'b0001;
      end
      LQ_SEQ_TIMING: begin
        seq_length   = cfg_len_timing;
        seq_next     = LQ_SEQ_FFE;
        seq_done_bit = 4'b0010;
      end
      LQ_SEQ_FFE: begin
        seq_length   = cfg_len_ffe;
        seq_next     = AFTER_FFE;
        seq_done_bit = 4'b0100;
      end
      LQ_SEQ_DFE: begin
        seq_length   = cfg_len_dfe;
        seq_next     = LQ_SEQ_TRACK;
        seq_done_bit = 4'b1000;
      end
      default: begin
        seq_length   = {LQ_SEQ_LEN_W{1'b0}};
        seq_next     = seq_state;
        seq_done_bit = {LQ_SEQ_DONE_W{1'b0}};
      end
    endcase
  end

  // ==========================================================================
  // Word count and step end
  // ==========================================================================
  wire seq_counting = (seq_state != LQ_SEQ_IDLE) & (seq_state != LQ_SEQ_TRACK);
  wire seq_in_offset = seq_state == LQ_SEQ_OFFSET;
  wire [LQ_SEQ_LEN_W-1:0] seq_count_next = (ing_valid_i1 && (seq_count != COUNT_MAX)) ?
                                            seq_count + 1'b1 : seq_count;
  wire seq_count_full = seq_count_next >= seq_length;
  wire seq_cal_ended = ~seq_in_offset | (seq_cal_started & ~ing_cal_busy);
  wire seq_step_end = seq_counting & seq_count_full & seq_cal_ended;

  // Start, freeze and restart
  wire seq_start = reg_seq_start | (seq_first & cfg_seq_en & cfg_seq_auto);
  wire seq_freeze = ing_los & (seq_state != LQ_SEQ_IDLE);
  wire seq_restart = seq_frozen_state & ~ing_los;
  wire [LQ_SEQ_STEP_W-1:0] seq_restart_step = seq_done[0] ? LQ_SEQ_TIMING : LQ_SEQ_OFFSET;

  // Calibration is requested in OFFSET until one start has been made. A
  // frozen step requests none, so a run never begins on a lost signal.
  assign seq_cal_start = cfg_seq_en & seq_in_offset & ~seq_cal_started & ~ing_cal_busy &
                         ~ing_los & ~seq_frozen_state;

  // ==========================================================================
  // State update
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state        <= LQ_SEQ_IDLE;
      seq_count        <= {LQ_SEQ_LEN_W{1'b0}};
      seq_cal_started  <= 1'b0;
      seq_frozen_state <= 1'b0;
      seq_done         <= {LQ_SEQ_DONE_W{1'b0}};
      seq_done_event   <= 1'b0;
    end else begin
      seq_done_event <= 1'b0;
      if (!cfg_seq_en) begin
        seq_state        <= LQ_SEQ_IDLE;
        seq_count        <= {LQ_SEQ_LEN_W{1'b0}};
        seq_cal_started  <= 1'b0;
        seq_frozen_state <= 1'b0;
      end else if (seq_start) begin
        seq_state        <= LQ_SEQ_OFFSET;
        seq_count        <= {LQ_SEQ_LEN_W{1'b0}};
        seq_cal_started  <= 1'b0;
        seq_frozen_state <= ing_los;
        seq_done         <= {LQ_SEQ_DONE_W{1'b0}};
      end else if (seq_freeze) begin
        seq_frozen_state <= 1'b1;
      end else if (seq_restart) begin
        seq_state        <= seq_restart_step;
        seq_count        <= {LQ_SEQ_LEN_W{1'b0}};
        seq_cal_started  <= 1'b0;
        seq_frozen_state <= 1'b0;
      end else if (seq_step_end) begin
        seq_state       <= seq_next;
        seq_count       <= {LQ_SEQ_LEN_W{1'b0}};
        seq_cal_started <= 1'b0;
        seq_done        <= seq_done | seq_done_bit;
        seq_done_event  <= seq_next == LQ_SEQ_TRACK;
      end else begin
        if (seq_counting) begin
          seq_count <= seq_count_next;
        end
        if (seq_cal_start) begin
          seq_cal_started <= 1'b1;
        end
      end
    end
  end

  // Writing EN to 0 shows IDLE from the next cycle, one edge ahead of the
  // state register, and keeps the DONE bits.
  assign seq_step   = cfg_seq_en ? seq_state : LQ_SEQ_IDLE;
  assign seq_frozen = cfg_seq_en & seq_frozen_state;

  // ==========================================================================
  // Effective controls
  // ==========================================================================
  wire seq_run = (seq_state == LQ_SEQ_TIMING) | (seq_state == LQ_SEQ_FFE) |
                 (seq_state == LQ_SEQ_DFE) | (seq_state == LQ_SEQ_TRACK);
  wire seq_track = seq_state == LQ_SEQ_TRACK;
  wire seq_group_ffe = (seq_state == LQ_SEQ_FFE) | (seq_state == LQ_SEQ_DFE) | seq_track;
  wire seq_group_h1 = seq_group_ffe;

  assign ctl_run_a    = cfg_seq_en ? seq_run : cfg_adapt_run;
  assign ctl_run_t    = cfg_seq_en ? seq_run : cfg_timing_run;
  assign ctl_track    = cfg_seq_en ? seq_track : cfg_adapt_track;
  assign ctl_en_ffe   = cfg_adapt_ffe & (~cfg_seq_en | seq_group_ffe);
  assign ctl_en_h1    = HAS_H1 & cfg_adapt_h1 & (~cfg_seq_en | seq_group_h1);
  assign ctl_en_level = cfg_adapt_level & (~cfg_seq_en | seq_run);
  assign ctl_halt_a   = ~ctl_run_a | cfg_adapt_freeze | ing_los;
  assign ctl_halt_t   = ~ctl_run_t | cfg_timing_hold | ing_los;

  // Timing bias from 1/2 (FFE only) or 1/8 (DFE) of the FFE step. A bias
  // applied while the eye is still closed carries the decision-directed loop
  // past its pull-in range, so it waits until the equalizer has opened the
  // eye at the unbiased lock. h1 opens it sooner in the DFE variant.
  wire [LQ_SEQ_LEN_W-1:0] seq_bias_count = cfg_len_ffe >> BIAS_LOG;
  wire seq_ffe_late = (seq_state == LQ_SEQ_FFE) & (seq_count >= seq_bias_count);
  wire seq_bias = seq_ffe_late | (seq_state == LQ_SEQ_DFE) | seq_track;

  assign ctl_bias_en = ~cfg_seq_en | seq_bias;

endmodule
