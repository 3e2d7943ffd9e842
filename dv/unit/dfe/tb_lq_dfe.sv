// ============================================================================
// tb_lq_dfe.sv : DFE unit testbench against a serial recursion
// ============================================================================
module tb_lq_dfe #(
    parameter int LANES = 160,
    parameter int WORDS = 4000
);

  `include "lq_defs.vh"

  import "DPI-C" function void tb_report(
    input int passed,
    input int failed
  );

  // verilog_format: off
  localparam int STEP    = LANES / LQ_ADAPT_LANES;
  localparam int SEL_W   = (STEP > 1) ? $clog2(STEP) : 1;
  localparam int LANE_W  = $clog2(LANES);
  localparam int PICK_N  = LQ_ADAPT_LANES + 1;
  localparam int Z_W     = LANES * LQ_Z_W;
  localparam int DEC_W   = LANES * LQ_SYM_W;
  localparam int YHAT_W  = PICK_N * LQ_YHAT_W;
  localparam int LATENCY = 4;

  // Stimulus phases
  localparam int PH_REAL   = 0;
  localparam int PH_WILD   = 1;
  localparam int PH_CYCLE  = 2;
  localparam int PH_FLIP   = 3;
  localparam int PH_RESET  = 4;
  // verilog_format: on

  logic                clk = 1'b0;
  logic                rst_n = 1'b1;
  logic                ffe_valid_f1 = 1'b0;
  logic [     Z_W-1:0] ffe_z_f1 = '0;
  logic [LQ_TAG_W-1:0] ffe_tag_f1 = '0;
  logic [LQ_SET_W-1:0] ffe_set_f1 = '0;
  logic [   SEL_W-1:0] adp_sel_f1 = '0;
  logic [  LANE_W-1:0] mon_lane_f1 = '0;
  logic                dfe_valid_d4;
  logic [   DEC_W-1:0] dfe_dec_d4;
  logic [LQ_TAG_W-1:0] dfe_tag_d4;
  logic [  YHAT_W-1:0] dfe_yhat_d4;
  logic [LQ_SYM_W-1:0] dfe_prev_d4;

  lq_dfe #(
      .LANES(LANES)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ffe_valid_f1(ffe_valid_f1),
      .ffe_z_f1    (ffe_z_f1),
      .ffe_tag_f1  (ffe_tag_f1),
      .ffe_set_f1  (ffe_set_f1),
      .adp_sel_f1  (adp_sel_f1),
      .mon_lane_f1 (mon_lane_f1),
      .dfe_valid_d4(dfe_valid_d4),
      .dfe_dec_d4  (dfe_dec_d4),
      .dfe_tag_d4  (dfe_tag_d4),
      .dfe_yhat_d4 (dfe_yhat_d4),
      .dfe_prev_d4 (dfe_prev_d4)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Random helpers
  // ---------------------------------------------------------------------------
  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic int clip(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // ceil(h1 * A) in z LSB
  localparam int H1_SCALE = 1 << LQ_H1_FRAC;

  function automatic int h1_ceil(int h1, int amplitude);
    int product;
    product = h1 * amplitude;
    return (product >= 0) ? (product + H1_SCALE - 1) / H1_SCALE : -((-product) / H1_SCALE);
  endfunction

  // ---------------------------------------------------------------------------
  // Coefficient set of the current words
  // ---------------------------------------------------------------------------
  int set_h1;
  int set_thr [ LQ_THR_N];
  int set_adj [LQ_LEVELS] [LQ_THR_N];
  int set_tag;

  function automatic void real_set(int h1_limit);
    int centre;
    centre     = rand_range(-60, 60);
    set_thr[1] = centre;
    set_thr[0] = clip(centre - rand_range(20, 260), LQ_Z_MIN, LQ_Z_MAX);
    set_thr[2] = clip(centre + rand_range(20, 260), LQ_Z_MIN, LQ_Z_MAX);
    set_h1     = rand_range(-H1_SCALE * h1_limit, H1_SCALE * h1_limit - 1);
    for (int s = 0; s < LQ_LEVELS; s++) begin
      for (int j = 0; j < LQ_THR_N; j++) begin
        set_adj[s][j] = set_thr[j] + h1_ceil(set_h1, 2 * s - 3);
      end
    end
  endfunction

  // Unsorted thresholds over the whole 12-bit range
  function automatic void wild_set();
    set_h1 = rand_range(-(1 << (LQ_H1_W - 1)), (1 << (LQ_H1_W - 1)) - 1);
    for (int j = 0; j < LQ_THR_N; j++) begin
      set_thr[j] = rand_range(LQ_Z_MIN, LQ_Z_MAX);
    end
    for (int s = 0; s < LQ_LEVELS; s++) begin
      for (int j = 0; j < LQ_THR_N; j++) begin
        set_adj[s][j] = ($urandom_range(3) == 0) ? rand_range(-2048, 2047) : rand_range(-600, 600);
      end
    end
  endfunction

  // Level map 0 -> 1 -> 2 -> 0 (and 3 -> 0) for z = 0, so every lane depends on the carry
  function automatic void cycle_set();
    set_h1 = rand_range(-(1 << (LQ_H1_W - 1)), (1 << (LQ_H1_W - 1)) - 1);
    for (int j = 0; j < LQ_THR_N; j++) begin
      set_thr[j] = 0;
    end
    for (int j = 0; j < LQ_THR_N; j++) begin
      set_adj[0][j] = (j < 1) ? -10 : 10;
      set_adj[1][j] = (j < 2) ? -10 : 10;
      set_adj[2][j] = 10;
      set_adj[3][j] = 10;
    end
  endfunction

  function automatic void flip_set();
    set_h1     = 40 * H1_SCALE + 1;
    set_thr[0] = -100;
    set_thr[1] = 0;
    set_thr[2] = 100;
    for (int s = 0; s < LQ_LEVELS; s++) begin
      for (int j = 0; j < LQ_THR_N; j++) begin
        set_adj[s][j] = set_thr[j] + h1_ceil(set_h1, 2 * s - 3);
      end
    end
  endfunction

  function automatic logic [LQ_SET_W-1:0] pack_set();
    logic [LQ_SET_W-1:0] bundle;
    bundle = '0;
    for (int s = 0; s < LQ_LEVELS; s++) begin
      for (int j = 0; j < LQ_THR_N; j++) begin
        bundle[LQ_SET_ADJ_LSB+(LQ_THR_N*s+j)*LQ_ADJ_W+:LQ_ADJ_W] = LQ_ADJ_W'(set_adj[s][j]);
      end
    end
    for (int j = 0; j < LQ_THR_N; j++) begin
      bundle[LQ_SET_THR_LSB+j*LQ_THR_W+:LQ_THR_W] = LQ_THR_W'(set_thr[j]);
    end
    bundle[LQ_SET_OFF_LSB+LQ_OFF_UP_ONCE*LQ_ADJ_W+:LQ_ADJ_W] = LQ_ADJ_W'(h1_ceil(set_h1, 1));
    bundle[LQ_SET_OFF_LSB+LQ_OFF_DOWN_ONCE*LQ_ADJ_W+:LQ_ADJ_W] = LQ_ADJ_W'(-h1_ceil(set_h1, -1));
    bundle[LQ_SET_OFF_LSB+LQ_OFF_UP_THRICE*LQ_ADJ_W+:LQ_ADJ_W] = LQ_ADJ_W'(h1_ceil(set_h1, 3));
    bundle[LQ_SET_OFF_LSB+LQ_OFF_DOWN_THRICE*LQ_ADJ_W+:LQ_ADJ_W] = LQ_ADJ_W'(-h1_ceil(set_h1, -3));
    bundle[LQ_SET_H1_LSB+:LQ_H1_W] = LQ_H1_W'(set_h1);
    bundle[LQ_SET_TAG_LSB+:LQ_TAG_W] = LQ_TAG_W'(set_tag);
    return bundle;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus of one word
  // ---------------------------------------------------------------------------
  int   phase = PH_REAL;
  int   ref_carry = 0;
  int   valid_percent = 100;
  int   set_percent = 100;
  int   word_count = 0;
  logic word_directed = 1'b0;

  function automatic logic [Z_W-1:0] make_z();
    logic [Z_W-1:0] lanes;
    int             z;
    for (int n = 0; n < LANES; n++) begin
      case (phase)
        PH_CYCLE: z = 0;
        PH_FLIP: begin
          // Swap chain 1 <-> 2, a lane at 3, then a last lane that flips the carry
          if (n == LANES - 1) begin
            z = (ref_carry == 2) ? -70 : 130;
          end else if (n == LANES - 2) begin
            z = 500;
          end else begin
            z = 30;
          end
        end
        PH_WILD:  z = rand_range(LQ_Z_MIN, LQ_Z_MAX);
        default: begin
          case ($urandom_range(
              15
          ))
            0:       z = LQ_Z_MIN;
            1:       z = LQ_Z_MAX;
            2:       z = clip(set_adj[$urandom_range(3)][$urandom_range(2)], LQ_Z_MIN, LQ_Z_MAX);
            3:       z = rand_range(LQ_Z_MIN, LQ_Z_MAX);
            default: z = rand_range(-400, 400);
          endcase
        end
      endcase
      lanes[n*LQ_Z_W+:LQ_Z_W] = LQ_Z_W'(z);
    end
    return lanes;
  endfunction

  function automatic void new_set();
    case (phase)
      PH_CYCLE: cycle_set();
      PH_FLIP:  flip_set();
      PH_WILD:  wild_set();
      default:  real_set(($urandom_range(3) == 0) ? 256 : 100);
    endcase
    set_tag = (set_tag + 1) % 4;
  endfunction

  // ---------------------------------------------------------------------------
  // Serial recursion and scoreboard
  // ---------------------------------------------------------------------------
  int                  carry_before;
  logic   [ DEC_W-1:0] exp_dec_q    [$];
  logic   [YHAT_W-1:0] exp_yhat_q   [$];
  int                  exp_prev_q   [$];
  int                  exp_tag_q    [$];
  longint              exp_cycle_q  [$];
  longint              cycle = 0;
  int                  passed = 0;
  int                  failed = 0;
  int                  reported = 0;

  function automatic void fail(string what);
    failed++;
    if (reported < 10) begin
      $display("FAIL cycle %0d LANES %0d: %s", cycle, LANES, what);
      reported++;
    end
  endfunction

  function automatic void expect_word(logic [Z_W-1:0] lanes, logic [LQ_SET_W-1:0] bundle, int sel,
                                      int mon, int tag);
    int                level;
    int                count;
    int                lane;
    int                h1;
    int                z         [LANES];
    int                prev_level[LANES];
    logic [ DEC_W-1:0] dec;
    logic [YHAT_W-1:0] yhat;
    h1    = $signed(bundle[LQ_SET_H1_LSB+:LQ_H1_W]);
    level = ref_carry;
    for (int n = 0; n < LANES; n++) begin
      z[n]          = $signed(lanes[n*LQ_Z_W+:LQ_Z_W]);
      prev_level[n] = level;
      count         = 0;
      for (int j = 0; j < LQ_THR_N; j++) begin
        if (z[n] >= $signed(bundle[LQ_SET_ADJ_LSB+(LQ_THR_N*level+j)*LQ_ADJ_W+:LQ_ADJ_W])) begin
          count++;
        end
      end
      level                     = count;
      dec[n*LQ_SYM_W+:LQ_SYM_W] = LQ_SYM_W'(level);
    end
    for (int k = 0; k < PICK_N; k++) begin
      lane                         = (k < LQ_ADAPT_LANES) ? sel + k * STEP : mon;
      yhat[k*LQ_YHAT_W+:LQ_YHAT_W] = LQ_YHAT_W'((H1_SCALE * z[lane] - h1 * (2 * prev_level[lane] - 3)) >>> LQ_H1_FRAC);
    end
    exp_dec_q.push_back(dec);
    exp_yhat_q.push_back(yhat);
    exp_prev_q.push_back(ref_carry);
    exp_tag_q.push_back(tag);
    exp_cycle_q.push_back(cycle);
    ref_carry = level;
  endfunction

  function automatic void check_output();
    if (exp_cycle_q.size() != 0 && exp_cycle_q[0] + LATENCY < cycle) begin
      fail("word lost");
      void'(exp_dec_q.pop_front());
      void'(exp_yhat_q.pop_front());
      void'(exp_prev_q.pop_front());
      void'(exp_tag_q.pop_front());
      void'(exp_cycle_q.pop_front());
    end
    if (!dfe_valid_d4) begin
      return;
    end
    if (exp_cycle_q.size() == 0) begin
      fail("valid word that was never sent");
      return;
    end
    if (exp_cycle_q[0] + LATENCY != cycle) begin
      fail($sformatf("latency %0d", cycle - exp_cycle_q[0]));
    end else if (dfe_dec_d4 !== exp_dec_q[0]) begin
      fail($sformatf("decisions %h, expected %h", dfe_dec_d4, exp_dec_q[0]));
    end else if (int'(dfe_prev_d4) != exp_prev_q[0]) begin
      fail($sformatf("carry used %0d, expected %0d", dfe_prev_d4, exp_prev_q[0]));
    end else if (int'(dfe_tag_d4) != exp_tag_q[0]) begin
      fail($sformatf("tag %0d, expected %0d", dfe_tag_d4, exp_tag_q[0]));
    end else if (dfe_yhat_d4 !== exp_yhat_q[0]) begin
      fail($sformatf("y_hat %h, expected %h", dfe_yhat_d4, exp_yhat_q[0]));
    end else begin
      passed++;
    end
    void'(exp_dec_q.pop_front());
    void'(exp_yhat_q.pop_front());
    void'(exp_prev_q.pop_front());
    void'(exp_tag_q.pop_front());
    void'(exp_cycle_q.pop_front());
  endfunction

  function automatic void flush();
    exp_dec_q.delete();
    exp_yhat_q.delete();
    exp_prev_q.delete();
    exp_tag_q.delete();
    exp_cycle_q.delete();
    ref_carry = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Clocked driver and checker
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      flush();
      if (dfe_valid_d4) begin
        fail("valid in reset");
      end
    end else begin
      check_output();
      if (ffe_valid_f1) begin
        carry_before = ref_carry;
        expect_word(ffe_z_f1, ffe_set_f1, int'(adp_sel_f1), int'(mon_lane_f1), int'(ffe_tag_f1));
        word_count++;
        if (word_directed && ref_carry == carry_before) begin
          fail("directed word kept its carry");
        end
      end
    end

    if ($urandom_range(99) < valid_percent) begin
      if ($urandom_range(99) < set_percent) begin
        new_set();
      end
      ffe_valid_f1  <= 1'b1;
      word_directed <= (phase == PH_CYCLE || phase == PH_FLIP);
      ffe_z_f1      <= make_z();
      ffe_set_f1    <= pack_set();
      ffe_tag_f1    <= LQ_TAG_W'(set_tag);
      adp_sel_f1    <= SEL_W'($urandom_range(STEP > 1 ? STEP - 1 : 1));
      mon_lane_f1   <= LANE_W'($urandom_range(LANES - 1));
    end else begin
      // Idle cycles carry garbage that must not reach the decisions
      ffe_valid_f1 <= 1'b0;
      ffe_z_f1     <= make_z();
      ffe_set_f1   <= {LQ_SET_W{1'b1}} ^ pack_set();
      ffe_tag_f1   <= LQ_TAG_W'($urandom_range(3));
    end
  end

  // Resets under traffic, asserted and released between clock edges
  int reset_left = 0;

  always @(negedge clk) begin
    if (reset_left > 0) begin
      reset_left--;
      rst_n <= (reset_left == 0);
    end else if (phase == PH_RESET && $urandom_range(99) < 3) begin
      reset_left = rand_range(1, 4);
      rst_n <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic run_phase(int which, int words, int valid_pct, int set_pct);
    @(negedge clk);
    phase         = which;
    valid_percent = valid_pct;
    set_percent   = set_pct;
    word_count    = 0;
    while (word_count < words) begin
      @(negedge clk);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    real_set(100);
    set_tag = 0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_phase(PH_REAL, WORDS, 100, 100);
    run_phase(PH_REAL, WORDS, 60, 30);
    run_phase(PH_WILD, WORDS, 100, 100);
    run_phase(PH_WILD, WORDS / 2, 20, 100);
    run_phase(PH_CYCLE, 60, 100, 100);
    run_phase(PH_CYCLE, 60, 40, 100);
    run_phase(PH_FLIP, 60, 100, 100);
    run_phase(PH_FLIP, 60, 50, 0);
    run_phase(PH_RESET, WORDS, 70, 100);

    // Drain
    @(negedge clk);
    phase         = PH_REAL;
    valid_percent = 0;
    repeat (LATENCY + 2) @(negedge clk);
    if (exp_cycle_q.size() != 0) begin
      fail("words left in flight");
    end
    $display("tb_lq_dfe LANES=%0d seed=%0d", LANES, seed);
    tb_report(passed, failed);
    $finish;
  end

endmodule

// Same binding as the design's checker list
bind lq_dfe lq_dfe_sva #(
    .LANES(LANES)
) u_dfe_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ffe_valid_f1  (ffe_valid_f1),
    .ffe_z_f1      (ffe_z_f1),
    .ffe_tag_f1    (ffe_tag_f1),
    .ffe_set_f1    (ffe_set_f1),
    .adp_sel_f1    (adp_sel_f1),
    .mon_lane_f1   (mon_lane_f1),
    .dfe_valid_d4  (dfe_valid_d4),
    .dfe_dec_d4    (dfe_dec_d4),
    .dfe_tag_d4    (dfe_tag_d4),
    .dfe_yhat_d4   (dfe_yhat_d4),
    .dfe_prev_d4   (dfe_prev_d4),
    .dfe_carry_d4  (dfe_carry_d4),
    .dfe_set_tag_d4(dfe_set_tag_d4)
);
