// ============================================================================
// lq_sd_decide.v : block fold, final choice and word carry
// ============================================================================
module lq_sd_decide #(
    parameter integer LANES       = 320,
    parameter integer BLOCK       = 32,
    parameter integer ADAPT_LANES = 10
) (
    clk,
    dp_rst_n,
    tree_valid_t,
    tree_tag_t,
    tree_metric_t,
    tree_surv_t,
    dec_valid_c1,
    dec_tag_c1,
    dec_level_c1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // verilog_format: off
  localparam integer STATES     = LQ_SD_STATES;
  localparam integer ENTRIES    = LQ_SD_ENTRIES;
  localparam integer SYM_W      = LQ_SD_SYM_W;
  localparam integer HM_W       = LQ_SD_HM_W;
  localparam integer HS_W       = LQ_SD_HS_W;
  localparam integer FOLD_W     = LQ_SD_FOLD_W;
  localparam integer COST_W     = LQ_SD_COST_W;
  localparam integer BLOCKS     = LQ_SD_BLOCKS;
  localparam integer HALVES     = LQ_SD_HALVES;
  localparam integer HALF_M     = ENTRIES * HM_W;
  localparam integer HALF_S     = ENTRIES * HS_W;
  localparam integer VEC_W      = STATES * HM_W;
  localparam integer FOLD_VEC_W = STATES * FOLD_W;
  localparam integer SURV_VEC_W = STATES * HS_W;
  localparam integer END_VEC_W  = STATES * SYM_W;
  localparam integer BLOCK_W    = BLOCK * SYM_W;
  localparam integer LEVEL_W    = LANES * SYM_W;
  localparam integer PICK_W     = COST_W;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire dp_rst_n;

  input wire tree_valid_t;
  input wire [LQ_SD_TAG_W-1:0] tree_tag_t;
  input wire [HALVES*HALF_M-1:0] tree_metric_t;
  input wire [HALVES*HALF_S-1:0] tree_surv_t;

  output reg dec_valid_c1;
  output reg [LQ_SD_TAG_W-1:0] dec_tag_c1;
  output reg [LEVEL_W-1:0] dec_level_c1;

  `include "lq_sd_pick.vh"

  // Least of four half-block metrics, compared zero-extended to the cost width
  function [HM_W-1:0] least_metric;
    input [VEC_W-1:0] values;
    reg     [STATES*COST_W-1:0] wide;
    reg     [       STATES-1:0] pick;
    integer                     index;
    begin
      for (index = 0; index < STATES; index = index + 1) begin
        wide[index*COST_W+:COST_W] = {2'b00, values[index*HM_W+:HM_W]};
      end
      pick         = pick_lowest(wide);
      least_metric = {HM_W{1'b0}};
      for (index = 0; index < STATES; index = index + 1) begin
        least_metric = least_metric | ({HM_W{pick[index]}} & values[index*HM_W+:HM_W]);
      end
    end
  endfunction

  // ==========================================================================
  // Carry of the previous valid word
  // ==========================================================================
  // The carry keeps the column minimums of h(2K-2), which is all the fold
  // reads of it, and the matrix of h(2K-1). A word reads the carry in the
  // cycle before F1, and the edge that moves it into F1 loads its own last
  // halves. Block 0 takes its alpha and Y into the F1 register for that
  // reason, so the next word can replace the carry while this one is still
  // in F2 and C1.
  wire [ VEC_W-1:0] carry_alpha_next;
  wire              dec_carry_load;

  reg  [ VEC_W-1:0] dec_carry_alpha;
  reg  [HALF_M-1:0] dec_carry_metric;
  reg  [HALF_S-1:0] dec_carry_surv;

  assign dec_carry_load = tree_valid_t;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      dec_carry_alpha  <= {VEC_W{1'b0}};
      dec_carry_metric <= {HALF_M{1'b0}};
      dec_carry_surv   <= {HALF_S{1'b0}};
    end else if (dec_carry_load) begin
      dec_carry_alpha  <= carry_alpha_next;
      dec_carry_metric <= tree_metric_t[(HALVES-1)*HALF_M+:HALF_M];
      dec_carry_surv   <= tree_surv_t[(HALVES-1)*HALF_S+:HALF_S];
    end
  end

  // ==========================================================================
  // F1 : warm-up and tail vectors
  // ==========================================================================
  // Block b folds X = h(2b-2), Y = h(2b-1), Z = h(2b) and T = h(2b+1)
  wire [ BLOCKS*VEC_W-1:0] alpha_t;
  wire [ BLOCKS*VEC_W-1:0] beta_t;
  wire [BLOCKS*HALF_M-1:0] y_metric_t;
  wire [BLOCKS*HALF_S-1:0] y_surv_t;
  wire [BLOCKS*HALF_M-1:0] z_metric_t;
  wire [BLOCKS*HALF_S-1:0] z_surv_t;

  genvar block;
  genvar state;
  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_vector
      localparam integer Y_HALF = 2 * block - 1;
      localparam integer Z_HALF = 2 * block;
      localparam integer T_HALF = 2 * block + 1;

      wire [HALF_M-1:0] z_metric;
      wire [HALF_M-1:0] t_metric;
      wire [ VEC_W-1:0] z_column;
      wire [ VEC_W-1:0] t_row;

      assign z_metric = tree_metric_t[Z_HALF*HALF_M+:HALF_M];
      assign t_metric = tree_metric_t[T_HALF*HALF_M+:HALF_M];

      for (state = 0; state < STATES; state = state + 1) begin : g_state
        // Column of Z for the next block's alpha, row of T for beta
        assign z_column[state*HM_W+:HM_W] = least_metric(
            {
              z_metric[(3*STATES+state)*HM_W+:HM_W],
              z_metric[(2*STATES+state)*HM_W+:HM_W],
              z_metric[(1*STATES+state)*HM_W+:HM_W],
              z_metric[(0*STATES+state)*HM_W+:HM_W]
            }
        );
        assign t_row[state*HM_W+:HM_W] = least_metric(t_metric[state*STATES*HM_W+:VEC_W]);
      end

      assign beta_t[block*VEC_W+:VEC_W]       = t_row;
      assign z_metric_t[block*HALF_M+:HALF_M] = z_metric;
      assign z_surv_t[block*HALF_S+:HALF_S]   = tree_surv_t[Z_HALF*HALF_S+:HALF_S];

      if (block + 1 < BLOCKS) begin : g_next
        assign alpha_t[(block+1)*VEC_W+:VEC_W] = z_column;
      end else begin : g_last
        assign carry_alpha_next = z_column;
      end

      if (block == 0) begin : g_carry
        assign alpha_t[0+:VEC_W]     = dec_carry_alpha;
        assign y_metric_t[0+:HALF_M] = dec_carry_metric;
        assign y_surv_t[0+:HALF_S]   = dec_carry_surv;
      end else begin : g_word
        assign y_metric_t[block*HALF_M+:HALF_M] = tree_metric_t[Y_HALF*HALF_M+:HALF_M];
        assign y_surv_t[block*HALF_S+:HALF_S]   = tree_surv_t[Y_HALF*HALF_S+:HALF_S];
      end
    end
  endgenerate

  reg                     dec_valid_f1;
  reg [  LQ_SD_TAG_W-1:0] dec_tag_f1;
  reg [ BLOCKS*VEC_W-1:0] dec_alpha_f1;
  reg [ BLOCKS*VEC_W-1:0] dec_beta_f1;
  reg [BLOCKS*HALF_M-1:0] dec_y_metric_f1;
  reg [BLOCKS*HALF_S-1:0] dec_y_surv_f1;
  reg [BLOCKS*HALF_M-1:0] dec_z_metric_f1;
  reg [BLOCKS*HALF_S-1:0] dec_z_surv_f1;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      dec_valid_f1 <= 1'b0;
    end else begin
      dec_valid_f1 <= tree_valid_t;
    end
  end

  always @(posedge clk) begin
    if (tree_valid_t) begin
      dec_tag_f1      <= tree_tag_t;
      dec_alpha_f1    <= alpha_t;
      dec_beta_f1     <= beta_t;
      dec_y_metric_f1 <= y_metric_t;
      dec_y_surv_f1   <= y_surv_t;
      dec_z_metric_f1 <= z_metric_t;
      dec_z_surv_f1   <= z_surv_t;
    end
  end

  // ==========================================================================
  // F2 : u and v with their survivors
  // ==========================================================================
  wire [BLOCKS*FOLD_VEC_W-1:0] u_f1;
  wire [BLOCKS*FOLD_VEC_W-1:0] v_f1;
  wire [BLOCKS*SURV_VEC_W-1:0] u_surv_f1;
  wire [BLOCKS*SURV_VEC_W-1:0] v_surv_f1;
  wire [ BLOCKS*END_VEC_W-1:0] v_end_f1;

  genvar middle;
  genvar other;
  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_fold
      wire [ VEC_W-1:0] alpha;
      wire [ VEC_W-1:0] beta;
      wire [HALF_M-1:0] y_metric;
      wire [HALF_S-1:0] y_surv;
      wire [HALF_M-1:0] z_metric;
      wire [HALF_S-1:0] z_surv;

      assign alpha    = dec_alpha_f1[block*VEC_W+:VEC_W];
      assign beta     = dec_beta_f1[block*VEC_W+:VEC_W];
      assign y_metric = dec_y_metric_f1[block*HALF_M+:HALF_M];
      assign y_surv   = dec_y_surv_f1[block*HALF_S+:HALF_S];
      assign z_metric = dec_z_metric_f1[block*HALF_M+:HALF_M];
      assign z_surv   = dec_z_surv_f1[block*HALF_S+:HALF_S];

      for (middle = 0; middle < STATES; middle = middle + 1) begin : g_middle
        wire [STATES*COST_W-1:0] u_sums;
        wire [STATES*COST_W-1:0] v_sums;
        wire [       STATES-1:0] u_pick;
        wire [       STATES-1:0] v_pick;
        reg  [       FOLD_W-1:0] u_best;
        reg  [       FOLD_W-1:0] v_best;
        reg  [         HS_W-1:0] u_path;
        reg  [         HS_W-1:0] v_path;
        reg  [        SYM_W-1:0] v_end;

        // u over start states s, v over end states e
        for (other = 0; other < STATES; other = other + 1) begin : g_other
          wire [FOLD_W-1:0] u_sum;
          wire [FOLD_W-1:0] v_sum;

          assign u_sum = {1'b0, alpha[other*HM_W+:HM_W]} +
              {1'b0, y_metric[(STATES*other+middle)*HM_W+:HM_W]};
          assign v_sum = {1'b0, z_metric[(STATES*middle+other)*HM_W+:HM_W]} +
              {1'b0, beta[other*HM_W+:HM_W]};

          assign u_sums[other*COST_W+:COST_W] = {1'b0, u_sum};
          assign v_sums[other*COST_W+:COST_W] = {1'b0, v_sum};
        end

        assign u_pick = pick_lowest(u_sums);
        assign v_pick = pick_lowest(v_sums);

        integer index;
        always @* begin
          u_best = {FOLD_W{1'b0}};
          v_best = {FOLD_W{1'b0}};
          u_path = {HS_W{1'b0}};
          v_path = {HS_W{1'b0}};
          v_end  = {SYM_W{1'b0}};
          for (index = 0; index < STATES; index = index + 1) begin
            u_best = u_best | ({FOLD_W{u_pick[index]}} & u_sums[index*COST_W+:FOLD_W]);
            v_best = v_best | ({FOLD_W{v_pick[index]}} & v_sums[index*COST_W+:FOLD_W]);
            u_path = u_path | ({HS_W{u_pick[index]}} & y_surv[(STATES*index+middle)*HS_W+:HS_W]);
            v_path = v_path | ({HS_W{v_pick[index]}} & z_surv[(STATES*middle+index)*HS_W+:HS_W]);
            v_end  = v_end | ({SYM_W{v_pick[index]}} & index[SYM_W-1:0]);
          end
        end

        assign u_f1[(block*STATES+middle)*FOLD_W+:FOLD_W]   = u_best;
        assign v_f1[(block*STATES+middle)*FOLD_W+:FOLD_W]   = v_best;
        assign u_surv_f1[(block*STATES+middle)*HS_W+:HS_W]  = u_path;
        assign v_surv_f1[(block*STATES+middle)*HS_W+:HS_W]  = v_path;
        assign v_end_f1[(block*STATES+middle)*SYM_W+:SYM_W] = v_end;
      end
    end
  endgenerate

  reg                         dec_valid_f2;
  reg [      LQ_SD_TAG_W-1:0] dec_tag_f2;
  reg [BLOCKS*FOLD_VEC_W-1:0] dec_u_f2;
  reg [BLOCKS*FOLD_VEC_W-1:0] dec_v_f2;
  reg [BLOCKS*SURV_VEC_W-1:0] dec_u_surv_f2;
  reg [BLOCKS*SURV_VEC_W-1:0] dec_v_surv_f2;
  reg [ BLOCKS*END_VEC_W-1:0] dec_v_end_f2;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      dec_valid_f2 <= 1'b0;
    end else begin
      dec_valid_f2 <= dec_valid_f1;
    end
  end

  always @(posedge clk) begin
    if (dec_valid_f1) begin
      dec_tag_f2    <= dec_tag_f1;
      dec_u_f2      <= u_f1;
      dec_v_f2      <= v_f1;
      dec_u_surv_f2 <= u_surv_f1;
      dec_v_surv_f2 <= v_surv_f1;
      dec_v_end_f2  <= v_end_f1;
    end
  end

  // ==========================================================================
  // C1 : middle state and decisions
  // ==========================================================================
  // A block decides the survivor of Y[s_u(m*)][m*], then m*, the survivor of
  // Z[m*][e_v(m*)] and e_v(m*), earliest lane first.
  wire [LEVEL_W-1:0] level_f2;

  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_choice
      wire [ STATES*COST_W-1:0] costs;
      wire [STATES*BLOCK_W-1:0] paths;
      wire [        STATES-1:0] pick;
      reg  [       BLOCK_W-1:0] best_path;

      for (middle = 0; middle < STATES; middle = middle + 1) begin : g_middle
        localparam integer SLOT = block * STATES + middle;

        wire [SYM_W-1:0] middle_state;

        assign middle_state = middle;

        assign costs[middle*COST_W+:COST_W] = {1'b0, dec_u_f2[SLOT*FOLD_W+:FOLD_W]} +
            {1'b0, dec_v_f2[SLOT*FOLD_W+:FOLD_W]};

        assign paths[middle*BLOCK_W+:BLOCK_W] = {
          dec_v_end_f2[SLOT*SYM_W+:SYM_W],
          dec_v_surv_f2[SLOT*HS_W+:HS_W],
          middle_state,
          dec_u_surv_f2[SLOT*HS_W+:HS_W]
        };
      end

      assign pick = pick_lowest(costs);

      integer index;
      always @* begin
        best_path = {BLOCK_W{1'b0}};
        for (index = 0; index < STATES; index = index + 1) begin
          best_path = best_path | ({BLOCK_W{pick[index]}} & paths[index*BLOCK_W+:BLOCK_W]);
        end
      end

      assign level_f2[block*BLOCK_W+:BLOCK_W] = best_path;
    end
  endgenerate

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      dec_valid_c1 <= 1'b0;
    end else begin
      dec_valid_c1 <= dec_valid_f2;
    end
  end

  always @(posedge clk) begin
    if (dec_valid_f2) begin
      dec_tag_c1   <= dec_tag_f2;
      dec_level_c1 <= level_f2;
    end
  end

endmodule
