UNIT_TESTS += model_dmp

model-unit-driver:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) $(BUILD)/model/dvk_unit

test-model_dmp: model-unit-driver
	python3 dv/unit/model/check_dmp.py

UNIT_TESTS += model_fe

test-model_fe: model-unit-driver
	python3 dv/unit/model/check_fe.py

UNIT_TESTS += model_rsm

test-model_rsm: model-unit-driver
	python3 dv/unit/model/check_rsm.py

UNIT_TESTS += model_fft model_cdc

test-model_fft: model-unit-driver
	python3 dv/unit/model/check_cdc.py fft

test-model_cdc: model-unit-driver
	python3 dv/unit/model/check_cdc.py

UNIT_TESTS += model_meq

test-model_meq: model-unit-driver
	python3 dv/unit/model/check_meq.py

UNIT_TESTS += model_ctl

test-model_ctl: model-unit-driver
	python3 dv/unit/model/check_ctl.py

UNIT_TESTS += model_top

test-model_top:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build $(BUILD)/model/dpi_check
	python3 dv/unit/model/check_top.py

UNIT_TESTS += model_frm

test-model_frm: model-unit-driver
	python3 dv/unit/model/check_frm.py

UNIT_TESTS += model_foe

test-model_foe: model-unit-driver
	python3 dv/unit/model/check_foe.py

UNIT_TESTS += model_cpr

test-model_cpr: model-unit-driver
	python3 dv/unit/model/check_cpr.py

UNIT_TESTS += model_mup

test-model_mup: model-unit-driver
	python3 dv/unit/model/check_mup.py

UNIT_TESTS += model_conv model_conv_qpsk

# eq_conv at the SNR of the BER target and 1 dB below, and on outputs that stay mixed
test-model_conv: model-unit-driver
	python3 dv/unit/model/check_conv.py

test-model_conv_qpsk: model-unit-driver
	python3 dv/unit/model/check_conv.py --mods qpsk --mixed none --name model_conv_qpsk

UNIT_TESTS += model_ted

test-model_ted: model-unit-driver
	python3 dv/unit/model/check_ted.py

# the TED model taken into the slow gear before its step has pulled in, at P=64 and P=8
UNIT_TESTS += model_ted_entry

test-model_ted_entry: model-unit-driver
	python3 dv/unit/model/check_ted_entry.py

UNIT_TESTS += model_acq

test-model_acq:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_acq.py

UNIT_TESTS += model_lock model_llr

test-model_lock:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_lock.py --mods 16qam,qpsk --superframes 20

test-model_llr:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_lock.py --mods 16qam,qpsk --superframes 20 --llr --name model_llr

UNIT_TESTS += model_llr_checks

test-model_llr_checks:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_lock.py --mods 16qam,qpsk --superframes 20 --llr --frm-checks --name model_llr_checks

TOP_TESTS += model_lock_long
LONG_TESTS += model_lock_long

test-model_lock_long:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_lock.py --mods qpsk,16qam,64qam --superframes 72 --llr --name model_lock_long

TOP_TESTS += model_lock_long_checks
LONG_TESTS += model_lock_long_checks

test-model_lock_long_checks:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_lock.py --mods qpsk,16qam,64qam --superframes 72 --llr --frm-checks --name model_lock_long_checks

TOP_TESTS += model_lock_long_pilots
LONG_TESTS += model_lock_long_pilots

test-model_lock_long_pilots:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_lock.py --mods qpsk,16qam,64qam --superframes 72 --llr --frm-checks --pilots \
	  --float-bound --name model_lock_long_pilots

TOP_TESTS += model_robust
LONG_TESTS += model_robust

# P comes from SPC. The example's 48 symbols of span need N=128 at least, so
# the default NFFT=32 runs at 128, and SPC=64 NFFT=256 gives the product size.
# 2^22 symbols after the lock take about 15 minutes a modulation at P=8.
MODEL_ROBUST_NFFT = $(if $(filter 32,$(NFFT)),128,$(NFFT))
MODEL_ROBUST_ARGS ?= --mods qpsk,16qam,64qam --pilots qpsk,16qam,64qam

test-model_robust:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_robust.py --nfft $(MODEL_ROBUST_NFFT) $(MODEL_ROBUST_ARGS)

TOP_TESTS += model_ted_jitter
LONG_TESTS += model_ted_jitter

test-model_ted_jitter:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_jitter.py

