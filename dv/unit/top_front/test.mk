# Front-end streams against the model at the top level, on the shared top-level builds
UNIT_TESTS += top_front
TOP_TESTS += top_front_n128
LONG_TESTS += top_front_n128

FRONT_CHAN_ARGS := --mod 16qam --snr-at-ber 2e-2 --margin 3 --ppm 100 --fo 1e9 --clip 0.01 --gap-prob 0.05 --seed 5
FRONT_SYMBOLS ?= 65536
FRONT_VEC := $(BUILD)/vec_front_p$(SPC)_s$(FRONT_SYMBOLS)
FRONT_VEC_CD := $(BUILD)/vec_front_cd_p$(SPC)_s$(FRONT_SYMBOLS)

# XQ two samples late, and a second ACQ_START with beats in flight
$(FRONT_VEC)/header.json:
	$(CHAN) $(FRONT_CHAN_ARGS) --skew 0 2 0 0 --symbols $(FRONT_SYMBOLS) --spc $(SPC) --out $(dir $@)

$(FRONT_VEC_CD)/header.json:
	$(CHAN) $(FRONT_CHAN_ARGS) --cd 48 --symbols $(FRONT_SYMBOLS) --spc $(SPC) --out $(dir $@)

# The model's units follow the design's sequencer state, so the front-end
# streams stay comparable when the two sequencers part.
FRONT_SB := +sb_front +sb_all +sb_follow

.PHONY: test-top_front test-top_front_n128

test-top_front:
	$(call top_make,$(FRONT_VEC)/header.json $(MODEL_SO) $(BUILD)/fw/front.so $(TOP_FULL))
	$(TOP_FULL) +fw=$(BUILD)/fw/front.so $(TOP_ARGS_full) $(VL_RAND) $(call cov_file,top_front) +model=$(MODEL_SO) $(FRONT_SB) \
	  +vec=$(FRONT_VEC)/adc.txt +tone_thr=64 +skew=512 +adc_delay=16 +restart_at=3000 \
	  +max_clocks=$$(( $(call vec_clocks,$(FRONT_VEC)) + 4000 ))

test-top_front_n128:
	$(call top_make,$(FRONT_VEC_CD)/header.json $(MODEL_SO) $(BUILD)/fw/front.so $(TOP_ACQ))
	$(TOP_ACQ) +fw=$(BUILD)/fw/front.so $(VL_RAND) $(call cov_file,top_front_n128) +spc=$(SPC) +nfft=$(ACQ_NFFT) +cdc=1 +qam64=1 +model=$(MODEL_SO) \
	  $(FRONT_SB) +vec=$(FRONT_VEC_CD)/adc.txt +tone_thr=96 +cd_span=384 +adc_delay=16 \
	  +max_clocks=$$(( $(call vec_clocks,$(FRONT_VEC_CD)) + 4000 ))
