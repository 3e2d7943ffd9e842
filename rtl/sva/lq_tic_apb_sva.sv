// ============================================================================
// lq_tic_apb_sva.sv : Lorca-TIC APB3 slave and reset checks
// ============================================================================

module lq_tic_apb_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        cfg_run,
    input logic [ 2:0] reg_code_we
);

  logic access;
  logic completes;
  assign access    = psel && penable;
  assign completes = access && pready;

  a_pready_in_reset :
  assert property (@(posedge clk) pready == rst_n)
  else $error("pready differs from the synchronized reset");

  a_pslverr_in_access :
  assert property (@(posedge clk) pslverr |-> completes)
  else $error("pslverr outside a completing access phase");

  a_prdata_idle :
  assert property (@(posedge clk) !(completes && !pwrite) |-> prdata == '0)
  else $error("prdata 0x%08h outside a read access phase", prdata);

  a_prdata_error :
  assert property (@(posedge clk) completes && pslverr |-> prdata == '0)
  else $error("errored access returns 0x%08h", prdata);

  a_unaligned :
  assert property (@(posedge clk) completes && paddr[1:0] != 2'b00 |-> pslverr)
  else $error("unaligned address 0x%03h accepted", paddr);

  a_code_write_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) |reg_code_we |-> !cfg_run && completes && pwrite)
  else $error("code written while the loops run or outside a write access");

  a_response_known :
  assert property (@(posedge clk) access |-> !$isunknown({pready, pslverr}))
  else $error("pready or pslverr unknown in the access phase");

endmodule
