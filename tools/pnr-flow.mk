# ============================================================================
# pnr-flow.mk : gatesyn and eqcheck steps inside the stock flow
# ============================================================================

# Read beside the stock flow's Makefile, so that gatesyn --orfs takes the
# exported variables of syn/pnr/config.mk. RESULTS_DIR and REPORTS_DIR must
# start empty for it.

GATESYN    ?= gatesyn
EQCHECK    ?= eqcheck
EQ_WALL    ?= 1800
EQ_CUT     ?= lq_reset_sync
PNR_OUT    ?= $(WORK_HOME)/gatesyn
EQ_DIR      = $(PNR_OUT)/eq
SYNC_DIR    = $(EQ_DIR)/sync

# ----------------------------------------------------------------------------
# Netlist and equivalence reference
# ----------------------------------------------------------------------------
# The reset synchronizer is synthesized alone and appended to the netlist as
# a module, which the router flattens. The rest of the design, its stages and
# its reference hold it as a black box, so that the first proof can cut the
# design at its ports. The stages folder guides eqcheck and has to lie below
# its working folder.
PNR_SYNTH_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/pnr-synth.tcl
SYNC_VARS      = DESIGN_NAME=$(EQ_CUT) VERILOG_TOP_PARAMS= \
                 VERILOG_FILES="$(filter %/$(EQ_CUT).v,$(VERILOG_FILES))" \
                 RESULTS_DIR=$(SYNC_DIR)/results REPORTS_DIR=$(SYNC_DIR)/reports

