# Top-level tests: make test TEST=<name>

TOP_TESTS += regs reset fw_customer seq top_chain dr4 acq los_relock

# Too long for CI because only they need the NFFT=128 build, so they run by name only.
# top_front_n128 joins them from dv/unit/top_front/test.mk.
LONG_TESTS += acq los_relock

# every unit's checker runs in every top-level test
TOP_SVA := $(sort $(wildcard dv/sva/dvk_*_sva.sv)) dv/unit/gearbox/dvk_rsm_gearbox_sva.sv dv/top/tb_bind.sv
TOP_TB_SRC := $(TOP_SVA) dv/top/tb_adc.sv dv/top/tb_axi_mon.sv dv/top/tb_score.sv dv/top/tb_top.sv
TOP_TB_CPP := dv/top/tb_fw.cpp dv/top/tb_model.cpp
TOP_CFG_full := -GCDC_EN=1 -GQAM64_EN=1 -GSNAP_EN=1
TOP_CFG_min := -GCDC_EN=0 -GQAM64_EN=0 -GSNAP_EN=0
# At -O0 the build takes half the CPU time but the tests run ten times longer
# (dv/top/README.md, Build and run time), so the evaluation code stays at -O1.
TOP_OPT_FAST ?= -O1
TOP_VERILATOR_FLAGS = --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -MAKEFLAGS OPT_FAST=$(TOP_OPT_FAST) -MAKEFLAGS OPT_SLOW=-O0 \
  -MAKEFLAGS OPT_GLOBAL=$(TOP_OPT_FAST) \
  -CFLAGS -I$(CURDIR)/dv/top -LDFLAGS -rdynamic -LDFLAGS -ldl
FW_CC ?= gcc
FW_CFLAGS := -O1 -g -shared -fPIC -Wall -Isw -Idv/top

# top_dir SPC NFFT FEATURES
top_dir = $(BUILD)/top_p$(1)_n$(2)_$(3)
top_bin = $(call top_dir,$(1),$(2),$(3))/Vtb_top

define TOP_BUILD_RULE
$(call top_bin,$(1),$(2),$(3)): $(RTL_F) $(RTL_SRC) $(TOP_TB_SRC) $(TOP_TB_CPP) dv/top/tb_fw.h
	@mkdir -p $(call top_dir,$(1),$(2),$(3))
	$(VERILATOR) $(TOP_VERILATOR_FLAGS) -Irtl -f $(RTL_F) $(TOP_TB_SRC) $(addprefix $(CURDIR)/,$(TOP_TB_CPP)) \
	  --top-module tb_top -GSPC=$(1) -GNFFT=$(2) $(TOP_CFG_$(3)) \
	  -Mdir $(call top_dir,$(1),$(2),$(3)) -o Vtb_top > $(call top_dir,$(1),$(2),$(3))/build.log 2>&1 \
	  || { tail -30 $(call top_dir,$(1),$(2),$(3))/build.log; exit 1; }
endef

ACQ_NFFT ?= 128
TOP_SIZES := $(sort $(SPC):$(NFFT) $(SPC):$(ACQ_NFFT))
$(foreach size,$(TOP_SIZES),$(foreach features,full min, \
  $(eval $(call TOP_BUILD_RULE,$(word 1,$(subst :, ,$(size))),$(word 2,$(subst :, ,$(size))),$(features)))))

