// Drives the DPI entry points from an adc.txt file and prints the FE and CDC streams
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "dvk_model_dpi.h"

static void hex_to_bus(const std::string& hex, std::vector<uint32_t>& bus) {
  std::fill(bus.begin(), bus.end(), 0);
  const int digits = int(hex.size());
  for (int d = 0; d < digits; ++d) {
    uint32_t nibble = uint32_t(std::stoi(hex.substr(digits - 1 - d, 1), nullptr, 16));
    bus[d / 8] |= nibble << (4 * (d % 8));
  }
}

int main(int argc, char** argv) {
  if (argc != 5) {
    std::fprintf(stderr, "usage: dpi_check ADC_TXT SPC NFFT CD_SPAN\n");
    return 2;
  }
  const int spc = std::atoi(argv[2]);
  if (dvk_model_open(spc, std::atoi(argv[3]), 1, 1, 1, 1, std::atoi(argv[4])) != 0) return 1;
  std::ifstream adc(argv[1]);
  std::vector<uint32_t> buses[4];
  for (auto& b : buses) b.assign((16 * spc + 31) / 32, 0);
  std::vector<uint32_t> samples((2 * 2 * spc * 20 + 31) / 32 + 1);
  std::string line;
  long long clock = 0;
  while (std::getline(adc, line)) {
    std::istringstream fields(line);
    int valid;
    std::string hex[4];
    fields >> valid >> hex[0] >> hex[1] >> hex[2] >> hex[3];
    for (int t = 0; t < 4; ++t) hex_to_bus(hex[t], buses[t]);
    dvk_model_push_adc(valid, buses[0].data(), buses[1].data(), buses[2].data(), buses[3].data());
    for (const char* stream : {"fe", "cdc"}) {
      int got = dvk_model_pull(stream, samples.data(), int(samples.size()));
      if (got < 0) return 1;
      if (got) {
        std::printf("%s %lld", stream, clock);
        for (size_t w = 0; w < samples.size(); ++w) std::printf(" %08x", samples[w]);
        std::printf("\n");
      }
    }
    ++clock;
  }
  if (dvk_model_pull("no_such_stream", samples.data(), int(samples.size())) != -1) return 1;
  dvk_model_close();
  return 0;
}
