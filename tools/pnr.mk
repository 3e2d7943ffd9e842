# ============================================================================
# pnr.mk : gatesyn, laypnr, eqcheck and poppy at the reduced size
# ============================================================================

LAYPNR      ?= laypnr
EQCHECK     ?= eqcheck
PNR_TOPS    ?= $(TOPS)
PNR_LANES   ?= 20
PNR_CORES   ?= 4
PNR_TIMEOUT ?= 5400
PNR_TEST    ?= traffic_random
PNR_DIR      = $(abspath $(BUILD))/pnr
PNR_CELLS    = $(foreach kind,AO INVBUF OA SEQ SIMPLE,$(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_$(kind)_RVT_TT_*.v)) \
               $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# The stock flow with laypnr in place of openroad. WORK_HOME and DESIGN_NAME
# are set for each variant in the loop below.
PNR_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile -f $(CURDIR)/tools/pnr-flow.mk \
               DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk LANES=$(PNR_LANES) NUM_CORES=$(PNR_CORES) \
               PNR_TOOL=laypnr OPENROAD_EXE=$(shell command -v $(LAYPNR)) \
               GATESYN=$(GATESYN) EQCHECK=$(EQCHECK)

# Each variant in turn: synthesis with the equivalence reference, layout and
# its report check, the two equivalence proofs of the routed netlist, then
# the synthesized netlist from unknown state and in one test of the harness.
# A step that cannot run counts as failed.
.PHONY: tool-pnr
tool-pnr:
	@test -d "$(FLOW_HOME)" || { echo "FAIL pnr: FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	@pass=0; fail=0; \
	note() { echo "$$1"; case "$$1" in PASS*) pass=$$((pass + 1));; *) fail=$$((fail + 1));; esac; }; \
	for top in $(PNR_TOPS); do \
	  work=$(PNR_DIR)/$$top; out=$$work/gatesyn; \
	  flow="$(PNR_FLOW) DESIGN_NAME=$$top WORK_HOME=$$work"; \
	  mkdir -p $$work; \
	  if ! $$flow lq-netlist >$$work/netlist.log 2>&1; then \
	    note "FAIL synthesis $$top (see $$work/netlist.log)"; continue; \
	  fi; \
	  note "PASS synthesis $$top: $$(grep -h -m1 'Note: \[FLOW-040\]' $$out/synth.log | sed 's/.*FLOW-040\] //')"; \
	  if timeout $(PNR_TIMEOUT) $$flow SYNTH_NETLIST_FILES=$$out/netlist.v finish >$$work/layout.log 2>&1; then \
	    note "$$(python3 syn/pnr/pnr_check.py $$top $$work/reports/asap7/$$top/base)"; \
	    for step in rtl routed; do \
	      case $$step in rtl) log=$$out/eq/eqcheck.log; what="RTL to synthesized";; \
	        *) log=$$out/eq/routed/eqcheck.log; what="synthesized to routed";; esac; \
	      if $$flow lq-eqcheck-$$step >$$work/eqcheck_$$step.log 2>&1; then \
	        note "PASS eqcheck $$top $$what: $$(grep -h -m1 'Verdict:' $$log | sed 's/.*Verdict: //')"; \
	      else \
	        verdict=$$(grep -h -m1 'Verdict:' $$log 2>/dev/null | sed 's/.*Verdict: //'); \
	        note "FAIL eqcheck $$top $$what: $${verdict:-no verdict} (see $$log and $$work/eqcheck_$$step.log)"; \
	      fi; \
	    done; \
	  else \
	    note "FAIL layout $$top: the flow stopped or ran out of time (see $$work/layout.log)"; \
	    note "FAIL eqcheck $$top: no routed netlist"; \
	  fi; \
	  if $(POPPY) sim -DLQ_TOP=$$top -G LANES=$(PNR_LANES) syn/lq_gate_reset_tb.v $$out/netlist.v $(PNR_CELLS) \
	      -nospecify --top lq_gate_reset_tb --seed 1 >$$work/reset_x.log 2>&1 \
	      && grep -q '^PASS reset from X' $$work/reset_x.log; then \
	    note "PASS netlist reset $$top: $$(grep -h '^PASS reset from X' $$work/reset_x.log | sed 's/^PASS //')"; \
	  else \
	    note "FAIL netlist reset $$top (see $$work/reset_x.log)"; \
	  fi; \
	  config=$$(echo $$top | sed 's/^lq_eq_//')$(PNR_LANES); \
	  gate=$(PNR_DIR)/gate; vdir=$$gate/tb/$$config; rm -rf $$vdir; mkdir -p $$vdir; \
	  if $(POPPY) verilate $(TB_VFLAGS) $$out/netlist.v $(PNR_CELLS) --top-module $$top -Mdir $$vdir \
	        >$$work/gate_build.log 2>&1 \
	      && $(MAKE) --no-print-directory tb_build VERILATOR="$(POPPY) verilate" TB_ROOT=$$vdir/pvroot \
	        BUILD=$$gate TB_CONFIGS=$$config -o $$vdir/Vtop.mk >>$$work/gate_build.log 2>&1; then \
	    $$vdir/lq_tb --seed 1 --test $(PNR_TEST) >$$work/gate_test.log 2>&1; \
	    line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$work/gate_test.log | tail -n 1); \
	    if [ -n "$$line" ] && echo "$$line" | grep -q '^[1-9][0-9]* passed, 0 failed$$'; then \
	      note "PASS netlist test $$top $(PNR_TEST) ($$line)"; \
	    else \
	      note "FAIL netlist test $$top $(PNR_TEST) ($${line:-no summary line}, see $$work/gate_test.log)"; \
	    fi; \
	  else \
	    note "FAIL netlist test $$top: build (see $$work/gate_build.log)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0
