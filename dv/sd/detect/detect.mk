# ============================================================================
# detect.mk : serial detector, detection stimuli and detection targets of lq_sd
# ============================================================================

SD_DET_DIR      := $(BUILD)/sd_detect
SD_DET_SRC      := dv/sd/detect
SD_DET_CXX      ?= g++
SD_DET_CXXFLAGS := -O2 -std=c++17 -pthread -Wall -Wextra
SD_DET_INC      := -I$(SD_DET_SRC) -Idv/channel
SD_DET_LIB      := $(SD_DET_SRC)/lq_sd_serial.cpp $(SD_DET_SRC)/lq_sd_stimulus.cpp dv/channel/lq_channel.cpp
SD_DET_HDR      := $(wildcard $(SD_DET_SRC)/*.h) dv/channel/lq_channel.h
SD_DET_LEVELS   := dv/tests/cases/sd_noise_levels.txt

.PHONY: sd_serial_check sd_noise_gen

# ----------------------------------------------------------------------------
# Host programs
# ----------------------------------------------------------------------------
$(SD_DET_DIR)/sd_serial_check: $(SD_DET_SRC)/sd_serial_check.cpp $(SD_DET_LIB) $(SD_DET_HDR)
	@mkdir -p $(SD_DET_DIR)
	$(SD_DET_CXX) $(SD_DET_CXXFLAGS) $(SD_DET_INC) -o $@ $(SD_DET_SRC)/sd_serial_check.cpp $(SD_DET_LIB)

$(SD_DET_DIR)/gen_sd_noise: $(SD_DET_SRC)/gen_sd_noise.cpp $(SD_DET_LIB) $(SD_DET_HDR)
	@mkdir -p $(SD_DET_DIR)
	$(SD_DET_CXX) $(SD_DET_CXXFLAGS) $(SD_DET_INC) -o $@ $(SD_DET_SRC)/gen_sd_noise.cpp $(SD_DET_LIB)

sd_serial_check: $(SD_DET_DIR)/sd_serial_check
	$(SD_DET_DIR)/sd_serial_check

# Rewrites the committed noise levels
sd_noise_gen: $(SD_DET_DIR)/gen_sd_noise
	$(SD_DET_DIR)/gen_sd_noise $(SD_DET_LEVELS)

# ----------------------------------------------------------------------------
# Detection targets on the Verilated top
# ----------------------------------------------------------------------------
SD_DET_JOBS    ?= 2
# The 2 km stimulus has no operating point near 1e-4 (known issues)
SD_DET_KNOWN   ?= 2km
SD_DET_BUILD_JOBS ?= 3
SD_DET_RUN_SRC := $(abspath $(SD_DET_SRC)/lq_sd_detect.cpp $(SD_DET_LIB))
SD_DET_RUN_INC := -I$(abspath $(SD_DET_SRC)) -I$(abspath dv/channel) -I$(abspath sw)

.PHONY: sd_detect sd_detect32

# Verilated functions are split at 2000 statements, so the model compiles at
# -O2 in less time than whole at -O1. -fcx-limited-range drops the recovery
# of complex products that come out NaN, which finite channel values never
# reach, so the optical stimuli are the same.
# $(1) folder, $(2) LANES, $(3) BLOCK, $(4) ADAPT_LANES
define SD_DET_RULE
$(SD_DET_DIR)/$(1)/lq_sd_detect: $(SD_DET_SRC)/lq_sd_detect.cpp $(SD_DET_LIB) $(SD_DET_HDR) sw/lq_sd_regs.h \
    rtl/lq_sd.f $(filter %.v,$(shell cat rtl/lq_sd.f)) $(wildcard rtl/include/*.vh)
	@mkdir -p $(SD_DET_DIR)/$(1)
	verilator --cc --exe --build -j $(SD_DET_BUILD_JOBS) -O3 --output-split-cfuncs 2000 \
	  -Wno-fatal -Wno-lint -Wno-style \
	  --top-module lq_sd -GLANES=$(2) -GBLOCK=$(3) -GADAPT_LANES=$(4) -Irtl/include -f rtl/lq_sd.f \
	  --Mdir $(SD_DET_DIR)/$(1) -o lq_sd_detect -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	  -CFLAGS "-O2 -fcx-limited-range -std=c++17 $(SD_DET_RUN_INC) -DLQ_SD_LANES=$(2) -DLQ_SD_BLOCK=$(3) -DLQ_SD_ADAPT_LANES=$(4)" \
	  $(SD_DET_RUN_SRC) > $(SD_DET_DIR)/$(1)/build.log 2>&1 || { tail -30 $(SD_DET_DIR)/$(1)/build.log; exit 1; }
endef

$(eval $(call SD_DET_RULE,lanes320,320,32,10))
$(eval $(call SD_DET_RULE,lanes32,32,32,8))

# Shipped size, outside CI
sd_detect: $(SD_DET_DIR)/lanes320/lq_sd_detect
	$(SD_DET_DIR)/lanes320/lq_sd_detect $(SD_DET_LEVELS) --jobs $(SD_DET_JOBS) \
	  $(foreach stimulus,$(SD_DET_KNOWN),--known $(stimulus))

sd_detect32: $(SD_DET_DIR)/lanes32/lq_sd_detect
	$(SD_DET_DIR)/lanes32/lq_sd_detect $(SD_DET_LEVELS) --jobs $(SD_DET_JOBS) \
	  $(foreach stimulus,$(SD_DET_KNOWN),--known $(stimulus))
