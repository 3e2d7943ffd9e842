// ============================================================================
// lq_tag_sva.sv : set-tag checks across one pipeline unit
// ============================================================================

module lq_tag_sva (
    clk,
    rst_n,
    in_valid,
    in_tag,
    in_set,
    out_valid,
    out_tag,
    out_set
);

  parameter int DEPTH = 1;
  parameter bit OUT_HAS_SET = 1'b0;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Ports
  // ==========================================================================
  /* verilator lint_off SYNCASYNCNET */
  input logic clk;
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  input logic in_valid;
  input logic [LQ_TAG_W-1:0] in_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [LQ_SET_W-1:0] in_set;
  /* verilator lint_on UNUSEDSIGNAL */

  input logic out_valid;
  input logic [LQ_TAG_W-1:0] out_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [LQ_SET_W-1:0] out_set;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Word tracking
  // ==========================================================================
  logic [   DEPTH-1:0] line_valid;
  logic [LQ_TAG_W-1:0] line_tag   [DEPTH];
  logic [LQ_TAG_W-1:0] in_last;
  logic [LQ_TAG_W-1:0] out_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= '0;
      for (int stage = 0; stage < DEPTH; stage++) begin
        line_tag[stage] <= '0;
      end
    end else begin
      line_valid[0] <= in_valid;
      line_tag[0]   <= in_tag;
      for (int stage = 1; stage < DEPTH; stage++) begin
        line_valid[stage] <= line_valid[stage-1];
        line_tag[stage]   <= line_tag[stage-1];
      end
    end
  end

  // Cold start is tag 0, so the last tags restart there after every reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_last  <= '0;
      out_last <= '0;
    end else begin
      if (in_valid) begin
        in_last <= in_tag;
      end
      if (out_valid) begin
        out_last <= out_tag;
      end
    end
  end

  // ==========================================================================
  // Set fields carry the word's tag
  // ==========================================================================
  a_in_set_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> (in_set[LQ_SET_TAG_LSB+:LQ_TAG_W] == in_tag))
  else
    $error("input set tag %0d differs from word tag %0d", in_set[LQ_SET_TAG_LSB+:LQ_TAG_W], in_tag);

  generate
    if (OUT_HAS_SET) begin : g_out_set
      a_out_set_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_valid |-> (out_set[LQ_SET_TAG_LSB+:LQ_TAG_W] == out_tag))
      else
        $error(
            "output set tag %0d differs from word tag %0d",
            out_set[LQ_SET_TAG_LSB+:LQ_TAG_W],
            out_tag
        );
    end
  endgenerate

  // ==========================================================================
  // Tags travel with their words
  // ==========================================================================
  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == line_valid[DEPTH-1])
  else $error("output valid does not follow input valid by %0d cycles", DEPTH);

  a_tag_delay :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (out_tag == line_tag[DEPTH-1]))
  else
    $error(
        "output tag %0d differs from the tag %0d the word entered with", out_tag, line_tag[DEPTH-1]
    );

  // ==========================================================================
  // At most one commit between consecutive words
  // ==========================================================================
  a_in_tag_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> ((in_tag == in_last) || (in_tag == in_last + 1'b1)))
  else $error("input tag steps from %0d to %0d", in_last, in_tag);

  a_out_tag_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> ((out_tag == out_last) || (out_tag == out_last + 1'b1)))
  else $error("output tag steps from %0d to %0d", out_last, out_tag);

endmodule
