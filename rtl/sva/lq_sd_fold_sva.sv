// ============================================================================
// lq_sd_fold_sva.sv : block fold against a serial window recursion
// ============================================================================
module lq_sd_fold_sva #(
    parameter integer LANES       = 320,
    parameter integer BLOCK       = 32,
    parameter integer ADAPT_LANES = 10
) (
    clk,
    dp_rst_n,
    tree_valid_t,
    tree_tag_t,
    tree_metric_t,
    tree_surv_t,
    dec_valid_c1,
    dec_tag_c1,
    dec_level_c1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer HM_W      = LQ_SD_HM_W;
  localparam integer HS_W      = LQ_SD_HS_W;
  localparam integer HALF      = LQ_SD_HALF;
  localparam integer SYM_W     = LQ_SD_SYM_W;
  localparam integer MATRIX_W  = LQ_SD_ENTRIES * HM_W;
  localparam integer SURV_W    = LQ_SD_ENTRIES * HS_W;
  localparam integer METRIC_W  = LQ_SD_HALVES * MATRIX_W;
  localparam integer SURVS_W   = LQ_SD_HALVES * SURV_W;
  localparam integer EXT_M_W   = METRIC_W + 2 * MATRIX_W;
  localparam integer EXT_S_W   = SURVS_W + 2 * SURV_W;
  localparam integer DEC_W     = LANES * SYM_W;
  localparam integer BLK_DEC_W = BLOCK * SYM_W;
  localparam integer SURV_DEC  = (HALF - 1) * SYM_W;
  localparam integer COST_W    = HM_W + 3;
  localparam integer DELAY     = 3;
  // verilog_format: on

  input logic clk;
  // The reset clears the carry copy and disables the assertions
  /* verilator lint_off SYNCASYNCNET */
  input logic dp_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input logic tree_valid_t;
  input logic [LQ_SD_TAG_W-1:0] tree_tag_t;
  input logic [METRIC_W-1:0] tree_metric_t;
  input logic [SURVS_W-1:0] tree_surv_t;
  input logic dec_valid_c1;
  input logic [LQ_SD_TAG_W-1:0] dec_tag_c1;
  input logic [DEC_W-1:0] dec_level_c1;

  // ===========================================================================
  // Carry copy and extended words
  // ===========================================================================
  // Half-block 0 of the extended word is h(-2), whose survivors are never
  // used, so its survivor slot is left at 0.
  logic [2*MATRIX_W-1:0] fold_carry_metric;
  logic [    SURV_W-1:0] fold_carry_surv;
  logic                  fold_seen;

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      fold_carry_metric <= '0;
      fold_carry_surv   <= '0;
      fold_seen         <= 1'b0;
    end else if (tree_valid_t) begin
      fold_carry_metric <= tree_metric_t[METRIC_W-1-:2*MATRIX_W];
      fold_carry_surv   <= tree_surv_t[SURVS_W-1-:SURV_W];
      fold_seen         <= 1'b1;
    end
  end

  logic [      DELAY-1:0] fold_valid;
  logic [      DELAY-1:0] fold_first;
  logic [LQ_SD_TAG_W-1:0] fold_tag       [DELAY];
  logic [    EXT_M_W-1:0] fold_ext_metric[DELAY];
  logic [    EXT_S_W-1:0] fold_ext_surv  [DELAY];

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      fold_valid <= '0;
      fold_first <= '0;
    end else begin
      fold_valid <= {fold_valid[DELAY-2:0], tree_valid_t};
      fold_first <= {fold_first[DELAY-2:0], tree_valid_t & !fold_seen};
    end
  end

  always_ff @(posedge clk) begin
    fold_tag[0]        <= tree_tag_t;
    fold_ext_metric[0] <= {tree_metric_t, fold_carry_metric};
    fold_ext_surv[0]   <= {tree_surv_t, fold_carry_surv, {SURV_W{1'b0}}};
    for (int d = 1; d < DELAY; d++) begin
      fold_tag[d]        <= fold_tag[d-1];
      fold_ext_metric[d] <= fold_ext_metric[d-1];
      fold_ext_surv[d]   <= fold_ext_surv[d-1];
    end
  end

  // ===========================================================================
  // Stream
  // ===========================================================================
  a_valid_delay :
  assert property (@(posedge clk) disable iff (!dp_rst_n) dec_valid_c1 == fold_valid[DELAY-1])
  else $error("decide valid differs from the tree valid delayed by %0d", DELAY);

  a_tag_delay :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
    dec_valid_c1 |-> dec_tag_c1 == fold_tag[DELAY-1])
  else $error("decide tag %0d, word tag %0d", dec_tag_c1, fold_tag[DELAY-1]);

  // ===========================================================================
  // Serial recursion over the four half-block matrices of each block
  // ===========================================================================
  typedef logic [COST_W-1:0] cost_t;

  function automatic cost_t entry(input logic [EXT_M_W-1:0] metrics, input int half, input int s,
                                  input int e);
    return cost_t'(metrics[(half*LQ_SD_ENTRIES+4*s+e)*HM_W+:HM_W]);
  endfunction

  function automatic logic [HS_W-1:0] path(input logic [EXT_S_W-1:0] survs, input int half,
                                           input int s, input int e);
    return survs[(half*LQ_SD_ENTRIES+4*s+e)*HS_W+:HS_W];
  endfunction

  genvar blk;
  generate
    for (blk = 0; blk < LQ_SD_BLOCKS; blk++) begin : g_block
      logic  [BLK_DEC_W-1:0] decided;
      logic  [BLK_DEC_W-1:0] serial;
      cost_t                 serial_cost;
      cost_t                 decided_cost;
      logic                  decided_found;
      logic                  cost_ok;
      logic                  unique_path;
      logic                  level_ok;

      assign decided = dec_level_c1[blk*BLK_DEC_W+:BLK_DEC_W];

      always_comb begin
        logic  [EXT_M_W-1:0] metrics;
        logic  [EXT_S_W-1:0] survs;
        cost_t               metric  [5] [4];
        int                  count   [5] [4];
        int                  pointer [5] [4];
        cost_t               beta    [4];
        cost_t               sum;
        cost_t               best;
        int                  from;
        int                  paths;
        int                  state   [5];
        int                  mid;
        int                  last;

        metrics = fold_ext_metric[DELAY-1];
        survs   = fold_ext_surv[DELAY-1];

        // Half-blocks X, Y, Z and T as four steps, lowest predecessor on ties
        for (int s = 0; s < 4; s++) begin
          metric[0][s]  = '0;
          count[0][s]   = 1;
          pointer[0][s] = 0;
        end
        for (int k = 1; k <= 4; k++) begin
          for (int e = 0; e < 4; e++) begin
            best = '1;
            from = 0;
            for (int s = 0; s < 4; s++) begin
              sum = metric[k-1][s] + entry(metrics, 2 * blk + k - 1, s, e);
              if (sum < best) begin
                best = sum;
                from = s;
              end
            end
            paths = 0;
            for (int s = 0; s < 4; s++) begin
              sum = metric[k-1][s] + entry(metrics, 2 * blk + k - 1, s, e);
              if (sum == best) paths += count[k-1][s];
            end
            metric[k][e]  = best;
            count[k][e]   = (paths > 2) ? 2 : paths;
            pointer[k][e] = from;
          end
        end

        serial_cost = '1;
        state[4]    = 0;
        for (int e = 0; e < 4; e++) begin
          if (metric[4][e] < serial_cost) begin
            serial_cost = metric[4][e];
            state[4]    = e;
          end
        end
        paths = 0;
        for (int e = 0; e < 4; e++) begin
          if (metric[4][e] == serial_cost) paths += count[4][e];
        end
        unique_path = (paths == 1);

        for (int k = 4; k >= 1; k--) begin
          state[k-1] = pointer[k][state[k]];
        end
        serial[0+:SURV_DEC]            = path(survs, 2 * blk + 1, state[1], state[2]);
        serial[SURV_DEC+:SYM_W]        = state[2][SYM_W-1:0];
        serial[HALF*SYM_W+:SURV_DEC]   = path(survs, 2 * blk + 2, state[2], state[3]);
        serial[BLK_DEC_W-SYM_W+:SYM_W] = state[3][SYM_W-1:0];

        // Decided path: its survivors must be those of Y and Z
        mid                            = int'(decided[SURV_DEC+:SYM_W]);
        last                           = int'(decided[BLK_DEC_W-SYM_W+:SYM_W]);
        for (int s = 0; s < 4; s++) begin
          beta[s] = '1;
          for (int e = 0; e < 4; e++) begin
            if (entry(metrics, 2 * blk + 3, s, e) < beta[s])
              beta[s] = entry(metrics, 2 * blk + 3, s, e);
          end
        end
        decided_found = 1'b0;
        best          = '1;
        for (int s = 0; s < 4; s++) begin
          sum = metric[1][s] + entry(metrics, 2 * blk + 1, s, mid);
          if (path(survs, 2 * blk + 1, s, mid) == decided[0+:SURV_DEC] && sum < best) begin
            best          = sum;
            decided_found = 1'b1;
          end
        end
        if (path(survs, 2 * blk + 2, mid, last) != decided[HALF*SYM_W+:SURV_DEC]) begin
          decided_found = 1'b0;
        end
        decided_cost = best + entry(metrics, 2 * blk + 2, mid, last) + beta[last];

        cost_ok      = decided_found && decided_cost == serial_cost;
        level_ok     = decided == serial;
      end

      a_window_cost :
      assert property (@(posedge clk) disable iff (!dp_rst_n) dec_valid_c1 |-> cost_ok)
      else
        $error(
            "block %0d: decided path %h costs %0d (survivors %0s), serial least cost %0d",
            blk,
            decided,
            decided_cost,
            decided_found ? "match" : "differ",
            serial_cost
        );

      a_unique_path :
      assert property (@(posedge clk) disable iff (!dp_rst_n)
        dec_valid_c1 && unique_path |-> level_ok)
      else $error("block %0d: decisions %h, unique serial path %h", blk, decided, serial);
    end
  endgenerate

  // ===========================================================================
  // First word after a reset
  // ===========================================================================
  // The cleared carry gives survivor symbols 0 ahead of m* in block 0.
  a_first_word :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
    dec_valid_c1 && fold_first[DELAY-1] |-> dec_level_c1[0+:SURV_DEC] == '0)
  else $error("first word after reset: leading decisions %h", dec_level_c1[0+:SURV_DEC]);

endmodule
