// ============================================================================
// lq_apb_sva.sv : APB3 slave checks for the register file
// ============================================================================

module lq_apb_sva #(
    parameter integer TRIM_REGS = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 psel,
    input logic                 penable,
    input logic                 pwrite,
    input logic [         31:0] prdata,
    input logic                 pready,
    input logic                 pslverr,
    input logic [TRIM_REGS-1:0] reg_trim_wr,
    input logic                 reg_sat_clear,
    input logic                 reg_cal_start,
    input logic                 reg_shadow_wr,
    input logic                 reg_commit,
    input logic                 reg_gate_clear,
    input logic                 reg_prbs_clear,
    input logic                 reg_seq_start
);

  logic access;
  logic accepted_write;
  logic any_strobe;

  assign access = psel && penable;
  assign accepted_write = access && pready && pwrite && !pslverr;
  assign any_strobe = (|reg_trim_wr) || reg_sat_clear || reg_cal_start || reg_shadow_wr ||
      reg_commit || reg_gate_clear || reg_prbs_clear || reg_seq_start;

  // Ready and error
  a_pready_in_reset :
  assert property (@(posedge clk) pready == rst_n)
  else $error("pready differs from the register file reset");

  a_pslverr_in_access :
  assert property (@(posedge clk) pslverr |-> access && pready)
  else $error("pslverr outside a completing access phase");

  a_response_known :
  assert property (@(posedge clk) access |-> !$isunknown({pready, pslverr}))
  else $error("pready or pslverr unknown in the access phase");

  a_prdata_known :
  assert property (@(posedge clk) access && pready && !pwrite |-> !$isunknown(prdata))
  else $error("prdata unknown in a read access phase");

  // Strobes
  a_strobe_accepted :
  assert property (@(posedge clk) any_strobe |-> accepted_write)
  else $error("strobe without an accepted write");

  a_strobe_single :
  assert property (@(posedge clk) any_strobe |=> !any_strobe)
  else $error("strobe longer than one cycle");

  a_strobe_error :
  assert property (@(posedge clk) pslverr |-> !any_strobe)
  else $error("strobe with pslverr");

endmodule
