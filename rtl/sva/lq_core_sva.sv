// ============================================================================
// lq_core_sva.sv : adaptation, timing and software ownership checks
// ============================================================================

module lq_core_sva #(
    parameter integer PHASE_W = 7
) (
    input logic               clk,
    input logic               dp_rst_n,
    input logic               ctl_run_a,
    input logic               ctl_halt_a,
    input logic               ctl_halt_t,
    input logic               adp_commit,
    input logic               reg_shadow_wr,
    input logic               reg_commit,
    input logic               reg_phase_wr,
    input logic [PHASE_W-1:0] phase_code
);

  logic phase_frozen;

  assign phase_frozen = ctl_halt_t && !reg_phase_wr;

  // Adaptation commits
  a_commit_not_halted :
  assert property (@(posedge clk) disable iff (!dp_rst_n) adp_commit |-> !ctl_halt_a)
  else $error("adaptation commit request while adaptation is halted");

  // Phase code is held while timing is halted, except for an accepted write
  a_phase_held :
  assert property (@(posedge clk) disable iff (!dp_rst_n) phase_frozen |=> $stable(phase_code))
  else $error("phase code moved while timing recovery is halted");

  // Software and adaptation never share the shadow set
  a_shadow_write_idle :
  assert property (@(posedge clk) disable iff (!dp_rst_n) reg_shadow_wr |-> !ctl_run_a)
  else $error("software shadow write accepted while adaptation runs");

  a_commit_idle :
  assert property (@(posedge clk) disable iff (!dp_rst_n) reg_commit |-> !ctl_run_a)
  else $error("software commit accepted while adaptation runs");

endmodule
