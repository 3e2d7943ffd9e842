# ============================================================================
# mutants.mk : catching tests for the deliberate one-line faults
# ============================================================================

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_SEED  ?= lorca-eq-1
MUTANT_COUNT ?= 30
MUTANT_FILES ?= $(sort $(wildcard rtl/lq_*.v))

.PHONY: mutants_draw
.PHONY: mut_ffe_build mut_ffe mut_dfe_build mut_dfe
.PHONY: mut_top_ffe_build mut_top_ffe mut_top_dfe_build mut_top_dfe mut_top_build mut_top

# Appends rows only; rows already drawn stay
mutants_draw:
	python3 dv/mutants/draw.py --table $(MUTANT_TABLE) --seed $(MUTANT_SEED) \
	  --count $(MUTANT_COUNT) --test 'lq_ffe=mut_ffe' --test 'lq_dfe=mut_dfe' \
	  --test 'lq_slicer=mut_top_ffe' --test '.=mut_top' $(MUTANT_FILES)

# Reduced sizes keep one mutant under a few minutes
mut_ffe_build:
	@$(MAKE) --no-print-directory ffe_unit_build FFE_UNIT_LANES=20
mut_ffe:
	@$(MAKE) --no-print-directory ffe_unit FFE_UNIT_LANES=20
mut_dfe_build:
	@$(MAKE) --no-print-directory dfe_unit_build DFE_UNIT_LANES="20 8"
mut_dfe:
	@$(MAKE) --no-print-directory dfe_unit DFE_UNIT_LANES="20 8"
mut_top_ffe_build:
	@$(MAKE) --no-print-directory tb_build TB_CONFIGS=ffe20
mut_top_ffe:
	@$(MAKE) --no-print-directory tb_test TB_CONFIGS=ffe20 TB_SEEDS=1 TB_RUN_ARGS=--stop-on-fail
mut_top_dfe_build:
	@$(MAKE) --no-print-directory tb_build TB_CONFIGS=dfe20
mut_top_dfe:
	@$(MAKE) --no-print-directory tb_test TB_CONFIGS=dfe20 TB_SEEDS=1 TB_RUN_ARGS=--stop-on-fail
mut_top_build:
	@$(MAKE) --no-print-directory tb_build TB_CONFIGS="ffe20 dfe20"
mut_top:
	@$(MAKE) --no-print-directory tb_test TB_CONFIGS="ffe20 dfe20" TB_SEEDS=1 TB_RUN_ARGS=--stop-on-fail

# ----------------------------------------------------------------------------
# Surviving faults proved equivalent
# ----------------------------------------------------------------------------
# Each row of the table is applied to a copy of rtl/, and its unit is proved
# equal to the unmutated one by eqy at every lane count of the row. The unit
# is read with the files that carry its name. A proof that does not end in
# time, or cannot run, fails.
MUT_EQUIV_TABLE   := dv/mutants/equiv.tsv
MUT_EQUIV_IDS     ?= $(shell cut -f1 $(MUT_EQUIV_TABLE) | grep -E '^M[0-9]+$$')
MUT_EQUIV_DIR      = $(abspath $(BUILD))/mut_equiv
MUT_EQUIV_JOBS    ?= 3
MUT_EQUIV_TIMEOUT ?= 3600
EQY               ?= eqy

.PHONY: mut_equiv

