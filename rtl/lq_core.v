// ============================================================================
// lq_core.v : equalizer core, units and resets
// ============================================================================

module lq_core #(
    parameter integer LANES = 160,
    parameter integer DFE   = 1
) (
    clk,
    rst_n,
    adc_valid,
    adc_data,
    dec_valid,
    dec_data,
    phase_code,
    los,
    irq,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    prdata,
    pready,
    pslverr
);

  // Shared constant tables, most entries unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer ADAPT_GROUPS = LANES / LQ_ADAPT_LANES;
  localparam integer SEL_W        = (ADAPT_GROUPS > 1) ? $clog2(ADAPT_GROUPS) : 1;
  localparam integer LANE_W       = $clog2(LANES);
  localparam integer TRIMS_W      = LQ_SUBADC * LQ_TRIM_W;
  localparam integer EXT_W        = (LANES + LQ_HIST) * LQ_ADC_W;
  localparam integer YHAT_BUS_W   = (LQ_ADAPT_LANES + 1) * LQ_YHAT_W;
  localparam integer DEC_W        = LANES * LQ_SYM_W;
  localparam integer COUNT_W      = 32;
  localparam integer SHADOW_IDX_W = 5;
  localparam integer TRIM_REGS    = LQ_SUBADC / 4;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire adc_valid;
  input wire [LANES*LQ_ADC_W-1:0] adc_data;

  output wire dec_valid;
  output wire [DEC_W-1:0] dec_data;

  output wire [LQ_PHASE_W-1:0] phase_code;
  output wire los;
  output wire irq;

  input wire [LQ_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [LQ_DATA_W-1:0] pwdata;
  output wire [LQ_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // ---------------------------------------------------------------------------
  // Units not built yet
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam                  ADAPT_COMMIT_OFF  = 1'b0;
  localparam                  ADAPT_WRITE_OFF   = 1'b0;
  localparam                  ADAPT_RUN_OFF     = 1'b0;
  localparam [LQ_COEFS_W-1:0] ADAPT_COEFS_ZERO  = {LQ_COEFS_W{1'b0}};
  localparam [LQ_H1_W-1:0]    ADAPT_H1_ZERO     = {LQ_H1_W{1'b0}};
  localparam [LQ_THRS_W-1:0]  ADAPT_THRS_ZERO   = {LQ_THRS_W{1'b0}};
  localparam [SEL_W-1:0]      ADAPT_SEL_ZERO    = {SEL_W{1'b0}};
  localparam [LANE_W-1:0]     MONITOR_LANE_ZERO = {LANE_W{1'b0}};
  // verilog_format: on

  wire                  adp_commit = ADAPT_COMMIT_OFF;
  wire                  adp_gate_en = ADAPT_COMMIT_OFF;
  wire                  adp_gate_clear = ADAPT_COMMIT_OFF;
  wire                  adp_shadow_wr = ADAPT_WRITE_OFF;
  wire                  adapt_running = ADAPT_RUN_OFF;
  wire [LQ_COEFS_W-1:0] adp_shadow_coefs = ADAPT_COEFS_ZERO;
  wire [   LQ_H1_W-1:0] adp_shadow_h1 = ADAPT_H1_ZERO;
  wire [ LQ_THRS_W-1:0] adp_shadow_thr = ADAPT_THRS_ZERO;
  wire [     SEL_W-1:0] adp_sel_f1 = ADAPT_SEL_ZERO;
  wire [    LANE_W-1:0] mon_lane_f1 = MONITOR_LANE_ZERO;

  assign phase_code = LQ_PHASE_MID[LQ_PHASE_W-1:0];

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  wire core_rst_n;
  wire core_dp_arst_n;
  wire core_dp_rst_n;
  wire core_dp_rst_active;
  wire reg_ctrl_dp_reset;

  lq_reset_sync u_reset_sync (
      .clk   (clk),
      .arst_n(rst_n),
      .rst_n (core_rst_n)
  );

  // The pin reset is used here rather than the synchronized one, so both
  // synchronizers release on the same edge after a hard reset.
  assign core_dp_arst_n = rst_n & ~reg_ctrl_dp_reset;

  lq_reset_sync u_dp_reset_sync (
      .clk   (clk),
      .arst_n(core_dp_arst_n),
      .rst_n (core_dp_rst_n)
  );

  assign core_dp_rst_active = ~core_dp_rst_n;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  wire [  LQ_LOS_LEVEL_W-1:0] cfg_los_level;
  wire [ LQ_LOS_WINDOW_W-1:0] cfg_los_window;
  wire [  LQ_LOS_COUNT_W-1:0] cfg_los_on;
  wire [  LQ_LOS_COUNT_W-1:0] cfg_los_off;
  wire [  LQ_CAL_WORDS_W-1:0] cfg_cal_words;
  wire [  LQ_CAL_SHIFT_W-1:0] cfg_cal_shift;
  wire [       LQ_MAIN_W-1:0] cfg_main_pos;
  wire [       LQ_THRS_W-1:0] cfg_thresh_init;
  wire [LQ_GATE_THRESH_W-1:0] cfg_gate_thresh;
  wire                        cfg_gate_en;

  wire [       TRIM_REGS-1:0] reg_trim_wr;
  wire [       LQ_DATA_W-1:0] reg_wdata;
  wire                        reg_sat_clear;
  wire                        reg_cal_start;
  wire                        reg_shadow_wr;
  wire [    SHADOW_IDX_W-1:0] reg_shadow_idx;
  wire                        reg_commit;
  wire                        reg_gate_clear;

  wire                        ing_valid_i1;
  wire                        ing_valid_i2;
  wire [  LANES*LQ_ADC_W-1:0] ing_data_i2;
  wire [         TRIMS_W-1:0] ing_trim;
  wire [         COUNT_W-1:0] ing_sat_count;
  wire                        ing_sat_event;
  wire                        ing_los;
  wire                        ing_los_set;
  wire                        ing_los_clear;
  wire                        ing_cal_busy;
  wire                        ing_cal_done;

  wire [      LQ_COEFS_W-1:0] coef_coefs;
  wire [         LQ_TAPS-1:0] coef_gated;
  wire [        LQ_TAG_W-1:0] coef_tag;
  wire [        LQ_SET_W-1:0] coef_set;
  wire [      LQ_COEFS_W-1:0] coef_shadow_coefs;
  wire [         LQ_H1_W-1:0] coef_shadow_h1;
  wire [       LQ_THRS_W-1:0] coef_shadow_thr;
  wire [         LQ_TAPS-1:0] coef_shadow_gated;
  wire                        coef_pending;
  wire [         COUNT_W-1:0] coef_commit_count;

  // Latched main position, accept strobe and next set are read by units
  // that are not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       LQ_MAIN_W-1:0] coef_main_pos;
  wire                        coef_adp_accept;
  wire [      LQ_COEFS_W-1:0] coef_next_coefs;
  wire [         LQ_TAPS-1:0] coef_next_gated;
  wire                        coef_load;
  /* verilator lint_on UNUSEDSIGNAL */

  lq_regs #(
      .LANES(LANES),
      .DFE  (DFE)
  ) u_regs (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .reg_ctrl_dp_reset(reg_ctrl_dp_reset),
      .dp_rst_active    (core_dp_rst_active),
      .cfg_los_level    (cfg_los_level),
      .cfg_los_window   (cfg_los_window),
      .cfg_los_on       (cfg_los_on),
      .cfg_los_off      (cfg_los_off),
      .cfg_cal_words    (cfg_cal_words),
      .cfg_cal_shift    (cfg_cal_shift),
      .reg_trim_wr      (reg_trim_wr),
      .reg_wdata        (reg_wdata),
      .reg_sat_clear    (reg_sat_clear),
      .reg_cal_start    (reg_cal_start),
      .ing_trim         (ing_trim),
      .ing_sat_count    (ing_sat_count),
      .ing_sat_event    (ing_sat_event),
      .ing_los          (ing_los),
      .ing_los_set      (ing_los_set),
      .ing_los_clear    (ing_los_clear),
      .ing_cal_busy     (ing_cal_busy),
      .ing_cal_done     (ing_cal_done),
      .cfg_main_pos     (cfg_main_pos),
      .cfg_thresh_init  (cfg_thresh_init),
      .cfg_gate_thresh  (cfg_gate_thresh),
      .cfg_gate_en      (cfg_gate_en),
      .reg_shadow_wr    (reg_shadow_wr),
      .reg_shadow_idx   (reg_shadow_idx),
      .reg_commit       (reg_commit),
      .reg_gate_clear   (reg_gate_clear),
      .coef_coefs       (coef_coefs),
      .coef_gated       (coef_gated),
      .coef_tag         (coef_tag),
      .coef_set         (coef_set),
      .coef_shadow_coefs(coef_shadow_coefs),
      .coef_shadow_h1   (coef_shadow_h1),
      .coef_shadow_thr  (coef_shadow_thr),
      .coef_shadow_gated(coef_shadow_gated),
      .coef_pending     (coef_pending),
      .coef_commit_count(coef_commit_count),
      .adapt_running    (adapt_running)
  );

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------
  lq_ingress #(
      .LANES(LANES)
  ) u_ingress (
      .clk           (clk),
      .rst_n         (core_dp_rst_n),
      .adc_valid     (adc_valid),
      .adc_data      (adc_data),
      .cfg_los_level (cfg_los_level),
      .cfg_los_window(cfg_los_window),
      .cfg_los_on    (cfg_los_on),
      .cfg_los_off   (cfg_los_off),
      .cfg_cal_words (cfg_cal_words),
      .cfg_cal_shift (cfg_cal_shift),
      .reg_trim_wr   (reg_trim_wr),
      .reg_wdata     (reg_wdata),
      .reg_sat_clear (reg_sat_clear),
      .reg_cal_start (reg_cal_start),
      .ing_valid_i1  (ing_valid_i1),
      .ing_valid_i2  (ing_valid_i2),
      .ing_data_i2   (ing_data_i2),
      .ing_trim      (ing_trim),
      .ing_sat_count (ing_sat_count),
      .ing_sat_event (ing_sat_event),
      .ing_los       (ing_los),
      .ing_los_set   (ing_los_set),
      .ing_los_clear (ing_los_clear),
      .ing_cal_busy  (ing_cal_busy),
      .ing_cal_done  (ing_cal_done)
  );

  assign los = ing_los;

  // ---------------------------------------------------------------------------
  // Coefficient sets
  // ---------------------------------------------------------------------------
  lq_coef #(
      .DFE(DFE)
  ) u_coef (
      .clk              (clk),
      .rst_n            (core_dp_rst_n),
      .cfg_main_pos     (cfg_main_pos),
      .cfg_thresh_init  (cfg_thresh_init),
      .cfg_gate_thresh  (cfg_gate_thresh),
      .cfg_gate_en      (cfg_gate_en),
      .reg_shadow_wr    (reg_shadow_wr),
      .reg_shadow_idx   (reg_shadow_idx),
      .reg_wdata        (reg_wdata),
      .reg_commit       (reg_commit),
      .reg_gate_clear   (reg_gate_clear),
      .adp_commit       (adp_commit),
      .adp_gate_en      (adp_gate_en),
      .adp_gate_clear   (adp_gate_clear),
      .adp_shadow_wr    (adp_shadow_wr),
      .adp_shadow_coefs (adp_shadow_coefs),
      .adp_shadow_h1    (adp_shadow_h1),
      .adp_shadow_thr   (adp_shadow_thr),
      .ing_los          (ing_los),
      .ing_valid_i1     (ing_valid_i1),
      .coef_coefs       (coef_coefs),
      .coef_gated       (coef_gated),
      .coef_tag         (coef_tag),
      .coef_set         (coef_set),
      .coef_shadow_coefs(coef_shadow_coefs),
      .coef_shadow_h1   (coef_shadow_h1),
      .coef_shadow_thr  (coef_shadow_thr),
      .coef_shadow_gated(coef_shadow_gated),
      .coef_pending     (coef_pending),
      .coef_commit_count(coef_commit_count),
      .coef_main_pos    (coef_main_pos),
      .coef_adp_accept  (coef_adp_accept),
      .coef_next_coefs  (coef_next_coefs),
      .coef_next_gated  (coef_next_gated),
      .coef_load        (coef_load)
  );

  // ---------------------------------------------------------------------------
  // FFE
  // ---------------------------------------------------------------------------
  wire                    ffe_valid_f1;
  wire [LANES*LQ_Z_W-1:0] ffe_z_f1;
  wire [    LQ_TAG_W-1:0] ffe_tag_f1;
  wire [    LQ_SET_W-1:0] ffe_set_f1;

  // Extended vector is for the adaptation capture, which is not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       EXT_W-1:0] ffe_ext;
  /* verilator lint_on UNUSEDSIGNAL */

  lq_ffe #(
      .LANES(LANES)
  ) u_ffe (
      .clk         (clk),
      .rst_n       (core_dp_rst_n),
      .ing_valid_i2(ing_valid_i2),
      .ing_data_i2 (ing_data_i2),
      .coef_coefs  (coef_coefs),
      .coef_gated  (coef_gated),
      .coef_tag    (coef_tag),
      .coef_set    (coef_set),
      .ffe_valid_f1(ffe_valid_f1),
      .ffe_z_f1    (ffe_z_f1),
      .ffe_tag_f1  (ffe_tag_f1),
      .ffe_set_f1  (ffe_set_f1),
      .ffe_ext     (ffe_ext)
  );

  // ---------------------------------------------------------------------------
  // Decisions
  // ---------------------------------------------------------------------------
  wire             dec_valid_level;
  wire [DEC_W-1:0] dec_level;

  generate
    if (DFE != 0) begin : g_dfe
      wire                  dfe_valid_d4;
      wire [     DEC_W-1:0] dfe_dec_d4;

      // Tag is read by the bound checkers, y_hat and carry by adaptation later
      /* verilator lint_off UNUSEDSIGNAL */
      wire [  LQ_TAG_W-1:0] dfe_tag_d4;
      wire [YHAT_BUS_W-1:0] dfe_yhat_d4;
      wire [  LQ_SYM_W-1:0] dfe_prev_d4;
      /* verilator lint_on UNUSEDSIGNAL */

      lq_dfe #(
          .LANES(LANES)
      ) u_dfe (
          .clk         (clk),
          .rst_n       (core_dp_rst_n),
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

      assign dec_valid_level = dfe_valid_d4;
      assign dec_level       = dfe_dec_d4;
    end else begin : g_slicer
      wire                  slc_valid_s1;
      wire [     DEC_W-1:0] slc_dec_s1;

      // Tag is read by the bound checkers, y_hat and carry by adaptation later
      /* verilator lint_off UNUSEDSIGNAL */
      wire [  LQ_TAG_W-1:0] slc_tag_s1;
      wire [YHAT_BUS_W-1:0] slc_yhat_s1;
      wire [  LQ_SYM_W-1:0] slc_prev_s1;
      /* verilator lint_on UNUSEDSIGNAL */

      lq_slicer #(
          .LANES(LANES)
      ) u_slicer (
          .clk         (clk),
          .rst_n       (core_dp_rst_n),
          .ffe_valid_f1(ffe_valid_f1),
          .ffe_z_f1    (ffe_z_f1),
          .ffe_tag_f1  (ffe_tag_f1),
          .ffe_set_f1  (ffe_set_f1),
          .adp_sel_f1  (adp_sel_f1),
          .mon_lane_f1 (mon_lane_f1),
          .slc_valid_s1(slc_valid_s1),
          .slc_dec_s1  (slc_dec_s1),
          .slc_tag_s1  (slc_tag_s1),
          .slc_yhat_s1 (slc_yhat_s1),
          .slc_prev_s1 (slc_prev_s1)
      );

      assign dec_valid_level = slc_valid_s1;
      assign dec_level       = slc_dec_s1;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  lq_out #(
      .LANES(LANES)
  ) u_out (
      .clk         (clk),
      .rst_n       (core_dp_rst_n),
      .dec_valid_in(dec_valid_level),
      .dec_level_in(dec_level),
      .dec_valid   (dec_valid),
      .dec_data    (dec_data)
  );

endmodule
