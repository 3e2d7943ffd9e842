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
