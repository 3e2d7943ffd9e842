// ============================================================================
// lq_sd_apb_sva.sv : Lorca-SD APB3 slave and reset checks
// ============================================================================

module lq_sd_apb_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        pin_rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        dp_in_reset,
    input logic        reg_ctrl_dp_reset,
    input logic        adp_busy,
    input logic        adp_pending,
    input logic        reg_shadow_we,
    input logic        reg_commit,
    input logic        reg_prbs_clear,
    input logic        reg_err_lo_read,
    input logic        reg_prbs_lo_read
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [11:0] SHADOW_LAST = LQ_SD_REG_SHADOW_REF0 + 12'h03C;

  logic access;
  logic completes;
  logic accepted_write;
  logic accepted_read;
  logic write_strobe;
  logic read_strobe;
  logic hit_shadow;
  logic cmd_command;

  assign access = psel && penable;
  assign completes = access && pready;
  assign accepted_write = completes && pwrite && !pslverr;
  assign accepted_read = completes && !pwrite && !pslverr;
  assign write_strobe = reg_shadow_we || reg_commit || reg_prbs_clear;
  assign read_strobe = reg_err_lo_read || reg_prbs_lo_read;
  assign hit_shadow = paddr >= LQ_SD_REG_SHADOW_REF0 && paddr <= SHADOW_LAST && paddr[1:0] == 2'b00;
  assign cmd_command = paddr == LQ_SD_REG_CMD && (pwdata & LQ_SD_CMD_MASK) != '0;

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  a_pready_in_reset :
  assert property (@(posedge clk) pready == rst_n)
  else $error("pready differs from the synchronized reset");

  a_pslverr_in_access :
  assert property (@(posedge clk) pslverr |-> completes)
  else $error("pslverr outside a completing access phase");

  a_response_known :
  assert property (@(posedge clk) access |-> !$isunknown({pready, pslverr}))
  else $error("pready or pslverr unknown in the access phase");

  a_prdata_known :
  assert property (@(posedge clk) completes && !pwrite |-> !$isunknown(prdata))
  else $error("prdata unknown in a read access phase");

  a_prdata_error :
  assert property (@(posedge clk) completes && pslverr |-> prdata == '0)
  else $error("errored access returns 0x%08h", prdata);

  a_unaligned :
  assert property (@(posedge clk) completes && paddr[1:0] != 2'b00 |-> pslverr)
  else $error("unaligned address 0x%03h accepted", paddr);

  // ---------------------------------------------------------------------------
  // Strobes
  // ---------------------------------------------------------------------------
  a_write_strobe_accepted :
  assert property (@(posedge clk) write_strobe |-> accepted_write)
  else $error("write strobe without an accepted write");

  a_read_strobe_accepted :
  assert property (@(posedge clk) read_strobe |-> accepted_read)
  else $error("read strobe without an accepted read");

  a_shadow_strobe_address :
  assert property (@(posedge clk) reg_shadow_we |-> hit_shadow)
  else $error("shadow write strobe at 0x%03h", paddr);

  a_cmd_strobe_address :
  assert property (@(posedge clk)
      reg_commit || reg_prbs_clear |-> paddr == LQ_SD_REG_CMD &&
      reg_commit == pwdata[LQ_SD_CMD_COMMIT] && reg_prbs_clear == pwdata[LQ_SD_CMD_PRBS_CLEAR])
  else $error("command strobes %b%b against CMD data", reg_prbs_clear, reg_commit);

  a_read_strobe_address :
  assert property (@(posedge clk)
      (!reg_err_lo_read || paddr == LQ_SD_REG_ERR_POWER_LO) &&
      (!reg_prbs_lo_read || paddr == LQ_SD_REG_PRBS_ERR_LO))
  else $error("low-word read strobe at 0x%03h", paddr);

  // ---------------------------------------------------------------------------
  // Reset timing and refusals
  // ---------------------------------------------------------------------------
  // The expected resets follow the pin and the accepted CTRL writes, apart
  // from the synchronizers: the block leaves rst_n at the second edge after
  // the pin rises, and the datapath leaves a soft reset three cycles after
  // the CTRL write of 0.
  bit         pin_armed = 1'b0;
  logic [1:0] pin_edges;
  logic       ctrl_0;
  logic       ctrl_1;
  logic       ctrl_2;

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
      if (accepted_write && paddr == LQ_SD_REG_CTRL) begin
        ctrl_0 <= pwdata[LQ_SD_CTRL_DP_RESET];
      end
      ctrl_1 <= ctrl_0;
      ctrl_2 <= ctrl_1;
    end
  end

  a_ready_after_release :
  assert property (@(posedge clk) disable iff (!pin_armed)
      pready == (pin_rst_n && pin_edges == 2'd2))
  else $error("pready %0d, %0d edges after the reset pin released", pready, pin_edges);

  a_nothing_in_reset :
  assert property (@(posedge clk) disable iff (!pin_armed)
      !rst_n |-> !pready && !pslverr && !write_strobe && !read_strobe)
  else $error("transfer accepted while the register file is in reset");

  a_ctrl_register :
  assert property (@(posedge clk) disable iff (!pin_armed) reg_ctrl_dp_reset == ctrl_0)
  else $error("CTRL.DP_RESET %0d against the accepted writes", reg_ctrl_dp_reset);

  a_soft_reset_timing :
  assert property (@(posedge clk) disable iff (!pin_armed)
      rst_n |-> dp_in_reset == (ctrl_0 || ctrl_1 || ctrl_2))
  else $error("datapath reset %0d against the CTRL.DP_RESET writes", dp_in_reset);

  a_dp_reset_in_pin_reset :
  assert property (@(posedge clk) disable iff (!pin_armed) !rst_n |-> dp_in_reset)
  else $error("datapath out of reset before the register file");

  a_ctrl_accepted :
  assert property (@(posedge clk) disable iff (!pin_armed)
      completes && pwrite && paddr == LQ_SD_REG_CTRL |-> !pslverr)
  else $error("CTRL write refused");

  a_soft_reset_refusal :
  assert property (@(posedge clk) disable iff (!pin_armed)
      completes && pwrite && dp_in_reset && (hit_shadow || cmd_command) |-> pslverr)
  else $error("datapath write to 0x%03h accepted in the soft reset", paddr);

  a_soft_reset_strobes :
  assert property (@(posedge clk) disable iff (!pin_armed) dp_in_reset |-> !write_strobe)
  else $error("datapath command issued in the soft reset");

  a_busy_refusal :
  assert property (@(posedge clk) disable iff (!pin_armed)
      completes && pwrite && (adp_busy || adp_pending) &&
      (hit_shadow || (paddr == LQ_SD_REG_CMD && pwdata[LQ_SD_CMD_COMMIT])) |-> pslverr)
  else $error("shadow write or commit at 0x%03h accepted while busy or pending", paddr);

  a_status_in_soft_reset :
  assert property (@(posedge clk) disable iff (!pin_armed)
      completes && !pwrite && paddr == LQ_SD_REG_STATUS && dp_in_reset |->
      prdata == (32'd1 << LQ_SD_STATUS_DP_RESET))
  else $error("STATUS reads 0x%08h in the soft reset", prdata);

endmodule
