// ============================================================================
// lq_ingress.v : input register, offset trim, saturation and signal monitor
// ============================================================================

module lq_ingress #(
    parameter integer LANES = 160
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               adc_valid,
    input  wire [LANES*7-1:0] adc_data,
    input  wire [        5:0] cfg_los_level,
    input  wire [       15:0] cfg_los_window,
    input  wire [       23:0] cfg_los_on,
    input  wire [       23:0] cfg_los_off,
    input  wire [       23:0] cfg_cal_words,
    input  wire [        3:0] cfg_cal_shift,
    input  wire [        3:0] reg_trim_wr,
    input  wire [       31:0] reg_wdata,
    input  wire               reg_sat_clear,
    input  wire               reg_cal_start,
    output reg                ing_valid_i1,
    output reg                ing_valid_i2,
    output reg  [LANES*7-1:0] ing_data_i2,
    output wire [      111:0] ing_trim,
    output reg  [       31:0] ing_sat_count,
    output reg                ing_sat_event,
    output wire               ing_los,
    output wire               ing_los_set,
    output wire               ing_los_clear,
    output wire               ing_cal_busy,
    output wire               ing_cal_done,
    output wire [        8:0] ing_cal_ampl,
    output wire               ing_cal_ampl_valid,
    output wire               ing_cal_seed
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer                 DATA_W     = LANES * LQ_ADC_W;
  localparam integer                 TOTAL_W    = $clog2(LANES + 1);
  localparam integer                 COUNT_W    = 32;
  localparam integer                 DIFF_W     = LQ_ADC_W + 1;
  localparam integer                 PHASE_STEP = LANES % LQ_SUBADC;
  localparam [LQ_ADC_W-1:0]          CODE_MIN   = 7'b100_0000;
  localparam [LQ_ADC_W-1:0]          CODE_MAX   = 7'b011_1111;
  localparam [LQ_SUBADC_W-1:0]       PHASE_INC  = PHASE_STEP[LQ_SUBADC_W-1:0];
  // verilog_format: on

  // ===========================================================================
  // I1 input register
  // ===========================================================================
  reg [DATA_W-1:0] ing_data_i1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_i1 <= 1'b0;
    end else begin
      ing_valid_i1 <= adc_valid;
    end
  end

  always @(posedge clk) begin
    if (adc_valid) begin
      ing_data_i1 <= adc_data;
    end
  end

  // ===========================================================================
  // Interleave phase
  // ===========================================================================
  // Stream index of lane 0 modulo 16 for the word in I1. It advances by
  // LANES mod 16 per valid word and is constant zero when that is zero.
  wire [LQ_SUBADC_W-1:0] ing_phase_i1;
  wire [LQ_SUBADC_W-1:0] ing_phase_i2;

  generate
    if (PHASE_STEP != 0) begin : g_phase
      reg [LQ_SUBADC_W-1:0] phase_i1;
      reg [LQ_SUBADC_W-1:0] phase_i2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phase_i1 <= {LQ_SUBADC_W{1'b0}};
          phase_i2 <= {LQ_SUBADC_W{1'b0}};
        end else if (ing_valid_i1) begin
          phase_i1 <= phase_i1 + PHASE_INC;
          phase_i2 <= phase_i1;
        end
      end

      assign ing_phase_i1 = phase_i1;
      assign ing_phase_i2 = phase_i2;
    end else begin : g_no_phase
      assign ing_phase_i1 = {LQ_SUBADC_W{1'b0}};
      assign ing_phase_i2 = {LQ_SUBADC_W{1'b0}};
    end
  endgenerate

  // ===========================================================================
  // I2 trim and saturate
  // ===========================================================================
  // Trims are rotated once per word by the phase, then lane n takes entry
  // n mod 16, so every lane sees a fixed selection.
  reg     [LQ_SUBADC*LQ_TRIM_W-1:0] ing_trim_rot;
  reg     [        LQ_SUBADC_W-1:0] ing_sub;
  integer                           r;

  always @* begin
    for (r = 0; r < LQ_SUBADC; r = r + 1) begin
      ing_sub                              = ing_phase_i1 + r[LQ_SUBADC_W-1:0];
      ing_trim_rot[r*LQ_TRIM_W+:LQ_TRIM_W] = ing_trim[ing_sub*LQ_TRIM_W+:LQ_TRIM_W];
    end
  end

  reg     [DATA_W-1:0] ing_trimmed;
  reg     [DIFF_W-1:0] ing_diff;
  integer              n;

  always @* begin
    for (n = 0; n < LANES; n = n + 1) begin
      ing_diff = {ing_data_i1[LQ_ADC_W*n+LQ_ADC_W-1], ing_data_i1[LQ_ADC_W*n+:LQ_ADC_W]} -
                 {ing_trim_rot[(n%LQ_SUBADC)*LQ_TRIM_W+LQ_TRIM_W-1],
                  ing_trim_rot[(n%LQ_SUBADC)*LQ_TRIM_W+:LQ_TRIM_W]};
      if (ing_diff[DIFF_W-1] != ing_diff[DIFF_W-2]) begin
        ing_trimmed[LQ_ADC_W*n+:LQ_ADC_W] = ing_diff[DIFF_W-1] ? CODE_MIN : CODE_MAX;
      end else begin
        ing_trimmed[LQ_ADC_W*n+:LQ_ADC_W] = ing_diff[LQ_ADC_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_i2 <= 1'b0;
    end else begin
      ing_valid_i2 <= ing_valid_i1;
    end
  end

  always @(posedge clk) begin
    if (ing_valid_i1) begin
      ing_data_i2 <= ing_trimmed;
    end
  end

  // ===========================================================================
  // Saturation count
  // ===========================================================================
  reg [LANES-1:0] ing_full_i1;

  always @* begin
    for (n = 0; n < LANES; n = n + 1) begin
      ing_full_i1[n] = (ing_data_i1[LQ_ADC_W*n+:LQ_ADC_W] == CODE_MIN) |
                       (ing_data_i1[LQ_ADC_W*n+:LQ_ADC_W] == CODE_MAX);
    end
  end

  wire               ing_sat_valid_i3;
  wire [TOTAL_W-1:0] ing_sat_total_i3;
  /* verilator lint_off UNUSEDSIGNAL */
  // The saturation count carries no tag
  wire               ing_sat_tag_i3;
  /* verilator lint_on UNUSEDSIGNAL */

  lq_popcount #(
      .WIDTH(LANES),
      .TAG_W(1)
  ) u_sat_count (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_valid_in (ing_valid_i1),
      .cnt_flags_in (ing_full_i1),
      .cnt_tag_in   (1'b0),
      .cnt_valid_out(ing_sat_valid_i3),
      .cnt_total_out(ing_sat_total_i3),
      .cnt_tag_out  (ing_sat_tag_i3)
  );

  wire [COUNT_W:0] ing_sat_add = {{(COUNT_W + 1 - TOTAL_W) {1'b0}}, ing_sat_total_i3};
  wire [COUNT_W:0] ing_sat_sum = {1'b0, ing_sat_count} + ing_sat_add;
  wire             ing_sat_hit = ing_sat_valid_i3 & (ing_sat_total_i3 != {TOTAL_W{1'b0}});

  // A clear wins over the word added in the same cycle, which lies inside the
  // window where counting is optional.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_sat_count <= {COUNT_W{1'b0}};
      ing_sat_event <= 1'b0;
    end else begin
      ing_sat_event <= ing_sat_hit;
      if (reg_sat_clear) begin
        ing_sat_count <= {COUNT_W{1'b0}};
      end else if (ing_sat_hit) begin
        ing_sat_count <= ing_sat_sum[COUNT_W] ? {COUNT_W{1'b1}} : ing_sat_sum[COUNT_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Loss of signal
  // ===========================================================================
  lq_ingress_los #(
      .LANES(LANES)
  ) u_los (
      .clk           (clk),
      .rst_n         (rst_n),
      .ing_valid_i2  (ing_valid_i2),
      .ing_data_i2   (ing_data_i2),
      .cfg_los_level (cfg_los_level),
      .cfg_los_window(cfg_los_window),
      .cfg_los_on    (cfg_los_on),
      .cfg_los_off   (cfg_los_off),
      .ing_los       (ing_los),
      .ing_los_set   (ing_los_set),
      .ing_los_clear (ing_los_clear)
  );

  // ===========================================================================
  // Trims and offset calibration
  // ===========================================================================
  lq_ingress_cal #(
      .LANES(LANES)
  ) u_cal (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_valid_i2      (ing_valid_i2),
      .ing_data_i2       (ing_data_i2),
      .ing_phase_i2      (ing_phase_i2),
      .cfg_cal_words     (cfg_cal_words),
      .cfg_cal_shift     (cfg_cal_shift),
      .reg_trim_wr       (reg_trim_wr),
      .reg_wdata         (reg_wdata),
      .reg_cal_start     (reg_cal_start),
      .ing_trim          (ing_trim),
      .ing_cal_busy      (ing_cal_busy),
      .ing_cal_done      (ing_cal_done),
      .ing_cal_ampl      (ing_cal_ampl),
      .ing_cal_ampl_valid(ing_cal_ampl_valid),
      .ing_cal_seed      (ing_cal_seed)
  );

endmodule
