// DPI-C entry points of the reference model
#pragma once
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Buses are passed as svBitVecVal arrays: 32-bit words, bit 0 of word 0 is bit 0 of the bus.
int dvk_model_open(int spc, int nfft, int cdc_en, int qam64_en, int snap_en, int mod, int cd_span);
void dvk_model_config_skew(int xi, int xq, int yi, int yq);
void dvk_model_close(void);
void dvk_model_reset(void);
// A state of 0 or more replaces the sequencer state that the units see from the next step on; -1 ends it.
void dvk_model_follow(int state);
// APB inputs of the next clock; dvk_model_push_adc then steps that clock.
void dvk_model_apb(int psel, int penable, int pwrite, int paddr, int pwdata);
void dvk_model_push_adc(int valid, const uint32_t* xi, const uint32_t* xq, const uint32_t* yi, const uint32_t* yq);
int dvk_model_pull(const char* stream, uint32_t* data, int words);
int dvk_model_status(const char* name);

#ifdef __cplusplus
}
#endif
