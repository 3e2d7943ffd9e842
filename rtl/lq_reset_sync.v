// ============================================================================
// lq_reset_sync.v : reset synchronizer with a software reset entry
// ============================================================================

module lq_reset_sync (
    input  wire clk,
    input  wire arst_n,
    input  wire srst,
    input  wire srst_next,
    output wire rst_n,
    output wire soft_rst_n
);

  reg sync_meta;
  reg soft_hold;

  // The synchronized resets are also sampled as data (APB ready, checkers)
  /* verilator lint_off SYNCASYNCNET */
  reg sync_out;
  reg soft_out;
  /* verilator lint_on SYNCASYNCNET */

  // Only sync_meta decides the release edge. Both outputs take it on the same
  // following edge, and soft_hold is 0 in reset and loads 0 after it, so a
  // late release of any other flop changes nothing. The software reset bit
  // enters as data, with srst_next its value after this edge, so that only
  // arst_n drives the clear pins. soft_rst_n asserts in the cycle after
  // srst_next rises and releases two edges after srst falls.
  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      sync_meta <= 1'b0;
      sync_out  <= 1'b0;
      soft_hold <= 1'b0;
      soft_out  <= 1'b0;
    end else begin
      sync_meta <= 1'b1;
      sync_out  <= sync_meta;
      soft_hold <= srst | srst_next;
      soft_out  <= sync_meta & ~soft_hold & ~srst_next;
    end
  end

  assign rst_n      = sync_out;
  assign soft_rst_n = soft_out;

endmodule
