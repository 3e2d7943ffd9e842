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
    input logic                 reg_seq_start,
    input logic                 pin_rst_n,
    input logic [         11:0] paddr,
    input logic [         31:0] pwdata,
    input logic                 dp_rst_active,
    input logic                 reg_ctrl_dp_reset,
    input logic                 bus_write,
    input logic                 blk_adapt_error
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

  // ---------------------------------------------------------------------------
  // Reset timing and refusals
  // ---------------------------------------------------------------------------
  // Registers reset by the pin follow the two synchronizers independently
  // of the design: the block leaves rst_n at the second edge after the pin
  // rises, and the datapath leaves a soft reset three cycles after the
  // CTRL write of 0.
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_CMD = 12'h00C;
  localparam logic [11:0] ADDR_TRIM0 = 12'h040;
  localparam logic [11:0] ADDR_TRIM3 = 12'h04C;
  localparam logic [11:0] ADDR_SHADOW_C0 = 12'h100;
  localparam logic [11:0] ADDR_SHADOW_T2 = 12'h14C;
  localparam logic [11:0] ADDR_PHASE_CODE = 12'h28C;
  localparam logic [11:0] ADDR_TIMING_STATUS = 12'h290;

  bit         pin_armed = 1'b0;
  logic [1:0] pin_edges;
  logic       ctrl_0;
  logic       ctrl_1;
  logic       ctrl_2;
  logic       dp_owned;

  // CTRL.DP_RESET as written by accepted transfers
  always_ff @(posedge clk or negedge pin_rst_n) begin
    if (!pin_rst_n) begin
      pin_edges <= '0;
      ctrl_0    <= 1'b0;
      ctrl_1    <= 1'b0;
      ctrl_2    <= 1'b0;
      pin_armed <= 1'b1;
    end else begin
      if (pin_edges != 2'd2) begin
        pin_edges <= pin_edges + 1'b1;
      end
      if (accepted_write && paddr == ADDR_CTRL) begin
        ctrl_0 <= pwdata[0];
      end
      ctrl_1 <= ctrl_0;
      ctrl_2 <= ctrl_1;
    end
  end

  assign dp_owned = (paddr >= ADDR_TRIM0 && paddr <= ADDR_TRIM3 && paddr[1:0] == 2'b00) ||
      (paddr >= ADDR_SHADOW_C0 && paddr <= ADDR_SHADOW_T2 && paddr[1:0] == 2'b00) ||
      paddr == ADDR_PHASE_CODE || paddr == ADDR_TIMING_STATUS ||
      (paddr == ADDR_CMD && pwdata[5:0] != '0);

  a_ready_after_release :
  assert property (@(posedge clk) disable iff (!pin_armed)
      pready == (pin_rst_n && pin_edges == 2'd2))
  else $error("pready %0d, %0d edges after the reset pin released", pready, pin_edges);

  a_access_one_cycle :
  assert property (@(posedge clk) disable iff (!pin_armed) access && rst_n |-> pready)
  else $error("access phase outside reset not answered in its cycle");

  a_nothing_in_reset :
  assert property (@(posedge clk) disable iff (!pin_armed)
      !rst_n |-> !pready && !pslverr && !any_strobe && !bus_write)
  else $error("transfer accepted while the register file is in reset");

  a_ctrl_register :
  assert property (@(posedge clk) disable iff (!pin_armed) reg_ctrl_dp_reset == ctrl_0)
  else $error("CTRL.DP_RESET %0d against the accepted writes", reg_ctrl_dp_reset);

  a_soft_reset_timing :
  assert property (@(posedge clk) disable iff (!pin_armed)
      rst_n |-> dp_rst_active == (ctrl_0 || ctrl_1 || ctrl_2))
  else $error("datapath reset %0d against the CTRL.DP_RESET writes", dp_rst_active);

  a_dp_reset_in_pin_reset :
  assert property (@(posedge clk) disable iff (!pin_armed) !rst_n |-> dp_rst_active)
  else $error("datapath out of reset before the register file");

  a_soft_reset_refusal :
  assert property (@(posedge clk) disable iff (!pin_armed)
      access && pready && pwrite && dp_rst_active && dp_owned |->
      pslverr && blk_adapt_error == (paddr == ADDR_PHASE_CODE || paddr == ADDR_TIMING_STATUS) &&
      !any_strobe)
  else $error("datapath-owned write to 0x%03h accepted in the soft reset", paddr);

  a_ctrl_accepted :
  assert property (@(posedge clk) disable iff (!pin_armed)
      access && pready && pwrite && paddr == ADDR_CTRL |-> !pslverr)
  else $error("CTRL write refused");

endmodule
