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

# Every test of a coverage build alone on one seed, each writing its data
# under its own name, so a cover point can be traced to its tests. The joined
# log ends with the summary line of all tests. make test takes this log as its
# run of that seed on ffe20 and dfe20, because the coverage builds hold the
# same RTL and checkers, so the seed is not run twice.
$(COV_DIR)/%/seed$(COV_SEED).log: $(TB_DIR)/%/lq_tb dv/tests/cases/noise_levels.txt
	@rm -rf $(COV_DIR)/$* && mkdir -p $(COV_DIR)/$*
	@$< --list > $(COV_DIR)/$*/tests.txt
	@xargs -P $(TB_RUN_JOBS) -I NAME sh -c \
	  'mkdir -p $(COV_DIR)/$*/data/NAME; \
	   LQ_COVERAGE_DIR=$(abspath $(COV_DIR))/$*/data/NAME $< --test NAME \
	     --seed $(COV_SEED) --timeout $(TB_TIMEOUT) > $(COV_DIR)/$*/data/NAME/test.log 2>&1' \
	  < $(COV_DIR)/$*/tests.txt
	@passed=0; failed=0; \
	while read -r test; do \
	  log=$(COV_DIR)/$*/data/$$test/test.log; \
	  grep -vE "^[0-9]+ passed, [0-9]+ failed$$" $$log >> $@.tmp; \
	  if tail -n 1 $$log | grep -qE "^1 passed, 0 failed$$"; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "FAIL $* $$test: see $$log" >> $@.tmp; fi; \
	done < $(COV_DIR)/$*/tests.txt; \
	echo "$$passed passed, $$failed failed" >> $@.tmp; \
	mv $@.tmp $@

# Both variants. A binary older than its sources is never run, and runs left
# by make test are taken when their binary has not changed since.
coverage:
	@$(MAKE) --no-print-directory -k $(foreach config,$(COV_CONFIGS),$(COV_DIR)/$(config)/seed$(COV_SEED).log) \
	  || true
	@status=0; infos=""; \
	for config in $(COV_CONFIGS); do \
	  tb=$(TB_DIR)/$$config/lq_tb; \
	  if ! $(MAKE) --no-print-directory -q $$tb 2> /dev/null; then \
	    echo "FAIL coverage $$config: does not build, see $(TB_DIR)/$$config/*.log"; \
	    status=1; continue; fi; \
	  if ! $(MAKE) --no-print-directory -q $(COV_DIR)/$$config/seed$(COV_SEED).log 2> /dev/null; then \
	    echo "FAIL coverage $$config: the runs of seed $(COV_SEED) did not complete"; \
	    status=1; continue; fi; \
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
