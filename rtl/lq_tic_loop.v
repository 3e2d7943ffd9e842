// ============================================================================
// lq_tic_loop.v : Lorca-TIC loop accumulators and code steps
// ============================================================================

module lq_tic_loop #(
    parameter integer LANES   = 160,
    parameter integer SUBADCS = 16
) (
    clk,
    rst_n,
    eng_rst_n,
    est_valid,
    est_index,
    est_err_offset,
    est_err_gain,
    est_sign_skew,
    est_last,
    seq_loops,
    seq_track,
    seq_commit,
    cfg_step_acq,
    cfg_step_trk,
    cfg_max_step,
    reg_code_we,
    reg_code_index,
    reg_code_value,
    trim_offset,
    trim_gain,
    trim_skew,
    loop_code_load,
    loop_code_offset,
    loop_code_gain,
    loop_code_skew,
    loop_rail,
    loop_wide_move
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_tic_defs.vh"
  `include "lq_tic_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer Q         = LQ_TIC_SUB_W;
  localparam integer STEPS_W   = LQ_TIC_TRIMS * LQ_TIC_STEP_W;
  localparam integer WIDE_O_W  = LQ_TIC_EO_W + LQ_TIC_FRAC;
  localparam integer WIDE_G_W  = LQ_TIC_EG_W + LQ_TIC_FRAC;
  localparam integer SUM_G_W   = LQ_TIC_UPD_W + Q;
  localparam integer COUNT_T_W = Q + 2;
  localparam integer DIFF_T_W  = LQ_TIC_FRAC + 2;
  localparam integer NEXT_W    = LQ_TIC_UPD_W + 2;
  localparam integer DEV_W     = LQ_TIC_ACC_W + 1;
  localparam integer DELTA_W   = LQ_TIC_CODE_W + 1;

  localparam [LQ_TIC_UPD_W-1:0]       UPD_MAX       = {1'b0, {(LQ_TIC_UPD_W - 1) {1'b1}}};
  localparam [LQ_TIC_UPD_W-1:0]       UPD_MIN       = {1'b1, {(LQ_TIC_UPD_W - 1) {1'b0}}};
  localparam [LQ_TIC_UPD_W-1:0]       UPD_MASK      = {{(LQ_TIC_UPD_W - Q) {1'b1}}, {Q{1'b0}}};
  localparam [LQ_TIC_ACC_W-1:0]       ACC_MAX       = LQ_TIC_ACC_MAX[LQ_TIC_ACC_W-1:0];
  localparam [LQ_TIC_ACC_W-1:0]       ACC_MIN       = -ACC_MAX;
  localparam [NEXT_W-1:0]             NEXT_MAX      = {{(NEXT_W - LQ_TIC_ACC_W) {1'b0}}, ACC_MAX};
  localparam [NEXT_W-1:0]             NEXT_MIN      = -NEXT_MAX;
  localparam [DEV_W-1:0]              DEV_ONE       = 1 << LQ_TIC_FRAC;
  localparam [DELTA_W-1:0]            STEP_ONE      = 1;
  localparam [3:0]                    FRAC_Q        = LQ_TIC_FRAC[3:0] - Q[3:0];
  localparam [LQ_TIC_MAX_STEP_W-1:0]  SKEW_MAX_STEP = 1;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire eng_rst_n;

  // Error stream
  input wire est_valid;
  input wire [Q-1:0] est_index;
  input wire [LQ_TIC_EO_W-1:0] est_err_offset;
  input wire [LQ_TIC_EG_W-1:0] est_err_gain;
  input wire [1:0] est_sign_skew;
  input wire est_last;

  // Window settings and update strobe
  input wire [LQ_TIC_TRIMS-1:0] seq_loops;
  input wire seq_track;
  input wire seq_commit;
  input wire [STEPS_W-1:0] cfg_step_acq;
  input wire [STEPS_W-1:0] cfg_step_trk;
  input wire [LQ_TIC_MAX_STEP_W-1:0] cfg_max_step;

  // Code writes, one enable per trim
  input wire [LQ_TIC_TRIMS-1:0] reg_code_we;
  input wire [Q-1:0] reg_code_index;
  input wire [LQ_TIC_CODE_W-1:0] reg_code_value;

  // Codes on the trim ports
  input wire [LQ_TIC_BUS_W-1:0] trim_offset;
  input wire [LQ_TIC_BUS_W-1:0] trim_gain;
  input wire [LQ_TIC_BUS_W-1:0] trim_skew;

  // Code step
  output wire [LQ_TIC_TRIMS-1:0] loop_code_load;
  output wire [LQ_TIC_BUS_W-1:0] loop_code_offset;
  output wire [LQ_TIC_BUS_W-1:0] loop_code_gain;
  output wire [LQ_TIC_BUS_W-1:0] loop_code_skew;
  output wire [LQ_TIC_TRIMS-1:0] loop_rail;
  output wire loop_wide_move;

  // Limit to the code range of the accumulator
  function [LQ_TIC_ACC_W-1:0] limit_acc;
    input [NEXT_W-1:0] value;
    begin
      if ($signed(value) > $signed(NEXT_MAX)) begin
        limit_acc = ACC_MAX;
      end else if ($signed(value) < $signed(NEXT_MIN)) begin
        limit_acc = ACC_MIN;
      end else begin
        limit_acc = value[LQ_TIC_ACC_W-1:0];
      end
    end
  endfunction

  // Code after one update, with the wide-move flag on top
  function [LQ_TIC_CODE_W:0] code_step;
    input [LQ_TIC_ACC_W-1:0] acc;
    input [LQ_TIC_CODE_W-1:0] code;
    input [LQ_TIC_MAX_STEP_W-1:0] limit;
    input track;
    reg [DELTA_W-1:0] rounded;
    reg [DELTA_W-1:0] delta;
    reg [DELTA_W-1:0] bound;
    reg [DELTA_W-1:0] step;
    reg [  DEV_W-1:0] deviation;
    reg               move;
    begin
      rounded = {acc[LQ_TIC_ACC_W-1], acc[LQ_TIC_ACC_W-1:LQ_TIC_FRAC]} +
          {{(DELTA_W - 1) {1'b0}}, acc[LQ_TIC_FRAC-1]};
      delta = rounded - {code[LQ_TIC_CODE_W-1], code};
      bound = {{(DELTA_W - LQ_TIC_MAX_STEP_W) {1'b0}}, limit};
      if ($signed(delta) > $signed(bound)) begin
        step = bound;
      end else if ($signed(delta) < -$signed(bound)) begin
        step = -bound;
      end else begin
        step = delta;
      end

      // Tracking holds a code until the accumulator is a whole code away
      deviation = {acc[LQ_TIC_ACC_W-1], acc} - {code[LQ_TIC_CODE_W-1], code, {LQ_TIC_FRAC{1'b0}}};
      move = ~track | ($signed(deviation) >= $signed(DEV_ONE)) |
          ($signed(deviation) <= -$signed(DEV_ONE));

      if (move) begin
        code_step[LQ_TIC_CODE_W-1:0] = code + step[LQ_TIC_CODE_W-1:0];
        code_step[LQ_TIC_CODE_W] = ($signed(step) > $signed(STEP_ONE)) |
            ($signed(step) < -$signed(STEP_ONE));
      end else begin
        code_step = {1'b0, code};
      end
    end
  endfunction

  // ==========================================================================
  // Steps of the window
  // ==========================================================================
  wire [STEPS_W-1:0] loop_steps = seq_track ? cfg_step_trk : cfg_step_acq;
  wire [LQ_TIC_STEP_W-1:0] loop_shift_o = loop_steps[LQ_TIC_STEP_OFFSET_LSB+:LQ_TIC_STEP_W];
  wire [LQ_TIC_STEP_W-1:0] loop_shift_g = loop_steps[LQ_TIC_STEP_GAIN_LSB+:LQ_TIC_STEP_W];
  wire [LQ_TIC_STEP_W-1:0] loop_shift_t = loop_steps[LQ_TIC_STEP_SKEW_LSB+:LQ_TIC_STEP_W];

  // ==========================================================================
  // U1: updates by shift and saturation
  // ==========================================================================
  wire signed [WIDE_O_W-1:0] loop_shifted_o = $signed(
      {est_err_offset, {LQ_TIC_FRAC{1'b0}}}
  ) >>> loop_shift_o;
  wire signed [WIDE_G_W-1:0] loop_shifted_g = $signed(
      {est_err_gain, {LQ_TIC_FRAC{1'b0}}}
  ) >>> loop_shift_g;

  wire loop_high_o = ~loop_shifted_o[WIDE_O_W-1] & (|loop_shifted_o[WIDE_O_W-2:LQ_TIC_UPD_W-1]);
  wire loop_low_o = loop_shifted_o[WIDE_O_W-1] & ~(&loop_shifted_o[WIDE_O_W-2:LQ_TIC_UPD_W-1]);
  wire loop_high_g = ~loop_shifted_g[WIDE_G_W-1] & (|loop_shifted_g[WIDE_G_W-2:LQ_TIC_UPD_W-1]);
  wire loop_low_g = loop_shifted_g[WIDE_G_W-1] & ~(&loop_shifted_g[WIDE_G_W-2:LQ_TIC_UPD_W-1]);

  wire [LQ_TIC_UPD_W-1:0] loop_sat_o = loop_high_o ? UPD_MAX : loop_low_o ? UPD_MIN :
      loop_shifted_o[LQ_TIC_UPD_W-1:0];
  wire [LQ_TIC_UPD_W-1:0] loop_sat_g = loop_high_g ? UPD_MAX : loop_low_g ? UPD_MIN :
      loop_shifted_g[LQ_TIC_UPD_W-1:0];

  reg loop_valid_u1;
  reg loop_last_u1;
  reg [Q-1:0] loop_index_u1;
  reg [LQ_TIC_UPD_W-1:0] loop_upd_o_u1;
  reg [LQ_TIC_UPD_W-1:0] loop_upd_g_u1;
  reg [1:0] loop_sign_t_u1;

  always @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      loop_valid_u1 <= 1'b0;
      loop_last_u1  <= 1'b0;
    end else begin
      loop_valid_u1 <= est_valid;
      loop_last_u1  <= est_valid & est_last;
    end
  end

  // The gain update keeps whole multiples of SUBADCS, so the common part
  // divides exactly
  always @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      loop_index_u1  <= {Q{1'b0}};
      loop_upd_o_u1  <= {LQ_TIC_UPD_W{1'b0}};
      loop_upd_g_u1  <= {LQ_TIC_UPD_W{1'b0}};
      loop_sign_t_u1 <= 2'b00;
    end else if (est_valid) begin
      loop_index_u1  <= est_index;
      loop_upd_o_u1  <= loop_sat_o;
      loop_upd_g_u1  <= loop_sat_g & UPD_MASK;
      loop_sign_t_u1 <= est_sign_skew;
    end
  end

  // ==========================================================================
  // U2: common parts
  // ==========================================================================
  reg  [  SUM_G_W-1:0] loop_sum_g;
  reg  [COUNT_T_W-1:0] loop_count_t;
  reg                  loop_finish_u2;

  wire                 loop_first_u1 = (loop_index_u1 == {Q{1'b0}});
  wire [  SUM_G_W-1:0] loop_sum_g_base = loop_first_u1 ? {SUM_G_W{1'b0}} : loop_sum_g;
  wire [COUNT_T_W-1:0] loop_count_t_base = loop_first_u1 ? {COUNT_T_W{1'b0}} : loop_count_t;

  always @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      loop_sum_g   <= {SUM_G_W{1'b0}};
      loop_count_t <= {COUNT_T_W{1'b0}};
    end else if (loop_valid_u1) begin
      loop_sum_g   <= loop_sum_g_base + {{Q{loop_upd_g_u1[LQ_TIC_UPD_W-1]}}, loop_upd_g_u1};
      loop_count_t <= loop_count_t_base + {{(COUNT_T_W - 2) {loop_sign_t_u1[1]}}, loop_sign_t_u1};
    end
  end

  always @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      loop_finish_u2 <= 1'b0;
    end else begin
      loop_finish_u2 <= loop_last_u1;
    end
  end

  // Common gain part, and the skew step and its common part, both multiples
  // of 2^Q because the skew shift is at most 8
  wire [LQ_TIC_UPD_W-1:0] loop_common_g = loop_sum_g[SUM_G_W-1:Q];
  wire [LQ_TIC_STEP_W-1:0] loop_shift_u = LQ_TIC_FRAC[LQ_TIC_STEP_W-1:0] - loop_shift_t;
  wire [LQ_TIC_STEP_W-1:0] loop_shift_c = FRAC_Q - loop_shift_t;
  wire [DIFF_T_W-1:0] loop_unit_t = {{(DIFF_T_W - 1) {1'b0}}, 1'b1} << loop_shift_u;
  wire [     DIFF_T_W-1:0] loop_common_t = {
    {(DIFF_T_W - COUNT_T_W) {loop_count_t[COUNT_T_W-1]}}, loop_count_t
  } << loop_shift_c;

  // ==========================================================================
  // Per sub-ADC: slots, accumulators and code step
  // ==========================================================================
  // A slot holds the update of its sub-ADC until the stream has ended and the
  // limited new accumulator from then on, which the commit loads.
  reg loop_step_c1;
  reg [LQ_TIC_TRIMS-1:0] loop_loops_c1;
  reg loop_track_c1;

  wire [SUBADCS-1:0] loop_rail_o;
  wire [SUBADCS-1:0] loop_rail_g;
  wire [SUBADCS-1:0] loop_rail_t;
  wire [SUBADCS-1:0] loop_move_o;
  wire [SUBADCS-1:0] loop_move_g;
  wire [SUBADCS-1:0] loop_move_t;

  genvar sub;
  generate
    for (sub = 0; sub < SUBADCS; sub = sub + 1) begin : g_sub
      reg [LQ_TIC_UPD_W-1:0] slot_o;
      reg [LQ_TIC_UPD_W-1:0] slot_g;
      reg [             1:0] slot_sign_t;
      reg [LQ_TIC_ACC_W-1:0] slot_t;
      reg [LQ_TIC_ACC_W-1:0] acc_o;
      reg [LQ_TIC_ACC_W-1:0] acc_g;
      reg [LQ_TIC_ACC_W-1:0] acc_t;

      localparam [Q-1:0] INDEX = sub;

      wire                    stream_here = loop_valid_u1 & (loop_index_u1 == INDEX);
      wire                    write_here = (reg_code_index == INDEX);
      wire [LQ_TIC_ACC_W-1:0] written = {reg_code_value, {LQ_TIC_FRAC{1'b0}}};

      // Finish: limited new accumulators
      wire [      NEXT_W-1:0] sum_o;
      wire [      NEXT_W-1:0] sum_g;
      wire [      NEXT_W-1:0] sum_t;
      wire [    DIFF_T_W-1:0] update_t;

      assign update_t = (slot_sign_t == 2'b01) ? loop_unit_t :
          (slot_sign_t == 2'b11) ? -loop_unit_t : {DIFF_T_W{1'b0}};

      assign sum_o = {{(NEXT_W - LQ_TIC_ACC_W) {acc_o[LQ_TIC_ACC_W-1]}}, acc_o} +
          {{(NEXT_W - LQ_TIC_UPD_W) {slot_o[LQ_TIC_UPD_W-1]}}, slot_o};
      assign sum_g = {{(NEXT_W - LQ_TIC_ACC_W) {acc_g[LQ_TIC_ACC_W-1]}}, acc_g} +
          {{(NEXT_W - LQ_TIC_UPD_W) {slot_g[LQ_TIC_UPD_W-1]}}, slot_g} -
          {{(NEXT_W - LQ_TIC_UPD_W) {loop_common_g[LQ_TIC_UPD_W-1]}}, loop_common_g};
      assign sum_t = {{(NEXT_W - LQ_TIC_ACC_W) {acc_t[LQ_TIC_ACC_W-1]}}, acc_t} +
          {{(NEXT_W - DIFF_T_W) {update_t[DIFF_T_W-1]}}, update_t} -
          {{(NEXT_W - DIFF_T_W) {loop_common_t[DIFF_T_W-1]}}, loop_common_t};

      wire [LQ_TIC_ACC_W-1:0] next_o = limit_acc(sum_o);
      wire [LQ_TIC_ACC_W-1:0] next_g = limit_acc(sum_g);
      wire [LQ_TIC_ACC_W-1:0] next_t = limit_acc(sum_t);

      // Offset slot
      always @(posedge clk or negedge eng_rst_n) begin
        if (!eng_rst_n) begin
          slot_o <= {LQ_TIC_UPD_W{1'b0}};
        end else if (seq_loops[LQ_TIC_LOOP_OFFSET]) begin
          if (stream_here) begin
            slot_o <= loop_upd_o_u1;
          end else if (loop_finish_u2) begin
            slot_o <= {{(LQ_TIC_UPD_W - LQ_TIC_ACC_W) {next_o[LQ_TIC_ACC_W-1]}}, next_o};
          end
        end
      end

      // Gain slot
      always @(posedge clk or negedge eng_rst_n) begin
        if (!eng_rst_n) begin
          slot_g <= {LQ_TIC_UPD_W{1'b0}};
        end else if (seq_loops[LQ_TIC_LOOP_GAIN]) begin
          if (stream_here) begin
            slot_g <= loop_upd_g_u1;
          end else if (loop_finish_u2) begin
            slot_g <= {{(LQ_TIC_UPD_W - LQ_TIC_ACC_W) {next_g[LQ_TIC_ACC_W-1]}}, next_g};
          end
        end
      end

      // Skew sign and slot
      always @(posedge clk or negedge eng_rst_n) begin
        if (!eng_rst_n) begin
          slot_sign_t <= 2'b00;
          slot_t      <= {LQ_TIC_ACC_W{1'b0}};
        end else if (seq_loops[LQ_TIC_LOOP_SKEW]) begin
          if (stream_here) begin
            slot_sign_t <= loop_sign_t_u1;
          end else if (loop_finish_u2) begin
            slot_t <= next_t;
          end
        end
      end

      // Accumulators, committed together
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc_o <= {LQ_TIC_ACC_W{1'b0}};
          acc_g <= {LQ_TIC_ACC_W{1'b0}};
          acc_t <= {LQ_TIC_ACC_W{1'b0}};
        end else begin
          if (reg_code_we[LQ_TIC_LOOP_OFFSET] && write_here) begin
            acc_o <= written;
          end else if (seq_commit && seq_loops[LQ_TIC_LOOP_OFFSET]) begin
            acc_o <= slot_o[LQ_TIC_ACC_W-1:0];
          end

          if (reg_code_we[LQ_TIC_LOOP_GAIN] && write_here) begin
            acc_g <= written;
          end else if (seq_commit && seq_loops[LQ_TIC_LOOP_GAIN]) begin
            acc_g <= slot_g[LQ_TIC_ACC_W-1:0];
          end

          if (reg_code_we[LQ_TIC_LOOP_SKEW] && write_here) begin
            acc_t <= written;
          end else if (seq_commit && seq_loops[LQ_TIC_LOOP_SKEW]) begin
            acc_t <= slot_t;
          end
        end
      end

      // Code step toward the rounded accumulators
      wire [LQ_TIC_CODE_W:0] step_o = code_step(
          acc_o, trim_offset[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W], cfg_max_step, loop_track_c1
      );
      wire [LQ_TIC_CODE_W:0] step_g = code_step(
          acc_g, trim_gain[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W], cfg_max_step, loop_track_c1
      );
      wire [LQ_TIC_CODE_W:0] step_t = code_step(
          acc_t, trim_skew[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W], SKEW_MAX_STEP, loop_track_c1
      );

      wire [LQ_TIC_CODE_W-1:0] new_o = step_o[LQ_TIC_CODE_W-1:0];
      wire [LQ_TIC_CODE_W-1:0] new_g = step_g[LQ_TIC_CODE_W-1:0];
      wire [LQ_TIC_CODE_W-1:0] new_t = step_t[LQ_TIC_CODE_W-1:0];

      assign loop_move_o[sub] = step_o[LQ_TIC_CODE_W];
      assign loop_move_g[sub] = step_g[LQ_TIC_CODE_W];
      assign loop_move_t[sub] = step_t[LQ_TIC_CODE_W];

      assign loop_code_offset[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W] = new_o;
      assign loop_code_gain[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W] = new_g;
      assign loop_code_skew[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W] = new_t;

      assign loop_rail_o[sub] = (acc_o == ACC_MAX) | (acc_o == ACC_MIN);
      assign loop_rail_g[sub] = (acc_g == ACC_MAX) | (acc_g == ACC_MIN);
      assign loop_rail_t[sub] = (acc_t == ACC_MAX) | (acc_t == ACC_MIN);
    end
  endgenerate

  // ==========================================================================
  // C1: codes, rails and lock input
  // ==========================================================================
  always @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      loop_step_c1  <= 1'b0;
      loop_loops_c1 <= {LQ_TIC_TRIMS{1'b0}};
      loop_track_c1 <= 1'b0;
    end else begin
      loop_step_c1 <= seq_commit;
      if (seq_commit) begin
        loop_loops_c1 <= seq_loops;
        loop_track_c1 <= seq_track;
      end
    end
  end

  assign loop_code_load = {LQ_TIC_TRIMS{loop_step_c1}} & loop_loops_c1;

  assign loop_rail[LQ_TIC_LOOP_OFFSET] = loop_code_load[LQ_TIC_LOOP_OFFSET] & (|loop_rail_o);
  assign loop_rail[LQ_TIC_LOOP_GAIN] = loop_code_load[LQ_TIC_LOOP_GAIN] & (|loop_rail_g);
  assign loop_rail[LQ_TIC_LOOP_SKEW] = loop_code_load[LQ_TIC_LOOP_SKEW] & (|loop_rail_t);

  assign loop_wide_move = (loop_code_load[LQ_TIC_LOOP_OFFSET] & (|loop_move_o)) |
      (loop_code_load[LQ_TIC_LOOP_GAIN] & (|loop_move_g)) |
      (loop_code_load[LQ_TIC_LOOP_SKEW] & (|loop_move_t));

endmodule
