// ============================================================================
// lq_dfe_map.v : selection map of one lane
// ============================================================================
module lq_dfe_map (
    lane_z,
    set_adj,
    lane_map
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer MAP_W = LQ_LEVELS * LQ_SYM_W;

  input [LQ_Z_W-1:0] lane_z;
  input [LQ_ADJS_W-1:0] set_adj;
  output reg [MAP_W-1:0] lane_map;

  wire signed [LQ_ADJ_W-1:0] z_wide;
  reg         [LQ_SYM_W-1:0] count;
  integer                    s;
  integer                    j;

  assign z_wide = {{(LQ_ADJ_W - LQ_Z_W) {lane_z[LQ_Z_W-1]}}, lane_z};

  // Entry s counts the thresholds of previous level s that z reaches
  always @* begin
    for (s = 0; s < LQ_LEVELS; s = s + 1) begin
      count = {LQ_SYM_W{1'b0}};
      for (j = 0; j < LQ_THR_N; j = j + 1) begin
        if (z_wide >= $signed(set_adj[(LQ_THR_N*s+j)*LQ_ADJ_W+:LQ_ADJ_W])) begin
          count = count + 1'b1;
        end
      end
      lane_map[s*LQ_SYM_W+:LQ_SYM_W] = count;
    end
  end

endmodule
