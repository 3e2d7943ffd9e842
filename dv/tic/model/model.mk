# ============================================================================
# model.mk : self-check of the lq_tic reference model
# ============================================================================

BUILD           ?= build
TIC_MODEL_DIR   := $(BUILD)/tic/model
TIC_MODEL_SRC   := dv/tic/model
TIC_MODEL_CXX   ?= g++
TIC_MODEL_FLAGS := -O2 -std=c++17 -Wall -Wextra
TIC_MODEL_LIB   := $(filter-out %_test.cpp,$(wildcard $(TIC_MODEL_SRC)/*.cpp))
TIC_MODEL_HDR   := $(wildcard $(TIC_MODEL_SRC)/*.h)

.PHONY: tic_model_test

$(TIC_MODEL_DIR)/lq_tic_model_test: $(TIC_MODEL_SRC)/lq_tic_model_test.cpp $(TIC_MODEL_LIB) \
    $(TIC_MODEL_HDR)
	@mkdir -p $(TIC_MODEL_DIR)
	$(TIC_MODEL_CXX) $(TIC_MODEL_FLAGS) -I$(TIC_MODEL_SRC) -o $@ \
	  $(TIC_MODEL_SRC)/lq_tic_model_test.cpp $(TIC_MODEL_LIB)

tic_model_test: $(TIC_MODEL_DIR)/lq_tic_model_test
	$(TIC_MODEL_DIR)/lq_tic_model_test
