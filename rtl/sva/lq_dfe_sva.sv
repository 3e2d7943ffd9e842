// ============================================================================
// lq_dfe_sva.sv : DFE decisions against the serial recursion
// ============================================================================
module lq_dfe_sva #(
    parameter integer LANES = 160
) (
    clk,
    rst_n,
    ffe_valid_f1,
    ffe_z_f1,
    ffe_tag_f1,
    ffe_set_f1,
    adp_sel_f1,
    mon_lane_f1,
    dfe_valid_d4,
    dfe_dec_d4,
    dfe_tag_d4,
    dfe_yhat_d4,
    dfe_prev_d4,
    dfe_carry_d4,
    dfe_set_tag_d4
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
  localparam integer DELAY  = 3;
  // verilog_format: on

  input logic clk;
  // Reset clears the reference and also disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic ffe_valid_f1;
  input logic [Z_W-1:0] ffe_z_f1;
  input logic [LQ_TAG_W-1:0] ffe_tag_f1;
  input logic [LQ_SET_W-1:0] ffe_set_f1;
  input logic [SEL_W-1:0] adp_sel_f1;
  input logic [LANE_W-1:0] mon_lane_f1;
  input logic dfe_valid_d4;
  input logic [DEC_W-1:0] dfe_dec_d4;
  input logic [LQ_TAG_W-1:0] dfe_tag_d4;
  input logic [YHAT_W-1:0] dfe_yhat_d4;
  input logic [LQ_SYM_W-1:0] dfe_prev_d4;
  input logic [LQ_SYM_W-1:0] dfe_carry_d4;
  input logic [LQ_TAG_W-1:0] dfe_set_tag_d4;

  // ---------------------------------------------------------------------------
  // Input words delayed to the resolve stage
  // ---------------------------------------------------------------------------
  logic [   DELAY-1:0] valid_q;
  logic [     Z_W-1:0] z_q     [DELAY];
  logic [LQ_TAG_W-1:0] tag_q   [DELAY];
  logic [LQ_SET_W-1:0] set_q   [DELAY];
  logic [   SEL_W-1:0] sel_q   [DELAY];
  logic [  LANE_W-1:0] mon_q   [DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DELAY-2:0], ffe_valid_f1};
    end
  end

  always_ff @(posedge clk) begin
    if (ffe_valid_f1) begin
      z_q[0]   <= ffe_z_f1;
      tag_q[0] <= ffe_tag_f1;
      set_q[0] <= ffe_set_f1;
      sel_q[0] <= adp_sel_f1;
      mon_q[0] <= mon_lane_f1;
    end
    for (int d = 1; d < DELAY; d++) begin
      if (valid_q[d-1]) begin
        z_q[d]   <= z_q[d-1];
        tag_q[d] <= tag_q[d-1];
        set_q[d] <= set_q[d-1];
        sel_q[d] <= sel_q[d-1];
        mon_q[d] <= mon_q[d-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Serial recursion
  // ---------------------------------------------------------------------------
  logic [LQ_SYM_W-1:0] ref_carry;
  logic                ref_valid;
  logic [   DEC_W-1:0] ref_dec;
  logic [LQ_SYM_W-1:0] ref_prev;
  logic [LQ_TAG_W-1:0] ref_tag;
  logic [  YHAT_W-1:0] ref_yhat;
  logic [   DEC_W-1:0] dec_next;
  logic [  YHAT_W-1:0] yhat_next;

  always_comb begin
    int level;
    int count;
    int lane;
    int z_all   [LANES];
    int prev_all[LANES];
    int h1;
    h1    = int'($signed(set_q[DELAY-1][LQ_SET_H1_LSB+:LQ_H1_W]));
    level = int'(ref_carry);
    for (int n = 0; n < LANES; n++) begin
      z_all[n]    = int'($signed(z_q[DELAY-1][n*LQ_Z_W+:LQ_Z_W]));
      prev_all[n] = level;
      count       = 0;
      for (int j = 0; j < LQ_THR_N; j++) begin
        if (z_all[n] >= int'($signed(
                set_q[DELAY-1][LQ_SET_ADJ_LSB+(LQ_THR_N*level+j)*LQ_ADJ_W+:LQ_ADJ_W]
            ))) begin
          count++;
        end
      end
      level                          = count;
      dec_next[n*LQ_SYM_W+:LQ_SYM_W] = LQ_SYM_W'(level);
    end
    for (int k = 0; k < PICK_N; k++) begin
      lane = (k < LQ_ADAPT_LANES) ? int'(sel_q[DELAY-1]) + k * STEP : int'(mon_q[DELAY-1]);
      if (lane >= LANES) begin
        lane -= LANES;
      end
      yhat_next[k*LQ_YHAT_W+:LQ_YHAT_W] = LQ_YHAT_W'(((z_all[lane] <<< LQ_H1_FRAC) - h1 * (2 * prev_all[lane] - 3)) >>> LQ_H1_FRAC);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid <= 1'b0;
      ref_carry <= '0;
    end else begin
      ref_valid <= valid_q[DELAY-1];
      if (valid_q[DELAY-1]) begin
        ref_carry <= dec_next[(LANES-1)*LQ_SYM_W+:LQ_SYM_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[DELAY-1]) begin
      ref_dec  <= dec_next;
      ref_prev <= ref_carry;
      ref_tag  <= tag_q[DELAY-1];
      ref_yhat <= yhat_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) dfe_valid_d4 == ref_valid);

  a_dec :
  assert property (@(posedge clk) disable iff (!rst_n) dfe_valid_d4 |-> dfe_dec_d4 == ref_dec);

  a_prev :
  assert property (@(posedge clk) disable iff (!rst_n) dfe_valid_d4 |-> dfe_prev_d4 == ref_prev);

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n) dfe_valid_d4 |-> dfe_tag_d4 == ref_tag);

  a_yhat :
  assert property (@(posedge clk) disable iff (!rst_n) dfe_valid_d4 |-> dfe_yhat_d4 == ref_yhat);

  a_carry :
  assert property (@(posedge clk) disable iff (!rst_n) dfe_carry_d4 == ref_carry);

  // Set fields read by the unit belong to the word's own set
  a_set_tag_d1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      ffe_valid_f1 |-> ffe_set_f1[LQ_SET_TAG_LSB+:LQ_TAG_W] == ffe_tag_f1);

  // The offsets that y_hat takes are those of the word's own h1
  function automatic logic offsets_match(logic [LQ_SET_W-1:0] set);
    int h1;
    int offset;
    int amplitude;
    int gap;
    h1            = int'($signed(set[LQ_SET_H1_LSB+:LQ_H1_W]));
    offsets_match = 1'b1;
    for (int k = 0; k < LQ_OFF_N; k++) begin
      offset    = int'($signed(set[LQ_SET_OFF_LSB+k*LQ_ADJ_W+:LQ_ADJ_W]));
      amplitude = (k == LQ_OFF_UP_ONCE || k == LQ_OFF_DOWN_ONCE) ? 1 : 3;
      gap       = offset * (1 << LQ_H1_FRAC) - h1 * amplitude;
      if (k == LQ_OFF_UP_ONCE || k == LQ_OFF_UP_THRICE) begin
        offsets_match &= (gap >= 0) && (gap < (1 << LQ_H1_FRAC));
      end else begin
        offsets_match &= (gap <= 0) && (gap > -(1 << LQ_H1_FRAC));
      end
    end
  endfunction

  a_set_offsets_d1 :
  assert property (@(posedge clk) disable iff (!rst_n) ffe_valid_f1 |-> offsets_match(ffe_set_f1));

  a_set_tag_d4 :
  assert property (@(posedge clk) disable iff (!rst_n) dfe_valid_d4 |-> dfe_set_tag_d4 == dfe_tag_d4);

endmodule
