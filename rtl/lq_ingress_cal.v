// ============================================================================
// lq_ingress_cal.v : sub-ADC offset trims and mean calibration
// ============================================================================

module lq_ingress_cal #(
    parameter integer LANES = 160
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               ing_valid_i2,
    input  wire [LANES*7-1:0] ing_data_i2,
    input  wire [        3:0] ing_phase_i2,
    input  wire [       23:0] cfg_cal_words,
    input  wire [        3:0] cfg_cal_shift,
    input  wire [        3:0] reg_trim_wr,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bit 7 of every byte is reserved in the TRIM registers
    input  wire [       31:0] reg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire               reg_cal_start,
    output wire [      111:0] ing_trim,
    output reg                ing_cal_busy,
    output reg                ing_cal_done,
    output reg  [        8:0] ing_cal_ampl,
    output reg                ing_cal_ampl_valid,
    output reg                ing_cal_seed
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer DEPTH      = (LANES + LQ_SUBADC - 1) / LQ_SUBADC;
  localparam integer LEVELS     = $clog2(DEPTH);
  localparam integer SLOTS      = 1 << LEVELS;
  localparam integer SUM_W      = LQ_ADC_W + LEVELS;
  localparam integer COUNT_W    = $clog2(DEPTH + 1);
  localparam integer BLOCK_MAX  = (1 << LQ_CAL_SHIFT_MAX) + DEPTH - 1;
  localparam integer BLOCK_W    = $clog2(BLOCK_MAX + 1);
  localparam integer ACC_W      = $clog2(BLOCK_MAX * (1 << (LQ_ADC_W - 1))) + 1;
  localparam integer CORR_W     = LQ_TRIM_W + 1;
  localparam integer NEXT_W     = LQ_TRIM_W + 2;
  localparam integer DEPTH_LESS = DEPTH - 1;
  localparam integer FULL_LANES = LANES - DEPTH_LESS * LQ_SUBADC;
  localparam integer DEAD_W     = ACC_W + 2;
  localparam integer AMPL_LVLS  = $clog2(LQ_AMPL_LANES);
  localparam integer MAG_W      = LQ_ADC_W;
  localparam integer MAG_SUM_W  = MAG_W + AMPL_LVLS;
  localparam integer AMPL_ACC_W = MAG_SUM_W + LQ_AMPL_WORDS_W;
  localparam integer AMPL_FRAC  = AMPL_ACC_W - LQ_CAL_AMPL_W;

  localparam [COUNT_W-1:0]     FILL_FULL     = DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0]     FILL_SHORT    = DEPTH_LESS[COUNT_W-1:0];
  localparam [LQ_SUBADC_W:0]   FULL_RESIDUES = FULL_LANES[LQ_SUBADC_W:0];
  localparam [CORR_W-1:0]      CORR_MAX      = 8'sd127;
  localparam [CORR_W-1:0]      CORR_MIN      = -8'sd128;
  localparam [LQ_TRIM_W-1:0]   TRIM_MAX      = 7'sd63;
  localparam [LQ_TRIM_W-1:0]   TRIM_MIN      = -7'sd64;
  localparam [DEAD_W-1:0]      DEAD_BASE     = 3;
  localparam [AMPL_ACC_W-1:0]  AMPL_HALF     = {{LQ_CAL_AMPL_W{1'b0}}, 1'b1, {(AMPL_FRAC - 1) {1'b0}}};
  // verilog_format: on

  // ===========================================================================
  // I3 sums per lane residue
  // ===========================================================================
  // Lanes with equal index modulo 16 always share a sub-ADC within one word,
  // so the samples are summed per residue and rotated to sub-ADCs afterwards.
  // The sum is a balanced tree, halved in place level by level.
  reg     [    SLOTS*SUM_W-1:0] cal_tree;
  reg     [LQ_SUBADC*SUM_W-1:0] cal_sum_comb;
  integer                       r;
  integer                       j;
  integer                       n;
  integer                       v;
  integer                       i;

  always @* begin
    for (r = 0; r < LQ_SUBADC; r = r + 1) begin
      cal_tree = {(SLOTS * SUM_W) {1'b0}};
      for (j = 0; r + j * LQ_SUBADC < LANES; j = j + 1) begin
        n = r + j * LQ_SUBADC;
        cal_tree[j*SUM_W+:SUM_W] = {
          {(SUM_W - LQ_ADC_W + 1) {ing_data_i2[LQ_ADC_W*n+LQ_ADC_W-1]}},
          ing_data_i2[LQ_ADC_W*n+:LQ_ADC_W-1]
        };
      end
      for (v = SLOTS / 2; v > 0; v = v / 2) begin
        for (i = 0; i < v; i = i + 1) begin
          cal_tree[i*SUM_W+:SUM_W] = cal_tree[2*i*SUM_W+:SUM_W] + cal_tree[(2*i+1)*SUM_W+:SUM_W];
        end
      end
      cal_sum_comb[r*SUM_W+:SUM_W] = cal_tree[SUM_W-1:0];
    end
  end

  // ===========================================================================
  // I3 magnitude sum of lanes 0 to 15
  // ===========================================================================
  // A magnitude of 64 fits the 7-bit unsigned result of the negation.
  reg     [LQ_AMPL_LANES*MAG_SUM_W-1:0] ampl_tree;
  reg     [                  MAG_W-1:0] ampl_sample;
  reg     [                  MAG_W-1:0] ampl_mag;
  integer                               lane;
  integer                               span;
  integer                               node;

  always @* begin
    ampl_tree = {(LQ_AMPL_LANES * MAG_SUM_W) {1'b0}};
    for (lane = 0; lane < LQ_AMPL_LANES; lane = lane + 1) begin
      ampl_sample                          = ing_data_i2[LQ_ADC_W*lane+:LQ_ADC_W];
      ampl_mag                             = ampl_sample[MAG_W-1] ? -ampl_sample : ampl_sample;
      ampl_tree[lane*MAG_SUM_W+:MAG_SUM_W] = {{AMPL_LVLS{1'b0}}, ampl_mag};
    end
    for (span = LQ_AMPL_LANES / 2; span > 0; span = span / 2) begin
      for (node = 0; node < span; node = node + 1) begin
        ampl_tree[node*MAG_SUM_W+:MAG_SUM_W] = ampl_tree[2*node*MAG_SUM_W+:MAG_SUM_W] +
            ampl_tree[(2*node+1)*MAG_SUM_W+:MAG_SUM_W];
      end
    end
  end

  reg                       cal_valid_i3;
  reg                       cal_valid_i4;
  reg [LQ_SUBADC*SUM_W-1:0] cal_sum_i3;
  reg [    LQ_SUBADC_W-1:0] cal_phase_i3;
  reg [      MAG_SUM_W-1:0] ampl_sum_i3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_valid_i3 <= 1'b0;
      cal_valid_i4 <= 1'b0;
    end else begin
      cal_valid_i3 <= ing_valid_i2;
      cal_valid_i4 <= cal_valid_i3;
    end
  end

  always @(posedge clk) begin
    if (ing_valid_i2) begin
      cal_sum_i3   <= cal_sum_comb;
      cal_phase_i3 <= ing_phase_i2;
      ampl_sum_i3  <= ampl_tree[MAG_SUM_W-1:0];
    end
  end

  // ===========================================================================
  // Run control
  // ===========================================================================
  // The run counts words in I4. A word is accumulated a cycle earlier, in I3,
  // when it will be counted, so that the trim update of a block closed by the
  // last word lands before busy falls. The word in I3 when a run of zero words
  // starts is accumulated too, and its block is dropped at the trim update.
  reg  [LQ_CAL_WORDS_W-1:0] cal_left;
  wire                      cal_begin = reg_cal_start & ~ing_cal_busy;
  wire                      cal_word = ing_cal_busy & cal_valid_i4;
  wire                      cal_none = cal_left == {LQ_CAL_WORDS_W{1'b0}};
  wire                      cal_one = cal_left == {{(LQ_CAL_WORDS_W - 1) {1'b0}}, 1'b1};
  wire                      cal_finish = ing_cal_busy & (cal_none | (cal_word & cal_one));
  wire                      cal_take = cal_valid_i3 & (cal_begin | (ing_cal_busy & ~cal_finish));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_cal_busy <= 1'b0;
      ing_cal_done <= 1'b0;
      cal_left     <= {LQ_CAL_WORDS_W{1'b0}};
    end else begin
      ing_cal_done <= cal_finish;
      if (cal_begin) begin
        ing_cal_busy <= 1'b1;
        cal_left     <= cfg_cal_words;
      end else begin
        if (cal_finish) begin
          ing_cal_busy <= 1'b0;
        end
        if (cal_word) begin
          cal_left <= cal_left - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Block length
  // ===========================================================================
  // A run keeps the CAL_SHIFT of its start. The word taken in the start cycle
  // is judged with the register value itself.
  reg  [LQ_CAL_SHIFT_W-1:0] cal_shift;
  reg  [       BLOCK_W-1:0] cal_block_mask;
  reg  [        DEAD_W-1:0] cal_dead_limit;
  wire [       BLOCK_W-1:0] cal_mask_cfg = {BLOCK_W{1'b1}} << cfg_cal_shift;
  wire [       BLOCK_W-1:0] cal_mask = ing_cal_busy ? cal_block_mask : cal_mask_cfg;

  always @(posedge clk) begin
    if (~ing_cal_busy) begin
      cal_shift      <= cfg_cal_shift;
      cal_block_mask <= cal_mask_cfg;
      cal_dead_limit <= DEAD_BASE << cfg_cal_shift;
    end
  end

  // ===========================================================================
  // Rotation, accumulators and sample counts
  // ===========================================================================
  // A block that closed with the previous word keeps its sum in the
  // accumulator for the trim update, so the next word starts from zero. The
  // accumulators are cleared in every idle cycle.
  reg     [  LQ_SUBADC*ACC_W-1:0] cal_acc;
  reg     [LQ_SUBADC*BLOCK_W-1:0] cal_count;
  reg     [        LQ_SUBADC-1:0] cal_close;
  reg     [  LQ_SUBADC*ACC_W-1:0] cal_acc_next;
  reg     [LQ_SUBADC*BLOCK_W-1:0] cal_count_next;
  reg     [        LQ_SUBADC-1:0] cal_end;
  reg     [      LQ_SUBADC_W-1:0] cal_residue;
  reg     [            SUM_W-1:0] cal_sum_one;
  reg     [          COUNT_W-1:0] cal_fill;
  reg                             cal_fresh;
  reg     [            ACC_W-1:0] cal_acc_base;
  reg     [          BLOCK_W-1:0] cal_count_base;
  reg     [          BLOCK_W-1:0] cal_count_sum;
  integer                         k;

  always @* begin
    for (k = 0; k < LQ_SUBADC; k = k + 1) begin
      cal_residue    = k[LQ_SUBADC_W-1:0] - cal_phase_i3;
      cal_sum_one    = cal_sum_i3[cal_residue*SUM_W+:SUM_W];
      cal_fill       = ({1'b0, cal_residue} < FULL_RESIDUES) ? FILL_FULL : FILL_SHORT;
      cal_fresh      = ~ing_cal_busy | cal_close[k];
      cal_acc_base   = cal_fresh ? {ACC_W{1'b0}} : cal_acc[k*ACC_W+:ACC_W];
      cal_count_base = cal_fresh ? {BLOCK_W{1'b0}} : cal_count[k*BLOCK_W+:BLOCK_W];
      cal_count_sum  = cal_count_base + {{(BLOCK_W - COUNT_W) {1'b0}}, cal_fill};
      cal_end[k]     = |(cal_count_sum & cal_mask);

      if (cal_take) begin
        cal_acc_next[k*ACC_W+:ACC_W] = cal_acc_base +
            {{(ACC_W - SUM_W + 1) {cal_sum_one[SUM_W-1]}}, cal_sum_one[SUM_W-2:0]};
        cal_count_next[k*BLOCK_W+:BLOCK_W] = cal_count_sum;
      end else begin
        cal_acc_next[k*ACC_W+:ACC_W]       = cal_acc_base;
        cal_count_next[k*BLOCK_W+:BLOCK_W] = cal_count_base;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_close <= {LQ_SUBADC{1'b0}};
    end else begin
      cal_close <= {LQ_SUBADC{cal_take}} & cal_end;
    end
  end

  always @(posedge clk) begin
    if (~ing_cal_busy | cal_take | (|cal_close)) begin
      cal_acc   <= cal_acc_next;
      cal_count <= cal_count_next;
    end
  end

  // ===========================================================================
  // Amplitude
  // ===========================================================================
  // The sum starts at half an output LSB, so the copy to CAL_AMPL rounds
  // without an adder. The start of a run and a closed window clear the sum
  // and the word count even when no word is taken in that cycle.
  reg  [LQ_AMPL_WORDS_W-1:0] ampl_words;
  reg  [     AMPL_ACC_W-1:0] ampl_acc;
  reg                        ampl_close;
  reg                        ampl_wrote;

  wire [LQ_AMPL_WORDS_W-1:0] ampl_words_base = cal_begin ? {LQ_AMPL_WORDS_W{1'b0}} : ampl_words;
  wire                       ampl_last = &ampl_words_base;
  wire [     AMPL_ACC_W-1:0] ampl_acc_base = (cal_begin | ampl_close) ? AMPL_HALF : ampl_acc;
  wire [      MAG_SUM_W-1:0] ampl_word = cal_take ? ampl_sum_i3 : {MAG_SUM_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ampl_words <= {LQ_AMPL_WORDS_W{1'b0}};
      ampl_close <= 1'b0;
    end else begin
      ampl_close <= cal_take & ampl_last;
      if (cal_take | cal_begin) begin
        ampl_words <= ampl_words_base + {{(LQ_AMPL_WORDS_W - 1) {1'b0}}, cal_take};
      end
    end
  end

  always @(posedge clk) begin
    if (cal_take | cal_begin | ampl_close) begin
      ampl_acc <= ampl_acc_base + {{(AMPL_ACC_W - MAG_SUM_W) {1'b0}}, ampl_word};
    end
  end

  // The seed strobe marks the first idle cycle after a run that wrote CAL_AMPL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_cal_ampl       <= {LQ_CAL_AMPL_W{1'b0}};
      ing_cal_ampl_valid <= 1'b0;
      ampl_wrote         <= 1'b0;
      ing_cal_seed       <= 1'b0;
    end else begin
      ing_cal_seed <= cal_finish & (ampl_wrote | ampl_close);
      if (ampl_close) begin
        ing_cal_ampl       <= ampl_acc[AMPL_ACC_W-1-:LQ_CAL_AMPL_W];
        ing_cal_ampl_valid <= 1'b1;
      end
      if (cal_begin) begin
        ampl_wrote <= 1'b0;
      end else if (ampl_close) begin
        ampl_wrote <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Trims
  // ===========================================================================
  // The block sum is shifted with one extra low bit, which holds bit
  // CAL_SHIFT - 1 of the sum and so rounds half up through the carry input
  // of the trim adder. The quotient is clamped to 8 bits first, which keeps
  // the adder narrow and still saturates the trim correctly. A block with
  // 4 abs(a) < 3 x 2^CAL_SHIFT leaves its trim alone, tested as two signed
  // compares of 4a against a limit set at the start of the run.
  reg        [LQ_SUBADC*LQ_TRIM_W-1:0] cal_trim;
  reg        [LQ_SUBADC*LQ_TRIM_W-1:0] cal_trim_next;
  reg signed [                ACC_W:0] cal_scaled;
  reg        [              ACC_W-1:0] cal_quot;
  reg        [             CORR_W-1:0] cal_corr;
  reg        [             NEXT_W-1:0] cal_trim_sum;
  reg        [          LQ_TRIM_W-1:0] cal_trim_one;
  reg                                  cal_high;
  reg                                  cal_low;
  reg                                  cal_over;
  reg                                  cal_dead;
  reg signed [             DEAD_W-1:0] cal_times4;
  integer                              u;

  always @* begin
    for (u = 0; u < LQ_SUBADC; u = u + 1) begin
      cal_scaled = $signed({cal_acc[u*ACC_W+:ACC_W], 1'b0}) >>> cal_shift;
      cal_quot = cal_scaled[ACC_W:1];
      cal_high = ~cal_quot[ACC_W-1] & (|cal_quot[ACC_W-2:CORR_W-1]);
      cal_low = cal_quot[ACC_W-1] & ~(&cal_quot[ACC_W-2:CORR_W-1]);
      cal_corr = cal_high ? CORR_MAX : cal_low ? CORR_MIN : cal_quot[CORR_W-1:0];
      cal_trim_one = cal_trim[u*LQ_TRIM_W+:LQ_TRIM_W];
      cal_trim_sum = {{(NEXT_W - LQ_TRIM_W) {cal_trim_one[LQ_TRIM_W-1]}}, cal_trim_one} +
          {cal_corr[CORR_W-1], cal_corr} + {{(NEXT_W - 1) {1'b0}}, cal_scaled[0]};
      cal_over     = cal_trim_sum[NEXT_W-1] ? ~&cal_trim_sum[NEXT_W-2:LQ_TRIM_W-1] :
          |cal_trim_sum[NEXT_W-2:LQ_TRIM_W-1];
      cal_times4 = {cal_acc[u*ACC_W+:ACC_W], 2'b00};
      cal_dead = (cal_times4 < $signed(cal_dead_limit)) & (cal_times4 > -$signed(cal_dead_limit));

      if (reg_trim_wr[u/4] & ~ing_cal_busy) begin
        cal_trim_next[u*LQ_TRIM_W+:LQ_TRIM_W] = reg_wdata[(u%4)*8+:LQ_TRIM_W];
      end else if (cal_close[u] & ~cal_none & ~cal_dead & cal_over) begin
        cal_trim_next[u*LQ_TRIM_W+:LQ_TRIM_W] = cal_trim_sum[NEXT_W-1] ? TRIM_MIN : TRIM_MAX;
      end else if (cal_close[u] & ~cal_none & ~cal_dead) begin
        cal_trim_next[u*LQ_TRIM_W+:LQ_TRIM_W] = cal_trim_sum[LQ_TRIM_W-1:0];
      end else begin
        cal_trim_next[u*LQ_TRIM_W+:LQ_TRIM_W] = cal_trim_one;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_trim <= {(LQ_SUBADC * LQ_TRIM_W) {1'b0}};
    end else begin
      cal_trim <= cal_trim_next;
    end
  end

  assign ing_trim = cal_trim;

endmodule
