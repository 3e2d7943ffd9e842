# ============================================================================
# reset.mk : lq_reset_sync unit testbench, late release of every flop
# ============================================================================

VERILATOR        ?= verilator
BUILD            ?= build
RESET_UNIT_DIR   ?= $(BUILD)/reset_unit
RESET_UNIT_SEED  ?= 1
RESET_UNIT_TOP   ?= lq_reset_sync
RESET_UNIT_RTL   ?= rtl/lq_reset_sync.v
RESET_UNIT_SRC   := $(RESET_UNIT_RTL) dv/unit/reset/tb_reset_sync.cpp

# The bench finds the flops through VPI and writes them, so every variable is
# public. Testbench warnings are not lint findings, so only errors stop the build
RESET_UNIT_FLAGS := --cc --exe --build --vpi --public-flat-rw -Wno-fatal -Wno-lint \
                    -Wno-style --x-assign unique --x-initial unique \
                    --top-module $(RESET_UNIT_TOP) --prefix Vdut -CFLAGS "-O1 -std=c++17"

$(RESET_UNIT_DIR)/tb_reset_sync: $(RESET_UNIT_SRC)
	@mkdir -p $(RESET_UNIT_DIR)
	@$(VERILATOR) $(RESET_UNIT_FLAGS) --Mdir $(RESET_UNIT_DIR) -o tb_reset_sync \
	  $(abspath $(RESET_UNIT_SRC)) > $(RESET_UNIT_DIR).build.log 2>&1 \
	  || { tail -n 20 $(RESET_UNIT_DIR).build.log; exit 1; }

.PHONY: reset_unit_build reset_unit
reset_unit_build: $(RESET_UNIT_DIR)/tb_reset_sync

# A bench that does not build or stops without its summary line counts as one
# failure
reset_unit:
	@$(MAKE) --no-print-directory -k reset_unit_build || true
	@passed=0; failed=0; dir=$(RESET_UNIT_DIR); \
	if ! $(MAKE) --no-print-directory -q $$dir/tb_reset_sync 2> /dev/null; then \
	  echo "FAIL reset_unit: does not build, see $$dir.build.log"; failed=1; \
	else \
	  $$dir/tb_reset_sync +seed=$(RESET_UNIT_SEED) > $$dir.log 2>&1; \
	  grep -v -E '^[0-9]+ passed, [0-9]+ failed$$' $$dir.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$dir.log | tail -n 1); \
	  if [ -z "$$line" ]; then echo "FAIL reset_unit: no summary line"; failed=1; \
	  else passed=$$(echo $$line | cut -d' ' -f1); failed=$$(echo $$line | cut -d' ' -f3); fi; \
	fi; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
