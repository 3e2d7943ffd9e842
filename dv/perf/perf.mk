# ============================================================================
# perf.mk : convergence, convergence curve and toggle runs
# ============================================================================

PERF_DIR      := $(BUILD)/perf
PERF_SRC      := dv/perf
PERF_JOBS     ?= 2
PERF_CC_JOBS  ?= 4
PERF_ARGS     ?=
PERF_LEVELS   := dv/tests/cases/noise_levels.txt
PERF_CHANNELS := b2b 500m 2km 3km
PERF_VARIANTS := ffe dfe
PERF_MODEL    := $(filter-out %_test.cpp,$(wildcard dv/model/*.cpp))
PERF_CPP      := $(PERF_SRC)/perf_main.cpp $(PERF_SRC)/perf_bench.cpp $(PERF_SRC)/perf_toggle.cpp \
                 dv/channel/lq_channel.cpp dv/channel/lq_serial_eq.cpp dv/channel/lq_capture.cpp $(PERF_MODEL)
PERF_HDR      := $(wildcard $(PERF_SRC)/*.h dv/channel/*.h dv/model/*.h) dv/tb/lq_harness.h sw/lq_eq_regs.h
PERF_INC      := $(foreach dir,$(PERF_SRC) dv/channel dv/model dv/tb sw,-I$(abspath $(dir)))
PERF_UNITS    := lq_ffe lq_adapt

ifndef rtl_read
$(error perf.mk reads the file lists through rtl_read of dv/tb/tb.mk, which must be included first)
endif
PERF_RTL_ffe  := $(call rtl_read,rtl/lq_eq_ffe.f)
PERF_RTL_dfe  := $(call rtl_read,rtl/lq_eq_dfe.f)

.PHONY: converge converge20 swing swing20 curve curve20 toggles toggles20 perf_build perf_build20

# ----------------------------------------------------------------------------
# Builds: variant, lanes, DFE
# ----------------------------------------------------------------------------
# The flip-flops of the counted units are listed by synthesis and made
# readable in the model, so every build can count toggles. Verilated
# functions are split at 2000 statements, which takes less than half the
# compile time. -fcx-limited-range drops the recovery of complex products
# that come out NaN, which finite channel values never reach, so the channel
# FFT gives the same samples in 15 % less time.
define PERF_BUILD_RULE
$(PERF_DIR)/$(1)$(2)/flops.txt: $(PERF_SRC)/list_flops.py $(PERF_RTL_$(1))
	@mkdir -p $(PERF_DIR)/$(1)$(2)
	python3 $(PERF_SRC)/list_flops.py rtl/lq_eq_$(1).f lq_eq_$(1) $(2) $$@.tmp $(PERF_DIR)/$(1)$(2)/flops.vlt \
	  $(PERF_UNITS) && mv $$@.tmp $$@

$(PERF_DIR)/$(1)$(2)/perf: $(PERF_DIR)/$(1)$(2)/flops.txt $(PERF_CPP) $(PERF_HDR)
	verilator --cc --exe --build -j $(PERF_CC_JOBS) -O3 --output-split-cfuncs 2000 -Wno-fatal -Wno-lint -Wno-style \
	  --top-module lq_eq_$(1) -GLANES=$(2) -Irtl/include -f rtl/lq_eq_$(1).f $(PERF_DIR)/$(1)$(2)/flops.vlt \
	  --Mdir $(PERF_DIR)/$(1)$(2) -o perf -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	  -CFLAGS "-O2 -fcx-limited-range -std=c++17 $(PERF_INC) -DLQ_PERF_LANES=$(2) -DLQ_PERF_DFE=$(3)" \
	  $(abspath $(PERF_CPP)) > $(PERF_DIR)/$(1)$(2)/build.log 2>&1 || (tail -20 $(PERF_DIR)/$(1)$(2)/build.log; exit 1)
endef

$(eval $(call PERF_BUILD_RULE,ffe,160,0))
$(eval $(call PERF_BUILD_RULE,dfe,160,1))
$(eval $(call PERF_BUILD_RULE,ffe,20,0))
$(eval $(call PERF_BUILD_RULE,dfe,20,1))

perf_build: $(PERF_DIR)/ffe160/perf $(PERF_DIR)/dfe160/perf
perf_build20: $(PERF_DIR)/ffe20/perf $(PERF_DIR)/dfe20/perf

# ----------------------------------------------------------------------------
# Cases: a channel, or a channel with offsets or at a reduced swing
# ----------------------------------------------------------------------------
# The swing cases use their own seed, so the 0 dB case is not a repeat of
# the 2 km convergence run.
PERF_SWING_SEED := 501

$(foreach channel,$(PERF_CHANNELS),$(eval PERF_CASE_$(channel) := --channel $(channel)))
PERF_CASE_offsets := --channel 2km --offsets
PERF_CASE_swing0  := --channel 2km --seed $(PERF_SWING_SEED) --swing 0 --serial-adc
PERF_CASE_swing6  := --channel 2km --seed $(PERF_SWING_SEED) --swing -6 --serial-adc
PERF_CASE_swing10 := --channel 2km --seed $(PERF_SWING_SEED) --swing -10 --serial-adc

# Calibration at 20 lanes completes no block within the reset CAL_WORDS, so
# the offset case runs at 160 lanes only. The 0 dB case is left out at 20
# lanes to save CI time, because it differs from converge20 only in its seed.
PERF_SWING_CASES   := offsets swing0 swing6 swing10
PERF_SWING20_CASES := swing6 swing10

# ----------------------------------------------------------------------------
# Runs: one job per case and variant, then one summary
# ----------------------------------------------------------------------------
# Target, mode, lanes, variant, case
define PERF_JOB_RULE
perf_job_$(1)_$(4)_$(5): $(PERF_DIR)/$(4)$(3)/perf
	@$(PERF_DIR)/$(4)$(3)/perf $(2) $(PERF_LEVELS) $(PERF_CASE_$(5)) --flops $(PERF_DIR)/$(4)$(3)/flops.txt \
	  $(PERF_ARGS) > $(PERF_DIR)/$(1)/$(4)_$(5).log 2>&1 || true
endef

# Target, mode, lanes, cases. A job that stops without its summary line
# counts as one failure.
define PERF_MODE_RULE
$(foreach variant,$(PERF_VARIANTS),$(foreach case,$(4),$(eval $(call PERF_JOB_RULE,$(1),$(2),$(3),$(variant),$(case)))))

$(1):
	@rm -rf $(PERF_DIR)/$(1) && mkdir -p $(PERF_DIR)/$(1)
	@$(MAKE) --no-print-directory -k -j$(PERF_JOBS) BUILD=$(BUILD) \
	  $(foreach variant,$(PERF_VARIANTS),$(foreach case,$(4),perf_job_$(1)_$(variant)_$(case))) \
	  > $(PERF_DIR)/$(1)/make.log 2>&1; \
	passed=0; failed=0; \
	for variant in $(PERF_VARIANTS); do for case in $(4); do \
	  log=$(PERF_DIR)/$(1)/$$$${variant}_$$$${case}.log; \
	  if [ -f $$$$log ]; then grep -v ' passed, .* failed$$$$' $$$$log; fi; \
	  line=$$$$(grep -s ' passed, .* failed$$$$' $$$$log | tail -1); \
	  if [ -z "$$$$line" ]; then \
	    echo "FAIL $(1) $$$$variant $$$$case stopped without a summary, see $$$$log"; \
	    failed=$$$$((failed + 1)); \
	  else \
	    passed=$$$$((passed + $$$$(echo "$$$$line" | awk '{print $$$$1}'))); \
	    failed=$$$$((failed + $$$$(echo "$$$$line" | awk '{print $$$$3}'))); \
	  fi; \
	done; done; \
	grep -s -A20 'Error' $(PERF_DIR)/$(1)/make.log | head -20; \
	echo "$$$$passed passed, $$$$failed failed"; [ $$$$failed -eq 0 ]
endef

$(eval $(call PERF_MODE_RULE,converge,converge,160,$(PERF_CHANNELS)))
$(eval $(call PERF_MODE_RULE,converge20,converge,20,$(PERF_CHANNELS)))
$(eval $(call PERF_MODE_RULE,swing,converge,160,$(PERF_SWING_CASES)))
$(eval $(call PERF_MODE_RULE,swing20,converge,20,$(PERF_SWING20_CASES)))
$(eval $(call PERF_MODE_RULE,curve,curve,160,$(PERF_CHANNELS)))
$(eval $(call PERF_MODE_RULE,curve20,curve,20,$(PERF_CHANNELS)))
$(eval $(call PERF_MODE_RULE,toggles,toggles,160,$(PERF_CHANNELS)))
$(eval $(call PERF_MODE_RULE,toggles20,toggles,20,$(PERF_CHANNELS)))
