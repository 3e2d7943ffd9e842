# ============================================================================
# sd_tb.mk : verilated lq_sd top-level tests against the model
# ============================================================================

BUILD          ?= build
VERILATOR      ?= verilator
SD_TB_DIR      := $(BUILD)/sd/tb
SD_TB_SRC      := dv/sd/tb
SD_TB_CONFIGS  ?= sd32 sd8 sd40
SD_TB_SEEDS    ?= 1 2
SD_TB_JOBS     ?= 3
SD_TB_TIMEOUT  ?= 900
SD_TB_RUN_JOBS ?= 3
SD_TB_RUN_ARGS ?=
SD_TB_CXX      ?= g++
ifeq ($(origin SD_TB_ROOT),undefined)
SD_TB_ROOT     := $(if $(TB_ROOT),$(TB_ROOT),\
                  $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null))
endif

# Shipped size, run by make test-full
SD_TB_FULL_CONFIGS ?= sd320

# Verilated functions are split at 2000 statements. Left whole, one
# combinational function of the sd40 model took about 16 minutes to compile
# at -O1. The code that runs once at start-up is compiled at -O0.
SD_TB_OPT      ?= -O1
SD_TB_VFLAGS   := --cc --prefix Vtop --assert --x-initial unique --x-assign unique \
                  --output-split-cfuncs 2000 -Wno-fatal -Wno-lint -Wno-style -Irtl/include