mut_equiv:
	@status=0; \
	for id in $(MUT_EQUIV_IDS); do \
	  row=$$(grep -P "^$$id\t" $(MUTANT_TABLE)); \
	  unit=$$(grep -P "^$$id\t" $(MUT_EQUIV_TABLE) | cut -f2); \
	  lanes=$$(grep -P "^$$id\t" $(MUT_EQUIV_TABLE) | cut -f3); \
	  if [ -z "$$row" ] || [ -z "$$unit" ] || [ -z "$$lanes" ]; then \
	    echo "FAIL mut_equiv $$id: not in both tables"; status=1; continue; \
	  fi; \
	  file=$$(echo "$$row" | cut -f2); line=$$(echo "$$row" | cut -f3); \
	  old=$$(echo "$$row" | cut -f6); new=$$(echo "$$row" | cut -f7); \
	  dir=$(MUT_EQUIV_DIR)/$$id; \
	  rm -rf $$dir; mkdir -p $$dir; cp -r rtl $$dir/; \
	  if ! python3 dv/mutants/apply.py $$dir/$$file "$$line" "$$old" "$$new"; then \
	    echo "FAIL mut_equiv $$id: line $$file:$$line no longer holds the drawn text"; status=1; continue; \
	  fi; \
	  gold_files=$$(ls $(CURDIR)/rtl/$$unit.v $(CURDIR)/rtl/$${unit}_*.v 2>/dev/null | tr '\n' ' '); \
	  gate_files=$$(ls $$dir/rtl/$$unit.v $$dir/rtl/$${unit}_*.v 2>/dev/null | tr '\n' ' '); \
	  for count in $$lanes; do \
	    job=$$dir/lanes$$count; \
	    sed -e "s|@GOLD@|$(CURDIR)/rtl|g" -e "s|@GATE@|$$dir/rtl|g" -e "s|@LANES@|$$count|g" \
	      -e "s|@TOP@|$$unit|g" -e "s|@GOLD_FILES@|$$gold_files|" -e "s|@GATE_FILES@|$$gate_files|" \
	      dv/mutants/equiv.eqy > $$job.eqy; \
	    if (cd $$dir && timeout $(MUT_EQUIV_TIMEOUT) $(EQY) -f -j $(MUT_EQUIV_JOBS) lanes$$count.eqy \
	          > $$job.log 2>&1) && grep -q 'Successfully proved designs equivalent' $$job.log; then \
	      echo "PASS mut_equiv $$id $$unit LANES=$$count: proved equivalent"; \
	    else \
	      echo "FAIL mut_equiv $$id $$unit LANES=$$count: not proved (see $$job.log)"; status=1; \
	    fi; \
	  done; \
	done; \
	exit $$status

# Second draw, over the units added after the first one
MUTANT_SEED_2  ?= lorca-eq-2
MUTANT_COUNT_2 ?= 10
MUTANT_FILES_2 ?= $(sort $(wildcard rtl/lq_adapt*.v rtl/lq_timing.v rtl/lq_seq.v rtl/lq_monitor*.v \
                    rtl/lq_regs_adapt.v rtl/lq_regs_mon.v))

.PHONY: mutants_draw_2 mut_adapt_build mut_adapt

mutants_draw_2:
	python3 dv/mutants/draw.py --table $(MUTANT_TABLE) --seed $(MUTANT_SEED_2) \
	  --count $(MUTANT_COUNT_2) --test 'lq_adapt=mut_adapt' --test '.=mut_top' $(MUTANT_FILES_2)

mut_adapt_build:
	@$(MAKE) --no-print-directory adapt_unit_build ADAPT_UNIT_CFGS="ffe20 dfe20"
mut_adapt:
	@$(MAKE) --no-print-directory adapt_unit ADAPT_UNIT_CFGS="ffe20 dfe20"

# Lorca-SD draw, over its own units; the span tree rows go to its unit bench
MUTANT_SEED_SD  ?= lorca-sd-1
MUTANT_COUNT_SD ?= 30
MUTANT_FILES_SD ?= $(sort $(wildcard rtl/lq_sd*.v))

.PHONY: mutants_draw_sd mut_sd_tree_build mut_sd_tree mut_sd_top_build mut_sd_top mut_sd_size_build \
	mut_sd_size

mutants_draw_sd:
	python3 dv/mutants/draw.py --table $(MUTANT_TABLE) --seed $(MUTANT_SEED_SD) \
	  --count $(MUTANT_COUNT_SD) --test 'lq_sd_(tree|product)=mut_sd_tree' \
	  --test 'lq_sd\.v=mut_sd_size' --test '.=mut_sd_top' \
	  $(MUTANT_FILES_SD)

mut_sd_tree_build:
	@$(MAKE) --no-print-directory sd_tree_unit_build
mut_sd_tree:
	@$(MAKE) --no-print-directory sd_tree_unit
mut_sd_top_build:
	@$(MAKE) --no-print-directory sd_tb_build SD_TB_CONFIGS="sd8 sd32 sd40"
