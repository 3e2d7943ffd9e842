# ============================================================================
# model.mk : self-check of the lq_sd reference model
# ============================================================================

BUILD          ?= build
SD_MODEL_DIR   := $(BUILD)/sd/model
SD_MODEL_SRC   := dv/sd/model
SD_MODEL_CXX   ?= g++
SD_MODEL_FLAGS := -O2 -std=c++17 -Wall -Wextra
SD_MODEL_LIB   := $(filter-out %_test.cpp,$(wildcard $(SD_MODEL_SRC)/*.cpp))
SD_MODEL_HDR   := $(wildcard $(SD_MODEL_SRC)/*.h)

.PHONY: sd_model_test

$(SD_MODEL_DIR)/lq_sd_model_test: $(SD_MODEL_SRC)/lq_sd_model_test.cpp $(SD_MODEL_LIB) $(SD_MODEL_HDR)
	@mkdir -p $(SD_MODEL_DIR)
	$(SD_MODEL_CXX) $(SD_MODEL_FLAGS) -I$(SD_MODEL_SRC) -o $@ $(SD_MODEL_SRC)/lq_sd_model_test.cpp $(SD_MODEL_LIB)

sd_model_test: $(SD_MODEL_DIR)/lq_sd_model_test
	$(SD_MODEL_DIR)/lq_sd_model_test
