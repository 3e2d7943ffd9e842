// ============================================================================
// lq_bind.sv : checker bindings for both variants
// ============================================================================

// Register file and stream
bind lq_regs lq_apb_sva #(
    .TRIM_REGS(TRIM_REGS)
) u_apb_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .reg_trim_wr      (reg_trim_wr),
    .reg_sat_clear    (reg_sat_clear),
    .reg_cal_start    (reg_cal_start),
    .reg_shadow_wr    (reg_shadow_wr),
    .reg_commit       (reg_commit),
    .reg_gate_clear   (reg_gate_clear),
    .reg_prbs_clear   (reg_prbs_clear),
    .reg_seq_start    (reg_seq_start),
    .pin_rst_n        (lq_core.rst_n),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .dp_rst_active    (dp_rst_active),
    .reg_ctrl_dp_reset(reg_ctrl_dp_reset),
    .bus_write        (bus_write),
    .blk_adapt_error  (blk_adapt_error)
);

bind lq_core lq_stream_sva #(
    .LANES(LANES),
    .DFE  (DFE)
) u_stream_sva (
    .clk      (clk),
    .dp_rst_n (core_dp_rst_n),
    .adc_valid(adc_valid),
    .dec_valid(dec_valid),
    .dec_data (dec_data)
);

bind lq_core lq_core_sva #(
    .PHASE_W(LQ_PHASE_W)
) u_core_sva (
    .clk          (clk),
    .dp_rst_n     (core_dp_rst_n),
    .ctl_run_a    (ctl_run_a),
    .ctl_halt_a   (ctl_halt_a),
    .ctl_halt_t   (ctl_halt_t),
    .adp_commit   (adp_commit),
    .reg_shadow_wr(reg_shadow_wr),
    .reg_commit   (reg_commit),
    .reg_phase_wr (reg_phase_wr),
    .phase_code   (phase_code)
);

// Ingress
bind lq_ingress lq_ingress_sva #(
    .LANES(LANES)
) u_ingress_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ing_valid_i1      (ing_valid_i1),
    .ing_valid_i2      (ing_valid_i2),
    .ing_phase_i1      (ing_phase_i1),
    .reg_trim_wr       (reg_trim_wr),
    .reg_sat_clear     (reg_sat_clear),
    .reg_cal_start     (reg_cal_start),
    .ing_trim          (ing_trim),
    .ing_sat_count     (ing_sat_count),
    .ing_los           (ing_los),
    .ing_los_set       (ing_los_set),
    .ing_los_clear     (ing_los_clear),
    .ing_cal_busy      (ing_cal_busy),
    .ing_cal_done      (ing_cal_done),
    .ing_cal_ampl      (ing_cal_ampl),
    .ing_cal_ampl_valid(ing_cal_ampl_valid),
    .ing_cal_seed      (ing_cal_seed),
    .cal_close         (u_cal.cal_close),
    .cal_none          (u_cal.cal_none),
    .cal_shift         (u_cal.cal_shift),
    .cal_acc           (u_cal.cal_acc)
);

// Coefficient sets and tags
bind lq_coef lq_coef_sva #(
    .DFE(DFE)
) u_coef_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .reg_shadow_wr    (reg_shadow_wr),
    .reg_commit       (reg_commit),
    .reg_gate_clear   (reg_gate_clear),
    .adp_shadow_wr    (adp_shadow_wr),
    .adp_commit       (adp_commit),
    .ing_los          (ing_los),
    .ing_valid_i1     (ing_valid_i1),
    .coef_coefs       (coef_coefs),
    .coef_gated       (coef_gated),
    .coef_tag         (coef_tag),
    .coef_set         (coef_set),
    .coef_pending     (coef_pending),
    .coef_commit_count(coef_commit_count),
    .coef_shadow_h1   (coef_shadow_h1)
);

bind lq_ffe lq_tag_sva #(
    .DEPTH      (1),
    .OUT_HAS_SET(1'b1)
) u_tag_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (ing_valid_i2),
    .in_tag   (coef_tag),
    .in_set   (coef_set),
    .out_valid(ffe_valid_f1),
    .out_tag  (ffe_tag_f1),
    .out_set  (ffe_set_f1)
);

