// ============================================================================
// lq_sd_adapt_error.v : update words, lane selection and errors
// ============================================================================

module lq_sd_adapt_error (
    clk,
    dp_rst_n,
    in_valid,
    hold,
    cfg_run,
    cfg_track,
    cfg_step_acq,
    cfg_step_trk,
    met_valid_i1,
    met_tag_i1,
    met_data_i1,
    adp_active_refs,
    dec_valid_c1,
    dec_level_c1,
    adp_update,
    adp_rotation,
    adp_track_count,
    adp_update_i1,
    adp_valid_c1,
    adp_tag_c1,
    adp_refs_c1,
    adp_err_valid,
    adp_err_data,
    adp_update_e1,
    adp_step_e1,
    adp_trans_e1
);

  parameter integer LANES = 320;
  parameter integer BLOCK = 32;
  parameter integer ADAPT_LANES = 10;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_sd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer DATA_W     = LANES * LQ_SD_SAMPLE_W;
  localparam integer DEC_W      = LANES * LQ_SD_SYM_W;
  localparam integer TAIL_W     = LQ_SD_HALF * LQ_SD_SAMPLE_W;
  localparam integer PICK_W     = ADAPT_LANES * LQ_SD_SAMPLE_W;
  localparam integer ERRS_W     = ADAPT_LANES * LQ_SD_ERR_W;
  localparam integer TRANS_IW   = 2 * LQ_SD_SYM_W;
  localparam integer TRANS_W    = ADAPT_LANES * TRANS_IW;
  localparam integer DEPTH      = LQ_SD_LATENCY - 2;
  localparam integer ROT_LAST_N = LQ_SD_STRIDE - 1;
  // verilog_format: on

  localparam [LQ_SD_ROT_W-1:0] ROT_LAST = ROT_LAST_N[LQ_SD_ROT_W-1:0];

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire dp_rst_n;

  input wire in_valid;
  input wire hold;
  input wire cfg_run;
  input wire cfg_track;
  input wire [LQ_SD_STEP_W-1:0] cfg_step_acq;
  input wire [LQ_SD_STEP_W-1:0] cfg_step_trk;

  input wire met_valid_i1;
  input wire [LQ_SD_TAG_W-1:0] met_tag_i1;
  input wire [DATA_W-1:0] met_data_i1;

  input wire [LQ_SD_REFS_W-1:0] adp_active_refs;

  input wire dec_valid_c1;
  input wire [DEC_W-1:0] dec_level_c1;

  output wire adp_update;
  output reg [LQ_SD_ROT_W-1:0] adp_rotation;
  output reg [LQ_SD_TRACK_W-1:0] adp_track_count;
  output reg adp_update_i1;
  output wire adp_valid_c1;
  output wire [LQ_SD_TAG_W-1:0] adp_tag_c1;
  output wire [LQ_SD_REFS_W-1:0] adp_refs_c1;

  output reg adp_err_valid;
  output reg [ERRS_W-1:0] adp_err_data;
  output reg adp_update_e1;
  output reg [LQ_SD_STEP_W-1:0] adp_step_e1;
  output reg [TRANS_W-1:0] adp_trans_e1;

  // ==========================================================================
  // Accept cycle: update word, step and rotation
  // ==========================================================================
  wire                    adp_counted;
  wire                    adp_track_due;
  wire [LQ_SD_STEP_W-1:0] adp_step;

  assign adp_counted   = in_valid && cfg_run && !hold;
  assign adp_track_due = (adp_track_count == {LQ_SD_TRACK_W{1'b1}});
  assign adp_update    = adp_counted && (!cfg_track || adp_track_due);
  assign adp_step      = cfg_track ? cfg_step_trk : cfg_step_acq;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      adp_track_count <= {LQ_SD_TRACK_W{1'b0}};
    end else if (adp_counted && cfg_track) begin
      adp_track_count <= adp_track_count + 1'b1;
    end
  end

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      adp_rotation <= {LQ_SD_ROT_W{1'b0}};
    end else if (adp_update) begin
      if (adp_rotation == ROT_LAST) begin
        adp_rotation <= {LQ_SD_ROT_W{1'b0}};
      end else begin
        adp_rotation <= adp_rotation + 1'b1;
      end
    end
  end

  // ==========================================================================
  // I1 registers
  // ==========================================================================
  reg [LQ_SD_STEP_W-1:0] adp_step_i1;
  reg [ LQ_SD_ROT_W-1:0] adp_rot_i1;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      adp_update_i1 <= 1'b0;
    end else begin
      adp_update_i1 <= adp_update;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      adp_step_i1 <= adp_step;
      adp_rot_i1  <= adp_rotation;
    end
  end

  // ==========================================================================
  // I1: samples of the adaptation lanes
  // ==========================================================================
  // Output lane k holds stream sample k - H, so lanes below H read the last H
  // samples of the previous valid word, which are 0 after the reset.
  reg  [TAIL_W-1:0] adp_tail;
  wire [DATA_W-1:0] adp_ext_i1;
  wire [PICK_W-1:0] adp_pick_i1;

  assign adp_ext_i1 = {met_data_i1[DATA_W-TAIL_W-1:0], adp_tail};

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      adp_tail <= {TAIL_W{1'b0}};
    end else if (met_valid_i1) begin
      adp_tail <= met_data_i1[DATA_W-1-:TAIL_W];
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < ADAPT_LANES; lane = lane + 1) begin : g_pick
      wire [LQ_SD_STRIDE*LQ_SD_SAMPLE_W-1:0] stride;

      assign stride = adp_ext_i1[lane*LQ_SD_STRIDE*LQ_SD_SAMPLE_W+:LQ_SD_STRIDE*LQ_SD_SAMPLE_W];

      assign adp_pick_i1[lane*LQ_SD_SAMPLE_W+:LQ_SD_SAMPLE_W] =
          stride[adp_rot_i1*LQ_SD_SAMPLE_W+:LQ_SD_SAMPLE_W];
    end
  endgenerate

  // ==========================================================================
  // Delay line, M1 to C1
  // ==========================================================================
  // The word's references are the active set as it stands at I1, which
  // includes a commit applied to the word itself. They travel with the
  // samples so that a later commit does not change the word's errors.
  reg [             DEPTH-1:0] line_valid;
  reg [             DEPTH-1:0] line_update;
  reg [DEPTH*LQ_SD_STEP_W-1:0] line_step;
  reg [ DEPTH*LQ_SD_ROT_W-1:0] line_rot;
  reg [ DEPTH*LQ_SD_TAG_W-1:0] line_tag;
  reg [DEPTH*LQ_SD_REFS_W-1:0] line_refs;
  reg [      DEPTH*PICK_W-1:0] line_samples;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      line_valid  <= {DEPTH{1'b0}};
      line_update <= {DEPTH{1'b0}};
    end else begin
      line_valid  <= {line_valid[DEPTH-2:0], met_valid_i1};
      line_update <= {line_update[DEPTH-2:0], met_valid_i1 && adp_update_i1};
    end
  end

  always @(posedge clk) begin
    if (met_valid_i1) begin
      line_step[0+:LQ_SD_STEP_W] <= adp_step_i1;
      line_rot[0+:LQ_SD_ROT_W]   <= adp_rot_i1;
      line_tag[0+:LQ_SD_TAG_W]   <= met_tag_i1;
      line_refs[0+:LQ_SD_REFS_W] <= adp_active_refs;
      line_samples[0+:PICK_W]    <= adp_pick_i1;
    end
  end

  genvar stage;
  generate
    for (stage = 1; stage < DEPTH; stage = stage + 1) begin : g_line
      always @(posedge clk) begin
        if (line_valid[stage-1]) begin
          line_step[stage*LQ_SD_STEP_W+:LQ_SD_STEP_W] <=
              line_step[(stage-1)*LQ_SD_STEP_W+:LQ_SD_STEP_W];
          line_rot[stage*LQ_SD_ROT_W+:LQ_SD_ROT_W] <= line_rot[(stage-1)*LQ_SD_ROT_W+:LQ_SD_ROT_W];
          line_tag[stage*LQ_SD_TAG_W+:LQ_SD_TAG_W] <= line_tag[(stage-1)*LQ_SD_TAG_W+:LQ_SD_TAG_W];
          line_refs[stage*LQ_SD_REFS_W+:LQ_SD_REFS_W] <=
              line_refs[(stage-1)*LQ_SD_REFS_W+:LQ_SD_REFS_W];
          line_samples[stage*PICK_W+:PICK_W] <= line_samples[(stage-1)*PICK_W+:PICK_W];
        end
      end
    end
  endgenerate

  wire [LQ_SD_STEP_W-1:0] adp_step_c1;
  wire [ LQ_SD_ROT_W-1:0] adp_rot_c1;
  wire [      PICK_W-1:0] adp_samples_c1;
  wire                    adp_update_c1;

  assign adp_valid_c1   = line_valid[DEPTH-1];
  assign adp_update_c1  = line_update[DEPTH-1];
  assign adp_step_c1    = line_step[(DEPTH-1)*LQ_SD_STEP_W+:LQ_SD_STEP_W];
  assign adp_rot_c1     = line_rot[(DEPTH-1)*LQ_SD_ROT_W+:LQ_SD_ROT_W];
  assign adp_tag_c1     = line_tag[(DEPTH-1)*LQ_SD_TAG_W+:LQ_SD_TAG_W];
  assign adp_refs_c1    = line_refs[(DEPTH-1)*LQ_SD_REFS_W+:LQ_SD_REFS_W];
  assign adp_samples_c1 = line_samples[(DEPTH-1)*PICK_W+:PICK_W];

  // ==========================================================================
  // C1: transitions and errors
  // ==========================================================================
  // Lane 0 takes a(n - 1) from the last raw decision of the previous valid
  // output word, which is 0 after the reset.
  reg  [      LQ_SD_SYM_W-1:0] adp_last_c1;
  wire [DEC_W+LQ_SD_SYM_W-1:0] adp_dec_ext_c1;
  wire [           ERRS_W-1:0] adp_err_c1;
  wire [          TRANS_W-1:0] adp_trans_c1;

  assign adp_dec_ext_c1 = {dec_level_c1, adp_last_c1};

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      adp_last_c1 <= {LQ_SD_SYM_W{1'b0}};
    end else if (dec_valid_c1) begin
      adp_last_c1 <= dec_level_c1[DEC_W-1-:LQ_SD_SYM_W];
    end
  end

  generate
    for (lane = 0; lane < ADAPT_LANES; lane = lane + 1) begin : g_error
      wire [LQ_SD_STRIDE*LQ_SD_SYM_W+LQ_SD_SYM_W-1:0] stride;
      wire [                            TRANS_IW-1:0] pair;
      wire [                            TRANS_IW-1:0] trans;
      wire [                         LQ_SD_REF_W-1:0] ref_value;
      wire [                      LQ_SD_SAMPLE_W-1:0] sample;

      // pair holds a(n) above a(n - 1)
      assign stride = adp_dec_ext_c1[lane*LQ_SD_STRIDE*LQ_SD_SYM_W+:
                                     LQ_SD_STRIDE*LQ_SD_SYM_W+LQ_SD_SYM_W];
      assign pair = stride[adp_rot_c1*LQ_SD_SYM_W+:TRANS_IW];
      assign trans = {pair[LQ_SD_SYM_W-1:0], pair[TRANS_IW-1:LQ_SD_SYM_W]};
      assign ref_value = adp_refs_c1[trans*LQ_SD_REF_W+:LQ_SD_REF_W];
      assign sample = adp_samples_c1[lane*LQ_SD_SAMPLE_W+:LQ_SD_SAMPLE_W];

      assign adp_err_c1[lane*LQ_SD_ERR_W+:LQ_SD_ERR_W] = {sample[LQ_SD_SAMPLE_W-1], sample} -
          {ref_value[LQ_SD_REF_W-1], ref_value};
      assign adp_trans_c1[lane*TRANS_IW+:TRANS_IW] = trans;
    end
  endgenerate

  // ==========================================================================
  // E1 registers
  // ==========================================================================
  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      adp_err_valid <= 1'b0;
      adp_update_e1 <= 1'b0;
    end else begin
      adp_err_valid <= adp_valid_c1;
      adp_update_e1 <= adp_update_c1;
    end
  end

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      adp_err_data <= {ERRS_W{1'b0}};
    end else if (adp_valid_c1) begin
      adp_err_data <= adp_err_c1;
    end
  end

  always @(posedge clk) begin
    if (adp_update_c1) begin
      adp_step_e1  <= adp_step_c1;
      adp_trans_e1 <= adp_trans_c1;
    end
  end

endmodule
