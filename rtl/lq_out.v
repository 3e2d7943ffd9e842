// ============================================================================
// lq_out.v : Gray mapping and output register
// ============================================================================

module lq_out (
    clk,
    rst_n,
    dec_valid_in,
    dec_level_in,
    dec_valid,
    dec_data
);

  parameter integer LANES = 160;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire dec_valid_in;
  input wire [LANES*LQ_SYM_W-1:0] dec_level_in;

  output reg dec_valid;
  output reg [LANES*LQ_SYM_W-1:0] dec_data;

  // ==========================================================================
  // Gray map
  // ==========================================================================
  wire [LANES*LQ_SYM_W-1:0] out_gray;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_gray
      wire [LQ_SYM_W-1:0] level;

      assign level                             = dec_level_in[lane*LQ_SYM_W+:LQ_SYM_W];

      assign out_gray[lane*LQ_SYM_W+:LQ_SYM_W] = {level[1], level[1] ^ level[0]};
    end
  endgenerate

  // ==========================================================================
  // O1 registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid <= 1'b0;
    end else begin
      dec_valid <= dec_valid_in;
    end
  end

  // The output bus is reset as well so the pins never show unknown values
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_data <= {LANES * LQ_SYM_W{1'b0}};
    end else if (dec_valid_in) begin
      dec_data <= out_gray;
    end
  end

endmodule
