// Reference model loaded at run time for the scoreboard
#include <dlfcn.h>
#include <stdint.h>
#include <stdio.h>

#include <vector>

#include "svdpi.h"

// The model is a shared object loaded with +model=<file>, so that a model
// change relinks nothing in the Verilator build.
namespace {

struct ModelApi {
  int (*open)(int, int, int, int, int, int, int);
  void (*reset)(void);
  void (*follow)(int);
  void (*apb)(int, int, int, int, int);
  void (*push_adc)(int, const uint32_t*, const uint32_t*, const uint32_t*, const uint32_t*);
  int (*pull)(const char*, uint32_t*, int);
  int (*status)(const char*);
};

ModelApi api;
bool loaded = false;
int failures = 0;

template <class F>
bool find(void* handle, const char* name, F& entry) {
  entry = reinterpret_cast<F>(dlsym(handle, name));
  if (!entry) printf("tb_model: no %s in the model library\n", name);
  return entry != nullptr;
}

}  // namespace

extern "C" int tb_model_load(const char* path) {
  void* handle = dlopen(path, RTLD_NOW | RTLD_LOCAL);
  if (!handle) {
    printf("tb_model: %s\n", dlerror());
    return -1;
  }
  bool ok = find(handle, "dvk_model_open", api.open) && find(handle, "dvk_model_reset", api.reset) &&
            find(handle, "dvk_model_follow", api.follow) && find(handle, "dvk_model_apb", api.apb) &&
            find(handle, "dvk_model_push_adc", api.push_adc) && find(handle, "dvk_model_pull", api.pull) &&
            find(handle, "dvk_model_status", api.status);
  loaded = ok;
  return ok ? 0 : -1;
}

extern "C" int tb_model_open(int spc, int nfft, int cdc_en, int qam64_en, int snap_en) {
  return loaded ? api.open(spc, nfft, cdc_en, qam64_en, snap_en, 1, 0) : -1;
}

extern "C" void tb_model_reset(void) {
  if (loaded) api.reset();
}

extern "C" void tb_model_follow(int state) {
  if (loaded) api.follow(state);
}

extern "C" void tb_model_step(int valid, const svBitVecVal* xi, const svBitVecVal* xq, const svBitVecVal* yi,
                              const svBitVecVal* yq, int psel, int penable, int pwrite, int paddr, int pwdata) {
  if (!loaded) return;
  api.apb(psel, penable, pwrite, paddr, pwdata);
  api.push_adc(valid, xi, xq, yi, yq);
}

extern "C" int tb_model_pull(const char* stream, svBitVecVal* data, int words) {
  return loaded ? api.pull(stream, data, words) : -1;
}

extern "C" int tb_model_status(const char* name) { return loaded ? api.status(name) : -1; }

// mismatches seen by the scoreboard, read by the end-of-test check and by firmware
extern "C" void tb_model_fail(void) { failures++; }

extern "C" int tb_model_failures(void) { return failures; }

// Snapshot tap as the design presents it, from the first beat after a START
// write, so that firmware can check the buffer it reads back.
namespace {
const int kSnapEntries = 4096;
std::vector<uint32_t> tap_words[2];
}  // namespace

extern "C" void tb_tap_start(void) {
  for (auto& words : tap_words) words.clear();
}

// A beat holds words_per_pol complex words per polarization, X first, each
// {Q, I} of 10 bits. SNAP_DATA gives I and Q sign-extended to 16 bits.
extern "C" void tb_tap_beat(const svBitVecVal* data, int words_per_pol) {
  for (int pol = 0; pol < 2; ++pol) {
    for (int lane = 0; lane < words_per_pol; ++lane) {
      if (int(tap_words[pol].size()) >= kSnapEntries) break;
      int at = 20 * (pol * words_per_pol + lane);
      uint32_t bits = 0;
      for (int b = 0; b < 20; ++b) bits |= ((data[(at + b) / 32] >> ((at + b) % 32)) & 1u) << b;
      int16_t real = int16_t(int16_t(bits << 6) >> 6);
      int16_t imag = int16_t(int16_t((bits >> 10) << 6) >> 6);
      tap_words[pol].push_back(uint32_t(uint16_t(real)) | (uint32_t(uint16_t(imag)) << 16));
    }
  }
}

extern "C" int tb_tap_word(uint32_t pol, uint32_t entry, uint32_t* word) {
  if (pol > 1 || entry >= tap_words[pol].size()) return -1;
  *word = tap_words[pol][entry];
  return 0;
}
