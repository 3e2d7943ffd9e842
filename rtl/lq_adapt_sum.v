// ============================================================================
// lq_adapt_sum.v : carry-save sum of signed terms
// ============================================================================

module lq_adapt_sum (
    adp_terms,
    adp_total
);

  parameter integer TERMS = 10;
  parameter integer WIDTH = 11;

  // Operands left after a number of 3:2 levels
  function integer operands_after;
    input integer levels;
    integer count;
    integer step;
    begin
      count = TERMS;
      for (step = 0; step < levels; step = step + 1) begin
        count = 2 * (count / 3) + (count % 3);
      end
      operands_after = count;
    end
  endfunction

  function integer level_count;
    input integer terms;
    integer count;
    begin
      level_count = 0;
      count       = terms;
      while (count > 2) begin
        count       = 2 * (count / 3) + (count % 3);
        level_count = level_count + 1;
      end
    end
  endfunction

  // verilog_format: off
  localparam integer LEVELS = level_count(TERMS);
  localparam integer ROW_W  = TERMS * WIDTH;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  // Term k at [k*WIDTH +: WIDTH]; the total is modulo 2^WIDTH
  input wire [TERMS*WIDTH-1:0] adp_terms;
  output wire [WIDTH-1:0] adp_total;

  // ==========================================================================
  // 3:2 levels
  // ==========================================================================
  // Row l holds the operands entering level l, unused places at zero. Later
  // terms pass the first levels, so a late operand goes last.
  wire [(LEVELS+1)*ROW_W-1:0] adp_rows;

  assign adp_rows[0+:ROW_W] = adp_terms;

  genvar level;
  genvar group;
  genvar rest;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      // verilog_format: off
      localparam integer IN     = operands_after(level);
      localparam integer GROUPS = IN / 3;
      localparam integer REST   = IN % 3;
      localparam integer OUT    = 2 * GROUPS + REST;
      // verilog_format: on

      wire [ROW_W-1:0] adp_in = adp_rows[level*ROW_W+:ROW_W];
      wire [ROW_W-1:0] adp_out;

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [WIDTH-1:0] adp_a = adp_in[(3*group)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] adp_b = adp_in[(3*group+1)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] adp_c = adp_in[(3*group+2)*WIDTH+:WIDTH];
        wire [WIDTH-2:0] adp_majority = (adp_a[WIDTH-2:0] & adp_b[WIDTH-2:0]) |
            (adp_c[WIDTH-2:0] & (adp_a[WIDTH-2:0] | adp_b[WIDTH-2:0]));

        assign adp_out[(2*group)*WIDTH+:WIDTH]   = adp_a ^ adp_b ^ adp_c;
        assign adp_out[(2*group+1)*WIDTH+:WIDTH] = {adp_majority, 1'b0};
      end

      for (rest = 0; rest < REST; rest = rest + 1) begin : g_pass
        assign adp_out[(2*GROUPS+rest)*WIDTH+:WIDTH] = adp_in[(3*GROUPS+rest)*WIDTH+:WIDTH];
      end

      if (OUT < TERMS) begin : g_fill
        assign adp_out[ROW_W-1:OUT*WIDTH] = {(TERMS - OUT) * WIDTH{1'b0}};
      end

      assign adp_rows[(level+1)*ROW_W+:ROW_W] = adp_out;

      /* verilator lint_off UNUSEDSIGNAL */
      wire adp_in_unused = &{1'b0, adp_in};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // ==========================================================================
  // Final add
  // ==========================================================================
  wire [ROW_W-1:0] adp_last = adp_rows[LEVELS*ROW_W+:ROW_W];

  generate
    if (TERMS == 1) begin : g_single
      assign adp_total = adp_last[0+:WIDTH];
    end else begin : g_pair
      assign adp_total = adp_last[0+:WIDTH] + adp_last[WIDTH+:WIDTH];
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  wire adp_last_unused = &{1'b0, adp_last};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
