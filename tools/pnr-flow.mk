# ============================================================================
# pnr-flow.mk : gatesyn and eqcheck steps inside the stock flow
# ============================================================================

# Read beside the stock flow's Makefile, so that gatesyn --orfs takes the
# exported variables of syn/pnr/config.mk. RESULTS_DIR and REPORTS_DIR must
# start empty for it.

GATESYN    ?= gatesyn
EQCHECK    ?= eqcheck
EQ_WALL    ?= 1800
PNR_OUT    ?= $(WORK_HOME)/gatesyn
EQ_DIR      = $(PNR_OUT)/eq

# ----------------------------------------------------------------------------
# Netlist and equivalence reference
# ----------------------------------------------------------------------------
# The stages folder guides eqcheck and has to lie below its working folder.
PNR_SYNTH_TCL := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))/pnr-synth.tcl

.PHONY: lq-netlist
lq-netlist:
	@rm -rf $(PNR_OUT) $(RESULTS_DIR) $(REPORTS_DIR)
	@mkdir -p $(EQ_DIR)/in $(RESULTS_DIR) $(REPORTS_DIR)
	SYNTH_GATESYN_TCL=$(PNR_SYNTH_TCL) SYNTH_GATESYN_STAGES=$(EQ_DIR)/stages \
	  $(GATESYN) --orfs -o $(PNR_OUT)/netlist.v >$(PNR_OUT)/synth.log 2>&1
	cp $(REPORTS_DIR)/synth_stat.txt $(REPORTS_DIR)/synth_estimate.txt $(PNR_OUT)/
	$(GATESYN) --orfs -ref $(EQ_DIR)/in/ref.v >$(PNR_OUT)/ref.log 2>&1
	@rm -rf $(RESULTS_DIR) $(REPORTS_DIR)

# ----------------------------------------------------------------------------
# Routed netlist against the RTL
# ----------------------------------------------------------------------------
# Two proofs in a chain. eqcheck refuses inputs in its working folder, so
# each job reads them from in/ one folder down:
#   EQ_DIR:        reference of the RTL against the synthesized netlist,
#                  registers free, guided by the stages, from a reset held
#                  for 8 clocks
#   EQ_DIR/routed: synthesized against routed netlist, register by register
# The first runs with the control rule off, because eqcheck finds no partner
# of its own for a register that drives clears, which both reset
# synchronizers do. Pulses on clock and clear nets between the RTL and the
# synthesized netlist are therefore not checked by a tool. The second keeps
# the rule, so the layout adds no pulse.
EQ_COMMON = \
	echo "verilog_design1_top: '$(DESIGN_NAME)'"; \
	echo "verilog_design2_top: '$(DESIGN_NAME)'"; \
	echo "liberty_files: [$$(printf "'%s', " $(WC_LIB_FILES) | sed 's/, $$//')]"; \
	echo "clock: ['clk']"; \
	echo "report_json: report.json"; \
	echo "threads: $(NUM_CORES)"; \
	echo "budget_wall_s: $(EQ_WALL)"

.PHONY: lq-eqcheck-rtl lq-eqcheck-routed
lq-eqcheck-rtl:
	@rm -f $(EQ_DIR)/job.yaml $(EQ_DIR)/report.json $(EQ_DIR)/eqcheck.log $(EQ_DIR)/in/netlist.v
	cp $(PNR_OUT)/netlist.v $(EQ_DIR)/in/netlist.v
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
	  $(EQ_COMMON); \
	  echo "mode: replace"; \
	  echo "reset: {rst_n: 0}"; \
	  echo "reset_cycles: 8"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "control_rule: off"; \
	  echo "hints: ['stages']"; \
	} >$(EQ_DIR)/job.yaml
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
	  $(EQ_COMMON); \
	} >$(EQ_DIR)/routed/job.yaml
	cd $(EQ_DIR)/routed && $(EQCHECK) --config job.yaml >eqcheck.log 2>&1
