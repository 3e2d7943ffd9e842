# ============================================================================
# tree.mk : span tree unit testbench build and run
# ============================================================================

VERILATOR         ?= verilator
BUILD             ?= build
SD_TREE_RTL       ?= rtl
SD_TREE_UNIT_DIR  ?= $(BUILD)/sd/unit/tree
SD_TREE_UNIT_CFGS ?= l32b32 l8b4
SD_TREE_UNIT_SEED ?= 1
SD_TREE_UNIT_JOBS ?= 3

SD_TREE_UNIT_RTL  := $(SD_TREE_RTL)/lq_sd_tree.v $(wildcard $(SD_TREE_RTL)/lq_sd_product*.v)
SD_TREE_UNIT_TB   := dv/sd/unit/tree/tb_sd_tree.cpp
SD_TREE_UNIT_DEPS := $(SD_TREE_UNIT_RTL) $(SD_TREE_UNIT_TB) $(wildcard $(SD_TREE_RTL)/include/lq_sd*.vh)

# Testbench warnings are not lint findings, so only errors stop the build
SD_TREE_UNIT_FLAGS := --cc --exe --build -Wno-fatal -Wno-lint -Wno-style \
                      --x-assign unique --x-initial unique -I$(SD_TREE_RTL)/include \
                      --top-module lq_sd_tree -j $(SD_TREE_UNIT_JOBS) \
                      -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O1"

# ----------------------------------------------------------------------------
# Build, one binary per configuration: name, lanes, block
# ----------------------------------------------------------------------------
define SD_TREE_UNIT_RULE
$(SD_TREE_UNIT_DIR)/$(1)/tb_sd_tree: $(SD_TREE_UNIT_DEPS)
	@mkdir -p $(SD_TREE_UNIT_DIR)/$(1)
	@$(VERILATOR) $(SD_TREE_UNIT_FLAGS) -GLANES=$(2) -GBLOCK=$(3) -GADAPT_LANES=8 \
	  -CFLAGS "-O2 -std=c++17 -DSD_LANES=$(2) -DSD_BLOCK=$(3)" \
	  --Mdir $(SD_TREE_UNIT_DIR)/$(1) -o tb_sd_tree \
	  $(abspath $(SD_TREE_UNIT_RTL) $(SD_TREE_UNIT_TB)) \
	  > $(SD_TREE_UNIT_DIR)/$(1).build.log 2>&1 \
	  || { tail -n 20 $(SD_TREE_UNIT_DIR)/$(1).build.log; exit 1; }
endef

$(eval $(call SD_TREE_UNIT_RULE,l32b32,32,32))
$(eval $(call SD_TREE_UNIT_RULE,l8b4,8,4))

.PHONY: sd_tree_unit_build sd_tree_unit
sd_tree_unit_build: $(foreach cfg,$(SD_TREE_UNIT_CFGS),$(SD_TREE_UNIT_DIR)/$(cfg)/tb_sd_tree)

# ----------------------------------------------------------------------------
# Runs; a configuration that does not build or stops without its summary
# line counts as one failure
# ----------------------------------------------------------------------------
sd_tree_unit:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k sd_tree_unit_build || true
	@passed=0; failed=0; \
	for cfg in $(SD_TREE_UNIT_CFGS); do \
	  dir=$(SD_TREE_UNIT_DIR)/$$cfg; \
	  if [ ! -f $(SD_TREE_RTL)/lq_sd_tree.v ] || \
	     ! $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -q $$dir/tb_sd_tree 2> /dev/null; then \
	    echo "FAIL sd_tree_unit $$cfg: does not build, see $$dir.build.log"; \
	    failed=$$((failed + 1)); continue; fi; \
	  $$dir/tb_sd_tree +seed=$(SD_TREE_UNIT_SEED) > $$dir.log 2>&1; \
	  grep -v -E '^[0-9]+ passed, [0-9]+ failed$$' $$dir.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$dir.log | tail -n 1); \
	  if [ -z "$$line" ]; then echo "FAIL sd_tree_unit $$cfg: no summary line"; \
	    failed=$$((failed + 1)); \
	  else passed=$$((passed + $$(echo $$line | cut -d' ' -f1))); \
	    failed=$$((failed + $$(echo $$line | cut -d' ' -f3))); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