mut_sd_top:
	@$(MAKE) --no-print-directory sd_tb_test SD_TB_CONFIGS="sd8 sd32 sd40" SD_TB_SEEDS=1
mut_sd_size_build: mut_sd_top_build
mut_sd_size:
	@$(MAKE) --no-print-directory lint-sd-sizes
	@$(MAKE) --no-print-directory mut_sd_top

# Stages of mut_sd_top and mut_sd_size, one configuration each, which run.sh
# runs from the smallest. The harness has no option to stop at the first
# failure, so every stage runs all of its tests on seed 1.
MUT_SD_STAGES := mut_sd_sizes mut_sd_top_sd8 mut_sd_top_sd32 mut_sd_top_sd40

.PHONY: $(MUT_SD_STAGES) $(addsuffix _build,$(MUT_SD_STAGES))

mut_sd_sizes_build:
	@true
mut_sd_sizes:
	@$(MAKE) --no-print-directory lint-sd-sizes
mut_sd_top_sd8_build:
	@$(MAKE) --no-print-directory sd_tb_build SD_TB_CONFIGS=sd8
mut_sd_top_sd8:
	@$(MAKE) --no-print-directory sd_tb_test SD_TB_CONFIGS=sd8 SD_TB_SEEDS=1
mut_sd_top_sd32_build:
	@$(MAKE) --no-print-directory sd_tb_build SD_TB_CONFIGS=sd32
mut_sd_top_sd32:
	@$(MAKE) --no-print-directory sd_tb_test SD_TB_CONFIGS=sd32 SD_TB_SEEDS=1
mut_sd_top_sd40_build:
	@$(MAKE) --no-print-directory sd_tb_build SD_TB_CONFIGS=sd40
mut_sd_top_sd40:
	@$(MAKE) --no-print-directory sd_tb_test SD_TB_CONFIGS=sd40 SD_TB_SEEDS=1

# Lorca-TIC draw, over its own units; the statistics rows go to its unit
# bench and the top's size check to the refused sizes
MUTANT_SEED_TIC  ?= lorca-tic-1
MUTANT_COUNT_TIC ?= 30
MUTANT_FILES_TIC ?= $(sort $(wildcard rtl/lq_tic*.v))

.PHONY: mutants_draw_tic mut_tic_stats_build mut_tic_stats mut_tic_top_build mut_tic_top \
	mut_tic_size_build mut_tic_size

mutants_draw_tic:
	python3 dv/mutants/draw.py --table $(MUTANT_TABLE) --seed $(MUTANT_SEED_TIC) \
	  --count $(MUTANT_COUNT_TIC) --test 'lq_tic_stats=mut_tic_stats' --test 'lq_tic\.v=mut_tic_size' \
	  --test '.=mut_tic_top' \
	  $(MUTANT_FILES_TIC)

mut_tic_stats_build:
	@$(MAKE) --no-print-directory tic_stats_unit_build
mut_tic_stats:
	@$(MAKE) --no-print-directory tic_stats_unit
mut_tic_top_build:
	@$(MAKE) --no-print-directory tic_tb_build TIC_TB_CONFIGS="tic8 tic32"
mut_tic_top:
	@$(MAKE) --no-print-directory tic_tb_test TIC_TB_CONFIGS="tic8 tic32" TIC_TB_SEEDS=1
mut_tic_size_build: mut_tic_top_build
mut_tic_size:
	@$(MAKE) --no-print-directory lint-tic-sizes
	@$(MAKE) --no-print-directory mut_tic_top

# Stages of mut_tic_top and mut_tic_size, one configuration each, smallest
# first. Every stage runs all of its tests on seed 1.
MUT_TIC_STAGES := mut_tic_sizes mut_tic_top_tic8 mut_tic_top_tic32

.PHONY: $(MUT_TIC_STAGES) $(addsuffix _build,$(MUT_TIC_STAGES))

mut_tic_sizes_build:
	@true
mut_tic_sizes:
	@$(MAKE) --no-print-directory lint-tic-sizes
mut_tic_top_tic8_build:
	@$(MAKE) --no-print-directory tic_tb_build TIC_TB_CONFIGS=tic8
