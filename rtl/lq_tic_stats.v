// ============================================================================
// lq_tic_stats.v : per-sub-ADC window statistics and snapshot
// ============================================================================
module lq_tic_stats #(
    parameter integer LANES   = 160,
    parameter integer SUBADCS = 16
) (
    clk,
    eng_rst_n,
    adc_valid,
    adc_data,
    seq_sample,
    seq_last,
    seq_discard,
    stat_s1,
    stat_s2,
    stat_s3,
    stat_fs,
    stat_snap
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_tic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // Lanes of one sub-ADC are summed in groups of at most MAX_GROUP at T1 and
  // the group sums at T2. Every sum has the exact width of its range.
  // verilog_format: off
  localparam integer PER_SUB    = LQ_TIC_PER_SUB;
  localparam integer DATA_W     = LANES * LQ_TIC_SAMPLE_W;
  localparam integer BUS_W      = SUBADCS * LQ_TIC_STAT_W;
  localparam integer MAX_GROUP  = 8;
  localparam integer GROUPS     = (PER_SUB + MAX_GROUP - 1) / MAX_GROUP;
  localparam integer GROUP      = (PER_SUB + GROUPS - 1) / GROUPS;
  localparam integer FULL       = 1 << (LQ_TIC_SAMPLE_W - 1);
  localparam integer SPAN       = (1 << LQ_TIC_SAMPLE_W) - 1;
  localparam integer GROUP_S1_W = $clog2(FULL * GROUP) + 1;
  localparam integer GROUP_S2_W = $clog2(FULL * GROUP + 1);
  localparam integer GROUP_S3_W = $clog2(SPAN * GROUP + 1);
  localparam integer GROUP_FS_W = $clog2(GROUP + 1);
  localparam integer WORD_S1_W  = $clog2(FULL * PER_SUB) + 1;
  localparam integer WORD_S2_W  = $clog2(FULL * PER_SUB + 1);
  localparam integer WORD_S3_W  = $clog2(SPAN * PER_SUB + 1);
  localparam integer WORD_FS_W  = $clog2(PER_SUB + 1);
  localparam integer SUM_S1_W   = WORD_S1_W + LQ_TIC_WINDOW_MAX;
  localparam integer SUM_S2_W   = WORD_S2_W + LQ_TIC_WINDOW_MAX;
  localparam integer SUM_S3_W   = WORD_S3_W + LQ_TIC_WINDOW_MAX;
  localparam integer SUM_FS_W   = WORD_FS_W + LQ_TIC_WINDOW_MAX;
  // verilog_format: on

  localparam [LQ_TIC_SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(LQ_TIC_SAMPLE_W - 1) {1'b0}}};
  localparam [LQ_TIC_SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(LQ_TIC_SAMPLE_W - 1) {1'b1}}};

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire eng_rst_n;

  input wire adc_valid;
  input wire [DATA_W-1:0] adc_data;

  input wire seq_sample;
  input wire seq_last;
  input wire seq_discard;

  output wire [BUS_W-1:0] stat_s1;
  output wire [BUS_W-1:0] stat_s2;
  output wire [BUS_W-1:0] stat_s3;
  output wire [BUS_W-1:0] stat_fs;
  output reg stat_snap;

  // ==========================================================================
  // Stage control
  // ==========================================================================
  // A discard drops only the words younger than the newest last word in
  // flight. Older words belong to a window that has closed, and they must
  // still reach the snapshot.
  reg  stat_valid_i1;
  reg  stat_valid_l1;
  reg  stat_valid_t1;
  reg  stat_valid_t2;
  reg  stat_last_i1;
  reg  stat_last_l1;
  reg  stat_last_t1;
  reg  stat_last_t2;

  wire stat_closed_i1;
  wire stat_closed_l1;
  wire stat_closed_t1;
  wire stat_closed_t2;
  wire stat_drop_a1;
  wire stat_add_a1;
  wire stat_close_a1;

  // The open flag keeps a discard from loading sums that are already clear
  reg  stat_open;

  assign stat_closed_i1 = stat_valid_i1 && stat_last_i1;
  assign stat_closed_l1 = stat_closed_i1 || (stat_valid_l1 && stat_last_l1);
  assign stat_closed_t1 = stat_closed_l1 || (stat_valid_t1 && stat_last_t1);
  assign stat_closed_t2 = stat_closed_t1 || (stat_valid_t2 && stat_last_t2);

  assign stat_drop_a1   = seq_discard && !stat_closed_t2;
  assign stat_add_a1    = stat_valid_t2 && !stat_drop_a1;
  assign stat_close_a1  = stat_add_a1 && stat_last_t2;

  always @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      stat_valid_i1 <= 1'b0;
      stat_valid_l1 <= 1'b0;
      stat_valid_t1 <= 1'b0;
      stat_valid_t2 <= 1'b0;
    end else begin
      stat_valid_i1 <= seq_sample && !seq_discard;
      stat_valid_l1 <= stat_valid_i1 && !(seq_discard && !stat_closed_i1);
      stat_valid_t1 <= stat_valid_l1 && !(seq_discard && !stat_closed_l1);
      stat_valid_t2 <= stat_valid_t1 && !(seq_discard && !stat_closed_t1);
    end
  end

  always @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      stat_last_i1 <= 1'b0;
      stat_last_l1 <= 1'b0;
      stat_last_t1 <= 1'b0;
      stat_last_t2 <= 1'b0;
    end else begin
      if (seq_sample) begin
        stat_last_i1 <= seq_last;
      end
      if (stat_valid_i1) begin
        stat_last_l1 <= stat_last_i1;
      end
      if (stat_valid_l1) begin
        stat_last_t1 <= stat_last_l1;
      end
      if (stat_valid_t1) begin
        stat_last_t2 <= stat_last_t1;
      end
    end
  end

  // ==========================================================================
  // I1 : input register
  // ==========================================================================
  // The tail is the only register that loads on every accepted word, because
  // lane 0 of a sampled word needs the last sample of the word before it.
  reg [LQ_TIC_SAMPLE_W-1:0] stat_tail;
  reg [         DATA_W-1:0] stat_data_i1;
  reg [LQ_TIC_SAMPLE_W-1:0] stat_prev_i1;

  always @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      stat_tail <= {LQ_TIC_SAMPLE_W{1'b0}};
    end else if (adc_valid) begin
      stat_tail <= adc_data[DATA_W-1-:LQ_TIC_SAMPLE_W];
    end
  end

  always @(posedge clk) begin
    if (seq_sample) begin
      stat_data_i1 <= adc_data;
      stat_prev_i1 <= stat_tail;
    end
  end

  // ==========================================================================
  // L1 : neighbour differences
  // ==========================================================================
  // Only the sample and abs(x - x_prev) are registered per lane. abs(x) and
  // the full-scale flag follow from the sample ahead of the T1 adders, which
  // saves eight flip-flops per lane.
  wire [DATA_W+LQ_TIC_SAMPLE_W-1:0] stat_ext_i1;
  wire [                DATA_W-1:0] stat_diff_i1;
  reg  [                DATA_W-1:0] stat_sample_l1;
  reg  [                DATA_W-1:0] stat_diff_l1;

  assign stat_ext_i1 = {stat_data_i1, stat_prev_i1};

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [LQ_TIC_SAMPLE_W-1:0] sample;
      wire [LQ_TIC_SAMPLE_W-1:0] previous;
      wire [  LQ_TIC_SAMPLE_W:0] diff;

      assign sample = stat_ext_i1[(lane+1)*LQ_TIC_SAMPLE_W+:LQ_TIC_SAMPLE_W];
      assign previous = stat_ext_i1[lane*LQ_TIC_SAMPLE_W+:LQ_TIC_SAMPLE_W];
      assign diff = {sample[LQ_TIC_SAMPLE_W-1], sample} - {previous[LQ_TIC_SAMPLE_W-1], previous};

      // abs of -127 to +127 fits the sample width without a sign
      assign stat_diff_i1[lane*LQ_TIC_DIFF_W+:LQ_TIC_DIFF_W] = diff[LQ_TIC_SAMPLE_W] ?
          -diff[LQ_TIC_DIFF_W-1:0] : diff[LQ_TIC_DIFF_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    if (stat_valid_i1) begin
      stat_sample_l1 <= stat_data_i1;
      stat_diff_l1   <= stat_diff_i1;
    end
  end

  // ==========================================================================
  // T1, T2 : sum trees and A1 : window sums
  // ==========================================================================
  genvar sub;
  genvar group;
  genvar member;
  generate
    for (sub = 0; sub < SUBADCS; sub = sub + 1) begin : g_sub
      wire [GROUPS*GROUP_S1_W-1:0] group_s1;
      wire [GROUPS*GROUP_S2_W-1:0] group_s2;
      wire [GROUPS*GROUP_S3_W-1:0] group_s3;
      wire [GROUPS*GROUP_FS_W-1:0] group_fs;

      reg  [GROUPS*GROUP_S1_W-1:0] stat_s1_t1;
      reg  [GROUPS*GROUP_S2_W-1:0] stat_s2_t1;
      reg  [GROUPS*GROUP_S3_W-1:0] stat_s3_t1;
      reg  [GROUPS*GROUP_FS_W-1:0] stat_fs_t1;

      // Group sums
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        localparam integer FIRST = group * GROUP;
        localparam integer COUNT = (PER_SUB - FIRST < GROUP) ? PER_SUB - FIRST : GROUP;

        wire [COUNT*GROUP_S1_W-1:0] terms_s1;
        wire [COUNT*GROUP_S2_W-1:0] terms_s2;
        wire [COUNT*GROUP_S3_W-1:0] terms_s3;
        wire [COUNT*GROUP_FS_W-1:0] terms_fs;

        for (member = 0; member < COUNT; member = member + 1) begin : g_member
          localparam integer LANE = (FIRST + member) * SUBADCS + sub;

          wire signed [LQ_TIC_SAMPLE_W-1:0] sample;
          wire        [   LQ_TIC_ABS_W-1:0] magnitude;
          wire        [  LQ_TIC_DIFF_W-1:0] diff;
          wire                              full;

          assign sample = stat_sample_l1[LANE*LQ_TIC_SAMPLE_W+:LQ_TIC_SAMPLE_W];
          assign diff = stat_diff_l1[LANE*LQ_TIC_DIFF_W+:LQ_TIC_DIFF_W];
          assign magnitude = sample[LQ_TIC_SAMPLE_W-1] ? -sample : sample;
          assign full = (sample == SAMPLE_MIN) || (sample == SAMPLE_MAX);

          assign terms_s1[member*GROUP_S1_W+:GROUP_S1_W] = {
            {(GROUP_S1_W - LQ_TIC_SAMPLE_W) {sample[LQ_TIC_SAMPLE_W-1]}}, sample
          };
          assign terms_s2[member*GROUP_S2_W+:GROUP_S2_W] = {
            {(GROUP_S2_W - LQ_TIC_ABS_W) {1'b0}}, magnitude
          };
          assign terms_s3[member*GROUP_S3_W+:GROUP_S3_W] = {
            {(GROUP_S3_W - LQ_TIC_DIFF_W) {1'b0}}, diff
          };
          assign terms_fs[member*GROUP_FS_W+:GROUP_FS_W] = {{(GROUP_FS_W - 1) {1'b0}}, full};
        end

        lq_adapt_sum #(
            .TERMS(COUNT),
            .WIDTH(GROUP_S1_W)
        ) u_sum_s1 (
            .adp_terms(terms_s1),
            .adp_total(group_s1[group*GROUP_S1_W+:GROUP_S1_W])
        );

        lq_adapt_sum #(
            .TERMS(COUNT),
            .WIDTH(GROUP_S2_W)
        ) u_sum_s2 (
            .adp_terms(terms_s2),
            .adp_total(group_s2[group*GROUP_S2_W+:GROUP_S2_W])
        );

        lq_adapt_sum #(
            .TERMS(COUNT),
            .WIDTH(GROUP_S3_W)
        ) u_sum_s3 (
            .adp_terms(terms_s3),
            .adp_total(group_s3[group*GROUP_S3_W+:GROUP_S3_W])
        );

        lq_adapt_sum #(
            .TERMS(COUNT),
            .WIDTH(GROUP_FS_W)
        ) u_sum_fs (
            .adp_terms(terms_fs),
            .adp_total(group_fs[group*GROUP_FS_W+:GROUP_FS_W])
        );
      end

      always @(posedge clk) begin
        if (stat_valid_l1) begin
          stat_s1_t1 <= group_s1;
          stat_s2_t1 <= group_s2;
          stat_s3_t1 <= group_s3;
          stat_fs_t1 <= group_fs;
        end
      end

      // Word sums
      wire [WORD_S1_W-1:0] word_s1;
      wire [WORD_S2_W-1:0] word_s2;
      wire [WORD_S3_W-1:0] word_s3;
      wire [WORD_FS_W-1:0] word_fs;

      reg  [WORD_S1_W-1:0] stat_s1_t2;
      reg  [WORD_S2_W-1:0] stat_s2_t2;
      reg  [WORD_S3_W-1:0] stat_s3_t2;
      reg  [WORD_FS_W-1:0] stat_fs_t2;

      if (GROUPS > 1) begin : g_tree
        wire [GROUPS*WORD_S1_W-1:0] parts_s1;
        wire [GROUPS*WORD_S2_W-1:0] parts_s2;
        wire [GROUPS*WORD_S3_W-1:0] parts_s3;
        wire [GROUPS*WORD_FS_W-1:0] parts_fs;

        for (group = 0; group < GROUPS; group = group + 1) begin : g_part
          wire [GROUP_S1_W-1:0] part_s1 = stat_s1_t1[group*GROUP_S1_W+:GROUP_S1_W];

          assign parts_s1[group*WORD_S1_W+:WORD_S1_W] = {
            {(WORD_S1_W - GROUP_S1_W) {part_s1[GROUP_S1_W-1]}}, part_s1
          };
          assign parts_s2[group*WORD_S2_W+:WORD_S2_W] = {
            {(WORD_S2_W - GROUP_S2_W) {1'b0}}, stat_s2_t1[group*GROUP_S2_W+:GROUP_S2_W]
          };
          assign parts_s3[group*WORD_S3_W+:WORD_S3_W] = {
            {(WORD_S3_W - GROUP_S3_W) {1'b0}}, stat_s3_t1[group*GROUP_S3_W+:GROUP_S3_W]
          };
          assign parts_fs[group*WORD_FS_W+:WORD_FS_W] = {
            {(WORD_FS_W - GROUP_FS_W) {1'b0}}, stat_fs_t1[group*GROUP_FS_W+:GROUP_FS_W]
          };
        end

        lq_adapt_sum #(
            .TERMS(GROUPS),
            .WIDTH(WORD_S1_W)
        ) u_word_s1 (
            .adp_terms(parts_s1),
            .adp_total(word_s1)
        );

        lq_adapt_sum #(
            .TERMS(GROUPS),
            .WIDTH(WORD_S2_W)
        ) u_word_s2 (
            .adp_terms(parts_s2),
            .adp_total(word_s2)
        );

        lq_adapt_sum #(
            .TERMS(GROUPS),
            .WIDTH(WORD_S3_W)
        ) u_word_s3 (
            .adp_terms(parts_s3),
            .adp_total(word_s3)
        );

        lq_adapt_sum #(
            .TERMS(GROUPS),
            .WIDTH(WORD_FS_W)
        ) u_word_fs (
            .adp_terms(parts_fs),
            .adp_total(word_fs)
        );
      end else begin : g_single
        // One group already holds the word sum
        assign word_s1 = stat_s1_t1;
        assign word_s2 = stat_s2_t1;
        assign word_s3 = stat_s3_t1;
        assign word_fs = stat_fs_t1;
      end

      always @(posedge clk) begin
        if (stat_valid_t1) begin
          stat_s1_t2 <= word_s1;
          stat_s2_t2 <= word_s2;
          stat_s3_t2 <= word_s3;
          stat_fs_t2 <= word_fs;
        end
      end

      // Window sums and snapshot
      reg  [SUM_S1_W-1:0] stat_sum_s1;
      reg  [SUM_S2_W-1:0] stat_sum_s2;
      reg  [SUM_S3_W-1:0] stat_sum_s3;
      reg  [SUM_FS_W-1:0] stat_sum_fs;
      reg  [SUM_S1_W-1:0] stat_snap_s1;
      reg  [SUM_S2_W-1:0] stat_snap_s2;
      reg  [SUM_S3_W-1:0] stat_snap_s3;
      reg  [SUM_FS_W-1:0] stat_snap_fs;
      wire [SUM_S1_W-1:0] next_s1;
      wire [SUM_S2_W-1:0] next_s2;
      wire [SUM_S3_W-1:0] next_s3;
      wire [SUM_FS_W-1:0] next_fs;

      assign next_s1 = stat_sum_s1 + {{LQ_TIC_WINDOW_MAX{stat_s1_t2[WORD_S1_W-1]}}, stat_s1_t2};
      assign next_s2 = stat_sum_s2 + {{LQ_TIC_WINDOW_MAX{1'b0}}, stat_s2_t2};
      assign next_s3 = stat_sum_s3 + {{LQ_TIC_WINDOW_MAX{1'b0}}, stat_s3_t2};
      assign next_fs = stat_sum_fs + {{LQ_TIC_WINDOW_MAX{1'b0}}, stat_fs_t2};

      always @(posedge clk or negedge eng_rst_n) begin
        if (!eng_rst_n) begin
          stat_sum_s1 <= {SUM_S1_W{1'b0}};
          stat_sum_s2 <= {SUM_S2_W{1'b0}};
          stat_sum_s3 <= {SUM_S3_W{1'b0}};
          stat_sum_fs <= {SUM_FS_W{1'b0}};
        end else if (stat_close_a1 || (stat_drop_a1 && stat_open)) begin
          stat_sum_s1 <= {SUM_S1_W{1'b0}};
          stat_sum_s2 <= {SUM_S2_W{1'b0}};
          stat_sum_s3 <= {SUM_S3_W{1'b0}};
          stat_sum_fs <= {SUM_FS_W{1'b0}};
        end else if (stat_add_a1) begin
          stat_sum_s1 <= next_s1;
          stat_sum_s2 <= next_s2;
          stat_sum_s3 <= next_s3;
          stat_sum_fs <= next_fs;
        end
      end

      always @(posedge clk or negedge eng_rst_n) begin
        if (!eng_rst_n) begin
          stat_snap_s1 <= {SUM_S1_W{1'b0}};
          stat_snap_s2 <= {SUM_S2_W{1'b0}};
          stat_snap_s3 <= {SUM_S3_W{1'b0}};
          stat_snap_fs <= {SUM_FS_W{1'b0}};
        end else if (stat_close_a1) begin
          stat_snap_s1 <= next_s1;
          stat_snap_s2 <= next_s2;
          stat_snap_s3 <= next_s3;
          stat_snap_fs <= next_fs;
        end
      end

      assign stat_s1[sub*LQ_TIC_STAT_W+:LQ_TIC_STAT_W] = {
        {(LQ_TIC_STAT_W - SUM_S1_W) {stat_snap_s1[SUM_S1_W-1]}}, stat_snap_s1
      };
      assign stat_s2[sub*LQ_TIC_STAT_W+:LQ_TIC_STAT_W] = {
        {(LQ_TIC_STAT_W - SUM_S2_W) {1'b0}}, stat_snap_s2
      };
      assign stat_s3[sub*LQ_TIC_STAT_W+:LQ_TIC_STAT_W] = {
        {(LQ_TIC_STAT_W - SUM_S3_W) {1'b0}}, stat_snap_s3
      };
      assign stat_fs[sub*LQ_TIC_STAT_W+:LQ_TIC_STAT_W] = {
        {(LQ_TIC_STAT_W - SUM_FS_W) {1'b0}}, stat_snap_fs
      };
    end
  endgenerate

  // ==========================================================================
  // A1 : window state
  // ==========================================================================
  always @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      stat_open <= 1'b0;
      stat_snap <= 1'b0;
    end else begin
      if (stat_close_a1 || stat_drop_a1) begin
        stat_open <= 1'b0;
      end else if (stat_add_a1) begin
        stat_open <= 1'b1;
      end
      stat_snap <= stat_close_a1;
    end
  end

endmodule
