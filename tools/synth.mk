# ============================================================================
# synth.mk : synthesis of the equalizer, Lorca-SD and Lorca-TIC for ASAP7
# ============================================================================

ASAP7_LIB_DIR  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CORNER   ?= SS
SYNTH_LANES    ?= 160
SYNTH_TOPS     ?= $(TOPS) $(SD_TOP) $(TIC_TOP)
SD_SYNTH_SIZE  ?= 320/32/10
TIC_SYNTH_SIZE ?= 160/16
SYNTH_LIBS      = $(foreach kind,AO INVBUF OA SIMPLE SEQ,$(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_$(kind)_RVT_$(SYNTH_CORNER)_nldm_2*.lib*))
SYNTH_DONT_USE  = '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'

# Lorca-SD and Lorca-TIC take their own sizes, as LANES/BLOCK/ADAPT_LANES and
# LANES/SUBADCS, and constraints
.PHONY: tool-synth
tool-synth:
	@mkdir -p $(BUILD)/synth
	@test -n "$(SYNTH_LIBS)" || { echo "FAIL synth: no ASAP7 $(SYNTH_CORNER) libraries in $(ASAP7_LIB_DIR)"; exit 1; }
	@fail=0; \
	for top in $(SYNTH_TOPS); do \
	  if [ $$top = $(SD_TOP) ]; then \
	    set -- $$(echo $(SD_SYNTH_SIZE) | tr / ' '); \
	    size="-G LANES=$$1 -G BLOCK=$$2 -G ADAPT_LANES=$$3"; sdc=syn/lq_sd.sdc; lanes=$$1; \
	  elif [ $$top = $(TIC_TOP) ]; then \
	    set -- $$(echo $(TIC_SYNTH_SIZE) | tr / ' '); \
	    size="-G LANES=$$1 -G SUBADCS=$$2"; sdc=syn/lq_tic.sdc; lanes=$$1; \
	  else \
	    size="-G LANES=$(SYNTH_LANES)"; sdc=syn/lq_eq.sdc; lanes=$(SYNTH_LANES); \
	  fi; \
	  out=$(BUILD)/synth/$$top.$$lanes; \
	  if $(GATESYN) --top $$top $$size -f rtl/$$top.f \
	      $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
	      $(foreach cell,$(SYNTH_DONT_USE),--dont-use $(cell)) \
	      --sdc $$sdc --same-polarity --threads $(JOBS) \
	      --stat $$out.stat -o $$out.v >$$out.log 2>&1; then \
	    echo "PASS synth $$top LANES=$$lanes"; \
	  else \
	    echo "FAIL synth $$top LANES=$$lanes (see $$out.log)"; fail=1; \
	  fi; \
	done; \
	exit $$fail
