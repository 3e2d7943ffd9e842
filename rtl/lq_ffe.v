// ============================================================================
// lq_ffe.v : polyphase FFE with Booth carry-save trees
// ============================================================================

module lq_ffe (
    clk,
    rst_n,
    ing_valid_i2,
    ing_data_i2,
    coef_load,
    coef_next_coefs,
    coef_next_gated,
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
  localparam integer GROUP       = group_lanes(LANES);
  localparam integer GROUPS      = LANES / GROUP;
  localparam integer DATA_W      = LANES * LQ_ADC_W;
  localparam integer HIST_W      = LQ_HIST * LQ_ADC_W;
  localparam integer SAMPLES     = LANES + LQ_HIST;
  localparam integer EXT_W       = SAMPLES * LQ_ADC_W;
  localparam integer OPERANDS_W  = LQ_TAPS * LQ_ADC_W * LANES;
  localparam integer GROUP_OP_W  = LQ_TAPS * LQ_ADC_W * GROUP;
  localparam integer SELECT_W    = LQ_TAPS * LQ_BOOTH_DIGITS;
  localparam integer SELECTS_W   = SELECT_W * LANES;
  localparam integer GROUP_SEL_W = SELECT_W * GROUP;
  localparam integer FIXES_W     = LQ_SUM_W * LANES;
  localparam integer GROUP_FIX_W = LQ_SUM_W * GROUP;
  localparam integer ENABLES_W   = LQ_TAPS * LANES;
  localparam integer Z_W         = LANES * LQ_Z_W;
  localparam integer GROUP_Z_W   = GROUP * LQ_Z_W;
  localparam integer COPY_LANES  = 20;
  localparam integer COPIES      = (LANES + COPY_LANES - 1) / COPY_LANES;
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

  input wire coef_load;
  input wire [LQ_COEFS_W-1:0] coef_next_coefs;
  input wire [LQ_TAPS-1:0] coef_next_gated;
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
  // Recoded active set
  // ==========================================================================
  // The set that the next load applies is recoded, and its negate bits and
  // sign correction compressed to two rows, ahead of the loading edge.
  wire [SELECT_W-1:0] ffe_next_one;
  wire [SELECT_W-1:0] ffe_next_two;
  wire [SELECT_W-1:0] ffe_next_neg;
  wire [LQ_SUM_W-1:0] ffe_next_fix_sum;
  wire [LQ_SUM_W-1:0] ffe_next_fix_carry;

  lq_ffe_booth_enc u_booth_enc (
      .coef_next_coefs(coef_next_coefs),
      .coef_next_gated(coef_next_gated),
      .ffe_next_one   (ffe_next_one),
      .ffe_next_two   (ffe_next_two),
      .ffe_next_neg   (ffe_next_neg)
  );

  lq_ffe_correction u_correction (
      .ffe_next_neg      (ffe_next_neg),
      .ffe_next_fix_sum  (ffe_next_fix_sum),
      .ffe_next_fix_carry(ffe_next_fix_carry)
  );

  // Each copy serves COPY_LANES lanes and loads on the same edge as the
  // active set in the coefficient unit. The copies have no reset, because the
  // cold start loads them on every edge during reset and in the cycle after.
  // Field f of lane n is at [f*LANES + n].
  wire [SELECTS_W-1:0] ffe_one_i2;
  wire [SELECTS_W-1:0] ffe_two_i2;
  wire [SELECTS_W-1:0] ffe_neg_i2;
  wire [  FIXES_W-1:0] ffe_fix_sum_i2;
  wire [  FIXES_W-1:0] ffe_fix_carry_i2;
  wire [ENABLES_W-1:0] ffe_enable_i2;

  genvar copy;
  genvar select;
  genvar weight;
  genvar tap;

  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      localparam integer FIRST = copy * COPY_LANES;
      localparam integer COUNT = (LANES - FIRST < COPY_LANES) ? LANES - FIRST : COPY_LANES;

      // Kept, because synthesis otherwise joins the equal copies
      (* keep *)reg [SELECT_W-1:0] ffe_copy_one_i2;
      (* keep *)reg [SELECT_W-1:0] ffe_copy_two_i2;
      (* keep *)reg [SELECT_W-1:0] ffe_copy_neg_i2;
      (* keep *)reg [LQ_SUM_W-1:0] ffe_copy_fix_sum_i2;
      (* keep *)reg [LQ_SUM_W-1:0] ffe_copy_fix_carry_i2;
      (* keep *)reg [ LQ_TAPS-1:0] ffe_copy_enable_i2;

      always @(posedge clk) begin
        if (coef_load) begin
          ffe_copy_one_i2       <= ffe_next_one;
          ffe_copy_two_i2       <= ffe_next_two;
          ffe_copy_neg_i2       <= ffe_next_neg;
          ffe_copy_fix_sum_i2   <= ffe_next_fix_sum;
          ffe_copy_fix_carry_i2 <= ffe_next_fix_carry;
          ffe_copy_enable_i2    <= ~coef_next_gated;
        end
      end

      for (select = 0; select < SELECT_W; select = select + 1) begin : g_select
        assign ffe_one_i2[select*LANES+FIRST+:COUNT] = {COUNT{ffe_copy_one_i2[select]}};
        assign ffe_two_i2[select*LANES+FIRST+:COUNT] = {COUNT{ffe_copy_two_i2[select]}};
        assign ffe_neg_i2[select*LANES+FIRST+:COUNT] = {COUNT{ffe_copy_neg_i2[select]}};
      end

      for (weight = 0; weight < LQ_SUM_W; weight = weight + 1) begin : g_fix
        assign ffe_fix_sum_i2[weight*LANES+FIRST+:COUNT] = {COUNT{ffe_copy_fix_sum_i2[weight]}};
        assign ffe_fix_carry_i2[weight*LANES+FIRST+:COUNT] = {COUNT{ffe_copy_fix_carry_i2[weight]}};
      end

      for (tap = 0; tap < LQ_TAPS; tap = tap + 1) begin : g_enable
        assign ffe_enable_i2[tap*LANES+FIRST+:COUNT] = {COUNT{ffe_copy_enable_i2[tap]}};
      end
    end
  endgenerate

  // ==========================================================================
  // Gated operands
  // ==========================================================================
  // The datapath is bit-sliced: bit b of tap i for all lanes is one vector at
  // [(i*LQ_ADC_W + b)*LANES +: LANES]. Lane n, tap i reads x[n + 14 - i].
  wire [     EXT_W-1:0] ffe_planes_i2;
  wire [OPERANDS_W-1:0] ffe_operand_i2;

  genvar position;
  genvar group;

  assign ffe_planes_i2 = bit_planes(ffe_ext);

  generate
    for (tap = 0; tap < LQ_TAPS; tap = tap + 1) begin : g_operand
      for (position = 0; position < LQ_ADC_W; position = position + 1) begin : g_bit
        assign ffe_operand_i2[(tap*LQ_ADC_W+position)*LANES+:LANES] =
            ffe_planes_i2[position*SAMPLES+LQ_HIST-tap+:LANES] & ffe_enable_i2[tap*LANES+:LANES];
      end
    end
  endgenerate

  // ==========================================================================
  // Lane groups
  // ==========================================================================
  wire [Z_W-1:0] ffe_z_i2;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [ GROUP_OP_W-1:0] ffe_operand;
      wire [GROUP_SEL_W-1:0] ffe_one;
      wire [GROUP_SEL_W-1:0] ffe_two;
      wire [GROUP_SEL_W-1:0] ffe_neg;
      wire [GROUP_FIX_W-1:0] ffe_fix_sum;
      wire [GROUP_FIX_W-1:0] ffe_fix_carry;

      for (tap = 0; tap < LQ_TAPS; tap = tap + 1) begin : g_tap
        for (position = 0; position < LQ_ADC_W; position = position + 1) begin : g_bit
          assign ffe_operand[(tap*LQ_ADC_W+position)*GROUP+:GROUP] =
              ffe_operand_i2[(tap*LQ_ADC_W+position)*LANES+group*GROUP+:GROUP];
        end
      end

      for (select = 0; select < SELECT_W; select = select + 1) begin : g_select
        assign ffe_one[select*GROUP+:GROUP] = ffe_one_i2[select*LANES+group*GROUP+:GROUP];
        assign ffe_two[select*GROUP+:GROUP] = ffe_two_i2[select*LANES+group*GROUP+:GROUP];
        assign ffe_neg[select*GROUP+:GROUP] = ffe_neg_i2[select*LANES+group*GROUP+:GROUP];
      end

      for (weight = 0; weight < LQ_SUM_W; weight = weight + 1) begin : g_fix
        assign ffe_fix_sum[weight*GROUP+:GROUP] = ffe_fix_sum_i2[weight*LANES+group*GROUP+:GROUP];
        assign ffe_fix_carry[weight*GROUP+:GROUP] =
            ffe_fix_carry_i2[weight*LANES+group*GROUP+:GROUP];
      end

      lq_ffe_group #(
          .GROUP(GROUP)
      ) u_group (
          .ffe_operand_i2  (ffe_operand),
          .ffe_booth_one_i2(ffe_one),
          .ffe_booth_two_i2(ffe_two),
          .ffe_booth_neg_i2(ffe_neg),
          .ffe_fix_sum_i2  (ffe_fix_sum),
          .ffe_fix_carry_i2(ffe_fix_carry),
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
