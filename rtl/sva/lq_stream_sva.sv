// ============================================================================
// lq_stream_sva.sv : word count and latency from port to port
// ============================================================================

module lq_stream_sva #(
    parameter integer LANES = 160,
    parameter integer DFE   = 1
) (
    input logic               clk,
    input logic               dp_rst_n,
    input logic               adc_valid,
    input logic               dec_valid,
    input logic [LANES*2-1:0] dec_data
);

  // Shared constant table, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LATENCY = (DFE != 0) ? LQ_LAT_DFE : LQ_LAT_FFE;

  initial begin
    a_lanes_legal :
    assert ((LANES % LQ_ADAPT_LANES == 0) && (LANES >= 2 * LQ_ADAPT_LANES))
    else $error("LANES must be a multiple of 10 and at least 20");
  end

  // Words accepted at the port, discarded by a datapath reset
  logic [LATENCY-1:0] expected;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      expected <= '0;
    end else begin
      expected <= {expected[LATENCY-2:0], adc_valid};
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!dp_rst_n) dec_valid == expected[LATENCY-1])
  else $error("dec_valid does not follow adc_valid by %0d cycles", LATENCY);

  a_quiet_in_reset :
  assert property (@(posedge clk) !dp_rst_n |-> !dec_valid)
  else $error("dec_valid during datapath reset");

  a_data_known :
  assert property (@(posedge clk) dec_valid |-> !$isunknown(dec_data))
  else $error("dec_data unknown while dec_valid");

endmodule
