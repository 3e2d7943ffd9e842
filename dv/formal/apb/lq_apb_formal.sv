// ============================================================================
// lq_apb_formal.sv : APB ready, reset and refusal proof harness
// ============================================================================
module lq_apb_formal #(
    parameter integer DFE = 1
) (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    coef_pending,
    ing_cal_busy,
    ctl_run_a,
    ctl_run_t
);

  `include "lq_defs.vh"
  `include "lq_regmap.vh"

  // verilog_format: off
  localparam integer LANES     = 20;
  localparam integer TRIM_REGS = LQ_SUBADC / 4;
  localparam integer RAIL_W    = 2;

  // Addresses of the datapath-owned registers, from the register map
  localparam [11:0] ADDR_CTRL          = 12'h008;
  localparam [11:0] ADDR_CMD           = 12'h00C;
  localparam [11:0] ADDR_TRIM0         = 12'h040;
  localparam [11:0] ADDR_TRIM3         = 12'h04C;
  localparam [11:0] ADDR_SHADOW_C0     = 12'h100;
  localparam [11:0] ADDR_SHADOW_T2     = 12'h14C;
  localparam [11:0] ADDR_PHASE_CODE    = 12'h28C;
  localparam [11:0] ADDR_TIMING_STATUS = 12'h290;
  localparam [31:0] COMMAND_BITS       = 32'h0000_003F;
  // verilog_format: on

  input clk;
  input rst_n;
  input [LQ_ADDR_W-1:0] paddr;
  input psel;
  input penable;
  input pwrite;
  input [LQ_DATA_W-1:0] pwdata;
  input coef_pending;
  input ing_cal_busy;
  input ctl_run_a;
  input ctl_run_t;

  // ==========================================================================
  // Design under proof
  // ==========================================================================
  // The resets are built as in the core. Datapath inputs that only carry
  // read data are left open and are free in the proof.
  wire core_rst_n;
  wire core_dp_rst_n;
  wire reg_ctrl_dp_reset;
  wire reg_ctrl_dp_reset_next;

  lq_reset_sync u_reset_sync (
      .clk       (clk),
      .arst_n    (rst_n),
      .srst      (reg_ctrl_dp_reset),
      .srst_next (reg_ctrl_dp_reset_next),
      .rst_n     (core_rst_n),
      .soft_rst_n(core_dp_rst_n)
  );

  wire [LQ_DATA_W-1:0] prdata;
  wire                 pready;
  wire                 pslverr;
  wire [TRIM_REGS-1:0] reg_trim_wr;
  wire                 reg_sat_clear;
  wire                 reg_cal_start;
  wire                 reg_shadow_wr;
  wire                 reg_commit;
  wire                 reg_gate_clear;
  wire                 reg_prbs_clear;
  wire                 reg_seq_start;
  wire                 reg_phase_wr;
  wire [   RAIL_W-1:0] reg_rail_clear;
  wire                 reg_prbs_lo_read;
  wire                 cfg_seq_en;

  wire [LQ_ADDR_W-1:0] bus_addr;
  wire [LQ_DATA_W-1:0] bus_wdata;
  wire                 bus_write;
  wire                 bus_read;
  wire                 bus_dp_reset;
  wire                 blk_adapt_hit;
  wire                 blk_adapt_error;
  wire [LQ_DATA_W-1:0] blk_adapt_rdata;
  wire                 blk_mon_hit;
  wire                 blk_mon_error;
  wire [LQ_DATA_W-1:0] blk_mon_rdata;

  lq_regs #(
      .LANES(LANES),
      .DFE  (DFE)
  ) u_regs (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .reg_ctrl_dp_reset(reg_ctrl_dp_reset),
      .reg_ctrl_dp_reset_next(reg_ctrl_dp_reset_next),
      .dp_rst_active    (~core_dp_rst_n),
      .reg_trim_wr      (reg_trim_wr),
      .reg_sat_clear    (reg_sat_clear),
      .reg_cal_start    (reg_cal_start),
      .ing_cal_busy     (ing_cal_busy),
      .reg_shadow_wr    (reg_shadow_wr),
      .reg_commit       (reg_commit),
      .reg_gate_clear   (reg_gate_clear),
      .coef_pending     (coef_pending),
      .reg_prbs_clear   (reg_prbs_clear),
      .reg_seq_start    (reg_seq_start),
      .cfg_seq_en       (cfg_seq_en),
      .ctl_run_a        (ctl_run_a),
      .ctl_run_t        (ctl_run_t),
      .bus_addr         (bus_addr),
      .bus_wdata        (bus_wdata),
      .bus_write        (bus_write),
      .bus_read         (bus_read),
      .bus_dp_reset     (bus_dp_reset),
      .blk_adapt_hit    (blk_adapt_hit),
      .blk_adapt_error  (blk_adapt_error),
      .blk_adapt_rdata  (blk_adapt_rdata),
      .blk_mon_hit      (blk_mon_hit),
      .blk_mon_error    (blk_mon_error),
      .blk_mon_rdata    (blk_mon_rdata)
  );

  lq_regs_adapt u_regs_adapt (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .bus_addr      (bus_addr),
      .bus_wdata     (bus_wdata),
      .bus_write     (bus_write),
      .bus_read      (bus_read),
      .bus_dp_reset  (bus_dp_reset),
      .blk_hit       (blk_adapt_hit),
      .blk_error     (blk_adapt_error),
      .blk_rdata     (blk_adapt_rdata),
      .reg_phase_wr  (reg_phase_wr),
      .reg_rail_clear(reg_rail_clear),
      .ctl_run_t     (ctl_run_t)
  );

  lq_regs_mon #(
      .DFE(DFE)
  ) u_regs_mon (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .bus_addr        (bus_addr),
      .bus_wdata       (bus_wdata),
      .bus_write       (bus_write),
      .bus_read        (bus_read),
      .blk_hit         (blk_mon_hit),
      .blk_error       (blk_mon_error),
      .blk_rdata       (blk_mon_rdata),
      .cfg_seq_en      (cfg_seq_en),
      .reg_prbs_lo_read(reg_prbs_lo_read)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // APB3 master: a setup cycle, then an access phase held with its address,
  // direction and data until pready
  reg                 was_setup;
  reg                 was_waiting;
  reg [LQ_ADDR_W-1:0] addr_last;
  reg                 write_last;
  reg [LQ_DATA_W-1:0] wdata_last;

  always @(posedge clk) begin
    was_setup   <= psel && !penable;
    was_waiting <= psel && penable && !pready;
    addr_last   <= paddr;
    write_last  <= pwrite;
    wdata_last  <= pwdata;
  end

  always @* begin
    if (!started) assume (!rst_n);
    if (penable) assume (psel);
    if (started && (was_setup || was_waiting)) begin
      assume (psel && penable);
      assume (paddr == addr_last && pwrite == write_last && pwdata == wdata_last);
    end
    if (started && !was_setup && !was_waiting) assume (!penable);
  end

  // ==========================================================================
  // Reference resets
  // ==========================================================================
  // The block leaves rst_n at the second edge after its release. CTRL.DP_RESET
  // written 1 in cycle c resets the datapath from c + 1, and written 0 in
  // cycle c releases it from c + 3.
  reg  [1:0] edges;
  reg        ctrl;
  reg        ctrl_1;
  reg        ctrl_2;

  wire       ref_ready = rst_n && edges == 2'd2;
  wire       access = psel && penable && pready;
  wire       write = access && pwrite;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges  <= 2'd0;
      ctrl   <= 1'b0;
      ctrl_1 <= 1'b0;
      ctrl_2 <= 1'b0;
    end else begin
      if (edges != 2'd2) edges <= edges + 1'b1;
      if (write && paddr == ADDR_CTRL) ctrl <= pwdata[0];
      ctrl_1 <= ctrl;
      ctrl_2 <= ctrl_1;
    end
  end

  wire ref_dp_reset = !ref_ready || ctrl || ctrl_1 || ctrl_2;

  // Registers owned by the datapath, and CMD with a command bit
  wire dp_owned = (paddr >= ADDR_TRIM0 && paddr <= ADDR_TRIM3 && paddr[1:0] == 2'b00) ||
      (paddr >= ADDR_SHADOW_C0 && paddr <= ADDR_SHADOW_T2 && paddr[1:0] == 2'b00) ||
      paddr == ADDR_PHASE_CODE || paddr == ADDR_TIMING_STATUS ||
      (paddr == ADDR_CMD && (pwdata & COMMAND_BITS) != 32'd0);

  wire any_strobe = (|reg_trim_wr) || reg_sat_clear || reg_cal_start || reg_shadow_wr ||
      reg_commit || reg_gate_clear || reg_prbs_clear || reg_seq_start || reg_phase_wr ||
      (|reg_rail_clear);

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @* begin
    if (started) begin
      // Ready outside reset only, so every access phase outside reset is the
      // single access cycle of its transfer
      assert (pready == ref_ready);
      if (psel && penable && ref_ready) assert (pready);

      // Nothing is accepted or answered while the register file is in reset
      if (!ref_ready) begin
        assert (!pslverr);
        assert (!any_strobe && !reg_prbs_lo_read && !bus_write && !bus_read);
      end

      // STATUS.DP_RESET follows the soft reset timing
      assert (u_regs.dp_rst_active == ref_dp_reset);

      // Datapath-owned writes are refused in the soft reset, CTRL never
      if (write && dp_owned && ref_dp_reset) begin
        assert (pslverr);
        assert (!any_strobe);
      end
      if (write && paddr == ADDR_CTRL) assert (!pslverr);

      // Lemma for the induction
      assert (u_reset_sync.sync_meta == (edges != 2'd0));
      assert (u_reset_sync.sync_out == (edges == 2'd2));
      assert (u_regs.ctrl_dp_reset == ctrl);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  reg waited;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) waited <= 1'b0;
    else waited <= waited || (psel && penable && !pready);
  end

  always @* begin
    cover (started && waited && access && rst_n);
    cover (started && write && dp_owned && ref_dp_reset && ref_ready && paddr == ADDR_PHASE_CODE);
    cover (started && write && paddr == ADDR_CTRL && !pwdata[0] && ctrl);
  end

endmodule
