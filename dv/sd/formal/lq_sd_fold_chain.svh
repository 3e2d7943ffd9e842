// ============================================================================
// lq_sd_fold_chain.svh : span tree and decision unit on free branch metrics
// ============================================================================
// The includer sets WORD_BM_W, LANE_BM_W, EXT_BM_W, DEC_W, DELAY, VALUE_BITS
// and CHECK_FIRST, and has the branch metric stream on its ports.

// ============================================================================
// Units under proof
// ============================================================================
wire                                  tree_valid_t;
wire [               LQ_SD_TAG_W-1:0] tree_tag_t;
wire [LQ_SD_HALVES*16*LQ_SD_HM_W-1:0] tree_metric_t;
wire [LQ_SD_HALVES*16*LQ_SD_HS_W-1:0] tree_surv_t;

wire                                  dec_valid_c1;
wire [               LQ_SD_TAG_W-1:0] dec_tag_c1;
wire [                     DEC_W-1:0] dec_level_c1;

lq_sd_tree #(
    .LANES      (LANES),
    .BLOCK      (BLOCK),
    .ADAPT_LANES(ADAPT_LANES)
) u_tree (
    .clk          (clk),
    .dp_rst_n     (dp_rst_n),
    .met_valid_m1 (met_valid_m1),
    .met_tag_m1   (met_tag_m1),
    .met_bm_m1    (met_bm_m1),
    .tree_valid_t (tree_valid_t),
    .tree_tag_t   (tree_tag_t),
    .tree_metric_t(tree_metric_t),
    .tree_surv_t  (tree_surv_t)
);

lq_sd_decide #(
    .LANES      (LANES),
    .BLOCK      (BLOCK),
    .ADAPT_LANES(ADAPT_LANES)
) u_decide (
    .clk          (clk),
    .dp_rst_n     (dp_rst_n),
    .tree_valid_t (tree_valid_t),
    .tree_tag_t   (tree_tag_t),
    .tree_metric_t(tree_metric_t),
    .tree_surv_t  (tree_surv_t),
    .dec_valid_c1 (dec_valid_c1),
    .dec_tag_c1   (dec_tag_c1),
    .dec_level_c1 (dec_level_c1)
);

// ============================================================================
// Reference words
// ============================================================================
// Each word is held with the branch metrics of the last BLOCK lanes of the
// valid word before it. A cleared carry has zero metrics and zero survivors,
// which are the spans of all-zero branch metrics, so zero branch metrics
// stand for it after a reset.
wire [   DELAY-1:0] ref_valid;
wire                ref_first;
wire [EXT_BM_W-1:0] ref_word_bm;

lq_sd_formal_stream #(
    .WORD_W    (WORD_BM_W),
    .CARRY_W   (BLOCK * LANE_BM_W),
    .TAG_W     (LQ_SD_TAG_W),
    .DELAY     (DELAY),
    .METRICS   (LANES * LQ_SD_ENTRIES),
    .METRIC_W  (LQ_SD_BM_W),
    .VALUE_BITS(VALUE_BITS)
) u_stream (
    .clk      (clk),
    .dp_rst_n (dp_rst_n),
    .in_valid (met_valid_m1),
    .in_tag   (met_tag_m1),
    .in_word  (met_bm_m1),
    .in_metric(met_bm_m1),
    .out_valid(dec_valid_c1),
    .out_tag  (dec_tag_c1),
    .ref_valid(ref_valid),
    .ref_first(ref_first),
    .ref_word (ref_word_bm)
);

// Cleared carry: the first word's leading survivor symbols are 0
generate
  if (CHECK_FIRST != 0 && LQ_SD_HALF > 1) begin : g_first
    always @* begin
      if (dp_rst_n && dec_valid_c1 && ref_first) begin
        assert (dec_level_c1[0+:(LQ_SD_HALF-1)*LQ_SD_SYM_W] == 0);
      end
    end
  end
endgenerate
