# ============================================================================
# config.mk : layout settings for the equalizer and Lorca-SD
# ============================================================================

LQ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM             = asap7
export DESIGN_NAME         ?= lq_eq_ffe
export LANES               ?= 20

export VERILOG_FILES        = $(addprefix $(LQ_ROOT)/,$(filter-out +incdir+%,$(file < $(LQ_ROOT)/rtl/$(DESIGN_NAME).f)))
export VERILOG_INCLUDE_DIRS = $(LQ_ROOT)/rtl/include

# Lorca-SD takes its block size and adaptation lanes as well
ifeq ($(DESIGN_NAME),lq_sd)
export BLOCK               ?= 32
export ADAPT_LANES         ?= 8
export VERILOG_TOP_PARAMS   = LANES $(LANES) BLOCK $(BLOCK) ADAPT_LANES $(ADAPT_LANES)
export SDC_FILE             = $(LQ_ROOT)/syn/lq_sd.sdc
else
export VERILOG_TOP_PARAMS   = LANES $(LANES)
export SDC_FILE             = $(LQ_ROOT)/syn/lq_eq.sdc
endif

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# ----------------------------------------------------------------------------
# Repair
# ----------------------------------------------------------------------------
# Repair neither swaps pins nor clones gates, which keeps the routed netlist
# close to the synthesized one for the equivalence proof. Setup keeps over
# 150 ps to spare at the slow corner without them, on every top.
export SKIP_PIN_SWAP     = 1
export SKIP_GATE_CLONING = 1

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(LQ_ROOT)/syn/pnr/signoff.tcl
