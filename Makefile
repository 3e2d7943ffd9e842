# ============================================================================
# Makefile : lint, test and elaboration of Lorca-EQ
# ============================================================================

BUILD      ?= build
TOPS       := lq_eq_ffe lq_eq_dfe
LINT_LANES := 160 20
VERILATOR  ?= verilator
SLANG      ?= slang
JOBS       ?= $(shell nproc)

.PHONY: all lint lint-verilator lint-slang test elab synth pnr formal channels mutants clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: lint-verilator lint-slang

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

# ----------------------------------------------------------------------------
# Tests, proof and channel runs
# ----------------------------------------------------------------------------
test: ffe_unit dfe_unit adapt_unit channel_check tb_test test-alt

formal: formal_dfe formal_coef formal_adapt formal_seq formal_apb

channels: channel_runs

# Deliberate faults on copies of the RTL, each against its catching test
mutants:
	@BUILD=$(BUILD) bash dv/mutants/run.sh

# ----------------------------------------------------------------------------
# Elaboration by synthesis
# ----------------------------------------------------------------------------
elab: tool-elab

# Full size by default; SYNTH_LANES=20 gives the reduced size
synth: tool-synth

# Layout, equivalence and netlist tests at 20 lanes, outside the per-landing CI
pnr: tool-pnr

clean:
	rm -rf $(BUILD)

include dv/unit/ffe/ffe.mk
include dv/unit/dfe/dfe.mk
include dv/unit/adapt/adapt.mk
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
include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