SD_TB_MKFLAGS  := OPT_FAST=$(SD_TB_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(SD_TB_OPT) \
                  VM_PARALLEL_BUILDS=1
SD_TB_CXXFLAGS := $(SD_TB_OPT) -std=c++17 -Wall -Wno-unused-parameter -faligned-new \
                  -I$(SD_TB_SRC) -Idv/sd/model -isystem $(SD_TB_ROOT)/include \
                  -isystem $(SD_TB_ROOT)/include/vltstd
SD_TB_OBJS     := $(basename $(notdir $(wildcard $(SD_TB_SRC)/*.cpp)))
SD_TB_MODEL    := $(basename $(notdir $(filter-out %_test.cpp %_main.cpp %_check.cpp, \
                  $(wildcard dv/sd/model/*.cpp))))
SD_TB_COMMON   := $(addprefix $(SD_TB_DIR)/common/,$(addsuffix .o,$(SD_TB_MODEL)))
SD_TB_HEADERS  := $(wildcard $(SD_TB_SRC)/*.h dv/sd/model/*.h dv/common/*.h)

ifndef rtl_read
$(error sd_tb.mk reads the file lists through rtl_read of dv/tb/tb.mk, which must be included first)
endif
SD_TB_RTL      := $(call rtl_read,rtl/lq_sd.f rtl/lq_sd_sva.f)

.PHONY: sd_tb_build sd_tb_test

# ----------------------------------------------------------------------------
# Model objects, shared by every configuration
# ----------------------------------------------------------------------------
$(SD_TB_DIR)/common/%.o: dv/sd/model/%.cpp $(wildcard dv/sd/model/*.h)
	@mkdir -p $(SD_TB_DIR)/common
	$(SD_TB_CXX) $(SD_TB_CXXFLAGS) -c $< -o $@

# ----------------------------------------------------------------------------
# One configuration: name, lanes, block, adaptation lanes, and optionally
# extra Verilator flags and harness defines
# ----------------------------------------------------------------------------
# The harness objects see the RTL only through Vtop.h. Each object keeps a
# copy of the Vtop.h it was compiled against, and an RTL change that keeps
# the ports touches the objects instead of compiling them again.
define SD_TB_CONFIG_RULE
$(SD_TB_DIR)/$(1)/Vtop.mk: $(SD_TB_RTL)
	@mkdir -p $(SD_TB_DIR)/$(1)
	$(VERILATOR) $(SD_TB_VFLAGS) $(5) -f rtl/lq_sd.f -f rtl/lq_sd_sva.f --top-module lq_sd \
	  -GLANES=$(2) -GBLOCK=$(3) -GADAPT_LANES=$(4) -Mdir $(SD_TB_DIR)/$(1) \
	  > $(SD_TB_DIR)/$(1)/verilate.log 2>&1 || (tail -n 20 $(SD_TB_DIR)/$(1)/verilate.log; exit 1)
	@touch $$@

$(SD_TB_DIR)/$(1)/libVtop.a: $(SD_TB_DIR)/$(1)/Vtop.mk
	$(MAKE) -s -C $(SD_TB_DIR)/$(1) -f Vtop.mk -j $(SD_TB_JOBS) $(SD_TB_MKFLAGS) libVtop.a \
	  libverilated.a > $(SD_TB_DIR)/$(1)/compile.log 2>&1 || \
	  (tail -n 20 $(SD_TB_DIR)/$(1)/compile.log; exit 1)

$(SD_TB_DIR)/$(1)/%.o: $(SD_TB_SRC)/%.cpp $(SD_TB_HEADERS) $(SD_TB_DIR)/$(1)/Vtop.mk
	@if [ -z "$$(filter-out %/Vtop.mk,$$?)" ] && cmp -s $(SD_TB_DIR)/$(1)/Vtop.h $$@.ports; then \
	  touch $$@; \
	else \
	  echo "$(SD_TB_CXX) -c $$< -o $$@"; \
	  $(SD_TB_CXX) $(SD_TB_CXXFLAGS) $(6) -I$(SD_TB_DIR)/$(1) -DSD_LANES=$(2) -DSD_BLOCK=$(3) \
	    -DSD_ADAPT_LANES=$(4) -c $$< -o $$@ && cp $(SD_TB_DIR)/$(1)/Vtop.h $$@.ports; \
	fi

$(SD_TB_DIR)/$(1)/lq_sd_tb: $(addprefix $(SD_TB_DIR)/$(1)/,$(addsuffix .o,$(SD_TB_OBJS))) \
    $(SD_TB_COMMON) $(SD_TB_DIR)/$(1)/libVtop.a
	$(SD_TB_CXX) -o $$@ $(addprefix $(SD_TB_DIR)/$(1)/,$(addsuffix .o,$(SD_TB_OBJS))) \
	  $(SD_TB_COMMON) $(SD_TB_DIR)/$(1)/libVtop.a $(SD_TB_DIR)/$(1)/libverilated.a -pthread
endef

$(eval $(call SD_TB_CONFIG_RULE,sd320,320,32,10))
$(eval $(call SD_TB_CONFIG_RULE,sd32,32,32,8))
$(eval $(call SD_TB_CONFIG_RULE,sd8,8,4,8))
$(eval $(call SD_TB_CONFIG_RULE,sd40,40,8,10))

sd_tb_build: $(foreach config,$(SD_TB_CONFIGS),$(SD_TB_DIR)/$(config)/lq_sd_tb)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# Every configuration is brought up to date and then runs all of its tests
# on every seed. A configuration that does not build, or a run that stops
# without its summary line, counts as one failure.
sd_tb_test:
	@passed=0; failed=0; \
	for config in $(SD_TB_CONFIGS); do \
	  mkdir -p $(SD_TB_DIR)/$$config; \
	  if ! $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	      $(SD_TB_DIR)/$$config/lq_sd_tb > $(SD_TB_DIR)/$$config/build.log 2>&1; then \
	    echo "FAIL $$config: does not build, see $(SD_TB_DIR)/$$config/*.log"; \
	    failed=$$((failed + 1)); continue; fi; \
	  for seed in $(SD_TB_SEEDS); do \
	    log=$(SD_TB_DIR)/$$config/sd_tb_test_seed$$seed.log; \
	    $(SD_TB_DIR)/$$config/lq_sd_tb --seed $$seed --timeout $(SD_TB_TIMEOUT) \
	      --jobs $(SD_TB_RUN_JOBS) $(SD_TB_RUN_ARGS) > $$log 2>&1; \
	    grep -E "^(PASS|FAIL|RESULT|  )" $$log; \
	    line=$$(grep -E "^[0-9]+ passed, [0-9]+ failed$$" $$log | tail -n 1); \
	    if [ -z "$$line" ]; then echo "FAIL $$config seed $$seed: no summary line"; \
	      failed=$$((failed + 1)); \
	    else echo "$$config seed $$seed: $$line"; \
	      passed=$$((passed + $$(echo $$line | cut -d' ' -f1))); \
	      failed=$$((failed + $$(echo $$line | cut -d' ' -f3))); fi; \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
