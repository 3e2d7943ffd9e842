// ============================================================================
// lq_sd_out.v : precoding decode, Gray map and output register
// ============================================================================

module lq_sd_out (
    clk,
    dp_rst_n,
    dec_valid_c1,
    dec_level_c1,
    cfg_precode,
    dec_valid,
    dec_data
);

  parameter integer LANES = 320;
  parameter integer BLOCK = 32;
  parameter integer ADAPT_LANES = 10;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer DEC_W = LANES * LQ_SD_SYM_W;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire dp_rst_n;

  input wire dec_valid_c1;
  input wire [DEC_W-1:0] dec_level_c1;

  input wire cfg_precode;

  output reg dec_valid;
  output reg [DEC_W-1:0] dec_data;

  // ==========================================================================
  // Previous raw decision
  // ==========================================================================
  reg [LQ_SD_SYM_W-1:0] out_last_c1;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      out_last_c1 <= {LQ_SD_SYM_W{1'b0}};
    end else if (dec_valid_c1) begin
      out_last_c1 <= dec_level_c1[DEC_W-1-:LQ_SD_SYM_W];
    end
  end

  // ==========================================================================
  // Precoding decode and Gray map
  // ==========================================================================
  // Lane n reads the raw decision of lane n - 1, lane 0 the carried one
  wire [DEC_W-1:0] out_prev;
  wire [DEC_W-1:0] out_gray;

  assign out_prev = {dec_level_c1[DEC_W-LQ_SD_SYM_W-1:0], out_last_c1};

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [LQ_SD_SYM_W-1:0] prev;
      wire [LQ_SD_SYM_W-1:0] level;
      wire [LQ_SD_SYM_W-1:0] sum;
      wire [LQ_SD_SYM_W-1:0] symbol;

      assign prev                                    = out_prev[lane*LQ_SD_SYM_W+:LQ_SD_SYM_W];
      assign level                                   = dec_level_c1[lane*LQ_SD_SYM_W+:LQ_SD_SYM_W];
      assign sum                                     = level + prev;
      assign symbol                                  = cfg_precode ? sum : level;

      assign out_gray[lane*LQ_SD_SYM_W+:LQ_SD_SYM_W] = {symbol[1], symbol[1] ^ symbol[0]};
    end
  endgenerate

  // ==========================================================================
  // O1 registers
  // ==========================================================================
  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      dec_valid <= 1'b0;
    end else begin
      dec_valid <= dec_valid_c1;
    end
  end

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      dec_data <= {DEC_W{1'b0}};
    end else if (dec_valid_c1) begin
      dec_data <= out_gray;
    end
  end

endmodule
