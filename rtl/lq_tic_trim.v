// ============================================================================
// lq_tic_trim.v : Lorca-TIC trim code registers
// ============================================================================

module lq_tic_trim #(
    parameter integer LANES   = 160,
    parameter integer SUBADCS = 16
) (
    clk,
    rst_n,
    reg_code_we,
    reg_code_index,
    reg_code_value,
    loop_code_load,
    loop_code_offset,
    loop_code_gain,
    loop_code_skew,
    trim_offset,
    trim_gain,
    trim_skew
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_tic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer Q = LQ_TIC_SUB_W;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire [LQ_TIC_TRIMS-1:0] reg_code_we;
  input wire [Q-1:0] reg_code_index;
  input wire [LQ_TIC_CODE_W-1:0] reg_code_value;

  input wire [LQ_TIC_TRIMS-1:0] loop_code_load;
  input wire [LQ_TIC_BUS_W-1:0] loop_code_offset;
  input wire [LQ_TIC_BUS_W-1:0] loop_code_gain;
  input wire [LQ_TIC_BUS_W-1:0] loop_code_skew;

  output reg [LQ_TIC_BUS_W-1:0] trim_offset;
  output reg [LQ_TIC_BUS_W-1:0] trim_gain;
  output reg [LQ_TIC_BUS_W-1:0] trim_skew;

  // ==========================================================================
  // Code registers
  // ==========================================================================
  // APB3 access cycles are two cycles apart, so a code write never meets the
  // code step of an update applied as RUN is cleared. The write still takes
  // priority, which would keep the code equal to its accumulator.
  genvar sub;
  generate
    for (sub = 0; sub < SUBADCS; sub = sub + 1) begin : g_sub
      localparam [Q-1:0] INDEX = sub;

      wire write_here = (reg_code_index == INDEX);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          trim_offset[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W] <= {LQ_TIC_CODE_W{1'b0}};
        end else if (reg_code_we[LQ_TIC_LOOP_OFFSET] && write_here) begin
          trim_offset[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W] <= reg_code_value;
        end else if (loop_code_load[LQ_TIC_LOOP_OFFSET]) begin
          trim_offset[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W] <=
              loop_code_offset[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          trim_gain[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W] <= {LQ_TIC_CODE_W{1'b0}};
        end else if (reg_code_we[LQ_TIC_LOOP_GAIN] && write_here) begin
          trim_gain[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W] <= reg_code_value;
        end else if (loop_code_load[LQ_TIC_LOOP_GAIN]) begin
          trim_gain[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W] <=
              loop_code_gain[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          trim_skew[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W] <= {LQ_TIC_CODE_W{1'b0}};
        end else if (reg_code_we[LQ_TIC_LOOP_SKEW] && write_here) begin
          trim_skew[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W] <= reg_code_value;
        end else if (loop_code_load[LQ_TIC_LOOP_SKEW]) begin
          trim_skew[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W] <=
              loop_code_skew[sub*LQ_TIC_CODE_W+:LQ_TIC_CODE_W];
        end
      end
    end
  endgenerate

endmodule
