// Drop events of the FE model on a steady ADC vector, regrouped into beats of another P
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>
#include <vector>

#include "dvk_fe.h"

using namespace dvk;

int main(int argc, char** argv) {
  if (argc != 4) {
    std::fprintf(stderr, "usage: fe_drop_rate ADC_TXT SPC SKIP_BEATS\n");
    return 2;
  }
  const int spc = std::atoi(argv[2]);
  const long skip = std::atol(argv[3]);
  const int lanes = 2 * spc;

  // every tributary's sample stream, in order
  std::vector<int> stream[4];
  std::ifstream file(argv[1]);
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream fields(line);
    int valid;
    fields >> valid;
    if (!valid) continue;
    for (int t = 0; t < 4; ++t) {
      std::string hex;
      fields >> hex;
      if (hex.size() % 2) {
        std::fprintf(stderr, "fe_drop_rate: bad line\n");
        return 1;
      }
      const size_t count = hex.size() / 2;
      for (size_t k = 0; k < count; ++k) {
        const size_t at = hex.size() - 2 * (k + 1);
        int code = std::stoi(hex.substr(at, 2), nullptr, 16);
        stream[t].push_back(code > 127 ? code - 256 : code);
      }
    }
  }
  const long beats = long(stream[0].size()) / lanes;
  if (beats <= skip) {
    std::fprintf(stderr, "fe_drop_rate: %ld beats, fewer than the %ld skipped\n", beats, skip);
    return 1;
  }

  Config config;
  config.spc = spc;
  Fe<Fixed> fe(config);
  const bool clear[4] = {false, false, false, false};
  long outputs = 0, suspects = 0, runs = 0;
  int64_t fe_drops;
  bool previous = true;
  AdcBeat idle;
  for (int t = 0; t < 4; ++t) idle.code[t].assign(lanes, 0);
  // The one-beat drop is counted beside the model from the same beat powers and meter.
  const int shift = floor_log2(uint64_t(lanes));
  const int window = fe.drop_window();
  std::deque<int64_t> recent(window - 1, 0);
  int64_t meter = 0;
  long single = 0, windowed = 0;
  for (long b = 0; b < beats; ++b) {
    int64_t squares = 0;
    for (int t = 0; t < 4; ++t)
      for (int l = 0; l < lanes; ++l) squares += int64_t(stream[t][b * lanes + l]) * stream[t][b * lanes + l];
    const int64_t power = std::min<int64_t>(65535, squares >> shift);
    int64_t sum = power;
    for (int64_t earlier : recent) sum += earlier;
    single += 4 * power < meter;
    windowed += 4 * sum < meter * window;
    meter = meter - (meter >> 3) + (power >> 3);
    if (window > 1) {
      recent.pop_front();
      recent.push_back(power);
    }
  }

  const long tail = 16 + 2 * fe.join_stage() + 2 * fe.drop_window();
  for (long b = 0; b < beats + tail; ++b) {
    AdcBeat beat = idle;
    if (b < beats) {
      beat.valid = true;
      for (int t = 0; t < 4; ++t) beat.code[t].assign(stream[t].begin() + b * lanes, stream[t].begin() + (b + 1) * lanes);
    }
    auto out = fe.step(beat, clear);
    if (!out.beat.valid) continue;
    const long index = outputs++;
    if (index < skip) continue;
    suspects += out.beat.suspect;
    runs += out.beat.suspect && !previous;
    previous = out.beat.suspect;
  }
  fe_drops = fe.drop_events();
  std::printf("spc %d window %d beats %ld counted %ld one_beat %ld window_rule %ld model %lld suspect %ld runs %ld\n", spc,
              window, beats, outputs - skip, single, windowed, (long long)fe_drops, suspects, runs);
  if (fe_drops != windowed) {
    std::printf("FAIL fe_drop_rate: the model counts %lld drops, the window rule %ld\n", (long long)fe_drops, windowed);
    return 1;
  }
  return 0;
}
