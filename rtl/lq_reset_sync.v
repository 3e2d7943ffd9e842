// ============================================================================
// lq_reset_sync.v : two-flop reset synchronizer
// ============================================================================

module lq_reset_sync (
    input  wire clk,
    input  wire arst_n,
    output wire rst_n
);

  reg sync_meta;

  // The synchronized reset is also sampled as data (APB ready, checkers)
  /* verilator lint_off SYNCASYNCNET */
  reg sync_out;
  /* verilator lint_on SYNCASYNCNET */

  // Asynchronous assert, synchronous release
  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      sync_meta <= 1'b0;
      sync_out  <= 1'b0;
    end else begin
      sync_meta <= 1'b1;
      sync_out  <= sync_meta;
    end
  end

  assign rst_n = sync_out;

endmodule