.PHONY: lq-netlist
lq-netlist:
	@rm -rf $(PNR_OUT) $(RESULTS_DIR) $(REPORTS_DIR)
	@mkdir -p $(EQ_DIR)/in $(SYNC_DIR)/in $(SYNC_DIR)/results $(SYNC_DIR)/reports $(RESULTS_DIR) $(REPORTS_DIR)
	SYNTH_BLACKBOXES=$(EQ_CUT) SYNTH_GATESYN_TCL=$(PNR_SYNTH_TCL) SYNTH_GATESYN_STAGES=$(EQ_DIR)/stages \
	  $(GATESYN) --orfs -o $(EQ_DIR)/in/netlist.v >$(PNR_OUT)/synth.log 2>&1
	$(SYNC_VARS) SYNTH_GATESYN_TCL=$(PNR_SYNTH_TCL) \
	  $(GATESYN) --orfs -o $(SYNC_DIR)/in/netlist.v >$(SYNC_DIR)/synth.log 2>&1
	cat $(EQ_DIR)/in/netlist.v $(SYNC_DIR)/in/netlist.v >$(PNR_OUT)/netlist.v
	cp $(REPORTS_DIR)/synth_stat.txt $(REPORTS_DIR)/synth_estimate.txt $(PNR_OUT)/
	SYNTH_BLACKBOXES=$(EQ_CUT) $(GATESYN) --orfs -ref $(EQ_DIR)/in/ref.v >$(PNR_OUT)/ref.log 2>&1
	$(SYNC_VARS) $(GATESYN) --orfs -ref $(SYNC_DIR)/in/ref.v >$(SYNC_DIR)/ref.log 2>&1
	python3 -c "$$EQ_CUT_PY" $(EQ_CUT) $(EQ_DIR)/in/ref.v.boxes \
	  $(EQ_DIR)/in/ref.v $(EQ_DIR)/in/netlist.v $(EQ_DIR)/stages/*.v
	@rm -rf $(RESULTS_DIR) $(REPORTS_DIR) $(SYNC_DIR)/results $(SYNC_DIR)/reports

# Cut at the synchronizer
# Every instance of the box gives way to top-level ports of the same names in
# the reference, the netlist and each stage. Its inputs become outputs, which
# are compared, and its output becomes a free input. eqcheck takes every pin
# of a black box for a control, so a box fed by a register would break the
# control rule.
define EQ_CUT_PY
import re, sys
box, boxes, files = sys.argv[1], sys.argv[2], sys.argv[3:]
sense = {name: way for way, name in re.findall(r'\b(input|output)\s+(\w+)\s*;', open(boxes).read())}
stub = re.compile(r'(\(\*\s*blackbox\s*\*\)\s*)?\bmodule\s+%s\b.*?\bendmodule\b' % box, re.S)
instance = re.compile(r'^\s*%s\s+\\?(\S+)\s*\((.*?)\);' % box, re.S | re.M)
for name in files:
    ports = []
    def cut(match):
        lines = []
        for pin, net in re.findall(r'\.(\w+)\s*\(([^()]*)\)', match.group(2)):
            port = 'cut_%s_%s' % (match.group(1).replace('.', '_'), pin)
            ports.append(port)
            if sense[pin] == 'input':
                lines.append('  output %s;\n  assign %s = %s ;' % (port, port, net.strip()))
            else:
                lines.append('  input %s;\n  assign %s = %s;' % (port, net.strip() + ' ', port))
        return '\n'.join(lines)
    text, count = instance.subn(cut, stub.sub('', open(name).read()))
    head = re.search(r'\bmodule\s+\S+?\s*\((.*?)\);', text, re.S)
    if count:
        text = text[:head.end(1)] + ', ' + ', '.join(ports) + text[head.end(1):]
    open(name, 'w').write(text)
endef
export EQ_CUT_PY

# ----------------------------------------------------------------------------
# Routed netlist against the RTL
# ----------------------------------------------------------------------------
# Three proofs, all with the control rule on. eqcheck refuses inputs in its
# working folder, so each job reads them from in/ one folder down:
#   EQ_DIR/sync:   the synchronizer against its RTL, register by register
#   EQ_DIR:        reference of the RTL against the synthesized netlist, both
#                  cut at the synchronizers, registers free, guided by the
#                  stages, from a reset held for 8 clocks
#   EQ_DIR/routed: synthesized against routed netlist, register by register
# A synchronizer output reaches the clears from a flip-flop through one
# inverter, and the cut takes it as an input free of pulses.
EQ_COMMON = \
	echo "liberty_files: [$$(printf "'%s', " $(WC_LIB_FILES) | sed 's/, $$//')]"; \
	echo "clock: ['clk']"; \
	echo "report_json: report.json"; \
	echo "threads: $(NUM_CORES)"; \
	echo "budget_wall_s: $(EQ_WALL)"
EQ_TOPS = \
	echo "verilog_design1_top: '$(1)'"; \
	echo "verilog_design2_top: '$(1)'"

.PHONY: lq-eqcheck-rtl lq-eqcheck-routed
lq-eqcheck-rtl:
	@rm -f $(EQ_DIR)/job.yaml $(EQ_DIR)/report.json $(EQ_DIR)/eqcheck.log \
	  $(SYNC_DIR)/job.yaml $(SYNC_DIR)/report.json $(SYNC_DIR)/eqcheck.log
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v']"; \
	  echo "  - ['in/netlist.v']"; \
	  $(call EQ_TOPS,$(EQ_CUT)); \
	  $(EQ_COMMON); \
	  echo "registers: paired"; \
	  echo "polarity: either"; \
	  echo "controls: plain"; \
	  echo "coarse_cells: true"; \
	} >$(SYNC_DIR)/job.yaml
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v']"; \
	  echo "  - ['in/netlist.v']"; \
	  $(call EQ_TOPS,$(DESIGN_NAME)); \
	  $(EQ_COMMON); \
	  echo "mode: replace"; \
	  echo "reset: {rst_n: 0}"; \
	  echo "reset_cycles: 8"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "control_rule: on"; \
	  echo "hints: ['stages']"; \
	} >$(EQ_DIR)/job.yaml
	cd $(SYNC_DIR) && $(EQCHECK) --config job.yaml >eqcheck.log 2>&1
	cd $(EQ_DIR) && $(EQCHECK) --config job.yaml >eqcheck.log 2>&1

lq-eqcheck-routed:
	@rm -rf $(EQ_DIR)/routed
	@mkdir -p $(EQ_DIR)/routed/in
	cp $(PNR_OUT)/netlist.v $(EQ_DIR)/routed/in/netlist.v
	cp $(RESULTS_DIR)/6_final.v $(EQ_DIR)/routed/in/final.v
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/netlist.v']"; \
	  echo "  - ['in/final.v']"; \
	  $(call EQ_TOPS,$(DESIGN_NAME)); \
	  $(EQ_COMMON); \
	} >$(EQ_DIR)/routed/job.yaml
	cd $(EQ_DIR)/routed && $(EQCHECK) --config job.yaml >eqcheck.log 2>&1
