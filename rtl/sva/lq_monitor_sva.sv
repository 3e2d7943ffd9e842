// ============================================================================
// lq_monitor_sva.sv : monitor window, copy and PRBS lock checks
// ============================================================================

module lq_monitor_sva (
    clk,
    rst_n,
    cfg_mon_en,
    cfg_mon_window,
    cfg_prbs_en,
    reg_prbs_clear,
    reg_prbs_lo_read,
    ing_valid_i2,
    dec_valid_e,
    out_valid,
    out_data,
    mon_lane_f1,
    mon_lane_e,
    mon_index,
    mon_take_e,
    mon_last_e,
    mon_errpow,
    mon_errcnt,
    mon_count,
    mon_hist,
    prbs_lock,
    prbs_count,
    prbs_hi_copy,
    prbs_err_event
);

  parameter int LANES = 160;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam int LANE_W      = $clog2(LANES);
  localparam int BITS        = LANES * LQ_SYM_W;
  localparam int ORDER       = 31;
  localparam int FEEDBACK    = 28;
  localparam int ERR_W       = $clog2(BITS + 1);
  localparam int HALF_W      = LQ_PRBS_ERR_W / 2;
  localparam int COPY_DELAY  = 3;
  localparam int SUM_W       = LQ_ERRCNT_W + 2;
  localparam int SETTLE      = LQ_PRBS_DELAY;
  localparam int RUN_W       = $clog2(LQ_PRBS_LOCK_RUN + 1);
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  /* verilator lint_off SYNCASYNCNET */
  input logic clk;
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  input logic cfg_mon_en;
  input logic [LQ_MON_WINDOW_W-1:0] cfg_mon_window;
  input logic cfg_prbs_en;
  input logic reg_prbs_clear;
  input logic reg_prbs_lo_read;

  input logic ing_valid_i2;
  input logic dec_valid_e;
  input logic out_valid;
  input logic [BITS-1:0] out_data;

  input logic [LANE_W-1:0] mon_lane_f1;
  input logic [LANE_W-1:0] mon_lane_e;
  input logic [LQ_MON_WINDOW_W-1:0] mon_index;
  input logic mon_take_e;
  input logic mon_last_e;
  input logic [LQ_LEVELS*LQ_ERRPOW_W-1:0] mon_errpow;
  input logic [LQ_LEVELS*LQ_ERRCNT_W-1:0] mon_errcnt;
  input logic [31:0] mon_count;
  input logic [LQ_HIST_BINS*LQ_HIST_BIN_W-1:0] mon_hist;
  input logic prbs_lock;
  input logic [LQ_PRBS_ERR_W-1:0] prbs_count;
  input logic [HALF_W-1:0] prbs_hi_copy;
  input logic prbs_err_event;

  // ==========================================================================
  // Cycles since reset
  // ==========================================================================
  // Checks that look back several cycles wait until that history lies after
  // the reset release.
  logic [SETTLE-1:0] settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= '0;
    end else begin
      settled <= {settled[SETTLE-2:0], 1'b1};
    end
  end

  // ==========================================================================
  // Monitor lane
  // ==========================================================================
  // The lane sent to the decision stage with a word must come back with it
  logic              valid_f1;
  logic [LANE_W-1:0] lanes_in_flight[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f1 <= 1'b0;
    end else begin
      valid_f1 <= ing_valid_i2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_in_flight.delete();
    end else begin
      if (dec_valid_e) begin
        a_lane_returns :
        assert (lanes_in_flight.size() > 0 && lanes_in_flight[0] == mon_lane_e)
        else $error("monitor lane at the decision stage is not the lane sent at F1");
        if (lanes_in_flight.size() > 0) begin
          void'(lanes_in_flight.pop_front());
        end
      end
      if (valid_f1) begin
        lanes_in_flight.push_back(mon_lane_f1);
      end
    end
  end

  a_lane_f1_range :
  assert property (@(posedge clk) disable iff (!rst_n) mon_lane_f1 < LANE_W'(LANES));

  a_lane_e_range :
  assert property (@(posedge clk) disable iff (!rst_n) mon_lane_e < LANE_W'(LANES));

  // ==========================================================================
  // Window
  // ==========================================================================
  logic [SUM_W-1:0] window_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_words <= '0;
    end else if (mon_last_e || !cfg_mon_en) begin
      window_words <= '0;
    end else if (mon_take_e) begin
      window_words <= window_words + 1'b1;
    end
  end

  a_index_follows_words :
  assert property (@(posedge clk) disable iff (!rst_n) SUM_W'(mon_index) == window_words + 1'b1);

  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      mon_take_e
  ) |-> mon_index <= $past(
      cfg_mon_window
  ))
  else $error("window count exceeds MON_WINDOW");

  a_take_needs_en :
  assert property (@(posedge clk) disable iff (!rst_n) mon_take_e |-> dec_valid_e && cfg_mon_en);

  // ==========================================================================
  // Copies
  // ==========================================================================
  logic [SUM_W-1:0] errcnt_sum;
  logic [SUM_W-1:0] hist_sum;
  logic             hist_full;

  always_comb begin
    errcnt_sum = '0;
    for (int level = 0; level < LQ_LEVELS; level++) begin
      errcnt_sum += SUM_W'(mon_errcnt[level*LQ_ERRCNT_W+:LQ_ERRCNT_W]);
    end
    hist_sum  = '0;
    hist_full = 1'b0;
    for (int bin = 0; bin < LQ_HIST_BINS; bin++) begin
      hist_sum += SUM_W'(mon_hist[bin*LQ_HIST_BIN_W+:LQ_HIST_BIN_W]);
      hist_full |= &mon_hist[bin*LQ_HIST_BIN_W+:LQ_HIST_BIN_W];
    end
  end

  a_copies_at_window_end :
  assert property (@(posedge clk) disable iff (!rst_n) settled[SETTLE-1] && (mon_errpow != $past(
      mon_errpow
  ) || mon_errcnt != $past(
      mon_errcnt
  ) || mon_hist != $past(
      mon_hist
  )) |-> $past(
      mon_last_e, COPY_DELAY
  ))
  else $error("monitor copies changed outside a window end");

  a_count_at_window_end :
  assert property (@(posedge clk) disable iff (!rst_n) settled[SETTLE-1] |-> mon_count == $past(
      mon_count
  ) + ($past(
      mon_last_e, COPY_DELAY
  ) ? 32'd1 : 32'd0))
  else $error("MON_COUNT does not step by one at a window end");

  a_copy_holds_window :
  assert property (@(posedge clk) disable iff (!rst_n) settled[SETTLE-1] && $past(
      mon_last_e, COPY_DELAY
  ) |-> errcnt_sum == $past(
      window_words, COPY_DELAY
  ) + 1'b1)
  else $error("ERRCNT copies do not add up to the window length");

  a_hist_holds_window :
  assert property (@(posedge clk) disable iff (!rst_n) settled[SETTLE-1] && $past(
      mon_last_e, COPY_DELAY
  ) |-> (hist_full ? hist_sum <= errcnt_sum : hist_sum == errcnt_sum))
  else $error("histogram copy does not add up to the window length");

  // ==========================================================================
  // PRBS reference error count
  // ==========================================================================
  logic [ORDER-1:0] stream_hist;
  logic [ERR_W-1:0] word_errors;

  always_comb begin
    logic [ORDER+BITS-1:0] stream;
    stream[ORDER-1:0] = stream_hist;
    for (int bit_index = 0; bit_index < BITS; bit_index++) begin
      stream[ORDER+bit_index] = out_data[bit_index^1];
    end
    word_errors = '0;
    for (int bit_index = 0; bit_index < BITS; bit_index++) begin
      word_errors += ERR_W'(stream[ORDER+bit_index] ^ stream[ORDER-FEEDBACK+bit_index] ^
                            stream[bit_index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_hist <= '0;
    end else if (out_valid) begin
      for (int bit_index = 0; bit_index < ORDER; bit_index++) begin
        if (bit_index + BITS < ORDER) begin
          stream_hist[bit_index] <= stream_hist[bit_index+BITS];
        end else begin
          stream_hist[bit_index] <= out_data[(bit_index+BITS-ORDER)^1];
        end
      end
    end
  end

  // Words on the port three cycles back reach the lock and count update now
  logic [SETTLE-2:0] word_valid;
  logic [SETTLE-2:0] word_en;
  logic [ ERR_W-1:0] word_count [SETTLE-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid <= '0;
      word_en    <= '0;
      for (int stage = 0; stage < SETTLE - 1; stage++) begin
        word_count[stage] <= '0;
      end
    end else begin
      word_valid    <= {word_valid[SETTLE-3:0], out_valid};
      word_en       <= {word_en[SETTLE-3:0], cfg_prbs_en};
      word_count[0] <= word_errors;
      for (int stage = 1; stage < SETTLE - 1; stage++) begin
        word_count[stage] <= word_count[stage-1];
      end
    end
  end

  logic             update_valid;
  logic             update_en;
  logic [ERR_W-1:0] update_errors;

  assign update_valid  = word_valid[SETTLE-2];
  assign update_en     = word_en[SETTLE-2];
  assign update_errors = word_count[SETTLE-2];

  // ==========================================================================
  // PRBS lock rule
  // ==========================================================================
  logic [RUN_W-1:0] clean_run;
  logic             locked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_run <= '0;
      locked    <= 1'b0;
    end else if (!cfg_prbs_en) begin
      clean_run <= '0;
      locked    <= 1'b0;
    end else if (update_valid && update_en) begin
      if (update_errors == 0) begin
        if (clean_run < RUN_W'(LQ_PRBS_LOCK_RUN)) begin
          clean_run <= clean_run + 1'b1;
        end
        if (clean_run + 1 >= LQ_PRBS_LOCK_RUN) begin
          locked <= 1'b1;
        end
      end else begin
        clean_run <= '0;
        if (update_errors >= ERR_W'(LANES / 2)) begin
          locked <= 1'b0;
        end
      end
    end
  end

  a_lock_rule :
  assert property (@(posedge clk) disable iff (!rst_n) prbs_lock == (locked && cfg_prbs_en))
  else $error("PRBS LOCK does not follow the lock rule");

  // ==========================================================================
  // PRBS count
  // ==========================================================================
  logic                   counted;
  logic [LQ_PRBS_ERR_W:0] count_sum;

  assign counted = update_valid && update_en && cfg_prbs_en && prbs_lock && update_errors != 0;
  assign count_sum = (reg_prbs_clear ? '0 : {1'b0, prbs_count}) +
      (counted ? (LQ_PRBS_ERR_W + 1)'(update_errors) : '0);

  a_count_grows :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      reg_prbs_clear
  ) |-> prbs_count >= $past(
      prbs_count
  ))
  else $error("PRBS count decreased without a clear");

  a_count_rule :
  assert property (@(posedge clk) disable iff (!rst_n) prbs_count == ($past(
      count_sum[LQ_PRBS_ERR_W]
  ) ? '1 : $past(
      count_sum[LQ_PRBS_ERR_W-1:0]
  )))
  else $error("PRBS count is not the saturating sum of counted words");

  a_event_rule :
  assert property (@(posedge clk) disable iff (!rst_n) prbs_err_event == $past(counted))
  else $error("PRBS_ERR event does not match a counted word with errors");

  a_hi_copy :
  assert property (@(posedge clk) disable iff (!rst_n) prbs_hi_copy == ($past(
      reg_prbs_lo_read
  ) ? $past(
      prbs_count[LQ_PRBS_ERR_W-1:HALF_W]
  ) : $past(
      prbs_hi_copy
  )))
  else $error("PRBS_ERR_HI copy changed without a PRBS_ERR_LO read");

endmodule
