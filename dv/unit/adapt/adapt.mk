# ============================================================================
# adapt.mk : lq_adapt unit testbench against the adaptation model
# ============================================================================

VERILATOR        ?= verilator
BUILD            ?= build
ADAPT_UNIT_DIR   ?= $(BUILD)/adapt_unit
ADAPT_UNIT_CFGS  ?= ffe20 dfe20
ADAPT_UNIT_SEED  ?= 1
ADAPT_UNIT_JOBS  ?= 3

ADAPT_UNIT_RTL   := $(wildcard rtl/lq_adapt*.v)
ADAPT_UNIT_MODEL := $(filter-out %_test.cpp,$(wildcard dv/model/*.cpp))
ADAPT_UNIT_SRC   := $(ADAPT_UNIT_RTL) dv/unit/adapt/tb_adapt.cpp $(ADAPT_UNIT_MODEL)
ADAPT_UNIT_DEPS  := $(ADAPT_UNIT_SRC) $(wildcard dv/model/*.h rtl/include/*.vh)

# Testbench warnings are not lint findings, so only errors stop the build
ADAPT_UNIT_FLAGS := --cc --exe --build -Wno-fatal -Wno-lint -Wno-style \
                    --x-assign unique --x-initial unique -Irtl/include \
                    --top-module lq_adapt -j $(ADAPT_UNIT_JOBS) \
                    -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O1"

# ----------------------------------------------------------------------------
# Build, one binary per configuration: name, lanes, DFE, lock
# ----------------------------------------------------------------------------
# The 160-lane builds take a shared lock, so that only one runs at a time.
define ADAPT_UNIT_RULE
$(ADAPT_UNIT_DIR)/$(1)/tb_adapt: $(ADAPT_UNIT_DEPS)
	@mkdir -p $(ADAPT_UNIT_DIR)/$(1)
	@$(4) $(VERILATOR) $(ADAPT_UNIT_FLAGS) -GLANES=$(2) -GDFE=$(3) \
	  -CFLAGS "-O2 -std=c++17 -I$(abspath dv/model) -DLQ_LANES=$(2) -DLQ_DFE=$(3)" \
	  --Mdir $(ADAPT_UNIT_DIR)/$(1) -o tb_adapt $(abspath $(ADAPT_UNIT_SRC)) \
	  > $(ADAPT_UNIT_DIR)/$(1).build.log 2>&1 \
	  || { tail -n 20 $(ADAPT_UNIT_DIR)/$(1).build.log; exit 1; }
endef

$(eval $(call ADAPT_UNIT_RULE,ffe20,20,0,))
$(eval $(call ADAPT_UNIT_RULE,dfe20,20,1,))
$(eval $(call ADAPT_UNIT_RULE,ffe160,160,0,flock /tmp/lq160.lock))
$(eval $(call ADAPT_UNIT_RULE,dfe160,160,1,flock /tmp/lq160.lock))

.PHONY: adapt_unit_build adapt_unit
adapt_unit_build: $(foreach cfg,$(ADAPT_UNIT_CFGS),$(ADAPT_UNIT_DIR)/$(cfg)/tb_adapt)

# ----------------------------------------------------------------------------
# Runs; a configuration that does not build or stops without its summary
# line counts as one failure
# ----------------------------------------------------------------------------
adapt_unit:
	@$(MAKE) --no-print-directory -k adapt_unit_build || true
	@passed=0; failed=0; \
	for cfg in $(ADAPT_UNIT_CFGS); do \
	  dir=$(ADAPT_UNIT_DIR)/$$cfg; \
	  if [ -z "$(ADAPT_UNIT_RTL)" ] || \
	     ! $(MAKE) --no-print-directory -q $$dir/tb_adapt 2> /dev/null; then \
	    echo "FAIL adapt_unit $$cfg: does not build, see $$dir.build.log"; \
	    failed=$$((failed + 1)); continue; fi; \
	  $$dir/tb_adapt +seed=$(ADAPT_UNIT_SEED) > $$dir.log 2>&1; \
	  grep -v -E '^[0-9]+ passed, [0-9]+ failed$$' $$dir.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$dir.log | tail -n 1); \
	  if [ -z "$$line" ]; then echo "FAIL adapt_unit $$cfg: no summary line"; \
	    failed=$$((failed + 1)); \
	  else passed=$$((passed + $$(echo $$line | cut -d' ' -f1))); \
	    failed=$$((failed + $$(echo $$line | cut -d' ' -f3))); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
