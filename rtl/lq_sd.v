// ============================================================================
// lq_sd.v : 1+D sequence detector top
// ============================================================================

module lq_sd #(
    parameter integer LANES       = 320,
    parameter integer BLOCK       = 32,
    parameter integer ADAPT_LANES = 10
) (
    clk,
    rst_n,
    in_valid,
    in_data,
    hold,
    dec_valid,
    dec_data,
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
  `include "lq_sd_defs.vh"
  `include "lq_sd_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer DATA_W       = LANES * LQ_SD_SAMPLE_W;
  localparam integer DEC_W        = LANES * LQ_SD_SYM_W;
  localparam integer BM_BUS_W     = LANES * LQ_SD_ENTRIES * LQ_SD_BM_W;
  localparam integer METRIC_BUS_W = LQ_SD_HALVES * LQ_SD_ENTRIES * LQ_SD_HM_W;
  localparam integer SURV_BUS_W   = LQ_SD_HALVES * LQ_SD_ENTRIES * LQ_SD_HS_W;
  localparam integer ERR_BUS_W    = ADAPT_LANES * LQ_SD_ERR_W;
  localparam integer INDEX_W      = $clog2(LQ_SD_REFS);
  localparam integer ERR_HI_W     = LQ_SD_ERRPOW_W - LQ_SD_DATA_W;
  localparam integer PRBS_COUNT_W = 2 * LQ_SD_DATA_W;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire in_valid;
  input wire [DATA_W-1:0] in_data;
  input wire hold;

  output wire dec_valid;
  output wire [DEC_W-1:0] dec_data;

  input wire [LQ_SD_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [LQ_SD_DATA_W-1:0] pwdata;
  output wire [LQ_SD_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // ---------------------------------------------------------------------------
  // Parameter check
  // ---------------------------------------------------------------------------
  // An illegal size instantiates a module that does not exist, so that lint
  // and synthesis stop at elaboration with its name.
  localparam BLOCK_LEGAL = (BLOCK >= 4) && (BLOCK <= 64) && ((BLOCK & (BLOCK - 1)) == 0);
  localparam LANES_LEGAL = (LANES >= BLOCK) && (LANES <= 4096) && (LANES % BLOCK == 0);
  localparam ADAPT_LEGAL = (ADAPT_LANES >= 1) && (ADAPT_LANES <= 16) && (LANES % ADAPT_LANES == 0);

  generate
    if (!(BLOCK_LEGAL && LANES_LEGAL && ADAPT_LEGAL)) begin : g_size_check
      lq_error_illegal_sd_size u_size_check ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  wire sd_rst_n;
  wire sd_dp_rst_n;
  wire reg_ctrl_dp_reset;
  wire reg_ctrl_dp_reset_next;

  // One synchronizer releases the register file and the datapath
  // on the same edge. CTRL.DP_RESET enters as data.
  lq_reset_sync u_reset_sync (
      .clk       (clk),
      .arst_n    (rst_n),
      .srst      (reg_ctrl_dp_reset),
      .srst_next (reg_ctrl_dp_reset_next),
      .rst_n     (sd_rst_n),
      .soft_rst_n(sd_dp_rst_n)
  );

  // The datapath ignores the stream and hold while it is in reset
  wire                      dp_in_reset = ~sd_dp_rst_n;
  wire                      dp_in_valid = in_valid & sd_dp_rst_n;
  wire                      dp_hold = hold & sd_dp_rst_n;

  // ---------------------------------------------------------------------------
  // Unit outputs
  // ---------------------------------------------------------------------------
  wire                      cfg_precode;
  wire                      cfg_run;
  wire                      cfg_track;
  wire [  LQ_SD_STEP_W-1:0] cfg_step_acq;
  wire [  LQ_SD_STEP_W-1:0] cfg_step_trk;
  wire [ LQ_SD_INTVL_W-1:0] cfg_commit_intvl;
  wire [  LQ_SD_UNIT_W-1:0] cfg_ref_unit;
  wire [LQ_SD_WINDOW_W-1:0] cfg_err_window;
  wire                      cfg_prbs_en;
  wire                      reg_shadow_we;
  wire [       INDEX_W-1:0] reg_shadow_index;
  wire [   LQ_SD_REF_W-1:0] reg_shadow_value;
  wire                      reg_commit;
  wire                      reg_prbs_clear;
  wire                      reg_err_lo_read;
  wire                      reg_prbs_lo_read;

  wire                      met_valid_i1;
  wire [   LQ_SD_TAG_W-1:0] met_tag_i1;
  wire [        DATA_W-1:0] met_data_i1;
  wire                      met_valid_m1;
  wire [   LQ_SD_TAG_W-1:0] met_tag_m1;
  wire [      BM_BUS_W-1:0] met_bm_m1;

  wire                      tree_valid_t;
  wire [   LQ_SD_TAG_W-1:0] tree_tag_t;
  wire [  METRIC_BUS_W-1:0] tree_metric_t;
  wire [    SURV_BUS_W-1:0] tree_surv_t;

  wire                      dec_valid_c1;
  wire [   LQ_SD_TAG_W-1:0] dec_tag_c1;
  wire [         DEC_W-1:0] dec_level_c1;

  wire                      adp_set_load;
  wire [  LQ_SD_REFS_W-1:0] adp_set_refs;
  wire [   LQ_SD_TAG_W-1:0] adp_set_tag;
  wire [  LQ_SD_REFS_W-1:0] adp_shadow_refs;
  wire [  LQ_SD_REFS_W-1:0] adp_active_refs;
  wire [   LQ_SD_TAG_W-1:0] adp_tag;
  wire                      adp_busy;
  wire                      adp_pending;
  wire [ LQ_SD_COUNT_W-1:0] adp_commit_count;
  wire [ LQ_SD_COUNT_W-1:0] adp_update_count;
  wire                      adp_err_valid;
  wire [     ERR_BUS_W-1:0] adp_err_data;

  wire [LQ_SD_ERRPOW_W-1:0] mon_err_power;
  wire [      ERR_HI_W-1:0] mon_err_hi_copy;
  wire [LQ_SD_WINCNT_W-1:0] mon_err_windows;
  wire                      mon_prbs_lock;
  wire [  PRBS_COUNT_W-1:0] mon_prbs_count;
  wire [  LQ_SD_DATA_W-1:0] mon_prbs_hi_copy;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  lq_sd_regs #(
      .LANES      (LANES),
      .BLOCK      (BLOCK),
      .ADAPT_LANES(ADAPT_LANES)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (sd_rst_n),
      .paddr                 (paddr),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .pwdata                (pwdata),
      .prdata                (prdata),
      .pready                (pready),
      .pslverr               (pslverr),
      .dp_in_reset           (dp_in_reset),
      .reg_ctrl_dp_reset     (reg_ctrl_dp_reset),
      .reg_ctrl_dp_reset_next(reg_ctrl_dp_reset_next),
      .cfg_precode           (cfg_precode),
      .cfg_run               (cfg_run),
      .cfg_track             (cfg_track),
      .cfg_step_acq          (cfg_step_acq),
      .cfg_step_trk          (cfg_step_trk),
      .cfg_commit_intvl      (cfg_commit_intvl),
      .cfg_ref_unit          (cfg_ref_unit),
      .cfg_err_window        (cfg_err_window),
      .cfg_prbs_en           (cfg_prbs_en),
      .reg_shadow_we         (reg_shadow_we),
      .reg_shadow_index      (reg_shadow_index),
      .reg_shadow_value      (reg_shadow_value),
      .reg_commit            (reg_commit),
      .reg_prbs_clear        (reg_prbs_clear),
      .reg_err_lo_read       (reg_err_lo_read),
      .reg_prbs_lo_read      (reg_prbs_lo_read),
      .adp_shadow_refs       (adp_shadow_refs),
      .adp_active_refs       (adp_active_refs),
      .adp_tag               (adp_tag),
      .adp_busy              (adp_busy),
      .adp_pending           (adp_pending),
      .adp_commit_count      (adp_commit_count),
      .adp_update_count      (adp_update_count),
      .mon_err_power         (mon_err_power),
      .mon_err_hi_copy       (mon_err_hi_copy),
      .mon_err_windows       (mon_err_windows),
      .mon_prbs_lock         (mon_prbs_lock),
      .mon_prbs_count        (mon_prbs_count),
      .mon_prbs_hi_copy      (mon_prbs_hi_copy)
  );

  // ---------------------------------------------------------------------------
  // Detection
  // ---------------------------------------------------------------------------
  lq_sd_metric #(
      .LANES      (LANES),
      .BLOCK      (BLOCK),
      .ADAPT_LANES(ADAPT_LANES)
  ) u_metric (
      .clk         (clk),
      .rst_n       (sd_rst_n),
      .dp_rst_n    (sd_dp_rst_n),
      .in_valid    (dp_in_valid),
      .in_data     (in_data),
      .adp_set_load(adp_set_load),
      .adp_set_refs(adp_set_refs),
      .adp_set_tag (adp_set_tag),
      .met_valid_i1(met_valid_i1),
      .met_tag_i1  (met_tag_i1),
      .met_data_i1 (met_data_i1),
      .met_valid_m1(met_valid_m1),
      .met_tag_m1  (met_tag_m1),
      .met_bm_m1   (met_bm_m1)
  );

  lq_sd_tree #(
      .LANES      (LANES),
      .BLOCK      (BLOCK),
      .ADAPT_LANES(ADAPT_LANES)
  ) u_tree (
      .clk          (clk),
      .dp_rst_n     (sd_dp_rst_n),
      .met_valid_m1 (met_valid_m1),
      .met_tag_m1   (met_tag_m1),
      .met_bm_m1    (met_bm_m1),
      .tree_valid_t (tree_valid_t),
      .tree_tag_t   (tree_tag_t),
      .tree_metric_t(tree_metric_t),
      .tree_surv_t  (tree_surv_t)
  );

  lq_sd_decide #(
      .LANES      (LANES),
      .BLOCK      (BLOCK),
      .ADAPT_LANES(ADAPT_LANES)
  ) u_decide (
      .clk          (clk),
      .dp_rst_n     (sd_dp_rst_n),
      .tree_valid_t (tree_valid_t),
      .tree_tag_t   (tree_tag_t),
      .tree_metric_t(tree_metric_t),
      .tree_surv_t  (tree_surv_t),
      .dec_valid_c1 (dec_valid_c1),
      .dec_tag_c1   (dec_tag_c1),
      .dec_level_c1 (dec_level_c1)
  );

  lq_sd_out #(
      .LANES      (LANES),
      .BLOCK      (BLOCK),
      .ADAPT_LANES(ADAPT_LANES)
  ) u_out (
      .clk         (clk),
      .dp_rst_n    (sd_dp_rst_n),
      .dec_valid_c1(dec_valid_c1),
      .dec_level_c1(dec_level_c1),
      .cfg_precode (cfg_precode),
      .dec_valid   (dec_valid),
      .dec_data    (dec_data)
  );

  // ---------------------------------------------------------------------------
  // Adaptation and monitor
  // ---------------------------------------------------------------------------
  lq_sd_adapt #(
      .LANES      (LANES),
      .BLOCK      (BLOCK),
      .ADAPT_LANES(ADAPT_LANES)
  ) u_adapt (
      .clk             (clk),
      .rst_n           (sd_rst_n),
      .dp_rst_n        (sd_dp_rst_n),
      .dp_in_reset     (dp_in_reset),
      .in_valid        (dp_in_valid),
      .hold            (dp_hold),
      .met_valid_i1    (met_valid_i1),
      .met_tag_i1      (met_tag_i1),
      .met_data_i1     (met_data_i1),
      .dec_valid_c1    (dec_valid_c1),
      .dec_tag_c1      (dec_tag_c1),
      .dec_level_c1    (dec_level_c1),
      .cfg_run         (cfg_run),
      .cfg_track       (cfg_track),
      .cfg_step_acq    (cfg_step_acq),
      .cfg_step_trk    (cfg_step_trk),
      .cfg_commit_intvl(cfg_commit_intvl),
      .cfg_ref_unit    (cfg_ref_unit),
      .reg_shadow_we   (reg_shadow_we),
      .reg_shadow_index(reg_shadow_index),
      .reg_shadow_value(reg_shadow_value),
      .reg_commit      (reg_commit),
      .adp_set_load    (adp_set_load),
      .adp_set_refs    (adp_set_refs),
      .adp_set_tag     (adp_set_tag),
      .adp_shadow_refs (adp_shadow_refs),
      .adp_active_refs (adp_active_refs),
      .adp_tag         (adp_tag),
      .adp_busy        (adp_busy),
      .adp_pending     (adp_pending),
      .adp_commit_count(adp_commit_count),
      .adp_update_count(adp_update_count),
      .adp_err_valid   (adp_err_valid),
      .adp_err_data    (adp_err_data)
  );

  lq_sd_monitor #(
      .LANES      (LANES),
      .BLOCK      (BLOCK),
      .ADAPT_LANES(ADAPT_LANES)
  ) u_monitor (
      .clk             (clk),
      .dp_rst_n        (sd_dp_rst_n),
      .adp_err_valid   (adp_err_valid),
      .adp_err_data    (adp_err_data),
      .cfg_err_window  (cfg_err_window),
      .reg_err_lo_read (reg_err_lo_read),
      .dec_valid       (dec_valid),
      .dec_data        (dec_data),
      .cfg_prbs_en     (cfg_prbs_en),
      .reg_prbs_clear  (reg_prbs_clear),
      .reg_prbs_lo_read(reg_prbs_lo_read),
      .mon_err_power   (mon_err_power),
      .mon_err_hi_copy (mon_err_hi_copy),
      .mon_err_windows (mon_err_windows),
      .mon_prbs_lock   (mon_prbs_lock),
      .mon_prbs_count  (mon_prbs_count),
      .mon_prbs_hi_copy(mon_prbs_hi_copy)
  );

endmodule
