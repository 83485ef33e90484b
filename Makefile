# Dannevirke-DSP build and test entry points

SPC ?= 8
NFFT ?= 32
TEST ?= all
SEED ?= 1
VEC ?=
BUILD ?= build

export SPC NFFT SEED VEC BUILD

.DEFAULT_GOAL := all

RTL_F := rtl/dvk.f
RTL_SRC := $(shell grep -v '^+' $(RTL_F))
VERILATOR ?= verilator
YOSYS ?= yosys

# default build and the build with the CDC, 64QAM and snapshot left out
BUILD_FULL := CDC_EN=1 QAM64_EN=1 SNAP_EN=1
BUILD_MIN := CDC_EN=0 QAM64_EN=0 SNAP_EN=0
FEATURES_full := $(BUILD_FULL)
FEATURES_min := $(BUILD_MIN)
CHECK_SIZES := SPC=$(SPC) NFFT=$(NFFT)
PRODUCT_SIZES := SPC=64 NFFT=256

vl_params = $(foreach p,$(1),-G$(p))

# Line, branch and user coverage of every test binary. Each simulation writes
# its own file under COV_DIR (cov_file, or cov_args.py for the Python
# runners), and make coverage merges them after make test.
COVERAGE ?= 1
COV_DIR := $(abspath $(BUILD))/cov
COV_VFLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
cov_file = $(if $(COV_VFLAGS),+verilator+coverage+file+$(COV_DIR)/$(1).dat)
export COVERAGE COV_DIR COV_VFLAGS

# every simulation starts from random state drawn from SEED
VL_XFLAGS := --x-assign unique --x-initial unique
VL_RAND = +verilator+rand+reset+2 +verilator+seed+$(SEED)

UNIT_TESTS :=
TOP_TESTS :=
# long tests run only by name, outside CI
LONG_TESTS :=
FORMAL_TESTS :=
include $(sort $(wildcard dv/unit/*/test.mk))
-include dv/top/test.mk
-include $(sort $(wildcard dv/formal/*/formal.mk))
-include model/model.mk

.PHONY: all check check-parallel lint lint-verilator lint-slang lint-format elab elab-full elab-min lint-product \
  test test-list test-list-slow test-list-order test-prebuild test-coverage coverage formal mutants synth pnr pnr-report gate_x clean

all: check

# Lint, elaboration, the proofs and the mutants run beside the tests, each
# target's output kept together.
CHECK_JOBS ?= 5
# three mutant copies at a time on 8 cores, one on 2
NPROC := $(shell nproc 2>/dev/null || echo 2)
MUTANT_JOBS ?= $(shell expr \( $(NPROC) \* 3 + 4 \) / 8)

check:
	$(MAKE) -j$(CHECK_JOBS) --output-sync=target check-parallel

check-parallel: lint elab test-coverage formal mutants

# the coverage merge runs after the tests, also when a test failed
test-coverage:
	@rc=0; $(MAKE) test || rc=1; $(MAKE) -s coverage || rc=1; exit $$rc

lint: lint-verilator lint-slang lint-format

vl_lint = $(VERILATOR) --lint-only -Wall -Irtl -f $(RTL_F) --top-module dvk_top $(call vl_params,$(1))

lint-verilator:
	$(call vl_lint,$(CHECK_SIZES) $(BUILD_FULL))
	$(call vl_lint,$(CHECK_SIZES) $(BUILD_MIN))

# Verilator at the product size takes about 9 minutes and 8 GB, so it runs
# outside CI
lint-product:
	$(call vl_lint,$(PRODUCT_SIZES) $(BUILD_FULL))
	$(call vl_lint,$(PRODUCT_SIZES) $(BUILD_MIN))

lint-slang:
	slang --quiet -Irtl -f $(RTL_F) --top dvk_top $(call vl_params,$(CHECK_SIZES) $(BUILD_FULL))
	slang --quiet -Irtl -f $(RTL_F) --top dvk_top $(call vl_params,$(CHECK_SIZES) $(BUILD_MIN))
	slang --quiet -Irtl -f $(RTL_F) --top dvk_top $(call vl_params,$(PRODUCT_SIZES) $(BUILD_FULL))
	slang --quiet -Irtl -f $(RTL_F) --top dvk_top $(call vl_params,$(PRODUCT_SIZES) $(BUILD_MIN))

lint-format:
	@fail=0; for f in rtl/*.v dv/*/*.sv dv/*/*/*.sv; do \
	  [ -f "$$f" ] || continue; \
	  verible-verilog-format --verify "$$f" >/dev/null 2>&1 || { echo "needs formatting: $$f"; fail=1; }; \
	done; exit $$fail

