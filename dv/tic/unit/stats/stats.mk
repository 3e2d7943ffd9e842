# ============================================================================
# stats.mk : statistics unit testbench build and run
# ============================================================================

VERILATOR            ?= verilator
BUILD                ?= build
TIC_STATS_UNIT_DIR   ?= $(BUILD)/tic/unit/stats
TIC_STATS_UNIT_CFGS  ?= l32s16 l8s4
TIC_STATS_UNIT_SEED  ?= 1
TIC_STATS_UNIT_JOBS  ?= 3

# Shipped size, run by make test-full
TIC_STATS_UNIT_FULL_CFGS ?= l160s16

TIC_STATS_UNIT_RTL   := rtl/lq_tic_stats.v
TIC_STATS_UNIT_TB    := dv/tic/unit/stats/tb_tic_stats.cpp
TIC_STATS_UNIT_DEPS  := $(TIC_STATS_UNIT_RTL) $(TIC_STATS_UNIT_TB) $(wildcard rtl/include/lq_*.vh) \
                        $(wildcard $(filter %.v,$(shell cat rtl/lq_tic.f 2>/dev/null)))

# Testbench warnings are not lint findings, so only errors stop the build. Shared
# leaf modules are found in rtl by their names.
TIC_STATS_UNIT_FLAGS := --cc --exe --build -Wno-fatal -Wno-lint -Wno-style --assert \
                        --x-assign unique --x-initial unique -Irtl/include -y rtl \
                        --top-module lq_tic_stats -j $(TIC_STATS_UNIT_JOBS) \
                        -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1"

# ----------------------------------------------------------------------------
# Build, one binary per configuration: name, lanes, sub-ADCs
# ----------------------------------------------------------------------------
# The binary is touched because Verilator leaves it alone when only a file of
# the list that the unit does not read has changed.
define TIC_STATS_UNIT_RULE
$(TIC_STATS_UNIT_DIR)/$(1)/tb_tic_stats: $(TIC_STATS_UNIT_DEPS)
	@mkdir -p $(TIC_STATS_UNIT_DIR)/$(1)
	@$(VERILATOR) $(TIC_STATS_UNIT_FLAGS) -GLANES=$(2) -GSUBADCS=$(3) \
	  -CFLAGS "-O1 -std=c++17 -DTIC_LANES=$(2) -DTIC_SUBADCS=$(3)" \
	  --Mdir $(TIC_STATS_UNIT_DIR)/$(1) -o tb_tic_stats \
	  $(abspath $(TIC_STATS_UNIT_RTL) $(TIC_STATS_UNIT_TB)) \
	  > $(TIC_STATS_UNIT_DIR)/$(1).build.log 2>&1 \
	  || { tail -n 20 $(TIC_STATS_UNIT_DIR)/$(1).build.log; exit 1; }
	@touch $$@
endef

$(eval $(call TIC_STATS_UNIT_RULE,l160s16,160,16))
$(eval $(call TIC_STATS_UNIT_RULE,l32s16,32,16))
$(eval $(call TIC_STATS_UNIT_RULE,l8s4,8,4))

.PHONY: tic_stats_unit_build tic_stats_unit
tic_stats_unit_build: $(foreach cfg,$(TIC_STATS_UNIT_CFGS),$(TIC_STATS_UNIT_DIR)/$(cfg)/tb_tic_stats)

# ----------------------------------------------------------------------------
# Runs; a configuration that does not build or stops without its summary
# line counts as one failure
# ----------------------------------------------------------------------------
tic_stats_unit:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k tic_stats_unit_build || true
	@passed=0; failed=0; \
	for cfg in $(TIC_STATS_UNIT_CFGS); do \
	  dir=$(TIC_STATS_UNIT_DIR)/$$cfg; \
	  if [ ! -f $(TIC_STATS_UNIT_RTL) ] || \
	     ! $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -q $$dir/tb_tic_stats 2> /dev/null; then \
	    echo "FAIL tic_stats_unit $$cfg: does not build, see $$dir.build.log"; \
	    failed=$$((failed + 1)); continue; fi; \
	  $$dir/tb_tic_stats +seed=$(TIC_STATS_UNIT_SEED) > $$dir.log 2>&1; \
	  grep -v -E '^[0-9]+ passed, [0-9]+ failed$$' $$dir.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$dir.log | tail -n 1); \
	  if [ -z "$$line" ]; then echo "FAIL tic_stats_unit $$cfg: no summary line"; \
	    failed=$$((failed + 1)); \
	  else passed=$$((passed + $$(echo $$line | cut -d' ' -f1))); \
	    failed=$$((failed + $$(echo $$line | cut -d' ' -f3))); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
