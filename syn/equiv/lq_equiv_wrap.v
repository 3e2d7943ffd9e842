// ============================================================================
// lq_equiv_wrap.v : first-cycle reset around a design under check
// ============================================================================

module lq_equiv_wrap #(
    parameter integer LANES = 20
) (
    clk,
    rst_n,
    adc_valid,
    adc_data,
    dec_valid,
    dec_data,
    phase_code,
    los,
    irq,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    prdata,
    pready,
    pslverr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire adc_valid;
  input wire [LANES*LQ_ADC_W-1:0] adc_data;

  output wire dec_valid;
  output wire [LANES*LQ_SYM_W-1:0] dec_data;

  output wire [LQ_PHASE_W-1:0] phase_code;
  output wire los;
  output wire irq;

  input wire [LQ_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [LQ_DATA_W-1:0] pwdata;
  output wire [LQ_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // Reset is asserted in the first cycle only and the reset pin is left
  // unused. Random simulation then reaches beyond reset, which the
  // correspondence search needs to find register pairs.
  reg  equiv_started = 1'b0;
  wire equiv_rst_n = equiv_started;

  always @(posedge clk) begin
    equiv_started <= 1'b1;
  end

  lq_equiv_dut u_dut (
      .clk       (clk),
      .rst_n     (equiv_rst_n),
      .adc_valid (adc_valid),
      .adc_data  (adc_data),
      .dec_valid (dec_valid),
      .dec_data  (dec_data),
      .phase_code(phase_code),
      .los       (los),
      .irq       (irq),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr)
  );

endmodule
