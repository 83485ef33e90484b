// Reference model run over a top_front stimulus, same dump format as tb_front
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>

#include "dvk_top.h"

using namespace dvk;

namespace {

std::vector<int> unpack_codes(const std::string& hex, int lanes) {
  std::vector<int> codes(lanes, 0);
  for (int l = 0; l < lanes; ++l) {
    int end = int(hex.size()) - 2 * l;
    int value = 0;
    if (end >= 2) value = std::stoi(hex.substr(end - 2, 2), nullptr, 16);
    else if (end == 1) value = std::stoi(hex.substr(0, 1), nullptr, 16);
    codes[l] = value >= 128 ? value - 256 : value;
  }
  return codes;
}

std::string hex_field(int64_t value, int bits) {
  std::vector<uint32_t> bus(2, 0);
  uint64_t field = uint64_t(value) & ((bits >= 64) ? ~0ull : ((1ull << bits) - 1));
  bus[0] = uint32_t(field);
  bus[1] = uint32_t(field >> 32);
  return bus_hex(bus, bits);
}

template <class V>
std::string samples_hex(const SampleBeat<V>& beat, int spc) {
  std::vector<Cplx<V>> zero(4 * spc);
  return bus_hex(pack_complex(beat.valid ? beat.smp : zero, 10), 4 * spc * 2 * 10);
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 5 && argc != 6) {
    std::cerr << "usage: front_model SPC NFFT STIM DUMP [STATES]\n";
    return 2;
  }
  std::ifstream states;
  if (argc == 6) {
    states.open(argv[5]);
    if (!states) {
      std::cerr << "cannot open state list\n";
      return 2;
    }
  }
  Config config;
  config.spc = std::atoi(argv[1]);
  config.nfft = std::atoi(argv[2]);
  const int lanes = 2 * config.spc;
  std::ifstream stim(argv[3]);
  std::ofstream dump(argv[4]);
  if (!stim || !dump) {
    std::cerr << "cannot open stimulus or dump\n";
    return 2;
  }

  Top<Fixed> top(config);
  std::string line;
  int64_t clock = 0;
  while (std::getline(stim, line)) {
    if (line.empty()) continue;
    std::istringstream fields(line);
    std::string valid, bus[4], psel, penable, pwrite, paddr, pwdata;
    if (!(fields >> valid >> bus[0] >> bus[1] >> bus[2] >> bus[3] >> psel >> penable >> pwrite >> paddr >> pwdata)) {
      std::cerr << "bad stimulus line " << clock << "\n";
      return 2;
    }
    AdcBeat adc;
    adc.valid = std::stoi(valid, nullptr, 16) & 1;
    for (int t = 0; t < 4; ++t) adc.code[t] = unpack_codes(bus[t], lanes);
    ApbIn apb;
    apb.psel = std::stoul(psel, nullptr, 16) & 1;
    apb.penable = std::stoul(penable, nullptr, 16) & 1;
    apb.pwrite = std::stoul(pwrite, nullptr, 16) & 1;
    apb.paddr = uint32_t(std::stoul(paddr, nullptr, 16)) & 0xFFF;
    apb.pwdata = uint32_t(std::stoul(pwdata, nullptr, 16));

    int state = -1;
    if (states.is_open() && !(states >> state)) {
      std::cerr << "state list ends at clock " << clock << "\n";
      return 2;
    }
    auto out = top.step(adc, apb, state);

    std::vector<Cplx<int64_t>> bins(2 * config.nfft);
    if (out.bin_valid)
      for (size_t k = 0; k < out.bins.size() && k < bins.size(); ++k) bins[k] = out.bins[k];
    dump << clock << " fe " << out.fe.valid << " " << (out.fe.valid && out.fe.suspect) << " "
         << samples_hex(out.fe, config.spc) << " cdc " << out.cdc.valid << " " << (out.cdc.valid && out.cdc.suspect)
         << " " << samples_hex(out.cdc, config.spc) << " bin " << out.bin_valid << " " << out.bin_bank << " "
         << hex_field(out.bin_offset, 16) << " " << bus_hex(pack_complex(bins, 12), 2 * config.nfft * 2 * 12)
         << " tim " << out.tim.valid << " " << hex_field(out.tim.mu, 16) << " " << hex_field(out.tim.step, 16)
         << " tone " << out.tone_valid << " " << hex_field(out.tone, 16) << " " << out.tone_bank << " rsm "
         << out.rsm.valid << " " << (out.rsm.valid && out.rsm.suspect) << " " << samples_hex(out.rsm, config.spc)
         << " st " << out.los << " " << out.fe_settled << " " << out.tim_lock << " " << out.tim_loss << " "
         << out.gb_overflow << " " << out.ctl.seq_state << " apb " << out.ctl.pready << " " << out.ctl.pslverr << " "
         << hex_field(out.ctl.prdata, 32) << "\n";
    ++clock;
  }
  return 0;
}