mut_tic_top_tic8:
	@$(MAKE) --no-print-directory tic_tb_test TIC_TB_CONFIGS=tic8 TIC_TB_SEEDS=1
mut_tic_top_tic32_build:
	@$(MAKE) --no-print-directory tic_tb_build TIC_TB_CONFIGS=tic32
mut_tic_top_tic32:
	@$(MAKE) --no-print-directory tic_tb_test TIC_TB_CONFIGS=tic32 TIC_TB_SEEDS=1

# ----------------------------------------------------------------------------
# Surviving faults proved equal from reset
# ----------------------------------------------------------------------------
# A fault in a reset value changes the register's next-state function, so the
# register-matched proof of mut_equiv cannot pass. Each row of this table is
# applied to a copy of rtl/, and the unit is proved equal to the unmutated one
# by a miter whose copies leave reset together and then share their inputs,
# with abc pdr in SBY. A proof that does not end in time, or cannot run, fails.
MUT_MITER_TABLE   := dv/mutants/miter.tsv
MUT_MITER_IDS     ?= $(shell cut -f1 $(MUT_MITER_TABLE) | grep -E '^M[0-9]+$$')
MUT_MITER_DIR      = $(abspath $(BUILD))/mut_miter
MUT_MITER_TIMEOUT ?= 3600
SBY               ?= sby

.PHONY: mut_miter

mut_miter:
	@status=0; \
	for id in $(MUT_MITER_IDS); do \
	  row=$$(grep -P "^$$id\t" $(MUTANT_TABLE)); \
	  entry=$$(grep -P "^$$id\t" $(MUT_MITER_TABLE)); \
	  if [ -z "$$row" ] || [ -z "$$entry" ]; then \
	    echo "FAIL mut_miter $$id: not in both tables"; status=1; continue; \
	  fi; \
	  unit=$$(echo "$$entry" | cut -f2); modules=$$(echo "$$entry" | cut -f3); \
	  params=$$(echo "$$entry" | cut -f4 | sed -E 's/([A-Z_]+)=([0-9]+)/-set \1 \2/g'); \
	  file=$$(echo "$$row" | cut -f2); line=$$(echo "$$row" | cut -f3); \
	  old=$$(echo "$$row" | cut -f6); new=$$(echo "$$row" | cut -f7); \
	  dir=$(MUT_MITER_DIR)/$$id; \
	  rm -rf $$dir; mkdir -p $$dir; cp -r rtl $$dir/; \
	  if ! python3 dv/mutants/apply.py $$dir/$$file "$$line" "$$old" "$$new"; then \
	    echo "FAIL mut_miter $$id: line $$file:$$line no longer holds the drawn text"; status=1; continue; \
	  fi; \
	  gold_files=$$(for m in $$modules; do printf '%s ' $(CURDIR)/rtl/$$m.v; done); \
	  gate_files=$$(for m in $$modules; do printf '%s ' $$dir/rtl/$$m.v; done); \
	  sed -e "s|@GOLD@|$(CURDIR)/rtl|g" -e "s|@GATE@|$$dir/rtl|g" -e "s|@TOP@|$$unit|g" \
	    -e "s|@PARAMS@|$$params|g" -e "s|@GOLD_FILES@|$$gold_files|" -e "s|@GATE_FILES@|$$gate_files|" \
	    -e "s|@WRAPPER@|$${unit}_miter.sv|" -e "s|@WRAPPER_PATH@|$(CURDIR)/dv/mutants/$${unit}_miter.sv|" \
	    dv/mutants/miter.sby > $$dir/miter.sby; \
	  if (cd $$dir && timeout $(MUT_MITER_TIMEOUT) $(SBY) -f miter.sby > miter.log 2>&1) && \
	      grep -q 'DONE (PASS' $$dir/miter.log; then \
	    echo "PASS mut_miter $$id $$unit $$(echo "$$entry" | cut -f4): proved equal from reset"; \
	  else \
	    echo "FAIL mut_miter $$id $$unit: not proved (see $$dir/miter.log)"; status=1; \
	  fi; \
	done; \
	exit $$status