# no latch, no combinational loop, no undriven or multiply driven net
ELAB_SCRIPT = hierarchy -check -top dvk_top; proc; opt_clean; check -assert; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr; stat

elab: elab-full elab-min
	@echo "elab: both builds clean at $(CHECK_SIZES)"

elab-full elab-min: elab-%:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log \
	  -p 'read_slang -f $(RTL_F) --top dvk_top $(call vl_params,$(CHECK_SIZES) $(FEATURES_$*)); $(ELAB_SCRIPT)'

# The runner starts its own makes, which must not join this make's job server,
# or the Verilator builds inside them would be limited to its few job slots.
test:
	MAKEFLAGS='$(filter-out -j% --jobserver-auth=% --jobserver-fds=%,$(MAKEFLAGS))' \
	  python3 dv/run_tests.py --test $(TEST)

# line and branch coverage of rtl/ and the checkers' cover points, merged
# from the coverage files of the last make test
coverage:
	python3 dv/cov/coverage.py --dir $(COV_DIR) --out $(BUILD)/coverage

test-list:
	@echo $(UNIT_TESTS) $(filter-out $(if $(filter all,$(TEST)),$(LONG_TESTS)),$(TOP_TESTS))

# Tests that take longest start first, longest first, and top_front makes the
# default top-level build beside them, so that no runner slot waits on a build
# while short tests queue. The other top-level tests follow the unit tests,
# the long ones first, and the two that also need the reduced build last.
SLOW_TESTS := cpr_pilot cpr_restart top_front cpr cdc_os_p64 cdc_os eq_latency eq ctl_unit ted eq_loop cdc_scan \
  frm_checks cdc_fft cdc_bypass model_acq
TOP_FIRST_TESTS := pdl45 offset_edge shift quality dr4 pilot_aided fw_customer top_chain
TOP_LAST_TESTS := min_chain regs

test-list-slow:
	@echo $(SLOW_TESTS)

# the run order: slow tests, then top-level tests to start first, to start last, and all top-level tests
test-list-order:
	@echo $(SLOW_TESTS)
	@echo $(TOP_FIRST_TESTS)
	@echo $(TOP_LAST_TESTS)
	@echo $(TOP_TESTS)

# The reduced build waits for the default one, which every top-level test
# needs, so that the two never compile at once.
test-prebuild:
	$(call top_make,$(TOP_FULL) $(TOP_MIN) $(MODEL_SO) $(MODEL_TOOL))

formal: $(addprefix formal-,$(FORMAL_TESTS))

# deliberate test bugs of the units whose own tests pass, each on a copy
mutants:
	python3 dv/mutants/run.py --units dv/mutants/ci_units.txt --jobs $(MUTANT_JOBS) --timeout 1800

# OpenROAD flow on ASAP7, one unit or sub-module at a time (outside CI)
FLOW_HOME ?= /opt/orfs/flow
SYN_UNIT ?= dvk_fe
SYN_SPC ?= 4
SYN_NFFT ?= 16
SYN_SLICE ?=
# SYN_MIN=1 synthesizes the top's reduced build (no CDC, 64QAM or snapshot)
SYN_MIN ?= 0
-include syn/slices.mk

# a slice is one sub-module with the parameters its unit gives it
SYN_SLICE_DEF = $(slice_$(SYN_SLICE))
ifneq ($(SYN_SLICE),)
ifeq ($(strip $(SYN_SLICE_DEF)),)
$(error no slice $(SYN_SLICE) in syn/slices.mk)
endif
override SYN_UNIT := $(word 1,$(SYN_SLICE_DEF))
SYN_NAME = $(SYN_SLICE)
else
SYN_NAME = $(SYN_UNIT)
endif

SYN_TAG = p$(SYN_SPC)_n$(SYN_NFFT)$(if $(filter 1,$(SYN_MIN)),_min)
SYN_WORK = $(CURDIR)/$(BUILD)/syn/$(SYN_NAME)_$(SYN_TAG)
SYN_SIZES = SPC $(SYN_SPC) NFFT $(SYN_NFFT)$(if $(filter 1,$(SYN_MIN)), CDC_EN 0 QAM64_EN 0 SNAP_EN 0)
SYN_FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) \
  DESIGN_NAME=$(SYN_UNIT) SYN_TAG=$(SYN_TAG) SYN_DIR=$(CURDIR)/syn SYN_RTL_DIR=$(CURDIR)/rtl \
  SYN_VERILOG_FILES="$(addprefix $(CURDIR)/,$(RTL_SRC))"
