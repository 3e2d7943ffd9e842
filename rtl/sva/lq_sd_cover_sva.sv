// ============================================================================
// lq_sd_cover_sva.sv : Lorca-SD cover points of the test plan
// ============================================================================

// Every checker starts counting at its first reset, because a hit from the
// random power-up state would mean nothing. Past values are kept in plain
// registers, so each point is a single-cycle expression.

// ============================================================================
// Top: stream and resets
// ============================================================================
module lq_sd_top_cover #(
    parameter integer LANES = 320
) (
    input logic               clk,
    input logic               rst_n,
    input logic               sd_rst_n,
    input logic               sd_dp_rst_n,
    input logic               in_valid,
    input logic               dp_in_valid,
    input logic [LANES*8-1:0] in_data
);

  bit   armed = 1'b0;

  logic rst_n_last;
  logic dp_rst_n_last;
  logic in_valid_last;
  logic dp_valid_last;
  logic dp_valid_before;
  logic all_equal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b1;
  end

  always_ff @(posedge clk) begin
    rst_n_last      <= rst_n;
    dp_rst_n_last   <= sd_dp_rst_n;
    in_valid_last   <= in_valid;
    dp_valid_last   <= dp_in_valid;
    dp_valid_before <= dp_valid_last;
  end

  always_comb begin
    all_equal = 1'b1;
    for (int lane = 1; lane < LANES; lane++) begin
      if (in_data[lane*8+:8] != in_data[7:0]) all_equal = 1'b0;
    end
  end

  // Valid gap of one cycle, so the next word waits on the tail
  c_gap_after_word :
  cover property (@(posedge clk) disable iff (!sd_dp_rst_n || !armed)
      dp_valid_before && !dp_valid_last && dp_in_valid);

  // Resets that cut into the stream
  c_dp_reset_traffic :
  cover property (@(posedge clk) disable iff (!armed)
      sd_rst_n && dp_rst_n_last && !sd_dp_rst_n && in_valid_last);

  c_rst_n_traffic :
  cover property (@(posedge clk) disable iff (!armed) rst_n_last && !rst_n && in_valid_last);

  // Word of equal samples, rich in ties
  c_all_equal_word :
  cover property (@(posedge clk) disable iff (!sd_dp_rst_n || !armed) dp_in_valid && all_equal);

`ifdef LQ_SD_COVERAGE
  // The testbench writes the coverage data of the run when the model ends
  import "DPI-C" function void lq_sd_coverage_write();

  final lq_sd_coverage_write();
`endif

endmodule

// ============================================================================
// Register file
// ============================================================================
module lq_sd_regs_cover (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic        pready,
    input logic        pslverr,
    input logic        dp_in_reset,
    input logic        adp_busy,
    input logic        adp_pending
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [11:0] SHADOW_LAST = LQ_SD_REG_SHADOW_REF0 + 12'h03C;

  bit   armed = 1'b0;

  logic pready_last;
  logic dp_in_reset_last;
  logic access;
  logic shadow_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b1;
  end

  always_ff @(posedge clk) begin
    pready_last      <= pready;
    dp_in_reset_last <= dp_in_reset;
  end

  assign access = psel && penable && pready;
  assign shadow_refused = access && pwrite && pslverr && (paddr >= LQ_SD_REG_SHADOW_REF0) &&
      (paddr <= SHADOW_LAST) && (paddr[1:0] == 2'b00);

  // Shadow writes refused, one cause at a time
  c_shadow_refused_busy :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      shadow_refused && adp_busy && !adp_pending && !dp_in_reset);

  c_shadow_refused_pending :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      shadow_refused && adp_pending && !adp_busy && !dp_in_reset);

  c_shadow_refused_dp_reset :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) shadow_refused && dp_in_reset);

  // Access in the first cycle out of each reset. The pin reset also holds
  // the datapath, so the second point asks for a released register file.
  c_access_after_rst_n :
  cover property (@(posedge clk) disable iff (!armed) access && !pready_last);

  c_access_after_dp_reset :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
      access && pready_last && dp_in_reset_last && !dp_in_reset);

