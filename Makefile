# Dannevirke-DSP build and test entry points

SPC ?= 8
NFFT ?= 32
TEST ?= all
SEED ?= 1
VEC ?=
BUILD ?= build
JOBS ?= $(shell nproc)

export SPC NFFT SEED VEC BUILD

RTL_F := rtl/dvk.f
RTL_SRC := $(shell grep -v '^+' $(RTL_F))
VERILATOR ?= verilator
YOSYS ?= yosys

# default build and the build with the CDC, 64QAM and snapshot left out
BUILD_FULL := -GCDC_EN=1 -GQAM64_EN=1 -GSNAP_EN=1
BUILD_MIN := -GCDC_EN=0 -GQAM64_EN=0 -GSNAP_EN=0
LINT_SIZE := -GSPC=$(SPC) -GNFFT=$(NFFT)

UNIT_TESTS :=
TOP_TESTS :=
include $(sort $(wildcard dv/unit/*/test.mk))
-include dv/top/test.mk

.PHONY: all lint lint-verilator lint-slang lint-format elab test test-list clean

all: lint elab test

lint: lint-verilator lint-slang lint-format

lint-verilator:
	$(VERILATOR) --lint-only -Wall -Irtl -f $(RTL_F) --top-module dvk_top $(LINT_SIZE) $(BUILD_FULL)
	$(VERILATOR) --lint-only -Wall -Irtl -f $(RTL_F) --top-module dvk_top $(LINT_SIZE) $(BUILD_MIN)

lint-slang:
	slang --quiet -Irtl -f $(RTL_F) --top dvk_top $(LINT_SIZE) $(BUILD_FULL)
	slang --quiet -Irtl -f $(RTL_F) --top dvk_top $(LINT_SIZE) $(BUILD_MIN)

lint-format:
	@fail=0; for f in rtl/*.v dv/*/*.sv dv/*/*/*.sv; do \
	  [ -f "$$f" ] || continue; \
	  verible-verilog-format --verify "$$f" >/dev/null 2>&1 || { echo "format: $$f"; fail=1; }; \
	done; exit $$fail

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/full.log -s syn/elab.ys -p 'tee -q -o /dev/null echo' \
	  -D ELAB_PARAMS="$(LINT_SIZE) $(BUILD_FULL)" 2>&1 | tail -5
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/min.log -s syn/elab.ys \
	  -D ELAB_PARAMS="$(LINT_SIZE) $(BUILD_MIN)" 2>&1 | tail -5

test:
	python3 dv/run_tests.py --test $(TEST)

test-list:
	@echo $(UNIT_TESTS) $(TOP_TESTS)

clean:
	rm -rf $(BUILD)
