// ============================================================================
// lq_sd_gate_reset_tb.v : Lorca-SD netlist reset from unknown state
// ============================================================================

`timescale 1ps / 1ps

module lq_sd_gate_reset_tb;

  parameter integer LANES = 32;

  localparam integer PERIOD = 3012;
  localparam integer RESET_CYCLES = 8;
  localparam integer CHECK_CYCLES = 64;

  reg                   clk;
  reg                   rst_n;
  reg                   in_valid;
  reg     [LANES*8-1:0] in_data;
  reg                   hold;
  reg     [       11:0] paddr;
  reg                   psel;
  reg                   penable;
  reg                   pwrite;
  reg     [       31:0] pwdata;

  wire                  dec_valid;
  wire    [LANES*2-1:0] dec_data;
  wire    [       31:0] prdata;
  wire                  pready;
  wire                  pslverr;

  integer               cycle;
  integer               errors;

  lq_sd dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .hold     (hold),
      .dec_valid(dec_valid),
      .dec_data (dec_data),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr)
  );

  // Clock
  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // Idle bus and stream, reset from time 0
  initial begin
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_data  = {LANES * 8{1'b0}};
    hold     = 1'b0;
    paddr    = 12'd0;
    psel     = 1'b0;
    penable  = 1'b0;
    pwrite   = 1'b0;
    pwdata   = 32'd0;
    errors   = 0;

    repeat (RESET_CYCLES) @(posedge clk);
    #(PERIOD / 4) rst_n = 1'b1;

    // Control outputs after release
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^{dec_valid, pready, pslverr, prdata} === 1'bx) begin
        errors = errors + 1;
        $display("cycle %0d after reset: dec_valid %b pready %b pslverr %b", cycle, dec_valid,
                 pready, pslverr);
        $display("  prdata %b", prdata);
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
