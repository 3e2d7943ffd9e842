# ============================================================================
# Makefile : lint, test and elaboration of Lorca-EQ, Lorca-SD and Lorca-TIC
# ============================================================================

BUILD      ?= build
TOPS       := lq_eq_ffe lq_eq_dfe
LINT_LANES := 160 20
VERILATOR  ?= verilator
SLANG      ?= slang
JOBS       ?= $(shell nproc)

# Lorca-SD sizes as LANES/BLOCK/ADAPT_LANES: shipped, per-landing and proof
SD_TOP        := lq_sd
SD_LINT_SIZES := 320/32/10 32/32/8 8/4/8

# Lorca-TIC sizes as LANES/SUBADCS: shipped, per-landing and proof
TIC_TOP        := lq_tic
TIC_LINT_SIZES := 160/16 32/16 8/4

.PHONY: all lint lint-verilator lint-slang lint-sd-verilator lint-sd-slang lint-sd-sizes \
	lint-tic-verilator lint-tic-slang lint-tic-sizes test elab \
	synth pnr formal channels mutants clean sd_test test-full \
	test-full-units test-full-eq test-full-sd tic_test test-full-tic

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-sd-verilator lint-sd-slang lint-sd-sizes \
	lint-tic-verilator lint-tic-slang lint-tic-sizes

lint-verilator:
	@for top in $(TOPS); do \
	  for lanes in $(LINT_LANES); do \
	    $(VERILATOR) --lint-only -Wall -Irtl/include -f rtl/$$top.f \
	      --top-module $$top -GLANES=$$lanes || exit 1; \
	    echo "PASS verilator lint $$top LANES=$$lanes"; \
	  done; \
	done

# RTL is read as Verilog-2005; the bound checkers are read again as SystemVerilog
lint-slang:
	@for top in $(TOPS); do \
	  for lanes in $(LINT_LANES); do \
	    $(SLANG) --std 1364-2005 -Irtl/include -f rtl/$$top.f --top $$top \
	      -GLANES=$$lanes -Wextra -Werror -q || exit 1; \
	    $(SLANG) -Irtl/include -f rtl/$$top.f -f rtl/lq_sva.f --top $$top \
	      -GLANES=$$lanes -q || exit 1; \
	    echo "PASS slang $$top LANES=$$lanes"; \
	  done; \
	done

lint-sd-verilator:
	@for size in $(SD_LINT_SIZES); do \
	  set -- $$(echo $$size | tr / ' '); \
	  $(VERILATOR) --lint-only -Wall -Irtl/include -f rtl/$(SD_TOP).f --top-module $(SD_TOP) \
	    -GLANES=$$1 -GBLOCK=$$2 -GADAPT_LANES=$$3 || exit 1; \
	  echo "PASS verilator lint $(SD_TOP) $$size"; \
	done

lint-sd-slang:
	@for size in $(SD_LINT_SIZES); do \
	  set -- $$(echo $$size | tr / ' '); \
	  $(SLANG) --std 1364-2005 -Irtl/include -f rtl/$(SD_TOP).f --top $(SD_TOP) \
	    -GLANES=$$1 -GBLOCK=$$2 -GADAPT_LANES=$$3 -Wextra -Werror -q || exit 1; \
	  $(SLANG) -Irtl/include -f rtl/$(SD_TOP).f -f rtl/$(SD_TOP)_sva.f --top $(SD_TOP) \
	    -GLANES=$$1 -GBLOCK=$$2 -GADAPT_LANES=$$3 -q || exit 1; \
	  echo "PASS slang $(SD_TOP) $$size"; \
	done

# Each illegal size must stop elaboration at the size check, by its name
SD_BAD_SIZES := 96/48/8 16/2/8 40/32/8 32/32/5 64/32/32

lint-sd-sizes:
	@for size in $(SD_BAD_SIZES); do \
	  set -- $$(echo $$size | tr / ' '); \
	  if $(VERILATOR) --lint-only -Irtl/include -f rtl/$(SD_TOP).f --top-module $(SD_TOP) \
	      -GLANES=$$1 -GBLOCK=$$2 -GADAPT_LANES=$$3 2>&1 | grep -q lq_error_illegal_sd_size; then \
	    echo "PASS size check $(SD_TOP) $$size refused"; \
	  else \
	    echo "FAIL size check $(SD_TOP) $$size not refused"; exit 1; \
	  fi; \
	done

lint-tic-verilator:
	@for size in $(TIC_LINT_SIZES); do \
	  set -- $$(echo $$size | tr / ' '); \
	  $(VERILATOR) --lint-only -Wall -Irtl/include -f rtl/$(TIC_TOP).f --top-module $(TIC_TOP) \
	    -GLANES=$$1 -GSUBADCS=$$2 || exit 1; \
	  echo "PASS verilator lint $(TIC_TOP) $$size"; \
	done

lint-tic-slang:
	@for size in $(TIC_LINT_SIZES); do \
	  set -- $$(echo $$size | tr / ' '); \
	  $(SLANG) --std 1364-2005 -Irtl/include -f rtl/$(TIC_TOP).f --top $(TIC_TOP) \
	    -GLANES=$$1 -GSUBADCS=$$2 -Wextra -Werror -q || exit 1; \
	  $(SLANG) -Irtl/include -f rtl/$(TIC_TOP).f -f rtl/$(TIC_TOP)_sva.f --top $(TIC_TOP) \
	    -GLANES=$$1 -GSUBADCS=$$2 -q || exit 1; \
	  echo "PASS slang $(TIC_TOP) $$size"; \
	done

# SUBADCS outside 2, 4, 8 and 16, LANES not a multiple of SUBADCS, and more
# than 256 lanes per sub-ADC
TIC_BAD_SIZES := 160/32 96/12 24/16 8192/16 2/4

