# reference model: standalone tool, static library for the DPI and the unit drivers

BUILD ?= build
MODEL_DIR := $(BUILD)/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Imodel
MODEL_HDR := $(wildcard model/*.h)
MODEL_LIB_SRC := model/dvk_model_lib.cc model/dvk_model_dpi.cc
MODEL_LIB_OBJ := $(patsubst model/%.cc,$(MODEL_DIR)/%.o,$(MODEL_LIB_SRC))

.PHONY: model-build

model-build: $(MODEL_DIR)/dvk_model $(MODEL_DIR)/libdvk_model.a $(MODEL_DIR)/dvk_unit

$(MODEL_DIR)/%.o: model/%.cc $(MODEL_HDR)
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -fPIC -c $< -o $@

$(MODEL_DIR)/libdvk_model.a: $(MODEL_LIB_OBJ)
	ar rcs $@ $^

$(MODEL_DIR)/dvk_model: model/dvk_model.cc $(MODEL_DIR)/libdvk_model.a $(MODEL_HDR)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $< $(MODEL_DIR)/libdvk_model.a -o $@

$(MODEL_DIR)/dvk_unit: dv/unit/model/unit_driver.cc $(MODEL_HDR)
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $< -o $@

$(MODEL_DIR)/dpi_check: dv/unit/model/dpi_check.cc $(MODEL_DIR)/libdvk_model.a model/dvk_model_dpi.h
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $< $(MODEL_DIR)/libdvk_model.a -o $@
