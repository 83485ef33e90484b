// CDC reference model without the compensator, one line per clock for tb_cdc_bypass
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>
#include <string>

#include "dvk_cdc.h"

using namespace dvk;

// signed fields of a packed bus as hex, field 0 in the low bits
static std::string pack(const std::vector<int64_t>& fields, int width) {
  const int bits = int(fields.size()) * width;
  std::string hex((bits + 3) / 4, '0');
  for (size_t k = 0; k < fields.size(); ++k) {
    const uint64_t value = uint64_t(fields[k]) & ((uint64_t(1) << width) - 1);
    for (int i = 0; i < width; ++i) {
      if (!((value >> i) & 1)) continue;
      const int bit = int(k) * width + i;
      char& c = hex[hex.size() - 1 - bit / 4];
      const int digit = (c <= '9' ? c - '0' : c - 'a' + 10) | (1 << (bit % 4));
      c = char(digit < 10 ? '0' + digit : 'a' + digit - 10);
    }
  }
  return hex;
}

static bool unpack(const std::string& hex, int words, SampleBeat<int64_t>& beat) {
  if (int(hex.size()) != words * 5) return false;
  beat.smp.assign(words, {});
  auto bit = [&](int b) {
    const char c = hex[hex.size() - 1 - b / 4];
    const int v = c <= '9' ? c - '0' : (c | 0x20) - 'a' + 10;
    return (v >> (b % 4)) & 1;
  };
  for (int k = 0; k < words; ++k) {
    int re = 0, im = 0;
    for (int i = 0; i < 10; ++i) {
      re |= bit(k * 20 + i) << i;
      im |= bit(k * 20 + 10 + i) << i;
    }
    beat.smp[k] = {re >= 512 ? re - 1024 : re, im >= 512 ? im - 1024 : im};
  }
  return true;
}

int main(int argc, char** argv) {
  if (argc != 5) {
    std::fprintf(stderr, "usage: bypass_model SPC NFFT STIMULUS OUTPUT\n");
    return 2;
  }
  Config config;
  config.spc = std::atoi(argv[1]);
  config.nfft = std::atoi(argv[2]);
  config.cdc_en = false;
  std::ifstream in(argv[3]);
  std::ofstream out(argv[4]);
  if (!in || !out) {
    std::fprintf(stderr, "bypass_model: cannot open files\n");
    return 1;
  }
  Cdc<Fixed> cdc(config);
  const int words = 4 * config.spc;
  std::string line;
  int64_t clock = 0;
  while (std::getline(in, line)) {
    std::istringstream fields(line);
    int valid, suspect, restart, state, mode, span, range;
    std::string hex;
    SampleBeat<int64_t> beat;
    fields >> valid >> suspect >> restart >> state >> mode >> span >> range >> hex;
    if (!fields || !unpack(hex, words, beat)) {
      std::fprintf(stderr, "bypass_model: bad stimulus line %lld\n", (long long)clock);
      return 1;
    }
    beat.valid = valid != 0;
    beat.suspect = suspect != 0;

    auto c = cdc.step(beat, mode, span, state, range);
    if (restart) cdc.restart();

    std::vector<int64_t> smp, bins;
    for (const auto& s : c.beat.smp) {
      smp.push_back(s.re);
      smp.push_back(s.im);
    }
    for (const auto& b : c.bins) {
      bins.push_back(b.re);
      bins.push_back(b.im);
    }
    out << clock << ' ' << int(c.beat.valid) << ' ' << int(c.beat.valid && c.beat.suspect) << ' '
        << (c.beat.valid ? pack(smp, 10) : "-") << ' ' << int(c.bin_valid) << ' ' << (c.bin_valid ? c.bin_bank : 0)
        << ' ' << (c.bin_valid ? pack(bins, 12) : "-") << ' ' << (c.offset & 0xFFFF) << ' ' << (c.cd_est & 0xFFF)
        << ' ' << int(c.cd_done) << ' ' << int(c.cd_fail) << '\n';
    ++clock;
  }
  return 0;
}