bind lq_slicer lq_tag_sva #(
    .DEPTH      (1),
    .OUT_HAS_SET(1'b0)
) u_tag_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (ffe_valid_f1),
    .in_tag   (ffe_tag_f1),
    .in_set   (ffe_set_f1),
    .out_valid(slc_valid_s1),
    .out_tag  (slc_tag_s1),
    .out_set  (ffe_set_f1)
);

bind lq_dfe lq_tag_sva #(
    .DEPTH      (4),
    .OUT_HAS_SET(1'b0)
) u_tag_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (ffe_valid_f1),
    .in_tag   (ffe_tag_f1),
    .in_set   (ffe_set_f1),
    .out_valid(dfe_valid_d4),
    .out_tag  (dfe_tag_d4),
    .out_set  (ffe_set_f1)
);

// DFE
bind lq_dfe lq_dfe_sva #(
    .LANES(LANES)
) u_dfe_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ffe_valid_f1  (ffe_valid_f1),
    .ffe_z_f1      (ffe_z_f1),
    .ffe_tag_f1    (ffe_tag_f1),
    .ffe_set_f1    (ffe_set_f1),
    .adp_sel_f1    (adp_sel_f1),
    .mon_lane_f1   (mon_lane_f1),
    .dfe_valid_d4  (dfe_valid_d4),
    .dfe_dec_d4    (dfe_dec_d4),
    .dfe_tag_d4    (dfe_tag_d4),
    .dfe_yhat_d4   (dfe_yhat_d4),
    .dfe_prev_d4   (dfe_prev_d4),
    .dfe_carry_d4  (dfe_carry_d4),
    .dfe_set_tag_d4(dfe_set_tag_d4)
);

// FFE
bind lq_ffe lq_ffe_sva #(
    .LANES(LANES)
) u_ffe_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .ing_valid_i2    (ing_valid_i2),
    .coef_load       (coef_load),
    .coef_next_coefs (coef_next_coefs),
    .coef_next_gated (coef_next_gated),
    .ffe_one_i2      (ffe_one_i2),
    .ffe_two_i2      (ffe_two_i2),
    .ffe_neg_i2      (ffe_neg_i2),
    .ffe_fix_sum_i2  (ffe_fix_sum_i2),
    .ffe_fix_carry_i2(ffe_fix_carry_i2),
    .ffe_enable_i2   (ffe_enable_i2),
    .ffe_operand_i2  (ffe_operand_i2),
    .ffe_hist_f1     (ffe_hist_f1),
    .ffe_valid_f1    (ffe_valid_f1),
    .ffe_z_f1        (ffe_z_f1)
);

bind lq_slicer lq_slicer_sva #(
    .LANES(LANES)
) u_slicer_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .slc_valid_s1(slc_valid_s1),
    .slc_dec_s1  (slc_dec_s1),
    .slc_prev_s1 (slc_prev_s1)
);

// Monitor
bind lq_monitor lq_monitor_sva #(
    .LANES(LANES)
) u_monitor_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_mon_en      (cfg_mon_en),
    .cfg_mon_window  (cfg_mon_window),
    .cfg_prbs_en     (cfg_prbs_en),
    .reg_prbs_clear  (reg_prbs_clear),
    .reg_prbs_lo_read(reg_prbs_lo_read),
    .ing_valid_i2    (ing_valid_i2),
    .dec_valid_e     (dec_valid_e),
    .out_valid       (out_valid),
    .out_data        (out_data),
    .mon_lane_f1     (mon_lane_f1),
    .mon_lane_e      (mon_lane_e),
    .mon_index       (mon_index),
    .mon_take_e      (mon_take_e),
    .mon_last_e      (mon_last_e),
    .mon_errpow      (mon_errpow),
    .mon_errcnt      (mon_errcnt),
    .mon_count       (mon_count),
    .mon_hist        (mon_hist),
    .prbs_lock       (prbs_lock),
    .prbs_count      (prbs_count),
    .prbs_hi_copy    (prbs_hi_copy),
    .prbs_err_event  (prbs_err_event)
);

