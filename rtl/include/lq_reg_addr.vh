// ============================================================================
// lq_reg_addr.vh : address of a register within a group
// ============================================================================

localparam integer LQ_REG_STRIDE = 4;

function [LQ_ADDR_W-1:0] reg_addr;
  input [LQ_ADDR_W-1:0] base;
  input [LQ_ADDR_W-1:0] position;
  begin
    reg_addr = base + LQ_REG_STRIDE[LQ_ADDR_W-1:0] * position;
  end
endfunction
