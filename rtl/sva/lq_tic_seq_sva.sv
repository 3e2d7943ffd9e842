// ============================================================================
// lq_tic_seq_sva.sv : Lorca-TIC sampling, settle count and update timing
// ============================================================================

module lq_tic_seq_sva #(
    parameter integer LANES   = 160,
    parameter integer SUBADCS = 16
) (
    input logic       clk,
    input logic       rst_n,
    input logic       adc_valid,
    input logic       hold,
    input logic       cfg_run,
    input logic [7:0] cfg_settle,
    input logic       seq_sample,
    input logic       seq_last,
    input logic       seq_discard,
    input logic       seq_commit,
    input logic [1:0] seq_state
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_tic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Reference settle count
  // ---------------------------------------------------------------------------
  // Words accepted with hold at 0 since the codes last moved, since hold and
  // since the loops last ran. The codes move in the cycle after the commit,
  // and code writes need RUN at 0.
  logic [8:0] settled;
  logic       commit_d;
  logic       accept_prev;
  int         since_last;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled     <= '0;
      commit_d    <= 1'b0;
      accept_prev <= 1'b0;
      since_last  <= LQ_TIC_UPD_LAT;
    end else begin
      commit_d    <= seq_commit;
      accept_prev <= adc_valid;
      if (seq_last) since_last <= 1;
      else if (since_last < LQ_TIC_UPD_LAT) since_last <= since_last + 1;
      if (!cfg_run || hold || seq_commit || commit_d) settled <= '0;
      else if (adc_valid && !settled[8]) settled <= settled + 9'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  a_sample_collect :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_sample |-> seq_state == LQ_TIC_ST_COLLECT && cfg_run && !hold && adc_valid && accept_prev)
  else $error("word sampled outside COLLECT or not eligible");

  a_sample_settled :
  assert property (@(posedge clk) disable iff (!rst_n) seq_sample |-> settled >= {1'b0, cfg_settle})
  else $error("word sampled %0d words after a code change, SETTLE is %0d", settled, cfg_settle);

  a_last_sampled :
  assert property (@(posedge clk) disable iff (!rst_n) seq_last |-> seq_sample)
  else $error("window's last word not sampled");

  a_discard_collect :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_discard |-> seq_state == LQ_TIC_ST_COLLECT && !seq_sample)
  else $error("discard outside COLLECT or with a sampled word");

  a_commit_estimate :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_commit |-> seq_state == LQ_TIC_ST_ESTIMATE && cfg_run && !hold &&
      since_last == LQ_TIC_UPD_LAT - 1)
  else $error("commit outside ESTIMATE or %0d cycles after the window's last word", since_last);

endmodule