endmodule

// ============================================================================
// Accumulators, sets and commits
// ============================================================================
module lq_sd_set_cover #(
    parameter integer LANES       = 320,
    parameter integer BLOCK       = 32,
    parameter integer ADAPT_LANES = 10
) (
    clk,
    dp_rst_n,
    dp_in_reset,
    hold,
    cfg_run,
    cfg_commit_intvl,
    reg_shadow_we,
    reg_commit,
    adp_update_g2,
    adp_delta_g2,
    adp_acc,
    adp_apply,
    adp_request,
    adp_pending_soft,
    adp_pending_adapt,
    adp_tag,
    adp_drain
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam int DELTA_W = LQ_SD_GRAD_W + LQ_SD_STEP_MAX;
  localparam int DRAIN_W = $clog2(LQ_SD_DRAIN + 1);
  localparam int ACC_MAX = (1 << (LQ_SD_ACC_W - 1)) - 1;
  localparam int ACC_MIN = -(1 << (LQ_SD_ACC_W - 1));
  // verilog_format: on

  input logic clk;
  input logic dp_rst_n;
  input logic dp_in_reset;
  input logic hold;
  input logic cfg_run;
  input logic [LQ_SD_INTVL_W-1:0] cfg_commit_intvl;
  input logic reg_shadow_we;
  input logic reg_commit;
  input logic adp_update_g2;
  input logic [LQ_SD_REFS*DELTA_W-1:0] adp_delta_g2;
  input logic [LQ_SD_REFS*LQ_SD_ACC_W-1:0] adp_acc;
  input logic adp_apply;
  input logic adp_request;
  input logic adp_pending_soft;
  input logic adp_pending_adapt;
  input logic [LQ_SD_TAG_W-1:0] adp_tag;
  input logic [DRAIN_W-1:0] adp_drain;

  bit                    armed = 1'b0;

  logic                  apply_last;
  logic                  hold_last;
  logic [LQ_SD_REFS-1:0] over_high;
  logic [LQ_SD_REFS-1:0] over_low;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) armed <= 1'b1;
  end

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      apply_last <= 1'b0;
      hold_last  <= 1'b0;
    end else begin
      apply_last <= adp_apply;
      hold_last  <= hold;
    end
  end

  // Accumulator sums past either rail
  always_comb begin
    for (int entry = 0; entry < LQ_SD_REFS; entry++) begin
      int sum;
      sum = int'($signed(adp_acc[entry*LQ_SD_ACC_W+:LQ_SD_ACC_W])) +
          int'($signed(adp_delta_g2[entry*DELTA_W+:DELTA_W]));
      over_high[entry] = sum > ACC_MAX;
      over_low[entry] = sum < ACC_MIN;
    end
  end

  // Commits
  c_commit_consecutive_words :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed) apply_last && adp_apply);

  c_soft_commit_hold_rise :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed)
      reg_commit && hold && !hold_last);

  c_adapt_commit_dropped_hold :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed) adp_request && hold);

  c_adapt_pending_cancelled :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed)
      adp_pending_adapt && !adp_pending_soft && hold);

  c_commit_merged_pending :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed)
      adp_request && adp_pending_adapt && !adp_apply && !hold);

  c_tag_wrap :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed)
      adp_apply && (adp_tag == {LQ_SD_TAG_W{1'b1}}));

  // Accumulator saturation
  c_acc_sat_high :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed)
      adp_update_g2 && !dp_in_reset && !reg_shadow_we && |over_high);

  c_acc_sat_low :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed)
      adp_update_g2 && !dp_in_reset && !reg_shadow_we && |over_low);

  // Updates with no commit interval
  c_intvl_zero_updates :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed)
      adp_update_g2 && (cfg_commit_intvl == '0));

  // Last drain cycle after RUN is cleared
  c_busy_drain_end :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed)
      !cfg_run && (adp_drain == DRAIN_W'(1)));

endmodule

// ============================================================================
// Update words and rotation
// ============================================================================
module lq_sd_rotation_cover #(
    parameter integer LANES       = 320,
    parameter integer BLOCK       = 32,
    parameter integer ADAPT_LANES = 10
) (
    clk,
    dp_rst_n,
    cfg_track,
    adp_update,
    adp_rotation
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int ROT_LAST = LQ_SD_STRIDE - 1;

  input logic clk;
  input logic dp_rst_n;
  input logic cfg_track;
  input logic adp_update;
  input logic [LQ_SD_ROT_W-1:0] adp_rotation;

  bit                      armed = 1'b0;

  logic [LQ_SD_STRIDE-1:0] seen;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) armed <= 1'b1;
  end

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      seen <= '0;
    end else if (adp_update) begin
      seen[adp_rotation] <= 1'b1;
    end
  end

  // Rotation values
  c_rotation_first :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed)
      adp_update && (int'(adp_rotation) == 0));

  c_rotation_last :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed)
      adp_update && (int'(adp_rotation) == ROT_LAST));

  c_rotation_every :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed) &seen);

  // Tracking update
  c_track_update :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed) adp_update && cfg_track);

