// ============================================================================
// lq_sd_bind.sv : Lorca-SD checker bindings
// ============================================================================

// Detection pipeline, with the carry inside the decision unit
bind lq_sd lq_sd_datapath_sva #(
    .LANES      (LANES),
    .BLOCK      (BLOCK),
    .ADAPT_LANES(ADAPT_LANES)
) u_datapath_sva (
    .clk             (clk),
    .dp_rst_n        (sd_dp_rst_n),
    .in_valid        (dp_in_valid),
    .adp_set_tag     (adp_set_tag),
    .met_valid_i1    (met_valid_i1),
    .met_tag_i1      (met_tag_i1),
    .met_valid_m1    (met_valid_m1),
    .met_tag_m1      (met_tag_m1),
    .tree_valid_t    (tree_valid_t),
    .tree_tag_t      (tree_tag_t),
    .tree_metric_t   (tree_metric_t),
    .tree_surv_t     (tree_surv_t),
    .dec_valid_c1    (dec_valid_c1),
    .dec_tag_c1      (dec_tag_c1),
    .dec_level_c1    (dec_level_c1),
    .dec_carry_load  (u_decide.dec_carry_load),
    .dec_carry_alpha (u_decide.dec_carry_alpha),
    .dec_carry_metric(u_decide.dec_carry_metric),
    .dec_carry_surv  (u_decide.dec_carry_surv)
);

bind lq_sd_decide lq_sd_fold_sva #(
    .LANES      (LANES),
    .BLOCK      (BLOCK),
    .ADAPT_LANES(ADAPT_LANES)
) u_fold_sva (
    .clk          (clk),
    .dp_rst_n     (dp_rst_n),
    .tree_valid_t (tree_valid_t),
    .tree_tag_t   (tree_tag_t),
    .tree_metric_t(tree_metric_t),
    .tree_surv_t  (tree_surv_t),
    .dec_valid_c1 (dec_valid_c1),
    .dec_tag_c1   (dec_tag_c1),
    .dec_level_c1 (dec_level_c1)
);

// Register file
bind lq_sd_regs lq_sd_apb_sva u_apb_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .pin_rst_n        (lq_sd.rst_n),
    .paddr            (paddr),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .pwdata           (pwdata),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .dp_in_reset      (dp_in_reset),
    .reg_ctrl_dp_reset(reg_ctrl_dp_reset),
    .adp_busy         (adp_busy),
    .adp_pending      (adp_pending),
    .reg_shadow_we    (reg_shadow_we),
    .reg_commit       (reg_commit),
    .reg_prbs_clear   (reg_prbs_clear),
    .reg_err_lo_read  (reg_err_lo_read),
    .reg_prbs_lo_read (reg_prbs_lo_read)
);

// Adaptation
bind lq_sd_adapt lq_sd_adapt_sva #(
    .LANES      (LANES),
    .BLOCK      (BLOCK),
    .ADAPT_LANES(ADAPT_LANES)
) u_adapt_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .dp_rst_n         (dp_rst_n),
    .dp_in_reset      (dp_in_reset),
    .in_valid         (in_valid),
    .hold             (hold),
    .met_valid_i1     (met_valid_i1),
    .met_tag_i1       (met_tag_i1),
    .dec_valid_c1     (dec_valid_c1),
    .dec_tag_c1       (dec_tag_c1),
    .cfg_run          (cfg_run),
    .cfg_commit_intvl (cfg_commit_intvl),
    .reg_shadow_we    (reg_shadow_we),
    .reg_shadow_index (reg_shadow_index),
    .reg_shadow_value (reg_shadow_value),
    .reg_commit       (reg_commit),
    .adp_set_load     (adp_set_load),
    .adp_set_refs     (adp_set_refs),
    .adp_set_tag      (adp_set_tag),
    .adp_shadow_refs  (adp_shadow_refs),
    .adp_active_refs  (adp_active_refs),
    .adp_tag          (adp_tag),
    .adp_busy         (adp_busy),
    .adp_pending      (adp_pending),
    .adp_commit_count (adp_commit_count),
    .adp_update_count (adp_update_count),
    .adp_err_valid    (adp_err_valid),
    .adp_update       (adp_update),
    .adp_valid_c1     (adp_valid_c1),
    .adp_tag_c1       (adp_tag_c1),
    .adp_refs_c1      (adp_refs_c1),
    .adp_acc          (adp_acc),
    .adp_apply        (adp_apply),
    .adp_request      (adp_request),
    .adp_pending_soft (adp_pending_soft),
    .adp_pending_adapt(adp_pending_adapt),
    .adp_interval     (adp_interval),
    .adp_update_g2    (adp_update_g2),
    .adp_delta_g2     (adp_delta_g2)
);

// Cover points
bind lq_sd lq_sd_top_cover #(
    .LANES(LANES)
) u_top_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .sd_rst_n   (sd_rst_n),
    .sd_dp_rst_n(sd_dp_rst_n),
    .in_valid   (in_valid),
    .dp_in_valid(dp_in_valid),
    .in_data    (in_data)
);

bind lq_sd_regs lq_sd_regs_cover u_regs_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .paddr      (paddr),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .pready     (pready),
    .pslverr    (pslverr),
    .dp_in_reset(dp_in_reset),
    .adp_busy   (adp_busy),
    .adp_pending(adp_pending)
);

bind lq_sd_adapt_set lq_sd_set_cover #(
    .LANES      (LANES),
    .BLOCK      (BLOCK),
    .ADAPT_LANES(ADAPT_LANES)
) u_set_cover (
    .clk              (clk),
    .dp_rst_n         (dp_rst_n),
    .dp_in_reset      (dp_in_reset),
    .hold             (hold),
    .cfg_run          (cfg_run),
    .cfg_commit_intvl (cfg_commit_intvl),
    .reg_shadow_we    (reg_shadow_we),
    .reg_commit       (reg_commit),
    .adp_update_g2    (adp_update_g2),
    .adp_delta_g2     (adp_delta_g2),
    .adp_acc          (adp_acc),
    .adp_apply        (adp_apply),
    .adp_request      (adp_request),
    .adp_pending_soft (adp_pending_soft),
    .adp_pending_adapt(adp_pending_adapt),
    .adp_tag          (adp_tag),
    .adp_drain        (adp_drain)
);

bind lq_sd_adapt_error lq_sd_rotation_cover #(
    .LANES      (LANES),
    .BLOCK      (BLOCK),
    .ADAPT_LANES(ADAPT_LANES)
) u_rotation_cover (
    .clk         (clk),
    .dp_rst_n    (dp_rst_n),
    .cfg_track   (cfg_track),
    .adp_update  (adp_update),
    .adp_rotation(adp_rotation)
);

bind lq_sd_monitor lq_sd_monitor_cover #(
    .WORDS_W(WORDS_W)
) u_monitor_cover (
    .clk           (clk),
    .dp_rst_n      (dp_rst_n),
    .cfg_err_window(cfg_err_window),
    .mon_valid_q2  (mon_valid_q2),
    .mon_end_q2    (mon_end_q2),
    .mon_words_next(mon_words_next),
    .mon_close     (mon_close),
    .mon_prbs_lock (mon_prbs_lock)
);

bind lq_sd_out lq_sd_out_cover u_out_cover (
    .clk         (clk),
    .dp_rst_n    (dp_rst_n),
    .dec_valid_c1(dec_valid_c1),
    .cfg_precode (cfg_precode)
);

bind lq_sd_decide lq_sd_carry_cover u_carry_cover (
    .clk           (clk),
    .dp_rst_n      (dp_rst_n),
    .dec_carry_load(dec_carry_load)
);
