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
  // Checks
  // ---------------------------------------------------------------------------
  a_gain_sum_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !eng_rst_n)
      seq_commit && seq_loops[LQ_TIC_LOOP_GAIN] && !reg_code_we[LQ_TIC_LOOP_GAIN] |=>
      rail_gain || sum_gain == $past(sum_gain))
  else $error("update changed the gain accumulator sum without a rail");

  a_skew_sum_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !eng_rst_n)
      seq_commit && seq_loops[LQ_TIC_LOOP_SKEW] && !reg_code_we[LQ_TIC_LOOP_SKEW] |=>
      rail_skew || sum_skew == $past(sum_skew))
  else $error("update changed the skew accumulator sum without a rail");

  for (sub = 0; sub < SUBADCS; sub = sub + 1) begin : g_code
    logic [CW-1:0] now_o;
    logic [CW-1:0] now_g;
    logic [CW-1:0] now_t;
    logic          written;
    assign now_o   = trim_offset[sub*CW+:CW];
    assign now_g   = trim_gain[sub*CW+:CW];
    assign now_t   = trim_skew[sub*CW+:CW];
    assign written = (reg_code_index == sub);

    a_code_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        now_o != 7'h40 && now_g != 7'h40 && now_t != 7'h40)
    else $error("code -64 on sub-ADC %0d", sub);

    a_offset_moves :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(loop_code_load[LQ_TIC_LOOP_OFFSET] || (reg_code_we[LQ_TIC_LOOP_OFFSET] && written)) |=>
        $stable(now_o))
    else $error("offset code of sub-ADC %0d moved without an update or a write", sub);

    a_gain_moves :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(loop_code_load[LQ_TIC_LOOP_GAIN] || (reg_code_we[LQ_TIC_LOOP_GAIN] && written)) |=>
        $stable(now_g))
    else $error("gain code of sub-ADC %0d moved without an update or a write", sub);

    a_skew_moves :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(loop_code_load[LQ_TIC_LOOP_SKEW] || (reg_code_we[LQ_TIC_LOOP_SKEW] && written)) |=>
        $stable(now_t))
    else $error("skew code of sub-ADC %0d moved without an update or a write", sub);

    a_offset_rate :
    assert property (@(posedge clk) disable iff (!rst_n)
        loop_code_load[LQ_TIC_LOOP_OFFSET] && !reg_code_we[LQ_TIC_LOOP_OFFSET] |=>
        (int'($signed(now_o)) - int'($signed($past(now_o))) <= int'($past(cfg_max_step))) &&
        (int'($signed($past(now_o))) - int'($signed(now_o)) <= int'($past(cfg_max_step))))
    else $error("offset code of sub-ADC %0d moved past MAX_STEP", sub);

    a_gain_rate :
    assert property (@(posedge clk) disable iff (!rst_n)
        loop_code_load[LQ_TIC_LOOP_GAIN] && !reg_code_we[LQ_TIC_LOOP_GAIN] |=>
        (int'($signed(now_g)) - int'($signed($past(now_g))) <= int'($past(cfg_max_step))) &&
        (int'($signed($past(now_g))) - int'($signed(now_g)) <= int'($past(cfg_max_step))))
    else $error("gain code of sub-ADC %0d moved past MAX_STEP", sub);

    a_skew_rate :
    assert property (@(posedge clk) disable iff (!rst_n)
        loop_code_load[LQ_TIC_LOOP_SKEW] && !reg_code_we[LQ_TIC_LOOP_SKEW] |=>
        (int'($signed(now_t)) - int'($signed($past(now_t))) <= 1) && (int'($signed($past(now_t))) - int'($signed(now_t)) <= 1))
    else $error("skew code of sub-ADC %0d moved by more than one", sub);
  end

endmodule
