# ============================================================================
# pnr.mk : gatesyn, laypnr, eqcheck and poppy at the reduced sizes
# ============================================================================

LAYPNR      ?= laypnr
EQCHECK     ?= eqcheck
PNR_TOPS    ?= $(TOPS) $(SD_TOP)
PNR_LANES   ?= 20
PNR_SD_SIZE ?= 32/32/8
PNR_CORES   ?= 4
PNR_TIMEOUT ?= 5400
PNR_TEST    ?= traffic_random
PNR_SD_TEST ?= stream_random
PNR_DIR      = $(abspath $(BUILD))/pnr
PNR_CELLS    = $(foreach kind,AO INVBUF OA SEQ SIMPLE,$(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_$(kind)_RVT_TT_*.v)) \
               $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# The stock flow with laypnr in place of openroad. WORK_HOME, DESIGN_NAME and
# the size are set for each top in the loop below.
PNR_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile -f $(CURDIR)/tools/pnr-flow.mk \
               DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk NUM_CORES=$(PNR_CORES) \
               PNR_TOOL=laypnr OPENROAD_EXE=$(shell command -v $(LAYPNR)) \
               GATESYN=$(GATESYN) EQCHECK=$(EQCHECK)

# Each top in turn: synthesis with the equivalence reference, layout and its
# report check, the two equivalence proofs of the routed netlist, then the
# synthesized netlist from unknown state and in one test of its harness.
# Lorca-SD takes its size as LANES/BLOCK/ADAPT_LANES, and its netlist test
# uses the harness configuration of that lane count. A step that cannot run
# counts as failed.
.PHONY: tool-pnr
tool-pnr:
	@test -d "$(FLOW_HOME)" || { echo "FAIL pnr: FLOW_HOME does not name the OpenROAD flow"; exit 1; }
	@pass=0; fail=0; \
	note() { echo "$$1"; case "$$1" in PASS*) pass=$$((pass + 1));; *) fail=$$((fail + 1));; esac; }; \
	for top in $(PNR_TOPS); do \
	  if [ $$top = $(SD_TOP) ]; then \
	    set -- $$(echo $(PNR_SD_SIZE) | tr / ' '); \
	    size="LANES=$$1 BLOCK=$$2 ADAPT_LANES=$$3"; lanes=$$1; \
	    bench=syn/lq_sd_gate_reset_tb.v; bench_top=lq_sd_gate_reset_tb; \
	    config=sd$$1; test=$(PNR_SD_TEST); vflags="$(SD_TB_VFLAGS)"; \
	    tb_target=sd_tb_build; tb_root=SD_TB_ROOT; tb_configs=SD_TB_CONFIGS; tb_dir=sd/tb; tb_exe=lq_sd_tb; \
	  else \
	    size="LANES=$(PNR_LANES)"; lanes=$(PNR_LANES); \
	    bench=syn/lq_gate_reset_tb.v; bench_top=lq_gate_reset_tb; \
	    config=$$(echo $$top | sed 's/^lq_eq_//')$(PNR_LANES); test=$(PNR_TEST); vflags="$(TB_VFLAGS)"; \
	    tb_target=tb_build; tb_root=TB_ROOT; tb_configs=TB_CONFIGS; tb_dir=tb; tb_exe=lq_tb; \
	  fi; \
	  work=$(PNR_DIR)/$$top; out=$$work/gatesyn; \
	  flow="$(PNR_FLOW) DESIGN_NAME=$$top WORK_HOME=$$work $$size"; \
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
	  if $(POPPY) sim -DLQ_TOP=$$top -G LANES=$$lanes $$bench $$out/netlist.v $(PNR_CELLS) \
	      -nospecify --top $$bench_top --seed 1 >$$work/reset_x.log 2>&1 \
	      && grep -q '^PASS reset from X' $$work/reset_x.log; then \
	    note "PASS netlist reset $$top: $$(grep -h '^PASS reset from X' $$work/reset_x.log | sed 's/^PASS //')"; \
	  else \
	    note "FAIL netlist reset $$top (see $$work/reset_x.log)"; \
	  fi; \
	  gate=$(PNR_DIR)/gate; vdir=$$gate/$$tb_dir/$$config; rm -rf $$vdir; mkdir -p $$vdir; \
	  if $(POPPY) verilate $$vflags $$out/netlist.v $(PNR_CELLS) --top-module $$top -Mdir $$vdir \
	        >$$work/gate_build.log 2>&1 \
	      && $(MAKE) --no-print-directory $$tb_target VERILATOR="$(POPPY) verilate" $$tb_root=$$vdir/pvroot \
	        BUILD=$$gate $$tb_configs=$$config -o $$vdir/Vtop.mk >>$$work/gate_build.log 2>&1; then \
	    $$vdir/$$tb_exe --seed 1 --test $$test >$$work/gate_test.log 2>&1; \
	    line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$work/gate_test.log | tail -n 1); \
	    if [ -n "$$line" ] && echo "$$line" | grep -q '^[1-9][0-9]* passed, 0 failed$$'; then \
	      note "PASS netlist test $$top $$test ($$line)"; \
	    else \
	      note "FAIL netlist test $$top $$test ($${line:-no summary line}, see $$work/gate_test.log)"; \
	    fi; \
	  else \
	    note "FAIL netlist test $$top: build (see $$work/gate_build.log)"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0
