# ============================================================================
# pnr-flow.mk : gatesyn and eqcheck steps inside the stock flow
# ============================================================================

# Read beside the stock flow's Makefile, so that gatesyn --orfs takes the
# exported variables of syn/pnr/config.mk. RESULTS_DIR and REPORTS_DIR must
# start empty for it.

GATESYN    ?= gatesyn
EQCHECK    ?= eqcheck
EQ_WALL    ?= 3600
PNR_OUT    ?= $(WORK_HOME)/gatesyn
EQ_DIR      = $(PNR_OUT)/eq

# ----------------------------------------------------------------------------
# Netlist and equivalence reference
# ----------------------------------------------------------------------------
# The stages folder guides eqcheck and has to lie below its working folder.
.PHONY: lq-netlist
lq-netlist:
	@rm -rf $(PNR_OUT) $(RESULTS_DIR) $(REPORTS_DIR)
	@mkdir -p $(EQ_DIR)/in $(RESULTS_DIR) $(REPORTS_DIR)
	SYNTH_GATESYN_STAGES=$(EQ_DIR)/stages $(GATESYN) --orfs -o $(PNR_OUT)/netlist.v \
	  >$(PNR_OUT)/synth.log 2>&1
	cp $(REPORTS_DIR)/synth_stat.txt $(REPORTS_DIR)/synth_estimate.txt $(PNR_OUT)/
	$(GATESYN) --orfs -ref $(EQ_DIR)/in/ref.v >$(PNR_OUT)/ref.log 2>&1
	@rm -rf $(RESULTS_DIR) $(REPORTS_DIR)

# ----------------------------------------------------------------------------
# Routed netlist against the RTL
# ----------------------------------------------------------------------------
# eqcheck refuses inputs in its working folder, so they go one folder down.
# An x or undriven net that the reference findings name may take any value
# (golden_x: dont_care); the job says so in its pass line. Reset is held for
# 8 clocks, the count for which gatesyn picks power-up values.
EQ_LOOSE = ^(x|undriven|full_case|parallel_case)$$

.PHONY: lq-eqcheck
lq-eqcheck:
	@rm -f $(EQ_DIR)/in/final.v $(EQ_DIR)/job.yaml $(EQ_DIR)/report.json
	cp $(RESULTS_DIR)/6_final.v $(EQ_DIR)/in/final.v
	@libs=$$(printf "'%s', " $(WC_LIB_FILES)); \
	golden_x=free; \
	if awk '$$1 ~ /$(EQ_LOOSE)/ { found = 1 } END { exit !found }' $(EQ_DIR)/in/ref.v.found; then \
	  golden_x=dont_care; \
	fi; \
	{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/final.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(DESIGN_NAME)'"; \
	  echo "verilog_design2_top: '$(DESIGN_NAME)'"; \
	  echo "liberty_files: [$${libs%, }]"; \
	  echo "mode: replace"; \
	  echo "reset: {rst_n: 0}"; \
	  echo "reset_cycles: 8"; \
	  echo "golden_x: $$golden_x"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['stages']"; \
	  echo "report_json: report.json"; \
	  echo "threads: $(NUM_CORES)"; \
	  echo "budget_wall_s: $(EQ_WALL)"; \
	} >$(EQ_DIR)/job.yaml
	cd $(EQ_DIR) && $(EQCHECK) --config job.yaml >eqcheck.log 2>&1
