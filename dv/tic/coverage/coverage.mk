# ============================================================================
# coverage.mk : Lorca-TIC code coverage and cover points
# ============================================================================

TIC_COV_DIR     := $(BUILD)/tic/coverage
TIC_COV_CONFIGS ?= covtic32 covtic8
TIC_COV_SEED    ?= 1
TIC_COV_LIMIT   ?= 90
# The simulator otherwise skips a run whose sources were saved unchanged and
# leaves Vtop.mk older than them, so the binary would never count as built.
TIC_COV_FLAGS   := --coverage-line --coverage-user --no-skip-identical +define+LQ_TIC_COVERAGE
TIC_COV_DEFINES := -DTIC_COVERAGE

.PHONY: tic_coverage

$(eval $(call TIC_TB_CONFIG_RULE,covtic32,32,16,$(TIC_COV_FLAGS),$(TIC_COV_DEFINES)))
$(eval $(call TIC_TB_CONFIG_RULE,covtic8,8,4,$(TIC_COV_FLAGS),$(TIC_COV_DEFINES)))

# Every test of both sizes on one seed. Each test runs alone and writes its
# data under its own name, so a cover point can be traced to its tests. A
# binary older than its sources is never run.
tic_coverage:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k \
	  $(foreach config,$(TIC_COV_CONFIGS),$(TIC_TB_DIR)/$(config)/lq_tic_tb) || true
	@rm -rf $(TIC_COV_DIR) && mkdir -p $(TIC_COV_DIR)
	@status=0; infos=""; \
	for config in $(TIC_COV_CONFIGS); do \
	  tb=$(TIC_TB_DIR)/$$config/lq_tic_tb; \
	  if ! $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -q $$tb 2> /dev/null; then \
	    echo "FAIL tic_coverage $$config: does not build, see $(TIC_TB_DIR)/$$config/*.log"; \
	    status=1; continue; fi; \
	  mkdir -p $(TIC_COV_DIR)/$$config; \
	  $$tb --list > $(TIC_COV_DIR)/$$config/tests.txt || \
	    { echo "FAIL tic_coverage $$config: no test list"; status=1; continue; }; \
	  xargs -P $(TIC_TB_RUN_JOBS) -I NAME sh -c \
	    'mkdir -p $(TIC_COV_DIR)/'$$config'/data/NAME; \
	     LQ_COVERAGE_DIR=$(abspath $(TIC_COV_DIR))/'$$config'/data/NAME '$$tb' --test NAME \
	       --seed $(TIC_COV_SEED) --timeout $(TIC_TB_TIMEOUT) \
	       > $(TIC_COV_DIR)/'$$config'/data/NAME/test.log 2>&1' \
	    < $(TIC_COV_DIR)/$$config/tests.txt; \
	  while read -r test; do \
	    log=$(TIC_COV_DIR)/$$config/data/$$test/test.log; \
	    tail -n 1 $$log | grep -qE "^1 passed, 0 failed$$" || \
	      { echo "FAIL tic_coverage $$config $$test: test failed, see $$log"; status=1; }; \
	  done < $(TIC_COV_DIR)/$$config/tests.txt; \
	  ls $(TIC_COV_DIR)/$$config/data/*/*.dat > /dev/null 2>&1 || \
	    { echo "FAIL tic_coverage $$config: no data written"; status=1; continue; }; \
	  verilator_coverage --write-info $(TIC_COV_DIR)/$$config.info \
	    $(TIC_COV_DIR)/$$config/data/*/*.dat \
	    > $(TIC_COV_DIR)/$$config.merge.log 2>&1 || \
	    { echo "FAIL tic_coverage $$config: merge failed, see $(TIC_COV_DIR)/$$config.merge.log"; \
	      status=1; continue; }; \
	  infos="$$infos $$config=$(TIC_COV_DIR)/$$config.info"; \
	done; \
	python3 dv/coverage/coverage_summary.py --exclude dv/tic/coverage/exclusions.tsv \
	  --tests dv/tic/coverage/cover_tests.tsv --files "rtl/lq_tic*.v" --variants "tic32 tic8" \
	  --per-file --limit $(TIC_COV_LIMIT) --data $(TIC_COV_DIR) --report $(TIC_COV_DIR)/report.txt \
	  --configs "$(TIC_COV_CONFIGS)" $$infos || status=1; \
	exit $$status
