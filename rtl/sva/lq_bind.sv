// ============================================================================
// lq_bind.sv : checker bindings for both variants
// ============================================================================

// Register file and stream
bind lq_regs lq_apb_sva #(
    .TRIM_REGS(TRIM_REGS)
) u_apb_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .reg_trim_wr   (reg_trim_wr),
    .reg_sat_clear (reg_sat_clear),
    .reg_cal_start (reg_cal_start),
    .reg_shadow_wr (reg_shadow_wr),
    .reg_commit    (reg_commit),
    .reg_gate_clear(reg_gate_clear)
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

// Ingress
bind lq_ingress lq_ingress_sva #(
    .LANES(LANES)
) u_ingress_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .ing_valid_i1 (ing_valid_i1),
    .ing_valid_i2 (ing_valid_i2),
    .ing_phase_i1 (ing_phase_i1),
    .reg_trim_wr  (reg_trim_wr),
    .reg_sat_clear(reg_sat_clear),
    .reg_cal_start(reg_cal_start),
    .ing_trim     (ing_trim),
    .ing_sat_count(ing_sat_count),
    .ing_los      (ing_los),
    .ing_los_set  (ing_los_set),
    .ing_los_clear(ing_los_clear),
    .ing_cal_busy (ing_cal_busy),
    .ing_cal_done (ing_cal_done)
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
    .clk           (clk),
    .rst_n         (rst_n),
    .ing_valid_i2  (ing_valid_i2),
    .coef_gated    (coef_gated),
    .ffe_operand_i2(ffe_operand_i2),
    .ffe_hist_f1   (ffe_hist_f1),
    .ffe_valid_f1  (ffe_valid_f1),
    .ffe_z_f1      (ffe_z_f1)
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
