// ============================================================================
// lq_reset_sync.v : two-flop reset synchronizer with a synchronous entry
// ============================================================================
//
// arst_n asserts the reset asynchronously. A software reset enters
// synchronously: srst_next is the value that the software reset bit takes at
// this edge and srst its present value. The output asserts in the cycle after
// srst_next rises and releases two edges after srst falls, so the software
// reset is timed as data and the stages are cleared by arst_n alone. Tie both
// to 0 for a plain synchronizer.

module lq_reset_sync (
    input  wire clk,
    input  wire arst_n,
    input  wire srst,
    input  wire srst_next,
    output wire rst_n
);

  reg sync_meta;

  // The synchronized reset is also sampled as data (APB ready, checkers)
  /* verilator lint_off SYNCASYNCNET */
  reg sync_out;
  /* verilator lint_on SYNCASYNCNET */

  // Asynchronous assert, synchronous assert and release
  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      sync_meta <= 1'b0;
      sync_out  <= 1'b0;
    end else begin
      sync_meta <= ~(srst | srst_next);
      sync_out  <= sync_meta & ~srst_next;
    end
  end

  assign rst_n = sync_out;

endmodule
