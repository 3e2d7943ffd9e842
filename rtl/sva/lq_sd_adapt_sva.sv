// ============================================================================
// lq_sd_adapt_sva.sv : set tag, commit and accumulator checks
// ============================================================================

module lq_sd_adapt_sva #(
    parameter integer LANES       = 320,
    parameter integer BLOCK       = 32,
    parameter integer ADAPT_LANES = 10
) (
    clk,
    rst_n,
    dp_rst_n,
    dp_in_reset,
    in_valid,
    hold,
    met_valid_i1,
    met_tag_i1,
    dec_valid_c1,
    dec_tag_c1,
    cfg_run,
    cfg_commit_intvl,
    reg_shadow_we,
    reg_shadow_index,
    reg_shadow_value,
    reg_commit,
    adp_set_load,
    adp_set_refs,
    adp_set_tag,
    adp_shadow_refs,
    adp_active_refs,
    adp_tag,
    adp_busy,
    adp_pending,
    adp_commit_count,
    adp_update_count,
    adp_err_valid,
    adp_update,
    adp_valid_c1,
    adp_tag_c1,
    adp_refs_c1,
    adp_acc,
    adp_apply,
    adp_request,
    adp_pending_soft,
    adp_pending_adapt,
    adp_interval,
    adp_update_g2,
    adp_delta_g2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam int DEPTH    = LQ_SD_LATENCY - 2;
  localparam int INDEX_W  = $clog2(LQ_SD_REFS);
  localparam int DELTA_W  = LQ_SD_GRAD_W + LQ_SD_STEP_MAX;
  localparam int DELTAS_W = LQ_SD_REFS * DELTA_W;
  localparam int ACCS_W   = LQ_SD_REFS * LQ_SD_ACC_W;
  localparam int SUM_W    = LQ_SD_ACC_W + 2;
  // verilog_format: on

  localparam logic signed [LQ_SD_ACC_W-1:0] ACC_MAX = {1'b0, {(LQ_SD_ACC_W - 1) {1'b1}}};
  localparam logic signed [LQ_SD_ACC_W-1:0] ACC_MIN = {1'b1, {(LQ_SD_ACC_W - 1) {1'b0}}};

  // ==========================================================================
  // Ports
  // ==========================================================================
  /* verilator lint_off SYNCASYNCNET */
  input logic clk;
  input logic rst_n;
  input logic dp_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic dp_in_reset;

  input logic in_valid;
  input logic hold;
  input logic met_valid_i1;
  input logic [LQ_SD_TAG_W-1:0] met_tag_i1;
  input logic dec_valid_c1;
  input logic [LQ_SD_TAG_W-1:0] dec_tag_c1;

  input logic cfg_run;
  input logic [LQ_SD_INTVL_W-1:0] cfg_commit_intvl;
  input logic reg_shadow_we;
  input logic [INDEX_W-1:0] reg_shadow_index;
  input logic [LQ_SD_REF_W-1:0] reg_shadow_value;
  input logic reg_commit;

  input logic adp_set_load;
  input logic [LQ_SD_REFS_W-1:0] adp_set_refs;
  input logic [LQ_SD_TAG_W-1:0] adp_set_tag;
  input logic [LQ_SD_REFS_W-1:0] adp_shadow_refs;
  input logic [LQ_SD_REFS_W-1:0] adp_active_refs;
  input logic [LQ_SD_TAG_W-1:0] adp_tag;
  input logic adp_busy;
  input logic adp_pending;
  input logic [LQ_SD_COUNT_W-1:0] adp_commit_count;
  input logic [LQ_SD_COUNT_W-1:0] adp_update_count;
  input logic adp_err_valid;

  input logic adp_update;
  input logic adp_valid_c1;
  input logic [LQ_SD_TAG_W-1:0] adp_tag_c1;
  input logic [LQ_SD_REFS_W-1:0] adp_refs_c1;
  input logic [ACCS_W-1:0] adp_acc;
  input logic adp_apply;
  input logic adp_request;
  input logic adp_pending_soft;
  input logic adp_pending_adapt;
  input logic [LQ_SD_INTVL_W-1:0] adp_interval;
  input logic adp_update_g2;
  input logic [DELTAS_W-1:0] adp_delta_g2;

  // ==========================================================================
  // Values of the previous cycle
  // ==========================================================================
  // Sampled on every edge, reset or not, so that the first cycle after a
  // release compares against the reset cycle.
  logic                     last_rst_n;
  logic                     last_dp_rst_n;
  logic                     last_dp_in_reset;
  logic                     last_hold;
  logic                     last_apply;
  logic [  LQ_SD_TAG_W-1:0] last_tag;
  logic [LQ_SD_COUNT_W-1:0] last_commit_count;
  logic [LQ_SD_COUNT_W-1:0] last_update_count;
  logic                     last_set_load;
  logic [ LQ_SD_REFS_W-1:0] last_set_refs;
  logic [ LQ_SD_REFS_W-1:0] last_active_refs;
  logic                     last_pending;
  logic                     last_pending_soft;
  logic                     last_reg_commit;
  logic                     last_request;
  logic                     last_update_g2;
  logic [LQ_SD_INTVL_W-1:0] last_intvl;
  logic [LQ_SD_INTVL_W-1:0] last_interval;
  logic                     last_dec_valid_c1;
  logic                     last_shadow_we;
  logic [      INDEX_W-1:0] last_shadow_index;
  logic [  LQ_SD_REF_W-1:0] last_shadow_value;

  always_ff @(posedge clk) begin
    last_rst_n        <= rst_n;
    last_dp_rst_n     <= dp_rst_n;
    last_dp_in_reset  <= dp_in_reset;
    last_hold         <= hold;
    last_apply        <= adp_apply;
    last_tag          <= adp_tag;
    last_commit_count <= adp_commit_count;
    last_update_count <= adp_update_count;
    last_set_load     <= adp_set_load;
    last_set_refs     <= adp_set_refs;
    last_active_refs  <= adp_active_refs;
    last_pending      <= adp_pending;
    last_pending_soft <= adp_pending_soft;
    last_reg_commit   <= reg_commit;
    last_request      <= adp_request;
    last_update_g2    <= adp_update_g2;
    last_intvl        <= cfg_commit_intvl;
    last_interval     <= adp_interval;
    last_dec_valid_c1 <= dec_valid_c1;
    last_shadow_we    <= reg_shadow_we;
    last_shadow_index <= reg_shadow_index;
    last_shadow_value <= reg_shadow_value;
  end

  // ==========================================================================
  // Tag and commit application
  // ==========================================================================
  a_apply_on_word :
  assert property (@(posedge clk) disable iff (!dp_rst_n) adp_apply |-> (in_valid && adp_pending))
  else $error("commit applied without a valid word and a pending commit");

  a_apply_not_cancelled :
  assert property (@(posedge clk) disable iff (!dp_rst_n) (adp_apply && hold) |-> adp_pending_soft)
  else $error("adaptation commit applied while hold is 1");

  a_tag_step :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      last_dp_rst_n |-> (adp_tag == LQ_SD_TAG_W'(last_tag + last_apply)))
  else $error("tag %0d after tag %0d and apply %0d", adp_tag, last_tag, last_apply);

  a_commit_count_step :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      last_dp_rst_n |-> (adp_commit_count == last_commit_count + last_apply))
  else $error("commit count moved without an applied commit");

  a_set_tag :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      adp_set_tag == LQ_SD_TAG_W'(adp_tag + adp_apply))
  else $error("word tag %0d with active tag %0d and apply %0d", adp_set_tag, adp_tag, adp_apply);

  // ==========================================================================
  // Set loads
  // ==========================================================================
  a_load_source :
  assert property (@(posedge clk) disable iff (!rst_n) adp_set_load |-> (adp_apply || dp_in_reset))
  else $error("set load outside a commit or the datapath reset");

  a_load_commit_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      (adp_set_load && !dp_in_reset) |-> (adp_set_refs == adp_shadow_refs))
  else $error("commit loads a set other than the shadow set");

  a_active_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (last_rst_n && (adp_active_refs != last_active_refs)) |-> last_set_load)
  else $error("active set changed without a load");

  a_active_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (last_rst_n && last_set_load) |-> (adp_active_refs == last_set_refs))
  else $error("active set differs from the loaded set");

  // ==========================================================================
  // Pending commit
  // ==========================================================================
  a_pending_rise :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      (last_dp_rst_n && adp_pending && !last_pending) |->
      (last_reg_commit || (last_request && !last_hold)))
  else $error("commit pending without a request");

  a_pending_fall :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      (last_dp_rst_n && !adp_pending && last_pending) |->
      (last_apply || (last_hold && !last_pending_soft)))
  else $error("pending commit cleared without application, cancel or reset");

  a_cancel_on_hold :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      (last_dp_rst_n && last_hold) |-> !adp_pending_adapt)
  else $error("adaptation commit still pending after hold");

  a_request_needs_interval :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      adp_request |-> (last_update_g2 && (last_intvl != '0)))
  else $error("commit request without an added update or with COMMIT_INTVL 0");

  a_interval_kept :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      (last_dp_rst_n && last_update_g2 && (last_intvl == '0)) |-> (adp_interval == last_interval))
  else $error("interval count moved with COMMIT_INTVL 0");

  // ==========================================================================
  // Software requests and busy
  // ==========================================================================
  a_shadow_write_idle :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      reg_shadow_we |-> (!adp_busy && !adp_pending && !dp_in_reset))
  else $error("shadow write while busy, pending or in reset");

  a_commit_idle :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      reg_commit |-> (!adp_busy && !adp_pending && !dp_in_reset))
  else $error("software commit while busy, pending or in reset");

  a_busy_run :
  assert property (@(posedge clk) disable iff (!dp_rst_n) cfg_run |-> adp_busy)
  else $error("not busy while RUN is 1");

  a_update_run :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      adp_update |-> (in_valid && cfg_run && !hold))
  else $error("update word without RUN, with hold or without a valid word");

  a_update_drained :
  assert property (@(posedge clk) disable iff (!dp_rst_n) adp_update_g2 |-> adp_busy)
  else $error("update added after the busy drain");

  a_update_count_step :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      last_dp_rst_n |-> (adp_update_count == last_update_count + last_update_g2))
  else $error("update count moved without an added update");

  // ==========================================================================
  // Words in flight
  // ==========================================================================
  // The tag and references that a word takes at I1 are followed here on
  // their own and must reach C1 unchanged.
  logic [       DEPTH-1:0] word_valid;
  logic [ LQ_SD_TAG_W-1:0] word_tag   [DEPTH];
  logic [LQ_SD_REFS_W-1:0] word_refs  [DEPTH];

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      word_valid <= '0;
    end else begin
      word_valid <= {word_valid[DEPTH-2:0], met_valid_i1};
    end
  end

  always_ff @(posedge clk) begin
    if (met_valid_i1) begin
      word_tag[0]  <= adp_tag;
      word_refs[0] <= adp_active_refs;
    end
    for (int stage = 1; stage < DEPTH; stage++) begin
      if (word_valid[stage-1]) begin
        word_tag[stage]  <= word_tag[stage-1];
        word_refs[stage] <= word_refs[stage-1];
      end
    end
  end

  a_tag_at_i1 :
  assert property (@(posedge clk) disable iff (!dp_rst_n) met_valid_i1 |-> (met_tag_i1 == adp_tag))
  else $error("word tag %0d at I1, active set tag %0d", met_tag_i1, adp_tag);

  a_valid_at_c1 :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      (adp_valid_c1 == dec_valid_c1) && (adp_valid_c1 == word_valid[DEPTH-1]))
  else $error("adaptation line and decisions out of step at C1");

  a_tag_at_c1 :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      adp_valid_c1 |-> ((adp_tag_c1 == dec_tag_c1) && (adp_tag_c1 == word_tag[DEPTH-1])))
  else
    $error(
        "word tag %0d at C1, decisions %0d, references %0d",
        adp_tag_c1,
        dec_tag_c1,
        word_tag[DEPTH-1]
    );

  a_refs_at_c1 :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      adp_valid_c1 |-> (adp_refs_c1 == word_refs[DEPTH-1]))
  else $error("references at C1 differ from those taken at I1");

  a_error_timing :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      last_dp_rst_n |-> (adp_err_valid == last_dec_valid_c1))
  else $error("error word not in the cycle after its decisions");

  // ==========================================================================
  // Accumulators
  // ==========================================================================
  // Every accumulator holds its last load or its saturated sum, the bounds
  // included, and the shadow set is its top bits.
  for (genvar entry = 0; entry < LQ_SD_REFS; entry++) begin : g_acc
    logic signed [LQ_SD_ACC_W-1:0] acc;
    logic signed [    DELTA_W-1:0] delta;
    logic signed [      SUM_W-1:0] sum;
    logic signed [LQ_SD_ACC_W-1:0] clipped;
    logic signed [LQ_SD_ACC_W-1:0] last_acc;
    logic signed [LQ_SD_ACC_W-1:0] last_clipped;
    logic                          last_plain;
    logic                          last_written;
    logic                          last_added;

    assign acc = adp_acc[entry*LQ_SD_ACC_W+:LQ_SD_ACC_W];
    assign delta = adp_delta_g2[entry*DELTA_W+:DELTA_W];
    assign sum = SUM_W'(acc) + SUM_W'(delta);
    assign clipped = (sum > SUM_W'(ACC_MAX)) ? ACC_MAX :
        (sum < SUM_W'(ACC_MIN)) ? ACC_MIN : LQ_SD_ACC_W'(sum);

    always_ff @(posedge clk) begin
      last_acc     <= acc;
      last_clipped <= clipped;
    end

    assign last_plain   = last_rst_n && !last_dp_in_reset;
    assign last_written = last_plain && last_shadow_we && (last_shadow_index == entry);
    assign last_added   = last_plain && last_update_g2 && !last_written;

    a_shadow_bits :
    assert property (@(posedge clk) disable iff (!rst_n)
        adp_shadow_refs[entry*LQ_SD_REF_W+:LQ_SD_REF_W] ==
        adp_acc[(entry+1)*LQ_SD_ACC_W-1-:LQ_SD_REF_W])
    else $error("shadow entry %0d is not the top of its accumulator", entry);

    a_acc_saturated :
    assert property (@(posedge clk) disable iff (!rst_n) last_added |-> (acc == last_clipped))
    else $error("accumulator %0d is %0d after %0d and its update", entry, acc, last_acc);

    a_acc_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        last_written |-> (acc == {last_shadow_value, {LQ_SD_ACC_FRAC{1'b0}}}))
    else $error("accumulator %0d missed its software write", entry);

    a_acc_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        (last_plain && !last_update_g2 && !last_written) |-> (acc == last_acc))
    else $error("accumulator %0d changed without a load or update", entry);
  end

endmodule
