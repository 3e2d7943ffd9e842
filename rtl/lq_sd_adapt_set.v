// ============================================================================
// lq_sd_adapt_set.v : accumulators, reference sets and commits
// ============================================================================

module lq_sd_adapt_set (
    clk,
    rst_n,
    dp_rst_n,
    dp_in_reset,
    in_valid,
    hold,
    cfg_run,
    cfg_commit_intvl,
    cfg_ref_unit,
    reg_shadow_we,
    reg_shadow_index,
    reg_shadow_value,
    reg_commit,
    adp_update_g2,
    adp_delta_g2,
    adp_acc,
    adp_apply,
    adp_request,
    adp_pending_soft,
    adp_pending_adapt,
    adp_interval,
    adp_set_load,
    adp_set_refs,
    adp_set_tag,
    adp_shadow_refs,
    adp_active_refs,
    adp_tag,
    adp_busy,
    adp_pending,
    adp_commit_count,
    adp_update_count
);

  parameter integer LANES = 320;
  parameter integer BLOCK = 32;
  parameter integer ADAPT_LANES = 10;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer DELTA_W  = LQ_SD_GRAD_W + LQ_SD_STEP_MAX;
  localparam integer DELTAS_W = LQ_SD_REFS * DELTA_W;
  localparam integer ACCS_W   = LQ_SD_REFS * LQ_SD_ACC_W;
  localparam integer SUM_W    = LQ_SD_ACC_W + 1;
  localparam integer INDEX_W  = $clog2(LQ_SD_REFS);
  localparam integer DRAIN_W  = $clog2(LQ_SD_DRAIN + 1);
  // verilog_format: on

  localparam [DRAIN_W-1:0] DRAIN = LQ_SD_DRAIN[DRAIN_W-1:0];
  localparam [LQ_SD_ACC_W-1:0] ACC_MAX = {1'b0, {(LQ_SD_ACC_W - 1) {1'b1}}};
  localparam [LQ_SD_ACC_W-1:0] ACC_MIN = {1'b1, {(LQ_SD_ACC_W - 1) {1'b0}}};

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire dp_rst_n;
  input wire dp_in_reset;

  input wire in_valid;
  input wire hold;

  input wire cfg_run;
  input wire [LQ_SD_INTVL_W-1:0] cfg_commit_intvl;
  input wire [LQ_SD_UNIT_W-1:0] cfg_ref_unit;

  input wire reg_shadow_we;
  input wire [INDEX_W-1:0] reg_shadow_index;
  input wire [LQ_SD_REF_W-1:0] reg_shadow_value;
  input wire reg_commit;

  input wire adp_update_g2;
  input wire [DELTAS_W-1:0] adp_delta_g2;

  output reg [ACCS_W-1:0] adp_acc;
  output wire adp_apply;
  output reg adp_request;
  output reg adp_pending_soft;
  output reg adp_pending_adapt;
  output reg [LQ_SD_INTVL_W-1:0] adp_interval;

  output wire adp_set_load;
  output wire [LQ_SD_REFS_W-1:0] adp_set_refs;
  output wire [LQ_SD_TAG_W-1:0] adp_set_tag;

  output wire [LQ_SD_REFS_W-1:0] adp_shadow_refs;
  output reg [LQ_SD_REFS_W-1:0] adp_active_refs;
  output reg [LQ_SD_TAG_W-1:0] adp_tag;
  output wire adp_busy;
  output wire adp_pending;
  output reg [LQ_SD_COUNT_W-1:0] adp_commit_count;
  output reg [LQ_SD_COUNT_W-1:0] adp_update_count;

  // ==========================================================================
  // Grid of REF_UNIT
  // ==========================================================================
  wire [LQ_SD_REFS_W-1:0] adp_grid;

  genvar entry;
  generate
    for (entry = 0; entry < LQ_SD_REFS; entry = entry + 1) begin : g_grid
      // A[c] + A[p] = 2 (p + c) - 6
      localparam integer WEIGHT_N = 2 * ((entry / LQ_SD_STATES) + (entry % LQ_SD_STATES)) - 6;
      localparam signed [LQ_SD_REF_W-1:0] WEIGHT = WEIGHT_N[LQ_SD_REF_W-1:0];

      wire signed [LQ_SD_REF_W-1:0] unit;
      wire signed [LQ_SD_REF_W-1:0] product;

      assign unit = {{(LQ_SD_REF_W - LQ_SD_UNIT_W) {1'b0}}, cfg_ref_unit};
      assign product = unit * WEIGHT;

      assign adp_grid[entry*LQ_SD_REF_W+:LQ_SD_REF_W] = product;
    end
  endgenerate

  // ==========================================================================
  // Commit application
  // ==========================================================================
  // A pending adaptation commit is cancelled in every cycle with hold at 1,
  // so it can only apply to a word accepted while hold is 0.
  assign adp_pending  = adp_pending_soft || adp_pending_adapt;
  assign adp_apply    = in_valid && (adp_pending_soft || (adp_pending_adapt && !hold));

  assign adp_set_load = dp_in_reset || adp_apply;
  assign adp_set_refs = dp_in_reset ? adp_grid : adp_shadow_refs;
  assign adp_set_tag  = adp_apply ? adp_tag + 1'b1 : adp_tag;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      adp_pending_soft  <= 1'b0;
      adp_pending_adapt <= 1'b0;
    end else begin
      adp_pending_soft  <= (adp_pending_soft && !adp_apply) || reg_commit;
      adp_pending_adapt <= !hold && ((adp_pending_adapt && !adp_apply) || adp_request);
    end
  end

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      adp_tag          <= {LQ_SD_TAG_W{1'b0}};
      adp_commit_count <= {LQ_SD_COUNT_W{1'b0}};
    end else if (adp_apply) begin
      adp_tag          <= adp_tag + 1'b1;
      adp_commit_count <= adp_commit_count + 1'b1;
    end
  end

  // ==========================================================================
  // Accumulators and sets
  // ==========================================================================
  generate
    for (entry = 0; entry < LQ_SD_REFS; entry = entry + 1) begin : g_entry
      localparam integer RESET_N = LQ_SD_UNIT_RESET *
          (2 * ((entry / LQ_SD_STATES) + (entry % LQ_SD_STATES)) - 6);
      localparam [LQ_SD_REF_W-1:0] RESET_REF = RESET_N[LQ_SD_REF_W-1:0];
      localparam [LQ_SD_ACC_W-1:0] RESET_ACC = {RESET_REF, {LQ_SD_ACC_FRAC{1'b0}}};

      wire [LQ_SD_ACC_W-1:0] acc;
      wire [    DELTA_W-1:0] delta;
      wire [      SUM_W-1:0] sum;
      wire                   over;
      wire [LQ_SD_ACC_W-1:0] added;
      wire                   written;

      assign acc     = adp_acc[entry*LQ_SD_ACC_W+:LQ_SD_ACC_W];
      assign delta   = adp_delta_g2[entry*DELTA_W+:DELTA_W];
      assign sum     = {acc[LQ_SD_ACC_W-1], acc} + {{(SUM_W - DELTA_W) {delta[DELTA_W-1]}}, delta};
      assign over    = (sum[SUM_W-1] != sum[SUM_W-2]);
      assign added   = !over ? sum[LQ_SD_ACC_W-1:0] : sum[SUM_W-1] ? ACC_MIN : ACC_MAX;
      assign written = reg_shadow_we && (reg_shadow_index == entry);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          adp_acc[entry*LQ_SD_ACC_W+:LQ_SD_ACC_W] <= RESET_ACC;
        end else if (dp_in_reset) begin
          adp_acc[entry*LQ_SD_ACC_W+:LQ_SD_ACC_W] <= {
            adp_grid[entry*LQ_SD_REF_W+:LQ_SD_REF_W], {LQ_SD_ACC_FRAC{1'b0}}
          };
        end else if (written) begin
          adp_acc[entry*LQ_SD_ACC_W+:LQ_SD_ACC_W] <= {reg_shadow_value, {LQ_SD_ACC_FRAC{1'b0}}};
        end else if (adp_update_g2) begin
          adp_acc[entry*LQ_SD_ACC_W+:LQ_SD_ACC_W] <= added;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          adp_active_refs[entry*LQ_SD_REF_W+:LQ_SD_REF_W] <= RESET_REF;
        end else if (adp_set_load) begin
          adp_active_refs[entry*LQ_SD_REF_W+:LQ_SD_REF_W] <=
              adp_set_refs[entry*LQ_SD_REF_W+:LQ_SD_REF_W];
        end
      end

      assign adp_shadow_refs[entry*LQ_SD_REF_W+:LQ_SD_REF_W] = acc[LQ_SD_ACC_W-1-:LQ_SD_REF_W];
    end
  endgenerate

  // ==========================================================================
  // Update count, interval count and commit request
  // ==========================================================================
  // With COMMIT_INTVL at 0 the count is left as it is, so a count left over
  // from an earlier interval is compared again once an interval is written.
  wire                   adp_intvl_on;
  wire [LQ_SD_INTVL_W:0] adp_interval_next;
  wire                   adp_reach;

  assign adp_intvl_on      = (cfg_commit_intvl != {LQ_SD_INTVL_W{1'b0}});
  assign adp_interval_next = {1'b0, adp_interval} + 1'b1;
  assign adp_reach         = adp_intvl_on && (adp_interval_next >= {1'b0, cfg_commit_intvl});

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      adp_update_count <= {LQ_SD_COUNT_W{1'b0}};
      adp_interval     <= {LQ_SD_INTVL_W{1'b0}};
    end else if (adp_update_g2) begin
      adp_update_count <= adp_update_count + 1'b1;
      if (adp_reach) begin
        adp_interval <= {LQ_SD_INTVL_W{1'b0}};
      end else if (adp_intvl_on) begin
        adp_interval <= adp_interval_next[LQ_SD_INTVL_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      adp_request <= 1'b0;
    end else begin
      adp_request <= adp_update_g2 && adp_reach;
    end
  end

  // ==========================================================================
  // Busy and its drain
  // ==========================================================================
  reg [DRAIN_W-1:0] adp_drain;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      adp_drain <= {DRAIN_W{1'b0}};
    end else if (cfg_run) begin
      adp_drain <= DRAIN;
    end else if (adp_drain != {DRAIN_W{1'b0}}) begin
      adp_drain <= adp_drain - 1'b1;
    end
  end

  assign adp_busy = cfg_run || (adp_drain != {DRAIN_W{1'b0}});

endmodule
