// ============================================================================
// lq_coef_sva.sv : commit and active-set checks for lq_coef
// ============================================================================

module lq_coef_sva #(
    parameter integer DFE = 1
) (
    clk,
    rst_n,
    reg_shadow_wr,
    reg_commit,
    reg_gate_clear,
    adp_shadow_wr,
    adp_commit,
    ing_los,
    ing_valid_i1,
    coef_coefs,
    coef_gated,
    coef_tag,
    coef_set,
    coef_pending,
    coef_commit_count,
    coef_shadow_h1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int COUNT_W = 32;

  // ==========================================================================
  // Ports
  // ==========================================================================
  /* verilator lint_off SYNCASYNCNET */
  input logic clk;
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  input logic reg_shadow_wr;
  input logic reg_commit;
  input logic reg_gate_clear;
  input logic adp_shadow_wr;
  input logic adp_commit;
  input logic ing_los;
  input logic ing_valid_i1;

  input logic [LQ_COEFS_W-1:0] coef_coefs;
  input logic [LQ_TAPS-1:0] coef_gated;
  input logic [LQ_TAG_W-1:0] coef_tag;
  input logic [LQ_SET_W-1:0] coef_set;
  input logic coef_pending;
  input logic [COUNT_W-1:0] coef_commit_count;
  input logic [LQ_H1_W-1:0] coef_shadow_h1;

  // ==========================================================================
  // Reference state
  // ==========================================================================
  logic                                   first;
  logic                                   accept;
  logic [                    COUNT_W-1:0] accepted;
  logic [LQ_SET_W+LQ_TAPS+LQ_COEFS_W-1:0] active;
  logic [LQ_SET_W+LQ_TAPS+LQ_COEFS_W-1:0] active_last;
  logic                                   change_allowed;

  assign accept = reg_commit || (adp_commit && !ing_los && (!coef_pending || ing_valid_i1));
  assign active = {coef_set, coef_gated, coef_coefs};

  // Offsets of a set against its own h1, at the scale of h1
  function automatic logic offsets_match(logic [LQ_SET_W-1:0] set);
    int h1;
    int offset;
    int amplitude;
    int gap;
    h1            = int'($signed(set[LQ_SET_H1_LSB+:LQ_H1_W]));
    offsets_match = 1'b1;
    for (int k = 0; k < LQ_OFF_N; k++) begin
      offset    = int'($signed(set[LQ_SET_OFF_LSB+k*LQ_ADJ_W+:LQ_ADJ_W]));
      amplitude = (k == LQ_OFF_UP_ONCE || k == LQ_OFF_DOWN_ONCE) ? 1 : 3;
      gap       = offset * (1 << LQ_H1_FRAC) - h1 * amplitude;
      if (k == LQ_OFF_UP_ONCE || k == LQ_OFF_UP_THRICE) begin
        offsets_match &= (gap >= 0) && (gap < (1 << LQ_H1_FRAC));
      end else begin
        offsets_match &= (gap <= 0) && (gap > -(1 << LQ_H1_FRAC));
      end
    end
  endfunction

  // The set registers are loaded during reset and again on the edge that
  // ends the first cycle after it, so both of those changes are allowed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first          <= 1'b1;
      accepted       <= '0;
      active_last    <= '0;
      change_allowed <= 1'b1;
    end else begin
      first          <= 1'b0;
      accepted       <= accepted + accept;
      active_last    <= active;
      change_allowed <= ing_valid_i1 || first;
    end
  end

  // ==========================================================================
  // Tags
  // ==========================================================================
  a_tag_is_count :
  assert property (@(posedge clk) disable iff (!rst_n) coef_tag == coef_commit_count[LQ_TAG_W-1:0])
  else $error("tag %0d is not the commit count %0d modulo 4", coef_tag, coef_commit_count);

  a_set_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_set[LQ_SET_TAG_LSB+:LQ_TAG_W] == coef_tag)
  else
    $error("set bundle tag %0d differs from tag %0d", coef_set[LQ_SET_TAG_LSB+:LQ_TAG_W], coef_tag);

  // ==========================================================================
  // Commits
  // ==========================================================================
  a_no_commit_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) reg_commit |-> !coef_pending)
  else $error("software commit delivered while a commit is pending");

  // The set registers load the cold set through the reset, so a strobe
  // there would corrupt it. This check runs while the reset is asserted.
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !(reg_shadow_wr || reg_commit || reg_gate_clear || adp_shadow_wr || adp_commit))
  else $error("set strobe while the datapath reset is asserted");

  a_count_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (coef_commit_count + coef_pending) == accepted)
  else
    $error(
        "commit count %0d with pending %0d after %0d accepted commits",
        coef_commit_count,
        coef_pending,
        accepted
    );

  // The offsets are committed with h1, so the set never holds those of another h1
  if (DFE != 0) begin : g_dfe
    a_offsets_of_h1 :
    assert property (@(posedge clk) disable iff (!rst_n) offsets_match(coef_set))
    else
      $error(
          "set offsets %h differ from ceil and floor of h1 %0d times 1 and 3",
          coef_set[LQ_SET_OFF_LSB+:LQ_OFFS_W],
          $signed(coef_set[LQ_SET_H1_LSB+:LQ_H1_W])
      );
  end

  a_change_on_word :
  assert property (@(posedge clk) disable iff (!rst_n) (active != active_last) |-> change_allowed)
  else $error("active set changed on an edge without a word leaving I1");

  // ==========================================================================
  // No DFE tap without the DFE
  // ==========================================================================
  if (DFE == 0) begin : g_no_dfe
    a_no_h1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        coef_shadow_h1 == '0 && coef_set[LQ_SET_H1_LSB+:LQ_H1_W] == '0 &&
        coef_set[LQ_SET_OFF_LSB+:LQ_OFFS_W] == '0 && coef_set[LQ_SET_ADJ_LSB+:LQ_ADJS_W] == '0)
    else $error("h1, its offsets or adjusted thresholds not zero in a build without DFE");
  end

endmodule
