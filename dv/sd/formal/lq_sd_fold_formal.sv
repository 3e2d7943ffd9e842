// ============================================================================
// lq_sd_fold_formal.sv : span tree and fold proof harness
// ============================================================================
module lq_sd_fold_formal #(
    parameter integer LANES       = 8,
    parameter integer BLOCK       = 4,
    parameter integer ADAPT_LANES = 8,
    parameter integer CHECK_FOLD  = 1,
    parameter integer VALUE_BITS  = 7
) (
    clk,
    dp_rst_n,
    met_valid_m1,
    met_tag_m1,
    met_value_m1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer WORD_BM_W   = LANES * LQ_SD_ENTRIES * LQ_SD_BM_W;
  localparam integer LANE_BM_W   = LQ_SD_ENTRIES * LQ_SD_BM_W;
  localparam integer EXT_BM_W    = (LANES + BLOCK) * LANE_BM_W;
  localparam integer WIN_BM_W    = 2 * BLOCK * LANE_BM_W;
  localparam integer DEC_W       = LANES * LQ_SD_SYM_W;
  localparam integer BLK_DEC_W   = BLOCK * LQ_SD_SYM_W;
  localparam integer HALF_SYM_W  = LQ_SD_HALF * LQ_SD_SYM_W;
  localparam integer STEPS       = 2 * BLOCK;
  localparam integer REF_W       = VALUE_BITS + $clog2(STEPS) + 1;
  localparam integer REF_VEC_W   = (STEPS + 1) * 4 * REF_W;
  localparam integer THRU_VEC_W  = (STEPS + 1) * 4 * (REF_W + 1);
  localparam integer TRACE_W     = (STEPS + 1) * LQ_SD_SYM_W;
  localparam integer TREE_LAT    = LQ_SD_LEVELS;
  localparam integer DELAY       = LQ_SD_LEVELS + 3;
  localparam integer CHECK_FIRST = CHECK_FOLD;
  // verilog_format: on

  input clk;
  input dp_rst_n;
  input met_valid_m1;
  input [LQ_SD_TAG_W-1:0] met_tag_m1;
  input [LANES*LQ_SD_ENTRIES*VALUE_BITS-1:0] met_value_m1;

  // Metric bits from VALUE_BITS up are tied to 0, so synthesis narrows the
  // sums and comparisons that see them
  wire [WORD_BM_W-1:0] met_bm_m1;

  genvar metric;
  generate
    for (metric = 0; metric < LANES * LQ_SD_ENTRIES; metric = metric + 1) begin : g_metric
      if (VALUE_BITS < LQ_SD_BM_W) begin : g_tie
        assign met_bm_m1[metric*LQ_SD_BM_W+:LQ_SD_BM_W] = {
          {(LQ_SD_BM_W - VALUE_BITS) {1'b0}}, met_value_m1[metric*VALUE_BITS+:VALUE_BITS]
        };
      end else begin : g_full
        assign met_bm_m1[metric*LQ_SD_BM_W+:LQ_SD_BM_W] = met_value_m1[metric*VALUE_BITS+:VALUE_BITS];
      end
    end
  endgenerate

  `include "lq_sd_fold_chain.svh"

  // ==========================================================================
  // Tree output
  // ==========================================================================
  always @* begin
    if (dp_rst_n) begin
      assert (tree_valid_t == ref_valid[TREE_LAT-1]);
    end
  end

  // ==========================================================================
  // Window cost and decisions against the serial recursion
  // ==========================================================================
  // The decided cost is the forward metric into the first decided state,
  // the decided steps and the backward metric out of the last one. It lies
  // between the least cost and the cost of the serial traceback, which
  // equals the least cost, and every decided or traced state has a least
  // cost through it no higher than its path. Each of these bounds follows a
  // single path, which the solver decides, while it stalls on the equality
  // of two networks of minimums.
  //
  // The word in C1 at CHECK_CYCLE is checked. Its bounds are held and
  // asserted one group per cycle, and the solver keeps each proved group as
  // a fact, so the last cycle joins them into the claims.
  // verilog_format: off
  localparam integer CHECK_CYCLE = 6;
  localparam integer HOLD        = 4;
  // verilog_format: on

  reg [3:0] cycle = 4'd0;

  always @(posedge clk) begin
    if (cycle != 4'd15) begin
      cycle <= cycle + 4'd1;
    end
  end

  wire          check_now;
  reg  [HOLD:1] check_held;
  wire [HOLD:0] check_line;

  assign check_now  = dec_valid_c1 && cycle == CHECK_CYCLE;
  assign check_line = {check_held, check_now};

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      check_held <= {HOLD{1'b0}};
    end else begin
      check_held <= check_line[HOLD-1:0];
    end
  end

  genvar blk;
  genvar hold;
  generate
    if (CHECK_FOLD != 0) begin : g_fold
      for (blk = 0; blk < LQ_SD_BLOCKS; blk = blk + 1) begin : g_block
        // verilog_format: off
        localparam integer COST_BITS = REF_W + 2;
        localparam integer THRU_BITS = REF_W + 1;
        localparam integer HELD_W    = 3 * COST_BITS + BLOCK * THRU_BITS + (STEPS + 1) * THRU_BITS +
                                       1 + 2 * BLK_DEC_W;
        // verilog_format: on

        wire    [           WIN_BM_W-1:0] window_bm;
        wire    [          REF_VEC_W-1:0] fwd_metric;
        wire    [          REF_VEC_W-1:0] bwd_metric;
        wire    [              REF_W-1:0] serial_cost;
        wire    [         THRU_VEC_W-1:0] serial_through;
        wire                              serial_unique;
        wire    [            TRACE_W-1:0] serial_trace;
        wire    [          BLK_DEC_W-1:0] decided_level;
        wire    [          BLK_DEC_W-1:0] traced_level;
        wire    [          COST_BITS-1:0] least_cost;
        wire    [          COST_BITS-1:0] decided_cost;
        reg     [          COST_BITS-1:0] trace_cost;
        reg     [    BLOCK*THRU_BITS-1:0] decided_through;
        reg     [(STEPS+1)*THRU_BITS-1:0] traced_through;
        wire    [             HELD_W-1:0] held_now;
        reg     [        HOLD*HELD_W-1:0] held_line;

        integer                           i;
        integer                           j;

        assign window_bm     = ref_word_bm[blk*BLOCK*LANE_BM_W+:WIN_BM_W];
        assign decided_level = dec_level_c1[blk*BLK_DEC_W+:BLK_DEC_W];
        assign traced_level  = serial_trace[(LQ_SD_HALF+1)*LQ_SD_SYM_W+:BLK_DEC_W];

        lq_sd_serial_ref #(
            .HALF      (LQ_SD_HALF),
            .VALUE_BITS(VALUE_BITS)
        ) u_ref (
            .window_bm     (window_bm),
            .fwd_metric    (fwd_metric),
            .bwd_metric    (bwd_metric),
            .serial_cost   (serial_cost),
            .serial_through(serial_through),
            .serial_unique (serial_unique),
            .serial_trace  (serial_trace)
        );

        assign least_cost = {2'b00, serial_cost};
        assign decided_cost = {2'b00, first_part(
            window_bm, fwd_metric, decided_level[0+:HALF_SYM_W]
        )} + {2'b00, second_part(
            window_bm, bwd_metric, decided_level[(LQ_SD_HALF-1)*LQ_SD_SYM_W+:HALF_SYM_W+LQ_SD_SYM_W]
        )};

        // Traceback cost, least cost through each decided and traced state
        always @* begin
          trace_cost = {COST_BITS{1'b0}};
          for (i = 0; i < STEPS; i = i + 1) begin
            trace_cost = trace_cost + {2'b00, bm_at(
              window_bm,
              i,
              serial_trace[i*LQ_SD_SYM_W+:LQ_SD_SYM_W],
              serial_trace[(i+1)*LQ_SD_SYM_W+:LQ_SD_SYM_W]
            )};
          end
          for (i = 0; i < BLOCK; i = i + 1) begin
            decided_through[i*THRU_BITS+:THRU_BITS] = through_at(
                serial_through, LQ_SD_HALF + 1 + i, decided_level[i*LQ_SD_SYM_W+:LQ_SD_SYM_W]);
          end
          for (i = 0; i <= STEPS; i = i + 1) begin
            traced_through[i*THRU_BITS+:THRU_BITS] =
                through_at(serial_through, i, serial_trace[i*LQ_SD_SYM_W+:LQ_SD_SYM_W]);
          end
        end

        assign held_now = {
          traced_level,
          decided_level,
          serial_unique,
          traced_through,
          decided_through,
          trace_cost,
          decided_cost,
          least_cost
        };

        always @(posedge clk) begin
          held_line <= {held_line[(HOLD-1)*HELD_W-1:0], held_now};
        end

        // Held copies, hold 0 in C1
        for (hold = 0; hold <= HOLD; hold = hold + 1) begin : g_held
          wire [             HELD_W-1:0] at;
          wire [          COST_BITS-1:0] least;
          wire [          COST_BITS-1:0] decided;
          wire [          COST_BITS-1:0] traced;
          wire [    BLOCK*THRU_BITS-1:0] decided_thru;
          wire [(STEPS+1)*THRU_BITS-1:0] traced_thru;
          wire                           one_path;
          wire [          BLK_DEC_W-1:0] decided_levels;
          wire [          BLK_DEC_W-1:0] traced_levels;

          if (hold == 0) begin : g_now
            assign at = held_now;
          end else begin : g_line
            assign at = held_line[(hold-1)*HELD_W+:HELD_W];
          end

          assign {traced_levels, decided_levels, one_path, traced_thru, decided_thru, traced, decided, least} = at;
        end

        always @* begin
          // Least cost below the decided cost
          if (dp_rst_n && check_line[0]) begin
            assert (g_held[0].least <= g_held[0].decided);
          end

          // Traceback at the least cost, decided states below the decided cost
          if (dp_rst_n && check_line[1]) begin
            assert (g_held[1].traced == g_held[1].least);
            for (j = 0; j < BLOCK; j = j + 1) begin
              assert ({1'b0, g_held[1].decided_thru[j*THRU_BITS+:THRU_BITS]} <= g_held[1].decided);
            end
          end

          // Traced states from one to the next, the last at the least cost
          if (dp_rst_n && check_line[2]) begin
            for (j = 0; j < STEPS; j = j + 1) begin
              assert (g_held[2].traced_thru[j*THRU_BITS+:THRU_BITS] <=
                      g_held[2].traced_thru[(j+1)*THRU_BITS+:THRU_BITS]);
            end
            assert ({1'b0, g_held[2].traced_thru[STEPS*THRU_BITS+:THRU_BITS]} == g_held[2].least);
          end

          // Decided cost below the traceback cost
          if (dp_rst_n && check_line[3]) begin
            assert (g_held[3].decided <= g_held[3].traced);
          end

          // Claims
          if (dp_rst_n && check_line[4]) begin
            assert (g_held[4].decided == g_held[4].least);
            if (g_held[4].one_path) begin
              assert (g_held[4].decided_levels == g_held[4].traced_levels);
            end
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Reference selects
  // ==========================================================================
  // Constant selects only, which keeps the solver away from shifters

  // Forward or backward metric of a state at a position
  function automatic [REF_W-1:0] ref_at;
    input [REF_VEC_W-1:0] metric;
    input integer position;
    input [LQ_SD_SYM_W-1:0] state;
    integer i;
    begin
      ref_at = {REF_W{1'b0}};
      for (i = 0; i < 4; i = i + 1) begin
        if (state == i[LQ_SD_SYM_W-1:0]) begin
          ref_at = metric[(position*4+i)*REF_W+:REF_W];
        end
      end
    end
  endfunction

  // Least cost of a path through a state at a position
  function automatic [REF_W:0] through_at;
    input [THRU_VEC_W-1:0] through;
    input integer position;
    input [LQ_SD_SYM_W-1:0] state;
    integer i;
    begin
      through_at = {(REF_W + 1) {1'b0}};
      for (i = 0; i < 4; i = i + 1) begin
        if (state == i[LQ_SD_SYM_W-1:0]) begin
          through_at = through[(position*4+i)*(REF_W+1)+:REF_W+1];
        end
      end
    end
  endfunction

  // Branch metric of one window step
  function automatic [REF_W-1:0] bm_at;
    input [WIN_BM_W-1:0] window;
    input integer step;
    input [LQ_SD_SYM_W-1:0] from;
    input [LQ_SD_SYM_W-1:0] to;
    integer i;
    begin
      bm_at = {REF_W{1'b0}};
      for (i = 0; i < LQ_SD_ENTRIES; i = i + 1) begin
        if ({from, to} == i[2*LQ_SD_SYM_W-1:0]) begin
          bm_at = {
            {(REF_W - VALUE_BITS) {1'b0}}, window[(step*LQ_SD_ENTRIES+i)*LQ_SD_BM_W+:VALUE_BITS]
          };
        end
      end
    end
  endfunction

  // Forward metric into the first decided state and the walk to the middle
  function automatic [REF_W-1:0] first_part;
    input [WIN_BM_W-1:0] window;
    input [REF_VEC_W-1:0] fwd;
    input [HALF_SYM_W-1:0] level;
    integer i;
    begin
      first_part = ref_at(fwd, LQ_SD_HALF + 1, level[0+:LQ_SD_SYM_W]);
      for (i = 0; i < LQ_SD_HALF - 1; i = i + 1) begin
        first_part = first_part + bm_at(
            window,
            LQ_SD_HALF + 1 + i,
            level[i*LQ_SD_SYM_W+:LQ_SD_SYM_W],
            level[(i+1)*LQ_SD_SYM_W+:LQ_SD_SYM_W]
        );
      end
    end
  endfunction

  // Walk from the middle to the last decided state and the backward metric
  function automatic [REF_W-1:0] second_part;
    input [WIN_BM_W-1:0] window;
    input [REF_VEC_W-1:0] bwd;
    input [HALF_SYM_W+LQ_SD_SYM_W-1:0] level;
    integer i;
    begin
      second_part = {REF_W{1'b0}};
      for (i = 0; i < LQ_SD_HALF; i = i + 1) begin
        second_part = second_part + bm_at(
            window,
            2 * LQ_SD_HALF + i,
            level[i*LQ_SD_SYM_W+:LQ_SD_SYM_W],
            level[(i+1)*LQ_SD_SYM_W+:LQ_SD_SYM_W]
        );
      end
      second_part = second_part +
          ref_at(bwd, 3 * LQ_SD_HALF, level[LQ_SD_HALF*LQ_SD_SYM_W+:LQ_SD_SYM_W]);
    end
  endfunction

endmodule
