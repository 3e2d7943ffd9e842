// ============================================================================
// lq_eq_dfe.v : FFE and look-ahead DFE equalizer top
// ============================================================================

module lq_eq_dfe #(
    parameter integer LANES             = 160,
    parameter integer TIMING_BIAS_RESET = -75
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

  // Shared constant tables, most entries unused here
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

  // ---------------------------------------------------------------------------
  // Lane count check
  // ---------------------------------------------------------------------------
  // LANES must be ten times a power of two and at least 20 (20, 40, 80, 160
  // and so on). Any other value instantiates a module that does not exist, so
  // that lint and synthesis stop at elaboration with its name.
  localparam integer LANE_GROUPS = LANES / LQ_ADAPT_LANES;
  localparam LANES_LEGAL = (LANES >= 2 * LQ_ADAPT_LANES) && (LANES % LQ_ADAPT_LANES == 0) &&
      ((LANE_GROUPS & (LANE_GROUPS - 1)) == 0);

  generate
    if (!LANES_LEGAL) begin : g_lanes_check
      lq_error_illegal_lanes u_lanes_check ();
    end
  endgenerate

  lq_core #(
      .LANES            (LANES),
      .DFE              (1),
      .TIMING_BIAS_RESET(TIMING_BIAS_RESET)
  ) u_core (
      .clk       (clk),
      .rst_n     (rst_n),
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
