// ============================================================================
// lq_tic_stats_miter.sv : statistics unit miter from a common reset
// ============================================================================
module lq_tic_stats_miter #(
    parameter integer LANES = 2
) (
    input logic               clk,
    input logic               eng_rst_n,
    input logic               adc_valid,
    input logic [LANES*7-1:0] adc_data,
    input logic               seq_sample,
    input logic               seq_last,
    input logic               seq_discard
);

  logic started = 1'b0;
  logic trigger;

  always_ff @(posedge clk) started <= 1'b1;

  miter u_miter (
      .in_clk        (clk),
      .in_eng_rst_n  (eng_rst_n && started),
      .in_adc_valid  (adc_valid),
      .in_adc_data   (adc_data),
      .in_seq_sample (seq_sample),
      .in_seq_last   (seq_last),
      .in_seq_discard(seq_discard),
      .trigger       (trigger)
  );

  always_comb if (started) assert (!trigger);

endmodule
