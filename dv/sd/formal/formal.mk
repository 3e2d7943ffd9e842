# ============================================================================
# formal.mk : Lorca-SD span tree and fold proofs
# ============================================================================

SBY              ?= sby
BUILD            ?= build
SD_FORMAL_DIR    ?= $(BUILD)/sd/formal
SD_FORMAL_TASKS  ?= tree tag fold fold_path fold_serial

# The tasks run side by side, each in its own folder. sby exits non-zero on
# anything but a pass, and each status file is checked too.
.PHONY: sd_formal
sd_formal:
	@mkdir -p $(SD_FORMAL_DIR)
	@echo $(SD_FORMAL_TASKS) | tr ' ' '\n' | xargs -P 5 -I TASK sh -c \
	  '$(SBY) -f -d $(SD_FORMAL_DIR)/TASK dv/sd/formal/lq_sd.sby TASK > $(SD_FORMAL_DIR)/TASK.log 2>&1' \
	  || true
	@status=0; \
	for task in $(SD_FORMAL_TASKS); do \
	  result=$$(cat $(SD_FORMAL_DIR)/$$task/status 2>/dev/null || echo "no status"); \
	  if echo "$$result" | grep -q '^PASS'; then \
	    echo "PASS sd_formal $$task"; \
	  else \
	    echo "FAIL sd_formal $$task ($$result), see $(SD_FORMAL_DIR)/$$task.log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
