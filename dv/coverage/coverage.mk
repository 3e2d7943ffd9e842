# ============================================================================
# coverage.mk : line and branch coverage of the RTL by the top-level tests
# ============================================================================

COV_DIR     := $(BUILD)/coverage
COV_CONFIGS ?= covffe20 covdfe20
COV_SEED    ?= 1
COV_LIMIT   ?= 90
COV_FLAGS   := --coverage-line
COV_DEFINES := -DLQ_COVERAGE

.PHONY: coverage

$(eval $(call TB_CONFIG_RULE,covffe20,lq_eq_ffe,20,0,$(COV_FLAGS),$(COV_DEFINES)))
$(eval $(call TB_CONFIG_RULE,covdfe20,lq_eq_dfe,20,1,$(COV_FLAGS),$(COV_DEFINES)))

# Every test of both variants on one seed, each writing its own data file
coverage:
	@$(MAKE) --no-print-directory -k $(foreach config,$(COV_CONFIGS),$(TB_DIR)/$(config)/lq_tb) || true
	@rm -rf $(COV_DIR) && mkdir -p $(COV_DIR)/data
	@status=0; \
	for config in $(COV_CONFIGS); do \
	  if [ ! -x $(TB_DIR)/$$config/lq_tb ]; then \
	    echo "FAIL coverage $$config: does not build"; status=1; continue; fi; \
	  LQ_COVERAGE_DIR=$(abspath $(COV_DIR)/data) $(TB_DIR)/$$config/lq_tb --seed $(COV_SEED) \
	    --timeout $(TB_TIMEOUT) --jobs $(TB_RUN_JOBS) > $(COV_DIR)/$$config.log 2>&1; \
	  tail -n 1 $(COV_DIR)/$$config.log | grep -qE "^[0-9]+ passed, 0 failed$$" || \
	    { echo "FAIL coverage $$config: tests failed, see $(COV_DIR)/$$config.log"; status=1; }; \
	done; \
	ls $(COV_DIR)/data/*.dat > /dev/null 2>&1 || { echo "FAIL coverage: no data written"; exit 1; }; \
	verilator_coverage --write-info $(COV_DIR)/rtl.info $(COV_DIR)/data/*.dat > $(COV_DIR)/merge.log 2>&1 || \
	  { echo "FAIL coverage: merge failed, see $(COV_DIR)/merge.log"; exit 1; }; \
	python3 dv/coverage/coverage_summary.py $(COV_DIR)/rtl.info --exclude dv/coverage/exclusions.tsv \
	  --limit $(COV_LIMIT) --report $(COV_DIR)/missed.txt || status=1; \
	exit $$status
