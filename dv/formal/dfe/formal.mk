# ============================================================================
# formal.mk : DFE proof against the serial recursion
# ============================================================================

SBY              ?= sby
BUILD            ?= build
FORMAL_DIR       ?= $(BUILD)/formal
FORMAL_DFE_TASKS := prove prove20 cover

# sby exits non-zero on anything but a pass, and each status file is checked too
.PHONY: formal_dfe
formal_dfe:
	@mkdir -p $(FORMAL_DIR)
	@status=0; \
	for task in $(FORMAL_DFE_TASKS); do \
	  $(SBY) -f -d $(FORMAL_DIR)/dfe_$$task dv/formal/dfe/lq_dfe.sby $$task \
	    > $(FORMAL_DIR)/dfe_$$task.log 2>&1; \
	  if grep -q '^PASS' $(FORMAL_DIR)/dfe_$$task/status 2>/dev/null; then \
	    echo "PASS formal_dfe $$task"; \
	  else \
	    echo "FAIL formal_dfe $$task, see $(FORMAL_DIR)/dfe_$$task.log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
