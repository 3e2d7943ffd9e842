// ============================================================================
// lq_gate_reset_tb.v : netlist reset from unknown state
// ============================================================================

`timescale 1ps / 1ps

module lq_gate_reset_tb;

  parameter integer LANES = 20;

  localparam integer PERIOD = 3012;
  localparam integer RESET_CYCLES = 8;
  localparam integer CHECK_CYCLES = 64;

  reg                   clk;
  reg                   rst_n;
  reg                   adc_valid;
  reg     [LANES*7-1:0] adc_data;
  reg     [       11:0] paddr;
  reg                   psel;
  reg                   penable;
  reg                   pwrite;
  reg     [       31:0] pwdata;

  wire                  dec_valid;
  wire    [LANES*2-1:0] dec_data;
  wire    [        6:0] phase_code;
  wire                  los;
  wire                  irq;
  wire    [       31:0] prdata;
  wire                  pready;
  wire                  pslverr;

  integer               cycle;
  integer               errors;

  `LQ_TOP dut (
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

  // Clock
  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // Idle bus and stream, reset from time 0
  initial begin
    rst_n     = 1'b0;
    adc_valid = 1'b0;
    adc_data  = {LANES * 7{1'b0}};
    paddr     = 12'd0;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    pwdata    = 32'd0;
    errors    = 0;

    repeat (RESET_CYCLES) @(posedge clk);
    #(PERIOD / 4) rst_n = 1'b1;

    // Control outputs after release
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^{dec_valid, irq, los, phase_code, pready, pslverr, prdata} === 1'bx) begin
        errors = errors + 1;
        $display("cycle %0d after reset: dec_valid %b irq %b los %b phase_code %b", cycle,
                 dec_valid, irq, los, phase_code);
        $display("  pready %b pslverr %b prdata %b", pready, pslverr, prdata);
      end
    end

    if (errors == 0) begin
      $display("PASS reset from X: control outputs known for %0d cycles", CHECK_CYCLES);
    end else begin
      $error("FAIL reset from X: %0d cycles with unknown control outputs", errors);
    end
    $finish;
  end

endmodule
