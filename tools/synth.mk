# ============================================================================
# synth.mk : synthesis of both variants for ASAP7
# ============================================================================

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CORNER  ?= SS
SYNTH_LANES   ?= 160
SYNTH_LIBS     = $(foreach kind,AO INVBUF OA SIMPLE SEQ,$(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(kind)_RVT_$(SYNTH_CORNER)_nldm_2*.lib*))
SYNTH_DONT_USE = '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'

.PHONY: tool-synth
tool-synth:
	@mkdir -p $(BUILD)/synth
	@test -n "$(SYNTH_LIBS)" || { echo "FAIL synth: no ASAP7 $(SYNTH_CORNER) libraries in $(ASAP7_LIB_DIR)"; exit 1; }
	@fail=0; \
	for top in $(TOPS); do \
	  out=$(BUILD)/synth/$$top.$(SYNTH_LANES); \
	  if $(GATESYN) --top $$top -G LANES=$(SYNTH_LANES) -f rtl/$$top.f \
	      $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
	      $(foreach cell,$(SYNTH_DONT_USE),--dont-use $(cell)) \
	      --sdc syn/lq_eq.sdc --same-polarity --threads $(JOBS) \
	      --stat $$out.stat -o $$out.v >$$out.log 2>&1; then \
	    echo "PASS synth $$top LANES=$(SYNTH_LANES)"; \
	  else \
	    echo "FAIL synth $$top LANES=$(SYNTH_LANES) (see $$out.log)"; fail=1; \
	  fi; \
	done; \
	exit $$fail
