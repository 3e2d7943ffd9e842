// ============================================================================
// lq_dfe_prefix.v : Sklansky levels of the selection-map prefix
// ============================================================================
module lq_dfe_prefix #(
    parameter integer LANES       = 160,
    parameter integer FIRST_LEVEL = 0,
    parameter integer LEVEL_COUNT = 4
) (
    map_in,
    map_out
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MAP_W = LQ_LEVELS * LQ_SYM_W;
  localparam integer BUS_W = LANES * MAP_W;

  input [BUS_W-1:0] map_in;
  output [BUS_W-1:0] map_out;

  // Level l of the network reads level_bus slice l and drives slice l+1
  wire [(LEVEL_COUNT+1)*BUS_W-1:0] level_bus;

  assign level_bus[0+:BUS_W] = map_in;
  assign map_out             = level_bus[LEVEL_COUNT*BUS_W+:BUS_W];

  genvar l;
  genvar n;
  generate
    for (l = 0; l < LEVEL_COUNT; l = l + 1) begin : g_level
      localparam integer LEVEL = FIRST_LEVEL + l;
      for (n = 0; n < LANES; n = n + 1) begin : g_lane
        localparam integer BLOCK = (n >> LEVEL) << LEVEL;
        localparam integer PARTNER = BLOCK - 1;
        if (((n >> LEVEL) & 1) == 1) begin : g_join
          lq_dfe_compose u_compose (
              .upper_map(level_bus[l*BUS_W+n*MAP_W+:MAP_W]),
              .lower_map(level_bus[l*BUS_W+PARTNER*MAP_W+:MAP_W]),
              .joint_map(level_bus[(l+1)*BUS_W+n*MAP_W+:MAP_W])
          );
        end else begin : g_pass
          assign level_bus[(l+1)*BUS_W+n*MAP_W+:MAP_W] = level_bus[l*BUS_W+n*MAP_W+:MAP_W];
        end
      end
    end
  endgenerate

endmodule
