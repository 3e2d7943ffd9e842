// ============================================================================
// lq_adapt_ring.v : capture ring of the update-word windows
// ============================================================================

module lq_adapt_ring (
    clk,
    adp_write_i2,
    adp_rot_i2,
    adp_slot_i2,
    ffe_ext,
    adp_slot_e1,
    adp_window_e1
);

  parameter integer LANES = 160;
  parameter integer SLOTS = 6;

  /* verilator lint_off UNUSEDPARAM */
  `include "lq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam integer STRIDE   = LANES / LQ_ADAPT_LANES;
  localparam integer SEL_W    = (STRIDE > 1) ? $clog2(STRIDE) : 1;
  localparam integer SLOT_W   = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam integer EXT_W    = (LANES + LQ_HIST) * LQ_ADC_W;
  localparam integer WINDOW_W = LQ_TAPS * LQ_ADC_W;
  localparam integer ENTRY_W  = LQ_ADAPT_LANES * WINDOW_W;
  // verilog_format: on

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;

  input wire adp_write_i2;
  input wire [SEL_W-1:0] adp_rot_i2;
  input wire [SLOT_W-1:0] adp_slot_i2;
  input wire [EXT_W-1:0] ffe_ext;

  input wire [SLOT_W-1:0] adp_slot_e1;
  output reg [ENTRY_W-1:0] adp_window_e1;

  // ==========================================================================
  // Window pick
  // ==========================================================================
  // Window j holds x[n .. n + 14] of lane n = r + j * STRIDE, oldest sample
  // first, so tap i of the window is sample 14 - i.
  reg     [ENTRY_W-1:0] adp_pick_i2;
  integer               pick;
  integer               offset;

  always @(*) begin
    adp_pick_i2 = {ENTRY_W{1'b0}};
    for (pick = 0; pick < LQ_ADAPT_LANES; pick = pick + 1) begin
      for (offset = 0; offset < STRIDE; offset = offset + 1) begin
        if (adp_rot_i2 == offset[SEL_W-1:0]) begin
          adp_pick_i2[pick*WINDOW_W+:WINDOW_W] = ffe_ext[(offset+pick*STRIDE)*LQ_ADC_W+:WINDOW_W];
        end
      end
    end
  end

  // ==========================================================================
  // Slots
  // ==========================================================================
  // One register bank per slot with its own enable. The banks are never
  // shifted, and they are kept as separate registers rather than an array so
  // that synthesis does not map them to a memory.
  reg [SLOTS*ENTRY_W-1:0] adp_ring;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [SLOT_W-1:0] SLOT_ID = slot;

      always @(posedge clk) begin
        if (adp_write_i2 && (adp_slot_i2 == SLOT_ID)) begin
          adp_ring[slot*ENTRY_W+:ENTRY_W] <= adp_pick_i2;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Read
  // ==========================================================================
  integer entry;

  always @(*) begin
    adp_window_e1 = {ENTRY_W{1'b0}};
    for (entry = 0; entry < SLOTS; entry = entry + 1) begin
      if (adp_slot_e1 == entry[SLOT_W-1:0]) begin
        adp_window_e1 = adp_ring[entry*ENTRY_W+:ENTRY_W];
      end
    end
  end

endmodule