// Adaptation
bind lq_adapt lq_adapt_sva #(
    .LANES(LANES),
    .DFE  (DFE)
) u_adapt_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctl_halt_a      (ctl_halt_a),
    .ctl_halt_t      (ctl_halt_t),
    .ctl_track       (ctl_track),
    .cfg_commit_intvl(cfg_commit_intvl),
    .coef_main_pos   (coef_main_pos),
    .coef_adp_accept (coef_adp_accept),
    .reg_shadow_wr   (reg_shadow_wr),
    .reg_shadow_idx  (reg_shadow_idx),
    .ing_valid_i2    (ing_valid_i2),
    .dec_valid_e     (dec_valid_e),
    .adp_cold        (adp_cold),
    .adp_update_i2   (adp_update_i2),
    .adp_slot        (adp_slot),
    .adp_live_e      (adp_live_e),
    .adp_tok_a_e1    (adp_tok_a_e1),
    .adp_tok_t_e1    (adp_tok_t_e1),
    .adp_slot_e1     (adp_slot_e1),
    .adp_apply_e2    (adp_apply_e2),
    .adp_tap_acc     (adp_tap_acc),
    .adp_sel_f1      (adp_sel_f1),
    .adp_shadow_wr   (adp_shadow_wr),
    .adp_shadow_coefs(adp_shadow_coefs),
    .adp_shadow_h1   (adp_shadow_h1),
    .adp_shadow_thr  (adp_shadow_thr),
    .adp_commit      (adp_commit),
    .adp_gate_en     (adp_gate_en),
    .adp_gate_clear  (adp_gate_clear),
    .adp_levels      (adp_levels),
    .adp_update_count(adp_update_count),
    .adp_acq_done    (adp_acq_done),
    .adp_release     (adp_release),
    .adp_tim_valid_e1(adp_tim_valid_e1),
    .adp_tim_track_e1(adp_tim_track_e1),
    .adp_tim_x_e1    (adp_tim_x_e1),
    .adp_tim_dec_e1  (adp_tim_dec_e1),
    .ctl_run_a       (ctl_run_a),
    .ffe_ext         (ffe_ext),
    .adp_window_e1   (adp_window_e1),
    .adp_mode_e2     (adp_mode_e2),
    .coef_pending    (lq_core.coef_pending),
    .ing_los         (lq_core.ing_los),
    .ing_valid_i1    (lq_core.ing_valid_i1),
    .cfg_adapt_seed  (cfg_adapt_seed),
    .ctl_en_level    (ctl_en_level),
    .ing_cal_seed    (ing_cal_seed),
    .ing_cal_ampl    (ing_cal_ampl),
    .adp_level_acc   (adp_level_acc),
    .adp_thr_acc     (adp_thr_acc)
);

// Timing recovery
bind lq_timing lq_timing_sva u_timing_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_halt_t        (ctl_halt_t),
    .cfg_phase_step    (cfg_phase_step),
    .reg_phase_wr      (reg_phase_wr),
    .reg_wdata         (reg_wdata),
    .reg_rail_clear    (reg_rail_clear),
    .tim_update        (tim_update),
    .tim_step          (tim_step),
    .phase_code        (phase_code),
    .tim_rail          (tim_rail),
    .tim_rail_event    (tim_rail_event),
    .tim_integ         (tim_integ),
    .cfg_timing_bias   (cfg_timing_bias),
    .ing_cal_ampl      (ing_cal_ampl),
    .ing_cal_ampl_valid(ing_cal_ampl_valid),
    .ctl_bias_en       (ctl_bias_en),
    .tim_bias          (tim_bias)
);

bind lq_regs_adapt lq_timing_bias_sva #(
    .BIAS_RESET(TIMING_BIAS_RESET)
) u_timing_bias_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .write      (accept && hit_timing_bias),
    .timing_bias(timing_bias)
);

// Sequencer
bind lq_seq lq_seq_sva #(
    .DFE(DFE)
) u_seq_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_seq_en      (cfg_seq_en),
    .cfg_adapt_freeze(cfg_adapt_freeze),
    .cfg_timing_hold (cfg_timing_hold),
    .seq_start       (seq_start),
    .ing_los         (ing_los),
    .ing_cal_busy    (ing_cal_busy),
    .seq_cal_start   (seq_cal_start),
    .ctl_run_a       (ctl_run_a),
    .ctl_run_t       (ctl_run_t),
    .ctl_en_h1       (ctl_en_h1),
    .ctl_halt_a      (ctl_halt_a),
    .ctl_halt_t      (ctl_halt_t),
    .seq_step        (seq_step),
    .seq_done        (seq_done),
    .seq_frozen      (seq_frozen),
    .seq_done_event  (seq_done_event),
    .cfg_adapt_ffe   (cfg_adapt_ffe),
    .cfg_adapt_h1    (cfg_adapt_h1),
    .ctl_en_ffe      (ctl_en_ffe),
    .ctl_bias_en     (ctl_bias_en),
    .ing_valid_i1    (ing_valid_i1),
    .cfg_len_offset  (cfg_len_offset),
    .cfg_len_timing  (cfg_len_timing),
    .cfg_len_ffe     (cfg_len_ffe),
    .cfg_len_dfe     (cfg_len_dfe)
);

