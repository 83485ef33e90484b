# Top-level tests: make test TEST=<name>

TOP_TESTS += regs reset fw_customer seq top_chain dr4 acq los_relock
TOP_TESTS += slip shift offset_edge ppm1000 pdl45 offset_edge_n128 scan_noise min_chain pilot_aided robust
TOP_TESTS += quality
TOP_TESTS += llr_clean_64qam llr_span_16qam llr_clip_burst llr_first_scale ppm1000_reset p4_clean p4_step
TOP_TESTS += llr_clip_16qam llr_clip_64qam llr_span_sag
TOP_TESTS += ppm1000_reset_long ppm1000_reset_seeds p4_clean_seeds p4_ppm1000_reset p4_clean_long p4_steady

# Too long for CI because only they need the NFFT=128 build, so they run by name only.
# top_front_n128 joins them from dv/unit/top_front/test.mk.
LONG_TESTS += acq los_relock offset_edge_n128
# 2^22 symbols after the lock, about 540,000 clocks
LONG_TESTS += robust
# the 2^19-symbol budget at +1,000 ppm and at P=4, and model runs on six seeds over it
LONG_TESTS += ppm1000_reset_long ppm1000_reset_seeds p4_clean_seeds p4_clean_long
# Their runs stop on a mismatch between design and model (llr_first_scale),
# which the runner never waives, or need a Verilator build of their own at
# P=4 and N=16 (p4_clean, p4_step, p4_ppm1000_reset), so they run by name.
LONG_TESTS += llr_first_scale p4_clean p4_step p4_ppm1000_reset p4_steady

# every unit's checker runs in every top-level test
TOP_SVA := $(sort $(wildcard dv/sva/dvk_*_sva.sv)) dv/unit/gearbox/dvk_rsm_gearbox_sva.sv dv/top/tb_bind.sv
TOP_TB_SRC := $(TOP_SVA) dv/top/tb_adc.sv dv/top/tb_axi_mon.sv dv/top/tb_score.sv dv/top/tb_top.sv
TOP_TB_CPP := dv/top/tb_fw.cpp dv/top/tb_model.cpp
TOP_CFG_full := -GCDC_EN=1 -GQAM64_EN=1 -GSNAP_EN=1
TOP_CFG_min := -GCDC_EN=0 -GQAM64_EN=0 -GSNAP_EN=0
# At -O0 the build takes half the CPU time but the tests run ten times longer
# (dv/top/README.md, Build and run time), so the evaluation code stays at -O1.
TOP_OPT_FAST ?= -O1
TOP_VERILATOR_FLAGS = --binary --timing --assert $(COV_VFLAGS) -j 0 -Wno-fatal -Wno-lint -Wno-style \
  $(VL_XFLAGS) -MAKEFLAGS OPT_FAST=$(TOP_OPT_FAST) -MAKEFLAGS OPT_SLOW=-O0 \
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

# Channel vectors that the tests make for themselves. The chan.py arguments
# of each case are in dv/tests/cases/<case>.chan, where lines starting with #
# are comments.
CHAN := python3 model/chan.py
CASES := dv/tests/cases
case_args = $(shell sed '/^[[:space:]]*[#]/d' $(CASES)/$(1).chan)
CUSTOMER_CHAN_ARGS = $(call case_args,customer)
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

$(CUSTOMER_VEC)/header.json: $(CASES)/customer.chan model/chan.py
	$(CHAN) $(CUSTOMER_CHAN_ARGS) --seed 11 --superframes $(CUSTOMER_SUPERFRAMES) --spc $(SPC) \
	  --out $(dir $@)

# the customer's vector, at chan.py's default length
$(ACQ_VEC_DEFAULT)/header.json: $(CASES)/example.chan model/chan.py
	$(CHAN) $(call case_args,example) --seed 11 --spc $(SPC) --out $(dir $@)

$(RELOCK_VEC)/header.json: $(CASES)/example.chan model/chan.py
	$(CHAN) $(call case_args,example) --seed $(SEED) \
	  --los $(RELOCK_LOS) --los-swap --superframes $(RELOCK_SUPERFRAMES) --spc $(SPC) --out $(dir $@)

# fields of a vector's header: modulation code, length in clocks, offset in
# kHz, dispersion span in 1/8 symbol
vec_field = $$(python3 -c "import json;h=json.load(open('$(1)/header.json'));print($(2))")
vec_mod = $(call vec_field,$(1),'qpsk 16qam 64qam'.split().index(h['modulation']))
vec_clocks = $(call vec_field,$(1),h['clocks'])
vec_fo_khz = $(call vec_field,$(1),int(h['params']['fo']/1e3))
vec_cd_eighths = $(call vec_field,$(1),round(h['params']['cd']*8))

.PHONY: $(addprefix test-,regs reset fw_customer seq top_chain dr4 acq los_relock)

