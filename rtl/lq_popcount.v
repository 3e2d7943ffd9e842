// ============================================================================
// lq_popcount.v : pipelined population count with a tag
// ============================================================================

module lq_popcount #(
    parameter integer WIDTH  = 160,
    parameter integer TAG_W  = 1,
    parameter integer STAGES = 2
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       cnt_valid_in,
    input  wire [          WIDTH-1:0] cnt_flags_in,
    input  wire [          TAG_W-1:0] cnt_tag_in,
    output reg                        cnt_valid_out,
    output reg  [$clog2(WIDTH+1)-1:0] cnt_total_out,
    output reg  [          TAG_W-1:0] cnt_tag_out
);

  // ---------------------------------------------------------------------------
  // Tree sizes
  // ---------------------------------------------------------------------------
  // With STAGES = 3 the group counts are summed in fours before the last
  // stage, which keeps the final tree short for wide inputs.
  // verilog_format: off
  localparam integer GROUP   = 16;
  localparam integer GROUP_W = $clog2(GROUP + 1);
  localparam integer GROUPS  = (WIDTH + GROUP - 1) / GROUP;
  localparam integer SPAN    = (STAGES == 3) ? 4 : 1;
  localparam integer PART_W  = GROUP_W + $clog2(SPAN);
  localparam integer PARTS   = (GROUPS + SPAN - 1) / SPAN;
  localparam integer LEAVES  = 1 << $clog2(PARTS);
  localparam integer TOTAL_W = $clog2(WIDTH + 1);
  localparam integer SUM_W   = (TOTAL_W > PART_W) ? TOTAL_W : PART_W;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Stage 1: one count per group of 16 flags
  // ---------------------------------------------------------------------------
  wire [GROUPS*GROUP_W-1:0] cnt_group_sum;

  genvar g;
  genvar i;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [GROUP_W-1:0] node[1:2*GROUP-1];

      for (i = 0; i < GROUP; i = i + 1) begin : g_leaf
        if (g * GROUP + i < WIDTH) begin : g_flag
          assign node[GROUP+i] = {{(GROUP_W - 1) {1'b0}}, cnt_flags_in[g*GROUP+i]};
        end else begin : g_pad
          assign node[GROUP+i] = {GROUP_W{1'b0}};
        end
      end

      for (i = 1; i < GROUP; i = i + 1) begin : g_node
        assign node[i] = node[2*i] + node[2*i+1];
      end

      assign cnt_group_sum[g*GROUP_W+:GROUP_W] = node[1];
    end
  endgenerate

  reg                      cnt_valid_p1;
  reg [GROUPS*GROUP_W-1:0] cnt_group_p1;
  reg [         TAG_W-1:0] cnt_tag_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_valid_p1 <= 1'b0;
      cnt_group_p1 <= {(GROUPS * GROUP_W) {1'b0}};
      cnt_tag_p1   <= {TAG_W{1'b0}};
    end else begin
      cnt_valid_p1 <= cnt_valid_in;
      if (cnt_valid_in) begin
        cnt_group_p1 <= cnt_group_sum;
        cnt_tag_p1   <= cnt_tag_in;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2 of three: sums of four groups
  // ---------------------------------------------------------------------------
  wire                    cnt_part_valid;
  wire [PARTS*PART_W-1:0] cnt_part;
  wire [       TAG_W-1:0] cnt_part_tag;

  generate
    if (STAGES == 3) begin : g_quad
      wire [PARTS*PART_W-1:0] quad_sum;

      for (g = 0; g < PARTS; g = g + 1) begin : g_part
        wire [PART_W-1:0] member[0:SPAN-1];

        for (i = 0; i < SPAN; i = i + 1) begin : g_member
          if (g * SPAN + i < GROUPS) begin : g_used
            assign member[i] = {
              {(PART_W - GROUP_W) {1'b0}}, cnt_group_p1[(g*SPAN+i)*GROUP_W+:GROUP_W]
            };
          end else begin : g_pad
            assign member[i] = {PART_W{1'b0}};
          end
        end

        assign quad_sum[g*PART_W+:PART_W] = (member[0] + member[1]) + (member[2] + member[3]);
      end

      reg                    cnt_valid_p2;
      reg [PARTS*PART_W-1:0] cnt_quad_p2;
      reg [       TAG_W-1:0] cnt_tag_p2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_valid_p2 <= 1'b0;
          cnt_quad_p2  <= {(PARTS * PART_W) {1'b0}};
          cnt_tag_p2   <= {TAG_W{1'b0}};
        end else begin
          cnt_valid_p2 <= cnt_valid_p1;
          if (cnt_valid_p1) begin
            cnt_quad_p2 <= quad_sum;
            cnt_tag_p2  <= cnt_tag_p1;
          end
        end
      end

      assign cnt_part_valid = cnt_valid_p2;
      assign cnt_part       = cnt_quad_p2;
      assign cnt_part_tag   = cnt_tag_p2;
    end else begin : g_direct
      assign cnt_part_valid = cnt_valid_p1;
      assign cnt_part       = cnt_group_p1;
      assign cnt_part_tag   = cnt_tag_p1;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Last stage: balanced sum of the parts
  // ---------------------------------------------------------------------------
  wire [SUM_W-1:0] total_node[1:2*LEAVES-1];

  generate
    for (g = 0; g < LEAVES; g = g + 1) begin : g_total_leaf
      if (g < PARTS && SUM_W > PART_W) begin : g_wide
        assign total_node[LEAVES+g] = {{(SUM_W - PART_W) {1'b0}}, cnt_part[g*PART_W+:PART_W]};
      end else if (g < PARTS) begin : g_used
        assign total_node[LEAVES+g] = cnt_part[g*PART_W+:PART_W];
      end else begin : g_pad
        assign total_node[LEAVES+g] = {SUM_W{1'b0}};
      end
    end

    for (g = 1; g < LEAVES; g = g + 1) begin : g_total_node
      assign total_node[g] = total_node[2*g] + total_node[2*g+1];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_valid_out <= 1'b0;
      cnt_total_out <= {TOTAL_W{1'b0}};
      cnt_tag_out   <= {TAG_W{1'b0}};
    end else begin
      cnt_valid_out <= cnt_part_valid;
      if (cnt_part_valid) begin
        cnt_total_out <= total_node[1][TOTAL_W-1:0];
        cnt_tag_out   <= cnt_part_tag;
      end
    end
  end

endmodule
