// ============================================================================
// lq_sd_formal_stream.sv : proof stimulus and delayed reference stream
// ============================================================================
module lq_sd_formal_stream #(
    parameter integer WORD_W     = 8,
    parameter integer CARRY_W    = 0,
    parameter integer TAG_W      = 2,
    parameter integer DELAY      = 1,
    parameter integer METRICS    = 1,
    parameter integer METRIC_W   = 1,
    parameter integer VALUE_BITS = METRIC_W
) (
    clk,
    dp_rst_n,
    in_valid,
    in_tag,
    in_word,
    in_metric,
    out_valid,
    out_tag,
    ref_valid,
    ref_first,
    ref_word
);

  // verilog_format: off
  localparam integer EXT_W = WORD_W + CARRY_W;
  // verilog_format: on

  input clk;
  input dp_rst_n;
  input in_valid;
  input [TAG_W-1:0] in_tag;
  input [WORD_W-1:0] in_word;
  input [METRICS*METRIC_W-1:0] in_metric;
  input out_valid;
  input [TAG_W-1:0] out_tag;
  output [DELAY-1:0] ref_valid;
  output ref_first;
  output [EXT_W-1:0] ref_word;

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // The M1 and T registers are cleared by the datapath reset, so no word
  // arrives while it is asserted.
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) begin
      assume (!dp_rst_n);
    end
    if (!dp_rst_n) begin
      assume (!in_valid);
    end
  end

  // Metric bits from VALUE_BITS up are held at 0, because the solver stalls
  // on comparisons of full-width sums
  genvar metric;
  generate
    if (VALUE_BITS < METRIC_W) begin : g_value
      for (metric = 0; metric < METRICS; metric = metric + 1) begin : g_metric
        always @* begin
          assume (in_metric[metric*METRIC_W+VALUE_BITS+:METRIC_W-VALUE_BITS] == 0);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Carry of the previous valid word
  // ==========================================================================
  // Each word is extended below by the top CARRY_W bits of the valid word
  // before it, zero after a reset.
  wire [EXT_W-1:0] ext_word;

  generate
    if (CARRY_W > 0) begin : g_carry
      reg [CARRY_W-1:0] prev_word;

      always @(posedge clk or negedge dp_rst_n) begin
        if (!dp_rst_n) begin
          prev_word <= {CARRY_W{1'b0}};
        end else if (in_valid) begin
          prev_word <= in_word[WORD_W-1-:CARRY_W];
        end
      end

      assign ext_word = {in_word, prev_word};
    end else begin : g_plain
      assign ext_word = in_word;
    end
  endgenerate

  // ==========================================================================
  // Delay line
  // ==========================================================================
  reg     [  DELAY:0] valid_line;
  reg     [  DELAY:0] first_line;
  reg                 seen;
  reg     [TAG_W-1:0] tag_line   [DELAY];
  reg     [EXT_W-1:0] word_line  [DELAY];

  integer             d;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      valid_line <= {(DELAY + 1) {1'b0}};
      first_line <= {(DELAY + 1) {1'b0}};
      seen       <= 1'b0;
    end else begin
      valid_line <= {valid_line[DELAY-1:0], in_valid};
      first_line <= {first_line[DELAY-1:0], in_valid & !seen};
      if (in_valid) begin
        seen <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    tag_line[0]  <= in_tag;
    word_line[0] <= ext_word;
    for (d = 1; d < DELAY; d = d + 1) begin
      tag_line[d]  <= tag_line[d-1];
      word_line[d] <= word_line[d-1];
    end
  end

  assign ref_valid = valid_line[DELAY-1:0];
  assign ref_first = first_line[DELAY-1];
  assign ref_word  = word_line[DELAY-1];

  // ==========================================================================
  // Valid and tag of the unit output
  // ==========================================================================
  always @* begin
    if (dp_rst_n) begin
      assert (out_valid == ref_valid[DELAY-1]);
      if (out_valid) begin
        assert (out_tag == tag_line[DELAY-1]);
      end
    end
  end

endmodule
