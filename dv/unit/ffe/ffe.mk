# ============================================================================
# ffe.mk : FFE unit testbench at both lane counts
# ============================================================================

FFE_UNIT_DIR   := $(BUILD)/ffe_unit
FFE_UNIT_LANES ?= 20
FFE_UNIT_SRCS  := rtl/lq_ffe.v \
                  rtl/lq_ffe_group.v \
                  rtl/lq_ffe_booth_enc.v \
                  rtl/lq_ffe_booth_pp.v \
                  rtl/lq_ffe_correction.v \
                  rtl/lq_ffe_csa_tree.v \
                  rtl/sva/lq_ffe_sva.sv \
                  dv/unit/ffe/tb_ffe.sv
FFE_UNIT_FLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint \
                  -Irtl/include --top-module tb_ffe -o tb_ffe -j 2

# ----------------------------------------------------------------------------
# Build, one binary per lane count
# ----------------------------------------------------------------------------
$(FFE_UNIT_DIR)/lanes%/tb_ffe: $(FFE_UNIT_SRCS)
	@mkdir -p $(FFE_UNIT_DIR)
	@$(VERILATOR) $(FFE_UNIT_FLAGS) -GLANES=$* -Mdir $(FFE_UNIT_DIR)/lanes$* \
	  $(FFE_UNIT_SRCS) > $(FFE_UNIT_DIR)/build$*.log 2>&1 \
	  || { tail -n 20 $(FFE_UNIT_DIR)/build$*.log; exit 1; }

.PHONY: ffe_unit_build ffe_unit
ffe_unit_build: $(foreach lanes,$(FFE_UNIT_LANES),$(FFE_UNIT_DIR)/lanes$(lanes)/tb_ffe)

# ----------------------------------------------------------------------------
# Runs, each ending with its own "N passed, N failed" line
# ----------------------------------------------------------------------------
ffe_unit: ffe_unit_build
	@for lanes in $(FFE_UNIT_LANES); do \
	  $(FFE_UNIT_DIR)/lanes$$lanes/tb_ffe > $(FFE_UNIT_DIR)/run$$lanes.log 2>&1; \
	  status=$$?; \
	  grep -v '^- ' $(FFE_UNIT_DIR)/run$$lanes.log; \
	  if [ $$status -ne 0 ]; then echo "0 passed, 1 failed"; exit 1; fi; \
	  grep -Eq '^[0-9]+ passed, 0 failed$$' $(FFE_UNIT_DIR)/run$$lanes.log || exit 1; \
	done
