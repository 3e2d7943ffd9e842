// ============================================================================
// lq_coef.v : shadow and active coefficient sets with commit
// ============================================================================

module lq_coef (
    clk,
    rst_n,
    cfg_main_pos,
    cfg_thresh_init,
    cfg_gate_thresh,
    cfg_gate_en,
    reg_shadow_wr,
    reg_shadow_idx,
    reg_wdata,
    reg_commit,
    reg_gate_clear,
    adp_commit,
    adp_gate_en,
    adp_gate_clear,
    adp_shadow_wr,
    adp_shadow_coefs,
    adp_shadow_h1,
    adp_shadow_thr,
    ing_los,
    ing_valid_i1,
    coef_coefs,
    coef_gated,
    coef_tag,
    coef_set,
    coef_shadow_coefs,
    coef_shadow_h1,
    coef_shadow_thr,
    coef_shadow_gated,
    coef_pending,
    coef_commit_count,
    coef_main_pos,
    coef_adp_accept,
    coef_next_coefs,
    coef_next_gated,
    coef_load,
    coef_cold
);

  parameter integer DFE = 1;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  `include "lq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer IDX_W       = 5;
  localparam integer IDX_H1      = 15;
  localparam integer IDX_THR     = 16;
  localparam integer COUNT_W     = 32;
  localparam integer MAG_W       = LQ_COEF_W;
  localparam integer HAS_H1      = (DFE != 0) ? 1 : 0;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire [LQ_MAIN_W-1:0] cfg_main_pos;
  input wire [LQ_THRS_W-1:0] cfg_thresh_init;
  input wire [LQ_GATE_THRESH_W-1:0] cfg_gate_thresh;
  input wire cfg_gate_en;

  input wire reg_shadow_wr;
  input wire [IDX_W-1:0] reg_shadow_idx;
  input wire [LQ_DATA_W-1:0] reg_wdata;
  input wire reg_commit;
  input wire reg_gate_clear;

  input wire adp_commit;
  input wire adp_gate_en;
  input wire adp_gate_clear;
  input wire adp_shadow_wr;
  input wire [LQ_COEFS_W-1:0] adp_shadow_coefs;
  input wire [LQ_H1_W-1:0] adp_shadow_h1;
  input wire [LQ_THRS_W-1:0] adp_shadow_thr;

  input wire ing_los;
  input wire ing_valid_i1;

  output reg [LQ_COEFS_W-1:0] coef_coefs;
  output reg [LQ_TAPS-1:0] coef_gated;
  output wire [LQ_TAG_W-1:0] coef_tag;
  output wire [LQ_SET_W-1:0] coef_set;

  output reg [LQ_COEFS_W-1:0] coef_shadow_coefs;
  output wire [LQ_H1_W-1:0] coef_shadow_h1;
  output reg [LQ_THRS_W-1:0] coef_shadow_thr;
  output reg [LQ_TAPS-1:0] coef_shadow_gated;

  output reg coef_pending;
  output reg [COUNT_W-1:0] coef_commit_count;
  output reg [LQ_MAIN_W-1:0] coef_main_pos;

  output wire coef_adp_accept;
  output wire [LQ_COEFS_W-1:0] coef_next_coefs;
  output wire [LQ_TAPS-1:0] coef_next_gated;
  output wire coef_load;
  output reg coef_cold;

  // ==========================================================================
  // Cold start
  // ==========================================================================
  wire [LQ_COEFS_W-1:0] coef_cold_coefs;

  // The cold flag is set through the whole datapath reset and the first
  // cycle after it. The set registers have no reset of their own and load
  // the cold set on every edge while the flag is set, so the cold set can
  // already be read and committed in the first cycle after release. The
  // load on the last edge picks up a MAIN_POS or THRESH_INIT write that
  // completed in the last reset cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_cold <= 1'b1;
    end else begin
      coef_cold <= 1'b0;
    end
  end

  genvar tap;
  generate
    for (tap = 0; tap < LQ_TAPS; tap = tap + 1) begin : g_cold
      localparam [LQ_TAP_W-1:0] TAP_ID = tap;

      assign coef_cold_coefs[tap*LQ_COEF_W+:LQ_COEF_W] =
          ({1'b0, cfg_main_pos} == TAP_ID) ? LQ_COEF_UNITY[LQ_COEF_W-1:0] : {LQ_COEF_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (coef_cold) begin
      coef_main_pos <= cfg_main_pos;
    end
  end

  // ==========================================================================
  // Shadow set
  // ==========================================================================
  wire [LQ_TAPS-1:0] coef_gate_new;
  wire               coef_accept;

  // Coefficient fields
  generate
    for (tap = 0; tap < LQ_TAPS; tap = tap + 1) begin : g_shadow_coef
      localparam [IDX_W-1:0] FIELD = tap;

      always @(posedge clk) begin
        if (reg_shadow_wr && (reg_shadow_idx == FIELD)) begin
          coef_shadow_coefs[tap*LQ_COEF_W+:LQ_COEF_W] <= reg_wdata[LQ_COEF_W-1:0];
        end else if (adp_shadow_wr) begin
          coef_shadow_coefs[tap*LQ_COEF_W+:LQ_COEF_W] <= adp_shadow_coefs[tap*LQ_COEF_W+:LQ_COEF_W];
        end else if (coef_cold) begin
          coef_shadow_coefs[tap*LQ_COEF_W+:LQ_COEF_W] <= coef_cold_coefs[tap*LQ_COEF_W+:LQ_COEF_W];
        end
      end
    end
  endgenerate

  // Threshold fields
  genvar thr;
  generate
    for (thr = 0; thr < LQ_THR_N; thr = thr + 1) begin : g_shadow_thr
      localparam integer FIELD_NUMBER = IDX_THR + thr;
      localparam [IDX_W-1:0] FIELD = FIELD_NUMBER[IDX_W-1:0];

      always @(posedge clk) begin
        if (reg_shadow_wr && (reg_shadow_idx == FIELD)) begin
          coef_shadow_thr[thr*LQ_THR_W+:LQ_THR_W] <= reg_wdata[LQ_THR_W-1:0];
        end else if (adp_shadow_wr) begin
          coef_shadow_thr[thr*LQ_THR_W+:LQ_THR_W] <= adp_shadow_thr[thr*LQ_THR_W+:LQ_THR_W];
        end else if (coef_cold) begin
          coef_shadow_thr[thr*LQ_THR_W+:LQ_THR_W] <= cfg_thresh_init[thr*LQ_THR_W+:LQ_THR_W];
        end
      end
    end
  endgenerate

  // Gate flags
  always @(posedge clk) begin
    if (reg_gate_clear || adp_gate_clear) begin
      coef_shadow_gated <= {LQ_TAPS{1'b0}};
    end else if (coef_accept) begin
      coef_shadow_gated <= coef_gate_new;
    end else if (coef_cold) begin
      coef_shadow_gated <= {LQ_TAPS{1'b0}};
    end
  end

  // ==========================================================================
  // Gate evaluation
  // ==========================================================================
  // A gate clear in the same write as the commit acts after it. The commit
  // still keeps the taps gated so far, and only the shadow flags are cleared.
  wire [LQ_COEFS_W-1:0] coef_commit_coefs;
  wire                  coef_gate_eval;

  // Software commits follow GATE_CTRL.EN, adaptation commits its own enable
  assign coef_gate_eval = reg_commit ? cfg_gate_en : adp_gate_en;

  generate
    for (tap = 0; tap < LQ_TAPS; tap = tap + 1) begin : g_gate
      localparam [LQ_TAP_W-1:0] TAP_ID = tap;

      wire [LQ_COEF_W-1:0] value;
      wire [    MAG_W-1:0] magnitude;
      wire                 below;
      wire                 post_kept;

      assign value = coef_shadow_coefs[tap*LQ_COEF_W+:LQ_COEF_W];
      assign magnitude = value[LQ_COEF_W-1] ? (~value + 1'b1) : value;
      assign below = (magnitude < {1'b0, cfg_gate_thresh});

      // The DFE's adaptation commits keep tap P + 1. Gated at 0 it would leave
      // h1 alone with the first post-cursor at small swings.
      assign post_kept = (HAS_H1 != 0) && !reg_commit && (({1'b0, coef_main_pos} + 1'b1) == TAP_ID);

      assign coef_gate_new[tap] = coef_gate_eval && ({1'b0, coef_main_pos} != TAP_ID) &&
          !post_kept && (coef_shadow_gated[tap] || below);
      assign coef_commit_coefs[tap*LQ_COEF_W+:LQ_COEF_W] =
          coef_gate_new[tap] ? {LQ_COEF_W{1'b0}} : value;
    end
  endgenerate

  // ==========================================================================
  // Commit acceptance and pending set
  // ==========================================================================
  reg  [LQ_COEFS_W-1:0] coef_pending_coefs;
  reg  [   LQ_TAPS-1:0] coef_pending_gated;
  reg  [ LQ_THRS_W-1:0] coef_pending_thr;
  wire                  coef_apply;

  // The register file refuses a software commit while one is pending, so
  // only the adaptation request is checked here. An adaptation commit may
  // follow in the cycle that applies the pending set, so commits can come
  // on consecutive words.
  assign coef_apply      = coef_pending && ing_valid_i1;
  assign coef_adp_accept = adp_commit && !ing_los && (!coef_pending || coef_apply);
  assign coef_accept     = reg_commit || coef_adp_accept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_pending <= 1'b0;
    end else if (coef_accept) begin
      coef_pending <= 1'b1;
    end else if (coef_apply) begin
      coef_pending <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (coef_accept) begin
      coef_pending_coefs <= coef_commit_coefs;
      coef_pending_gated <= coef_gate_new;
      coef_pending_thr   <= coef_shadow_thr;
    end
  end

  // ==========================================================================
  // Active set
  // ==========================================================================
  reg  [LQ_THRS_W-1:0] coef_active_thr;
  wire [  LQ_H1_W-1:0] coef_active_h1;
  wire [LQ_OFFS_W-1:0] coef_active_off;
  wire [LQ_ADJS_W-1:0] coef_active_adj;

  always @(posedge clk) begin
    if (coef_cold) begin
      coef_coefs      <= coef_cold_coefs;
      coef_gated      <= {LQ_TAPS{1'b0}};
      coef_active_thr <= cfg_thresh_init;
    end else if (coef_apply) begin
      coef_coefs      <= coef_pending_coefs;
      coef_gated      <= coef_pending_gated;
      coef_active_thr <= coef_pending_thr;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_commit_count <= {COUNT_W{1'b0}};
    end else if (coef_apply) begin
      coef_commit_count <= coef_commit_count + 1'b1;
    end
  end

  assign coef_tag = coef_commit_count[LQ_TAG_W-1:0];

  // Set taken on the next load, for the recoded copies in the FFE
  assign coef_load = coef_cold || coef_apply;
  assign coef_next_coefs = coef_cold ? coef_cold_coefs : coef_pending_coefs;
  assign coef_next_gated = coef_cold ? {LQ_TAPS{1'b0}} : coef_pending_gated;

  assign coef_set = {coef_tag, coef_active_h1, coef_active_off, coef_active_thr, coef_active_adj};

  // ==========================================================================
  // DFE tap and adjusted thresholds
  // ==========================================================================
  generate
    if (HAS_H1 != 0) begin : g_h1
      reg  [  LQ_H1_W-1:0] shadow_h1;
      reg  [  LQ_H1_W-1:0] pending_h1;
      reg  [LQ_OFFS_W-1:0] pending_off;
      reg  [LQ_ADJS_W-1:0] pending_adj;
      reg  [  LQ_H1_W-1:0] active_h1;
      reg  [LQ_OFFS_W-1:0] active_off;
      reg  [LQ_ADJS_W-1:0] active_adj;
      wire [ LQ_ADJ_W-1:0] h1_up_once;
      wire [ LQ_ADJ_W-1:0] h1_down_once;
      wire [ LQ_ADJ_W-1:0] h1_up_thrice;
      wire [ LQ_ADJ_W-1:0] h1_down_thrice;
      wire [LQ_OFFS_W-1:0] commit_off;
      wire [LQ_ADJS_W-1:0] commit_adj;
      wire [LQ_ADJS_W-1:0] cold_adj;

      assign coef_shadow_h1 = shadow_h1;

      always @(posedge clk) begin
        if (reg_shadow_wr && (reg_shadow_idx == IDX_H1[IDX_W-1:0])) begin
          shadow_h1 <= reg_wdata[LQ_H1_W-1:0];
        end else if (adp_shadow_wr) begin
          shadow_h1 <= adp_shadow_h1;
        end else if (coef_cold) begin
          shadow_h1 <= {LQ_H1_W{1'b0}};
        end
      end

      // Offsets ceil(h1 * A) for A = -3, -1, +1, +3. z is an integer, so a
      // compare with T_j + ceil(h1 * A) is exact. The offsets travel with the
      // set, and the DFE forms y_hat from them.
      lq_dfe_offset u_offset (
          .h1_value      (coef_shadow_h1),
          .h1_up_once    (h1_up_once),
          .h1_down_once  (h1_down_once),
          .h1_up_thrice  (h1_up_thrice),
          .h1_down_thrice(h1_down_thrice)
      );

      assign commit_off[LQ_OFF_UP_ONCE*LQ_ADJ_W+:LQ_ADJ_W]     = h1_up_once;
      assign commit_off[LQ_OFF_DOWN_ONCE*LQ_ADJ_W+:LQ_ADJ_W]   = h1_down_once;
      assign commit_off[LQ_OFF_UP_THRICE*LQ_ADJ_W+:LQ_ADJ_W]   = h1_up_thrice;
      assign commit_off[LQ_OFF_DOWN_THRICE*LQ_ADJ_W+:LQ_ADJ_W] = h1_down_thrice;

      for (thr = 0; thr < LQ_THR_N; thr = thr + 1) begin : g_adj
        wire [LQ_ADJ_W-1:0] base;
        wire [LQ_ADJ_W-1:0] cold_base;

        assign cold_base = {
          {(LQ_ADJ_W - LQ_THR_W) {cfg_thresh_init[thr*LQ_THR_W+LQ_THR_W-1]}},
          cfg_thresh_init[thr*LQ_THR_W+:LQ_THR_W]
        };

        assign base = {
          {(LQ_ADJ_W - LQ_THR_W) {coef_shadow_thr[thr*LQ_THR_W+LQ_THR_W-1]}},
          coef_shadow_thr[thr*LQ_THR_W+:LQ_THR_W]
        };

        assign cold_adj[(0*LQ_THR_N+thr)*LQ_ADJ_W+:LQ_ADJ_W] = cold_base;
        assign cold_adj[(1*LQ_THR_N+thr)*LQ_ADJ_W+:LQ_ADJ_W] = cold_base;
        assign cold_adj[(2*LQ_THR_N+thr)*LQ_ADJ_W+:LQ_ADJ_W] = cold_base;
        assign cold_adj[(3*LQ_THR_N+thr)*LQ_ADJ_W+:LQ_ADJ_W] = cold_base;

        assign commit_adj[(0*LQ_THR_N+thr)*LQ_ADJ_W+:LQ_ADJ_W] = base - h1_down_thrice;
        assign commit_adj[(1*LQ_THR_N+thr)*LQ_ADJ_W+:LQ_ADJ_W] = base - h1_down_once;
        assign commit_adj[(2*LQ_THR_N+thr)*LQ_ADJ_W+:LQ_ADJ_W] = base + h1_up_once;
        assign commit_adj[(3*LQ_THR_N+thr)*LQ_ADJ_W+:LQ_ADJ_W] = base + h1_up_thrice;
      end

      always @(posedge clk) begin
        if (coef_accept) begin
          pending_h1  <= coef_shadow_h1;
          pending_off <= commit_off;
          pending_adj <= commit_adj;
        end
      end

      // The cold set has h1 = 0, so every offset is 0 and every adjusted
      // threshold is T_j itself
      always @(posedge clk) begin
        if (coef_cold) begin
          active_h1  <= {LQ_H1_W{1'b0}};
          active_off <= {LQ_OFFS_W{1'b0}};
          active_adj <= cold_adj;
        end else if (coef_apply) begin
          active_h1  <= pending_h1;
          active_off <= pending_off;
          active_adj <= pending_adj;
        end
      end

      assign coef_active_h1  = active_h1;
      assign coef_active_off = active_off;
      assign coef_active_adj = active_adj;
    end else begin : g_no_h1
      assign coef_shadow_h1  = {LQ_H1_W{1'b0}};
      assign coef_active_h1  = {LQ_H1_W{1'b0}};
      assign coef_active_off = {LQ_OFFS_W{1'b0}};
      assign coef_active_adj = {LQ_ADJS_W{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Unused inputs
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire coef_unused = &{1'b0, reg_wdata[LQ_DATA_W-1:LQ_THR_W], adp_shadow_h1};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
