// ============================================================================
// lq_ingress_cal.v : sub-ADC offset trims and sign calibration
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
    output reg                ing_cal_done
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer DEPTH     = (LANES + LQ_SUBADC - 1) / LQ_SUBADC;
  localparam integer STEP_W    = $clog2(DEPTH + 1) + 1;
  localparam integer ACC_W     = 16;
  localparam integer NEXT_W    = ACC_W + 1;
  localparam [LQ_TRIM_W-1:0] TRIM_MAX = 7'sd63;
  localparam [LQ_TRIM_W-1:0] TRIM_MIN = -7'sd64;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Sign sums per lane residue, I3
  // ---------------------------------------------------------------------------
  // Lanes with equal index modulo 16 always share a sub-ADC within one word,
  // so the sums are formed per residue and rotated to sub-ADCs afterwards.
  reg     [LQ_SUBADC*STEP_W-1:0] cal_sum_comb;
  reg     [          STEP_W-1:0] cal_sum_one;
  reg     [          STEP_W-1:0] cal_sign;
  integer                        r;
  integer                        n;

  always @* begin
    for (r = 0; r < LQ_SUBADC; r = r + 1) begin
      cal_sum_one = {STEP_W{1'b0}};
      for (n = r; n < LANES; n = n + LQ_SUBADC) begin
        if (ing_data_i2[LQ_ADC_W*n+LQ_ADC_W-1]) begin
          cal_sign = {STEP_W{1'b1}};
        end else if (ing_data_i2[LQ_ADC_W*n+:LQ_ADC_W] != {LQ_ADC_W{1'b0}}) begin
          cal_sign = {{(STEP_W - 1) {1'b0}}, 1'b1};
        end else begin
          cal_sign = {STEP_W{1'b0}};
        end
        cal_sum_one = cal_sum_one + cal_sign;
      end
      cal_sum_comb[r*STEP_W+:STEP_W] = cal_sum_one;
    end
  end

  reg                        cal_valid_i3;
  reg [LQ_SUBADC*STEP_W-1:0] cal_sum_i3;
  reg [     LQ_SUBADC_W-1:0] cal_phase_i3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_valid_i3 <= 1'b0;
      cal_sum_i3   <= {(LQ_SUBADC * STEP_W) {1'b0}};
      cal_phase_i3 <= {LQ_SUBADC_W{1'b0}};
    end else begin
      cal_valid_i3 <= ing_valid_i2;
      if (ing_valid_i2) begin
        cal_sum_i3   <= cal_sum_comb;
        cal_phase_i3 <= ing_phase_i2;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rotation to sub-ADCs, I4
  // ---------------------------------------------------------------------------
  reg                            cal_valid_i4;
  reg     [LQ_SUBADC*STEP_W-1:0] cal_step_i4;
  reg     [LQ_SUBADC*STEP_W-1:0] cal_step_comb;
  reg     [     LQ_SUBADC_W-1:0] cal_residue;
  integer                        k;

  always @* begin
    for (k = 0; k < LQ_SUBADC; k = k + 1) begin
      cal_residue                     = k[LQ_SUBADC_W-1:0] - cal_phase_i3;
      cal_step_comb[k*STEP_W+:STEP_W] = cal_sum_i3[cal_residue*STEP_W+:STEP_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_valid_i4 <= 1'b0;
      cal_step_i4  <= {(LQ_SUBADC * STEP_W) {1'b0}};
    end else begin
      cal_valid_i4 <= cal_valid_i3;
      if (cal_valid_i3) begin
        cal_step_i4 <= cal_step_comb;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------
  reg  [LQ_CAL_WORDS_W-1:0] cal_left;
  wire                      cal_begin = reg_cal_start & ~ing_cal_busy;
  wire                      cal_take = ing_cal_busy & cal_valid_i4;
  wire                      cal_none = cal_left == {LQ_CAL_WORDS_W{1'b0}};
  wire                      cal_one = cal_left == {{(LQ_CAL_WORDS_W - 1) {1'b0}}, 1'b1};
  wire                      cal_finish = ing_cal_busy & (cal_none | (cal_take & cal_one));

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
        if (cal_take) begin
          cal_left <= cal_left - 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Step limits
  // ---------------------------------------------------------------------------
  reg [NEXT_W-1:0] cal_limit_pos;
  reg [NEXT_W-1:0] cal_limit_neg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_limit_pos <= {NEXT_W{1'b0}};
      cal_limit_neg <= {NEXT_W{1'b0}};
    end else begin
      cal_limit_pos <= {{(NEXT_W - 1) {1'b0}}, 1'b1} << cfg_cal_shift;
      cal_limit_neg <= {NEXT_W{1'b1}} << cfg_cal_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulators and trims, I5
  // ---------------------------------------------------------------------------
  reg     [    LQ_SUBADC*ACC_W-1:0] cal_acc;
  reg     [LQ_SUBADC*LQ_TRIM_W-1:0] cal_trim;
  reg     [    LQ_SUBADC*ACC_W-1:0] cal_acc_next;
  reg     [LQ_SUBADC*LQ_TRIM_W-1:0] cal_trim_next;
  reg     [             NEXT_W-1:0] cal_sum;
  reg     [             STEP_W-1:0] cal_step;
  reg     [          LQ_TRIM_W-1:0] cal_trim_one;
  reg                               cal_up;
  reg                               cal_down;
  integer                           a;

  always @* begin
    for (a = 0; a < LQ_SUBADC; a = a + 1) begin
      cal_step = cal_step_i4[a*STEP_W+:STEP_W];
      cal_sum      = {cal_acc[a*ACC_W+ACC_W-1], cal_acc[a*ACC_W+:ACC_W]} +
                     {{(NEXT_W - STEP_W) {cal_step[STEP_W-1]}}, cal_step};
      cal_up = $signed(cal_sum) >= $signed(cal_limit_pos);
      cal_down = $signed(cal_sum) <= $signed(cal_limit_neg);
      cal_trim_one = cal_trim[a*LQ_TRIM_W+:LQ_TRIM_W];

      // Accumulator
      if (cal_begin) begin
        cal_acc_next[a*ACC_W+:ACC_W] = {ACC_W{1'b0}};
      end else if (cal_take & (cal_up | cal_down)) begin
        cal_acc_next[a*ACC_W+:ACC_W] = {ACC_W{1'b0}};
      end else if (cal_take) begin
        cal_acc_next[a*ACC_W+:ACC_W] = cal_sum[ACC_W-1:0];
      end else begin
        cal_acc_next[a*ACC_W+:ACC_W] = cal_acc[a*ACC_W+:ACC_W];
      end

      // Trim, register write or saturating step
      if (reg_trim_wr[a/4] & ~ing_cal_busy) begin
        cal_trim_next[a*LQ_TRIM_W+:LQ_TRIM_W] = reg_wdata[(a%4)*8+:LQ_TRIM_W];
      end else if (cal_take & cal_up & (cal_trim_one != TRIM_MAX)) begin
        cal_trim_next[a*LQ_TRIM_W+:LQ_TRIM_W] = cal_trim_one + 1'b1;
      end else if (cal_take & cal_down & (cal_trim_one != TRIM_MIN)) begin
        cal_trim_next[a*LQ_TRIM_W+:LQ_TRIM_W] = cal_trim_one - 1'b1;
      end else begin
        cal_trim_next[a*LQ_TRIM_W+:LQ_TRIM_W] = cal_trim_one;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_acc  <= {(LQ_SUBADC * ACC_W) {1'b0}};
      cal_trim <= {(LQ_SUBADC * LQ_TRIM_W) {1'b0}};
    end else begin
      cal_acc  <= cal_acc_next;
      cal_trim <= cal_trim_next;
    end
  end

  assign ing_trim = cal_trim;

endmodule
