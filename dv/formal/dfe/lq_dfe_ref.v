// ============================================================================
// lq_dfe_ref.v : serial decision recursion for the DFE proof
// ============================================================================
module lq_dfe_ref #(
    parameter integer LANES = 8
) (
    clk,
    rst_n,
    in_valid,
    in_z,
    in_tag,
    in_set,
    in_sel,
    in_mon,
    ref_valid,
    ref_dec,
    ref_tag,
    ref_yhat,
    ref_prev,
    ref_carry
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer STEP   = LANES / LQ_ADAPT_LANES;
  localparam integer SEL_W  = (STEP > 1) ? $clog2(STEP) : 1;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer PICK_N = LQ_ADAPT_LANES + 1;
  localparam integer Z_W    = LANES * LQ_Z_W;
  localparam integer DEC_W  = LANES * LQ_SYM_W;
  localparam integer YHAT_W = PICK_N * LQ_YHAT_W;
  // verilog_format: on

  input clk;
  input rst_n;
  input in_valid;
  input [Z_W-1:0] in_z;
  input [LQ_TAG_W-1:0] in_tag;
  input [LQ_SET_W-1:0] in_set;
  input [SEL_W-1:0] in_sel;
  input [LANE_W-1:0] in_mon;
  output reg ref_valid;
  output reg [DEC_W-1:0] ref_dec;
  output reg [LQ_TAG_W-1:0] ref_tag;
  output reg [YHAT_W-1:0] ref_yhat;
  output reg [LQ_SYM_W-1:0] ref_prev;
  output reg [LQ_SYM_W-1:0] ref_carry;

  // ---------------------------------------------------------------------------
  // Input words delayed by three valid-qualified registers
  // ---------------------------------------------------------------------------
  reg                valid_1;
  reg                valid_2;
  reg                valid_3;
  reg [     Z_W-1:0] z_1;
  reg [     Z_W-1:0] z_2;
  reg [     Z_W-1:0] z_3;
  reg [LQ_TAG_W-1:0] tag_1;
  reg [LQ_TAG_W-1:0] tag_2;
  reg [LQ_TAG_W-1:0] tag_3;
  reg [LQ_SET_W-1:0] set_1;
  reg [LQ_SET_W-1:0] set_2;
  reg [LQ_SET_W-1:0] set_3;
  reg [   SEL_W-1:0] sel_1;
  reg [   SEL_W-1:0] sel_2;
  reg [   SEL_W-1:0] sel_3;
  reg [  LANE_W-1:0] mon_1;
  reg [  LANE_W-1:0] mon_2;
  reg [  LANE_W-1:0] mon_3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
      valid_2 <= 1'b0;
      valid_3 <= 1'b0;
    end else begin
      valid_1 <= in_valid;
      valid_2 <= valid_1;
      valid_3 <= valid_2;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      z_1   <= in_z;
      tag_1 <= in_tag;
      set_1 <= in_set;
      sel_1 <= in_sel;
      mon_1 <= in_mon;
    end
    if (valid_1) begin
      z_2   <= z_1;
      tag_2 <= tag_1;
      set_2 <= set_1;
      sel_2 <= sel_1;
      mon_2 <= mon_1;
    end
    if (valid_2) begin
      z_3   <= z_2;
      tag_3 <= tag_2;
      set_3 <= set_2;
      sel_3 <= sel_2;
      mon_3 <= mon_2;
    end
  end

  // ---------------------------------------------------------------------------
  // Serial recursion over the lanes of one word
  // ---------------------------------------------------------------------------
  integer                   n;
  integer                   j;
  integer                   s;
  integer                   k;
  integer                   m;
  integer                   lane;
  reg        [LQ_SYM_W-1:0] level;
  reg        [LQ_SYM_W-1:0] count;
  reg signed [LQ_ADJ_W-1:0] z;
  reg signed [LQ_ADJ_W+LQ_H1_FRAC-1:0] h1;
  reg signed [LQ_ADJ_W+LQ_H1_FRAC-1:0] z_pick;
  reg signed [LQ_ADJ_W+LQ_H1_FRAC-1:0] scaled;
  reg signed [LQ_ADJ_W-1:0] adj;
  reg        [   DEC_W-1:0] prev_next;
  reg        [   DEC_W-1:0] dec_next;
  reg        [  YHAT_W-1:0] yhat_next;

  always @* begin
    level = ref_carry;
    for (n = 0; n < LANES; n = n + 1) begin
      z                               = $signed(z_3[n*LQ_Z_W+:LQ_Z_W]);
      prev_next[n*LQ_SYM_W+:LQ_SYM_W] = level;
      count                           = 2'd0;
      adj                             = {LQ_ADJ_W{1'b0}};
      for (j = 0; j < LQ_THR_N; j = j + 1) begin
        for (s = 0; s < LQ_LEVELS; s = s + 1) begin
          if (level == s) begin
            adj = set_3[LQ_SET_ADJ_LSB+(LQ_THR_N*s+j)*LQ_ADJ_W+:LQ_ADJ_W];
          end
        end
        if (z >= adj) begin
          count = count + 2'd1;
        end
      end
      level                          = count;
      dec_next[n*LQ_SYM_W+:LQ_SYM_W] = level;
    end
  end

  // Corrected sample floor(z - h1 * A) of every requested lane, formed at the
  // scale of h1 and shifted down
  always @* begin
    h1        = $signed(set_3[LQ_SET_H1_LSB+:LQ_H1_W]);
    scaled    = {(LQ_ADJ_W + LQ_H1_FRAC) {1'b0}};
    yhat_next = {YHAT_W{1'b0}};
    for (k = 0; k < PICK_N; k = k + 1) begin
      for (m = 0; m < LANES; m = m + 1) begin
        if (k < LQ_ADAPT_LANES) begin
          lane = sel_3 + k * STEP;
        end else begin
          lane = mon_3;
        end
        if (lane == m || lane == m + LANES) begin
          z_pick = $signed(z_3[m*LQ_Z_W+:LQ_Z_W]);
          case (prev_next[m*LQ_SYM_W+:LQ_SYM_W])
            2'd0:    scaled = (z_pick <<< LQ_H1_FRAC) + 3 * h1;
            2'd1:    scaled = (z_pick <<< LQ_H1_FRAC) + h1;
            2'd2:    scaled = (z_pick <<< LQ_H1_FRAC) - h1;
            default: scaled = (z_pick <<< LQ_H1_FRAC) - 3 * h1;
          endcase
          yhat_next[k*LQ_YHAT_W+:LQ_YHAT_W] = scaled[LQ_YHAT_W+LQ_H1_FRAC-1:LQ_H1_FRAC];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result registers and the carried decision
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid <= 1'b0;
      ref_carry <= {LQ_SYM_W{1'b0}};
    end else begin
      ref_valid <= valid_3;
      if (valid_3) begin
        ref_carry <= dec_next[(LANES-1)*LQ_SYM_W+:LQ_SYM_W];
      end
    end
  end

  always @(posedge clk) begin
    if (valid_3) begin
      ref_dec  <= dec_next;
      ref_prev <= ref_carry;
      ref_tag  <= tag_3;
      ref_yhat <= yhat_next;
    end
  end

endmodule
