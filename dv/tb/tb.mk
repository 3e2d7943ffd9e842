# ============================================================================
# tb.mk : verilated top-level tests against the reference model
# ============================================================================

BUILD       ?= build
VERILATOR   ?= verilator
TB_DIR      := $(BUILD)/tb
TB_SRC      := dv/tb
TB_CONFIGS  ?= ffe20 dfe20
TB_SEEDS    ?= 1 2
TB_JOBS     ?= 3
TB_OPT      ?= -O1
# The wall-clock limit only stops a run that hangs, and the tests' cycle
# watchdogs decide. timing_track_long of dfe20 took 679 s on a loaded machine.
TB_TIMEOUT  ?= 1800
TB_RUN_JOBS ?= 8
TB_RUN_ARGS ?=
# Set by make test: the run of seed COV_SEED of a configuration with a
# coverage build is taken from the coverage runs of that build
TB_SHARE_COVERAGE ?=
TB_CXX      ?= g++
TB_ROOT     := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)

# Shipped sizes, run by make test-full
TB_FULL_CONFIGS ?= ffe160 dfe160

# Verilated functions are split at 2000 statements, which compiles in two
# thirds of the time at the same speed. Start-up code is compiled at -O0.
TB_VFLAGS   := --cc --prefix Vtop --assert --x-initial unique --x-assign unique \
               --output-split-cfuncs 2000 -Wno-fatal -Wno-lint -Wno-style -Irtl/include
