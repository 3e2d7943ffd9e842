// ============================================================================
// lq_monitor_prbs.v : PRBS31 checker, lock and error count
// ============================================================================

module lq_monitor_prbs (
    clk,
    rst_n,
    cfg_prbs_en,
    reg_prbs_clear,
    reg_prbs_lo_read,
    out_valid,
    out_data,
    prbs_lock,
    prbs_count,
    prbs_hi_copy,
    prbs_err_event
);

  parameter integer LANES = 160;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer BITS     = LANES * LQ_SYM_W;
  localparam integer ORDER    = 31;
  localparam integer FEEDBACK = 28;
  localparam integer HALF_W   = LQ_PRBS_ERR_W / 2;
  localparam integer ERR_W    = $clog2(BITS + 1);
  localparam integer RUN_W    = $clog2(LQ_PRBS_LOCK_RUN + 1);
  localparam integer BURST    = LANES / 2;

  localparam [LQ_PRBS_ERR_W-1:0] COUNT_MAX = {LQ_PRBS_ERR_W{1'b1}};
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  input wire cfg_prbs_en;
  input wire reg_prbs_clear;
  input wire reg_prbs_lo_read;

  input wire out_valid;
  input wire [BITS-1:0] out_data;

  output wire prbs_lock;
  output reg [LQ_PRBS_ERR_W-1:0] prbs_count;
  output reg [HALF_W-1:0] prbs_hi_copy;
  output reg prbs_err_event;

  // ==========================================================================
  // Checks in send order
  // ==========================================================================
  // Stream bit i of the word is out_data[i ^ 1], since bit 2n + 1 is sent
  // first. The history holds the last ORDER bits of earlier words, oldest at
  // bit 0, so check i reads stream bits ORDER + i, i + 3 and i.
  reg  [     ORDER-1:0] prbs_hist;
  wire [      BITS-1:0] prbs_word;
  wire [ORDER+BITS-1:0] prbs_stream;
  wire [      BITS-1:0] prbs_check;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_order
      assign prbs_word[2*lane]   = out_data[2*lane+1];
      assign prbs_word[2*lane+1] = out_data[2*lane];
    end
  endgenerate

  assign prbs_stream = {prbs_word, prbs_hist};
  assign prbs_check = prbs_stream[ORDER+:BITS] ^ prbs_stream[ORDER-FEEDBACK+:BITS] ^
      prbs_stream[0+:BITS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_hist <= {ORDER{1'b0}};
    end else if (out_valid) begin
      prbs_hist <= prbs_stream[BITS+:ORDER];
    end
  end

  // ==========================================================================
  // Word total E, P1 to P3
  // ==========================================================================
  // EN travels as the tag of its word, taken in the port cycle. A word that
  // left the port while EN was 0 is skipped at P3, so it neither counts nor
  // restarts the run, which only EN at 0 in the present cycle does.
  wire             prbs_valid_p3;
  wire [ERR_W-1:0] prbs_errors_p3;
  wire             prbs_en_p3;

  lq_popcount #(
      .WIDTH (BITS),
      .TAG_W (1),
      .STAGES(3)
  ) u_count (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_valid_in (out_valid),
      .cnt_flags_in (prbs_check),
      .cnt_tag_in   (cfg_prbs_en),
      .cnt_valid_out(prbs_valid_p3),
      .cnt_total_out(prbs_errors_p3),
      .cnt_tag_out  (prbs_en_p3)
  );

  // ==========================================================================
  // P3: lock
  // ==========================================================================
  // LOCK reads 0 in every cycle in which EN is 0, including the first one,
  // before the lock register has been cleared.
  reg prbs_locked;
  reg [RUN_W-1:0] prbs_run;

  wire prbs_clean_p3 = (prbs_errors_p3 == {ERR_W{1'b0}});
  wire prbs_burst_p3 = (prbs_errors_p3 >= BURST[ERR_W-1:0]);
  wire [RUN_W-1:0] prbs_run_next = !prbs_clean_p3 ? {RUN_W{1'b0}} :
      (prbs_run == LQ_PRBS_LOCK_RUN[RUN_W-1:0]) ? prbs_run : prbs_run + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_locked <= 1'b0;
      prbs_run    <= {RUN_W{1'b0}};
    end else if (!cfg_prbs_en) begin
      prbs_locked <= 1'b0;
      prbs_run    <= {RUN_W{1'b0}};
    end else if (prbs_valid_p3 & prbs_en_p3) begin
      prbs_run <= prbs_run_next;
      if (prbs_run_next == LQ_PRBS_LOCK_RUN[RUN_W-1:0]) begin
        prbs_locked <= 1'b1;
      end else if (prbs_burst_p3) begin
        prbs_locked <= 1'b0;
      end
    end
  end

  assign prbs_lock = prbs_locked & cfg_prbs_en;

  // ==========================================================================
  // P3: error count
  // ==========================================================================
  // A clear in this cycle drops the words counted so far but keeps the word
  // at P3, which was on the output port three cycles before the clear. The
  // clear only picks between the two results, because it comes late from the
  // register decode.
  wire prbs_add_p3 = prbs_valid_p3 & prbs_en_p3 & prbs_lock & ~prbs_clean_p3;
  wire [ERR_W-1:0] prbs_addend_p3 = prbs_add_p3 ? prbs_errors_p3 : {ERR_W{1'b0}};
  wire [LQ_PRBS_ERR_W:0] prbs_sum_p3 = {1'b0, prbs_count} +
      {{(LQ_PRBS_ERR_W + 1 - ERR_W) {1'b0}}, prbs_addend_p3};
  wire [LQ_PRBS_ERR_W-1:0] prbs_kept_p3 = prbs_sum_p3[LQ_PRBS_ERR_W] ? COUNT_MAX :
      prbs_sum_p3[LQ_PRBS_ERR_W-1:0];
  wire [LQ_PRBS_ERR_W-1:0] prbs_cleared_p3 = {{(LQ_PRBS_ERR_W - ERR_W) {1'b0}}, prbs_addend_p3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_count <= {LQ_PRBS_ERR_W{1'b0}};
    end else if (reg_prbs_clear | prbs_add_p3) begin
      prbs_count <= reg_prbs_clear ? prbs_cleared_p3 : prbs_kept_p3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_err_event <= 1'b0;
    end else begin
      prbs_err_event <= prbs_add_p3;
    end
  end

  // ==========================================================================
  // High word copy
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_hi_copy <= {HALF_W{1'b0}};
    end else if (reg_prbs_lo_read) begin
      prbs_hi_copy <= prbs_count[LQ_PRBS_ERR_W-1:HALF_W];
    end
  end

endmodule
