// ============================================================================
// lq_tic_loop_miter.sv : loop unit miter from a common reset
// ============================================================================

// Widths are those of SUBADCS 2. The engine reset follows the pin reset, as
// the two synchronizers of the top do.
module lq_tic_loop_miter (
    input logic        clk,
    input logic        rst_n,
    input logic        eng_rst_n,
    input logic        est_valid,
    input logic        est_index,
    input logic [16:0] est_err_offset,
    input logic [15:0] est_err_gain,
    input logic [ 1:0] est_sign_skew,
    input logic        est_last,
    input logic [ 2:0] seq_loops,
    input logic        seq_track,
    input logic        seq_commit,
    input logic [11:0] cfg_step_acq,
    input logic [11:0] cfg_step_trk,
    input logic [ 5:0] cfg_max_step,
    input logic [ 2:0] reg_code_we,
    input logic        reg_code_index,
    input logic [ 6:0] reg_code_value,
    input logic [13:0] trim_offset,
    input logic [13:0] trim_gain,
    input logic [13:0] trim_skew
);

  logic started = 1'b0;
  logic trigger;

  always_ff @(posedge clk) started <= 1'b1;

  miter u_miter (
      .in_clk           (clk),
      .in_rst_n         (rst_n && started),
      .in_eng_rst_n     (eng_rst_n && rst_n && started),
      .in_est_valid     (est_valid),
      .in_est_index     (est_index),
      .in_est_err_offset(est_err_offset),
      .in_est_err_gain  (est_err_gain),
      .in_est_sign_skew (est_sign_skew),
      .in_est_last      (est_last),
      .in_seq_loops     (seq_loops),
      .in_seq_track     (seq_track),
      .in_seq_commit    (seq_commit),
      .in_cfg_step_acq  (cfg_step_acq),
      .in_cfg_step_trk  (cfg_step_trk),
      .in_cfg_max_step  (cfg_max_step),
      .in_reg_code_we   (reg_code_we),
      .in_reg_code_index(reg_code_index),
      .in_reg_code_value(reg_code_value),
      .in_trim_offset   (trim_offset),
      .in_trim_gain     (trim_gain),
      .in_trim_skew     (trim_skew),
      .trigger          (trigger)
  );

  always_comb if (started) assert (!trigger);

endmodule
