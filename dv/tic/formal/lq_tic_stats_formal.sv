// ============================================================================
// lq_tic_stats_formal.sv : window sums against sums of the sampled words
// ============================================================================

module lq_tic_stats_formal #(
    parameter integer LANES   = 8,
    parameter integer SUBADCS = 4
) (
    clk,
    adc_valid,
    adc_data,
    seq_sample,
    seq_last,
    seq_discard
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_tic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer DATA_W = LANES * LQ_TIC_SAMPLE_W;
  localparam integer BUS_W  = SUBADCS * LQ_TIC_STAT_W;
  localparam integer SW     = LQ_TIC_STAT_W;
  localparam integer DELAY  = LQ_TIC_SNAP_DELAY;
  // verilog_format: on

  input clk;
  input adc_valid;
  input [DATA_W-1:0] adc_data;
  input seq_sample;
  input seq_last;
  input seq_discard;

  // ==========================================================================
  // Reset and stream protocol
  // ==========================================================================
  // The engine leaves reset after the first cycle. A window's last word is
  // followed by the update time of the sequencer, so no word is sampled or
  // discarded within DELAY + 1 cycles of it.
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  wire eng_rst_n = ~init;

  reg accept_prev;
  reg [LQ_TIC_SAMPLE_W-1:0] tail;
  reg [DELAY:0] quiet;
  always @(posedge clk) begin
    if (init) begin
      accept_prev <= 1'b0;
      tail        <= {LQ_TIC_SAMPLE_W{1'b0}};
      quiet       <= {(DELAY + 1) {1'b0}};
    end else begin
      accept_prev <= adc_valid;
      if (adc_valid) tail <= adc_data[DATA_W-1-:LQ_TIC_SAMPLE_W];
      quiet <= {quiet[DELAY-1:0], seq_last};
    end
  end

  always @* begin
    if (init) assume (!seq_sample && !seq_discard);
    if (seq_sample) assume (adc_valid && accept_prev && !seq_discard && !(|quiet));
    if (seq_last) assume (seq_sample);
    if (seq_discard) assume (!(|quiet));
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  wire [BUS_W-1:0] stat_s1;
  wire [BUS_W-1:0] stat_s2;
  wire [BUS_W-1:0] stat_s3;
  wire [BUS_W-1:0] stat_fs;
  wire             stat_snap;

  lq_tic_stats #(
      .LANES  (LANES),
      .SUBADCS(SUBADCS)
  ) u_stats (
      .clk        (clk),
      .eng_rst_n  (eng_rst_n),
      .adc_valid  (adc_valid),
      .adc_data   (adc_data),
      .seq_sample (seq_sample),
      .seq_last   (seq_last),
      .seq_discard(seq_discard),
      .stat_s1    (stat_s1),
      .stat_s2    (stat_s2),
      .stat_s3    (stat_s3),
      .stat_fs    (stat_fs),
      .stat_snap  (stat_snap)
  );

  // ==========================================================================
  // Reference sums of the word at the port
  // ==========================================================================
  reg [BUS_W-1:0] word_s1;
  reg [BUS_W-1:0] word_s2;
  reg [BUS_W-1:0] word_s3;
  reg [BUS_W-1:0] word_fs;
  integer lane;
  integer sub;
  reg signed [LQ_TIC_SAMPLE_W:0] x;
  reg signed [LQ_TIC_SAMPLE_W:0] x_prev;
  reg signed [LQ_TIC_SAMPLE_W:0] d;
  reg [LQ_TIC_SAMPLE_W:0] x_abs;
  reg [LQ_TIC_SAMPLE_W:0] d_abs;
  always @* begin
    word_s1 = {BUS_W{1'b0}};
    word_s2 = {BUS_W{1'b0}};
    word_s3 = {BUS_W{1'b0}};
    word_fs = {BUS_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      sub = lane % SUBADCS;
      x = $signed(adc_data[lane*LQ_TIC_SAMPLE_W+:LQ_TIC_SAMPLE_W]);
      x_prev = (lane == 0) ? $signed(tail) :
          $signed(adc_data[(lane-1)*LQ_TIC_SAMPLE_W+:LQ_TIC_SAMPLE_W]);
      d = x - x_prev;
      x_abs = (x < 0) ? -x : x;
      d_abs = (d < 0) ? -d : d;
      word_s1[sub*SW+:SW] = word_s1[sub*SW+:SW] + {{(SW - LQ_TIC_SAMPLE_W - 1) {x[LQ_TIC_SAMPLE_W]}}, x};
      word_s2[sub*SW+:SW] = word_s2[sub*SW+:SW] + x_abs;
      word_s3[sub*SW+:SW] = word_s3[sub*SW+:SW] + d_abs;
      word_fs[sub*SW+:SW] = word_fs[sub*SW+:SW] + ((x == -64) || (x == 63));
    end
  end

  // ==========================================================================
  // Reference window and snapshot
  // ==========================================================================
  reg [BUS_W-1:0] open_s1;
  reg [BUS_W-1:0] open_s2;
  reg [BUS_W-1:0] open_s3;
  reg [BUS_W-1:0] open_fs;
  reg [BUS_W-1:0] ref_s1;
  reg [BUS_W-1:0] ref_s2;
  reg [BUS_W-1:0] ref_s3;
  reg [BUS_W-1:0] ref_fs;
  reg [DELAY-1:0] ref_snap;
  integer k;
  always @(posedge clk) begin
    if (init) begin
      open_s1  <= {BUS_W{1'b0}};
      open_s2  <= {BUS_W{1'b0}};
      open_s3  <= {BUS_W{1'b0}};
      open_fs  <= {BUS_W{1'b0}};
      ref_s1   <= {BUS_W{1'b0}};
      ref_s2   <= {BUS_W{1'b0}};
      ref_s3   <= {BUS_W{1'b0}};
      ref_fs   <= {BUS_W{1'b0}};
      ref_snap <= {DELAY{1'b0}};
    end else begin
      ref_snap <= {ref_snap[DELAY-2:0], seq_last};
      if (seq_discard) begin
        open_s1 <= {BUS_W{1'b0}};
        open_s2 <= {BUS_W{1'b0}};
        open_s3 <= {BUS_W{1'b0}};
        open_fs <= {BUS_W{1'b0}};
      end else if (seq_sample) begin
        for (k = 0; k < SUBADCS; k = k + 1) begin
          if (seq_last) begin
            open_s1[k*SW+:SW] <= {SW{1'b0}};
            open_s2[k*SW+:SW] <= {SW{1'b0}};
            open_s3[k*SW+:SW] <= {SW{1'b0}};
            open_fs[k*SW+:SW] <= {SW{1'b0}};
            ref_s1[k*SW+:SW]  <= open_s1[k*SW+:SW] + word_s1[k*SW+:SW];
            ref_s2[k*SW+:SW]  <= open_s2[k*SW+:SW] + word_s2[k*SW+:SW];
            ref_s3[k*SW+:SW]  <= open_s3[k*SW+:SW] + word_s3[k*SW+:SW];
            ref_fs[k*SW+:SW]  <= open_fs[k*SW+:SW] + word_fs[k*SW+:SW];
          end else begin
            open_s1[k*SW+:SW] <= open_s1[k*SW+:SW] + word_s1[k*SW+:SW];
            open_s2[k*SW+:SW] <= open_s2[k*SW+:SW] + word_s2[k*SW+:SW];
            open_s3[k*SW+:SW] <= open_s3[k*SW+:SW] + word_s3[k*SW+:SW];
            open_fs[k*SW+:SW] <= open_fs[k*SW+:SW] + word_fs[k*SW+:SW];
          end
        end
      end
    end
  end

  // The reference closes a window at its last word and the snapshot shows
  // it DELAY cycles later; in between the previous snapshot stays.
  reg [BUS_W-1:0] seen_s1;
  reg [BUS_W-1:0] seen_s2;
  reg [BUS_W-1:0] seen_s3;
  reg [BUS_W-1:0] seen_fs;
  always @(posedge clk) begin
    if (init) begin
      seen_s1 <= {BUS_W{1'b0}};
      seen_s2 <= {BUS_W{1'b0}};
      seen_s3 <= {BUS_W{1'b0}};
      seen_fs <= {BUS_W{1'b0}};
    end else if (ref_snap[DELAY-2]) begin
      seen_s1 <= ref_s1;
      seen_s2 <= ref_s2;
      seen_s3 <= ref_s3;
      seen_fs <= ref_fs;
    end
  end

  // ==========================================================================
  // Claims
  // ==========================================================================
  always @(posedge clk) begin
    if (!init) begin
      assert (stat_snap == ref_snap[DELAY-1]);
      assert (stat_s1 == seen_s1);
      assert (stat_s2 == seen_s2);
      assert (stat_s3 == seen_s3);
      assert (stat_fs == seen_fs);
    end
  end

endmodule