$(BUILD)/fw/%.so: dv/fw/%.c dv/fw/fw_util.h dv/top/tb_fw.h $(wildcard sw/*.h)
	@mkdir -p $(BUILD)/fw
	$(FW_CC) $(FW_CFLAGS) -o $@ $<

TOP_FULL := $(call top_bin,$(SPC),$(NFFT),full)
TOP_MIN := $(call top_bin,$(SPC),$(NFFT),min)
TOP_ACQ := $(call top_bin,$(SPC),$(ACQ_NFFT),full)
TOP_ARGS_full := +spc=$(SPC) +nfft=$(NFFT) +cdc=1 +qam64=1 +snap=1
TOP_ARGS_min := +spc=$(SPC) +nfft=$(NFFT) +cdc=0 +qam64=0 +snap=0

# Tests run side by side and share builds and vectors, so each one is made
# under its own lock and the other tests then find it up to date. One lock per
# output directory keeps a test from waiting on a build it does not use. The
# regs and fw_customer tests make their other inputs first, so that these are
# made alongside the default build instead of queueing behind it.
top_lock = $(BUILD)/.lock_$(notdir $(patsubst %/,%,$(dir $(1))))
top_make = @mkdir -p $(BUILD) && $(foreach target,$(1),flock $(call top_lock,$(target)) $(MAKE) -s $(target) &&) true

# channel vectors that the tests make for themselves
CHAN := python3 model/chan.py
CUSTOMER_CHAN_ARGS := --mod 64qam --snr-at-ber 2e-2 --margin 3 --fo 2e9 --linewidth 200e3 --ppm 500 --clip 0.01
CUSTOMER_SUPERFRAMES ?= 72
CUSTOMER_VEC := $(BUILD)/vec_customer_p$(SPC)
ACQ_VEC_DEFAULT := $(BUILD)/vec_acq_p$(SPC)
ACQ_VEC = $(if $(VEC),$(VEC),$(ACQ_VEC_DEFAULT))
RELOCK_VEC := $(BUILD)/vec_relock_p$(SPC)_s$(SEED)
RELOCK_SUPERFRAMES ?= 132
# loss of signal in the middle of superframe 66, after the lock budget and
# longer than the LOS debounce
RELOCK_LOS := 544768:4000
ACQ_RUN := $(BUILD)/run_acq

$(CUSTOMER_VEC)/header.json:
	$(CHAN) $(CUSTOMER_CHAN_ARGS) --seed 11 --superframes $(CUSTOMER_SUPERFRAMES) --spc $(SPC) \
	  --out $(dir $@)

$(ACQ_VEC_DEFAULT)/header.json:
	$(CHAN) $(CUSTOMER_CHAN_ARGS) --cd 48 --dgd 2 --sop-rate 1e-5 --seed 11 \
	  --superframes $(CUSTOMER_SUPERFRAMES) --spc $(SPC) --out $(dir $@)

$(RELOCK_VEC)/header.json:
	$(CHAN) $(CUSTOMER_CHAN_ARGS) --cd 48 --dgd 2 --sop-rate 1e-5 --seed $(SEED) \
	  --los $(RELOCK_LOS) --los-swap --superframes $(RELOCK_SUPERFRAMES) --spc $(SPC) --out $(dir $@)

# fields of a vector's header: modulation code, length in clocks, offset in kHz
vec_field = $$(python3 -c "import json;h=json.load(open('$(1)/header.json'));print($(2))")
vec_mod = $(call vec_field,$(1),'qpsk 16qam 64qam'.split().index(h['modulation']))
vec_clocks = $(call vec_field,$(1),h['clocks'])
vec_fo_khz = $(call vec_field,$(1),int(h['params']['fo']/1e3))

.PHONY: $(addprefix test-,regs reset fw_customer seq top_chain dr4 acq los_relock)

# The scoreboard loads the model as a shared object, so that a model change
# relinks nothing in the Verilator builds.
MODEL_SO := $(BUILD)/model_so/dvk_model_dpi.so
$(MODEL_SO): model/dvk_model_lib.cc model/dvk_model_dpi.cc $(wildcard model/*.h)
	@mkdir -p $(dir $@)
	$(MODEL_CXX) -std=c++17 -O2 -shared -fPIC -Imodel -o $@ model/dvk_model_lib.cc model/dvk_model_dpi.cc

# 16QAM without dispersion, short enough for the model to run beside the design
CHAIN_CHAN_ARGS := --mod 16qam --snr-at-ber 2e-2 --margin 3 --fo 1e9 --ppm 100 --clip 0.01 --gap-prob 0.05
CHAIN_SYMBOLS ?= 65536
CHAIN_VEC := $(BUILD)/vec_chain_p$(SPC)_s$(CHAIN_SYMBOLS)
CHAIN_RUN := $(BUILD)/run_chain
CHAIN_TONE_THR := 64

$(CHAIN_VEC)/header.json:
	$(CHAN) $(CHAIN_CHAN_ARGS) --seed 5 --symbols $(CHAIN_SYMBOLS) --spc $(SPC) --out $(dir $@)

test-regs:
	$(call top_make,$(BUILD)/fw/regs.so $(TOP_MIN) $(TOP_FULL))
	$(TOP_FULL) +fw=$(BUILD)/fw/regs.so $(TOP_ARGS_full) +max_clocks=200000
	$(TOP_MIN) +fw=$(BUILD)/fw/regs.so $(TOP_ARGS_min) +max_clocks=200000
	@echo "PASS regs on the default build and the build without CDC, 64QAM and snapshot"

test-reset:
	$(call top_make,$(TOP_FULL) $(BUILD)/fw/reset.so)
	$(TOP_FULL) +fw=$(BUILD)/fw/reset.so $(TOP_ARGS_full) +seed=$(SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(SEED) +max_clocks=100000

test-seq:
	$(call top_make,$(TOP_FULL) $(BUILD)/fw/seq.so)
	$(TOP_FULL) +fw=$(BUILD)/fw/seq.so $(TOP_ARGS_full) +max_clocks=100000

# The floating-point model runs on the same vector with the same settings, and
# its count of wrong LLRs at full magnitude bounds the design's.
MODEL_TOOL := $(BUILD)/model/dvk_model
# float_check VEC RUN_DIR NFFT MODEL_OPTIONS CHECK_OPTIONS
define float_check
$(MODEL_TOOL) --vec $(1) --out $(2)/float --nfft $(3) --mod $(call vec_mod,$(1)) --float $(4) > $(2)/float.log
	python3 dv/top/acq_check.py --vec $(1) --llr $(2)/llr.txt --float-llr $(2)/float/llr.txt --spc $(SPC) $(5)
endef

CUSTOMER_RUN := $(BUILD)/run_customer

test-fw_customer:
	$(call top_make,$(CUSTOMER_VEC)/header.json $(MODEL_TOOL) $(BUILD)/fw/customer.so $(TOP_FULL))
	@mkdir -p $(CUSTOMER_RUN)
	$(TOP_FULL) +fw=$(BUILD)/fw/customer.so $(TOP_ARGS_full) +vec=$(CUSTOMER_VEC)/adc.txt \
	  +llr_dump=$(CUSTOMER_RUN)/llr.txt +fo_khz=$(call vec_fo_khz,$(CUSTOMER_VEC)) \
	  +max_clocks=$$(( $(call vec_clocks,$(CUSTOMER_VEC)) + 1000 ))
	$(call float_check,$(CUSTOMER_VEC),$(CUSTOMER_RUN),$(NFFT),,)

test-acq:
	$(call top_make,$(TOP_ACQ) $(MODEL_TOOL) $(BUILD)/fw/acq.so $(if $(VEC),,$(ACQ_VEC_DEFAULT)/header.json))
	@mkdir -p $(ACQ_RUN)
	$(TOP_ACQ) +fw=$(BUILD)/fw/acq.so +spc=$(SPC) +vec=$(ACQ_VEC)/adc.txt +mod=$(call vec_mod,$(ACQ_VEC)) \
	  +llr_dump=$(ACQ_RUN)/llr.txt +max_clocks=$$(( $(call vec_clocks,$(ACQ_VEC)) + 2000 ))
	$(call float_check,$(ACQ_VEC),$(ACQ_RUN),$(ACQ_NFFT),,)

RELOCK_RUN := $(BUILD)/run_relock

test-los_relock:
	$(call top_make,$(TOP_ACQ) $(MODEL_TOOL) $(BUILD)/fw/acq.so $(RELOCK_VEC)/header.json)
	@mkdir -p $(RELOCK_RUN)
	$(TOP_ACQ) +fw=$(BUILD)/fw/acq.so +spc=$(SPC) +relock=1 +vec=$(RELOCK_VEC)/adc.txt \
	  +mod=$(call vec_mod,$(RELOCK_VEC)) +llr_dump=$(RELOCK_RUN)/llr.txt \
	  +max_clocks=$$(( $(call vec_clocks,$(RELOCK_VEC)) + 2000 ))
	$(call float_check,$(RELOCK_VEC),$(RELOCK_RUN),$(ACQ_NFFT),,)

# The scoreboard stops at the first mismatching stream. SB_ARGS=+sb_all
# reports the first mismatch of every stream instead, and +sb_follow makes the
# model's units see the design's sequencer state.
SB_ARGS ?=

test-top_chain:
	$(call top_make,$(CHAIN_VEC)/header.json $(MODEL_SO) $(MODEL_TOOL) $(BUILD)/fw/chain.so $(TOP_FULL))
	@mkdir -p $(CHAIN_RUN)
	$(TOP_FULL) +fw=$(BUILD)/fw/chain.so $(TOP_ARGS_full) +model=$(MODEL_SO) +vec=$(CHAIN_VEC)/adc.txt \
	  +mod=$(call vec_mod,$(CHAIN_VEC)) +tone_thr=$(CHAIN_TONE_THR) +llr_dump=$(CHAIN_RUN)/llr.txt $(SB_ARGS) \
	  +max_clocks=$$(( $(call vec_clocks,$(CHAIN_VEC)) + 2000 ))
	$(call float_check,$(CHAIN_VEC),$(CHAIN_RUN),$(NFFT),--tone-thr $(CHAIN_TONE_THR),--lock-optional)

# Dropouts of 40 symbols, shorter than the LOS debounce of 16 beats, starting
# at each of the P symbol positions of a beat, one per 20,000 symbols after
# the lock, and a 12 dB clipping burst over the training word of superframe
# 40. No unerased LLR may be wrong beyond the floating-point model's count.
DR4_SUPERFRAMES := 48
DR4_VEC := $(BUILD)/vec_dr4_p$(SPC)
DR4_RUN := $(BUILD)/run_dr4
dr4_dropouts = $(foreach k,$(shell seq 0 $$(( $(SPC) - 1 ))),--dropout $$(( 200000 + $(k) * 20001 )):40)

$(DR4_VEC)/header.json:
	$(CHAN) $(CUSTOMER_CHAN_ARGS) $(dr4_dropouts) --clip-burst $$(( 40 * 8192 - 8 )):80 --seed 13 \
	  --superframes $(DR4_SUPERFRAMES) --spc $(SPC) --out $(dir $@)

test-dr4:
	$(call top_make,$(DR4_VEC)/header.json $(MODEL_TOOL) $(BUILD)/fw/acq.so $(TOP_FULL))
	@mkdir -p $(DR4_RUN)
	$(TOP_FULL) +fw=$(BUILD)/fw/acq.so $(TOP_ARGS_full) +vec=$(DR4_VEC)/adc.txt +mod=$(call vec_mod,$(DR4_VEC)) \
	  +cd_mode=0 +llr_dump=$(DR4_RUN)/llr.txt +max_clocks=$$(( $(call vec_clocks,$(DR4_VEC)) + 2000 ))
	$(call float_check,$(DR4_VEC),$(DR4_RUN),$(NFFT),,)
