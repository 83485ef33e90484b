UNIT_TESTS += top_front

FRONT_DIR := $(BUILD)/top_front
FRONT_SYMBOLS ?= 65536
FRONT_VL_FLAGS := --binary --timing -j 0 -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1

front_bin = $(FRONT_DIR)/n$(1)/Vtb_front

define FRONT_BUILD_RULE
$(call front_bin,$(1)): $(RTL_F) $(wildcard rtl/*.v rtl/*.vh) dv/unit/top_front/tb_front.sv
	@mkdir -p $(FRONT_DIR)/n$(1)
	$(VERILATOR) $(FRONT_VL_FLAGS) -Irtl -f $(RTL_F) dv/unit/top_front/tb_front.sv --top-module tb_front \
	  -GSPC=8 -GNFFT=$(1) -Mdir $(FRONT_DIR)/n$(1) -o Vtb_front > $(FRONT_DIR)/n$(1)/build.log 2>&1 \
	  || { tail -30 $(FRONT_DIR)/n$(1)/build.log; exit 1; }
endef
$(eval $(call FRONT_BUILD_RULE,32))
$(eval $(call FRONT_BUILD_RULE,128))

$(FRONT_DIR)/front_model: dv/unit/top_front/front_model.cc $(wildcard model/*.h)
	@mkdir -p $(FRONT_DIR)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $< -o $@

top-front-build: $(call front_bin,32) $(call front_bin,128) $(FRONT_DIR)/front_model

test-top_front: top-front-build
	python3 dv/unit/top_front/run_front.py --build $(FRONT_DIR) --symbols $(FRONT_SYMBOLS)
