// ============================================================================
// lq_tic_stats_sva.sv : Lorca-TIC window sums against the sampled words
// ============================================================================

module lq_tic_stats_sva #(
    parameter integer LANES   = 160,
    parameter integer SUBADCS = 16,
    parameter integer STAT_W  = 28
) (
    input logic                      clk,
    input logic                      eng_rst_n,
    input logic                      adc_valid,
    input logic [       LANES*7-1:0] adc_data,
    input logic                      seq_sample,
    input logic                      seq_last,
    input logic                      seq_discard,
    input logic [SUBADCS*STAT_W-1:0] stat_s1,
    input logic [SUBADCS*STAT_W-1:0] stat_s2,
    input logic [SUBADCS*STAT_W-1:0] stat_s3,
    input logic [SUBADCS*STAT_W-1:0] stat_fs,
    input logic                      stat_snap
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_tic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SW    = LQ_TIC_STAT_W;
  localparam integer BUS_W = SUBADCS * SW;
  localparam integer DELAY = LQ_TIC_SNAP_DELAY;

  // ---------------------------------------------------------------------------
  // Reference sums of the word at the port
  // ---------------------------------------------------------------------------
  logic [LQ_TIC_SAMPLE_W-1:0] tail;
  always_ff @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) tail <= '0;
    else if (adc_valid) tail <= adc_data[LANES*LQ_TIC_SAMPLE_W-1-:LQ_TIC_SAMPLE_W];
  end

  logic [BUS_W-1:0] word_s1;
  logic [BUS_W-1:0] word_s2;
  logic [BUS_W-1:0] word_s3;
  logic [BUS_W-1:0] word_fs;
  always_comb begin
    int x;
    int x_prev;
    int d;
    word_s1 = '0;
    word_s2 = '0;
    word_s3 = '0;
    word_fs = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      int sub;
      sub = lane % SUBADCS;
      x = int'($signed(adc_data[lane*LQ_TIC_SAMPLE_W+:LQ_TIC_SAMPLE_W]));
      x_prev = (lane == 0) ? int'($signed(tail)) :
          int'($signed(adc_data[(lane-1)*LQ_TIC_SAMPLE_W+:LQ_TIC_SAMPLE_W]));
      d = x - x_prev;
      word_s1[sub*SW+:SW] = word_s1[sub*SW+:SW] + SW'(x);
      word_s2[sub*SW+:SW] = word_s2[sub*SW+:SW] + SW'((x < 0) ? -x : x);
      word_s3[sub*SW+:SW] = word_s3[sub*SW+:SW] + SW'((d < 0) ? -d : d);
      word_fs[sub*SW+:SW] = word_fs[sub*SW+:SW] + SW'((x == -64 || x == 63) ? 1 : 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference window and snapshot
  // ---------------------------------------------------------------------------
  logic [BUS_W-1:0] open_s1, open_s2, open_s3, open_fs;
  logic [BUS_W-1:0] ref_s1, ref_s2, ref_s3, ref_fs;
  always_ff @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      {open_s1, open_s2, open_s3, open_fs} <= '0;
      {ref_s1, ref_s2, ref_s3, ref_fs}     <= '0;
    end else if (seq_discard) begin
      {open_s1, open_s2, open_s3, open_fs} <= '0;
    end else if (seq_sample) begin
      for (int k = 0; k < SUBADCS; k++) begin
        if (seq_last) begin
          ref_s1[k*SW+:SW]  <= open_s1[k*SW+:SW] + word_s1[k*SW+:SW];
          ref_s2[k*SW+:SW]  <= open_s2[k*SW+:SW] + word_s2[k*SW+:SW];
          ref_s3[k*SW+:SW]  <= open_s3[k*SW+:SW] + word_s3[k*SW+:SW];
          ref_fs[k*SW+:SW]  <= open_fs[k*SW+:SW] + word_fs[k*SW+:SW];
          open_s1[k*SW+:SW] <= '0;
          open_s2[k*SW+:SW] <= '0;
          open_s3[k*SW+:SW] <= '0;
          open_fs[k*SW+:SW] <= '0;
        end else begin
          open_s1[k*SW+:SW] <= open_s1[k*SW+:SW] + word_s1[k*SW+:SW];
          open_s2[k*SW+:SW] <= open_s2[k*SW+:SW] + word_s2[k*SW+:SW];
          open_s3[k*SW+:SW] <= open_s3[k*SW+:SW] + word_s3[k*SW+:SW];
          open_fs[k*SW+:SW] <= open_fs[k*SW+:SW] + word_fs[k*SW+:SW];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  a_snapshot_timing :
  assert property (@(posedge clk) disable iff (!eng_rst_n) seq_last |-> ##DELAY stat_snap)
  else $error("no snapshot %0d cycles after a window's last word", DELAY);

  a_snapshot_cause :
  assert property (@(posedge clk) disable iff (!eng_rst_n)
      stat_snap |-> $past(seq_last, DELAY))
  else $error("snapshot without a window's last word");

  a_snapshot_sums :
  assert property (@(posedge clk) disable iff (!eng_rst_n) stat_snap |->
      stat_s1 == ref_s1 && stat_s2 == ref_s2 && stat_s3 == ref_s3 && stat_fs == ref_fs)
  else $error("snapshot differs from the sums of the window's sampled words");

  a_snapshot_steady :
  assert property (@(posedge clk) disable iff (!eng_rst_n)
      !stat_snap && $past(eng_rst_n) |-> $stable({stat_s1, stat_s2, stat_s3, stat_fs}))
  else $error("snapshot changed outside a new window");

endmodule