SYN_PARAMS_CMD = $(if $(SYN_SLICE),python3 syn/slice_params.py --filelist $(RTL_F) --incdir rtl \
  --top $(word 2,$(SYN_SLICE_DEF)) --scope '$(word 3,$(SYN_SLICE_DEF))' --module $(SYN_UNIT) $(SYN_SIZES),echo $(SYN_SIZES))

synth:
	mkdir -p $(SYN_WORK)
	params="$$($(SYN_PARAMS_CMD))" || exit 1; \
	TMPDIR=/tmp $(SYN_FLOW) SYN_PARAMS="$$params" synth || exit 1; \
	SYN_PRE_PLACE=1 TMPDIR=/tmp $(SYN_FLOW) SYN_PARAMS="$$params" \
	  RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=1_3_report run

# whole flow, then size, slack at each corner and routing of the final layout
pnr:
	mkdir -p $(SYN_WORK)
	params="$$($(SYN_PARAMS_CMD))" || exit 1; \
	TMPDIR=/tmp $(SYN_FLOW) SYN_PARAMS="$$params" || exit 1; \
	TMPDIR=/tmp $(SYN_FLOW) SYN_PARAMS="$$params" \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl RUN_LOG_NAME_STEM=6_corners run; \
	test -s $(SYN_WORK)/reports/asap7/$(SYN_UNIT)_$(SYN_TAG)/base/pnr_summary.rpt

# layout results table of the units' runs at one size
PNR_UNITS ?= dvk_fe dvk_cdc dvk_ted dvk_rsm dvk_meq dvk_mup dvk_foe dvk_cpr dvk_frm dvk_dmp dvk_ctl

pnr-report:
	python3 syn/pnr_report.py $(foreach unit,$(PNR_UNITS),$(BUILD)/syn/$(unit)_$(SYN_TAG))

# Gate level: a netlist started from X in Icarus, reset and released. dvk_top
# is synthesized with the area script, because speed does not matter here.
GATE_UNIT ?= dvk_top
GATE_BUILD ?= build_gate
GATE_SPC ?= 4
GATE_NFFT ?= 16
GATE_MIN ?= 0
GATE_TAG = p$(GATE_SPC)_n$(GATE_NFFT)$(if $(filter 1,$(GATE_MIN)),_min)
GATE_NETLIST = $(GATE_BUILD)/syn/$(GATE_UNIT)_$(GATE_TAG)/results/asap7/$(GATE_UNIT)_$(GATE_TAG)/base/1_2_yosys.v
GATE_RUN = $(GATE_BUILD)/gate_x/$(GATE_UNIT)_$(GATE_TAG)
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v dv/gate/fakeregfile.v
# control outputs that must be known after reset
GATE_CHECK_dvk_top = s_apb_prdata s_apb_pready s_apb_pslverr irq m_axis_tvalid m_axis_tuser
GATE_CHECK_dvk_ctl = s_apb_prdata s_apb_pready s_apb_pslverr irq
GATE_CHECK_dvk_dmp = m_axis_tvalid m_axis_tuser
IVERILOG ?= iverilog
comma := ,
empty :=
space := $(empty) $(empty)

$(GATE_NETLIST):
	$(MAKE) synth BUILD=$(GATE_BUILD) SYN_UNIT=$(GATE_UNIT) SYN_SPC=$(GATE_SPC) SYN_NFFT=$(GATE_NFFT) \
	  SYN_MIN=$(GATE_MIN) $(if $(filter dvk_top,$(GATE_UNIT)),ABC_AREA=1)

gate_x: $(GATE_NETLIST)
	@test -n "$(GATE_CHECK_$(GATE_UNIT))" || { echo "no outputs to check for $(GATE_UNIT)"; exit 1; }
	mkdir -p $(GATE_RUN)
	python3 dv/gate/gate_x_tb.py --netlist $(GATE_NETLIST) --module $(GATE_UNIT) \
	  --check $(subst $(space),$(comma),$(GATE_CHECK_$(GATE_UNIT))) --out $(GATE_RUN)/tb_gate_x.v
	$(IVERILOG) -o $(GATE_RUN)/sim -s tb_gate_x $(GATE_CELLS) $(GATE_NETLIST) $(GATE_RUN)/tb_gate_x.v \
	  2> $(GATE_RUN)/build.log || { grep -v sorry $(GATE_RUN)/build.log | tail -20; exit 1; }
	vvp -n $(GATE_RUN)/sim > $(GATE_RUN)/run.log 2>&1; tail -22 $(GATE_RUN)/run.log
	grep -q '^PASS gate_x' $(GATE_RUN)/run.log

clean:
	rm -rf $(BUILD)
