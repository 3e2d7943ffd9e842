// ============================================================================
// lq_seq_formal.sv : bring-up bound, restart and bias proof harness for lq_seq
// ============================================================================
module lq_seq_formal #(
    parameter integer DFE   = 1,
    parameter integer BOUND = 1,
    parameter integer BIAS  = 0
) (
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
    sw_cal_start,
    cal_end
);

  `include "lq_defs.vh"
  `include "lq_regmap.vh"

  // verilog_format: off
  localparam integer CAL_MAX  = 3;
  localparam integer LEN_MAX  = 3;
  localparam integer CAL_W    = 2;
  localparam integer SINCE_W  = 5;
  localparam integer BIAS_LOG = (DFE != 0) ? 3 : 1;
  localparam integer BIAS_MAX = (DFE != 0) ? 31 : 7;
  localparam integer COUNT_W  = 5;
  // verilog_format: on

  input clk;
  input rst_n;
  input cfg_seq_en;
  input cfg_seq_auto;
  input reg_seq_start;
  input [LQ_SEQ_LEN_W-1:0] cfg_len_offset;
  input [LQ_SEQ_LEN_W-1:0] cfg_len_timing;
  input [LQ_SEQ_LEN_W-1:0] cfg_len_ffe;
  input [LQ_SEQ_LEN_W-1:0] cfg_len_dfe;
  input cfg_adapt_run;
  input cfg_adapt_track;
  input cfg_adapt_freeze;
  input cfg_adapt_ffe;
  input cfg_adapt_h1;
  input cfg_adapt_level;
  input cfg_timing_run;
  input cfg_timing_hold;
  input ing_valid_i1;
  input ing_los;
  input sw_cal_start;
  input cal_end;

  // ==========================================================================
  // Design under proof
  // ==========================================================================
  reg                      ing_cal_busy;

  wire                     seq_cal_start;
  wire                     ctl_run_a;
  wire                     ctl_run_t;
  wire                     ctl_track;
  wire                     ctl_en_ffe;
  wire                     ctl_en_h1;
  wire                     ctl_en_level;
  wire                     ctl_halt_a;
  wire                     ctl_halt_t;
  wire                     ctl_bias_en;
  wire [LQ_SEQ_STEP_W-1:0] seq_step;
  wire [LQ_SEQ_DONE_W-1:0] seq_done;
  wire                     seq_frozen;
  wire                     seq_done_event;

  lq_seq #(
      .DFE(DFE)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_seq_en      (cfg_seq_en),
      .cfg_seq_auto    (cfg_seq_auto),
      .reg_seq_start   (reg_seq_start),
      .cfg_len_offset  (cfg_len_offset),
      .cfg_len_timing  (cfg_len_timing),
      .cfg_len_ffe     (cfg_len_ffe),
      .cfg_len_dfe     (cfg_len_dfe),
      .cfg_adapt_run   (cfg_adapt_run),
      .cfg_adapt_track (cfg_adapt_track),
      .cfg_adapt_freeze(cfg_adapt_freeze),
      .cfg_adapt_ffe   (cfg_adapt_ffe),
      .cfg_adapt_h1    (cfg_adapt_h1),
      .cfg_adapt_level (cfg_adapt_level),
      .cfg_timing_run  (cfg_timing_run),
      .cfg_timing_hold (cfg_timing_hold),
      .ing_valid_i1    (ing_valid_i1),
      .ing_los         (ing_los),
      .ing_cal_busy    (ing_cal_busy),
      .seq_cal_start   (seq_cal_start),
      .ctl_run_a       (ctl_run_a),
      .ctl_run_t       (ctl_run_t),
      .ctl_track       (ctl_track),
      .ctl_en_ffe      (ctl_en_ffe),
      .ctl_en_h1       (ctl_en_h1),
      .ctl_en_level    (ctl_en_level),
      .ctl_halt_a      (ctl_halt_a),
      .ctl_halt_t      (ctl_halt_t),
      .ctl_bias_en     (ctl_bias_en),
      .seq_step        (seq_step),
      .seq_done        (seq_done),
      .seq_frozen      (seq_frozen),
      .seq_done_event  (seq_done_event)
  );

  // ==========================================================================
  // Calibration model
  // ==========================================================================
  // A run started in cycle c is busy from c + 1 for 1 to CAL_MAX cycles, and
  // software starts are refused while it is busy.
  reg  [CAL_W-1:0] cal_cycles;

  wire             cal_start = seq_cal_start || sw_cal_start;
  wire             cal_stop = ing_cal_busy && (cal_end || cal_cycles == CAL_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_cal_busy <= 1'b0;
      cal_cycles   <= {CAL_W{1'b0}};
    end else if (cal_start) begin
      ing_cal_busy <= 1'b1;
      cal_cycles   <= {{(CAL_W - 1) {1'b0}}, 1'b1};
    end else if (cal_stop) begin
      ing_cal_busy <= 1'b0;
      cal_cycles   <= {CAL_W{1'b0}};
    end else if (ing_cal_busy) begin
      cal_cycles <= cal_cycles + 1'b1;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  reg started = 1'b0;
  reg first;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) first <= 1'b1;
    else first <= 1'b0;
  end

  // SEQ_START is refused while EN is 0, and CAL_START while calibration is
  // busy
  always @* begin
    if (!started) assume (!rst_n);
    if (reg_seq_start) assume (cfg_seq_en);
    if (sw_cal_start) assume (!ing_cal_busy);
    assume (cal_cycles <= CAL_MAX);
  end

  wire       seq_start = reg_seq_start || (first && cfg_seq_en && cfg_seq_auto);

  // ==========================================================================
  // Loss of signal and restart
  // ==========================================================================
  reg        ref_frozen;
  reg        restart_due;
  reg  [2:0] restart_step;
  reg        los_last;
  reg  [2:0] step_last;
  reg  [3:0] done_last;
  reg        hold_last;

  wire       restart = ref_frozen && !ing_los && cfg_seq_en && !seq_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_frozen  <= 1'b0;
      restart_due <= 1'b0;
      hold_last   <= 1'b0;
    end else begin
      if (!cfg_seq_en) ref_frozen <= 1'b0;
      else if (seq_start) ref_frozen <= ing_los;
      else if (ing_los && seq_step != LQ_SEQ_IDLE) ref_frozen <= 1'b1;
      else if (!ing_los) ref_frozen <= 1'b0;
      restart_due <= restart;
      hold_last   <= ing_los && cfg_seq_en && !seq_start && seq_step != LQ_SEQ_IDLE;
    end
  end

  always @(posedge clk) begin
    restart_step <= seq_done[0] ? LQ_SEQ_TIMING : LQ_SEQ_OFFSET;
    los_last     <= ing_los;
    step_last    <= seq_step;
    done_last    <= seq_done;
  end

  generate
    if (BOUND == 0) begin : g_restart
      always @* begin
        if (rst_n) begin
          // FROZEN from the cycle after los, until the restart
          assert (seq_frozen == (cfg_seq_en && ref_frozen));

          // The restart step follows the OFFSET DONE bit
          if (restart_due && cfg_seq_en) assert (seq_step == restart_step && !seq_frozen);

          // Under los a step neither ends, counts toward calibration nor
          // starts calibration
          if (ing_los) assert (!seq_cal_start);
          if (hold_last && cfg_seq_en) assert (seq_step == step_last && seq_done == done_last);
        end
      end

      always @* begin
        cover (rst_n && restart_due && cfg_seq_en && seq_step == LQ_SEQ_TIMING);
        cover (rst_n && restart_due && cfg_seq_en && seq_step == LQ_SEQ_OFFSET && step_last ==
               LQ_SEQ_OFFSET && done_last == 4'b0000);
      end
    end
  endgenerate

  // ==========================================================================
  // Detector bias
  // ==========================================================================
  // Reference word count of the FFE step. A word at I1 counts in a cycle
  // without los or freeze, and a new FFE step starts again from 0.
  reg  [COUNT_W-1:0] ffe_count;
  reg                bias_last;
  wire               bias_start;
  wire               bias_step;
  wire               bias_none;

  assign bias_start = ffe_count >= (cfg_len_ffe >> BIAS_LOG);
  assign bias_step = seq_step == LQ_SEQ_TRACK || (DFE != 0 && seq_step == LQ_SEQ_DFE);
  assign bias_none = seq_step == LQ_SEQ_IDLE || seq_step == LQ_SEQ_OFFSET ||
      seq_step == LQ_SEQ_TIMING;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_count <= {COUNT_W{1'b0}};
    end else if (seq_step != LQ_SEQ_FFE) begin
      ffe_count <= {COUNT_W{1'b0}};
    end else if (ing_valid_i1 && !ing_los && !seq_frozen && ffe_count != {COUNT_W{1'b1}}) begin
      ffe_count <= ffe_count + 1'b1;
    end
  end

  always @(posedge clk) begin
    bias_last <= ctl_bias_en;
  end

  // Software mode and the steps without a count
  always @* begin
    if (rst_n) begin
      if (!cfg_seq_en) assert (ctl_bias_en);
      if (cfg_seq_en && bias_none) assert (!ctl_bias_en);
      if (cfg_seq_en && bias_step) assert (ctl_bias_en);
      if (cfg_seq_en && seq_step == LQ_SEQ_FFE && (cfg_len_ffe >> BIAS_LOG) == 0)
        assert (ctl_bias_en);
    end
  end

  generate
    if (BIAS != 0) begin : g_bias
      // Short lengths, so that the reference count covers the FFE step, with
      // any stream, loss of signal and restart
      always @* begin
        assume (cfg_len_offset <= BIAS_MAX && cfg_len_timing <= BIAS_MAX);
        assume (cfg_len_ffe <= BIAS_MAX && cfg_len_dfe <= BIAS_MAX);
      end

      always @* begin
        if (rst_n && cfg_seq_en && seq_step == LQ_SEQ_FFE) assert (ctl_bias_en == bias_start);
      end

      // The bias starts part-way through the longest step
      always @* begin
        cover (rst_n && cfg_seq_en && seq_step == LQ_SEQ_FFE && step_last == LQ_SEQ_FFE &&
               cfg_len_ffe == BIAS_MAX && ctl_bias_en && !bias_last);
      end
    end
  endgenerate

  // ==========================================================================
  // Bring-up bound
  // ==========================================================================
  // Without loss of signal and with a word on every cycle, OFFSET ends by
  // the later of its length and two calibration runs (one left from software
  // and its own), and every other step takes its length, at least one cycle.
  function automatic integer at_least_one(input integer length);
    at_least_one = (length > 0) ? length : 1;
  endfunction

  wire [SINCE_W-1:0] limit_offset = (cfg_len_offset > 2 * CAL_MAX + 2) ? cfg_len_offset :
      2 * CAL_MAX + 2;
  wire [SINCE_W-1:0] limit = limit_offset + at_least_one(
      cfg_len_timing
  ) + at_least_one(
      cfg_len_ffe
  ) + ((DFE != 0) ? at_least_one(
      cfg_len_dfe
  ) : 0);

  reg running;
  reg [SINCE_W-1:0] since;
  reg [LQ_SEQ_LEN_W-1:0] length_last[0:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      since   <= {SINCE_W{1'b0}};
    end else if (seq_start) begin
      running <= 1'b1;
      since   <= {SINCE_W{1'b0}};
    end else if (running && since != {SINCE_W{1'b1}}) begin
      since <= since + 1'b1;
    end
  end

  always @(posedge clk) begin
    length_last[0] <= cfg_len_offset;
    length_last[1] <= cfg_len_timing;
    length_last[2] <= cfg_len_ffe;
    length_last[3] <= cfg_len_dfe;
  end

  generate
    if (BOUND != 0) begin : g_bound
      // Enabled sequencer, lengths up to LEN_MAX held still, a continuous
      // stream, no loss of signal and no software calibration after a start
      always @* begin
        assume (cfg_seq_en);
        assume (ing_valid_i1);
        assume (!ing_los);
        assume (cfg_len_offset <= LEN_MAX && cfg_len_timing <= LEN_MAX);
        assume (cfg_len_ffe <= LEN_MAX && cfg_len_dfe <= LEN_MAX);
        if (started) begin
          assume (cfg_len_offset == length_last[0] && cfg_len_timing == length_last[1]);
          assume (cfg_len_ffe == length_last[2] && cfg_len_dfe == length_last[3]);
        end
        if (seq_step != LQ_SEQ_IDLE) assume (!sw_cal_start);
      end

      always @* begin
        if (rst_n && running && since >= limit) assert (seq_step == LQ_SEQ_TRACK);
      end

      // The bound is met exactly by some run
      always @* begin
        cover (rst_n && running && since == limit - 1 && seq_step != LQ_SEQ_TRACK);
      end
    end
  endgenerate

endmodule
