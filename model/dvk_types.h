// Configuration and stream beats shared by the unit models
#pragma once
#include <cstdint>
#include <string>
#include <vector>

namespace dvk {

enum Modulation { MOD_QPSK = 0, MOD_16QAM = 1, MOD_64QAM = 2 };

constexpr int SF_LEN = 8192;
constexpr int TRAIN_LEN = 64;
constexpr int PILOT_GAP = 32;
constexpr int LLR_SLOTS = 6;
constexpr int LLR_MAX = 15;

struct Config {
  int spc = 8;
  int nfft = 32;
  bool cdc_en = true;
  bool qam64_en = true;
  bool snap_en = true;
  bool frm_checks = true;   // FRM known-symbol checks, slip correction and hold (CHECKS)
  int mod = MOD_16QAM;
  int skew[4] = {0, 0, 0, 0};
  int los_level = 64;
  int cd_mode = 0;
  int cd_span = 0;  // 1/8 symbol
  int cd_range = 0;  // blind scan half-width, whole symbols
  int tone_thr = -1;  // written by the standalone firmware when not negative
};

// bits per dimension, grid step D and corner amplitude A of the active modulation
inline int dim_bits(int mod) { return mod == MOD_64QAM ? 3 : (mod == MOD_16QAM ? 2 : 1); }
inline int grid_step(int mod) { return mod == MOD_64QAM ? 28 : (mod == MOD_16QAM ? 57 : 128); }
inline int corner(int mod) { return mod == MOD_64QAM ? 196 : (mod == MOD_16QAM ? 171 : 128); }

template <class V>
struct Cplx {
  V re{};
  V im{};
};

// ADC beat, codes per tributary XI XQ YI YQ, lane 0 earliest
struct AdcBeat {
  bool valid = false;
  std::vector<int> code[4];
};

// samples of both polarizations, index pol * 2P + lane
template <class V>
struct SampleBeat {
  bool valid = false;
  bool suspect = false;
  std::vector<Cplx<V>> smp;
};

// FRM to DMP, index pol * P + lane
template <class V>
struct FrameBeat {
  bool valid = false;
  bool start = false;
  std::vector<Cplx<V>> sym;
  std::vector<uint8_t> erase;
  std::vector<uint8_t> known;
  std::vector<uint8_t> ref;  // bit 0 set: expected I is -A, bit 1 set: expected Q is -A
};

// LLRs, slot s of symbol idx at llr[idx * 6 + s]
template <class V>
struct LlrBeat {
  bool valid = false;
  bool start = false;
  std::vector<V> llr;
  std::vector<uint8_t> erase;
};

}  // namespace dvk
