# ============================================================================
# dfe.mk : DFE unit testbench build and run
# ============================================================================

VERILATOR      ?= verilator
BUILD          ?= build
DFE_UNIT_DIR   ?= $(BUILD)/dfe_unit
DFE_UNIT_LANES ?= 20 8
DFE_UNIT_SEED  ?= 1
DFE_UNIT_JOBS  ?= 3

DFE_UNIT_SRC := rtl/lq_dfe.v \
                rtl/lq_dfe_map.v \
                rtl/lq_dfe_compose.v \
                rtl/lq_dfe_prefix.v \
                rtl/sva/lq_dfe_sva.sv \
                dv/unit/dfe/tb_lq_dfe.sv \
                dv/unit/dfe/tb_lq_dfe_main.cpp

# Testbench warnings are not lint findings, so only errors stop the build
DFE_UNIT_FLAGS := --cc --exe --build --timing --assert \
                  -Wno-fatal -Wno-lint -Wno-style \
                  --x-assign unique --x-initial unique \
                  -Irtl/include --top-module tb_lq_dfe -j $(DFE_UNIT_JOBS)

# ----------------------------------------------------------------------------
# Build, one binary per lane count
# ----------------------------------------------------------------------------
$(DFE_UNIT_DIR)/lanes%/tb_lq_dfe: $(DFE_UNIT_SRC)
	@mkdir -p $(DFE_UNIT_DIR)
	@$(VERILATOR) $(DFE_UNIT_FLAGS) -GLANES=$* --Mdir $(DFE_UNIT_DIR)/lanes$* -o tb_lq_dfe \
	  $(DFE_UNIT_SRC) > $(DFE_UNIT_DIR)/lanes$*.build.log 2>&1 \
	  || { tail -n 20 $(DFE_UNIT_DIR)/lanes$*.build.log; exit 1; }

.PHONY: dfe_unit_build dfe_unit
dfe_unit_build: $(foreach lanes,$(DFE_UNIT_LANES),$(DFE_UNIT_DIR)/lanes$(lanes)/tb_lq_dfe)

# ----------------------------------------------------------------------------
# Runs; every lane count runs even after a failure
# ----------------------------------------------------------------------------
dfe_unit: dfe_unit_build
	@status=0; \
	for lanes in $(DFE_UNIT_LANES); do \
	  dir=$(DFE_UNIT_DIR)/lanes$$lanes; \
	  echo "dfe_unit: LANES=$$lanes"; \
	  $$dir/tb_lq_dfe +seed=$(DFE_UNIT_SEED) +verilator+seed+$(DFE_UNIT_SEED) \
	    +verilator+rand+reset+2 > $$dir.log 2>&1 || status=1; \
	  grep -v 'Verilog \$$finish' $$dir.log; \
	done; \
	exit $$status
