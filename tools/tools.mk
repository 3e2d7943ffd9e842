# ============================================================================
# tools.mk : commands of the team's synthesis and simulation tools
# ============================================================================

GATESYN ?= gatesyn
POPPY   ?= poppy

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# Chip rules refuse loops, multiple drivers and undriven nets; --no-latches
# refuses latches. Both tops are read at the shipped and the reduced size.
ELAB_LANES ?= 160 20

.PHONY: tool-elab
tool-elab:
	@mkdir -p $(BUILD)/elab
	@fail=0; \
	for top in $(TOPS); do \
	  for lanes in $(ELAB_LANES); do \
	    log=$(BUILD)/elab/$$top.$$lanes.log; \
	    if $(GATESYN) lint --top $$top --rules chip --no-latches --check-all \
	        --threads 4 -G LANES=$$lanes -f rtl/$$top.f >$$log 2>&1; then \
	      echo "PASS elab $$top LANES=$$lanes"; \
	    else \
	      echo "FAIL elab $$top LANES=$$lanes (see $$log)"; tail -n 20 $$log; fail=1; \
	    fi; \
	  done; \
	done; \
	exit $$fail
