# OpenROAD flow configuration for one unit or sub-module, on ASAP7
export PLATFORM = asap7
export DESIGN_NAME ?= dvk_fe
export DESIGN_NICKNAME = $(DESIGN_NAME)_$(SYN_TAG)
# the wrappers in context/ time a sub-module with the registers or constants
# that its unit puts around it
export VERILOG_FILES = $(filter-out $(foreach block,$(SYN_BLOCKS),%/$(block).v),$(SYN_VERILOG_FILES)) \
  $(wildcard $(SYN_DIR)/context/*.v)
export VERILOG_INCLUDE_DIRS = $(SYN_RTL_DIR)
export VERILOG_TOP_PARAMS = $(SYN_PARAMS)
export SDC_FILE = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL ?= 1
export ADDER_MAP_FILE :=

# The RAM wrappers tile arrays over 4,096 bits from these macros only when
# DVK_ASAP7_MACROS is defined, and the flow refuses larger flop arrays.
export VERILOG_DEFINES = -D DVK_ASAP7_MACROS
export SYN_MACROS ?= fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

# Sub-modules in SYN_BLOCKS are read as macros, from the timing model and LEF
# that their own run at the same sizes wrote (SYN_WRITE_MODEL=1). Their source
# is left out above, so that the liberty cell stands in for the module.
SYN_BLOCK_FILES = $(foreach block,$(SYN_BLOCKS),$(abspath $(WORK_HOME)/..)/$(block)_$(SYN_TAG)/results/$(PLATFORM)/$(block)_$(SYN_TAG)/base/$(block))
export ADDITIONAL_LEFS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef) $(addsuffix .lef,$(SYN_BLOCK_FILES))
export ADDITIONAL_LIBS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib) $(addsuffix .lib,$(SYN_BLOCK_FILES))

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export SKIP_LAST_GASP = 1
