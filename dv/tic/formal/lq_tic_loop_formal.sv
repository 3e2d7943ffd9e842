// ============================================================================
// lq_tic_loop_formal.sv : code steps, rails and accumulator sums
// ============================================================================

module lq_tic_loop_formal #(
    parameter integer LANES   = 8,
    parameter integer SUBADCS = 4,
    parameter integer CLAIMS  = 0,
    parameter integer STEPS   = 0
) (
    clk,
    start,
    decide,
    commit,
    err_offset,
    err_gain,
    sign_skew,
    loops,
    track,
    step_acq,
    step_trk,
    max_step,
    code_we,
    code_index,
    code_value
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_tic_defs.vh"
  `include "lq_tic_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer Q       = LQ_TIC_SUB_W;
  localparam integer CW      = LQ_TIC_CODE_W;
  localparam integer AW      = LQ_TIC_ACC_W;
  localparam integer STEPS_W = LQ_TIC_TRIMS * LQ_TIC_STEP_W;
  localparam integer SUM_W   = AW + Q;

  localparam [1:0] EP_IDLE   = 2'd0;
  localparam [1:0] EP_STREAM = 2'd1;
  localparam [1:0] EP_WAIT   = 2'd2;
  localparam [1:0] EP_LOAD   = 2'd3;
  // verilog_format: on

  input clk;
  input start;
  input decide;
  input commit;
  input [LQ_TIC_EO_W-1:0] err_offset;
  input [LQ_TIC_EG_W-1:0] err_gain;
  input [1:0] sign_skew;
  input [LQ_TIC_TRIMS-1:0] loops;
  input track;
  input [STEPS_W-1:0] step_acq;
  input [STEPS_W-1:0] step_trk;
  input [LQ_TIC_MAX_STEP_W-1:0] max_step;
  input [LQ_TIC_TRIMS-1:0] code_we;
  input [Q-1:0] code_index;
  input [CW-1:0] code_value;

  // The units start from a free state, their reset never asserted: free
  // accumulators and codes within their ranges, nothing in flight. CLAIMS 0
  // checks the code steps and may start at the decision with free limited
  // slots. CLAIMS 1 checks the accumulator sums over a whole episode. STEPS 1
  // holds the steps at their reset values, because the solver does not finish
  // the sums with free shifts.
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  wire rst_n = 1'b1;

  // ==========================================================================
  // Episodes: error stream, wait, decision, code step
  // ==========================================================================
  // The sequencer's order: one sub-ADC per cycle in ascending order, at
  // least two cycles to the decision, the window's loops and kind held from
  // the stream to the code step, code writes only while nothing runs, and
  // settings that do not change while the loops run.
  reg [1:0] ep_state;
  reg [Q-1:0] ep_index;
  reg [1:0] ep_wait;
  reg [LQ_TIC_TRIMS-1:0] ep_loops;
  reg ep_track;
  reg [STEPS_W-1:0] held_acq;
  reg [STEPS_W-1:0] held_trk;
  reg [LQ_TIC_MAX_STEP_W-1:0] held_max;

  wire est_valid = (ep_state == EP_STREAM);
  wire est_last = est_valid && (ep_index == SUBADCS - 1);
  wire seq_commit = (ep_state == EP_WAIT) && (ep_wait == 2'd2) && decide && commit;

  always @(posedge clk) begin
    if (init) begin
      ep_state <= EP_IDLE;
      ep_index <= {Q{1'b0}};
      ep_wait  <= 2'd0;
      ep_loops <= {LQ_TIC_TRIMS{1'b0}};
      ep_track <= 1'b0;
      held_acq <= step_acq;
      held_trk <= step_trk;
      held_max <= max_step;
    end else begin
      case (ep_state)
        EP_IDLE:
        if (start && !(|code_we)) begin
          ep_state <= EP_STREAM;
          ep_index <= {Q{1'b0}};
          ep_loops <= loops;
          ep_track <= track;
        end
        EP_STREAM: begin
          ep_index <= ep_index + 1'b1;
          if (est_last) begin
            ep_state <= EP_WAIT;
            ep_wait  <= 2'd0;
          end
        end
        EP_WAIT:
        if (ep_wait != 2'd2) begin
          ep_wait <= ep_wait + 1'b1;
        end else if (decide) begin
          ep_state <= commit ? EP_LOAD : EP_IDLE;
          ep_wait  <= 2'd0;
        end
        default:
        if (ep_wait == 2'd1) begin
          ep_state <= EP_IDLE;
        end else begin
          ep_wait <= ep_wait + 1'b1;
        end
      endcase
    end
  end

  always @* begin
    if (!init) begin
      assume (step_acq == held_acq && step_trk == held_trk && max_step == held_max);
    end
    assume (step_acq[LQ_TIC_STEP_SKEW_LSB+:LQ_TIC_STEP_W] <= LQ_TIC_STEP_T_MAX);
    assume (step_trk[LQ_TIC_STEP_SKEW_LSB+:LQ_TIC_STEP_W] <= LQ_TIC_STEP_T_MAX);
    assume (max_step != {LQ_TIC_MAX_STEP_W{1'b0}});
    if (STEPS == 1) begin
      assume (step_acq == LQ_TIC_STEP_ACQ_RESET[STEPS_W-1:0]);
      assume (step_trk == LQ_TIC_STEP_TRK_RESET[STEPS_W-1:0]);
    end
    assume (sign_skew != 2'b10);
    assume ((code_we & (code_we - 1'b1)) == {LQ_TIC_TRIMS{1'b0}});
    if (|code_we) assume (ep_state == EP_IDLE && !init && code_value != {1'b1, {(CW - 1) {1'b0}}});
  end

  // ==========================================================================
  // Units under proof
  // ==========================================================================
  wire [LQ_TIC_BUS_W-1:0] trim_offset;
  wire [LQ_TIC_BUS_W-1:0] trim_gain;
  wire [LQ_TIC_BUS_W-1:0] trim_skew;
  wire [LQ_TIC_TRIMS-1:0] loop_code_load;
  wire [LQ_TIC_BUS_W-1:0] loop_code_offset;
  wire [LQ_TIC_BUS_W-1:0] loop_code_gain;
  wire [LQ_TIC_BUS_W-1:0] loop_code_skew;
  wire [LQ_TIC_TRIMS-1:0] loop_rail;
  wire                    loop_wide_move;

  lq_tic_loop #(
      .LANES  (LANES),
      .SUBADCS(SUBADCS)
  ) u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_rst_n       (rst_n),
      .est_valid       (est_valid),
      .est_index       (ep_index),
      .est_err_offset  (err_offset),
      .est_err_gain    (err_gain),
      .est_sign_skew   (sign_skew),
      .est_last        (est_last),
      .seq_loops       (ep_loops),
      .seq_track       (ep_track),
      .seq_commit      (seq_commit),
      .cfg_step_acq    (step_acq),
      .cfg_step_trk    (step_trk),
      .cfg_max_step    (max_step),
      .reg_code_we     (code_we),
      .reg_code_index  (code_index),
      .reg_code_value  (code_value),
      .trim_offset     (trim_offset),
      .trim_gain       (trim_gain),
      .trim_skew       (trim_skew),
      .loop_code_load  (loop_code_load),
      .loop_code_offset(loop_code_offset),
      .loop_code_gain  (loop_code_gain),
      .loop_code_skew  (loop_code_skew),
      .loop_rail       (loop_rail),
      .loop_wide_move  (loop_wide_move)
  );

  lq_tic_trim #(
      .LANES  (LANES),
      .SUBADCS(SUBADCS)
  ) u_trim (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_code_we     (code_we),
      .reg_code_index  (code_index),
      .reg_code_value  (code_value),
      .loop_code_load  (loop_code_load),
      .loop_code_offset(loop_code_offset),
      .loop_code_gain  (loop_code_gain),
      .loop_code_skew  (loop_code_skew),
      .trim_offset     (trim_offset),
      .trim_gain       (trim_gain),
      .trim_skew       (trim_skew)
  );

  // ==========================================================================
  // Accumulator sums
  // ==========================================================================
  wire [SUBADCS*AW-1:0] acc_gain;
  wire [SUBADCS*AW-1:0] acc_skew;
  genvar sub;
  generate
    for (sub = 0; sub < SUBADCS; sub = sub + 1) begin : g_acc
      assign acc_gain[sub*AW+:AW] = u_loop.g_sub[sub].acc_g;
      assign acc_skew[sub*AW+:AW] = u_loop.g_sub[sub].acc_t;
    end
  endgenerate

  reg [SUM_W-1:0] sum_gain;
  reg [SUM_W-1:0] sum_skew;
  reg rail_gain;
  reg rail_skew;
  integer k;
  always @* begin
    sum_gain  = {SUM_W{1'b0}};
    sum_skew  = {SUM_W{1'b0}};
    rail_gain = 1'b0;
    rail_skew = 1'b0;
    for (k = 0; k < SUBADCS; k = k + 1) begin
      sum_gain = sum_gain + {{Q{acc_gain[k*AW+AW-1]}}, acc_gain[k*AW+:AW]};
      sum_skew = sum_skew + {{Q{acc_skew[k*AW+AW-1]}}, acc_skew[k*AW+:AW]};
      rail_gain = rail_gain | (acc_gain[k*AW+:AW] == LQ_TIC_ACC_MAX[AW-1:0]) |
          (acc_gain[k*AW+:AW] == -LQ_TIC_ACC_MAX[AW-1:0]);
      rail_skew = rail_skew | (acc_skew[k*AW+:AW] == LQ_TIC_ACC_MAX[AW-1:0]) |
          (acc_skew[k*AW+:AW] == -LQ_TIC_ACC_MAX[AW-1:0]);
    end
  end

  // ==========================================================================
  // Free start
  // ==========================================================================
  function automatic limited;
    input [AW-1:0] value;
    limited = ($signed(value) <= $signed(LQ_TIC_ACC_MAX)) && ($signed(value) >= -$signed(LQ_TIC_ACC_MAX));
  endfunction

  generate
    for (sub = 0; sub < SUBADCS; sub = sub + 1) begin : g_start
      always @* begin
        if (init) begin
          assume (limited(u_loop.g_sub[sub].acc_o));
          assume (limited(u_loop.g_sub[sub].acc_g));
          assume (limited(u_loop.g_sub[sub].acc_t));
          assume (limited(u_loop.g_sub[sub].slot_o[AW-1:0]));
          assume (limited(u_loop.g_sub[sub].slot_g[AW-1:0]));
          assume (limited(u_loop.g_sub[sub].slot_t));
          assume (trim_offset[sub*CW+:CW] != {1'b1, {(CW - 1) {1'b0}}});
          assume (trim_gain[sub*CW+:CW] != {1'b1, {(CW - 1) {1'b0}}});
          assume (trim_skew[sub*CW+:CW] != {1'b1, {(CW - 1) {1'b0}}});
        end
      end
    end
  endgenerate

  always @* begin
    if (init) begin
      if (CLAIMS == 1) assume (ep_state == EP_IDLE);
      else assume (ep_state == EP_IDLE || (ep_state == EP_WAIT && ep_wait == 2'd2));
      assume (!u_loop.loop_valid_u1 && !u_loop.loop_last_u1 && !u_loop.loop_finish_u2);
      assume (!u_loop.loop_step_c1);
    end
  end

  // ==========================================================================
  // Previous cycle
  // ==========================================================================
  reg [LQ_TIC_BUS_W-1:0] past_offset;
  reg [LQ_TIC_BUS_W-1:0] past_gain;
  reg [LQ_TIC_BUS_W-1:0] past_skew;
  reg [LQ_TIC_TRIMS-1:0] past_load;
  reg [LQ_TIC_TRIMS-1:0] past_we;
  reg [Q-1:0] past_index;
  reg past_commit;
  reg [LQ_TIC_TRIMS-1:0] past_loops;
  reg [SUM_W-1:0] past_sum_gain;
  reg [SUM_W-1:0] past_sum_skew;
  always @(posedge clk) begin
    past_offset   <= trim_offset;
    past_gain     <= trim_gain;
    past_skew     <= trim_skew;
    past_load     <= loop_code_load;
    past_we       <= code_we;
    past_index    <= code_index;
    past_commit   <= seq_commit;
    past_loops    <= ep_loops;
    past_sum_gain <= sum_gain;
    past_sum_skew <= sum_skew;
  end

  // ==========================================================================
  // Claims
  // ==========================================================================
  // A code changes only in the cycle after its code step or a write to it,
  // a code step moves it by at most the trim's rate limit, -64 never
  // appears, and an applied update keeps the gain and skew accumulator sums
  // unless an accumulator of that trim sits at a rail.
  function automatic step_ok;
    input [CW-1:0] now;
    input [CW-1:0] prior;
    input [LQ_TIC_MAX_STEP_W-1:0] limit;
    reg signed [CW:0] delta;
    begin
      delta = $signed({now[CW-1], now}) - $signed({prior[CW-1], prior});
      step_ok = (delta <= $signed({2'b00, limit})) && (delta >= -$signed({2'b00, limit}));
    end
  endfunction

  generate
    for (sub = 0; sub < SUBADCS; sub = sub + 1) begin : g_claim
      wire [CW-1:0] now_o = trim_offset[sub*CW+:CW];
      wire [CW-1:0] now_g = trim_gain[sub*CW+:CW];
      wire [CW-1:0] now_t = trim_skew[sub*CW+:CW];
      wire [CW-1:0] was_o = past_offset[sub*CW+:CW];
      wire [CW-1:0] was_g = past_gain[sub*CW+:CW];
      wire [CW-1:0] was_t = past_skew[sub*CW+:CW];
      wire written = (past_index == sub);
      always @(posedge clk) begin
        if (!init && CLAIMS == 0) begin
          assert (now_o != {1'b1, {(CW - 1) {1'b0}}});
          assert (now_g != {1'b1, {(CW - 1) {1'b0}}});
          assert (now_t != {1'b1, {(CW - 1) {1'b0}}});
          if (now_o != was_o) assert (past_load[0] || (past_we[0] && written));
          if (now_g != was_g) assert (past_load[1] || (past_we[1] && written));
          if (now_t != was_t) assert (past_load[2] || (past_we[2] && written));
          if (past_load[0] && !past_we[0]) assert (step_ok(now_o, was_o, held_max));
          if (past_load[1] && !past_we[1]) assert (step_ok(now_g, was_g, held_max));
          if (past_load[2] && !past_we[2]) assert (step_ok(now_t, was_t, 6'd1));
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!init && past_commit && CLAIMS == 1) begin
      if (past_loops[LQ_TIC_LOOP_GAIN] && !rail_gain) assert (sum_gain == past_sum_gain);
      if (past_loops[LQ_TIC_LOOP_SKEW] && !rail_skew) assert (sum_skew == past_sum_skew);
    end
  end

endmodule
