// ============================================================================
// lq_adapt_commit.v : update count, commit requests and tap release
// ============================================================================

module lq_adapt_commit (
    clk,
    rst_n,
    adp_apply_e2,
    adp_mode_e2,
    ctl_run_a,
    ctl_halt_a,
    ctl_track,
    cfg_commit_intvl,
    cfg_gate_en,
    cfg_gate_period,
    cfg_gate_length,
    coef_adp_accept,
    adp_shadow_wr,
    adp_commit,
    adp_gate_en,
    adp_gate_clear,
    adp_update_count,
    adp_acq_done,
    adp_release
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer COUNT_W  = 32;
  localparam integer GATE_W   = 16;
  localparam integer INTVL_X  = LQ_INTVL_W + 1;
  localparam integer GATE_X   = GATE_W + 1;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire adp_apply_e2;
  input wire adp_mode_e2;

  input wire ctl_run_a;
  input wire ctl_halt_a;
  input wire ctl_track;

  input wire [LQ_INTVL_W-1:0] cfg_commit_intvl;
  input wire cfg_gate_en;
  input wire [GATE_W-1:0] cfg_gate_period;
  input wire [GATE_W-1:0] cfg_gate_length;

  input wire coef_adp_accept;

  output wire adp_shadow_wr;
  output wire adp_commit;
  output wire adp_gate_en;
  output wire adp_gate_clear;
  output reg [COUNT_W-1:0] adp_update_count;
  output reg adp_acq_done;
  output reg adp_release;

  // ==========================================================================
  // Applied tokens
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_update_count <= {COUNT_W{1'b0}};
    end else if (adp_apply_e2) begin
      adp_update_count <= adp_update_count + 1'b1;
    end
  end

  // ==========================================================================
  // Commit interval
  // ==========================================================================
  // A count at or above the interval, left by lowering COMMIT_INTVL, ends
  // the interval at the next token instead of after a 16-bit wrap.
  reg [LQ_INTVL_W-1:0] adp_interval;
  wire [INTVL_X-1:0] adp_interval_next = {1'b0, adp_interval} + 1'b1;
  wire adp_intvl_on = (cfg_commit_intvl != {LQ_INTVL_W{1'b0}});
  wire adp_reach_e2 = adp_intvl_on && (adp_interval_next >= {1'b0, cfg_commit_intvl});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_interval <= {LQ_INTVL_W{1'b0}};
    end else if (!ctl_run_a || !adp_intvl_on) begin
      adp_interval <= {LQ_INTVL_W{1'b0}};
    end else if (adp_apply_e2) begin
      if (adp_reach_e2) begin
        adp_interval <= {LQ_INTVL_W{1'b0}};
      end else begin
        adp_interval <= adp_interval_next[LQ_INTVL_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Shadow write and commit request
  // ==========================================================================
  reg adp_write_e3;
  reg adp_mode_e3;
  reg adp_commit_e4;
  reg adp_mode_e4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_write_e3  <= 1'b0;
      adp_commit_e4 <= 1'b0;
    end else begin
      adp_write_e3  <= adp_apply_e2 && adp_reach_e2;
      adp_commit_e4 <= adp_write_e3;
    end
  end

  always @(posedge clk) begin
    if (adp_apply_e2 && adp_reach_e2) begin
      adp_mode_e3 <= adp_mode_e2;
    end
  end

  always @(posedge clk) begin
    if (adp_write_e3) begin
      adp_mode_e4 <= adp_mode_e3;
    end
  end

  assign adp_shadow_wr = adp_write_e3 && !ctl_halt_a;
  assign adp_commit    = adp_commit_e4 && !ctl_halt_a;

  // ==========================================================================
  // Gate enable and acquisition
  // ==========================================================================
  assign adp_gate_en   = cfg_gate_en && ctl_track && adp_acq_done && !adp_release;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_acq_done <= 1'b0;
    end else if (coef_adp_accept && !adp_mode_e4) begin
      adp_acq_done <= 1'b1;
    end
  end

  // ==========================================================================
  // Release of gated taps
  // ==========================================================================
  reg  [GATE_W-1:0] adp_period_count;
  wire [GATE_X-1:0] adp_period_next = {1'b0, adp_period_count} + 1'b1;
  wire              adp_period_on = (cfg_gate_period != {GATE_W{1'b0}});
  wire              adp_gated_commit = coef_adp_accept && adp_gate_en;
  wire              adp_release_start;

  assign adp_release_start = adp_gated_commit && adp_period_on &&
      (adp_period_next >= {1'b0, cfg_gate_period});
  assign adp_gate_clear = adp_release_start;

  // The count goes on while GATE_PERIOD is 0 and stops at its top value, so
  // a period written later compares with the true number of commits.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_period_count <= {GATE_W{1'b0}};
    end else if (adp_gated_commit) begin
      if (adp_release_start) begin
        adp_period_count <= {GATE_W{1'b0}};
      end else if (!adp_period_next[GATE_W]) begin
        adp_period_count <= adp_period_next[GATE_W-1:0];
      end
    end
  end

  // A length of 0 acts as 1
  reg [GATE_W-1:0] adp_length_count;
  wire [GATE_X-1:0] adp_length_next = {1'b0, adp_length_count} + 1'b1;
  wire [GATE_W-1:0] adp_length = (cfg_gate_length == {GATE_W{1'b0}}) ?
      {{(GATE_W - 1) {1'b0}}, 1'b1} : cfg_gate_length;
  wire adp_release_end = adp_release && adp_apply_e2 && (adp_length_next >= {1'b0, adp_length});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adp_release      <= 1'b0;
      adp_length_count <= {GATE_W{1'b0}};
    end else if (adp_release_start) begin
      adp_release      <= 1'b1;
      adp_length_count <= {GATE_W{1'b0}};
    end else if (adp_release_end) begin
      adp_release      <= 1'b0;
      adp_length_count <= {GATE_W{1'b0}};
    end else if (adp_release && adp_apply_e2) begin
      adp_length_count <= adp_length_next[GATE_W-1:0];
    end
  end

endmodule
