// ============================================================================
// lq_tic_loop_sva.sv : Lorca-TIC code steps, rails and accumulator sums
// ============================================================================

// Bound into lq_tic_loop. The accumulators are read from the unit's
// per-sub-ADC scopes by upward names.
module lq_tic_loop_sva #(
    parameter integer LANES   = 160,
    parameter integer SUBADCS = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   eng_rst_n,
    input logic                   seq_commit,
    input logic [            2:0] seq_loops,
    input logic [            5:0] cfg_max_step,
    input logic [            2:0] reg_code_we,
    input logic [$clog2(SUBADCS)-1:0] reg_code_index,
    input logic [    SUBADCS*7-1:0] trim_offset,
    input logic [    SUBADCS*7-1:0] trim_gain,
    input logic [    SUBADCS*7-1:0] trim_skew,
    input logic [            2:0] loop_code_load
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_tic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CW    = LQ_TIC_CODE_W;
  localparam integer AW    = LQ_TIC_ACC_W;
  localparam integer SUM_W = AW + LQ_TIC_SUB_W;

  // ---------------------------------------------------------------------------
  // Accumulator sums and rails
  // ---------------------------------------------------------------------------
  logic [SUBADCS*AW-1:0] acc_gain;
  logic [SUBADCS*AW-1:0] acc_skew;
  genvar sub;
  generate
    for (sub = 0; sub < SUBADCS; sub = sub + 1) begin : g_acc
      assign acc_gain[sub*AW+:AW] = g_sub[sub].acc_g;
      assign acc_skew[sub*AW+:AW] = g_sub[sub].acc_t;
    end
  endgenerate

  logic signed [SUM_W-1:0] sum_gain;
  logic signed [SUM_W-1:0] sum_skew;
  logic rail_gain;
  logic rail_skew;
  always_comb begin
    sum_gain  = '0;
    sum_skew  = '0;
    rail_gain = 1'b0;
    rail_skew = 1'b0;
    for (int k = 0; k < SUBADCS; k++) begin
      sum_gain += SUM_W'($signed(acc_gain[k*AW+:AW]));
      sum_skew += SUM_W'($signed(acc_skew[k*AW+:AW]));
      rail_gain |= int'($signed(acc_gain[k*AW+:AW])) == LQ_TIC_ACC_MAX ||
          int'($signed(acc_gain[k*AW+:AW])) == -LQ_TIC_ACC_MAX;
      rail_skew |= int'($signed(acc_skew[k*AW+:AW])) == LQ_TIC_ACC_MAX ||
          int'($signed(acc_skew[k*AW+:AW])) == -LQ_TIC_ACC_MAX;
    end
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  // The checks compare with registered copies instead of $past. Written with
  // $past inside the per-sub-ADC generate scopes, they failed on legal code
  // steps in the simulator at 32 lanes.
  logic [SUBADCS*CW-1:0] offset_d;
  logic [SUBADCS*CW-1:0] gain_d;
  logic [SUBADCS*CW-1:0] skew_d;
  logic [           2:0] load_d;
  logic [           2:0] we_d;
  logic [LQ_TIC_SUB_W-1:0] index_d;
  logic [           5:0] max_step_d;
  logic                  kept_gain_d;
  logic                  kept_skew_d;
  logic signed [SUM_W-1:0] sum_gain_d;
  logic signed [SUM_W-1:0] sum_skew_d;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_d    <= '0;
      gain_d      <= '0;
      skew_d      <= '0;
      load_d      <= '0;
      we_d        <= '0;
      index_d     <= '0;
      max_step_d  <= '0;
      kept_gain_d <= 1'b0;
      kept_skew_d <= 1'b0;
      sum_gain_d  <= '0;
      sum_skew_d  <= '0;
    end else begin
      offset_d    <= trim_offset;
      gain_d      <= trim_gain;
      skew_d      <= trim_skew;
      load_d      <= loop_code_load;
      we_d        <= reg_code_we;
      index_d     <= reg_code_index;
      max_step_d  <= cfg_max_step;
      kept_gain_d <= eng_rst_n && seq_commit && seq_loops[LQ_TIC_LOOP_GAIN] &&
          !reg_code_we[LQ_TIC_LOOP_GAIN];
      kept_skew_d <= eng_rst_n && seq_commit && seq_loops[LQ_TIC_LOOP_SKEW] &&
          !reg_code_we[LQ_TIC_LOOP_SKEW];
      sum_gain_d  <= sum_gain;
      sum_skew_d  <= sum_skew;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  a_gain_sum_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      kept_gain_d |-> rail_gain || sum_gain == sum_gain_d)
  else $error("update changed the gain accumulator sum without a rail");

  a_skew_sum_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      kept_skew_d |-> rail_skew || sum_skew == sum_skew_d)
  else $error("update changed the skew accumulator sum without a rail");

  for (sub = 0; sub < SUBADCS; sub = sub + 1) begin : g_code
    logic [CW-1:0] now_o;
    logic [CW-1:0] now_g;
    logic [CW-1:0] now_t;
    logic [CW-1:0] was_o;
    logic [CW-1:0] was_g;
    logic [CW-1:0] was_t;
    logic          written;
    int            step_o;
    int            step_g;
    int            step_t;
    assign now_o   = trim_offset[sub*CW+:CW];
    assign now_g   = trim_gain[sub*CW+:CW];
    assign now_t   = trim_skew[sub*CW+:CW];
    assign was_o   = offset_d[sub*CW+:CW];
    assign was_g   = gain_d[sub*CW+:CW];
    assign was_t   = skew_d[sub*CW+:CW];
    assign written = (index_d == sub);
    assign step_o  = int'($signed(now_o)) - int'($signed(was_o));
    assign step_g  = int'($signed(now_g)) - int'($signed(was_g));
    assign step_t  = int'($signed(now_t)) - int'($signed(was_t));

    a_code_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        now_o != 7'h40 && now_g != 7'h40 && now_t != 7'h40)
    else $error("code -64 on sub-ADC %0d", sub);

    a_offset_moves :
    assert property (@(posedge clk) disable iff (!rst_n)
        now_o != was_o |-> load_d[LQ_TIC_LOOP_OFFSET] || (we_d[LQ_TIC_LOOP_OFFSET] && written))
    else $error("offset code of sub-ADC %0d moved without an update or a write", sub);

    a_gain_moves :
    assert property (@(posedge clk) disable iff (!rst_n)
        now_g != was_g |-> load_d[LQ_TIC_LOOP_GAIN] || (we_d[LQ_TIC_LOOP_GAIN] && written))
    else $error("gain code of sub-ADC %0d moved without an update or a write", sub);

    a_skew_moves :
    assert property (@(posedge clk) disable iff (!rst_n)
        now_t != was_t |-> load_d[LQ_TIC_LOOP_SKEW] || (we_d[LQ_TIC_LOOP_SKEW] && written))
    else $error("skew code of sub-ADC %0d moved without an update or a write", sub);

    a_offset_rate :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_d[LQ_TIC_LOOP_OFFSET] && !we_d[LQ_TIC_LOOP_OFFSET] |->
        step_o <= int'(max_step_d) && -step_o <= int'(max_step_d))
    else $error("offset code of sub-ADC %0d moved by %0d, past MAX_STEP", sub, step_o);

    a_gain_rate :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_d[LQ_TIC_LOOP_GAIN] && !we_d[LQ_TIC_LOOP_GAIN] |->
        step_g <= int'(max_step_d) && -step_g <= int'(max_step_d))
    else $error("gain code of sub-ADC %0d moved by %0d, past MAX_STEP", sub, step_g);

    a_skew_rate :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_d[LQ_TIC_LOOP_SKEW] && !we_d[LQ_TIC_LOOP_SKEW] |-> step_t <= 1 && step_t >= -1)
    else $error("skew code of sub-ADC %0d moved by %0d", sub, step_t);
  end

endmodule
