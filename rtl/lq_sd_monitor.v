// ============================================================================
// lq_sd_monitor.v : error power window and PRBS31 checker
// ============================================================================

module lq_sd_monitor (
    clk,
    dp_rst_n,
    adp_err_valid,
    adp_err_data,
    cfg_err_window,
    reg_err_lo_read,
    dec_valid,
    dec_data,
    cfg_prbs_en,
    reg_prbs_clear,
    reg_prbs_lo_read,
    mon_err_power,
    mon_err_hi_copy,
    mon_err_windows,
    mon_prbs_lock,
    mon_prbs_count,
    mon_prbs_hi_copy
);

  parameter integer LANES = 320;
  parameter integer BLOCK = 32;
  parameter integer ADAPT_LANES = 10;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer DEC_W       = LANES * LQ_SD_SYM_W;
  localparam integer ERRS_W      = ADAPT_LANES * LQ_SD_ERR_W;
  localparam integer MAG_W       = LQ_SD_ERR_W - 1;
  localparam integer SQUARES_W   = ADAPT_LANES * LQ_SD_SQ_W;
  localparam integer SQSUM_W     = LQ_SD_SQ_W + $clog2(ADAPT_LANES + 1);
  localparam integer WORDS_W     = LQ_SD_WINDOW_MAX + 1;
  localparam integer LEAVES      = 1 << $clog2(ADAPT_LANES);
  localparam integer POWER_HI_W  = LQ_SD_ERRPOW_W - 32;
  localparam integer PRBS_W      = 64;
  localparam integer PRBS_HALF_W = PRBS_W / 2;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire dp_rst_n;

  input wire adp_err_valid;
  input wire [ERRS_W-1:0] adp_err_data;

  input wire [LQ_SD_WINDOW_W-1:0] cfg_err_window;
  input wire reg_err_lo_read;

  input wire dec_valid;
  input wire [DEC_W-1:0] dec_data;

  input wire cfg_prbs_en;
  input wire reg_prbs_clear;
  input wire reg_prbs_lo_read;

  output reg [LQ_SD_ERRPOW_W-1:0] mon_err_power;
  output reg [POWER_HI_W-1:0] mon_err_hi_copy;
  output reg [LQ_SD_WINCNT_W-1:0] mon_err_windows;
  output wire mon_prbs_lock;
  output wire [PRBS_W-1:0] mon_prbs_count;
  output wire [PRBS_HALF_W-1:0] mon_prbs_hi_copy;

  // ==========================================================================
  // Q1: squares of the adaptation lane errors
  // ==========================================================================
  reg                  mon_valid_q1;
  reg  [SQUARES_W-1:0] mon_square_q1;
  wire [SQUARES_W-1:0] mon_square_e1;

  genvar lane;
  generate
    for (lane = 0; lane < ADAPT_LANES; lane = lane + 1) begin : g_square
      wire [LQ_SD_ERR_W-1:0] err;
      wire [      MAG_W-1:0] mag;

      assign err = adp_err_data[lane*LQ_SD_ERR_W+:LQ_SD_ERR_W];

      // An error never reaches -256, so the magnitude fits 8 bits
      assign mag = err[LQ_SD_ERR_W-1] ? ~err[MAG_W-1:0] + 1'b1 : err[MAG_W-1:0];

      assign mon_square_e1[lane*LQ_SD_SQ_W+:LQ_SD_SQ_W] = mag * mag;
    end
  endgenerate

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      mon_valid_q1 <= 1'b0;
    end else begin
      mon_valid_q1 <= adp_err_valid;
    end
  end

  always @(posedge clk) begin
    if (adp_err_valid) begin
      mon_square_q1 <= mon_square_e1;
    end
  end

  // ==========================================================================
  // Q2: sum over the word
  // ==========================================================================
  reg                mon_valid_q2;
  reg  [SQSUM_W-1:0] mon_sqsum_q2;
  wire [SQSUM_W-1:0] mon_sqsum_q1;
  wire [SQSUM_W-1:0] node         [1:2*LEAVES-1];

  generate
    for (lane = 0; lane < LEAVES; lane = lane + 1) begin : g_leaf
      if (lane < ADAPT_LANES) begin : g_lane
        assign node[LEAVES+lane] = {
          {(SQSUM_W - LQ_SD_SQ_W) {1'b0}}, mon_square_q1[lane*LQ_SD_SQ_W+:LQ_SD_SQ_W]
        };
      end else begin : g_pad
        assign node[LEAVES+lane] = {SQSUM_W{1'b0}};
      end
    end

    for (lane = 1; lane < LEAVES; lane = lane + 1) begin : g_node
      assign node[lane] = node[2*lane] + node[2*lane+1];
    end
  endgenerate

  assign mon_sqsum_q1 = node[1];

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      mon_valid_q2 <= 1'b0;
    end else begin
      mon_valid_q2 <= mon_valid_q1;
    end
  end

  always @(posedge clk) begin
    if (mon_valid_q1) begin
      mon_sqsum_q2 <= mon_sqsum_q1;
    end
  end

  // ==========================================================================
  // Window sum and word count
  // ==========================================================================
  // The sum of an ended window stays in the running register for one more
  // cycle, where the snapshot takes it. The restart flag makes the next word
  // add to 0 instead, so no second 48-bit register is needed.
  reg  [LQ_SD_ERRPOW_W-1:0] mon_sum;
  reg  [       WORDS_W-1:0] mon_words;
  reg                       mon_restart;
  reg                       mon_close;

  wire [LQ_SD_ERRPOW_W-1:0] mon_sum_base;
  wire [       WORDS_W-1:0] mon_words_base;
  wire [LQ_SD_ERRPOW_W-1:0] mon_sum_next;
  wire [       WORDS_W-1:0] mon_words_next;
  wire [       WORDS_W-1:0] mon_words_over;
  wire                      mon_end_q2;

  assign mon_sum_base   = mon_restart ? {LQ_SD_ERRPOW_W{1'b0}} : mon_sum;
  assign mon_words_base = mon_restart ? {WORDS_W{1'b0}} : mon_words;
  assign mon_sum_next   = mon_sum_base + {{(LQ_SD_ERRPOW_W - SQSUM_W) {1'b0}}, mon_sqsum_q2};
  assign mon_words_next = mon_words_base + 1'b1;
  assign mon_words_over = mon_words_next >> cfg_err_window;
  assign mon_end_q2     = (mon_words_over != {WORDS_W{1'b0}});

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      mon_sum     <= {LQ_SD_ERRPOW_W{1'b0}};
      mon_words   <= {WORDS_W{1'b0}};
      mon_restart <= 1'b0;
    end else if (mon_valid_q2) begin
      mon_sum     <= mon_sum_next;
      mon_words   <= mon_words_next;
      mon_restart <= mon_end_q2;
    end
  end

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      mon_close <= 1'b0;
    end else begin
      mon_close <= mon_valid_q2 && mon_end_q2;
    end
  end

  // ==========================================================================
  // Snapshot, window count and high word copy
  // ==========================================================================
  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      mon_err_power   <= {LQ_SD_ERRPOW_W{1'b0}};
      mon_err_windows <= {LQ_SD_WINCNT_W{1'b0}};
    end else if (mon_close) begin
      mon_err_power   <= mon_sum;
      mon_err_windows <= mon_err_windows + 1'b1;
    end
  end

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      mon_err_hi_copy <= {POWER_HI_W{1'b0}};
    end else if (reg_err_lo_read) begin
      mon_err_hi_copy <= mon_err_power[LQ_SD_ERRPOW_W-1-:POWER_HI_W];
    end
  end

  // ==========================================================================
  // PRBS31 checker on the output port
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire mon_prbs_event;
  /* verilator lint_on UNUSEDSIGNAL */

  lq_monitor_prbs #(
      .LANES(LANES)
  ) u_prbs (
      .clk             (clk),
      .rst_n           (dp_rst_n),
      .cfg_prbs_en     (cfg_prbs_en),
      .reg_prbs_clear  (reg_prbs_clear),
      .reg_prbs_lo_read(reg_prbs_lo_read),
      .out_valid       (dec_valid),
      .out_data        (dec_data),
      .prbs_lock       (mon_prbs_lock),
      .prbs_count      (mon_prbs_count),
      .prbs_hi_copy    (mon_prbs_hi_copy),
      .prbs_err_event  (mon_prbs_event)
  );

endmodule