lint-tic-sizes:
	@for size in $(TIC_BAD_SIZES); do \
	  set -- $$(echo $$size | tr / ' '); \
	  if $(VERILATOR) --lint-only -Irtl/include -f rtl/$(TIC_TOP).f --top-module $(TIC_TOP) \
	      -GLANES=$$1 -GSUBADCS=$$2 2>&1 | grep -q lq_error_illegal_tic_size; then \
	    echo "PASS size check $(TIC_TOP) $$size refused"; \
	  else \
	    echo "FAIL size check $(TIC_TOP) $$size not refused"; exit 1; \
	  fi; \
	done

# ----------------------------------------------------------------------------
# Tests, proof and channel runs
# ----------------------------------------------------------------------------
test: ffe_unit dfe_unit adapt_unit reset_unit channel_check tb_test test-alt sd_test tic_test

# ffe20 and dfe20 run their seed COV_SEED on the coverage builds, one test per
# process, and make coverage takes those runs
test: TB_SHARE_COVERAGE = 1

# Lorca-SD: model self-check, span tree bench, serial detector check and the
# top-level tests at 32, 8 and 40 lanes
sd_test: sd_model_test sd_tree_unit sd_serial_check sd_tb_test

# Lorca-TIC: model self-check, statistics unit bench and the top-level tests
# at 32 and 8 lanes
tic_test: tic_model_test tic_stats_unit tic_tb_test

# Unit benches and top-level tests at the shipped sizes, outside the
# per-landing checks. Each part writes its own log, and every summary line of
# the parts is added up; a part that fails without one counts once.
TEST_FULL_PARTS := units eq sd tic

test-full-units:
	@$(MAKE) --no-print-directory ffe_unit FFE_UNIT_LANES=160
	@$(MAKE) --no-print-directory dfe_unit DFE_UNIT_LANES=160
	@$(MAKE) --no-print-directory adapt_unit ADAPT_UNIT_CFGS="ffe160 dfe160"
test-full-eq:
	@$(MAKE) --no-print-directory tb_test TB_CONFIGS="$(TB_FULL_CONFIGS)"
test-full-sd:
	@$(MAKE) --no-print-directory sd_tb_test SD_TB_CONFIGS="$(SD_TB_FULL_CONFIGS)"
test-full-tic:
	@$(MAKE) --no-print-directory tic_stats_unit TIC_STATS_UNIT_CFGS="$(TIC_STATS_UNIT_FULL_CFGS)"
	@$(MAKE) --no-print-directory tic_tb_test TIC_TB_CONFIGS="$(TIC_TB_FULL_CONFIGS)"

test-full:
	@mkdir -p $(BUILD)
	@passed=0; failed=0; \
	for part in $(TEST_FULL_PARTS); do \
	  log=$(BUILD)/test-full.$$part.log; \
	  $(MAKE) --no-print-directory test-full-$$part > $$log 2>&1; status=$$?; \
	  grep -vE '^[0-9]+ passed, [0-9]+ failed$$' $$log; \
	  lines=$$(grep -cE '^[0-9]+ passed, [0-9]+ failed$$' $$log); \
	  part_failed=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | awk '{s += $$3} END {print s + 0}'); \
	  passed=$$((passed + $$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | awk '{s += $$1} END {print s + 0}'))); \
	  if [ $$lines -eq 0 ] || { [ $$status -ne 0 ] && [ $$part_failed -eq 0 ]; }; then \
	    echo "FAIL test-full $$part: stopped without a failure count, see $$log"; part_failed=$$((part_failed + 1)); \
	  fi; \
	  failed=$$((failed + part_failed)); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

formal: formal_dfe formal_coef formal_adapt formal_seq formal_apb sd_formal tic_formal

channels: channel_runs

# Deliberate faults on copies of the RTL, each against its catching test
mutants:
	@BUILD=$(BUILD) bash dv/mutants/run.sh

# ----------------------------------------------------------------------------
# Elaboration by synthesis
# ----------------------------------------------------------------------------
elab: tool-elab tool-elab-sd tool-elab-tic

# Full size by default; SYNTH_LANES=20 gives the equalizer's reduced size, and
# SYNTH_TOPS=lq_sd runs Lorca-SD alone
synth: tool-synth

# Layout, equivalence and netlist tests of the equalizer at 20 lanes and of
# Lorca-SD at 32 lanes, outside the per-landing CI. PNR_TOPS=lq_sd runs
# Lorca-SD alone.
pnr: tool-pnr

clean:
	rm -rf $(BUILD)

include dv/unit/ffe/ffe.mk
include dv/unit/dfe/dfe.mk
include dv/unit/adapt/adapt.mk
include dv/unit/reset/reset.mk
include dv/tb/tb.mk
include dv/coverage/coverage.mk
include dv/formal/dfe/formal.mk
include dv/formal/coef/formal.mk
include dv/formal/adapt/formal.mk
include dv/formal/seq/formal.mk
include dv/formal/apb/formal.mk
include dv/channel/channel.mk
include dv/perf/perf.mk
include dv/mutants/mutants.mk
include dv/sd/model/model.mk
include dv/sd/tb/sd_tb.mk
include dv/sd/coverage/coverage.mk
include dv/sd/unit/tree/tree.mk
include dv/sd/formal/formal.mk
include dv/tic/formal/formal.mk
include dv/sd/detect/detect.mk
include dv/tic/model/model.mk
include dv/tic/tb/tic_tb.mk
include dv/tic/coverage/coverage.mk
include dv/tic/unit/stats/stats.mk
include dv/tic/targets/targets.mk
include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
