// ============================================================================
// lq_coef_formal.sv : commit and tag proof harness for lq_coef
// ============================================================================
module lq_coef_formal (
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
    ing_valid_i1
);

  `include "lq_defs.vh"
  `include "lq_regmap.vh"

  // verilog_format: off
  localparam integer IDX_W   = 5;
  localparam integer COUNT_W = 32;
  localparam integer SET_W   = LQ_COEFS_W + LQ_TAPS + LQ_THRS_W + LQ_H1_W;
  // verilog_format: on

  input clk;
  input rst_n;
  input [LQ_MAIN_W-1:0] cfg_main_pos;
  input [LQ_THRS_W-1:0] cfg_thresh_init;
  input [LQ_GATE_THRESH_W-1:0] cfg_gate_thresh;
  input cfg_gate_en;
  input reg_shadow_wr;
  input [IDX_W-1:0] reg_shadow_idx;
  input [LQ_DATA_W-1:0] reg_wdata;
  input reg_commit;
  input reg_gate_clear;
  input adp_commit;
  input adp_gate_en;
  input adp_gate_clear;
  input adp_shadow_wr;
  input [LQ_COEFS_W-1:0] adp_shadow_coefs;
  input [LQ_H1_W-1:0] adp_shadow_h1;
  input [LQ_THRS_W-1:0] adp_shadow_thr;
  input ing_los;
  input ing_valid_i1;

  wire [LQ_COEFS_W-1:0] coef_coefs;
  wire [   LQ_TAPS-1:0] coef_gated;
  wire [  LQ_TAG_W-1:0] coef_tag;
  wire [  LQ_SET_W-1:0] coef_set;
  wire [LQ_COEFS_W-1:0] coef_shadow_coefs;
  wire [   LQ_H1_W-1:0] coef_shadow_h1;
  wire [ LQ_THRS_W-1:0] coef_shadow_thr;
  wire [   LQ_TAPS-1:0] coef_shadow_gated;
  wire                  coef_pending;
  wire [   COUNT_W-1:0] coef_commit_count;
  wire [ LQ_MAIN_W-1:0] coef_main_pos;
  wire                  coef_adp_accept;
  wire [LQ_COEFS_W-1:0] coef_next_coefs;
  wire [   LQ_TAPS-1:0] coef_next_gated;
  wire                  coef_load;

  lq_coef #(
      .DFE(1)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_main_pos     (cfg_main_pos),
      .cfg_thresh_init  (cfg_thresh_init),
      .cfg_gate_thresh  (cfg_gate_thresh),
      .cfg_gate_en      (cfg_gate_en),
      .reg_shadow_wr    (reg_shadow_wr),
      .reg_shadow_idx   (reg_shadow_idx),
      .reg_wdata        (reg_wdata),
      .reg_commit       (reg_commit),
      .reg_gate_clear   (reg_gate_clear),
      .adp_commit       (adp_commit),
      .adp_gate_en      (adp_gate_en),
      .adp_gate_clear   (adp_gate_clear),
      .adp_shadow_wr    (adp_shadow_wr),
      .adp_shadow_coefs (adp_shadow_coefs),
      .adp_shadow_h1    (adp_shadow_h1),
      .adp_shadow_thr   (adp_shadow_thr),
      .ing_los          (ing_los),
      .ing_valid_i1     (ing_valid_i1),
      .coef_coefs       (coef_coefs),
      .coef_gated       (coef_gated),
      .coef_tag         (coef_tag),
      .coef_set         (coef_set),
      .coef_shadow_coefs(coef_shadow_coefs),
      .coef_shadow_h1   (coef_shadow_h1),
      .coef_shadow_thr  (coef_shadow_thr),
      .coef_shadow_gated(coef_shadow_gated),
      .coef_pending     (coef_pending),
      .coef_commit_count(coef_commit_count),
      .coef_main_pos    (coef_main_pos),
      .coef_adp_accept  (coef_adp_accept),
      .coef_next_coefs  (coef_next_coefs),
      .coef_next_gated  (coef_next_gated),
      .coef_load        (coef_load)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // The register file refuses a software commit while one is pending or
  // adaptation runs, and it never gives a main position outside 1 to 4
  always @* begin
    if (!started) assume (!rst_n);
    if (reg_commit) assume (!coef_pending && !adp_commit);
    assume (cfg_main_pos >= LQ_MAIN_MIN && cfg_main_pos <= LQ_MAIN_MAX);
  end

  // ==========================================================================
  // Reference acceptance and gate evaluation
  // ==========================================================================
  wire                     ref_apply = coef_pending && ing_valid_i1;
  wire                     ref_adp_accept = adp_commit && !ing_los && (!coef_pending || ref_apply);
  wire                     ref_accept = reg_commit || ref_adp_accept;
  wire                     ref_gate_on = reg_commit ? cfg_gate_en : adp_gate_en;

  reg     [LQ_COEFS_W-1:0] ref_coefs;
  reg     [   LQ_TAPS-1:0] ref_gated;
  integer                  tap;

  always @* begin
    for (tap = 0; tap < LQ_TAPS; tap = tap + 1) begin
      // Tap P + 1 is never gated by an adaptation commit of the DFE
      ref_gated[tap] = ref_gate_on && (tap != coef_main_pos) &&
          (reg_commit || (tap != coef_main_pos + 1)) && (coef_shadow_gated[tap] || ($signed(coef_shadow_coefs[tap*LQ_COEF_W+:LQ_COEF_W]) >
                                      -$signed({1'b0, cfg_gate_thresh}) &&
                                      $signed(coef_shadow_coefs[tap*LQ_COEF_W+:LQ_COEF_W]) <
                                      $signed({1'b0, cfg_gate_thresh})));
      ref_coefs[tap*LQ_COEF_W+:LQ_COEF_W] =
          ref_gated[tap] ? {LQ_COEF_W{1'b0}} : coef_shadow_coefs[tap*LQ_COEF_W+:LQ_COEF_W];
    end
  end

  // adj is T_j + ceil(h1 * A) exactly when the gap below, at the scale of h1,
  // is 0 to one LSB of h1 short of a whole z LSB
  function automatic adj_exact(input [LQ_ADJ_W-1:0] adj, input [LQ_THR_W-1:0] thr_value,
                               input [LQ_H1_W-1:0] h1, input integer amplitude);
    integer gap;
    begin
      gap = ($signed(adj) - $signed(thr_value)) * (1 << LQ_H1_FRAC) - $signed(h1) * amplitude;
      adj_exact = (gap >= 0) && (gap < (1 << LQ_H1_FRAC));
    end
  endfunction

  // offset is ceil (round_up) or floor of h1 * amplitude in whole z LSBs
  function automatic offset_exact(input [LQ_ADJ_W-1:0] offset, input [LQ_H1_W-1:0] h1,
                                  input integer amplitude, input integer round_up);
    integer gap;
    begin
      gap = $signed(offset) * (1 << LQ_H1_FRAC) - $signed(h1) * amplitude;
      if (round_up != 0) offset_exact = (gap >= 0) && (gap < (1 << LQ_H1_FRAC));
      else offset_exact = (gap <= 0) && (gap > -(1 << LQ_H1_FRAC));
    end
  endfunction

  function automatic offsets_exact(input [LQ_OFFS_W-1:0] offsets, input [LQ_H1_W-1:0] h1);
    begin
      offsets_exact = offset_exact(offsets[LQ_OFF_UP_ONCE*LQ_ADJ_W+:LQ_ADJ_W], h1, 1, 1) &&
          offset_exact(offsets[LQ_OFF_DOWN_ONCE*LQ_ADJ_W+:LQ_ADJ_W], h1, 1, 0) &&
          offset_exact(offsets[LQ_OFF_UP_THRICE*LQ_ADJ_W+:LQ_ADJ_W], h1, 3, 1) &&
          offset_exact(offsets[LQ_OFF_DOWN_THRICE*LQ_ADJ_W+:LQ_ADJ_W], h1, 3, 0);
    end
  endfunction

  // ==========================================================================
  // Expected pending set and commit count
  // ==========================================================================
  reg [SET_W-1:0] expect_set;
  reg [SET_W-1:0] expect_applied;
  reg check_applied;
  reg [COUNT_W-1:0] accepted;
  reg [LQ_COEFS_W+LQ_TAPS-1:0] last_next;
  reg last_load;
  reg [LQ_SET_W+LQ_TAPS+LQ_COEFS_W-1:0] last_active;
  reg last_run;

  wire [SET_W-1:0] shadow_set = {ref_coefs, ref_gated, coef_shadow_thr, coef_shadow_h1};
  wire [SET_W-1:0] active_set = {
    coef_coefs, coef_gated, coef_set[LQ_SET_THR_LSB+:LQ_THRS_W], coef_set[LQ_SET_H1_LSB+:LQ_H1_W]
  };
  wire [LQ_SET_W+LQ_TAPS+LQ_COEFS_W-1:0] active_all = {coef_set, coef_gated, coef_coefs};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted      <= {COUNT_W{1'b0}};
      check_applied <= 1'b0;
      last_load     <= 1'b0;
      last_run      <= 1'b0;
    end else begin
      accepted      <= accepted + ref_accept;
      check_applied <= ref_apply;
      last_load     <= coef_load;
      last_run      <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ref_accept) expect_set <= shadow_set;
    expect_applied <= expect_set;
    last_next      <= {coef_next_coefs, coef_next_gated};
    last_active    <= active_all;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  integer level;
  integer thr;

  always @* begin
    if (rst_n) begin
      // Every accepted commit is counted once, pending or applied
      assert (coef_commit_count + coef_pending == accepted);
      assert (coef_adp_accept == ref_adp_accept);
      assert (coef_tag == coef_commit_count[LQ_TAG_W-1:0]);

      // An applied set is exactly the set evaluated at acceptance
      if (check_applied) assert (active_set == expect_applied);

      // The active set changes only on a load, to the announced next set
      if (last_run && !last_load) assert (active_all == last_active);
      if (last_run && last_load) assert ({coef_coefs, coef_gated} == last_next);

      // Adjusted thresholds belong to the h1 and thresholds of their own set
      for (level = 0; level < LQ_LEVELS; level = level + 1) begin
        for (thr = 0; thr < LQ_THR_N; thr = thr + 1) begin
          assert (adj_exact(coef_set[LQ_SET_ADJ_LSB+(level*LQ_THR_N+thr)*LQ_ADJ_W+:LQ_ADJ_W],
                            coef_set[LQ_SET_THR_LSB+thr*LQ_THR_W+:LQ_THR_W],
                            coef_set[LQ_SET_H1_LSB+:LQ_H1_W], 2 * level - 3));
        end
      end

      // The h1 offsets carried for the DFE belong to the h1 of their own set
      assert (offsets_exact(coef_set[LQ_SET_OFF_LSB+:LQ_OFFS_W], coef_set[LQ_SET_H1_LSB+:LQ_H1_W]));

      // Lemmas: the pending registers hold the expected set and its own
      // adjusted thresholds and offsets
      if (coef_pending && !u_dut.coef_cold) begin
        assert (offsets_exact(u_dut.g_h1.pending_off, u_dut.g_h1.pending_h1));
        assert ({u_dut.coef_pending_coefs, u_dut.coef_pending_gated, u_dut.coef_pending_thr,
                 u_dut.g_h1.pending_h1} == expect_set);
        for (level = 0; level < LQ_LEVELS; level = level + 1) begin
          for (thr = 0; thr < LQ_THR_N; thr = thr + 1) begin
            assert (adj_exact(u_dut.g_h1.pending_adj[(level*LQ_THR_N+thr)*LQ_ADJ_W+:LQ_ADJ_W],
                              u_dut.coef_pending_thr[thr*LQ_THR_W+:LQ_THR_W], u_dut.g_h1.pending_h1,
                              2 * level - 3));
          end
        end
      end
    end
  end

  // Reachability: commits on consecutive words, an adaptation commit dropped
  reg applied_once;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) applied_once <= 1'b0;
    else applied_once <= applied_once | ref_apply;
  end

  always @* begin
    cover (rst_n && applied_once && ref_apply && ref_adp_accept);
    cover (rst_n && adp_commit && coef_pending && !ing_valid_i1 && !ing_los);
  end

endmodule
