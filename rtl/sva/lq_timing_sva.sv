// ============================================================================
// lq_timing_sva.sv : phase code and rail checks for lq_timing
// ============================================================================

module lq_timing_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        ctl_halt_t,
    input logic [ 3:0] cfg_phase_step,
    input logic        reg_phase_wr,
    input logic [31:0] reg_wdata,
    input logic [ 1:0] reg_rail_clear,
    input logic        tim_update,
    input logic [20:0] tim_step,
    input logic [ 6:0] phase_code,
    input logic [ 1:0] tim_rail,
    input logic        tim_rail_event,
    input logic [31:0] tim_integ,
    input logic [11:0] cfg_timing_bias,
    input logic [ 8:0] ing_cal_ampl,
    input logic        ing_cal_ampl_valid,
    input logic        ctl_bias_en,
    input logic [13:0] tim_bias
);

  localparam logic [6:0] CODE_MAX = 7'd127;

  // Checks start with the first reset, so the random state before it is
  // never judged.
  bit         armed = 1'b0;

  // Previous cycle
  logic [6:0] code_last;
  logic [3:0] step_last;
  logic       moved_last;
  logic       down_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_last  <= 7'd64;
      step_last  <= '0;
      moved_last <= 1'b0;
      down_last  <= 1'b0;
      armed      <= 1'b1;
    end else begin
      code_last  <= phase_code;
      step_last  <= cfg_phase_step;
      moved_last <= tim_update && !reg_phase_wr;
      down_last  <= tim_step[20];
    end
  end

  logic [7:0] code_rise;
  logic [7:0] code_fall;

  assign code_rise = {1'b0, phase_code} - {1'b0, code_last};
  assign code_fall = {1'b0, code_last} - {1'b0, phase_code};

  // ---------------------------------------------------------------------------
  // Code movement
  // ---------------------------------------------------------------------------
  // A positive step never lowers the code and a negative one never raises
  // it, so a wrap between 0 and 127 fails one of the two.
  a_code_up_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) moved_last && !down_last |->
      phase_code >= code_last && code_rise <= {4'd0, step_last})
  else $error("phase code rose by more than PHASE_STEP or fell on a positive step");

  a_code_down_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) moved_last && down_last |->
      phase_code <= code_last && code_fall <= {4'd0, step_last})
  else $error("phase code fell by more than PHASE_STEP or rose on a negative step");

  a_halt_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $past(
      ctl_halt_t
  ) && !$past(
      reg_phase_wr
  ) |-> $stable(
      phase_code
  ) && $stable(
      tim_integ
  ))
  else $error("phase code or integral moved while timing was halted");

  a_idle_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !$past(
      tim_update
  ) && !$past(
      reg_phase_wr
  ) |-> $stable(
      phase_code
  ) && $stable(
      tim_integ
  ))
  else $error("phase code or integral moved without an update");

  a_code_write :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $past(
      reg_phase_wr
  ) |-> phase_code == $past(
      reg_wdata[6:0]
  ) && tim_integ == '0)
  else $error("PHASE_CODE write did not load the code and clear the integral");

  // ---------------------------------------------------------------------------
  // Rails
  // ---------------------------------------------------------------------------
  genvar rail;
  generate
    for (rail = 0; rail < 2; rail = rail + 1) begin : g_rail
      a_rail_sticky :
      assert property (@(posedge clk) disable iff (!rst_n || !armed) $past(
          tim_rail[rail]
      ) && !$past(
          reg_rail_clear[rail]
      ) |-> tim_rail[rail])
      else $error("rail bit %0d fell without a clear", rail);

      a_rail_set_by_update :
      assert property (@(posedge clk) disable iff (!rst_n || !armed) tim_rail[rail] && !$past(
          tim_rail[rail]
      ) |-> tim_rail_event)
      else $error("rail bit %0d rose without a rail event", rail);
    end
  endgenerate

  a_rail_event_update :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) tim_rail_event |-> $past(
      tim_update
  ) && tim_rail != 2'b00)
  else $error("rail event without an update that set a rail bit");

  a_rail_event_code :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) tim_rail_event |-> (phase_code == 7'd0 && tim_rail[0]) || (phase_code == CODE_MAX && tim_rail[1]))
  else $error("rail event with the code off its rail");

  // ---------------------------------------------------------------------------
  // Detector bias
  // ---------------------------------------------------------------------------
  // floor(B x M / 128), with M at 128 before the first amplitude, while the
  // sequencer lets the bias act or it points toward code 64, and 0 otherwise
  logic signed [11:0] bias_register;
  logic signed [13:0] bias_seen;
  logic               bias_toward_mid;
  logic               bias_acts;
  int                 bias_scale;
  int                 bias_expected;

  assign bias_register   = cfg_timing_bias;
  assign bias_seen       = tim_bias;
  assign bias_scale      = ing_cal_ampl_valid ? int'(ing_cal_ampl) : 128;
  assign bias_toward_mid = bias_register < 0 ? phase_code > 7'd64 : phase_code < 7'd64;
  assign bias_acts       = ctl_bias_en || bias_toward_mid;
  assign bias_expected   = bias_acts ? (int'(bias_register) * bias_scale) >>> 7 : 0;

  a_bias_scaled :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) int'(bias_seen) == bias_expected)
  else
    $error(
        "detector bias %0d, expected %0d from TIMING_BIAS %0d, scale %0d and enable %0d",
        bias_seen,
        bias_expected,
        bias_register,
        bias_scale,
        bias_acts
    );

endmodule

// ============================================================================
// TIMING_BIAS register
// ============================================================================
// Bound to the adaptation register block, which holds TIMING_BIAS.
module lq_timing_bias_sva #(
    parameter integer BIAS_RESET = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        write,
    input logic [11:0] timing_bias
);

  logic first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first <= 1'b1;
    end else begin
      first <= 1'b0;
    end
  end

  a_bias_reset :
  assert property (@(posedge clk) disable iff (!rst_n) first |-> timing_bias == 12'(BIAS_RESET))
  else $error("TIMING_BIAS left reset at %0d, parameter %0d", $signed(timing_bias), BIAS_RESET);

  a_bias_written :
  assert property (@(posedge clk) disable iff (!rst_n) !first && timing_bias != $past(
      timing_bias
  ) |-> $past(
      write
  ))
  else $error("TIMING_BIAS changed without a write");

endmodule
