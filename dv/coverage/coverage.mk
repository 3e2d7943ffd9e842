# ============================================================================
# coverage.mk : code coverage and cover points of the top-level tests
# ============================================================================

COV_DIR     := $(BUILD)/coverage
COV_CONFIGS ?= covffe20 covdfe20
COV_SEED    ?= 1
COV_LIMIT   ?= 90
# The simulator otherwise skips a run whose sources were saved unchanged and
# leaves Vtop.mk older than them, so the binary would never count as built.
COV_FLAGS   := --coverage-line --coverage-user --no-skip-identical
COV_DEFINES := -DLQ_COVERAGE

.PHONY: coverage

$(eval $(call TB_CONFIG_RULE,covffe20,lq_eq_ffe,20,0,$(COV_FLAGS),$(COV_DEFINES)))
$(eval $(call TB_CONFIG_RULE,covdfe20,lq_eq_dfe,20,1,$(COV_FLAGS),$(COV_DEFINES)))

# Every test of both variants on one seed. Each test runs alone and writes
# its data under its own name, so a cover point can be traced to its tests.
# A binary older than its sources is never run.
coverage:
	@$(MAKE) --no-print-directory -k $(foreach config,$(COV_CONFIGS),$(TB_DIR)/$(config)/lq_tb) || true
	@rm -rf $(COV_DIR) && mkdir -p $(COV_DIR)
	@status=0; infos=""; \
	for config in $(COV_CONFIGS); do \
	  tb=$(TB_DIR)/$$config/lq_tb; \
	  if ! $(MAKE) --no-print-directory -q $$tb 2> /dev/null; then \
	    echo "FAIL coverage $$config: does not build, see $(TB_DIR)/$$config/*.log"; \
	    status=1; continue; fi; \
	  mkdir -p $(COV_DIR)/$$config; \
	  $$tb --list > $(COV_DIR)/$$config/tests.txt || \
	    { echo "FAIL coverage $$config: no test list"; status=1; continue; }; \
	  xargs -P $(TB_RUN_JOBS) -I NAME sh -c \
	    'mkdir -p $(COV_DIR)/'$$config'/data/NAME; \
	     LQ_COVERAGE_DIR=$(abspath $(COV_DIR))/'$$config'/data/NAME '$$tb' --test NAME \
	       --seed $(COV_SEED) --timeout $(TB_TIMEOUT) > $(COV_DIR)/'$$config'/data/NAME/test.log 2>&1' \
	    < $(COV_DIR)/$$config/tests.txt; \
	  while read -r test; do \
	    log=$(COV_DIR)/$$config/data/$$test/test.log; \
	    tail -n 1 $$log | grep -qE "^1 passed, 0 failed$$" || \
	      { echo "FAIL coverage $$config $$test: test failed, see $$log"; status=1; }; \
	  done < $(COV_DIR)/$$config/tests.txt; \
	  ls $(COV_DIR)/$$config/data/*/*.dat > /dev/null 2>&1 || \
	    { echo "FAIL coverage $$config: no data written"; status=1; continue; }; \
	  verilator_coverage --write-info $(COV_DIR)/$$config.info $(COV_DIR)/$$config/data/*/*.dat \
	    > $(COV_DIR)/$$config.merge.log 2>&1 || \
	    { echo "FAIL coverage $$config: merge failed, see $(COV_DIR)/$$config.merge.log"; \
	      status=1; continue; }; \
	  infos="$$infos $$config=$(COV_DIR)/$$config.info"; \
	done; \
	python3 dv/coverage/coverage_summary.py --exclude dv/coverage/exclusions.tsv \
	  --tests dv/coverage/cover_tests.tsv \
	  --limit $(COV_LIMIT) --data $(COV_DIR) --report $(COV_DIR)/report.txt \
	  --configs "$(COV_CONFIGS)" $$infos || status=1; \
	exit $$status