endmodule

// ============================================================================
// Monitor
// ============================================================================
module lq_sd_monitor_cover #(
    parameter integer WORDS_W = 25
) (
    input logic               clk,
    input logic               dp_rst_n,
    input logic [        4:0] cfg_err_window,
    input logic               mon_valid_q2,
    input logic               mon_end_q2,
    input logic [WORDS_W-1:0] mon_words_next,
    input logic               mon_close,
    input logic               mon_prbs_lock
);

  bit   armed = 1'b0;

  logic lock_last;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) armed <= 1'b1;
  end

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) lock_last <= 1'b0;
    else lock_last <= mon_prbs_lock;
  end

  // Error power windows
  c_err_window_end :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed) mon_close);

  // The count already past a window written smaller
  c_err_window_below_count :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed)
      mon_valid_q2 && mon_end_q2 && (longint'(mon_words_next) > (longint'(1) << cfg_err_window)));

  // PRBS lock
  c_prbs_lock_rise :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed) mon_prbs_lock && !lock_last);

  c_prbs_lock_fall :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed) !mon_prbs_lock && lock_last);

endmodule

// ============================================================================
// Output precoding
// ============================================================================
module lq_sd_out_cover (
    input logic clk,
    input logic dp_rst_n,
    input logic dec_valid_c1,
    input logic cfg_precode
);

  bit   armed = 1'b0;

  logic word_seen;
  logic precode_last;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) armed <= 1'b1;
  end

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      word_seen    <= 1'b0;
      precode_last <= 1'b0;
    end else if (dec_valid_c1) begin
      word_seen    <= 1'b1;
      precode_last <= cfg_precode;
    end
  end

  c_precode_switch :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed)
      dec_valid_c1 && word_seen && (cfg_precode != precode_last));

endmodule

// ============================================================================
// Carry of the decision unit
// ============================================================================
module lq_sd_carry_cover (
    input logic clk,
    input logic dp_rst_n,
    input logic dec_carry_load
);

  bit   armed = 1'b0;

  logic word_seen;
  logic load_last;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) armed <= 1'b1;
  end

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      word_seen <= 1'b0;
      load_last <= 1'b0;
    end else begin
      word_seen <= word_seen || dec_carry_load;
      load_last <= dec_carry_load;
    end
  end

  c_carry_after_gap :
  cover property (@(posedge clk) disable iff (!dp_rst_n || !armed)
      dec_carry_load && word_seen && !load_last);

endmodule
