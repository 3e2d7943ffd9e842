# ============================================================================
# targets.mk : Lorca-TIC theory check and target runs on the PHY model
# ============================================================================

TIC_TGT_DIR     := $(BUILD)/tic/targets
TIC_TGT_SRC     := dv/tic/targets
TIC_PHY_SRC     := dv/tic/phy
TIC_TGT_LEVELS  := dv/tests/cases/noise_levels.txt
TIC_TGT_JOBS    ?= 3
TIC_TGT_CC_JOBS ?= 3
TIC_TGT_ARGS    ?=
TIC_TGT_CXX     ?= g++
TIC_TGT_UNITS   := lq_tic_stats lq_tic_estimate lq_tic_loop
TIC_TGT_STIMULI := sine011 sine041 b2b 2km
TIC_TGT_SINES   := sine011 sine041

TIC_PHY_LIB     := $(TIC_PHY_SRC)/tic_phy.cpp $(TIC_PHY_SRC)/tic_measure.cpp \
                   dv/channel/lq_channel.cpp dv/channel/lq_serial_eq.cpp
TIC_PHY_HDR     := $(wildcard $(TIC_PHY_SRC)/*.h) dv/channel/lq_channel.h dv/channel/lq_serial_eq.h
TIC_TGT_CPP     := $(TIC_TGT_SRC)/tic_targets.cpp dv/perf/perf_toggle.cpp $(TIC_PHY_LIB)
TIC_TGT_HDR     := $(TIC_PHY_HDR) dv/tic/tb/lq_tic_harness.h dv/perf/perf_toggle.h sw/lq_tic_regs.h
TIC_TGT_INC     := $(foreach dir,$(TIC_PHY_SRC) dv/tic/tb dv/perf dv/channel sw,-I$(abspath $(dir)))

ifndef rtl_read
$(error targets.mk reads the file lists through rtl_read of dv/tb/tb.mk, which must be included first)
endif
TIC_TGT_RTL     := $(call rtl_read,rtl/lq_tic.f)

.PHONY: tic_theory tic_acquire tic_track tic_toggles tic_acquire32

# ----------------------------------------------------------------------------
# Theory check: the PHY at codes 0 and at the best codes
# ----------------------------------------------------------------------------
$(TIC_TGT_DIR)/tic_theory: $(TIC_PHY_SRC)/tic_theory.cpp $(TIC_PHY_LIB) $(TIC_PHY_HDR)
	@mkdir -p $(TIC_TGT_DIR)
	$(TIC_TGT_CXX) -O2 -std=c++17 -Wall -Wextra -I$(TIC_PHY_SRC) -Idv/channel -o $@ \
	  $(TIC_PHY_SRC)/tic_theory.cpp $(TIC_PHY_LIB)

tic_theory: $(TIC_TGT_DIR)/tic_theory
	$(TIC_TGT_DIR)/tic_theory $(TIC_TGT_LEVELS)

# ----------------------------------------------------------------------------
# Builds: lanes. Every build lists the counted flip-flops and makes them
# readable, so each one can count toggles.
# ----------------------------------------------------------------------------
define TIC_TGT_BUILD_RULE
$(TIC_TGT_DIR)/tic$(1)/flops.txt: dv/perf/list_flops.py $(TIC_TGT_RTL)
	@mkdir -p $(TIC_TGT_DIR)/tic$(1)
	python3 dv/perf/list_flops.py rtl/lq_tic.f lq_tic $(1) $$@.tmp $(TIC_TGT_DIR)/tic$(1)/flops.vlt \
	  $(TIC_TGT_UNITS) && mv $$@.tmp $$@

$(TIC_TGT_DIR)/tic$(1)/tic_targets: $(TIC_TGT_DIR)/tic$(1)/flops.txt $(TIC_TGT_CPP) $(TIC_TGT_HDR)
	verilator --cc --exe --build -j $(TIC_TGT_CC_JOBS) -O3 -Wno-fatal -Wno-lint -Wno-style \
	  --top-module lq_tic -GLANES=$(1) -GSUBADCS=16 -Irtl/include -f rtl/lq_tic.f $(TIC_TGT_DIR)/tic$(1)/flops.vlt \
	  --Mdir $(TIC_TGT_DIR)/tic$(1) -o tic_targets -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	  -CFLAGS "-O2 -std=c++17 $(TIC_TGT_INC) -DTIC_LANES=$(1) -DTIC_SUBADCS=16" \
	  $(abspath $(TIC_TGT_CPP)) > $(TIC_TGT_DIR)/tic$(1)/build.log 2>&1 \
	  || (tail -20 $(TIC_TGT_DIR)/tic$(1)/build.log; exit 1)
endef

$(eval $(call TIC_TGT_BUILD_RULE,160))
$(eval $(call TIC_TGT_BUILD_RULE,32))

# ----------------------------------------------------------------------------
# Runs: one job per stimulus, then one summary
# ----------------------------------------------------------------------------
# Target, mode, lanes, extra arguments, stimulus
define TIC_TGT_JOB_RULE
tic_job_$(1)_$(5): $(TIC_TGT_DIR)/tic$(3)/tic_targets
	@$(TIC_TGT_DIR)/tic$(3)/tic_targets $(2) $(TIC_TGT_LEVELS) $(4) --flops $(TIC_TGT_DIR)/tic$(3)/flops.txt \
	  $(TIC_TGT_ARGS) $(5) > $(TIC_TGT_DIR)/$(1)/$(5).log 2>&1 || true
endef

# Target, mode, lanes, extra arguments, stimuli. A job that stops without its
# summary line counts as one failure.
define TIC_TGT_MODE_RULE
$(foreach stimulus,$(5),$(eval $(call TIC_TGT_JOB_RULE,$(1),$(2),$(3),$(4),$(stimulus))))

$(1): $(TIC_TGT_DIR)/tic$(3)/tic_targets
	@rm -rf $(TIC_TGT_DIR)/$(1) && mkdir -p $(TIC_TGT_DIR)/$(1)
	@$(MAKE) --no-print-directory -k -j$(TIC_TGT_JOBS) BUILD=$(BUILD) \
	  $(foreach stimulus,$(5),tic_job_$(1)_$(stimulus)) > $(TIC_TGT_DIR)/$(1)/make.log 2>&1; \
	passed=0; failed=0; \
	for stimulus in $(5); do \
	  log=$(TIC_TGT_DIR)/$(1)/$$$$stimulus.log; \
	  if [ -f $$$$log ]; then grep -v ' passed, .* failed$$$$' $$$$log; fi; \
	  line=$$$$(grep -s ' passed, .* failed$$$$' $$$$log | tail -1); \
	  if [ -z "$$$$line" ]; then \
	    echo "FAIL $(1) $$$$stimulus stopped without a summary, see $$$$log"; \
	    failed=$$$$((failed + 1)); \
	  else \
	    passed=$$$$((passed + $$$$(echo "$$$$line" | awk '{print $$$$1}'))); \
	    failed=$$$$((failed + $$$$(echo "$$$$line" | awk '{print $$$$3}'))); \
	  fi; \
	done; \
	echo "$$$$passed passed, $$$$failed failed"; [ $$$$failed -eq 0 ]
endef

$(eval $(call TIC_TGT_MODE_RULE,tic_acquire,acquire,160,,$(TIC_TGT_STIMULI)))
$(eval $(call TIC_TGT_MODE_RULE,tic_track,track,160,,$(TIC_TGT_STIMULI)))
$(eval $(call TIC_TGT_MODE_RULE,tic_toggles,toggles,160,--seed 1,$(TIC_TGT_STIMULI)))
$(eval $(call TIC_TGT_MODE_RULE,tic_acquire32,acquire,32,--seed 1,$(TIC_TGT_SINES)))

# ----------------------------------------------------------------------------
# Engine and lq_eq_dfe on one stream
# ----------------------------------------------------------------------------
# Each top is verilated into a library of its own, and one program links
# both with a single copy of the Verilator runtime.
TIC_EQ_LANES   ?= 80
TIC_EQ_DIR     := $(TIC_TGT_DIR)/with_eq$(TIC_EQ_LANES)
TIC_EQ_ROOT    := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)
TIC_EQ_MODEL   := $(filter-out %_test.cpp,$(wildcard dv/model/*.cpp))
TIC_EQ_CPP     := $(TIC_TGT_SRC)/tic_with_eq.cpp $(TIC_PHY_LIB) $(TIC_EQ_MODEL)
TIC_EQ_HDR     := $(TIC_PHY_HDR) dv/tic/tb/lq_tic_harness.h dv/tb/lq_harness.h $(wildcard dv/model/*.h) \
                  sw/lq_tic_regs.h sw/lq_eq_regs.h
TIC_EQ_VFLAGS  := --cc --build -j $(TIC_TGT_CC_JOBS) -O3 -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
                  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
TIC_EQ_DEFS    := -DVM_COVERAGE=0 -DVM_SC=0 -DVM_TIMING=0 -DVM_TRACE=0 -DVM_TRACE_FST=0 -DVM_TRACE_VCD=0

.PHONY: tic_with_eq

$(TIC_EQ_DIR)/tic/Vlq_tic__ALL.a: $(TIC_TGT_RTL)
	@mkdir -p $(TIC_EQ_DIR)/tic
	verilator $(TIC_EQ_VFLAGS) --top-module lq_tic -GLANES=$(TIC_EQ_LANES) -GSUBADCS=16 -f rtl/lq_tic.f \
	  --Mdir $(TIC_EQ_DIR)/tic > $(TIC_EQ_DIR)/tic/build.log 2>&1 || (tail -20 $(TIC_EQ_DIR)/tic/build.log; exit 1)

$(TIC_EQ_DIR)/eq/Vlq_eq_dfe__ALL.a: $(call rtl_read,rtl/lq_eq_dfe.f)
	@mkdir -p $(TIC_EQ_DIR)/eq
	verilator $(TIC_EQ_VFLAGS) --top-module lq_eq_dfe -GLANES=$(TIC_EQ_LANES) -f rtl/lq_eq_dfe.f \
	  --Mdir $(TIC_EQ_DIR)/eq > $(TIC_EQ_DIR)/eq/build.log 2>&1 || (tail -20 $(TIC_EQ_DIR)/eq/build.log; exit 1)

$(TIC_EQ_DIR)/tic_with_eq: $(TIC_EQ_DIR)/tic/Vlq_tic__ALL.a $(TIC_EQ_DIR)/eq/Vlq_eq_dfe__ALL.a $(TIC_EQ_CPP) $(TIC_EQ_HDR)
	$(TIC_TGT_CXX) -O2 -std=c++17 -faligned-new $(TIC_EQ_DEFS) -DTIC_EQ_LANES=$(TIC_EQ_LANES) \
	  -I$(TIC_EQ_DIR)/tic -I$(TIC_EQ_DIR)/eq -isystem $(TIC_EQ_ROOT)/include -isystem $(TIC_EQ_ROOT)/include/vltstd \
	  $(TIC_TGT_INC) -Idv/tb -Idv/model -o $@ $(TIC_EQ_CPP) \
	  $(TIC_EQ_DIR)/tic/Vlq_tic__ALL.a $(TIC_EQ_DIR)/eq/Vlq_eq_dfe__ALL.a $(TIC_EQ_DIR)/tic/libverilated.a \
	  -pthread -latomic

tic_with_eq: $(TIC_EQ_DIR)/tic_with_eq
	@$(TIC_EQ_DIR)/tic_with_eq $(TIC_TGT_LEVELS) > $(TIC_EQ_DIR)/tic_with_eq.log 2>&1; status=$$?; \
	  cat $(TIC_EQ_DIR)/tic_with_eq.log; \
	  grep -q ' passed, .* failed$$' $(TIC_EQ_DIR)/tic_with_eq.log || { echo "0 passed, 1 failed"; exit 1; }; \
	  exit $$status
