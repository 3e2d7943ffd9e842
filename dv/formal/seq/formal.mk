# ============================================================================
# formal.mk : bring-up bound, restart and bias proof of the sequencer
# ============================================================================

FORMAL_SEQ_TASKS := restart_ffe restart_dfe bound_ffe bound_dfe cover_restart cover_bound \
                    bias_ffe bias_dfe cover_bias

.PHONY: formal_seq
formal_seq:
	@mkdir -p $(FORMAL_DIR)
	@status=0; \
	for task in $(FORMAL_SEQ_TASKS); do \
	  $(SBY) -f -d $(FORMAL_DIR)/seq_$$task dv/formal/seq/lq_seq.sby $$task \
	    > $(FORMAL_DIR)/seq_$$task.log 2>&1; \
	  if grep -q '^PASS' $(FORMAL_DIR)/seq_$$task/status 2>/dev/null; then \
	    echo "PASS formal_seq $$task"; \
	  else \
	    echo "FAIL formal_seq $$task, see $(FORMAL_DIR)/seq_$$task.log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
