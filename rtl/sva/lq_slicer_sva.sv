// ============================================================================
// lq_slicer_sva.sv : previous-level output check for lq_slicer
// ============================================================================

module lq_slicer_sva #(
    parameter integer LANES = 160
) (
    input logic               clk,
    input logic               rst_n,
    input logic               slc_valid_s1,
    input logic [LANES*2-1:0] slc_dec_s1,
    input logic [        1:0] slc_prev_s1
);

  // Last lane of the previous valid word
  logic [1:0] last_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_level <= '0;
    end else if (slc_valid_s1) begin
      last_level <= slc_dec_s1[(LANES-1)*2+:2];
    end
  end

  a_prev :
  assert property (@(posedge clk) disable iff (!rst_n) slc_valid_s1 |-> slc_prev_s1 == last_level)
  else $error("slc_prev_s1 is not the last level of the previous valid word");

endmodule