// Cover points
bind lq_regs lq_regs_cover u_regs_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .paddr         (paddr),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .pwdata        (pwdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .dp_rst_active (dp_rst_active),
    .ing_cal_busy  (ing_cal_busy),
    .coef_pending  (coef_pending),
    .ing_los_set   (ing_los_set),
    .ing_los_clear (ing_los_clear),
    .ing_sat_event (ing_sat_event),
    .ing_cal_done  (ing_cal_done),
    .tim_rail_event(tim_rail_event),
    .seq_done_event(seq_done_event),
    .prbs_err_event(prbs_err_event)
);

bind lq_ingress lq_ingress_cover #(
    .LANES(LANES)
) u_ingress_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .adc_valid    (adc_valid),
    .adc_data     (adc_data),
    .ing_valid_i1 (ing_valid_i1),
    .ing_phase_i1 (ing_phase_i1),
    .ing_trim     (ing_trim),
    .reg_sat_clear(reg_sat_clear),
    .ing_sat_event(ing_sat_event),
    .ing_los_set  (ing_los_set),
    .ing_los_clear(ing_los_clear)
);

bind lq_coef lq_coef_cover u_coef_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_gate_thresh  (cfg_gate_thresh),
    .cfg_gate_en      (cfg_gate_en),
    .reg_commit       (reg_commit),
    .adp_gate_en      (adp_gate_en),
    .ing_los          (ing_los),
    .ing_valid_i1     (ing_valid_i1),
    .coef_shadow_coefs(coef_shadow_coefs),
    .coef_shadow_gated(coef_shadow_gated),
    .coef_tag         (coef_tag),
    .coef_pending     (coef_pending),
    .coef_main_pos    (coef_main_pos),
    .coef_adp_accept  (coef_adp_accept)
);

bind lq_ffe lq_ffe_cover #(
    .LANES(LANES)
) u_ffe_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .ing_valid_i2(ing_valid_i2),
    .ffe_ext     (ffe_ext),
    .ffe_valid_f1(ffe_valid_f1),
    .ffe_z_f1    (ffe_z_f1)
);

bind lq_dfe lq_dfe_cover u_dfe_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .dfe_valid_d4(dfe_valid_d4),
    .dfe_carry_d4(dfe_carry_d4)
);

bind lq_adapt lq_adapt_cover u_adapt_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .ing_valid_i2   (ing_valid_i2),
    .adp_apply_e2   (adp_apply_e2),
    .coef_adp_accept(coef_adp_accept),
    .coef_main_pos  (coef_main_pos),
    .adp_tap_acc    (adp_tap_acc)
);

bind lq_timing lq_timing_cover u_timing_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .phase_code(phase_code)
);

bind lq_seq lq_seq_cover u_seq_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .ing_los   (ing_los),
    .seq_step  (seq_step),
    .seq_frozen(seq_frozen)
);

bind lq_monitor_prbs lq_prbs_cover #(
    .LANES(LANES)
) u_prbs_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .out_valid (out_valid),
    .prbs_lock (prbs_lock),
    .prbs_check(prbs_check)
);

// The request before the loss-of-signal mask is read inside the commit unit
bind lq_core lq_core_cover #(
    .DFE(DFE)
) u_core_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .core_rst_n       (core_rst_n),
    .core_dp_rst_n    (core_dp_rst_n),
    .reg_ctrl_dp_reset(reg_ctrl_dp_reset),
    .psel             (psel),
    .penable          (penable),
    .pready           (pready),
    .adc_valid        (adc_valid),
    .ing_los_set      (ing_los_set),
    .adp_request      (u_adapt.u_commit.adp_commit_e4),
    .adp_gate_clear   (adp_gate_clear),
    .adp_gate_en      (adp_gate_en),
    .coef_adp_accept  (coef_adp_accept),
    .coef_shadow_gated(coef_shadow_gated),
    .seq_step         (seq_step)
);
