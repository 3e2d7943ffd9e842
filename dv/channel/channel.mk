# ============================================================================
# channel.mk : channel model, noise levels and fixed-coefficient runs
# ============================================================================

CHAN_DIR      := $(BUILD)/chan
CHAN_SRC      := dv/channel
CHAN_LANES    ?= 20
CHAN_CXX      ?= g++
CHAN_CXXFLAGS := -O2 -std=c++17 -pthread -Wall -Wextra
CHAN_LIB      := $(CHAN_SRC)/lq_channel.cpp $(CHAN_SRC)/lq_serial_eq.cpp $(CHAN_SRC)/lq_capture.cpp
CHAN_HDR      := $(wildcard $(CHAN_SRC)/*.h)
CHAN_LEVELS   := dv/tests/cases/noise_levels.txt

.PHONY: channel_gen channel_check channel_runs channel_runs_ffe channel_runs_dfe

# ----------------------------------------------------------------------------
# Host programs
# ----------------------------------------------------------------------------
$(CHAN_DIR)/gen_noise_levels: $(CHAN_SRC)/gen_noise_levels.cpp $(CHAN_LIB) $(CHAN_HDR)
	@mkdir -p $(CHAN_DIR)
	$(CHAN_CXX) $(CHAN_CXXFLAGS) -I$(CHAN_SRC) -o $@ $(CHAN_SRC)/gen_noise_levels.cpp $(CHAN_LIB)

$(CHAN_DIR)/channel_check: $(CHAN_SRC)/channel_check.cpp $(CHAN_LIB) $(CHAN_HDR)
	@mkdir -p $(CHAN_DIR)
	$(CHAN_CXX) $(CHAN_CXXFLAGS) -I$(CHAN_SRC) -o $@ $(CHAN_SRC)/channel_check.cpp $(CHAN_LIB)

# Rewrites the committed noise levels
channel_gen: $(CHAN_DIR)/gen_noise_levels
	$(CHAN_DIR)/gen_noise_levels $(CHAN_LEVELS)

channel_check: $(CHAN_DIR)/channel_check
	$(CHAN_DIR)/channel_check

# ----------------------------------------------------------------------------
# Fixed-coefficient runs on the Verilated tops
# ----------------------------------------------------------------------------
CHAN_MODEL   := $(filter-out %_test.cpp,$(wildcard dv/model/*.cpp))
CHAN_RUN_SRC := $(abspath $(CHAN_SRC)/channel_runs.cpp $(CHAN_LIB) $(CHAN_MODEL))
CHAN_RUN_INC := -I$(abspath $(CHAN_SRC)) -I$(abspath dv/model) -I$(abspath dv/tb) -I$(abspath sw)

define CHAN_RUN_RULE
$(CHAN_DIR)/$(1)/channel_runs: $(CHAN_SRC)/channel_runs.cpp $(CHAN_LIB) $(CHAN_HDR) $(CHAN_MODEL) \
    dv/model/lq_model.h dv/tb/lq_harness.h sw/lq_eq_regs.h $(wildcard rtl/*.v rtl/include/*.vh) rtl/lq_eq_$(1).f
	@mkdir -p $(CHAN_DIR)/$(1)
	verilator --cc --exe --build -j 1 -O3 -Wno-fatal -Wno-lint -Wno-style \
	  --top-module lq_eq_$(1) -GLANES=$(CHAN_LANES) -Irtl/include -f rtl/lq_eq_$(1).f \
	  --Mdir $(CHAN_DIR)/$(1) -o channel_runs -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	  -CFLAGS "-O2 -std=c++17 $(CHAN_RUN_INC) -DLQ_RUN_LANES=$(CHAN_LANES) -DLQ_RUN_DFE=$(2)" \
	  $(CHAN_RUN_SRC) > $(CHAN_DIR)/$(1)/build.log

channel_runs_$(1): $(CHAN_DIR)/$(1)/channel_runs
	@rm -f $(CHAN_DIR)/channel_runs_$(1).log
	$(CHAN_DIR)/$(1)/channel_runs $(CHAN_LEVELS) > $(CHAN_DIR)/channel_runs_$(1).log; \
	  status=$$$$?; cat $(CHAN_DIR)/channel_runs_$(1).log; exit $$$$status
endef

$(eval $(call CHAN_RUN_RULE,ffe,0))
$(eval $(call CHAN_RUN_RULE,dfe,1))

# Both variants side by side on two cores. A variant that stops without its
# summary line counts as one failure.
channel_runs:
	@mkdir -p $(CHAN_DIR) && rm -f $(CHAN_DIR)/channel_runs_*.log
	@$(MAKE) --no-print-directory -j2 channel_runs_ffe channel_runs_dfe BUILD=$(BUILD) CHAN_LANES=$(CHAN_LANES) \
	  > $(CHAN_DIR)/runs.log 2>&1; status=$$?; \
	  cat $(CHAN_DIR)/channel_runs_ffe.log $(CHAN_DIR)/channel_runs_dfe.log 2>/dev/null; \
	  passed=$$(cat $(CHAN_DIR)/channel_runs_*.log 2>/dev/null | awk '/ passed, .* failed$$/ {p += $$1} END {print p + 0}'); \
	  failed=$$(cat $(CHAN_DIR)/channel_runs_*.log 2>/dev/null | awk '/ passed, .* failed$$/ {f += $$3} END {print f + 0}'); \
	  lines=$$(cat $(CHAN_DIR)/channel_runs_*.log 2>/dev/null | grep -c ' passed, .* failed$$'); \
	  failed=$$((failed + 2 - lines)); \
	  if [ $$status -ne 0 ] && [ $$failed -eq 0 ]; then failed=1; fi; \
	  if [ $$status -ne 0 ]; then tail -20 $(CHAN_DIR)/runs.log; fi; \
	  echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]
