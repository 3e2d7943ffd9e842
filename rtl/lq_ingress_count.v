// ============================================================================
// lq_ingress_count.v : two-stage pipelined population count
// ============================================================================

module lq_ingress_count #(
    parameter integer WIDTH = 160,
    parameter integer TAG_W = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       cnt_valid_in,
    input  wire [          WIDTH-1:0] cnt_flags_in,
    input  wire [          TAG_W-1:0] cnt_tag_in,
    output wire                       cnt_valid_out,
    output wire [$clog2(WIDTH+1)-1:0] cnt_total_out,
    output wire [          TAG_W-1:0] cnt_tag_out
);

  // ---------------------------------------------------------------------------
  // Tree sizes
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam integer GROUP       = 16;
  localparam integer GROUP_W     = 5;
  localparam integer GROUPS      = (WIDTH + GROUP - 1) / GROUP;
  localparam integer LEAVES      = 1 << $clog2(GROUPS);
  localparam integer TOTAL_W     = $clog2(WIDTH + 1);
  localparam integer SUM_W       = (TOTAL_W > GROUP_W) ? TOTAL_W : GROUP_W;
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
  // Stage 2: balanced sum of the group counts
  // ---------------------------------------------------------------------------
  wire [SUM_W-1:0] total_node[1:2*LEAVES-1];

  generate
    for (g = 0; g < LEAVES; g = g + 1) begin : g_total_leaf
      if (g < GROUPS && SUM_W > GROUP_W) begin : g_wide
        assign total_node[LEAVES+g] = {
          {(SUM_W - GROUP_W) {1'b0}}, cnt_group_p1[g*GROUP_W+:GROUP_W]
        };
      end else if (g < GROUPS) begin : g_used
        assign total_node[LEAVES+g] = cnt_group_p1[g*GROUP_W+:GROUP_W];
      end else begin : g_pad
        assign total_node[LEAVES+g] = {SUM_W{1'b0}};
      end
    end

    for (g = 1; g < LEAVES; g = g + 1) begin : g_total_node
      assign total_node[g] = total_node[2*g] + total_node[2*g+1];
    end
  endgenerate

  reg               cnt_valid_p2;
  reg [TOTAL_W-1:0] cnt_total_p2;
  reg [  TAG_W-1:0] cnt_tag_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_valid_p2 <= 1'b0;
      cnt_total_p2 <= {TOTAL_W{1'b0}};
      cnt_tag_p2   <= {TAG_W{1'b0}};
    end else begin
      cnt_valid_p2 <= cnt_valid_p1;
      if (cnt_valid_p1) begin
        cnt_total_p2 <= total_node[1][TOTAL_W-1:0];
        cnt_tag_p2   <= cnt_tag_p1;
      end
    end
  end

  assign cnt_valid_out = cnt_valid_p2;
  assign cnt_total_out = cnt_total_p2;
  assign cnt_tag_out   = cnt_tag_p2;

endmodule
