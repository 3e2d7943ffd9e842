# ============================================================================
# tic_tb.mk : verilated lq_tic top-level tests against the model
# ============================================================================

BUILD           ?= build
VERILATOR       ?= verilator
TIC_TB_DIR      := $(BUILD)/tic/tb
TIC_TB_SRC      := dv/tic/tb
TIC_TB_CONFIGS  ?= tic32 tic8
TIC_TB_SEEDS    ?= 1 2
TIC_TB_JOBS     ?= 3
TIC_TB_TIMEOUT  ?= 600
TIC_TB_RUN_JOBS ?= 3
TIC_TB_RUN_ARGS ?=
TIC_TB_CXX      ?= g++
ifeq ($(origin TIC_TB_ROOT),undefined)
TIC_TB_ROOT     := $(if $(TB_ROOT),$(TB_ROOT),\
                   $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null))
endif

# Shipped size, run by make test-full
TIC_TB_FULL_CONFIGS ?= tic160

TIC_TB_OPT      ?= -O1
TIC_TB_SVA      := $(wildcard rtl/lq_tic_sva.f)
TIC_TB_VFLAGS   := --cc --prefix Vtop --assert --x-initial unique --x-assign unique \
                   -Wno-fatal -Wno-lint -Wno-style -Irtl/include
TIC_TB_MKFLAGS  := OPT_FAST=$(TIC_TB_OPT) OPT_SLOW=$(TIC_TB_OPT) OPT_GLOBAL=$(TIC_TB_OPT) \
                   VM_PARALLEL_BUILDS=1
TIC_TB_CXXFLAGS := $(TIC_TB_OPT) -std=c++17 -Wall -Wno-unused-parameter -faligned-new \
                   -I$(TIC_TB_SRC) -Idv/tic/model -isystem $(TIC_TB_ROOT)/include \
                   -isystem $(TIC_TB_ROOT)/include/vltstd
