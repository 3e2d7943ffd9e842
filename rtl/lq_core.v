// ============================================================================
// lq_core.v : equalizer core, units and resets
// ============================================================================

module lq_core #(
    parameter integer LANES             = 160,
    parameter integer DFE               = 1,
    parameter integer TIMING_BIAS_RESET = 0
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
  localparam integer SHIFTS_W     = 4 * LQ_STEP_W;
  localparam integer GAINS_W      = 4 * LQ_GAIN_W;
  localparam integer GATE_COUNT_W = 16;
  localparam integer RAIL_W       = 2;
  localparam integer TIM_X_W      = LQ_ADAPT_LANES * 2 * LQ_ADC_W;
  localparam integer TIM_DEC_W    = LQ_ADAPT_LANES * 2 * LQ_SYM_W;
  localparam integer ERRPOWS_W    = LQ_LEVELS * LQ_ERRPOW_W;
  localparam integer ERRCNTS_W    = LQ_LEVELS * LQ_ERRCNT_W;
  localparam integer HIST_W       = LQ_HIST_BINS * LQ_HIST_BIN_W;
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
  // Unit outputs
  // ---------------------------------------------------------------------------
  wire                     ctl_run_a;
  wire                     ctl_run_t;
  wire                     ctl_track;
  wire                     ctl_en_ffe;
  wire                     ctl_en_h1;
  wire                     ctl_en_level;
  wire                     ctl_halt_a;
  wire                     ctl_halt_t;
  wire                     ctl_bias_en;
  wire                     seq_cal_start;
  wire [LQ_SEQ_STEP_W-1:0] seq_step;
  wire [LQ_SEQ_DONE_W-1:0] seq_done;
  wire                     seq_frozen;
  wire                     seq_done_event;

  wire [        SEL_W-1:0] adp_sel_f1;
  wire                     adp_shadow_wr;
  wire [   LQ_COEFS_W-1:0] adp_shadow_coefs;
  wire [      LQ_H1_W-1:0] adp_shadow_h1;
  wire [    LQ_THRS_W-1:0] adp_shadow_thr;
  wire                     adp_commit;
  wire                     adp_gate_en;
  wire                     adp_gate_clear;
  wire [  LQ_LEVELS_W-1:0] adp_levels;
  wire [      COUNT_W-1:0] adp_update_count;
  wire                     adp_acq_done;
  wire                     adp_release;
  wire                     adp_tim_valid_e1;
  wire                     adp_tim_track_e1;
  wire [      TIM_X_W-1:0] adp_tim_x_e1;
  wire [    TIM_DEC_W-1:0] adp_tim_dec_e1;

  wire [       RAIL_W-1:0] tim_rail;
  wire                     tim_rail_event;
  wire [   LQ_INTEG_W-1:0] tim_integ;

  wire [       LANE_W-1:0] mon_lane_f1;
  wire [    ERRPOWS_W-1:0] mon_errpow;
  wire [    ERRCNTS_W-1:0] mon_errcnt;
  wire [      COUNT_W-1:0] mon_count;
  wire [       HIST_W-1:0] mon_hist;
  wire                     prbs_lock;
  wire [LQ_PRBS_ERR_W-1:0] prbs_count;
  wire [    LQ_DATA_W-1:0] prbs_hi_copy;
  wire                     prbs_err_event;

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  wire                     core_rst_n;
  wire                     core_dp_rst_n;
  wire                     core_dp_rst_active;
  wire                     reg_ctrl_dp_reset;
  wire                     reg_ctrl_dp_reset_next;

  // One synchronizer releases the register file and the datapath
  // on the same edge. CTRL.DP_RESET enters as data.
  lq_reset_sync u_reset_sync (
      .clk       (clk),
      .arst_n    (rst_n),
      .srst      (reg_ctrl_dp_reset),
      .srst_next (reg_ctrl_dp_reset_next),
      .rst_n     (core_rst_n),
      .soft_rst_n(core_dp_rst_n)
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

  wire                        cfg_adapt_run;
  wire                        cfg_adapt_track;
  wire                        cfg_adapt_freeze;
  wire                        cfg_adapt_ffe;
  wire                        cfg_adapt_h1;
  wire                        cfg_adapt_level;
  wire                        cfg_adapt_seed;
  wire [        SHIFTS_W-1:0] cfg_step_acq;
  wire [        SHIFTS_W-1:0] cfg_step_trk;
  wire [      LQ_INTVL_W-1:0] cfg_commit_intvl;
  wire [     LQ_LEVELS_W-1:0] cfg_level_init;
  wire [    GATE_COUNT_W-1:0] cfg_gate_period;
  wire [    GATE_COUNT_W-1:0] cfg_gate_length;
  wire                        cfg_timing_run;
  wire                        cfg_timing_hold;
  wire [         GAINS_W-1:0] cfg_gain;
  wire [ LQ_PHASE_STEP_W-1:0] cfg_phase_step;
  wire [LQ_TIMING_BIAS_W-1:0] cfg_timing_bias;
  wire                        cfg_mon_en;
  wire [ LQ_MON_WINDOW_W-1:0] cfg_mon_window;
  wire                        cfg_prbs_en;
  wire                        cfg_seq_en;
  wire                        cfg_seq_auto;
  wire [    LQ_SEQ_LEN_W-1:0] cfg_len_offset;
  wire [    LQ_SEQ_LEN_W-1:0] cfg_len_timing;
  wire [    LQ_SEQ_LEN_W-1:0] cfg_len_ffe;
  wire [    LQ_SEQ_LEN_W-1:0] cfg_len_dfe;

  wire [       TRIM_REGS-1:0] reg_trim_wr;
  wire [       LQ_DATA_W-1:0] reg_wdata;
  wire                        reg_sat_clear;
  wire                        reg_cal_start;
  wire                        reg_shadow_wr;
  wire [    SHADOW_IDX_W-1:0] reg_shadow_idx;
  wire                        reg_commit;
  wire                        reg_gate_clear;
  wire                        reg_phase_wr;
  wire [          RAIL_W-1:0] reg_rail_clear;
  wire                        reg_prbs_clear;
  wire                        reg_prbs_lo_read;
  wire                        reg_seq_start;

  wire [       LQ_ADDR_W-1:0] bus_addr;
  wire [       LQ_DATA_W-1:0] bus_wdata;
  wire                        bus_write;
  wire                        bus_read;
  wire                        bus_dp_reset;
  wire                        blk_adapt_hit;
  wire                        blk_adapt_error;
  wire [       LQ_DATA_W-1:0] blk_adapt_rdata;
  wire                        blk_mon_hit;
  wire                        blk_mon_error;
  wire [       LQ_DATA_W-1:0] blk_mon_rdata;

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
  wire [   LQ_CAL_AMPL_W-1:0] ing_cal_ampl;
  wire                        ing_cal_ampl_valid;
  wire                        ing_cal_seed;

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

  wire [      LQ_COEFS_W-1:0] coef_next_coefs;
  wire [         LQ_TAPS-1:0] coef_next_gated;
  wire                        coef_load;
  wire                        coef_cold;
  wire [       LQ_MAIN_W-1:0] coef_main_pos;
  wire                        coef_adp_accept;

  lq_regs #(
      .LANES(LANES),
      .DFE  (DFE)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .paddr                 (paddr),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .pwdata                (pwdata),
      .prdata                (prdata),
      .pready                (pready),
      .pslverr               (pslverr),
      .irq                   (irq),
      .reg_ctrl_dp_reset     (reg_ctrl_dp_reset),
      .reg_ctrl_dp_reset_next(reg_ctrl_dp_reset_next),
      .dp_rst_active         (core_dp_rst_active),
      .cfg_los_level         (cfg_los_level),
      .cfg_los_window        (cfg_los_window),
      .cfg_los_on            (cfg_los_on),
      .cfg_los_off           (cfg_los_off),
      .cfg_cal_words         (cfg_cal_words),
      .cfg_cal_shift         (cfg_cal_shift),
      .reg_trim_wr           (reg_trim_wr),
      .reg_wdata             (reg_wdata),
      .reg_sat_clear         (reg_sat_clear),
      .reg_cal_start         (reg_cal_start),
      .ing_trim              (ing_trim),
      .ing_sat_count         (ing_sat_count),
      .ing_sat_event         (ing_sat_event),
      .ing_los               (ing_los),
      .ing_los_set           (ing_los_set),
      .ing_los_clear         (ing_los_clear),
      .ing_cal_busy          (ing_cal_busy),
      .ing_cal_done          (ing_cal_done),
      .ing_cal_ampl          (ing_cal_ampl),
      .ing_cal_ampl_valid    (ing_cal_ampl_valid),
      .cfg_main_pos          (cfg_main_pos),
      .cfg_thresh_init       (cfg_thresh_init),
      .cfg_gate_thresh       (cfg_gate_thresh),
      .cfg_gate_en           (cfg_gate_en),
      .reg_shadow_wr         (reg_shadow_wr),
      .reg_shadow_idx        (reg_shadow_idx),
      .reg_commit            (reg_commit),
      .reg_gate_clear        (reg_gate_clear),
      .coef_coefs            (coef_coefs),
      .coef_gated            (coef_gated),
      .coef_tag              (coef_tag),
      .coef_set              (coef_set),
      .coef_shadow_coefs     (coef_shadow_coefs),
      .coef_shadow_h1        (coef_shadow_h1),
      .coef_shadow_thr       (coef_shadow_thr),
      .coef_shadow_gated     (coef_shadow_gated),
      .coef_cold             (coef_cold),
      .coef_pending          (coef_pending),
      .coef_commit_count     (coef_commit_count),
      .reg_prbs_clear        (reg_prbs_clear),
      .reg_seq_start         (reg_seq_start),
      .cfg_seq_en            (cfg_seq_en),
      .tim_rail_event        (tim_rail_event),
      .seq_done_event        (seq_done_event),
      .prbs_err_event        (prbs_err_event),
      .ctl_run_a             (ctl_run_a),
      .ctl_run_t             (ctl_run_t),
      .bus_addr              (bus_addr),
      .bus_wdata             (bus_wdata),
      .bus_write             (bus_write),
      .bus_read              (bus_read),
      .bus_dp_reset          (bus_dp_reset),
      .blk_adapt_hit         (blk_adapt_hit),
      .blk_adapt_error       (blk_adapt_error),
      .blk_adapt_rdata       (blk_adapt_rdata),
      .blk_mon_hit           (blk_mon_hit),
      .blk_mon_error         (blk_mon_error),
      .blk_mon_rdata         (blk_mon_rdata)
  );

  lq_regs_adapt #(
      .TIMING_BIAS_RESET(TIMING_BIAS_RESET)
  ) u_regs_adapt (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .bus_addr        (bus_addr),
      .bus_wdata       (bus_wdata),
      .bus_write       (bus_write),
      .bus_read        (bus_read),
      .bus_dp_reset    (bus_dp_reset),
      .blk_hit         (blk_adapt_hit),
      .blk_error       (blk_adapt_error),
      .blk_rdata       (blk_adapt_rdata),
      .cfg_adapt_run   (cfg_adapt_run),
      .cfg_adapt_track (cfg_adapt_track),
      .cfg_adapt_freeze(cfg_adapt_freeze),
      .cfg_adapt_ffe   (cfg_adapt_ffe),
      .cfg_adapt_h1    (cfg_adapt_h1),
      .cfg_adapt_level (cfg_adapt_level),
      .cfg_adapt_seed  (cfg_adapt_seed),
      .cfg_step_acq    (cfg_step_acq),
      .cfg_step_trk    (cfg_step_trk),
      .cfg_commit_intvl(cfg_commit_intvl),
      .cfg_level_init  (cfg_level_init),
      .cfg_gate_period (cfg_gate_period),
      .cfg_gate_length (cfg_gate_length),
      .cfg_timing_run  (cfg_timing_run),
      .cfg_timing_hold (cfg_timing_hold),
      .cfg_gain        (cfg_gain),
      .cfg_phase_step  (cfg_phase_step),
      .cfg_timing_bias (cfg_timing_bias),
      .reg_phase_wr    (reg_phase_wr),
      .reg_rail_clear  (reg_rail_clear),
      .ctl_run_t       (ctl_run_t),
      .adp_levels      (adp_levels),
      .adp_update_count(adp_update_count),
      .adp_acq_done    (adp_acq_done),
      .adp_release     (adp_release),
      .phase_code      (phase_code),
      .tim_rail        (tim_rail),
      .tim_integ       (tim_integ)
  );

  lq_regs_mon #(
      .DFE(DFE)
  ) u_regs_mon (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .bus_addr        (bus_addr),
      .bus_wdata       (bus_wdata),
      .bus_write       (bus_write),
      .bus_read        (bus_read),
      .blk_hit         (blk_mon_hit),
      .blk_error       (blk_mon_error),
      .blk_rdata       (blk_mon_rdata),
      .cfg_mon_en      (cfg_mon_en),
      .cfg_mon_window  (cfg_mon_window),
      .cfg_prbs_en     (cfg_prbs_en),
      .cfg_seq_en      (cfg_seq_en),
      .cfg_seq_auto    (cfg_seq_auto),
      .cfg_len_offset  (cfg_len_offset),
      .cfg_len_timing  (cfg_len_timing),
      .cfg_len_ffe     (cfg_len_ffe),
      .cfg_len_dfe     (cfg_len_dfe),
      .reg_prbs_lo_read(reg_prbs_lo_read),
      .mon_errpow      (mon_errpow),
      .mon_errcnt      (mon_errcnt),
      .mon_count       (mon_count),
      .mon_hist        (mon_hist),
      .prbs_lock       (prbs_lock),
      .prbs_count      (prbs_count),
      .prbs_hi_copy    (prbs_hi_copy),
      .seq_step        (seq_step),
      .seq_done        (seq_done),
      .seq_frozen      (seq_frozen)
  );

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------
  // Calibration start from software or the sequencer
  wire ing_cal_start = reg_cal_start | seq_cal_start;

  lq_ingress #(
      .LANES(LANES)
  ) u_ingress (
      .clk               (clk),
      .rst_n             (core_dp_rst_n),
      .adc_valid         (adc_valid),
      .adc_data          (adc_data),
      .cfg_los_level     (cfg_los_level),
      .cfg_los_window    (cfg_los_window),
      .cfg_los_on        (cfg_los_on),
      .cfg_los_off       (cfg_los_off),
      .cfg_cal_words     (cfg_cal_words),
      .cfg_cal_shift     (cfg_cal_shift),
      .reg_trim_wr       (reg_trim_wr),
      .reg_wdata         (reg_wdata),
      .reg_sat_clear     (reg_sat_clear),
      .reg_cal_start     (ing_cal_start),
      .ing_valid_i1      (ing_valid_i1),
      .ing_valid_i2      (ing_valid_i2),
      .ing_data_i2       (ing_data_i2),
      .ing_trim          (ing_trim),
      .ing_sat_count     (ing_sat_count),
      .ing_sat_event     (ing_sat_event),
      .ing_los           (ing_los),
      .ing_los_set       (ing_los_set),
      .ing_los_clear     (ing_los_clear),
      .ing_cal_busy      (ing_cal_busy),
      .ing_cal_done      (ing_cal_done),
      .ing_cal_ampl      (ing_cal_ampl),
      .ing_cal_ampl_valid(ing_cal_ampl_valid),
      .ing_cal_seed      (ing_cal_seed)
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
      .coef_load        (coef_load),
      .coef_cold        (coef_cold)
  );

  // ---------------------------------------------------------------------------
  // FFE
  // ---------------------------------------------------------------------------
  wire                    ffe_valid_f1;
  wire [LANES*LQ_Z_W-1:0] ffe_z_f1;
  wire [    LQ_TAG_W-1:0] ffe_tag_f1;
  wire [    LQ_SET_W-1:0] ffe_set_f1;
  wire [       EXT_W-1:0] ffe_ext;

  lq_ffe #(
      .LANES(LANES)
  ) u_ffe (
      .clk            (clk),
      .rst_n          (core_dp_rst_n),
      .ing_valid_i2   (ing_valid_i2),
      .ing_data_i2    (ing_data_i2),
      .coef_load      (coef_load),
      .coef_next_coefs(coef_next_coefs),
      .coef_next_gated(coef_next_gated),
      .coef_tag       (coef_tag),
      .coef_set       (coef_set),
      .ffe_valid_f1   (ffe_valid_f1),
      .ffe_z_f1       (ffe_z_f1),
      .ffe_tag_f1     (ffe_tag_f1),
      .ffe_set_f1     (ffe_set_f1),
      .ffe_ext        (ffe_ext)
  );

  // ---------------------------------------------------------------------------
  // Decisions
  // ---------------------------------------------------------------------------
  wire                  dec_valid_e;
  wire [     DEC_W-1:0] dec_level_e;
  wire [YHAT_BUS_W-1:0] dec_yhat_e;
  wire [  LQ_SYM_W-1:0] dec_prev_e;

  generate
    if (DFE != 0) begin : g_dfe
      wire                  dfe_valid_d4;
      wire [     DEC_W-1:0] dfe_dec_d4;
      wire [YHAT_BUS_W-1:0] dfe_yhat_d4;
      wire [  LQ_SYM_W-1:0] dfe_prev_d4;

      // The tag is read by the bound checkers only
      /* verilator lint_off UNUSEDSIGNAL */
      wire [  LQ_TAG_W-1:0] dfe_tag_d4;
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

      assign dec_valid_e = dfe_valid_d4;
      assign dec_level_e = dfe_dec_d4;
      assign dec_yhat_e  = dfe_yhat_d4;
      assign dec_prev_e  = dfe_prev_d4;
    end else begin : g_slicer
      wire                  slc_valid_s1;
      wire [     DEC_W-1:0] slc_dec_s1;
      wire [YHAT_BUS_W-1:0] slc_yhat_s1;
      wire [  LQ_SYM_W-1:0] slc_prev_s1;

      // The tag is read by the bound checkers only
      /* verilator lint_off UNUSEDSIGNAL */
      wire [  LQ_TAG_W-1:0] slc_tag_s1;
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

      assign dec_valid_e = slc_valid_s1;
      assign dec_level_e = slc_dec_s1;
      assign dec_yhat_e  = slc_yhat_s1;
      assign dec_prev_e  = slc_prev_s1;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Adaptation
  // ---------------------------------------------------------------------------
  lq_adapt #(
      .LANES(LANES),
      .DFE  (DFE)
  ) u_adapt (
      .clk              (clk),
      .rst_n            (core_dp_rst_n),
      .ctl_halt_a       (ctl_halt_a),
      .ctl_halt_t       (ctl_halt_t),
      .ctl_track        (ctl_track),
      .ctl_en_ffe       (ctl_en_ffe),
      .ctl_en_h1        (ctl_en_h1),
      .ctl_en_level     (ctl_en_level),
      .ctl_run_a        (ctl_run_a),
      .cfg_adapt_seed   (cfg_adapt_seed),
      .cfg_step_acq     (cfg_step_acq),
      .cfg_step_trk     (cfg_step_trk),
      .cfg_commit_intvl (cfg_commit_intvl),
      .cfg_level_init   (cfg_level_init),
      .cfg_thresh_init  (cfg_thresh_init),
      .cfg_gate_en      (cfg_gate_en),
      .cfg_gate_period  (cfg_gate_period),
      .cfg_gate_length  (cfg_gate_length),
      .cfg_main_pos     (cfg_main_pos),
      .coef_main_pos    (coef_main_pos),
      .coef_shadow_gated(coef_shadow_gated),
      .coef_adp_accept  (coef_adp_accept),
      .reg_shadow_wr    (reg_shadow_wr),
      .reg_shadow_idx   (reg_shadow_idx),
      .reg_wdata        (reg_wdata),
      .ing_cal_seed     (ing_cal_seed),
      .ing_cal_ampl     (ing_cal_ampl),
      .ing_valid_i2     (ing_valid_i2),
      .ffe_ext          (ffe_ext),
      .dec_valid_e      (dec_valid_e),
      .dec_level_e      (dec_level_e),
      .dec_yhat_e       (dec_yhat_e),
      .dec_prev_e       (dec_prev_e),
      .adp_sel_f1       (adp_sel_f1),
      .adp_shadow_wr    (adp_shadow_wr),
      .adp_shadow_coefs (adp_shadow_coefs),
      .adp_shadow_h1    (adp_shadow_h1),
      .adp_shadow_thr   (adp_shadow_thr),
      .adp_commit       (adp_commit),
      .adp_gate_en      (adp_gate_en),
      .adp_gate_clear   (adp_gate_clear),
      .adp_levels       (adp_levels),
      .adp_update_count (adp_update_count),
      .adp_acq_done     (adp_acq_done),
      .adp_release      (adp_release),
      .adp_tim_valid_e1 (adp_tim_valid_e1),
      .adp_tim_track_e1 (adp_tim_track_e1),
      .adp_tim_x_e1     (adp_tim_x_e1),
      .adp_tim_dec_e1   (adp_tim_dec_e1)
  );

  // ---------------------------------------------------------------------------
  // Timing recovery
  // ---------------------------------------------------------------------------
  lq_timing u_timing (
      .clk               (clk),
      .rst_n             (core_dp_rst_n),
      .ctl_halt_t        (ctl_halt_t),
      .ctl_bias_en       (ctl_bias_en),
      .cfg_gain          (cfg_gain),
      .cfg_phase_step    (cfg_phase_step),
      .cfg_timing_bias   (cfg_timing_bias),
      .ing_cal_ampl      (ing_cal_ampl),
      .ing_cal_ampl_valid(ing_cal_ampl_valid),
      .reg_phase_wr      (reg_phase_wr),
      .reg_wdata         (reg_wdata),
      .reg_rail_clear    (reg_rail_clear),
      .adp_tim_valid_e1  (adp_tim_valid_e1),
      .adp_tim_track_e1  (adp_tim_track_e1),
      .adp_tim_x_e1      (adp_tim_x_e1),
      .adp_tim_dec_e1    (adp_tim_dec_e1),
      .phase_code        (phase_code),
      .tim_rail          (tim_rail),
      .tim_rail_event    (tim_rail_event),
      .tim_integ         (tim_integ)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  lq_seq #(
      .DFE(DFE)
  ) u_seq (
      .clk             (clk),
      .rst_n           (core_dp_rst_n),
      .cfg_seq_en      (cfg_seq_en),
      .cfg_seq_auto    (cfg_seq_auto),
      .reg_seq_start   (reg_seq_start),
      .cfg_len_offset  (cfg_len_offset),
      .cfg_len_timing  (cfg_len_timing),
      .cfg_len_ffe     (cfg_len_ffe),
      .cfg_len_dfe     (cfg_len_dfe),
      .cfg_adapt_run   (cfg_adapt_run),
      .cfg_adapt_track (cfg_adapt_track),
      .cfg_adapt_freeze(cfg_adapt_freeze),
      .cfg_adapt_ffe   (cfg_adapt_ffe),
      .cfg_adapt_h1    (cfg_adapt_h1),
      .cfg_adapt_level (cfg_adapt_level),
      .cfg_timing_run  (cfg_timing_run),
      .cfg_timing_hold (cfg_timing_hold),
      .ing_valid_i1    (ing_valid_i1),
      .ing_los         (ing_los),
      .ing_cal_busy    (ing_cal_busy),
      .seq_cal_start   (seq_cal_start),
      .ctl_run_a       (ctl_run_a),
      .ctl_run_t       (ctl_run_t),
      .ctl_track       (ctl_track),
      .ctl_en_ffe      (ctl_en_ffe),
      .ctl_en_h1       (ctl_en_h1),
      .ctl_en_level    (ctl_en_level),
      .ctl_halt_a      (ctl_halt_a),
      .ctl_halt_t      (ctl_halt_t),
      .ctl_bias_en     (ctl_bias_en),
      .seq_step        (seq_step),
      .seq_done        (seq_done),
      .seq_frozen      (seq_frozen),
      .seq_done_event  (seq_done_event)
  );

  // ---------------------------------------------------------------------------
  // Monitor and PRBS checker
  // ---------------------------------------------------------------------------
  lq_monitor #(
      .LANES(LANES)
  ) u_monitor (
      .clk             (clk),
      .rst_n           (core_dp_rst_n),
      .cfg_mon_en      (cfg_mon_en),
      .cfg_mon_window  (cfg_mon_window),
      .cfg_prbs_en     (cfg_prbs_en),
      .reg_prbs_clear  (reg_prbs_clear),
      .reg_prbs_lo_read(reg_prbs_lo_read),
      .ing_valid_i2    (ing_valid_i2),
      .dec_valid_e     (dec_valid_e),
      .dec_level_e     (dec_level_e),
      .dec_yhat_e      (dec_yhat_e),
      .adp_levels      (adp_levels),
      .out_valid       (dec_valid),
      .out_data        (dec_data),
      .mon_lane_f1     (mon_lane_f1),
      .mon_errpow      (mon_errpow),
      .mon_errcnt      (mon_errcnt),
      .mon_count       (mon_count),
      .mon_hist        (mon_hist),
      .prbs_lock       (prbs_lock),
      .prbs_count      (prbs_count),
      .prbs_hi_copy    (prbs_hi_copy),
      .prbs_err_event  (prbs_err_event)
  );

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  lq_out #(
      .LANES(LANES)
  ) u_out (
      .clk         (clk),
      .rst_n       (core_dp_rst_n),
      .dec_valid_in(dec_valid_e),
      .dec_level_in(dec_level_e),
      .dec_valid   (dec_valid),
      .dec_data    (dec_data)
  );

endmodule