TB_MKFLAGS  := OPT_FAST=$(TB_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(TB_OPT) VM_PARALLEL_BUILDS=1
TB_CXXFLAGS := $(TB_OPT) -std=c++17 -Wall -Wno-unused-parameter -faligned-new \
               -I$(TB_SRC) -Idv/model -Idv/channel -isystem $(TB_ROOT)/include \
               -isystem $(TB_ROOT)/include/vltstd
TB_TESTS    := lq_main lq_bench lq_checker lq_tests_datapath lq_tests_control lq_tests_regs \
               lq_tests_adapt lq_tests_timing lq_tests_monitor lq_tests_seq lq_tests_bringup \
               lq_tests_cover lq_tests_review lq_tests_reset lq_tests_pulse lq_pulse
TB_MODEL    := $(basename $(notdir $(filter-out %_test.cpp,$(wildcard dv/model/*.cpp))))
TB_CHANNEL  := lq_channel
TB_COMMON   := $(addprefix $(TB_DIR)/common/,$(addsuffix .o,$(TB_MODEL) $(TB_CHANNEL)))
TB_HEADERS  := $(wildcard $(TB_SRC)/*.h dv/model/*.h dv/common/*.h) dv/channel/lq_channel.h

# Files read through file lists: the lists, their sources and the headers
# those include. Lorca-SD and the perf benches use it as well.
rtl_sources = $(filter %.v %.sv,$(shell cat $(1) 2>/dev/null))
rtl_read    = $(wildcard $(1)) $(call rtl_sources,$(1)) $(addprefix rtl/include/,$(sort \
              $(shell sed -n 's/^[[:space:]]*`include "\([^"]*\)".*/\1/p' $(call rtl_sources,$(1)) 2>/dev/null)))

TB_RTL_lq_eq_ffe := $(call rtl_read,rtl/lq_eq_ffe.f rtl/lq_sva.f)
TB_RTL_lq_eq_dfe := $(call rtl_read,rtl/lq_eq_dfe.f rtl/lq_sva.f)

.PHONY: tb_build tb_test tb_model_test

# ----------------------------------------------------------------------------
# Model and channel objects, shared by every configuration
# ----------------------------------------------------------------------------
$(TB_DIR)/common/%.o: dv/model/%.cpp $(wildcard dv/model/*.h)
	@mkdir -p $(TB_DIR)/common
	$(TB_CXX) $(TB_CXXFLAGS) -c $< -o $@

$(TB_DIR)/common/%.o: dv/channel/%.cpp dv/channel/lq_channel.h
	@mkdir -p $(TB_DIR)/common
	$(TB_CXX) $(TB_CXXFLAGS) -O2 -c $< -o $@

# ----------------------------------------------------------------------------
# One configuration: name, top, lanes, DFE, extra Verilator flags and defines
# ----------------------------------------------------------------------------
# The harness objects see the model only through Vtop.h. Each object keeps a
# copy of the Vtop.h it was compiled against, and when only the model has
# changed and Vtop.h is the same, the object is touched instead of compiled.
# An RTL change that keeps the ports therefore does not recompile the harness.
define TB_CONFIG_RULE
$(TB_DIR)/$(1)/Vtop.mk: $(TB_RTL_$(2))
	@mkdir -p $(TB_DIR)/$(1)
	$(VERILATOR) $(TB_VFLAGS) $(5) -f rtl/$(2).f -f rtl/lq_sva.f --top-module $(2) -GLANES=$(3) \
	  -Mdir $(TB_DIR)/$(1) > $(TB_DIR)/$(1)/verilate.log 2>&1 || (tail -n 20 $(TB_DIR)/$(1)/verilate.log; exit 1)
	@touch $$@

$(TB_DIR)/$(1)/libVtop.a: $(TB_DIR)/$(1)/Vtop.mk
	$(MAKE) -s -C $(TB_DIR)/$(1) -f Vtop.mk -j $(TB_JOBS) $(TB_MKFLAGS) libVtop.a libverilated.a \
	  > $(TB_DIR)/$(1)/compile.log 2>&1 || (tail -n 20 $(TB_DIR)/$(1)/compile.log; exit 1)

$(TB_DIR)/$(1)/%.o: $(TB_SRC)/%.cpp $(TB_HEADERS) $(TB_DIR)/$(1)/Vtop.mk
	@if [ -z "$$(filter-out %/Vtop.mk,$$?)" ] && cmp -s $(TB_DIR)/$(1)/Vtop.h $$@.ports; then \
	  touch $$@; \
	else \
	  echo "$(TB_CXX) -c $$< -o $$@"; \
	  $(TB_CXX) $(TB_CXXFLAGS) $(6) -I$(TB_DIR)/$(1) -DLQ_LANES=$(3) -DLQ_DFE=$(4) -c $$< -o $$@ && \
	  cp $(TB_DIR)/$(1)/Vtop.h $$@.ports; \
	fi

$(TB_DIR)/$(1)/lq_tb: $(addprefix $(TB_DIR)/$(1)/,$(addsuffix .o,$(TB_TESTS))) $(TB_COMMON) \
    $(TB_DIR)/$(1)/libVtop.a
	$(TB_CXX) -o $$@ $(addprefix $(TB_DIR)/$(1)/,$(addsuffix .o,$(TB_TESTS))) $(TB_COMMON) \
	  $(TB_DIR)/$(1)/libVtop.a $(TB_DIR)/$(1)/libverilated.a -pthread
endef

$(eval $(call TB_CONFIG_RULE,ffe20,lq_eq_ffe,20,0))
$(eval $(call TB_CONFIG_RULE,dfe20,lq_eq_dfe,20,1))
$(eval $(call TB_CONFIG_RULE,ffe160,lq_eq_ffe,160,0))
$(eval $(call TB_CONFIG_RULE,dfe160,lq_eq_dfe,160,1))

tb_build: $(foreach config,$(TB_CONFIGS),$(TB_DIR)/$(config)/lq_tb)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# Every configuration runs all of its tests on every seed. A configuration
# that does not build, or a run that stops without its summary line, counts
# as one failure. A binary older than its sources is never run.
tb_test:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k tb_build \
	  $(TB_DIR)/model/lq_model_test || true
	@passed=0; failed=0; \
	line=$$($(TB_DIR)/model/lq_model_test | tail -n 1); \
	if echo "$$line" | grep -qE "^[0-9]+ passed, 0 failed$$"; then \
	  echo "PASS model self-check ($$line)"; passed=$$((passed + 1)); \
	else echo "FAIL model self-check ($$line)"; failed=$$((failed + 1)); fi; \
	for config in $(TB_CONFIGS); do \
	  if ! $(MAKE) --no-print-directory -q -f $(firstword $(MAKEFILE_LIST)) \
	      $(TB_DIR)/$$config/lq_tb 2> /dev/null; then \
	    echo "FAIL $$config: does not build, see $(TB_DIR)/$$config/*.log"; \
	    failed=$$((failed + 1)); continue; fi; \
	  for seed in $(TB_SEEDS); do \
	    log=$(TB_DIR)/$$config/tb_test_seed$$seed.log; \
	    shared=$(COV_DIR)/cov$$config/seed$$seed.log; \
	    if [ -n "$(TB_SHARE_COVERAGE)" ] && [ "$$seed" = "$(COV_SEED)" ] && \
	        echo " $(COV_CONFIGS) " | grep -q " cov$$config "; then \
	      $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$shared > $$log 2>&1 && \
	        cp $$shared $$log; \
	    else \
	      $(TB_DIR)/$$config/lq_tb --seed $$seed --timeout $(TB_TIMEOUT) --jobs $(TB_RUN_JOBS) \
	        $(TB_RUN_ARGS) > $$log 2>&1; \
	    fi; \
	    grep -E "^(PASS|FAIL|RESULT|  )" $$log; \
	    line=$$(grep -E "^[0-9]+ passed, [0-9]+ failed$$" $$log | tail -n 1); \
	    if [ -z "$$line" ]; then echo "FAIL $$config seed $$seed: no summary line"; \
	      failed=$$((failed + 1)); \
	    else passed=$$((passed + $$(echo $$line | cut -d' ' -f1))); \
	      failed=$$((failed + $$(echo $$line | cut -d' ' -f3))); fi; \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Model alone, no RTL needed
TB_MODEL_SRC := $(filter-out %_test.cpp,$(wildcard dv/model/*.cpp))

$(TB_DIR)/model/lq_model_test: dv/model/lq_model_test.cpp $(TB_MODEL_SRC) $(wildcard dv/model/*.h)
	@mkdir -p $(TB_DIR)/model
	$(TB_CXX) $(TB_OPT) -std=c++17 -Wall -Idv/model -o $@ dv/model/lq_model_test.cpp $(TB_MODEL_SRC)

tb_model_test: $(TB_DIR)/model/lq_model_test
	$(TB_DIR)/model/lq_model_test