# a loss of light during the first acquisition attempt, LOCKED within 2^19 symbols of its return
TOP_TESTS += model_ted_los
LONG_TESTS += model_ted_los

test-model_ted_los:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_ted_los.py

TOP_TESTS += model_ppm_p64 model_acq_p64
LONG_TESTS += model_ppm_p64 model_acq_p64

test-model_ppm_p64:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_acq.py --ppm

test-model_acq_p64:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_acq.py --lock --product

# Scale of the CPR output on the transmitted grid at the SNR of the BER target, 16QAM and 64QAM,
# at ACC_SPC and ACC_NFFT (P=64, N=256) whatever SPC is. SCALE_ARGS passes options, for example
# --without ppm to keep the other impairments of the example channel.
SCALE_ARGS ?=
UNIT_TESTS += model_scale

test-model_scale:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_scale.py --spc $(ACC_SPC) --nfft $(ACC_NFFT) $(SCALE_ARGS)

# The same measure after a 10-beat dropout in LOCKED, under the LOS debounce, at P=64 and N=256
UNIT_TESTS += model_scale_dropout

test-model_scale_dropout:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_scale.py --mods "" --dropout-mods 16qam,64qam --name model_scale_dropout $(SCALE_ARGS)

# LLR release and the full-magnitude bound of 64QAM at 34 dB, where the framer's scale check is
# tightest: from the first LOCKED on the example channel, and after ADC gain steps of 0.5 and 1.5 dB
# in LOCKED on AWGN with 1 % clipping, and of 1.5 dB with the ADC at 32 codes RMS (P=8)
UNIT_TESTS += model_scale_first_sync model_scale_step

test-model_scale_first_sync:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_scale_release.py --cases first_sync --name model_scale_first_sync

test-model_scale_step:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_scale_release.py --cases step_6pct,step_19pct,step_19pct_unclipped --name model_scale_step

# Accuracy target at P=64 and N=256 on the reference model. ACC_SPC and
# ACC_NFFT run another size, and ACC_ARGS and BUDGET_ARGS pass options to the
# scripts (for example --without ppm, or --rows awgn,clip for the budget).
ACC_SPC ?= 64
ACC_NFFT ?= 256
ACC_ARGS ?=
BUDGET_ARGS ?=
TOP_TESTS += accuracy accuracy_budget
LONG_TESTS += accuracy accuracy_budget

test-accuracy:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_accuracy.py --spc $(ACC_SPC) --nfft $(ACC_NFFT) $(ACC_ARGS)

test-accuracy_budget:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_budget.py --spc $(ACC_SPC) --nfft $(ACC_NFFT) $(BUDGET_ARGS)

# the channel of llr_span_16qam on 16-superframe vectors of three other seeds
UNIT_TESTS += model_span

test-model_span:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_span.py

# radial error per slot of the superframe on the example channel, P from SPC;
# P=64 locks later in superframes and takes twice the length
MODEL_SLOTS_ARGS = --nfft $(MODEL_ROBUST_NFFT) --superframes $(if $(filter 64,$(SPC)),64,32)
UNIT_TESTS += model_slots
TOP_TESTS += model_slots_64qam

test-model_slots:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_slots.py --mods 16qam $(MODEL_SLOTS_ARGS) --name model_slots

test-model_slots_64qam:
	$(MAKE) -s -f model/model.mk BUILD=$(BUILD) model-build
	python3 dv/unit/model/check_slots.py --mods 64qam $(MODEL_SLOTS_ARGS) --name model_slots_64qam
# Rotation rate sweep of the second-order tap tracking at P=64 (MUP chapter,
# section Second-order tracking). TRACK_ARGS passes options, for example
# --eq-ctrl 3 to run it with TRACK_EN low.
TRACK_ARGS ?=
TOP_TESTS += model_track_sweep
LONG_TESTS += model_track_sweep
test-model_track_sweep:
	python3 dv/unit/model/check_track.py --spc $(ACC_SPC) --nfft $(ACC_NFFT) $(TRACK_ARGS)
# Decision-quality figures of the MUP chapter (section Measured figures) at
# P=64 and N=256, and the DQ_THR reset values against them. DQ_ARGS passes
# options, for example --superframes 72 with ACC_SPC=8 ACC_NFFT=128.
DQ_ARGS ?=
TOP_TESTS += model_dq_figures
LONG_TESTS += model_dq_figures
test-model_dq_figures:
	python3 dv/unit/model/check_quality.py --spc $(ACC_SPC) --nfft $(ACC_NFFT) $(DQ_ARGS)
