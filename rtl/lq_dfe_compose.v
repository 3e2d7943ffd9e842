// ============================================================================
// lq_dfe_compose.v : composition of two DFE selection maps
// ============================================================================
module lq_dfe_compose (
    upper_map,
    lower_map,
    joint_map
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MAP_W = LQ_LEVELS * LQ_SYM_W;

  input [MAP_W-1:0] upper_map;
  input [MAP_W-1:0] lower_map;
  output reg [MAP_W-1:0] joint_map;

  integer s;

  // One 4:1 mux per entry, selected by the lower map
  always @* begin
    for (s = 0; s < LQ_LEVELS; s = s + 1) begin
      case (lower_map[s*LQ_SYM_W+:LQ_SYM_W])
        2'd0:    joint_map[s*LQ_SYM_W+:LQ_SYM_W] = upper_map[0*LQ_SYM_W+:LQ_SYM_W];
        2'd1:    joint_map[s*LQ_SYM_W+:LQ_SYM_W] = upper_map[1*LQ_SYM_W+:LQ_SYM_W];
        2'd2:    joint_map[s*LQ_SYM_W+:LQ_SYM_W] = upper_map[2*LQ_SYM_W+:LQ_SYM_W];
        default: joint_map[s*LQ_SYM_W+:LQ_SYM_W] = upper_map[3*LQ_SYM_W+:LQ_SYM_W];
      endcase
    end
  end

endmodule
