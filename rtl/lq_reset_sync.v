// ============================================================================
// lq_reset_sync.v : two-flop reset synchronizer with a synchronous entry
// ============================================================================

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

  // A software reset bit enters as data, with srst_next its value after this
  // edge, so that only arst_n drives the clear pins. The output asserts in
  // the cycle after srst_next rises and releases two edges after srst falls.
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
