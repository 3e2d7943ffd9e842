// ============================================================================
// tb_ffe.sv : FFE unit testbench against a direct convolution
// ============================================================================

module tb_ffe;

  parameter int LANES = 160;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam int DATA_W     = LANES * LQ_ADC_W;
  localparam int EXT_W      = (LANES + LQ_HIST) * LQ_ADC_W;
  localparam int Z_W        = LANES * LQ_Z_W;
  localparam int TAP_OPS_W  = LQ_ADC_W * LANES;
  localparam int WORDS      = 240;
  localparam int SEED_COUNT = 4;
  localparam int SCENARIOS  = 8;
  localparam int ROW_W      = LQ_ADC_W + 1;
  // verilog_format: on

  localparam longint unsigned SEEDS[SEED_COUNT] = '{
      64'h0000_0000_0000_0001,
      64'h0000_0000_0000_2a2a,
      64'h1234_5678_9abc_def1,
      64'h0bad_cafe_f00d_0042
  };

  // Scenario numbers
  localparam int S_RANDOM = 0;
  localparam int S_UNITY = 1;
  localparam int S_EXTREME = 2;
  localparam int S_GATING = 3;
  localparam int S_GAPS = 4;
  localparam int S_RESET = 5;
  localparam int S_MIXED = 6;
  localparam int S_BURST = 7;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  ing_valid_i2 = 1'b0;
  logic [    DATA_W-1:0] ing_data_i2 = '0;
  wire                   coef_load;
  wire  [LQ_COEFS_W-1:0] coef_next_coefs;
  wire  [   LQ_TAPS-1:0] coef_next_gated;
  logic [  LQ_TAG_W-1:0] coef_tag = '0;
  logic [  LQ_SET_W-1:0] coef_set = '0;

  wire                   ffe_valid_f1;
  wire  [       Z_W-1:0] ffe_z_f1;
  wire  [  LQ_TAG_W-1:0] ffe_tag_f1;
  wire  [  LQ_SET_W-1:0] ffe_set_f1;
  wire  [     EXT_W-1:0] ffe_ext;

  lq_ffe #(
      .LANES(LANES)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ing_valid_i2   (ing_valid_i2),
      .ing_data_i2    (ing_data_i2),
      .coef_load      (coef_load),
      .coef_next_coefs(coef_next_coefs),
      .coef_next_gated(coef_next_gated),
      .coef_tag       (coef_tag),
      .coef_set       (coef_set),
      .ffe_valid_f1   (ffe_valid_f1),
      .ffe_z_f1       (ffe_z_f1),
      .ffe_tag_f1     (ffe_tag_f1),
      .ffe_set_f1     (ffe_set_f1),
      .ffe_ext        (ffe_ext)
  );

  always #5 clk = ~clk;

  // ==========================================================================
  // Set loading
  // ==========================================================================
  // Sets reach the FFE as the coefficient unit hands them over: the cold set
  // on every edge of a reset and on the first edge after it, then a pending
  // set on the edge that applies it. The active set, tag and set bundle all
  // change on the loading edge.
  logic                  cold = 1'b1;
  logic                  apply = 1'b0;
  logic [LQ_COEFS_W-1:0] cold_coefs = '0;
  logic [  LQ_SET_W-1:0] cold_set = '0;
  logic [LQ_COEFS_W-1:0] pending_coefs = '0;
  logic [   LQ_TAPS-1:0] pending_gated = '0;
  logic [  LQ_SET_W-1:0] pending_set = '0;
  logic [LQ_COEFS_W-1:0] active_coefs = '0;
  logic [   LQ_TAPS-1:0] active_gated = '0;

  assign coef_load       = cold || apply;
  assign coef_next_coefs = cold ? cold_coefs : pending_coefs;
  assign coef_next_gated = cold ? '0 : pending_gated;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cold <= 1'b1;
    else cold <= 1'b0;
  end

  always @(posedge clk) begin
    if (coef_load) begin
      active_coefs <= coef_next_coefs;
      active_gated <= coef_next_gated;
      coef_tag     <= cold ? '0 : coef_tag + 1'b1;
      coef_set     <= cold ? cold_set : pending_set;
    end
  end

  // Row bits of the first lane group, for the toggle check on gated taps
  wire [ROW_W*LQ_TAPS*dut.GROUP-1:0] probe_rows[LQ_BOOTH_DIGITS];

  assign probe_rows[0] = dut.g_group[0].u_group.g_digit[0].ffe_rows_i2;
  assign probe_rows[1] = dut.g_group[0].u_group.g_digit[1].ffe_rows_i2;
  assign probe_rows[2] = dut.g_group[0].u_group.g_digit[2].ffe_rows_i2;
  assign probe_rows[3] = dut.g_group[0].u_group.g_digit[3].ffe_rows_i2;
  assign probe_rows[4] = dut.g_group[0].u_group.g_digit[4].ffe_rows_i2;

  // ==========================================================================
  // Random numbers (xorshift64*)
  // ==========================================================================
  longint unsigned rng_state;

  function automatic longint unsigned rand64();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand64() % 64'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return rand_range(0, 99) < percent;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  int                  model_hist   [LQ_HIST];
  int                  model_z      [  LANES];
  logic                model_valid;
  bit                  model_known;
  logic [LQ_TAG_W-1:0] model_tag;
  logic [LQ_SET_W-1:0] model_set;

  int                  errors;
  int                  checks;
  int                  sat_high;
  int                  sat_low;
  int                  sum_max;
  int                  sum_min;
  int                  gated_cycles;
  int                  prev_gated;

  function automatic int sample_of(logic [DATA_W-1:0] data, int lane);
    return int'(signed'(data[lane*LQ_ADC_W+:LQ_ADC_W]));
  endfunction

  function automatic int coef_of(logic [LQ_COEFS_W-1:0] coefs, int tap);
    return int'(signed'(coefs[tap*LQ_COEF_W+:LQ_COEF_W]));
  endfunction

  function automatic int ext_of(logic [DATA_W-1:0] data, int index);
    return (index < LQ_HIST) ? model_hist[index] : sample_of(data, index - LQ_HIST);
  endfunction

  // z for every lane of the word on the inputs now
  task automatic model_word(output int z[LANES]);
    for (int lane = 0; lane < LANES; lane++) begin
      int sum = 0;
      int quotient;
      for (int tap = 0; tap < LQ_TAPS; tap++) begin
        if (!active_gated[tap])
          sum += coef_of(active_coefs, tap) * ext_of(ing_data_i2, lane + LQ_HIST - tap);
      end
      if (sum > sum_max) sum_max = sum;
      if (sum < sum_min) sum_min = sum;
      quotient = (sum + 8) >>> 4;
      if (quotient > LQ_Z_MAX) quotient = LQ_Z_MAX;
      if (quotient < LQ_Z_MIN) quotient = LQ_Z_MIN;
      if (quotient == LQ_Z_MAX) sat_high++;
      if (quotient == LQ_Z_MIN) sat_low++;
      z[lane] = quotient;
    end
  endtask

  task automatic model_reset();
    for (int index = 0; index < LQ_HIST; index++) model_hist[index] = 0;
    model_valid = 1'b0;
    model_known = 1'b0;
  endtask

  task automatic fail(string what);
    if (errors < 12) $display("  mismatch: %s", what);
    errors++;
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  // Combinational checks, with inputs settled before the edge
  task automatic check_inputs_side();
    for (int index = 0; index < LANES + LQ_HIST; index++) begin
      int seen = int'(signed'(ffe_ext[index*LQ_ADC_W+:LQ_ADC_W]));
      checks++;
      if (seen != ext_of(ing_data_i2, index))
        fail($sformatf("ffe_ext x[%0d] = %0d, expected %0d", index, seen, ext_of(ing_data_i2, index)
             ));
    end

    for (int tap = 0; tap < LQ_TAPS; tap++) begin
      if (active_gated[tap]) begin
        gated_cycles++;
        checks++;
        if (dut.ffe_operand_i2[tap*TAP_OPS_W+:TAP_OPS_W] != '0)
          fail($sformatf("gated tap %0d has nonzero operands", tap));
        for (int digit = 0; digit < LQ_BOOTH_DIGITS; digit++) begin
          for (int position = 0; position < ROW_W; position++) begin
            logic [dut.GROUP-1:0] row;
            row = probe_rows[digit][(position*LQ_TAPS+tap)*dut.GROUP+:dut.GROUP];
            checks++;
            if (row != ((position == ROW_W - 1) ? '1 : '0))
              fail($sformatf("gated tap %0d digit %0d row bit %0d toggles", tap, digit, position));
          end
        end
      end
    end
  endtask

  // Registered outputs, after the edge
  task automatic check_outputs();
    checks++;
    if (ffe_valid_f1 !== model_valid)
      fail($sformatf("ffe_valid_f1 = %b, expected %b", ffe_valid_f1, model_valid));
    if (!model_known) return;
    for (int lane = 0; lane < LANES; lane++) begin
      int seen = int'(signed'(ffe_z_f1[lane*LQ_Z_W+:LQ_Z_W]));
      checks++;
      if (seen != model_z[lane])
        fail($sformatf("z lane %0d = %0d, expected %0d", lane, seen, model_z[lane]));
    end
    checks++;
    if (ffe_tag_f1 !== model_tag)
      fail($sformatf("ffe_tag_f1 = %0d, expected %0d", ffe_tag_f1, model_tag));
    checks++;
    if (ffe_set_f1 !== model_set) fail("ffe_set_f1 differs from the set of the last valid word");
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic logic [LQ_ADC_W-1:0] extreme_sample();
    return chance(50) ? LQ_ADC_W'(LQ_ADC_MIN) : LQ_ADC_W'(LQ_ADC_MAX);
  endfunction

  function automatic logic [LQ_COEF_W-1:0] extreme_coef();
    return chance(50) ? LQ_COEF_W'(-256) : LQ_COEF_W'(255);
  endfunction

  task automatic drive_word(int scenario, int word);
    int pattern;
    int commit_percent = (scenario == S_MIXED) ? 50 : 10;

    // Samples. The extreme patterns start at word 2, the first word that the
    // cold set no longer holds.
    pattern = (scenario == S_EXTREME) ? ((word >= 2 && word < 18) ? ((word - 2) >> 1) & 3 : 4) : 5;
    for (int lane = 0; lane < LANES; lane++) begin
      case (pattern)
        0, 1: ing_data_i2[lane*LQ_ADC_W+:LQ_ADC_W] = LQ_ADC_W'(LQ_ADC_MIN);
        2, 3: ing_data_i2[lane*LQ_ADC_W+:LQ_ADC_W] = LQ_ADC_W'(LQ_ADC_MAX);
        4: ing_data_i2[lane*LQ_ADC_W+:LQ_ADC_W] = extreme_sample();
        default:
        ing_data_i2[lane*LQ_ADC_W+:LQ_ADC_W] = LQ_ADC_W'(rand_range(LQ_ADC_MIN, LQ_ADC_MAX));
      endcase
    end

    // Sets, drawn on some words only as commits are. A set drawn now is
    // applied on the edge that ends this word, so it holds from the next word.
    apply = 1'b0;
    if (cold) begin
      if (chance(25)) draw_cold();
    end else if (word == 1 || scenario == S_EXTREME || scenario == S_BURST) begin
      draw_set(scenario, word);
    end else if (chance(commit_percent)) begin
      draw_set(scenario, word);
    end
  endtask

  // Pending set, applied on the next edge
  task automatic draw_set(int scenario, int word);
    int main_tap = rand_range(LQ_MAIN_MIN, LQ_MAIN_MAX);
    int target = word + 1;

    for (int tap = 0; tap < LQ_TAPS; tap++) begin
      logic [LQ_COEF_W-1:0] value;
      case (scenario)
        S_UNITY:
        value = (tap == main_tap) ? LQ_COEF_W'(LQ_COEF_UNITY) : LQ_COEF_W'(rand_range(-16, 16));
        S_EXTREME:
        case (((target - 2) >> 1) & 7)
          0, 3:    value = LQ_COEF_W'(-256);
          1, 2:    value = LQ_COEF_W'(255);
          default: value = extreme_coef();
        endcase
        default: value = LQ_COEF_W'(rand_range(-256, 255));
      endcase
      pending_coefs[tap*LQ_COEF_W+:LQ_COEF_W] = value;
    end

    pending_gated = '0;
    if (scenario == S_GATING || scenario == S_MIXED || scenario == S_BURST) begin
      for (int tap = 0; tap < LQ_TAPS; tap++) pending_gated[tap] = chance(30);
      // The active set carries zero for a gated tap, but the FFE must not rely on it
      for (int tap = 0; tap < LQ_TAPS; tap++)
      if (pending_gated[tap] && chance(50)) pending_coefs[tap*LQ_COEF_W+:LQ_COEF_W] = '0;
    end

    for (int index = 0; index < LQ_SET_W; index++) pending_set[index] = rand64() % 2 == 1;
    pending_set[LQ_SET_TAG_LSB+:LQ_TAG_W] = coef_tag + 1'b1;
    apply                                 = 1'b1;
  endtask

  // Cold set with the main tap at unity, for the next reset
  task automatic draw_cold();
    int main_tap = rand_range(LQ_MAIN_MIN, LQ_MAIN_MAX);
    cold_coefs                                = '0;
    cold_coefs[main_tap*LQ_COEF_W+:LQ_COEF_W] = LQ_COEF_W'(LQ_COEF_UNITY);
    for (int index = 0; index < LQ_SET_W; index++) cold_set[index] = rand64() % 2 == 1;
    cold_set[LQ_SET_TAG_LSB+:LQ_TAG_W] = '0;
  endtask

  task automatic run_test(int seed_index, int scenario);
    int valid_percent;
    int reset_percent;
    int errors_before = errors;
    int since_release = 0;
    int after_reset = 0;
    int after_commit = 0;
    int back_to_back = 0;
    bit applied = 1'b0;
    bit applied_before = 1'b0;

    rng_state    = SEEDS[seed_index] ^ (64'(scenario) << 40);
    sat_high     = 0;
    sat_low      = 0;
    sum_max      = 0;
    sum_min      = 0;
    gated_cycles = 0;

    case (scenario)
      S_GAPS:           valid_percent = 40;
      S_RESET, S_MIXED: valid_percent = 75;
      S_BURST:          valid_percent = 90;
      default:          valid_percent = 100;
    endcase
    reset_percent = (scenario == S_RESET || scenario == S_MIXED || scenario == S_BURST) ? 3 : 0;

    // Reset between tests
    @(negedge clk);
    apply = 1'b0;
    draw_cold();
    rst_n = 1'b0;
    model_reset();
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int word = 0; word < WORDS; word++) begin
      int                  next_z    [LANES];
      bit                  valid;
      bit                  reset_now;
      logic [LQ_TAG_W-1:0] word_tag;
      logic [LQ_SET_W-1:0] word_set;

      valid     = chance(valid_percent);
      reset_now = chance(reset_percent);

      drive_word(scenario, word);
      ing_valid_i2 = valid;
      #1;
      check_inputs_side();
      if (valid) model_word(next_z);
      word_tag = coef_tag;
      word_set = coef_set;

      // Words whose set came with a reset or a commit on the edges just before
      if (valid && since_release < 3) after_reset++;
      if (valid && applied) after_commit++;
      if (valid && applied && applied_before) back_to_back++;
      since_release++;
      applied_before = applied;
      applied        = apply;

      if (reset_now) begin
        // Asynchronous reset in the low phase, held for one to three edges,
        // with a new cold set
        #2;
        apply = 1'b0;
        draw_cold();
        rst_n = 1'b0;
        model_reset();
        #1;
        check_outputs();
        repeat (rand_range(1, 3)) @(negedge clk);
        rst_n          = 1'b1;
        since_release  = 0;
        applied        = 1'b0;
        applied_before = 1'b0;
        continue;
      end

      @(posedge clk);
      model_valid = valid;
      if (valid) begin
        for (int index = 0; index < LQ_HIST; index++)
        model_hist[index] = sample_of(ing_data_i2, LANES - LQ_HIST + index);
        model_z     = next_z;
        model_tag   = word_tag;
        model_set   = word_set;
        model_known = 1'b1;
      end

      @(negedge clk);
      check_outputs();
    end
    ing_valid_i2 = 1'b0;

    // Coverage that the scenario exists for
    if (scenario == S_EXTREME) begin
      if (sum_max != 15 * 256 * 64 || sum_min != -15 * 255 * 64 || sat_high == 0 || sat_low == 0)
        fail($sformatf(
             "extremes not reached: sum %0d..%0d, z saturated %0d high %0d low",
             sum_min,
             sum_max,
             sat_high,
             sat_low
             ));
    end
    if ((scenario == S_GATING || scenario == S_MIXED || scenario == S_BURST) && gated_cycles == 0)
      fail("no gated tap seen");
    if (reset_percent != 0 && after_reset == 0)
      fail("no valid word in the first cycles after a reset");
    if (after_commit == 0) fail("no valid word right after a commit");
    if (scenario == S_BURST && back_to_back == 0) fail("no commits on consecutive words");

    $display("%s seed %0d scenario %0d: %0d errors", (errors == errors_before) ? "PASS" : "FAIL",
             seed_index, scenario, errors - errors_before);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int passed;
    int failed;

    passed = 0;
    failed = 0;

    errors = 0;
    checks = 0;
    model_reset();
    $display("FFE unit testbench, LANES = %0d, lane group %0d", LANES, dut.GROUP);

    for (int seed_index = 0; seed_index < SEED_COUNT; seed_index++) begin
      for (int scenario = 0; scenario < SCENARIOS; scenario++) begin
        int errors_before;
        errors_before = errors;
        run_test(seed_index, scenario);
        if (errors == errors_before) passed++;
        else failed++;
      end
    end

    $display("%0d checks", checks);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule

bind lq_ffe lq_ffe_sva #(
    .LANES(LANES)
) u_ffe_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .ing_valid_i2    (ing_valid_i2),
    .coef_load       (coef_load),
    .coef_next_coefs (coef_next_coefs),
    .coef_next_gated (coef_next_gated),
    .ffe_one_i2      (ffe_one_i2),
    .ffe_two_i2      (ffe_two_i2),
    .ffe_neg_i2      (ffe_neg_i2),
    .ffe_fix_sum_i2  (ffe_fix_sum_i2),
    .ffe_fix_carry_i2(ffe_fix_carry_i2),
    .ffe_enable_i2   (ffe_enable_i2),
    .ffe_operand_i2  (ffe_operand_i2),
    .ffe_hist_f1     (ffe_hist_f1),
    .ffe_valid_f1    (ffe_valid_f1),
    .ffe_z_f1        (ffe_z_f1)
);
