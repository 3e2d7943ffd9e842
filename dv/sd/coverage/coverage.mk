# ============================================================================
# coverage.mk : Lorca-SD code coverage and cover points
# ============================================================================

SD_COV_DIR     := $(BUILD)/sd/coverage
SD_COV_CONFIGS ?= covsd32 covsd8
SD_COV_SEED    ?= 1
SD_COV_LIMIT   ?= 90
# The simulator otherwise skips a run whose sources were saved unchanged and
# leaves Vtop.mk older than them, so the binary would never count as built.
SD_COV_FLAGS   := --coverage-line --coverage-user --no-skip-identical +define+LQ_SD_COVERAGE
SD_COV_DEFINES := -DSD_COVERAGE

.PHONY: sd_coverage

# The 8-lane size adds BLOCK 4 and a stride of one sample per adaptation
# lane, which reach no line of their own but run every cover point again.
$(eval $(call SD_TB_CONFIG_RULE,covsd32,32,32,8,$(SD_COV_FLAGS),$(SD_COV_DEFINES)))
$(eval $(call SD_TB_CONFIG_RULE,covsd8,8,4,8,$(SD_COV_FLAGS),$(SD_COV_DEFINES)))

# Every test of both sizes on one seed. Each test runs alone and writes its
# data under its own name, so a cover point can be traced to its tests. A
# binary older than its sources is never run.
sd_coverage:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k \
	  $(foreach config,$(SD_COV_CONFIGS),$(SD_TB_DIR)/$(config)/lq_sd_tb) || true
	@rm -rf $(SD_COV_DIR) && mkdir -p $(SD_COV_DIR)
	@status=0; infos=""; \
	for config in $(SD_COV_CONFIGS); do \
	  tb=$(SD_TB_DIR)/$$config/lq_sd_tb; \
	  if ! $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -q $$tb 2> /dev/null; then \
	    echo "FAIL sd_coverage $$config: does not build, see $(SD_TB_DIR)/$$config/*.log"; \
	    status=1; continue; fi; \
	  mkdir -p $(SD_COV_DIR)/$$config; \
	  $$tb --list > $(SD_COV_DIR)/$$config/tests.txt || \
	    { echo "FAIL sd_coverage $$config: no test list"; status=1; continue; }; \
	  xargs -P $(SD_TB_RUN_JOBS) -I NAME sh -c \
	    'mkdir -p $(SD_COV_DIR)/'$$config'/data/NAME; \
	     LQ_COVERAGE_DIR=$(abspath $(SD_COV_DIR))/'$$config'/data/NAME '$$tb' --test NAME \
	       --seed $(SD_COV_SEED) --timeout $(SD_TB_TIMEOUT) \
	       > $(SD_COV_DIR)/'$$config'/data/NAME/test.log 2>&1' \
	    < $(SD_COV_DIR)/$$config/tests.txt; \
	  while read -r test; do \
	    log=$(SD_COV_DIR)/$$config/data/$$test/test.log; \
	    tail -n 1 $$log | grep -qE "^1 passed, 0 failed$$" || \
	      { echo "FAIL sd_coverage $$config $$test: test failed, see $$log"; status=1; }; \
	  done < $(SD_COV_DIR)/$$config/tests.txt; \
	  ls $(SD_COV_DIR)/$$config/data/*/*.dat > /dev/null 2>&1 || \
	    { echo "FAIL sd_coverage $$config: no data written"; status=1; continue; }; \
	  verilator_coverage --write-info $(SD_COV_DIR)/$$config.info \
	    $(SD_COV_DIR)/$$config/data/*/*.dat \
	    > $(SD_COV_DIR)/$$config.merge.log 2>&1 || \
	    { echo "FAIL sd_coverage $$config: merge failed, see $(SD_COV_DIR)/$$config.merge.log"; \
	      status=1; continue; }; \
	  infos="$$infos $$config=$(SD_COV_DIR)/$$config.info"; \
	done; \
	python3 dv/coverage/coverage_summary.py --exclude dv/sd/coverage/exclusions.tsv \
	  --tests dv/sd/coverage/cover_tests.tsv --files "rtl/lq_sd*.v" --variants "sd32 sd8" --per-file \
	  --limit $(SD_COV_LIMIT) --data $(SD_COV_DIR) --report $(SD_COV_DIR)/report.txt \
	  --configs "$(SD_COV_CONFIGS)" $$infos || status=1; \
	exit $$status
