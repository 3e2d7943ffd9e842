# ============================================================================
# formal.mk : commit and tag proof of the coefficient sets
# ============================================================================

FORMAL_COEF_TASKS := prove cover

.PHONY: formal_coef
formal_coef:
	@mkdir -p $(FORMAL_DIR)
	@status=0; \
	for task in $(FORMAL_COEF_TASKS); do \
	  $(SBY) -f -d $(FORMAL_DIR)/coef_$$task dv/formal/coef/lq_coef.sby $$task \
	    > $(FORMAL_DIR)/coef_$$task.log 2>&1; \
	  if grep -q '^PASS' $(FORMAL_DIR)/coef_$$task/status 2>/dev/null; then \
	    echo "PASS formal_coef $$task"; \
	  else \
	    echo "FAIL formal_coef $$task, see $(FORMAL_DIR)/coef_$$task.log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
