// ============================================================================
// lq_tic.v : time-interleaved ADC calibration engine top
// ============================================================================

module lq_tic #(
    parameter integer LANES   = 160,
    parameter integer SUBADCS = 16
) (
    clk,
    rst_n,
    adc_valid,
    adc_data,
    hold,
    trim_offset,
    trim_gain,
    trim_skew,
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
  `include "lq_tic_defs.vh"
  `include "lq_tic_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer DATA_W  = LANES * LQ_TIC_SAMPLE_W;
  localparam integer Q       = LQ_TIC_SUB_W;
  localparam integer STATS_W = SUBADCS * LQ_TIC_STAT_W;
  localparam integer STEPS_W = LQ_TIC_TRIMS * LQ_TIC_STEP_W;
  localparam integer PW_W    = 3 * LQ_TIC_PHASE_WIN_W;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire adc_valid;
  input wire [DATA_W-1:0] adc_data;
  input wire hold;

  output wire [LQ_TIC_BUS_W-1:0] trim_offset;
  output wire [LQ_TIC_BUS_W-1:0] trim_gain;
  output wire [LQ_TIC_BUS_W-1:0] trim_skew;
  output wire irq;

  input wire [LQ_TIC_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [LQ_TIC_DATA_W-1:0] pwdata;
  output wire [LQ_TIC_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // ---------------------------------------------------------------------------
  // Parameter check
  // ---------------------------------------------------------------------------
  // An illegal size instantiates a module that does not exist, so that lint
  // and synthesis stop at elaboration with its name.
  localparam SUBADCS_LEGAL = (SUBADCS == 2) || (SUBADCS == 4) || (SUBADCS == 8) || (SUBADCS == 16);
  localparam LANES_LEGAL = (LANES >= SUBADCS) && (LANES <= 256 * SUBADCS) && (LANES % SUBADCS == 0);

  generate
    if (!(SUBADCS_LEGAL && LANES_LEGAL)) begin : g_size_check
      lq_error_illegal_tic_size u_size_check ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  wire tic_rst_n;
  wire tic_eng_rst_n;
  wire reg_ctrl_soft_reset;
  wire reg_ctrl_soft_reset_next;

  // One synchronizer releases the register file and the engine
  // on the same edge. CTRL.SOFT_RESET enters as data.
  lq_reset_sync u_reset_sync (
      .clk       (clk),
      .arst_n    (rst_n),
      .srst      (reg_ctrl_soft_reset),
      .srst_next (reg_ctrl_soft_reset_next),
      .rst_n     (tic_rst_n),
      .soft_rst_n(tic_eng_rst_n)
  );

  // The engine ignores the stream and hold while it is in reset
  wire                         eng_in_reset = ~tic_eng_rst_n;
  wire                         eng_adc_valid = adc_valid & tic_eng_rst_n;
  wire                         eng_hold = hold & tic_eng_rst_n;

  // ---------------------------------------------------------------------------
  // Unit outputs
  // ---------------------------------------------------------------------------
  wire                         cfg_run;
  wire                         cfg_manual;
  wire [     LQ_TIC_TRIMS-1:0] cfg_loops;
  wire                         cfg_manual_track;
  wire [  LQ_TIC_WINDOW_W-1:0] cfg_window;
  wire [LQ_TIC_DECIMATE_W-1:0] cfg_decimate;
  wire [  LQ_TIC_SETTLE_W-1:0] cfg_settle;
  wire [             PW_W-1:0] cfg_phase_windows;
  wire [          STEPS_W-1:0] cfg_step_acq;
  wire [          STEPS_W-1:0] cfg_step_trk;
  wire [LQ_TIC_MAX_STEP_W-1:0] cfg_max_step;
  wire [     LQ_TIC_LOS_W-1:0] cfg_los_level;
  wire [    LQ_TIC_LOCK_W-1:0] cfg_lock_windows;
  wire [     LQ_TIC_TRIMS-1:0] reg_code_we;
  wire [                Q-1:0] reg_code_index;
  wire [    LQ_TIC_CODE_W-1:0] reg_code_value;

  wire                         seq_sample;
  wire                         seq_last;
  wire                         seq_discard;
  wire [  LQ_TIC_WINDOW_W-1:0] seq_win_log;
  wire [     LQ_TIC_TRIMS-1:0] seq_loops;
  wire                         seq_track;
  wire                         seq_commit;
  wire [                  1:0] seq_state;
  wire [                  2:0] seq_phase;
  wire                         seq_lock;
  wire                         seq_low_signal;
  wire [   LQ_TIC_COUNT_W-1:0] seq_snapshots;
  wire [   LQ_TIC_COUNT_W-1:0] seq_updates;
  wire                         seq_int_track;
  wire                         seq_int_lock;
  wire                         seq_int_low_signal;

  wire [          STATS_W-1:0] stat_s1;
  wire [          STATS_W-1:0] stat_s2;
  wire [          STATS_W-1:0] stat_s3;
  wire [          STATS_W-1:0] stat_fs;
  wire                         stat_snap;

  wire                         est_valid;
  wire [                Q-1:0] est_index;
  wire [      LQ_TIC_EO_W-1:0] est_err_offset;
  wire [      LQ_TIC_EG_W-1:0] est_err_gain;
  wire [                  1:0] est_sign_skew;
  wire                         est_low_signal;
  wire                         est_last;

  wire [     LQ_TIC_TRIMS-1:0] loop_code_load;
  wire [     LQ_TIC_BUS_W-1:0] loop_code_offset;
  wire [     LQ_TIC_BUS_W-1:0] loop_code_gain;
  wire [     LQ_TIC_BUS_W-1:0] loop_code_skew;
  wire [     LQ_TIC_TRIMS-1:0] loop_rail;
  wire                         loop_wide_move;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  lq_tic_regs #(
      .LANES  (LANES),
      .SUBADCS(SUBADCS)
  ) u_regs (
      .clk                     (clk),
      .rst_n                   (tic_rst_n),
      .paddr                   (paddr),
      .psel                    (psel),
      .penable                 (penable),
      .pwrite                  (pwrite),
      .pwdata                  (pwdata),
      .prdata                  (prdata),
      .pready                  (pready),
      .pslverr                 (pslverr),
      .irq                     (irq),
      .eng_in_reset            (eng_in_reset),
      .reg_ctrl_soft_reset     (reg_ctrl_soft_reset),
      .reg_ctrl_soft_reset_next(reg_ctrl_soft_reset_next),
      .cfg_run                 (cfg_run),
      .cfg_manual              (cfg_manual),
      .cfg_loops               (cfg_loops),
      .cfg_manual_track        (cfg_manual_track),
      .cfg_window              (cfg_window),
      .cfg_decimate            (cfg_decimate),
      .cfg_settle              (cfg_settle),
      .cfg_phase_windows       (cfg_phase_windows),
      .cfg_step_acq            (cfg_step_acq),
      .cfg_step_trk            (cfg_step_trk),
      .cfg_max_step            (cfg_max_step),
      .cfg_los_level           (cfg_los_level),
      .cfg_lock_windows        (cfg_lock_windows),
      .reg_code_we             (reg_code_we),
      .reg_code_index          (reg_code_index),
      .reg_code_value          (reg_code_value),
      .trim_offset             (trim_offset),
      .trim_gain               (trim_gain),
      .trim_skew               (trim_skew),
      .seq_state               (seq_state),
      .seq_phase               (seq_phase),
      .seq_lock                (seq_lock),
      .seq_low_signal          (seq_low_signal),
      .seq_snapshots           (seq_snapshots),
      .seq_updates             (seq_updates),
      .seq_int_track           (seq_int_track),
      .seq_int_lock            (seq_int_lock),
      .seq_int_low_signal      (seq_int_low_signal),
      .loop_rail               (loop_rail),
      .stat_s1                 (stat_s1),
      .stat_s2                 (stat_s2),
      .stat_s3                 (stat_s3),
      .stat_fs                 (stat_fs)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  lq_tic_seq #(
      .LANES  (LANES),
      .SUBADCS(SUBADCS)
  ) u_seq (
      .clk               (clk),
      .rst_n             (tic_eng_rst_n),
      .adc_valid         (eng_adc_valid),
      .hold              (eng_hold),
      .cfg_run           (cfg_run),
      .cfg_manual        (cfg_manual),
      .cfg_loops         (cfg_loops),
      .cfg_manual_track  (cfg_manual_track),
      .cfg_window        (cfg_window),
      .cfg_decimate      (cfg_decimate),
      .cfg_settle        (cfg_settle),
      .cfg_phase_windows (cfg_phase_windows),
      .cfg_lock_windows  (cfg_lock_windows),
      .est_valid         (est_valid),
      .est_low_signal    (est_low_signal),
      .loop_wide_move    (loop_wide_move),
      .seq_sample        (seq_sample),
      .seq_last          (seq_last),
      .seq_discard       (seq_discard),
      .seq_win_log       (seq_win_log),
      .seq_loops         (seq_loops),
      .seq_track         (seq_track),
      .seq_commit        (seq_commit),
      .seq_state         (seq_state),
      .seq_phase         (seq_phase),
      .seq_lock          (seq_lock),
      .seq_low_signal    (seq_low_signal),
      .seq_snapshots     (seq_snapshots),
      .seq_updates       (seq_updates),
      .seq_int_track     (seq_int_track),
      .seq_int_lock      (seq_int_lock),
      .seq_int_low_signal(seq_int_low_signal)
  );

  // ---------------------------------------------------------------------------
  // Statistics and estimation
  // ---------------------------------------------------------------------------
  lq_tic_stats #(
      .LANES  (LANES),
      .SUBADCS(SUBADCS)
  ) u_stats (
      .clk        (clk),
      .eng_rst_n  (tic_eng_rst_n),
      .adc_valid  (eng_adc_valid),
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

  lq_tic_estimate #(
      .LANES  (LANES),
      .SUBADCS(SUBADCS)
  ) u_estimate (
      .clk           (clk),
      .eng_rst_n     (tic_eng_rst_n),
      .stat_s1       (stat_s1),
      .stat_s2       (stat_s2),
      .stat_s3       (stat_s3),
      .stat_snap     (stat_snap),
      .seq_win_log   (seq_win_log),
      .cfg_los_level (cfg_los_level),
      .est_valid     (est_valid),
      .est_index     (est_index),
      .est_err_offset(est_err_offset),
      .est_err_gain  (est_err_gain),
      .est_sign_skew (est_sign_skew),
      .est_low_signal(est_low_signal),
      .est_last      (est_last)
  );

  // ---------------------------------------------------------------------------
  // Loops and trims
  // ---------------------------------------------------------------------------
  lq_tic_loop #(
      .LANES  (LANES),
      .SUBADCS(SUBADCS)
  ) u_loop (
      .clk             (clk),
      .rst_n           (tic_rst_n),
      .eng_rst_n       (tic_eng_rst_n),
      .est_valid       (est_valid),
      .est_index       (est_index),
      .est_err_offset  (est_err_offset),
      .est_err_gain    (est_err_gain),
      .est_sign_skew   (est_sign_skew),
      .est_last        (est_last),
      .seq_loops       (seq_loops),
      .seq_track       (seq_track),
      .seq_commit      (seq_commit),
      .cfg_step_acq    (cfg_step_acq),
      .cfg_step_trk    (cfg_step_trk),
      .cfg_max_step    (cfg_max_step),
      .reg_code_we     (reg_code_we),
      .reg_code_index  (reg_code_index),
      .reg_code_value  (reg_code_value),
      .trim_offset     (trim_offset),
      .trim_gain       (trim_gain),
      .trim_skew       (trim_skew),
      .loop_code_load  (loop_code_load),
      .loop_code_offset(loop_code_offset),
      .loop_code_gain  (loop_code_gain),
      .loop_code_skew  (loop_code_skew),
      .loop_rail       (loop_rail),
      .loop_wide_move  (loop_wide_move)
  );

  lq_tic_trim #(
      .LANES  (LANES),
      .SUBADCS(SUBADCS)
  ) u_trim (
      .clk             (clk),
      .rst_n           (tic_rst_n),
      .reg_code_we     (reg_code_we),
      .reg_code_index  (reg_code_index),
      .reg_code_value  (reg_code_value),
      .loop_code_load  (loop_code_load),
      .loop_code_offset(loop_code_offset),
      .loop_code_gain  (loop_code_gain),
      .loop_code_skew  (loop_code_skew),
      .trim_offset     (trim_offset),
      .trim_gain       (trim_gain),
      .trim_skew       (trim_skew)
  );

endmodule
