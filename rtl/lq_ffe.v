// ============================================================================
// lq_ffe.v : polyphase FFE with Booth carry-save trees
// ============================================================================

module lq_ffe (
    clk,
    rst_n,
    ing_valid_i2,
    ing_data_i2,
    coef_coefs,
    coef_gated,
    coef_tag,
    coef_set,
    ffe_valid_f1,
    ffe_z_f1,
    ffe_tag_f1,
    ffe_set_f1,
    ffe_ext
);

  parameter integer LANES = 160;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Lanes are split into equal groups of at most MAX_GROUP so that no
  // vector of the bit-sliced trees passes 64K bits in simulation builds.
  localparam integer MAX_GROUP = 80;

  function integer group_lanes;
    input integer lanes;
    integer size;
    begin
      group_lanes = 1;
      for (size = 1; size <= MAX_GROUP; size = size + 1) begin
        if (lanes % size == 0) begin
          group_lanes = size;
        end
      end
    end
  endfunction

  // verilog_format: off
  localparam integer GROUP      = group_lanes(LANES);
  localparam integer GROUPS     = LANES / GROUP;
  localparam integer DATA_W     = LANES * LQ_ADC_W;
  localparam integer HIST_W     = LQ_HIST * LQ_ADC_W;
  localparam integer SAMPLES    = LANES + LQ_HIST;
  localparam integer EXT_W      = SAMPLES * LQ_ADC_W;
  localparam integer OPERANDS_W = LQ_TAPS * LQ_ADC_W * LANES;
  localparam integer GROUP_OP_W = LQ_TAPS * LQ_ADC_W * GROUP;
  localparam integer SELECT_W   = LQ_TAPS * LQ_BOOTH_DIGITS;
  localparam integer Z_W        = LANES * LQ_Z_W;
  localparam integer GROUP_Z_W  = GROUP * LQ_Z_W;
  // verilog_format: on

  // Bit b of sample k moves from [k*LQ_ADC_W + b] to [b*SAMPLES + k]
  function [EXT_W-1:0] bit_planes;
    input [EXT_W-1:0] samples;
    integer index;
    integer bit_index;
    begin
      bit_planes = {EXT_W{1'b0}};
      for (bit_index = 0; bit_index < LQ_ADC_W; bit_index = bit_index + 1) begin
        for (index = 0; index < SAMPLES; index = index + 1) begin
          bit_planes[bit_index*SAMPLES+index] = samples[index*LQ_ADC_W+bit_index];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire ing_valid_i2;
  input wire [DATA_W-1:0] ing_data_i2;

  input wire [LQ_COEFS_W-1:0] coef_coefs;
  input wire [LQ_TAPS-1:0] coef_gated;
  input wire [LQ_TAG_W-1:0] coef_tag;
  input wire [LQ_SET_W-1:0] coef_set;

  output reg ffe_valid_f1;
  output reg [Z_W-1:0] ffe_z_f1;
  output reg [LQ_TAG_W-1:0] ffe_tag_f1;
  output reg [LQ_SET_W-1:0] ffe_set_f1;
  output wire [EXT_W-1:0] ffe_ext;

  // ==========================================================================
  // History and extended vector
  // ==========================================================================
  reg [HIST_W-1:0] ffe_hist_f1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_hist_f1 <= {HIST_W{1'b0}};
    end else if (ing_valid_i2) begin
      ffe_hist_f1 <= ing_data_i2[DATA_W-1-:HIST_W];
    end
  end

  assign ffe_ext = {ing_data_i2, ffe_hist_f1};

  // ==========================================================================
  // Gated operands
  // ==========================================================================
  // The datapath is bit-sliced: bit b of tap i for all lanes is one vector at
  // [(i*LQ_ADC_W + b)*LANES +: LANES]. Lane n, tap i reads x[n + 14 - i].
  wire [     EXT_W-1:0] ffe_planes_i2;
  wire [OPERANDS_W-1:0] ffe_operand_i2;

  genvar position;
  genvar tap;
  genvar group;

  assign ffe_planes_i2 = bit_planes(ffe_ext);

  generate
    for (tap = 0; tap < LQ_TAPS; tap = tap + 1) begin : g_operand
      for (position = 0; position < LQ_ADC_W; position = position + 1) begin : g_bit
        assign ffe_operand_i2[(tap*LQ_ADC_W+position)*LANES+:LANES] =
            ffe_planes_i2[position*SAMPLES+LQ_HIST-tap+:LANES] & {LANES{~coef_gated[tap]}};
      end
    end
  endgenerate

  // ==========================================================================
  // Shared Booth recoding
  // ==========================================================================
  wire [SELECT_W-1:0] ffe_booth_one_i2;
  wire [SELECT_W-1:0] ffe_booth_two_i2;
  wire [SELECT_W-1:0] ffe_booth_neg_i2;

  lq_ffe_booth_enc u_booth_enc (
      .coef_coefs      (coef_coefs),
      .coef_gated      (coef_gated),
      .ffe_booth_one_i2(ffe_booth_one_i2),
      .ffe_booth_two_i2(ffe_booth_two_i2),
      .ffe_booth_neg_i2(ffe_booth_neg_i2)
  );

  // Negate bits and the sign-correction constant depend on the coefficients
  // only, so they are compressed once to two rows for all lanes.
  wire [LQ_SUM_W-1:0] ffe_fix_sum_i2;
  wire [LQ_SUM_W-1:0] ffe_fix_carry_i2;

  lq_ffe_correction u_correction (
      .ffe_booth_neg_i2(ffe_booth_neg_i2),
      .ffe_fix_sum_i2  (ffe_fix_sum_i2),
      .ffe_fix_carry_i2(ffe_fix_carry_i2)
  );

  // ==========================================================================
  // Lane groups
  // ==========================================================================
  wire [Z_W-1:0] ffe_z_i2;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [GROUP_OP_W-1:0] ffe_operand;

      for (tap = 0; tap < LQ_TAPS; tap = tap + 1) begin : g_tap
        for (position = 0; position < LQ_ADC_W; position = position + 1) begin : g_bit
          assign ffe_operand[(tap*LQ_ADC_W+position)*GROUP+:GROUP] =
              ffe_operand_i2[(tap*LQ_ADC_W+position)*LANES+group*GROUP+:GROUP];
        end
      end

      lq_ffe_group #(
          .GROUP(GROUP)
      ) u_group (
          .ffe_operand_i2  (ffe_operand),
          .ffe_booth_one_i2(ffe_booth_one_i2),
          .ffe_booth_two_i2(ffe_booth_two_i2),
          .ffe_booth_neg_i2(ffe_booth_neg_i2),
          .ffe_fix_sum_i2  (ffe_fix_sum_i2),
          .ffe_fix_carry_i2(ffe_fix_carry_i2),
          .ffe_z_i2        (ffe_z_i2[group*GROUP_Z_W+:GROUP_Z_W])
      );
    end
  endgenerate

  // ==========================================================================
  // F1 registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_valid_f1 <= 1'b0;
    end else begin
      ffe_valid_f1 <= ing_valid_i2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_z_f1   <= {Z_W{1'b0}};
      ffe_tag_f1 <= {LQ_TAG_W{1'b0}};
      ffe_set_f1 <= {LQ_SET_W{1'b0}};
    end else if (ing_valid_i2) begin
      ffe_z_f1   <= ffe_z_i2;
      ffe_tag_f1 <= coef_tag;
      ffe_set_f1 <= coef_set;
    end
  end

endmodule
