// ============================================================================
// lq_sd_adapt.v : sign-error adaptation of the reference sets
// ============================================================================

module lq_sd_adapt (
    clk,
    rst_n,
    dp_rst_n,
    dp_in_reset,
    in_valid,
    hold,
    met_valid_i1,
    met_tag_i1,
    met_data_i1,
    dec_valid_c1,
    dec_tag_c1,
    dec_level_c1,
    cfg_run,
    cfg_track,
    cfg_step_acq,
    cfg_step_trk,
    cfg_commit_intvl,
    cfg_ref_unit,
    reg_shadow_we,
    reg_shadow_index,
    reg_shadow_value,
    reg_commit,
    adp_set_load,
    adp_set_refs,
    adp_set_tag,
    adp_shadow_refs,
    adp_active_refs,
    adp_tag,
    adp_busy,
    adp_pending,
    adp_commit_count,
    adp_update_count,
    adp_err_valid,
    adp_err_data
);

  parameter integer LANES = 320;
  parameter integer BLOCK = 32;
  parameter integer ADAPT_LANES = 10;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer DATA_W   = LANES * LQ_SD_SAMPLE_W;
  localparam integer DEC_W    = LANES * LQ_SD_SYM_W;
  localparam integer ERRS_W   = ADAPT_LANES * LQ_SD_ERR_W;
  localparam integer TRANS_W  = ADAPT_LANES * 2 * LQ_SD_SYM_W;
  localparam integer INDEX_W  = $clog2(LQ_SD_REFS);
  localparam integer GRADS_W  = LQ_SD_REFS * LQ_SD_GRAD_W;
  localparam integer DELTAS_W = LQ_SD_REFS * (LQ_SD_GRAD_W + LQ_SD_STEP_MAX);
  localparam integer ACCS_W   = LQ_SD_REFS * LQ_SD_ACC_W;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire dp_rst_n;
  input wire dp_in_reset;

  input wire in_valid;
  input wire hold;

  input wire met_valid_i1;
  input wire [LQ_SD_TAG_W-1:0] met_tag_i1;
  input wire [DATA_W-1:0] met_data_i1;

  input wire dec_valid_c1;
  input wire [LQ_SD_TAG_W-1:0] dec_tag_c1;
  input wire [DEC_W-1:0] dec_level_c1;

  input wire cfg_run;
  input wire cfg_track;
  input wire [LQ_SD_STEP_W-1:0] cfg_step_acq;
  input wire [LQ_SD_STEP_W-1:0] cfg_step_trk;
  input wire [LQ_SD_INTVL_W-1:0] cfg_commit_intvl;
  input wire [LQ_SD_UNIT_W-1:0] cfg_ref_unit;

  input wire reg_shadow_we;
  input wire [INDEX_W-1:0] reg_shadow_index;
  input wire [LQ_SD_REF_W-1:0] reg_shadow_value;
  input wire reg_commit;

  output wire adp_set_load;
  output wire [LQ_SD_REFS_W-1:0] adp_set_refs;
  output wire [LQ_SD_TAG_W-1:0] adp_set_tag;

  output wire [LQ_SD_REFS_W-1:0] adp_shadow_refs;
  output wire [LQ_SD_REFS_W-1:0] adp_active_refs;
  output wire [LQ_SD_TAG_W-1:0] adp_tag;
  output wire adp_busy;
  output wire adp_pending;
  output wire [LQ_SD_COUNT_W-1:0] adp_commit_count;
  output wire [LQ_SD_COUNT_W-1:0] adp_update_count;

  output wire adp_err_valid;
  output wire [ERRS_W-1:0] adp_err_data;

  // ==========================================================================
  // Update words and errors
  // ==========================================================================
  wire                     adp_update;
  wire [  LQ_SD_ROT_W-1:0] adp_rotation;
  wire [LQ_SD_TRACK_W-1:0] adp_track_count;
  wire                     adp_update_i1;
  wire                     adp_valid_c1;
  wire [  LQ_SD_TAG_W-1:0] adp_tag_c1;
  wire [ LQ_SD_REFS_W-1:0] adp_refs_c1;
  wire                     adp_update_e1;
  wire [ LQ_SD_STEP_W-1:0] adp_step_e1;
  wire [      TRANS_W-1:0] adp_trans_e1;

  lq_sd_adapt_error #(
      .LANES      (LANES),
      .BLOCK      (BLOCK),
      .ADAPT_LANES(ADAPT_LANES)
  ) u_error (
      .clk            (clk),
      .dp_rst_n       (dp_rst_n),
      .in_valid       (in_valid),
      .hold           (hold),
      .cfg_run        (cfg_run),
      .cfg_track      (cfg_track),
      .cfg_step_acq   (cfg_step_acq),
      .cfg_step_trk   (cfg_step_trk),
      .met_valid_i1   (met_valid_i1),
      .met_tag_i1     (met_tag_i1),
      .met_data_i1    (met_data_i1),
      .adp_active_refs(adp_active_refs),
      .dec_valid_c1   (dec_valid_c1),
      .dec_level_c1   (dec_level_c1),
      .adp_update     (adp_update),
      .adp_rotation   (adp_rotation),
      .adp_track_count(adp_track_count),
      .adp_update_i1  (adp_update_i1),
      .adp_valid_c1   (adp_valid_c1),
      .adp_tag_c1     (adp_tag_c1),
      .adp_refs_c1    (adp_refs_c1),
      .adp_err_valid  (adp_err_valid),
      .adp_err_data   (adp_err_data),
      .adp_update_e1  (adp_update_e1),
      .adp_step_e1    (adp_step_e1),
      .adp_trans_e1   (adp_trans_e1)
  );

  // ==========================================================================
  // Gradients
  // ==========================================================================
  wire [ GRADS_W-1:0] adp_grad_g1;
  wire                adp_update_g2;
  wire [DELTAS_W-1:0] adp_delta_g2;

  lq_sd_adapt_grad #(
      .LANES      (LANES),
      .BLOCK      (BLOCK),
      .ADAPT_LANES(ADAPT_LANES)
  ) u_grad (
      .clk          (clk),
      .dp_rst_n     (dp_rst_n),
      .adp_update_e1(adp_update_e1),
      .adp_step_e1  (adp_step_e1),
      .adp_trans_e1 (adp_trans_e1),
      .adp_err_data (adp_err_data),
      .adp_grad_g1  (adp_grad_g1),
      .adp_update_g2(adp_update_g2),
      .adp_delta_g2 (adp_delta_g2)
  );

  // ==========================================================================
  // Accumulators, sets and commits
  // ==========================================================================
  wire [       ACCS_W-1:0] adp_acc;
  wire                     adp_apply;
  wire                     adp_request;
  wire                     adp_pending_soft;
  wire                     adp_pending_adapt;
  wire [LQ_SD_INTVL_W-1:0] adp_interval;

  lq_sd_adapt_set #(
      .LANES      (LANES),
      .BLOCK      (BLOCK),
      .ADAPT_LANES(ADAPT_LANES)
  ) u_set (
      .clk              (clk),
      .rst_n            (rst_n),
      .dp_rst_n         (dp_rst_n),
      .dp_in_reset      (dp_in_reset),
      .in_valid         (in_valid),
      .hold             (hold),
      .cfg_run          (cfg_run),
      .cfg_commit_intvl (cfg_commit_intvl),
      .cfg_ref_unit     (cfg_ref_unit),
      .reg_shadow_we    (reg_shadow_we),
      .reg_shadow_index (reg_shadow_index),
      .reg_shadow_value (reg_shadow_value),
      .reg_commit       (reg_commit),
      .adp_update_g2    (adp_update_g2),
      .adp_delta_g2     (adp_delta_g2),
      .adp_acc          (adp_acc),
      .adp_apply        (adp_apply),
      .adp_request      (adp_request),
      .adp_pending_soft (adp_pending_soft),
      .adp_pending_adapt(adp_pending_adapt),
      .adp_interval     (adp_interval),
      .adp_set_load     (adp_set_load),
      .adp_set_refs     (adp_set_refs),
      .adp_set_tag      (adp_set_tag),
      .adp_shadow_refs  (adp_shadow_refs),
      .adp_active_refs  (adp_active_refs),
      .adp_tag          (adp_tag),
      .adp_busy         (adp_busy),
      .adp_pending      (adp_pending),
      .adp_commit_count (adp_commit_count),
      .adp_update_count (adp_update_count)
  );

  // ==========================================================================
  // Checker-only signals
  // ==========================================================================
  // The word tags, the carried references at C1 and the inner state below
  // are read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire adp_unused = &{
    1'b0,
    dec_tag_c1,
    adp_update,
    adp_rotation,
    adp_track_count,
    adp_update_i1,
    adp_valid_c1,
    adp_tag_c1,
    adp_refs_c1,
    adp_grad_g1,
    adp_acc,
    adp_apply,
    adp_request,
    adp_pending_soft,
    adp_pending_adapt,
    adp_interval
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
