# ============================================================================
# formal.mk : token and commit proof of adaptation
# ============================================================================

FORMAL_ADAPT_TASKS := tokens_ffe tokens_dfe commits_ffe commits_dfe cover

.PHONY: formal_adapt
formal_adapt:
	@mkdir -p $(FORMAL_DIR)
	@status=0; \
	for task in $(FORMAL_ADAPT_TASKS); do \
	  $(SBY) -f -d $(FORMAL_DIR)/adapt_$$task dv/formal/adapt/lq_adapt.sby $$task \
	    > $(FORMAL_DIR)/adapt_$$task.log 2>&1; \
	  if grep -q '^PASS' $(FORMAL_DIR)/adapt_$$task/status 2>/dev/null; then \
	    echo "PASS formal_adapt $$task"; \
	  else \
	    echo "FAIL formal_adapt $$task, see $(FORMAL_DIR)/adapt_$$task.log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