# The scoreboard loads the model as a shared object, so that a model change
# relinks nothing in the Verilator builds.
MODEL_SO := $(BUILD)/model_so/dvk_model_dpi.so
$(MODEL_SO): model/dvk_model_lib.cc model/dvk_model_dpi.cc $(wildcard model/*.h)
	@mkdir -p $(dir $@)
	$(MODEL_CXX) -std=c++17 -O2 -shared -fPIC -Imodel -o $@ model/dvk_model_lib.cc model/dvk_model_dpi.cc

# 16QAM without dispersion, short enough for the model to run beside the design
CHAIN_CHAN_ARGS = $(call case_args,chain)
# fe_settled now waits 768 beats at P=8, which 65,536 symbols no longer leave room for before LOCKED
CHAIN_SYMBOLS ?= 81920
CHAIN_VEC := $(BUILD)/vec_chain_p$(SPC)_s$(CHAIN_SYMBOLS)
CHAIN_RUN := $(BUILD)/run_chain
CHAIN_TONE_THR := 64
# CPR tap captured at the first LOCKED; reading the buffer back takes about
# 25,000 clocks after the vector
CHAIN_SNAP_SRC := 2
CHAIN_SNAP_CLOCKS := 40000

$(CHAIN_VEC)/header.json: $(CASES)/chain.chan model/chan.py
	$(CHAN) $(CHAIN_CHAN_ARGS) --seed 5 --symbols $(CHAIN_SYMBOLS) --spc $(SPC) --out $(dir $@)

test-regs:
	$(call top_make,$(BUILD)/fw/regs.so $(TOP_MIN) $(TOP_FULL))
	$(TOP_FULL) +fw=$(BUILD)/fw/regs.so $(VL_RAND) $(TOP_ARGS_full) +max_clocks=200000 $(call cov_file,top_regs_full)
	$(TOP_MIN) +fw=$(BUILD)/fw/regs.so $(VL_RAND) $(TOP_ARGS_min) +max_clocks=200000 $(call cov_file,top_regs_min)
	@echo "PASS regs on the default build and the build without CDC, 64QAM and snapshot"

test-reset:
	$(call top_make,$(TOP_FULL) $(BUILD)/fw/reset.so)
	$(TOP_FULL) +fw=$(BUILD)/fw/reset.so $(VL_RAND) $(TOP_ARGS_full) +seed=$(SEED) \
	  +max_clocks=100000 $(call cov_file,top_reset)

test-seq:
	$(call top_make,$(TOP_FULL) $(BUILD)/fw/seq.so)
	$(TOP_FULL) +fw=$(BUILD)/fw/seq.so $(VL_RAND) $(TOP_ARGS_full) +max_clocks=100000 $(call cov_file,top_seq)

# The floating-point model runs on the same vector with the same settings, and
# its count of wrong LLRs at full magnitude is a check beside the LLR rule.
MODEL_TOOL := $(BUILD)/model/dvk_model
# The firmware writes MODE with PILOTS set unless told otherwise (+pilots=0),
# so the floating-point model runs with the pilot-aided mode on as well.
FLOAT_MODE := --pilots
# float_check VEC RUN_DIR NFFT MODEL_OPTIONS CHECK_OPTIONS
define float_check
$(MODEL_TOOL) --vec $(1) --out $(2)/float --nfft $(3) --mod $(call vec_mod,$(1)) --float $(FLOAT_MODE) $(4) \
  > $(2)/float.log
	python3 dv/top/acq_check.py --vec $(1) --llr $(2)/llr.txt --float-llr $(2)/float/llr.txt --spc $(SPC) $(5)
endef

CUSTOMER_RUN := $(BUILD)/run_customer

test-fw_customer:
	$(call top_make,$(CUSTOMER_VEC)/header.json $(MODEL_TOOL) $(BUILD)/fw/customer.so $(TOP_FULL))
	@mkdir -p $(CUSTOMER_RUN)
	$(TOP_FULL) +fw=$(BUILD)/fw/customer.so $(VL_RAND) $(TOP_ARGS_full) +vec=$(CUSTOMER_VEC)/adc.txt $(call cov_file,top_fw_customer) \
	  +llr_dump=$(CUSTOMER_RUN)/llr.txt +fo_khz=$(call vec_fo_khz,$(CUSTOMER_VEC)) \
	  +cd_eighths=$(call vec_cd_eighths,$(CUSTOMER_VEC)) \
	  +max_clocks=$$(( $(call vec_clocks,$(CUSTOMER_VEC)) + 1000 )) > $(CUSTOMER_RUN)/sim.log 2>&1; \
	  code=$$?; cat $(CUSTOMER_RUN)/sim.log; exit $$code
	$(call float_check,$(CUSTOMER_VEC),$(CUSTOMER_RUN),$(NFFT),,--case fw_customer)
	@! grep '^FAIL fw_customer\.' $(CUSTOMER_RUN)/sim.log > /dev/null

# The long acquisition runs compare with the model as well, with the
# scoreboard reporting the first mismatch of every stream and letting the run
# go on, so that a mismatch does not hide how the acquisition ends.
LONG_SB_ARGS ?= +sb_all
# the floating-point model scans for the span too, as acq.c sets CD_CTRL
ACQ_FLOAT_ARGS := --cd-mode 2

test-acq:
	$(call top_make,$(TOP_ACQ) $(MODEL_SO) $(MODEL_TOOL) $(BUILD)/fw/acq.so $(if $(VEC),,$(ACQ_VEC_DEFAULT)/header.json))
	@mkdir -p $(ACQ_RUN)
	$(TOP_ACQ) +fw=$(BUILD)/fw/acq.so $(VL_RAND) +spc=$(SPC) +vec=$(ACQ_VEC)/adc.txt $(call cov_file,top_acq) +mod=$(call vec_mod,$(ACQ_VEC)) \
	  +model=$(MODEL_SO) $(LONG_SB_ARGS) +adc_late=1 \
	  +llr_dump=$(ACQ_RUN)/llr.txt +max_clocks=$$(( $(call vec_clocks,$(ACQ_VEC)) + 2000 ))
	$(call float_check,$(ACQ_VEC),$(ACQ_RUN),$(ACQ_NFFT),$(ACQ_FLOAT_ARGS),)

RELOCK_RUN := $(BUILD)/run_relock

test-los_relock:
	$(call top_make,$(TOP_ACQ) $(MODEL_SO) $(MODEL_TOOL) $(BUILD)/fw/acq.so $(RELOCK_VEC)/header.json)
	@mkdir -p $(RELOCK_RUN)
	$(TOP_ACQ) +fw=$(BUILD)/fw/acq.so $(VL_RAND) +spc=$(SPC) +relock=1 $(call cov_file,top_los_relock) +vec=$(RELOCK_VEC)/adc.txt \
	  +model=$(MODEL_SO) $(LONG_SB_ARGS) +adc_late=1 \
	  +mod=$(call vec_mod,$(RELOCK_VEC)) +llr_dump=$(RELOCK_RUN)/llr.txt \
	  +max_clocks=$$(( $(call vec_clocks,$(RELOCK_VEC)) + 2000 ))
	$(call float_check,$(RELOCK_VEC),$(RELOCK_RUN),$(ACQ_NFFT),$(ACQ_FLOAT_ARGS),)

# The scoreboard stops at the first mismatching stream. SB_ARGS=+sb_all
# reports the first mismatch of every stream instead, and +sb_follow makes the
# model's units see the design's sequencer state.
SB_ARGS ?=

test-top_chain:
	$(call top_make,$(CHAIN_VEC)/header.json $(MODEL_SO) $(MODEL_TOOL) $(BUILD)/fw/chain.so $(TOP_FULL))
	@mkdir -p $(CHAIN_RUN)
	$(TOP_FULL) +fw=$(BUILD)/fw/chain.so $(VL_RAND) $(TOP_ARGS_full) +model=$(MODEL_SO) +vec=$(CHAIN_VEC)/adc.txt $(call cov_file,top_chain) \
	  +mod=$(call vec_mod,$(CHAIN_VEC)) +tone_thr=$(CHAIN_TONE_THR) +llr_dump=$(CHAIN_RUN)/llr.txt $(SB_ARGS) \
	  +snap_src=$(CHAIN_SNAP_SRC) +max_clocks=$$(( $(call vec_clocks,$(CHAIN_VEC)) + $(CHAIN_SNAP_CLOCKS) ))
	$(call float_check,$(CHAIN_VEC),$(CHAIN_RUN),$(NFFT),--tone-thr $(CHAIN_TONE_THR),--lock-optional)

# Dropouts of 40 symbols, shorter than the LOS debounce of 16 beats, starting
# at each of the P symbol positions of a beat, one per 20,000 symbols after
# the lock, and a 12 dB clipping burst over the training word of superframe
# 40. The LLRs must meet the LLR rule.
DR4_SUPERFRAMES := 48
DR4_VEC := $(BUILD)/vec_dr4_p$(SPC)
DR4_RUN := $(BUILD)/run_dr4
dr4_dropouts = $(foreach k,$(shell seq 0 $$(( $(SPC) - 1 ))),--dropout $$(( 200000 + $(k) * 20001 )):40)

$(DR4_VEC)/header.json: $(CASES)/customer.chan model/chan.py
	$(CHAN) $(CUSTOMER_CHAN_ARGS) $(dr4_dropouts) --clip-burst $$(( 40 * 8192 - 8 )):80 --seed 13 \
	  --superframes $(DR4_SUPERFRAMES) --spc $(SPC) --out $(dir $@)

test-dr4:
	$(call top_make,$(DR4_VEC)/header.json $(MODEL_TOOL) $(BUILD)/fw/acq.so $(TOP_FULL))
	@mkdir -p $(DR4_RUN)
	$(TOP_FULL) +fw=$(BUILD)/fw/acq.so $(VL_RAND) $(TOP_ARGS_full) +vec=$(DR4_VEC)/adc.txt $(call cov_file,top_dr4) +mod=$(call vec_mod,$(DR4_VEC)) \
	  +cd_mode=0 +llr_dump=$(DR4_RUN)/llr.txt +max_clocks=$$(( $(call vec_clocks,$(DR4_VEC)) + 2000 ))
	$(call float_check,$(DR4_VEC),$(DR4_RUN),$(NFFT),,)

# Channel cases run with the scoreboard on the chain firmware. Each case's
# vector is made from its file in dv/tests/cases. The run must reach LOCKED by
# the ADC beat given as +lock_by, which is the superframe of the first event
# where a case has events, so that they fall in LOCKED, and the 2^19-symbol
# budget otherwise. The LLR check then takes every polarization on its own.
lock_budget := $(shell expr 524288 / $(SPC))
lock_before = $(shell expr $(1) \* 8192 / $(SPC))
case_vec = $(BUILD)/vec_case_$(1)_p$(SPC)
case_run = $(BUILD)/run_$(1)

$(BUILD)/vec_case_%_p$(SPC)/header.json: $(CASES)/%.chan model/chan.py
	$(CHAN) $(call case_args,$*) --spc $(SPC) --out $(dir $@)

# case_test CASE BINARY NFFT FIRMWARE_ARGS MODEL_OPTIONS CHECK_OPTIONS [EXTRA_CHECK] [FEATURES]
# The LLR check runs even when the simulation failed, so that a failing run
# still reports its slipped and misaligned symbols. The run's output is kept
# in sim.log for checks that read the scoreboard's summary.
define case_test
$(call top_make,$(call case_vec,$(1))/header.json $(MODEL_SO) $(MODEL_TOOL) $(BUILD)/fw/chain.so $(2))
	@mkdir -p $(call case_run,$(1))
	$(2) +fw=$(BUILD)/fw/chain.so $(VL_RAND) +spc=$(SPC) +nfft=$(3) $(call cov_file,top_case_$(1)) $(or $(8),+cdc=1 +qam64=1 +snap=1) +model=$(MODEL_SO) \
	  +vec=$(call case_vec,$(1))/adc.txt +mod=$(call vec_mod,$(call case_vec,$(1))) \
	  +llr_dump=$(call case_run,$(1))/llr.txt $(4) $(SB_ARGS) \
	  +max_clocks=$$(( $(call vec_clocks,$(call case_vec,$(1))) + 2000 )) > $(call case_run,$(1))/sim.log 2>&1; \
	  code=$$?; cat $(call case_run,$(1))/sim.log; \
	  $(MODEL_TOOL) --vec $(call case_vec,$(1)) --out $(call case_run,$(1))/float --nfft $(3) \
	    --mod $(call vec_mod,$(call case_vec,$(1))) --float $(FLOAT_MODE) $(5) > $(call case_run,$(1))/float.log \
	    || code=1; \
	  python3 dv/top/acq_check.py --vec $(call case_vec,$(1)) --llr $(call case_run,$(1))/llr.txt \
	    --float-llr $(call case_run,$(1))/float/llr.txt --spc $(SPC) --both-pols --case $(1) $(6) || code=1; \
	  $(if $(7),$(7) || code=1;) exit $$code
endef

# A case test runs every case of its list and fails at the end if any failed.
run_cases = @fail=0; for name in $(1); do $(MAKE) -s case-$$name || fail=1; done; exit $$fail

CASE_16QAM_ARGS := +tone_thr=$(CHAIN_TONE_THR)
CASE_16QAM_MODEL := --tone-thr $(CHAIN_TONE_THR)

.PHONY: $(addprefix test-,slip shift offset_edge offset_edge_n128 ppm1000 pdl45)
.PHONY: $(addprefix case-,slip shift_16qam shift_64qam shift_qpsk offset_pos offset_neg offset_pos_n128 offset_neg_n128)
.PHONY: $(addprefix case-,ppm1000 pdl45_3db pdl45_6db pdl45_3db_off pdl45_6db_off min_16qam min_qpsk) test-min_chain

# Quarter turns of the carrier one symbol after a pilot and at symbol 8,170,
# both after LOCKED. The firmware sums SLIP_CNT and wants both slips counted.
# The pilot-aided mode takes the quadrant from the pilots and leaves the FRM
# no slip to correct, so this case runs the blind search (MODE.PILOTS off),
# with the winner-jump flag on at 6 test phases in the design and in both models.
test-slip:
	$(call run_cases,slip)

case-slip: FLOAT_MODE :=
case-slip:
	$(call case_test,slip,$(TOP_FULL),$(NFFT),$(CASE_16QAM_ARGS) +pilots=0 +wj_thr=6 +lock_by=$(call lock_before,11) \
	  +slips_min=2,$(CASE_16QAM_MODEL) --cpr-ctrl 0x601,)

# A symbol gained in superframe 9 and one lost in superframe 16, in LOCKED
# (superframes 11 and 17 for 16QAM, which locks later). The 16QAM case runs
# the blind search, so that only the FRM's release rule stands between chance
# pilot matches and the output.
test-shift:
	$(call run_cases,shift_64qam shift_qpsk shift_16qam)

case-shift_64qam case-shift_qpsk: case-%:
	$(call case_test,$*,$(TOP_FULL),$(NFFT),+lock_by=$(call lock_before,9),,)

case-shift_16qam: FLOAT_MODE :=
case-shift_16qam:
	$(call case_test,shift_16qam,$(TOP_FULL),$(NFFT),$(CASE_16QAM_ARGS) +pilots=0 +lock_by=$(call lock_before,11),\
	  $(CASE_16QAM_MODEL),)

# The edge of the coarse estimator's range, +4.8 GHz and -4.8 GHz, with the
# dispersion that a span of 8 symbols at N=32 carries, set by hand
# (CD_SPAN 64). The N=128 variant takes the example channel's 48 symbols.
test-offset_edge:
	$(call run_cases,offset_pos offset_neg)

case-offset_pos case-offset_neg: case-%:
	$(call case_test,$*,$(TOP_FULL),$(NFFT),+cd_span=64 +lock_by=$(lock_budget),--cd-span 64,)

test-offset_edge_n128:
	$(call run_cases,offset_pos_n128 offset_neg_n128)

case-offset_pos_n128 case-offset_neg_n128: case-%:
	$(call case_test,$*,$(TOP_ACQ),$(ACQ_NFFT),+cd_span=384 +tone_thr=96 +lock_by=$(lock_budget),--cd-span 384 --tone-thr 96,)

# ADC at +1,000 ppm. Besides the scoreboard's stream comparison, the LLR
# beats that the AXI4-Stream monitor counted must equal the model's.
test-ppm1000:
	$(call run_cases,ppm1000)

case-ppm1000:
	$(call case_test,ppm1000,$(TOP_FULL),$(NFFT),$(CASE_16QAM_ARGS) +lock_by=$(lock_budget),$(CASE_16QAM_MODEL),,\
	  python3 dv/top/beat_count.py --log $(call case_run,ppm1000)/sim.log --llr $(call case_run,ppm1000)/llr.txt)

# A 45-degree polarization state with 3 dB and 6 dB of loss on one
# transmitted polarization, so both equalizer rows are drawn to the other one.
# With EQ_CTRL cleared the two CPR outputs must carry the same transmitted
# polarization. At its reset value EQ_CTRL lets the MUP re-seed, RESEED_CNT
# must count it, the outputs must carry different polarizations and the LLRs
# must pass the check. The floating-point model runs at the reset value too.
test-pdl45:
	$(call run_cases,pdl45_3db_off pdl45_6db_off pdl45_3db pdl45_6db)

case-pdl45_3db case-pdl45_6db: case-%:
	$(call case_test,$*,$(TOP_FULL),$(NFFT),$(CASE_16QAM_ARGS) +reseeds_min=1 +lock_by=$(lock_budget) \
	  +cpr_dump=$(call case_run,$*)/cpr_design.txt,$(CASE_16QAM_MODEL),,\
	  python3 dv/top/cpr_pols.py --cpr $(call case_run,$*)/cpr_design.txt --vec $(call case_vec,$*) \
	    --spc $(SPC) --expect apart)

case-pdl45_3db_off case-pdl45_6db_off: case-%_off:
	$(call top_make,$(call case_vec,$*)/header.json $(MODEL_SO) $(BUILD)/fw/chain.so $(TOP_FULL))
	@mkdir -p $(call case_run,$*_off)
	$(TOP_FULL) +fw=$(BUILD)/fw/chain.so $(VL_RAND) $(TOP_ARGS_full) $(call cov_file,top_case_$*_off) +model=$(MODEL_SO) \
	  +vec=$(call case_vec,$*)/adc.txt +mod=$(call vec_mod,$(call case_vec,$*)) $(CASE_16QAM_ARGS) \
	  +eq_ctrl=0 +reseeds_max=0 +cpr_dump=$(call case_run,$*_off)/cpr_design.txt $(SB_ARGS) \
	  +max_clocks=$$(( $(call vec_clocks,$(call case_vec,$*)) + 2000 ))
	python3 dv/top/cpr_pols.py --cpr $(call case_run,$*_off)/cpr_design.txt --vec $(call case_vec,$*) \
	  --spc $(SPC) --expect same

# The build without CDC, 64QAM and snapshot: QPSK and 16QAM without
# dispersion to LOCKED, with the scoreboard's model in the same build.
test-min_chain:
	$(call run_cases,min_16qam min_qpsk)

case-min_16qam case-min_qpsk: case-%:
	$(call case_test,$*,$(TOP_MIN),$(NFFT),$(CASE_16QAM_ARGS) +lock_by=$(lock_budget),$(CASE_16QAM_MODEL) --no-cdc,,,\
	  +cdc=0 +qam64=0 +snap=0)

# A blind scan on noise, which has no clock tone: CD_SCAN must fail to SIGNAL
# with cause CD_FAIL and start again, with every LLR erased.
.PHONY: test-scan_noise

test-scan_noise:
	$(call top_make,$(MODEL_SO) $(BUILD)/fw/scan_noise.so $(TOP_FULL))
	$(TOP_FULL) +fw=$(BUILD)/fw/scan_noise.so $(VL_RAND) $(TOP_ARGS_full) $(call cov_file,top_scan_noise) +model=$(MODEL_SO) $(SB_ARGS) +max_clocks=100000

# Pilot-aided phase recovery in QPSK (MODE.PILOTS on, PA_LEN at reset): a
# symbol gained in LOCKED, and the CPR outputs swapped with one conjugated.
# The floating-point bound comes from the model with the mode on as well
# (FLOAT_MODE), and cpr_pols.py checks on that model's CPR outputs that the
# second case really swaps them and conjugates one.
.PHONY: test-pilot_aided $(addprefix case-,pa_shift_qpsk pa_swap_conj)
comma := ,

test-pilot_aided:
	$(call run_cases,pa_shift_qpsk pa_swap_conj)

case-pa_shift_qpsk:
	$(call case_test,pa_shift_qpsk,$(TOP_FULL),$(NFFT),+pilots=1 +pa_status=1 +lock_by=$(call lock_before,7),,)

case-pa_swap_conj:
	$(call case_test,pa_swap_conj,$(TOP_FULL),$(NFFT),+pilots=1 +pa_status=1 +lock_by=$(lock_budget),,,\
	  python3 dv/top/cpr_pols.py --cpr $(call case_run,pa_swap_conj)/float/cpr.txt \
	    --vec $(call case_vec,pa_swap_conj) --spc $(SPC) --expect 'Y$(comma)X*')

# LLR scale and timing loop cases, written after reset as the acquisition
# runs write them: MODE with the blind search unless a case says otherwise,
# RDE_DWELL and DD_DWELL at 256, CD_CTRL manual with the span given, every
# other register at its reset value. TONE_THR stays at its reset value. The
# run's sequencer states come from the firmware's notes (lock_check.py), and
# the LLRs must meet the LLR rule.
DWELL_ARGS := +rde_dwell=256 +dd_dwell=256
DWELL_MODEL := --rde-dwell 256 --dd-dwell 256
lock_check = python3 dv/top/lock_check.py --log $(call case_run,$(1))/sim.log $(2)

.PHONY: $(addprefix test-,llr_clean_64qam llr_span_16qam llr_clip_burst llr_first_scale ppm1000_reset p4_clean p4_step)
.PHONY: $(addprefix test-,ppm1000_reset_long ppm1000_reset_seeds p4_clean_seeds p4_ppm1000_reset p4_clean_long)
.PHONY: $(addprefix case-,llr_clean_64qam llr_clean_64qam_pilots llr_span_16qam llr_clip_burst llr_first_scale)
.PHONY: $(addprefix case-,ppm1000_reset ppm1000_reset_long p4_clean p4_step p4_ppm1000_reset p4_clean_long)

# 64QAM at 34 dB without dispersion, blind (MODE 2) and pilot-aided (MODE
# 0x12), LOCKED by superframe 5 so that three superframes of LLRs follow.
test-llr_clean_64qam:
	$(call run_cases,llr_clean_64qam llr_clean_64qam_pilots)

case-llr_clean_64qam: FLOAT_MODE :=
case-llr_clean_64qam:
	$(call case_test,llr_clean_64qam,$(TOP_FULL),$(NFFT),+pilots=0 $(DWELL_ARGS),$(DWELL_MODEL),,\
	  $(call lock_check,llr_clean_64qam,--lock-by $(call lock_before,5)))

case-llr_clean_64qam_pilots:
	$(call case_test,llr_clean_64qam_pilots,$(TOP_FULL),$(NFFT),+pilots=1 $(DWELL_ARGS),$(DWELL_MODEL),,\
	  $(call lock_check,llr_clean_64qam_pilots,--lock-by $(call lock_before,5)))

# 16QAM at 28 dB with the dispersion of the span limit at N=32 (CD_SPAN 64),
# tributary skew removed by SKEW (XI +8, XQ +8, YI +7, YQ -3), tributary gains,
# DC, quadrature errors and swapped polarizations, blind.
test-llr_span_16qam:
	$(call run_cases,llr_span_16qam)

case-llr_span_16qam: FLOAT_MODE :=
case-llr_span_16qam:
	$(call case_test,llr_span_16qam,$(TOP_FULL),$(NFFT),+pilots=0 $(DWELL_ARGS) +cd_span=64 +skew=0x1D070808,\
	  $(DWELL_MODEL) --cd-span 64 --skew 8 8 7 -3,,\
	  $(call lock_check,llr_span_16qam,--lock-by $(call lock_before,5)))

# 16QAM at 28 dB, blind, with five pairs of a dropout and a 12 dB clipping
# burst over a training word, all in LOCKED by superframe 7, under the
# scoreboard and the LLR rule.
test-llr_clip_burst:
	$(call run_cases,llr_clip_burst)

case-llr_clip_burst: FLOAT_MODE :=
case-llr_clip_burst:
	$(call case_test,llr_clip_burst,$(TOP_FULL),$(NFFT),+pilots=0 $(DWELL_ARGS),$(DWELL_MODEL),,\
	  $(call lock_check,llr_clip_burst,--lock-by $(call lock_before,7)))

# Blind 16QAM at 28 dB and 64QAM at 34 dB with just under 1 % of the ADC samples
# clipped, a rotating polarization state, DGD, +500 ppm and a few symbols of
# dispersion set by hand (CD_SPAN 26 and -38). LOCKED by superframe 5, then
# the LLR rule, with its bound also applied to the payload, the training
# words and the pilots each on their own (--by-kind), because the clipped
# training-word corners are too few to move the bound of the whole run.
.PHONY: $(addprefix test-,llr_clip_16qam llr_clip_64qam llr_span_sag)
.PHONY: $(addprefix case-,llr_clip_16qam llr_clip_64qam llr_span_sag)

test-llr_clip_16qam:
	$(call run_cases,llr_clip_16qam)

test-llr_clip_64qam:
	$(call run_cases,llr_clip_64qam)

case-llr_clip_16qam case-llr_clip_64qam: FLOAT_MODE :=
case-llr_clip_16qam:
	$(call case_test,llr_clip_16qam,$(TOP_FULL),$(NFFT),+pilots=0 $(DWELL_ARGS) +cd_span=26,\
	  $(DWELL_MODEL) --cd-span 26,--by-kind,\
	  $(call lock_check,llr_clip_16qam,--lock-by $(call lock_before,5)))

case-llr_clip_64qam:
	$(call case_test,llr_clip_64qam,$(TOP_FULL),$(NFFT),+pilots=0 $(DWELL_ARGS) +cd_span=-38,\
	  $(DWELL_MODEL) --cd-span -38,--by-kind,\
	  $(call lock_check,llr_clip_64qam,--lock-by $(call lock_before,5)))

# The channel of llr_span_16qam on a vector whose equalizer output power
# dips to about 60 % some 1,750 clocks after LOCKED, with the same checks.
test-llr_span_sag:
	$(call run_cases,llr_span_sag)

case-llr_span_sag: FLOAT_MODE :=
case-llr_span_sag:
	$(call case_test,llr_span_sag,$(TOP_FULL),$(NFFT),+pilots=0 $(DWELL_ARGS) +cd_span=64 +skew=0x1D070808,\
	  $(DWELL_MODEL) --cd-span 64 --skew 8 8 7 -3,--by-kind,\
	  $(call lock_check,llr_span_sag,--lock-by $(call lock_before,5)))

# QPSK at 9.25 dB, blind. The firmware starts the acquisition again 2,048
# clocks after each LOCKED, so that every LLR checked comes from the first two
# superframes after a LOCKED, where the DMP erases a polarization until its
# noise variance has been measured on the new sync, and the restarts meet
# LLR beats in flight. Four or five acquisitions fit in the vector and at
# least four are wanted. The floating-point model runs without the restarts,
# so its count covers one acquisition.
test-llr_first_scale:
	$(call run_cases,llr_first_scale)

case-llr_first_scale: FLOAT_MODE :=
case-llr_first_scale:
	$(call case_test,llr_first_scale,$(TOP_FULL),$(NFFT),+pilots=0 $(DWELL_ARGS) +restart_after=2048,\
	  $(DWELL_MODEL),,$(call lock_check,llr_first_scale,--locks-min 4))

# QPSK at 22 dB with the ADC 1,000 ppm fast and TONE_THR at its reset value,
# blind. The LLRs are checked only if it locks. The requirement is LOCKED
# within 2^19 symbols, which ppm1000_reset_long holds over 66 superframes and
# ppm1000_reset_seeds on the model on more seeds. The CI run has 16
# superframes and asks LOCKED by superframe 12, over twice the time that the
# same channel takes from 0 to +500 ppm.
test-ppm1000_reset:
	$(call run_cases,ppm1000_reset)

test-ppm1000_reset_long:
	$(call run_cases,ppm1000_reset_long)

case-ppm1000_reset case-ppm1000_reset_long: FLOAT_MODE :=
case-ppm1000_reset:
	$(call case_test,ppm1000_reset,$(TOP_FULL),$(NFFT),+pilots=0 $(DWELL_ARGS),$(DWELL_MODEL),--lock-optional,\
	  $(call lock_check,ppm1000_reset,--lock-by $(call lock_before,12)))

case-ppm1000_reset_long:
	$(call case_test,ppm1000_reset_long,$(TOP_FULL),$(NFFT),+pilots=0 $(DWELL_ARGS),$(DWELL_MODEL),--lock-optional,\
	  $(call lock_check,ppm1000_reset_long,--lock-by $(lock_budget)))

SEED_SWEEP_SEEDS ?= 1,2,3,4,5,6
SEED_SWEEP_RUN := $(BUILD)/sweep

test-ppm1000_reset_seeds:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/top/seed_sweep.py --case $(CASES)/ppm1000_reset_long.chan --seeds $(SEED_SWEEP_SEEDS) --spc 8 --nfft 32 \
	  --model $(MODEL_TOOL) --out $(SEED_SWEEP_RUN)/ppm1000_reset -- $(DWELL_MODEL)

# P=4 and N=16 on the build without CDC, 64QAM and snapshot. The tests call
# themselves again at that size, so that the build, vector and checks follow.
# p4_clean is clean QPSK at 22 dB, blind, which must reach LOCKED within 12
# of its 16 superframes and keep it to the end. p4_clean_seeds runs the case
# on the model on more seeds over the 2^19-symbol budget.
test-p4_clean:
	@$(MAKE) -s SPC=4 NFFT=16 case-p4_clean

case-p4_clean: FLOAT_MODE :=
case-p4_clean:
	$(call case_test,p4_clean,$(TOP_MIN),$(NFFT),+pilots=0 $(DWELL_ARGS),$(DWELL_MODEL) --no-cdc,,\
	  $(call lock_check,p4_clean,--lock-by $(call lock_before,12) --stay-locked),+cdc=0 +qam64=0 +snap=0)

# p4_clean_long runs the same channel on the design over 66 superframes,
# LOCKED by superframe 12 and kept to the end.
test-p4_clean_long:
	@$(MAKE) -s SPC=4 NFFT=16 case-p4_clean_long

case-p4_clean_long: FLOAT_MODE :=
case-p4_clean_long:
	$(call case_test,p4_clean_long,$(TOP_MIN),$(NFFT),+pilots=0 $(DWELL_ARGS),$(DWELL_MODEL) --no-cdc,,\
	  $(call lock_check,p4_clean_long,--lock-by $(call lock_before,12) --stay-locked),+cdc=0 +qam64=0 +snap=0)

test-p4_clean_seeds:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/top/seed_sweep.py --case $(CASES)/p4_clean.chan --seeds $(SEED_SWEEP_SEEDS) --spc 4 --nfft 16 \
	  --superframes 66 --stay-locked --model $(MODEL_TOOL) --out $(SEED_SWEEP_RUN)/p4_clean -- $(DWELL_MODEL) --no-cdc

# The channel of ppm1000_reset at P=4 and N=16 on the same build, with the
# same lock requirement and the LLRs checked only if it locks.
test-p4_ppm1000_reset:
	@$(MAKE) -s SPC=4 NFFT=16 case-p4_ppm1000_reset

case-p4_ppm1000_reset: FLOAT_MODE :=
case-p4_ppm1000_reset:
	$(call case_test,p4_ppm1000_reset,$(TOP_MIN),$(NFFT),+pilots=0 $(DWELL_ARGS),$(DWELL_MODEL) --no-cdc,--lock-optional,\
	  $(call lock_check,p4_ppm1000_reset,--lock-by $(call lock_before,12)),+cdc=0 +qam64=0 +snap=0)

# 16QAM at 28 dB with the ADC 119 ppm fast, blind, at P=4 and N=16. Besides
# the LLR rule, the step of the timing words in LOCKED must stay within 10 %
# of ppm·2^21·10^-6 in every mean of 600 words (step_check.py).
test-p4_step:
	@$(MAKE) -s SPC=4 NFFT=16 case-p4_step

case-p4_step: FLOAT_MODE :=
case-p4_step:
	$(call case_test,p4_step,$(TOP_MIN),$(NFFT),+pilots=0 $(DWELL_ARGS) +tim_dump=$(call case_run,p4_step)/tim.txt,\
	  $(DWELL_MODEL) --no-cdc,,\
	  $(call lock_check,p4_step,--lock-by $(call lock_before,8)) || code=1; \
	  python3 dv/top/step_check.py --tim $(call case_run,p4_step)/tim.txt --vec $(call case_vec,p4_step),\
	  +cdc=0 +qam64=0 +snap=0)

# 16QAM at 28 dB in a fixed 45-degree polarization state with 3 dB of loss
# on transmitted Y, blind, on the same build at P=4 and N=16, with the ADC
# running from reset (dv/fw/steady.c). LOCKED must be reached and kept in
# STATUS and INT_STATUS, the design must equal the model, and of the payload
# symbols from 2.25 superframes after the LOCKED read to the end at most
# 0.3 % may leave erased (steady_check.py), besides the LLR rule. The
# checks after the simulation run even when it failed.
.PHONY: test-p4_steady case-p4_steady
STEADY_RUN = $(call case_run,p4_steady)
STEADY_VEC = $(call case_vec,p4_steady)

test-p4_steady:
	@$(MAKE) -s SPC=4 NFFT=16 case-p4_steady

case-p4_steady:
	$(call top_make,$(STEADY_VEC)/header.json $(MODEL_SO) $(MODEL_TOOL) $(BUILD)/fw/steady.so $(TOP_MIN))
	@mkdir -p $(STEADY_RUN)
	$(TOP_MIN) +fw=$(BUILD)/fw/steady.so $(VL_RAND) $(TOP_ARGS_min) $(call cov_file,top_case_p4_steady) \
	  +model=$(MODEL_SO) +vec=$(STEADY_VEC)/adc.txt +mod=$(call vec_mod,$(STEADY_VEC)) $(DWELL_ARGS) $(SB_ARGS) \
	  +llr_dump=$(STEADY_RUN)/llr.txt +max_clocks=$$(( $(call vec_clocks,$(STEADY_VEC)) + 2000 )) \
	  > $(STEADY_RUN)/sim.log 2>&1; code=$$?; cat $(STEADY_RUN)/sim.log; \
	  $(MODEL_TOOL) --vec $(STEADY_VEC) --out $(STEADY_RUN)/float --nfft $(NFFT) --mod $(call vec_mod,$(STEADY_VEC)) \
	    --float $(DWELL_MODEL) --no-cdc > $(STEADY_RUN)/float.log || code=1; \
	  python3 dv/top/acq_check.py --vec $(STEADY_VEC) --llr $(STEADY_RUN)/llr.txt \
	    --float-llr $(STEADY_RUN)/float/llr.txt --spc $(SPC) --both-pols --case p4_steady || code=1; \
	  python3 dv/top/steady_check.py --log $(STEADY_RUN)/sim.log --llr $(STEADY_RUN)/llr.txt --vec $(STEADY_VEC) \
	    --spc $(SPC) --case p4_steady || code=1; \
	  exit $$code

# The sequencer's decision-quality rules on 12 superframes of the chain
# channel, one run per rule with the model alongside: DQ_ENTER at 0 from the
# start holds FRAME until it times out, DQ_ENTER lowered to 0 in EQ_DD holds
# EQ_DD until it times out, and DQ_COLLAPSE lowered to 0 in EQ_DD and in
# LOCKED falls back to EQ_RDE with cause QUALITY. The thresholds sit at 0
# because no real measure reaches 0.
QUALITY_VEC := $(BUILD)/vec_quality_p$(SPC)
QUALITY_CASES := 0 1 2 3
.PHONY: test-quality

$(QUALITY_VEC)/header.json: $(CASES)/chain.chan model/chan.py
	$(CHAN) $(CHAIN_CHAN_ARGS) --seed 5 --symbols 98304 --spc $(SPC) --out $(dir $@)

test-quality:
	$(call top_make,$(QUALITY_VEC)/header.json $(MODEL_SO) $(BUILD)/fw/quality.so $(TOP_FULL))
	@fail=0; for c in $(QUALITY_CASES); do \
	  $(TOP_FULL) +fw=$(BUILD)/fw/quality.so $(VL_RAND) $(TOP_ARGS_full) +model=$(MODEL_SO) +vec=$(QUALITY_VEC)/adc.txt \
	    +mod=$(call vec_mod,$(QUALITY_VEC)) +tone_thr=$(CHAIN_TONE_THR) +case=$$c $(SB_ARGS) \
	    +max_clocks=$$(( $(call vec_clocks,$(QUALITY_VEC)) + 2000 )) || fail=1; \
	done; [ $$fail = 0 ] && echo "PASS quality (cases $(QUALITY_CASES))" || { echo "FAIL quality"; exit 1; }

# Robustness at the SNR of the BER target: 2^22 symbols after a lock within
# the first 16 superframes, SOP rotating at 1e-5 rad per symbol, 1% clipping.
# No slipped or misaligned symbol may leave unerased with a wrong sign. The
# payload BER is printed without a limit, because the accuracy tests hold it.
# The scoreboard is left out (ROBUST_SB_ARGS adds it), because the model
# alongside more than doubles a run of 540,000 clocks, and the shorter
# tests compare the same streams. ROBUST_SUPERFRAMES runs a shorter piece
# of the same channel in its own directory.
ROBUST_SUPERFRAMES ?=
ROBUST_SB_ARGS ?=
ROBUST_CASE := robust_16qam$(if $(ROBUST_SUPERFRAMES),_sf$(ROBUST_SUPERFRAMES))
ROBUST_VEC := $(call case_vec,$(ROBUST_CASE))
ROBUST_RUN := $(call case_run,$(ROBUST_CASE))
.PHONY: test-robust

$(ROBUST_VEC)/header.json: $(CASES)/robust_16qam.chan model/chan.py
	$(CHAN) $(call case_args,robust_16qam) $(if $(ROBUST_SUPERFRAMES),--superframes $(ROBUST_SUPERFRAMES)) \
	  --spc $(SPC) --out $(dir $@)

test-robust:
	$(call top_make,$(ROBUST_VEC)/header.json $(if $(ROBUST_SB_ARGS),$(MODEL_SO)) $(MODEL_TOOL) $(BUILD)/fw/chain.so \
	  $(TOP_FULL))
	@mkdir -p $(ROBUST_RUN)
	$(TOP_FULL) +fw=$(BUILD)/fw/chain.so $(VL_RAND) $(TOP_ARGS_full) +vec=$(ROBUST_VEC)/adc.txt $(call cov_file,top_robust) +mod=$(call vec_mod,$(ROBUST_VEC)) \
	  $(if $(ROBUST_SB_ARGS),+model=$(MODEL_SO) $(ROBUST_SB_ARGS)) $(CASE_16QAM_ARGS) +lock_by=$(call lock_before,16) \
	  +llr_dump=$(ROBUST_RUN)/llr.txt +max_clocks=$$(( $(call vec_clocks,$(ROBUST_VEC)) + 2000 )) \
	  > $(ROBUST_RUN)/sim.log 2>&1; code=$$?; cat $(ROBUST_RUN)/sim.log; \
	  $(MODEL_TOOL) --vec $(ROBUST_VEC) --out $(ROBUST_RUN)/float --nfft $(NFFT) --mod $(call vec_mod,$(ROBUST_VEC)) \
	    --float $(FLOAT_MODE) $(CASE_16QAM_MODEL) > $(ROBUST_RUN)/float.log || code=1; \
	  python3 dv/top/acq_check.py --vec $(ROBUST_VEC) --llr $(ROBUST_RUN)/llr.txt \
	    --float-llr $(ROBUST_RUN)/float/llr.txt --spc $(SPC) --both-pols --no-ber-limit || code=1; \
	  exit $$code

# The product size, P=64 and N=256 (TOP_P64_SPC and TOP_P64_NFFT for another
# size), on the example channel through LOCKED with the scoreboard and the
# LLR check. As in the acquisition runs, the scoreboard reports the first
# mismatch of every stream (LONG_SB_ARGS). TOP_P64_CHAN appends chan.py
# options, for example --ppm 0.
#
# This build needs most of the shared machine, so it has its own directory
# and cheaper options: no coverage (the run writes none), small C++ files and
# functions, TOP_P64_JOBS jobs at nice 10, and each process held to
# TOP_P64_VMEM kB of virtual memory, so that a build that outgrows the
# machine fails instead of stalling everybody else. Verilator and the C++
# compile run as two steps, because with --build Verilator keeps its own
# memory (3.7 GB at P=16) through the whole compile. Verilator groups its
# files into as many units as it has jobs, which at two jobs gives two units
# too large to compile, so TOP_P64_GROUPS sets the count (4P by default). A
# compile that was stopped resumes from the objects it left.
TOP_P64_SPC ?= 64
TOP_P64_NFFT ?= 256
TOP_P64_JOBS ?= 2
TOP_P64_VMEM ?= 12000000
TOP_P64_OPT ?= -O1
TOP_P64_SPLIT ?= 4000
TOP_P64_SPLIT_CFUNCS ?= 500
TOP_P64_GROUPS ?= $(shell expr 4 \* $(TOP_P64_SPC))
TOP_P64_SUPERFRAMES ?= 48
TOP_P64_CHAN ?=
TOP_P64_DIR := $(BUILD)/top_long_p$(TOP_P64_SPC)_n$(TOP_P64_NFFT)
TOP_P64_BIN := $(TOP_P64_DIR)/Vtb_top
TOP_P64_VEC := $(BUILD)/vec_top_p$(TOP_P64_SPC)
TOP_P64_RUN := $(BUILD)/run_top_p$(TOP_P64_SPC)
TOP_TESTS += top_p64
LONG_TESTS += top_p64
.PHONY: test-top_p64

TOP_P64_FLAGS := --main --exe --timing --assert -j $(TOP_P64_JOBS) -Wno-fatal -Wno-lint -Wno-style $(VL_XFLAGS) \
  --output-split $(TOP_P64_SPLIT) --output-split-cfuncs $(TOP_P64_SPLIT_CFUNCS) --output-groups $(TOP_P64_GROUPS) \
  -CFLAGS -I$(CURDIR)/dv/top -LDFLAGS -rdynamic -LDFLAGS -ldl

$(TOP_P64_DIR)/verilated: $(RTL_F) $(RTL_SRC) $(TOP_TB_SRC) $(TOP_TB_CPP) dv/top/tb_fw.h
	@mkdir -p $(TOP_P64_DIR)
	rm -f $@
	ulimit -v $(TOP_P64_VMEM) && nice -n 10 $(VERILATOR) $(TOP_P64_FLAGS) -Irtl -f $(RTL_F) $(TOP_TB_SRC) \
	  $(addprefix $(CURDIR)/,$(TOP_TB_CPP)) --top-module tb_top -GSPC=$(TOP_P64_SPC) -GNFFT=$(TOP_P64_NFFT) \
	  $(TOP_CFG_full) -Mdir $(TOP_P64_DIR) -o Vtb_top > $(TOP_P64_DIR)/build.log 2>&1 \
	  || { tail -30 $(TOP_P64_DIR)/build.log; exit 1; }
	touch $@

$(TOP_P64_BIN): $(TOP_P64_DIR)/verilated
	ulimit -v $(TOP_P64_VMEM) && nice -n 10 $(MAKE) -C $(TOP_P64_DIR) -f Vtb_top.mk -j $(TOP_P64_JOBS) \
	  OPT_FAST=$(TOP_P64_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(TOP_P64_OPT) Vtb_top > $(TOP_P64_DIR)/compile.log 2>&1 \
	  || { tail -30 $(TOP_P64_DIR)/compile.log; exit 1; }

test-top_p64:
	$(call top_make,$(MODEL_SO) $(MODEL_TOOL) $(BUILD)/fw/chain.so $(TOP_P64_BIN))
	@mkdir -p $(TOP_P64_RUN)
	$(CHAN) $(call case_args,example) --seed 11 --superframes $(TOP_P64_SUPERFRAMES) --spc $(TOP_P64_SPC) \
	  $(TOP_P64_CHAN) --out $(TOP_P64_VEC)
	$(TOP_P64_BIN) +fw=$(BUILD)/fw/chain.so $(VL_RAND) +spc=$(TOP_P64_SPC) +nfft=$(TOP_P64_NFFT) +cdc=1 +qam64=1 +snap=1 \
	  +model=$(MODEL_SO) +vec=$(TOP_P64_VEC)/adc.txt +mod=$(call vec_mod,$(TOP_P64_VEC)) +cd_span=384 \
	  +lock_by=$$(( 524288 / $(TOP_P64_SPC) )) +llr_dump=$(TOP_P64_RUN)/llr.txt $(LONG_SB_ARGS) \
	  +max_clocks=$$(( $(call vec_clocks,$(TOP_P64_VEC)) + 2000 ))
	$(MODEL_TOOL) --vec $(TOP_P64_VEC) --out $(TOP_P64_RUN)/float --nfft $(TOP_P64_NFFT) \
	  --mod $(call vec_mod,$(TOP_P64_VEC)) --float $(FLOAT_MODE) --cd-span 384 > $(TOP_P64_RUN)/float.log
	python3 dv/top/acq_check.py --vec $(TOP_P64_VEC) --llr $(TOP_P64_RUN)/llr.txt \
	  --float-llr $(TOP_P64_RUN)/float/llr.txt --spc $(TOP_P64_SPC)

# A loss of signal of 300 beats from ADC beat 1,911, in FO_COARSE of the first
# attempt, on the example's impairments at 3 dB above the SNR of the BER
# target: blind QPSK with the ADC 39.8 ppm fast and blind 16QAM at +500 ppm.
# LOCKED must come within 2^19 symbols of the STATUS read that sees LOS clear,
# and the run ends three superframes after it, or when the budget is spent.
# The vectors cover the budget and that window, so the LLRs are checked in
# full only when LOCKED came in time (los_check.py).
LOS_FIRST_CASES := los_first_qpsk los_first_16qam
LOS_FIRST_WINDOW := $(call lock_before,3)
TOP_TESTS += los_first_attempt
.PHONY: test-los_first_attempt $(addprefix case-,$(LOS_FIRST_CASES))

test-los_first_attempt:
	$(call run_cases,$(LOS_FIRST_CASES))

case-los_first_qpsk case-los_first_16qam: case-%:
	$(call top_make,$(call case_vec,$*)/header.json $(MODEL_SO) $(MODEL_TOOL) $(BUILD)/fw/los_first.so $(TOP_FULL))
	@mkdir -p $(call case_run,$*)
	$(TOP_FULL) +fw=$(BUILD)/fw/los_first.so $(VL_RAND) $(TOP_ARGS_full) $(call cov_file,top_case_$*) +model=$(MODEL_SO) \
	  +vec=$(call case_vec,$*)/adc.txt +mod=$(call vec_mod,$(call case_vec,$*)) +cd_span=-3 $(DWELL_ARGS) \
	  +llr_window=$(LOS_FIRST_WINDOW) +llr_dump=$(call case_run,$*)/llr.txt $(SB_ARGS) \
	  +max_clocks=$$(( $(call vec_clocks,$(call case_vec,$*)) + 2000 )) > $(call case_run,$*)/sim.log 2>&1; \
	  code=$$?; cat $(call case_run,$*)/sim.log; \
	  $(MODEL_TOOL) --vec $(call case_vec,$*) --out $(call case_run,$*)/float --nfft $(NFFT) \
	    --mod $(call vec_mod,$(call case_vec,$*)) --float --cd-span -3 $(DWELL_MODEL) > $(call case_run,$*)/float.log \
	    || code=1; \
	  python3 dv/top/los_check.py --log $(call case_run,$*)/sim.log --case $* --spc $(SPC) \
	    --window $(LOS_FIRST_WINDOW) --vec $(call case_vec,$*) --llr $(call case_run,$*)/llr.txt \
	    --float-llr $(call case_run,$*)/float/llr.txt || code=1; \
	  exit $$code
