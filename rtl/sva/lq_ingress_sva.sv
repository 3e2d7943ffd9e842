// ============================================================================
// lq_ingress_sva.sv : ingress pipeline, counter and monitor invariants
// ============================================================================

module lq_ingress_sva #(
    parameter integer LANES     = 160,
    // Calibration accumulator width, as lq_ingress_cal derives it
    parameter integer CAL_ACC_W = $clog2(((1 << 14) + (LANES + 15) / 16 - 1) * 64) + 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ing_valid_i1,
    input logic                    ing_valid_i2,
    input logic [             3:0] ing_phase_i1,
    input logic [             3:0] reg_trim_wr,
    input logic                    reg_sat_clear,
    input logic                    reg_cal_start,
    input logic [           111:0] ing_trim,
    input logic [            31:0] ing_sat_count,
    input logic                    ing_los,
    input logic                    ing_los_set,
    input logic                    ing_los_clear,
    input logic                    ing_cal_busy,
    input logic                    ing_cal_done,
    input logic [             8:0] ing_cal_ampl,
    input logic                    ing_cal_ampl_valid,
    input logic                    ing_cal_seed,
    input logic [            15:0] cal_close,
    input logic                    cal_none,
    input logic [             3:0] cal_shift,
    input logic [CAL_ACC_W*16-1:0] cal_acc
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

  // ---------------------------------------------------------------------------
  // Dead band, amplitude and seed strobe
  // ---------------------------------------------------------------------------
  // A block with 4 abs(a) < 3 x 2^CAL_SHIFT keeps its trim.
  genvar sub;
  generate
    for (sub = 0; sub < 16; sub = sub + 1) begin : g_dead_band
      logic signed [CAL_ACC_W-1:0] block_sum;
      logic                        in_band;

      assign block_sum = cal_acc[sub*CAL_ACC_W+:CAL_ACC_W];
      assign in_band = 4 * (block_sum < 0 ? -longint'(block_sum) : longint'(block_sum)) <
          3 * (longint'(1) << cal_shift);

      a_dead_band_keeps_trim :
      assert property (@(posedge clk) disable iff (!rst_n) ing_cal_busy && cal_close[sub] &&
          !cal_none && in_band |=> ing_trim[sub*7+:7] == $past(
          ing_trim[sub*7+:7]
      ))
      else
        $error("trim %0d changed by a block sum %0d inside the dead band", sub, $past(block_sum));
    end
  endgenerate

  a_ampl_range :
  assert property (@(posedge clk) disable iff (!rst_n) ing_cal_ampl <= 9'd256)
  else $error("CAL_AMPL %0d above the largest mean magnitude", ing_cal_ampl);

  a_ampl_written_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) ing_cal_ampl != $past(
      ing_cal_ampl
  ) || $rose(
      ing_cal_ampl_valid
  ) |-> $past(
      ing_cal_busy
  ))
  else $error("CAL_AMPL written outside a calibration run");

  a_ampl_valid_holds :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      ing_cal_ampl_valid
  ) |-> ing_cal_ampl_valid)
  else $error("CAL_AMPL.VALID fell without a datapath reset");

  a_seed_after_run :
  assert property (@(posedge clk) disable iff (!rst_n) ing_cal_seed |-> !ing_cal_busy && $past(
      ing_cal_busy
  ) && ing_cal_ampl_valid)
  else $error("seed strobe outside the first idle cycle after a run with an amplitude");

endmodule
