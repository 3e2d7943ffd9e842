// ============================================================================
// lq_sd_datapath_sva.sv : detection pipeline and word carry checks
// ============================================================================

module lq_sd_datapath_sva #(
    parameter int LANES       = 320,
    parameter int BLOCK       = 32,
    parameter int ADAPT_LANES = 10
) (
    clk,
    dp_rst_n,
    in_valid,
    adp_set_tag,
    met_valid_i1,
    met_tag_i1,
    met_valid_m1,
    met_tag_m1,
    tree_valid_t,
    tree_tag_t,
    tree_metric_t,
    tree_surv_t,
    dec_valid_c1,
    dec_tag_c1,
    dec_level_c1,
    dec_carry_load,
    dec_carry_alpha,
    dec_carry_metric,
    dec_carry_surv
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // verilog_format: off
  localparam int I1_DEPTH  = 0;
  localparam int M1_DEPTH  = 1;
  localparam int T_DEPTH   = M1_DEPTH + LQ_SD_LEVELS;
  localparam int C1_DEPTH  = T_DEPTH + 3;
  localparam int DEPTH     = C1_DEPTH + 1;
  localparam int HALF_M    = LQ_SD_ENTRIES * LQ_SD_HM_W;
  localparam int HALF_S    = LQ_SD_ENTRIES * LQ_SD_HS_W;
  localparam int VEC_W     = LQ_SD_STATES * LQ_SD_HM_W;
  localparam int CARRY_W   = VEC_W + HALF_M + HALF_S;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  /* verilator lint_off SYNCASYNCNET */
  input logic clk;
  input logic dp_rst_n;
  /* verilator lint_on SYNCASYNCNET */

  input logic in_valid;
  input logic [LQ_SD_TAG_W-1:0] adp_set_tag;

  input logic met_valid_i1;
  input logic [LQ_SD_TAG_W-1:0] met_tag_i1;
  input logic met_valid_m1;
  input logic [LQ_SD_TAG_W-1:0] met_tag_m1;

  input logic tree_valid_t;
  input logic [LQ_SD_TAG_W-1:0] tree_tag_t;
  input logic [LQ_SD_HALVES*HALF_M-1:0] tree_metric_t;
  input logic [LQ_SD_HALVES*HALF_S-1:0] tree_surv_t;

  input logic dec_valid_c1;
  input logic [LQ_SD_TAG_W-1:0] dec_tag_c1;
  input logic [LANES*LQ_SD_SYM_W-1:0] dec_level_c1;

  input logic dec_carry_load;
  input logic [VEC_W-1:0] dec_carry_alpha;
  input logic [HALF_M-1:0] dec_carry_metric;
  input logic [HALF_S-1:0] dec_carry_surv;

  // ==========================================================================
  // Word tracking
  // ==========================================================================
  // The line starts from the port, so it follows every stage of the word
  // from I1 to C1 with the tag that the word was accepted with.
  logic [      DEPTH-1:0] line_valid;
  logic [LQ_SD_TAG_W-1:0] line_tag   [DEPTH];
  logic [    CARRY_W-1:0] carry;

  assign carry = {dec_carry_surv, dec_carry_metric, dec_carry_alpha};

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      line_valid <= '0;
      for (int stage = 0; stage < DEPTH; stage++) begin
        line_tag[stage] <= '0;
      end
    end else begin
      line_valid[0] <= in_valid;
      line_tag[0]   <= adp_set_tag;
      for (int stage = 1; stage < DEPTH; stage++) begin
        line_valid[stage] <= line_valid[stage-1];
        line_tag[stage]   <= line_tag[stage-1];
      end
    end
  end

  // ==========================================================================
  // Valid bits follow the word
  // ==========================================================================
  a_i1_valid :
  assert property (@(posedge clk) disable iff (!dp_rst_n) met_valid_i1 == line_valid[I1_DEPTH])
  else $error("I1 valid does not follow the port");

  a_m1_valid :
  assert property (@(posedge clk) disable iff (!dp_rst_n) met_valid_m1 == line_valid[M1_DEPTH])
  else $error("M1 valid does not follow I1");

  a_tree_valid :
  assert property (@(posedge clk) disable iff (!dp_rst_n) tree_valid_t == line_valid[T_DEPTH])
  else $error("tree valid does not follow M1 by %0d cycles", LQ_SD_LEVELS);

  a_c1_valid :
  assert property (@(posedge clk) disable iff (!dp_rst_n) dec_valid_c1 == line_valid[C1_DEPTH])
  else $error("C1 valid does not follow the tree by three cycles");

  // ==========================================================================
  // Tags stay with their words
  // ==========================================================================
  a_i1_tag :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      met_valid_i1 |-> met_tag_i1 == line_tag[I1_DEPTH])
  else $error("I1 tag %0d differs from the accepted tag %0d", met_tag_i1, line_tag[I1_DEPTH]);

  a_m1_tag :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      met_valid_m1 |-> met_tag_m1 == line_tag[M1_DEPTH])
  else $error("M1 tag %0d differs from the accepted tag %0d", met_tag_m1, line_tag[M1_DEPTH]);

  a_tree_tag :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      tree_valid_t |-> tree_tag_t == line_tag[T_DEPTH])
  else $error("tree tag %0d differs from the accepted tag %0d", tree_tag_t, line_tag[T_DEPTH]);

  a_c1_tag :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      dec_valid_c1 |-> dec_tag_c1 == line_tag[C1_DEPTH])
  else $error("C1 tag %0d differs from the accepted tag %0d", dec_tag_c1, line_tag[C1_DEPTH]);

  // ==========================================================================
  // Known data on valid words
  // ==========================================================================
  a_tree_known :
  assert property (@(posedge clk) disable iff (!dp_rst_n) tree_valid_t |-> !$isunknown(
      {tree_metric_t, tree_surv_t}
  ))
  else $error("half-block matrices unknown on a valid word");

  a_c1_known :
  assert property (@(posedge clk) disable iff (!dp_rst_n) dec_valid_c1 |-> !$isunknown(
      dec_level_c1
  ))
  else $error("decisions unknown on a valid word");

  // ==========================================================================
  // Word carry
  // ==========================================================================
  a_carry_load_valid :
  assert property (@(posedge clk) disable iff (!dp_rst_n) dec_carry_load == tree_valid_t)
  else $error("carry load differs from the valid word entering F1");

  a_carry_held :
  assert property (@(posedge clk) disable iff (!dp_rst_n) !dec_carry_load |=> $stable(carry))
  else $error("carry changed without a valid word");

  a_carry_value :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      dec_carry_load |=> {dec_carry_surv, dec_carry_metric} ==
          $past(
      {tree_surv_t[(LQ_SD_HALVES-1)*HALF_S+:HALF_S], tree_metric_t[(LQ_SD_HALVES-1)*HALF_M+:HALF_M]}
  ))
  else $error("carry does not hold the last half-block of the word");

  a_carry_known :
  assert property (@(posedge clk) disable iff (!dp_rst_n) !$isunknown(carry))
  else $error("carry unknown");

endmodule
