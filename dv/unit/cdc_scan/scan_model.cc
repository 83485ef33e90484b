// CDC and TED reference models chained as in the top, one line per clock for tb_cdc_scan
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>

#include "dvk_cdc.h"
#include "dvk_ted.h"

using namespace dvk;

// 10-bit {Q, I} words of a packed sample bus, index 0 in the low bits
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
    std::fprintf(stderr, "usage: scan_model SPC NFFT STIMULUS OUTPUT\n");
    return 2;
  }
  Config config;
  config.spc = std::atoi(argv[1]);
  config.nfft = std::atoi(argv[2]);
  std::ifstream in(argv[3]);
  std::ofstream out(argv[4]);
  if (!in || !out) {
    std::fprintf(stderr, "scan_model: cannot open files\n");
    return 1;
  }
  Cdc<Fixed> cdc(config);
  Ted ted(config);
  const int words = 4 * config.spc;
  std::string line;
  int64_t clock = 0;
  while (std::getline(in, line)) {
    std::istringstream fields(line);
    int valid, suspect, restart, state, mode, span, range, threshold;
    std::string hex;
    SampleBeat<int64_t> beat;
    fields >> valid >> suspect >> restart >> state >> mode >> span >> range >> threshold >> hex;
    if (!fields || !unpack(hex, words, beat)) {
      std::fprintf(stderr, "scan_model: bad stimulus line %lld\n", (long long)clock);
      return 1;
    }
    beat.valid = valid != 0;
    beat.suspect = suspect != 0;

    auto c = cdc.step(beat, mode, span, state, range);
    BinBeat bins;
    bins.valid = c.bin_valid;
    bins.bank = c.bin_bank;
    bins.offset = c.offset;
    if (bins.valid) bins.bins = c.bins;
    auto t = ted.step(bins, state, threshold);
    cdc.tone(t.tone_valid, t.tone, t.tone_bank);
    if (restart) {
      cdc.restart();
      ted.restart();
    }

    out << clock << ' ' << int(c.bin_valid) << ' ' << (c.bin_valid ? c.bin_bank : 0) << ' ' << (c.offset & 0xFFFF)
        << ' ' << int(t.tone_valid) << ' ' << (t.tone_valid ? t.tone : 0) << ' ' << (t.tone_valid ? t.tone_bank : 0)
        << ' ' << (c.cd_est & 0xFFF) << ' ' << int(c.cd_done) << ' ' << int(c.cd_fail) << ' ' << int(t.tim_lock)
        << ' ' << int(c.scan_own) << ' ' << (c.scan_span & 0xFFF) << ' ' << c.scan_state << ' '
        << int(c.beat.valid) << '\n';
    if (c.scan_state == 10 || c.scan_state == 11) {
      // scores once, at the clock the decision shows
      static bool shown = false;
      if (!shown) {
        std::printf("scan_model: clock %lld %s, scores", (long long)clock, c.scan_state == 10 ? "done" : "fail");
        for (const auto& s : cdc.scan().scores()) std::printf(" %d:%lld", s.span, (long long)s.score);
        std::printf("\n");
        shown = true;
      }
    }
    ++clock;
  }
  return 0;
}
