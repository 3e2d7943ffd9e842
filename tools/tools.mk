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

# Lorca-SD at the shipped and the per-landing size, as LANES/BLOCK/ADAPT_LANES
SD_ELAB_SIZES ?= 320/32/10 32/32/8

.PHONY: tool-elab-sd
tool-elab-sd:
	@mkdir -p $(BUILD)/elab
	@fail=0; \
	for size in $(SD_ELAB_SIZES); do \
	  set -- $$(echo $$size | tr / ' '); \
	  log=$(BUILD)/elab/$(SD_TOP).$$1.log; \
	  if $(GATESYN) lint --top $(SD_TOP) --rules chip --no-latches --check-all \
	      --threads 4 -G LANES=$$1 -G BLOCK=$$2 -G ADAPT_LANES=$$3 \
	      -f rtl/$(SD_TOP).f >$$log 2>&1; then \
	    echo "PASS elab $(SD_TOP) $$size"; \
	  else \
	    echo "FAIL elab $(SD_TOP) $$size (see $$log)"; tail -n 20 $$log; fail=1; \
	  fi; \
	done; \
	exit $$fail

# Lorca-TIC at the shipped and the per-landing size, as LANES/SUBADCS
TIC_ELAB_SIZES ?= 160/16 32/16

.PHONY: tool-elab-tic
tool-elab-tic:
	@mkdir -p $(BUILD)/elab
	@fail=0; \
	for size in $(TIC_ELAB_SIZES); do \
	  set -- $$(echo $$size | tr / ' '); \
	  log=$(BUILD)/elab/$(TIC_TOP).$$1.log; \
	  if $(GATESYN) lint --top $(TIC_TOP) --rules chip --no-latches --check-all \
	      --threads 4 -G LANES=$$1 -G SUBADCS=$$2 \
	      -f rtl/$(TIC_TOP).f >$$log 2>&1; then \
	    echo "PASS elab $(TIC_TOP) $$size"; \
	  else \
	    echo "FAIL elab $(TIC_TOP) $$size (see $$log)"; tail -n 20 $$log; fail=1; \
	  fi; \
	done; \
	exit $$fail

# ----------------------------------------------------------------------------
# Top-level tests on the second simulator
# ----------------------------------------------------------------------------
# The same harnesses and tests, the equalizer's, Lorca-SD's and Lorca-TIC's,
# verilated by poppy. Its build folder carries its own runtime headers (pvroot), which the
# harness objects must compile against.
ALT_CONFIGS     ?= ffe20 dfe20
ALT_SD_CONFIGS  ?= sd8 sd32
ALT_TIC_CONFIGS ?= tic8 tic32
ALT_SEED        ?= 1
ALT_DIR          = $(BUILD)/alt

.PHONY: test-alt
test-alt:
	@pass=0; fail=0; \
	for config in $(ALT_CONFIGS); do \
	  log=$(ALT_DIR)/$$config.build.log; mkdir -p $(ALT_DIR); \
	  if ! $(MAKE) --no-print-directory tb_build VERILATOR="$(POPPY) verilate" \
	      TB_ROOT=$(abspath $(ALT_DIR))/tb/$$config/pvroot BUILD=$(ALT_DIR) \
	      TB_CONFIGS=$$config >$$log 2>&1; then \
	    echo "FAIL poppy $$config: build (see $$log)"; fail=$$((fail + 1)); continue; \
	  fi; \
	  run=$(ALT_DIR)/$$config.run.log; \
	  $(ALT_DIR)/tb/$$config/lq_tb --seed $(ALT_SEED) --jobs $(TB_RUN_JOBS) >$$run 2>&1; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$run | tail -n 1); \
	  if [ -n "$$line" ] && echo "$$line" | grep -q ', 0 failed$$'; then \
	    echo "PASS poppy $$config ($$line)"; pass=$$((pass + 1)); \
	  else \
	    echo "FAIL poppy $$config ($${line:-no summary line}, see $$run)"; fail=$$((fail + 1)); \
	  fi; \
	done; \
	for config in $(ALT_SD_CONFIGS); do \
	  log=$(ALT_DIR)/$$config.build.log; mkdir -p $(ALT_DIR); \
	  if ! $(MAKE) --no-print-directory sd_tb_build VERILATOR="$(POPPY) verilate" \
	      SD_TB_ROOT=$(abspath $(ALT_DIR))/sd/tb/$$config/pvroot BUILD=$(ALT_DIR) \
	      SD_TB_CONFIGS=$$config >$$log 2>&1; then \
	    echo "FAIL poppy $$config: build (see $$log)"; fail=$$((fail + 1)); continue; \
	  fi; \
	  run=$(ALT_DIR)/$$config.run.log; \
	  $(ALT_DIR)/sd/tb/$$config/lq_sd_tb --seed $(ALT_SEED) --jobs $(TB_RUN_JOBS) >$$run 2>&1; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$run | tail -n 1); \
	  if [ -n "$$line" ] && echo "$$line" | grep -q ', 0 failed$$'; then \
	    echo "PASS poppy $$config ($$line)"; pass=$$((pass + 1)); \
	  else \
	    echo "FAIL poppy $$config ($${line:-no summary line}, see $$run)"; fail=$$((fail + 1)); \
	  fi; \
	done; \
	for config in $(ALT_TIC_CONFIGS); do \
	  log=$(ALT_DIR)/$$config.build.log; mkdir -p $(ALT_DIR); \
	  if ! $(MAKE) --no-print-directory tic_tb_build VERILATOR="$(POPPY) verilate" \
	      TIC_TB_ROOT=$(abspath $(ALT_DIR))/tic/tb/$$config/pvroot BUILD=$(ALT_DIR) \
	      TIC_TB_CONFIGS=$$config >$$log 2>&1; then \
	    echo "FAIL poppy $$config: build (see $$log)"; fail=$$((fail + 1)); continue; \
	  fi; \
	  run=$(ALT_DIR)/$$config.run.log; \
	  $(ALT_DIR)/tic/tb/$$config/lq_tic_tb --seed $(ALT_SEED) --jobs $(TB_RUN_JOBS) >$$run 2>&1; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$run | tail -n 1); \
	  if [ -n "$$line" ] && echo "$$line" | grep -q ', 0 failed$$'; then \
	    echo "PASS poppy $$config ($$line)"; pass=$$((pass + 1)); \
	  else \
	    echo "FAIL poppy $$config ($${line:-no summary line}, see $$run)"; fail=$$((fail + 1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0
