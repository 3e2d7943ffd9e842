// ============================================================================
// lq_dfe_formal.sv : DFE proof harness against the serial recursion
// ============================================================================
module lq_dfe_formal #(
    parameter integer LANES = 8
) (
    clk,
    rst_n,
    ffe_valid_f1,
    ffe_z_f1,
    ffe_tag_f1,
    ffe_set_f1,
    adp_sel_f1,
    mon_lane_f1
);

  `include "lq_defs.vh"

  // verilog_format: off
  localparam integer STEP   = LANES / LQ_ADAPT_LANES;
  localparam integer SEL_W  = (STEP > 1) ? $clog2(STEP) : 1;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer PICK_N = LQ_ADAPT_LANES + 1;
  // verilog_format: on

  input clk;
  input rst_n;
  input ffe_valid_f1;
  input [LANES*LQ_Z_W-1:0] ffe_z_f1;
  input [LQ_TAG_W-1:0] ffe_tag_f1;
  input [LQ_SET_W-1:0] ffe_set_f1;
  input [SEL_W-1:0] adp_sel_f1;
  input [LANE_W-1:0] mon_lane_f1;

  wire                        dfe_valid_d4;
  wire [  LANES*LQ_SYM_W-1:0] dfe_dec_d4;
  wire [        LQ_TAG_W-1:0] dfe_tag_d4;
  wire [PICK_N*LQ_YHAT_W-1:0] dfe_yhat_d4;
  wire [        LQ_SYM_W-1:0] dfe_prev_d4;

  wire                        ref_valid;
  wire [  LANES*LQ_SYM_W-1:0] ref_dec;
  wire [        LQ_TAG_W-1:0] ref_tag;
  wire [PICK_N*LQ_YHAT_W-1:0] ref_yhat;
  wire [        LQ_SYM_W-1:0] ref_prev;
  wire [        LQ_SYM_W-1:0] ref_carry;

  lq_dfe #(
      .LANES(LANES)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ffe_valid_f1(ffe_valid_f1),
      .ffe_z_f1    (ffe_z_f1),
      .ffe_tag_f1  (ffe_tag_f1),
      .ffe_set_f1  (ffe_set_f1),
      .adp_sel_f1  (adp_sel_f1),
      .mon_lane_f1 (mon_lane_f1),
      .dfe_valid_d4(dfe_valid_d4),
      .dfe_dec_d4  (dfe_dec_d4),
      .dfe_tag_d4  (dfe_tag_d4),
      .dfe_yhat_d4 (dfe_yhat_d4),
      .dfe_prev_d4 (dfe_prev_d4)
  );

  lq_dfe_ref #(
      .LANES(LANES)
  ) u_ref (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ffe_valid_f1),
      .in_z     (ffe_z_f1),
      .in_tag   (ffe_tag_f1),
      .in_set   (ffe_set_f1),
      .in_sel   (adp_sel_f1),
      .in_mon   (mon_lane_f1),
      .ref_valid(ref_valid),
      .ref_dec  (ref_dec),
      .ref_tag  (ref_tag),
      .ref_yhat (ref_yhat),
      .ref_prev (ref_prev),
      .ref_carry(ref_carry)
  );

  // Start in reset
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // The set's offsets are ceil and floor of its h1 times 1 and 3, as the
  // coefficient proof shows for every set that leaves lq_coef. h1 and the
  // adjusted thresholds stay free.
  function automatic offset_exact(input [LQ_ADJ_W-1:0] offset, input [LQ_H1_W-1:0] h1,
                                  input integer amplitude, input integer round_up);
    integer gap;
    begin
      gap = $signed(offset) * (1 << LQ_H1_FRAC) - $signed(h1) * amplitude;
      if (round_up != 0) offset_exact = (gap >= 0) && (gap < (1 << LQ_H1_FRAC));
      else offset_exact = (gap <= 0) && (gap > -(1 << LQ_H1_FRAC));
    end
  endfunction

  wire [LQ_H1_W-1:0] set_h1 = ffe_set_f1[LQ_SET_H1_LSB+:LQ_H1_W];
  wire [LQ_OFFS_W-1:0] set_off = ffe_set_f1[LQ_SET_OFF_LSB+:LQ_OFFS_W];

  always @* begin
    if (ffe_valid_f1) begin
      assume (offset_exact(set_off[LQ_OFF_UP_ONCE*LQ_ADJ_W+:LQ_ADJ_W], set_h1, 1, 1));
      assume (offset_exact(set_off[LQ_OFF_DOWN_ONCE*LQ_ADJ_W+:LQ_ADJ_W], set_h1, 1, 0));
      assume (offset_exact(set_off[LQ_OFF_UP_THRICE*LQ_ADJ_W+:LQ_ADJ_W], set_h1, 3, 1));
      assume (offset_exact(set_off[LQ_OFF_DOWN_THRICE*LQ_ADJ_W+:LQ_ADJ_W], set_h1, 3, 0));
    end
  end

  // Outputs against the recursion
  always @* begin
    assert (dfe_valid_d4 == ref_valid);
    if (dfe_valid_d4) begin
      assert (dfe_dec_d4 == ref_dec);
      assert (dfe_prev_d4 == ref_prev);
      assert (dfe_tag_d4 == ref_tag);
      assert (dfe_yhat_d4 == ref_yhat);
    end
  end

  // Reachability: a carried 3, a carry across an idle gap, a carry after a reset under traffic
  reg word_out;
  reg gap_out;
  reg traffic;
  reg reset_hit;

  always @(posedge clk) begin
    if (!started) begin
      traffic   <= 1'b0;
      reset_hit <= 1'b0;
    end else begin
      traffic   <= traffic | dfe_valid_d4;
      reset_hit <= reset_hit | (traffic & !rst_n);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_out <= 1'b0;
      gap_out  <= 1'b0;
    end else begin
      word_out <= word_out | dfe_valid_d4;
      gap_out  <= gap_out | (word_out & !dfe_valid_d4);
    end
  end

  always @* begin
    cover (dfe_valid_d4 && dfe_prev_d4 == 2'd3);
    cover (dfe_valid_d4 && gap_out && dfe_prev_d4 != 2'd0);
    cover (dfe_valid_d4 && reset_hit && dfe_prev_d4 != 2'd0);
  end

  // Carry lemma, which makes the property inductive across long valid gaps
  always @* begin
    assert (u_dut.dfe_carry_d4 == ref_carry);
  end

endmodule
