// ============================================================================
// lq_tic_bind.sv : Lorca-TIC checker bindings
// ============================================================================

// Cover points
bind lq_tic lq_tic_top_cover #(
    .LANES  (LANES),
    .SUBADCS(SUBADCS)
) u_top_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .eng_rst_n      (tic_eng_rst_n),
    .soft_reset     (reg_ctrl_soft_reset),
    .soft_reset_next(reg_ctrl_soft_reset_next),
    .seq_state      (seq_state),
    .seq_sample     (seq_sample),
    .seq_commit     (seq_commit),
    .adc_data       (adc_data)
);

bind lq_tic_seq lq_tic_seq_cover #(
    .LANES  (LANES),
    .SUBADCS(SUBADCS)
) u_seq_cover (
    .clk             (clk),
    .eng_rst_n       (rst_n),
    .adc_valid       (adc_valid),
    .hold            (hold),
    .cfg_run         (cfg_run),
    .seq_accept_prev (seq_accept_prev),
    .seq_state       (seq_state),
    .seq_state_next  (seq_state_next),
    .seq_phase       (seq_phase),
    .seq_phase_next  (seq_phase_next),
    .seq_timer       (seq_timer),
    .seq_win_count   (seq_win_count),
    .seq_track       (seq_track),
    .seq_win_decimate(seq_win_decimate),
    .seq_sample      (seq_sample),
    .seq_discard     (seq_discard),
    .seq_decide      (seq_decide),
    .seq_low_held    (seq_low_held),
    .seq_applied     (seq_applied),
    .seq_int_lock    (seq_int_lock)
);

bind lq_tic_loop lq_tic_loop_cover u_loop_cover (
    .clk      (clk),
    .eng_rst_n(eng_rst_n),
    .loop_rail(loop_rail)
);

bind lq_tic_regs lq_tic_regs_cover u_regs_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .apb_access(apb_access),
    .pwrite    (pwrite),
    .pslverr   (pslverr),
    .hit_code  (hit_code),
    .int_set   (int_set),
    .int_clear (int_clear)
);
// Assertion checkers
bind lq_tic_stats lq_tic_stats_sva #(
    .LANES  (LANES),
    .SUBADCS(SUBADCS),
    .STAT_W (LQ_TIC_STAT_W)
) u_stats_sva (
    .clk        (clk),
    .eng_rst_n  (eng_rst_n),
    .adc_valid  (adc_valid),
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

bind lq_tic_seq lq_tic_seq_sva #(
    .LANES  (LANES),
    .SUBADCS(SUBADCS)
) u_seq_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .adc_valid  (adc_valid),
    .hold       (hold),
    .cfg_run    (cfg_run),
    .cfg_settle (cfg_settle),
    .seq_sample (seq_sample),
    .seq_last   (seq_last),
    .seq_discard(seq_discard),
    .seq_commit (seq_commit),
    .seq_state  (seq_state)
);

bind lq_tic_loop lq_tic_loop_sva #(
    .LANES  (LANES),
    .SUBADCS(SUBADCS)
) u_loop_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .eng_rst_n     (eng_rst_n),
    .seq_commit    (seq_commit),
    .seq_loops     (seq_loops),
    .cfg_max_step  (cfg_max_step),
    .reg_code_we   (reg_code_we),
    .reg_code_index(reg_code_index),
    .trim_offset   (trim_offset),
    .trim_gain     (trim_gain),
    .trim_skew     (trim_skew),
    .loop_code_load(loop_code_load)
);

bind lq_tic_regs lq_tic_apb_sva u_apb_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .paddr      (paddr),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .prdata     (prdata),
    .pready     (pready),
    .pslverr    (pslverr),
    .cfg_run    (cfg_run),
    .reg_code_we(reg_code_we)
);
