# ============================================================================
# formal.mk : Lorca-TIC statistics, loop and settle proofs
# ============================================================================

TIC_FORMAL_DIR   ?= $(BUILD)/tic/formal
TIC_FORMAL_TASKS ?= stats loop_codes loop_sums settle

# The tasks run side by side, each in its own folder. sby exits non-zero on
# anything but a pass, and each status file is checked too.
.PHONY: tic_formal
tic_formal:
	@mkdir -p $(TIC_FORMAL_DIR)
	@echo $(TIC_FORMAL_TASKS) | tr ' ' '\n' | xargs -P 4 -I TASK sh -c \
	  '$(SBY) -f -d $(TIC_FORMAL_DIR)/TASK dv/tic/formal/lq_tic.sby TASK > $(TIC_FORMAL_DIR)/TASK.log 2>&1' \
	  || true
	@status=0; \
	for task in $(TIC_FORMAL_TASKS); do \
	  result=$$(cat $(TIC_FORMAL_DIR)/$$task/status 2>/dev/null || echo "no status"); \
	  if echo "$$result" | grep -q '^PASS'; then \
	    echo "PASS tic_formal $$task"; \
	  else \
	    echo "FAIL tic_formal $$task ($$result), see $(TIC_FORMAL_DIR)/$$task.log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
