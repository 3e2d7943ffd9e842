// ============================================================================
// lq_ingress_sva.sv : ingress pipeline, counter and monitor invariants
// ============================================================================

module lq_ingress_sva #(
    parameter integer LANES = 160
) (
    input logic         clk,
    input logic         rst_n,
    input logic         ing_valid_i1,
    input logic         ing_valid_i2,
    input logic [  3:0] ing_phase_i1,
    input logic [  3:0] reg_trim_wr,
    input logic         reg_sat_clear,
    input logic         reg_cal_start,
    input logic [111:0] ing_trim,
    input logic [ 31:0] ing_sat_count,
    input logic         ing_los,
    input logic         ing_los_set,
    input logic         ing_los_clear,
    input logic         ing_cal_busy,
    input logic         ing_cal_done
);

  localparam logic [3:0] PHASE_STEP = 4'(LANES % 16);

  // ---------------------------------------------------------------------------
  // Pipeline and phase
  // ---------------------------------------------------------------------------
  a_valid_i2_follows_i1 :
  assert property (@(posedge clk) disable iff (!rst_n) ing_valid_i2 == $past(ing_valid_i1));

  a_phase_on_valid_only :
  assert property (@(posedge clk) disable iff (!rst_n) ing_phase_i1 == ($past(
      ing_valid_i1
  ) ? $past(
      ing_phase_i1
  ) + PHASE_STEP : $past(
      ing_phase_i1
  )));

  // ---------------------------------------------------------------------------
  // Loss of signal
  // ---------------------------------------------------------------------------
  a_los_pulses_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(ing_los_set && ing_los_clear));

  a_los_set_raises :
  assert property (@(posedge clk) disable iff (!rst_n) ing_los_set |-> ing_los && !$past(ing_los));

  a_los_clear_drops :
  assert property (@(posedge clk) disable iff (!rst_n) ing_los_clear |-> !ing_los && $past(
      ing_los
  ));

  a_los_moves_with_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ing_los != $past(
      ing_los
  ) |-> ing_los_set || ing_los_clear);

  // ---------------------------------------------------------------------------
  // Saturation count
  // ---------------------------------------------------------------------------
  a_sat_count_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      reg_sat_clear
  ) |-> ing_sat_count >= $past(
      ing_sat_count
  ));

  a_sat_clear_zeroes :
  assert property (@(posedge clk) disable iff (!rst_n) $past(reg_sat_clear) |-> ing_sat_count == 0);

  // ---------------------------------------------------------------------------
  // Calibration and trims
  // ---------------------------------------------------------------------------
  a_cal_done_ends_run :
  assert property (@(posedge clk) disable iff (!rst_n) ing_cal_done |-> !ing_cal_busy && $past(
      ing_cal_busy
  ));

  a_cal_run_ends_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(ing_cal_busy) |-> ing_cal_done);

  a_cal_starts_on_command :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ing_cal_busy
  ) |-> $past(
      reg_cal_start
  ));

  a_trim_source :
  assert property (@(posedge clk) disable iff (!rst_n) ing_trim != $past(
      ing_trim
  ) |-> $past(
      |reg_trim_wr
  ) || $past(
      ing_cal_busy
  ));

endmodule
