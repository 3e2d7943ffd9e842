# ============================================================================
# formal.mk : ready, reset and refusal proof of the APB port
# ============================================================================

FORMAL_APB_TASKS := prove_ffe prove_dfe cover

.PHONY: formal_apb
formal_apb:
	@mkdir -p $(FORMAL_DIR)
	@status=0; \
	for task in $(FORMAL_APB_TASKS); do \
	  $(SBY) -f -d $(FORMAL_DIR)/apb_$$task dv/formal/apb/lq_apb.sby $$task \
	    > $(FORMAL_DIR)/apb_$$task.log 2>&1; \
	  if grep -q '^PASS' $(FORMAL_DIR)/apb_$$task/status 2>/dev/null; then \
	    echo "PASS formal_apb $$task"; \
	  else \
	    echo "FAIL formal_apb $$task, see $(FORMAL_DIR)/apb_$$task.log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