TIC_TB_OBJS     := $(basename $(notdir $(wildcard $(TIC_TB_SRC)/*.cpp)))
TIC_TB_MODEL    := $(basename $(notdir $(filter-out %_test.cpp,$(wildcard dv/tic/model/*.cpp))))
TIC_TB_COMMON   := $(addprefix $(TIC_TB_DIR)/common/,$(addsuffix .o,$(TIC_TB_MODEL)))
TIC_TB_HEADERS  := $(wildcard $(TIC_TB_SRC)/*.h dv/tic/model/*.h dv/common/*.h)

ifndef rtl_read
$(error tic_tb.mk reads the file lists through rtl_read of dv/tb/tb.mk, which must be included first)
endif
TIC_TB_RTL      := $(call rtl_read,rtl/lq_tic.f $(TIC_TB_SVA))

.PHONY: tic_tb_build tic_tb_test

# ----------------------------------------------------------------------------
# Model objects, shared by every configuration
# ----------------------------------------------------------------------------
$(TIC_TB_DIR)/common/%.o: dv/tic/model/%.cpp $(wildcard dv/tic/model/*.h)
	@mkdir -p $(TIC_TB_DIR)/common
	$(OBJCACHE) $(TIC_TB_CXX) $(TIC_TB_CXXFLAGS) -c $< -o $@

# ----------------------------------------------------------------------------
# One configuration: name, lanes, sub-ADCs, and optionally extra Verilator
# flags and harness defines
# ----------------------------------------------------------------------------
# The harness objects see the RTL only through Vtop.h. Each object keeps a
# copy of the Vtop.h it was compiled against, and an RTL change that keeps
# the ports touches the objects instead of compiling them again.
define TIC_TB_CONFIG_RULE
$(TIC_TB_DIR)/$(1)/Vtop.mk: $(TIC_TB_RTL)
	@mkdir -p $(TIC_TB_DIR)/$(1)
	$(VERILATOR) $(TIC_TB_VFLAGS) $(4) -f rtl/lq_tic.f $(addprefix -f ,$(TIC_TB_SVA)) \
	  --top-module lq_tic -GLANES=$(2) -GSUBADCS=$(3) -Mdir $(TIC_TB_DIR)/$(1) \
	  > $(TIC_TB_DIR)/$(1)/verilate.log 2>&1 || (tail -n 20 $(TIC_TB_DIR)/$(1)/verilate.log; exit 1)
	@touch $$@

$(TIC_TB_DIR)/$(1)/libVtop.a: $(TIC_TB_DIR)/$(1)/Vtop.mk
	$(MAKE) -s -C $(TIC_TB_DIR)/$(1) -f Vtop.mk -j $(TIC_TB_JOBS) $(TIC_TB_MKFLAGS) libVtop.a \
	  libverilated.a > $(TIC_TB_DIR)/$(1)/compile.log 2>&1 || \
	  (tail -n 20 $(TIC_TB_DIR)/$(1)/compile.log; exit 1)

$(TIC_TB_DIR)/$(1)/%.o: $(TIC_TB_SRC)/%.cpp $(TIC_TB_HEADERS) $(TIC_TB_DIR)/$(1)/Vtop.mk
	@if [ -z "$$(filter-out %/Vtop.mk,$$?)" ] && cmp -s $(TIC_TB_DIR)/$(1)/Vtop.h $$@.ports; then \
	  touch $$@; \
	else \
	  echo "$(TIC_TB_CXX) -c $$< -o $$@"; \
	  $(OBJCACHE) $(TIC_TB_CXX) $(TIC_TB_CXXFLAGS) -I$(TIC_TB_DIR)/$(1) $(5) -DTIC_LANES=$(2) \
	    -DTIC_SUBADCS=$(3) -c $$< -o $$@ && cp $(TIC_TB_DIR)/$(1)/Vtop.h $$@.ports; \
	fi

$(TIC_TB_DIR)/$(1)/lq_tic_tb: $(addprefix $(TIC_TB_DIR)/$(1)/,$(addsuffix .o,$(TIC_TB_OBJS))) \
    $(TIC_TB_COMMON) $(TIC_TB_DIR)/$(1)/libVtop.a
	$(TIC_TB_CXX) -o $$@ $(addprefix $(TIC_TB_DIR)/$(1)/,$(addsuffix .o,$(TIC_TB_OBJS))) \
	  $(TIC_TB_COMMON) $(TIC_TB_DIR)/$(1)/libVtop.a $(TIC_TB_DIR)/$(1)/libverilated.a -pthread
endef

$(eval $(call TIC_TB_CONFIG_RULE,tic160,160,16))
$(eval $(call TIC_TB_CONFIG_RULE,tic32,32,16))
$(eval $(call TIC_TB_CONFIG_RULE,tic8,8,4))

tic_tb_build: $(foreach config,$(TIC_TB_CONFIGS),$(TIC_TB_DIR)/$(config)/lq_tic_tb)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# A configuration that does not build, or a run that stops without its
# summary line, counts as one failure.
tic_tb_test:
	@passed=0; failed=0; \
	for config in $(TIC_TB_CONFIGS); do \
	  mkdir -p $(TIC_TB_DIR)/$$config; \
	  if ! $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	      $(TIC_TB_DIR)/$$config/lq_tic_tb > $(TIC_TB_DIR)/$$config/build.log 2>&1; then \
	    echo "FAIL $$config: does not build, see $(TIC_TB_DIR)/$$config/*.log"; \
	    failed=$$((failed + 1)); continue; fi; \
	  for seed in $(TIC_TB_SEEDS); do \
	    log=$(TIC_TB_DIR)/$$config/tic_tb_test_seed$$seed.log; \
	    $(TIC_TB_DIR)/$$config/lq_tic_tb --seed $$seed --timeout $(TIC_TB_TIMEOUT) \
	      --jobs $(TIC_TB_RUN_JOBS) $(TIC_TB_RUN_ARGS) > $$log 2>&1; \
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
