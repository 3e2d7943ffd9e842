// ============================================================================
// lq_ffe_csa_tree.v : generic Dadda carry-save compressor tree
// ============================================================================

module lq_ffe_csa_tree (
    ffe_bits_i2,
    ffe_sum_i2,
    ffe_carry_i2
);

  // Every matrix entry is a WIDTH-bit vector, one bit per lane. Column
  // heights are 32-bit fields so that they read back as integers.
  // verilog_format: off
  localparam integer HEIGHT_W               = 32;
  parameter integer COLS                    = 19;
  parameter integer WIDTH                   = 1;
  parameter [COLS*HEIGHT_W-1:0] HEIGHTS     = {COLS * HEIGHT_W{1'b0}};
  // verilog_format: on

  // ==========================================================================
  // Reduction schedule
  // ==========================================================================
  function integer max_height;
    input [COLS*HEIGHT_W-1:0] heights;
    integer column;
    begin
      max_height = 0;
      for (column = 0; column < COLS; column = column + 1) begin
        if (heights[column*HEIGHT_W+:HEIGHT_W] > max_height) begin
          max_height = heights[column*HEIGHT_W+:HEIGHT_W];
        end
      end
    end
  endfunction

  // Dadda heights 2, 3, 4, 6, 9, 13, ... below the tallest column
  function integer level_count;
    input integer height;
    integer target;
    begin
      level_count = 0;
      target      = 2;
      while (target < height) begin
        level_count = level_count + 1;
        target      = target + (target >> 1);
      end
    end
  endfunction

  // verilog_format: off
  localparam integer LEVELS  = level_count(max_height(HEIGHTS));
  localparam integer LEVEL_W = COLS * HEIGHT_W;
  localparam integer TABLE_W = (LEVELS + 1) * LEVEL_W;
  // verilog_format: on

  // Height allowed after reduction step `depth`
  function integer level_target;
    input integer depth;
    integer step;
    begin
      level_target = 2;
      for (step = depth + 1; step < LEVELS; step = step + 1) begin
        level_target = level_target + (level_target >> 1);
      end
    end
  endfunction

  // Whole schedule in one pass, kept as tables so that elaboration stays fast.
  // Field (depth, column) holds the column height entering step `depth` or,
  // with `excess` set, the bits that step removes from the column.
  function [TABLE_W-1:0] schedule;
    input [COLS*HEIGHT_W-1:0] heights;
    input excess_table;
    integer                     depth;
    integer                     column;
    integer                     carry_in;
    integer                     excess;
    integer                     height;
    reg     [COLS*HEIGHT_W-1:0] current;
    begin
      schedule = {TABLE_W{1'b0}};
      current  = heights;
      for (depth = 0; depth <= LEVELS; depth = depth + 1) begin
        carry_in = 0;
        for (column = 0; column < COLS; column = column + 1) begin
          height = current[column*HEIGHT_W+:HEIGHT_W];
          excess = (depth < LEVELS) ? height + carry_in - level_target(depth) : 0;
          if (excess < 0) begin
            excess = 0;
          end
          if (excess_table) begin
            schedule[depth*LEVEL_W+column*HEIGHT_W+:HEIGHT_W] = excess;
          end else begin
            schedule[depth*LEVEL_W+column*HEIGHT_W+:HEIGHT_W] = height;
          end
          current[column*HEIGHT_W+:HEIGHT_W] = height + carry_in - excess;
          carry_in                           = (excess >> 1) + (excess & 1);
        end
      end
    end
  endfunction

  // verilog_format: off
  localparam [TABLE_W-1:0] HEIGHT_TABLE = schedule(HEIGHTS, 1'b0);
  localparam [TABLE_W-1:0] EXCESS_TABLE = schedule(HEIGHTS, 1'b1);
  // verilog_format: on

  function integer column_height;
    input integer depth;
    input integer column;
    begin
      column_height = HEIGHT_TABLE[depth*LEVEL_W+column*HEIGHT_W+:HEIGHT_W];
    end
  endfunction

  function integer full_adders;
    input integer depth;
    input integer column;
    begin
      full_adders = EXCESS_TABLE[depth*LEVEL_W+column*HEIGHT_W+:HEIGHT_W] >> 1;
    end
  endfunction

  function integer half_adders;
    input integer depth;
    input integer column;
    begin
      half_adders = EXCESS_TABLE[depth*LEVEL_W+column*HEIGHT_W+:HEIGHT_W] & 1;
    end
  endfunction

  function integer column_offset;
    input integer depth;
    input integer column;
    integer index;
    begin
      column_offset = 0;
      for (index = 0; index < column; index = index + 1) begin
        column_offset = column_offset + column_height(depth, index);
      end
    end
  endfunction

  localparam integer IN_BITS = column_offset(0, COLS);

  // ==========================================================================
  // Ports
  // ==========================================================================
  // Entry r of column c at [(column_offset(0, c) + r)*WIDTH +: WIDTH]
  input wire [IN_BITS*WIDTH-1:0] ffe_bits_i2;
  output wire [COLS*WIDTH-1:0] ffe_sum_i2;
  output wire [COLS*WIDTH-1:0] ffe_carry_i2;

  // ==========================================================================
  // Reduction steps
  // ==========================================================================
  // Column order at every level: passed bits, full-adder sums, half-adder
  // sum, carries from the column below. Older bits are reduced first. Carries
  // out of the top column are dropped (the sum is modulo 2^COLS).
  genvar level;
  genvar col;

  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        // verilog_format: off
        localparam integer HEIGHT = column_height(level, col);
        localparam integer FULL   = (level < LEVELS) ? full_adders(level, col) : 0;
        localparam integer HALF   = (level < LEVELS) ? half_adders(level, col) : 0;
        // verilog_format: on

        if (HEIGHT > 0) begin : g_live
          wire [HEIGHT*WIDTH-1:0] ffe_bits;

          if (level == 0) begin : g_input
            assign ffe_bits = ffe_bits_i2[column_offset(0, col)*WIDTH+:HEIGHT*WIDTH];
          end else begin : g_step
            // verilog_format: off
            localparam integer PREV_FULL = full_adders(level - 1, col);
            localparam integer PREV_HALF = half_adders(level - 1, col);
            localparam integer PREV_PASS = column_height(level - 1, col) - 3 * PREV_FULL -
                                           2 * PREV_HALF;
            localparam integer LOW_FULL  = (col > 0) ? full_adders(level - 1, col - 1) : 0;
            localparam integer LOW_HALF  = (col > 0) ? half_adders(level - 1, col - 1) : 0;
            localparam integer CARRY     = PREV_PASS + PREV_FULL + PREV_HALF;
            // verilog_format: on

            if (PREV_PASS > 0) begin : g_pass
              assign ffe_bits[0+:PREV_PASS*WIDTH] = g_level[level-1].g_col[col].g_live.ffe_bits[
                  (3*PREV_FULL+2*PREV_HALF)*WIDTH+:PREV_PASS*WIDTH];
            end

            if (PREV_FULL > 0) begin : g_full_sum
              assign ffe_bits[PREV_PASS*WIDTH+:PREV_FULL*WIDTH] =
                  g_level[level-1].g_col[col].g_full.ffe_sum;
            end

            if (PREV_HALF > 0) begin : g_half_sum
              assign ffe_bits[(PREV_PASS+PREV_FULL)*WIDTH+:WIDTH] =
                  g_level[level-1].g_col[col].g_half.ffe_sum;
            end

            if (LOW_FULL > 0) begin : g_full_carry
              assign ffe_bits[CARRY*WIDTH+:LOW_FULL*WIDTH] =
                  g_level[level-1].g_col[col-1].g_full.g_out.ffe_carry;
            end

            if (LOW_HALF > 0) begin : g_half_carry
              assign ffe_bits[(CARRY+LOW_FULL)*WIDTH+:WIDTH] =
                  g_level[level-1].g_col[col-1].g_half.g_out.ffe_carry;
            end
          end
        end

        if (FULL > 0) begin : g_full
          wire [FULL*WIDTH-1:0] ffe_a = g_live.ffe_bits[0+:FULL*WIDTH];
          wire [FULL*WIDTH-1:0] ffe_b = g_live.ffe_bits[FULL*WIDTH+:FULL*WIDTH];
          wire [FULL*WIDTH-1:0] ffe_c = g_live.ffe_bits[2*FULL*WIDTH+:FULL*WIDTH];
          wire [FULL*WIDTH-1:0] ffe_sum = ffe_a ^ ffe_b ^ ffe_c;

          if (col < COLS - 1) begin : g_out
            wire [FULL*WIDTH-1:0] ffe_carry = (ffe_a & ffe_b) | (ffe_c & (ffe_a | ffe_b));
          end
        end

        if (HALF > 0) begin : g_half
          wire [WIDTH-1:0] ffe_a = g_live.ffe_bits[3*FULL*WIDTH+:WIDTH];
          wire [WIDTH-1:0] ffe_b = g_live.ffe_bits[(3*FULL+1)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] ffe_sum = ffe_a ^ ffe_b;

          if (col < COLS - 1) begin : g_out
            wire [WIDTH-1:0] ffe_carry = ffe_a & ffe_b;
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Carry-save result
  // ==========================================================================
  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_result
      localparam integer HEIGHT = column_height(LEVELS, col);

      if (HEIGHT > 0) begin : g_sum
        assign ffe_sum_i2[col*WIDTH+:WIDTH] = g_level[LEVELS].g_col[col].g_live.ffe_bits[0+:WIDTH];
      end else begin : g_no_sum
        assign ffe_sum_i2[col*WIDTH+:WIDTH] = {WIDTH{1'b0}};
      end

      if (HEIGHT > 1) begin : g_carry
        assign ffe_carry_i2[col*WIDTH+:WIDTH] =
            g_level[LEVELS].g_col[col].g_live.ffe_bits[WIDTH+:WIDTH];
      end else begin : g_no_carry
        assign ffe_carry_i2[col*WIDTH+:WIDTH] = {WIDTH{1'b0}};
      end
    end
  endgenerate

endmodule
