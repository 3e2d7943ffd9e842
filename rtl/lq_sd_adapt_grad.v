// ============================================================================
// lq_sd_adapt_grad.v : sign-error gradients and scaled steps
// ============================================================================

module lq_sd_adapt_grad (
    clk,
    dp_rst_n,
    adp_update_e1,
    adp_step_e1,
    adp_trans_e1,
    adp_err_data,
    adp_grad_g1,
    adp_update_g2,
    adp_delta_g2
);

  parameter integer LANES = 320;
  parameter integer BLOCK = 32;
  parameter integer ADAPT_LANES = 10;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer ERRS_W   = ADAPT_LANES * LQ_SD_ERR_W;
  localparam integer TRANS_IW = 2 * LQ_SD_SYM_W;
  localparam integer TRANS_W  = ADAPT_LANES * TRANS_IW;
  localparam integer GRADS_W  = LQ_SD_REFS * LQ_SD_GRAD_W;
  localparam integer DELTA_W  = LQ_SD_GRAD_W + LQ_SD_STEP_MAX;
  localparam integer DELTAS_W = LQ_SD_REFS * DELTA_W;
  localparam integer LEAVES   = 1 << $clog2(ADAPT_LANES);
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire dp_rst_n;

  input wire adp_update_e1;
  input wire [LQ_SD_STEP_W-1:0] adp_step_e1;
  input wire [TRANS_W-1:0] adp_trans_e1;
  input wire [ERRS_W-1:0] adp_err_data;

  output reg [GRADS_W-1:0] adp_grad_g1;
  output reg adp_update_g2;
  output reg [DELTAS_W-1:0] adp_delta_g2;

  // ==========================================================================
  // E1: error signs
  // ==========================================================================
  wire [ADAPT_LANES*LQ_SD_GRAD_W-1:0] adp_sign_e1;

  genvar lane;
  generate
    for (lane = 0; lane < ADAPT_LANES; lane = lane + 1) begin : g_sign
      wire [LQ_SD_ERR_W-1:0] err;
      wire                   negative;
      wire                   zero;

      assign err = adp_err_data[lane*LQ_SD_ERR_W+:LQ_SD_ERR_W];
      assign negative = err[LQ_SD_ERR_W-1];
      assign zero = (err == {LQ_SD_ERR_W{1'b0}});

      assign adp_sign_e1[lane*LQ_SD_GRAD_W+:LQ_SD_GRAD_W] =
          negative ? {LQ_SD_GRAD_W{1'b1}} :
          zero ? {LQ_SD_GRAD_W{1'b0}} : {{(LQ_SD_GRAD_W - 1) {1'b0}}, 1'b1};
    end
  endgenerate

  // ==========================================================================
  // E1: sum of signs per transition
  // ==========================================================================
  wire [GRADS_W-1:0] adp_grad_e1;

  genvar trans;
  genvar node_index;
  generate
    for (trans = 0; trans < LQ_SD_REFS; trans = trans + 1) begin : g_trans
      wire [LQ_SD_GRAD_W-1:0] node[1:2*LEAVES-1];

      for (lane = 0; lane < LEAVES; lane = lane + 1) begin : g_leaf
        if (lane < ADAPT_LANES) begin : g_lane
          wire hit = (adp_trans_e1[lane*TRANS_IW+:TRANS_IW] == trans);

          assign node[LEAVES+lane] = hit ? adp_sign_e1[lane*LQ_SD_GRAD_W+:LQ_SD_GRAD_W] :
              {LQ_SD_GRAD_W{1'b0}};
        end else begin : g_pad
          assign node[LEAVES+lane] = {LQ_SD_GRAD_W{1'b0}};
        end
      end

      for (node_index = 1; node_index < LEAVES; node_index = node_index + 1) begin : g_node
        assign node[node_index] = node[2*node_index] + node[2*node_index+1];
      end

      assign adp_grad_e1[trans*LQ_SD_GRAD_W+:LQ_SD_GRAD_W] = node[1];
    end
  endgenerate

  // ==========================================================================
  // G1 registers
  // ==========================================================================
  reg                    adp_update_g1;
  reg [LQ_SD_STEP_W-1:0] adp_step_g1;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      adp_update_g1 <= 1'b0;
    end else begin
      adp_update_g1 <= adp_update_e1;
    end
  end

  always @(posedge clk) begin
    if (adp_update_e1) begin
      adp_step_g1 <= adp_step_e1;
      adp_grad_g1 <= adp_grad_e1;
    end
  end

  // ==========================================================================
  // G1: scale by 2^STEP
  // ==========================================================================
  wire [DELTAS_W-1:0] adp_delta_g1;

  generate
    for (trans = 0; trans < LQ_SD_REFS; trans = trans + 1) begin : g_scale
      wire [LQ_SD_GRAD_W-1:0] grad;
      wire [     DELTA_W-1:0] wide;

      assign grad                                 = adp_grad_g1[trans*LQ_SD_GRAD_W+:LQ_SD_GRAD_W];
      assign wide                                 = {{LQ_SD_STEP_MAX{grad[LQ_SD_GRAD_W-1]}}, grad};

      assign adp_delta_g1[trans*DELTA_W+:DELTA_W] = wide << adp_step_g1;
    end
  endgenerate

  // ==========================================================================
  // G2 registers
  // ==========================================================================
  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      adp_update_g2 <= 1'b0;
    end else begin
      adp_update_g2 <= adp_update_g1;
    end
  end

  always @(posedge clk) begin
    if (adp_update_g1) begin
      adp_delta_g2 <= adp_delta_g1;
    end
  end

endmodule
