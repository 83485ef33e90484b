// Reference model of the FRM with its checks, stepped clock by clock, with the CPR's slip turns in the loop
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>

#include "dvk_frm.h"

using namespace dvk;

// A request in clock r reaches the CPR beats that leave from clock r + 7 on
// (registered in r + 1, added to the carry at its end, 5 clocks to the output).
constexpr int CPR_TURN_DELAY = 7;

struct Request {
  int64_t clock;
  int pol, turn;
};

static int window_of(int mod) { return mod == MOD_16QAM ? 20 : (mod == MOD_64QAM ? 10 : 40); }

int main(int argc, char** argv) {
  if (argc < 4) {
    std::fprintf(stderr, "usage: frm_driver SPC STIMULUS OUTPUT\n");
    return 2;
  }
  Config config;
  config.spc = std::atoi(argv[1]);
  config.frm_checks = true;
  std::ifstream in(argv[2]);
  std::ofstream out(argv[3]);
  if (!in || !out) {
    std::fprintf(stderr, "frm_driver: cannot open files\n");
    return 1;
  }
  const int lanes = 2 * config.spc;
  Frm<Fixed> frm(config);
  frm.log_checks = true;
  std::deque<Request> requests;
  int applied[2] = {0, 0};
  int misaligned = 0;
  std::string line;
  for (int64_t clock = 0; std::getline(in, line); ++clock) {
    std::istringstream fields(line);
    SymbolBeat<int64_t> beat;
    int valid, suspect, mode, state, mod;
    std::string jump;
    fields >> valid >> beat.beat >> suspect >> mode >> state >> mod >> jump;
    beat.valid = valid;
    beat.suspect = suspect;
    // CPR winner-jump flags, lane pol * P + j at bit pol * P + j of the hex word
    beat.jump.assign(lanes, 0);
    for (int i = 0; i < lanes && i / 4 < int(jump.size()); ++i) {
      const char c = jump[jump.size() - 1 - i / 4];
      const int nibble = c <= '9' ? c - '0' : (c | 0x20) - 'a' + 10;
      beat.jump[i] = (nibble >> (i % 4)) & 1;
    }
    beat.sym.resize(lanes);
    for (auto& s : beat.sym) fields >> s.re >> s.im;
    if (!fields) {
      std::fprintf(stderr, "frm_driver: bad stimulus line %lld\n", (long long)clock);
      return 1;
    }

    // CPR side: the turns it has applied so far, on its blind symbols and in the tag
    while (!requests.empty() && requests.front().clock + CPR_TURN_DELAY <= clock) {
      applied[requests.front().pol] = (applied[requests.front().pol] + requests.front().turn) & 3;
      requests.pop_front();
    }
    for (int p = 0; p < 2 && mode == 0; ++p)
      for (int j = 0; j < config.spc; ++j)
        for (int r = 0; r < applied[p]; ++r) {
          auto& s = beat.sym[p * config.spc + j];
          s = {s.im, Fixed::sat(-s.re, 10)};
        }
    beat.turn = applied[0] | applied[1] << 2;

    frm.set_modulation(mod);
    auto r = frm.step(beat, mode, state);
    if (r.slip_valid) requests.push_back({clock, r.slip_pol, r.slip_turn});

    // check records shown in this clock
    int confirm = 0, counted = 0, confirm_turn = 0, decided = 0, slot = 0;
    int erase[2] = {1, 1}, turn[2] = {-1, -1}, results[2][4] = {{0, 0, 0, 0}, {0, 0, 0, 0}};
    while (!frm.check_events.empty() && frm.check_events.front().clock <= clock) {
      const auto& e = frm.check_events.front();
      if (e.clock == clock) {
        misaligned = (misaligned & ~(1 << e.o)) | (int(e.active && e.misaligned) << e.o);
        if (e.active) {
          decided = 1;
          slot = (e.slot - window_of(mod == 3 ? 0 : mod) + 256) & 255;
          erase[e.o] = e.decided ? int(e.erase) : 1;
          turn[e.o] = e.decided ? e.turn : -1;
          ++results[e.o][e.result];
          confirm |= int(e.confirm) << e.o;
          counted |= int(e.counted) << e.o;
          if (e.confirm) confirm_turn = (confirm_turn & ~(3 << 2 * e.o)) | e.confirm_turn << 2 * e.o;
        }
      }
      frm.check_events.pop_front();
    }

    out << valid << ' ' << beat.turn << ' ' << int(r.beat.valid) << ' ' << int(r.beat.valid && r.beat.start) << ' '
        << int(r.frm_sync) << ' ' << int(r.frm_degen) << ' ' << int(r.frm_loss) << ' ' << int(r.fcorr_valid) << ' '
        << int(r.fcorr_sign) << ' ' << int(r.swap) << ' ' << r.conj << ' ' << r.sync_bits << ' ' << r.offset[0] << ' '
        << r.offset[1] << ' ' << int(r.slip_valid) << ' ' << r.slip_pol << ' ' << r.slip_turn << ' '
        << int(r.frm_slip) << ' ' << misaligned << ' ' << decided << ' ' << slot << ' ' << erase[0] << ' ' << turn[0]
        << ' ' << erase[1] << ' ' << turn[1] << ' ' << confirm << ' ' << counted << ' ' << confirm_turn;
    for (const auto& counts : results)
      for (int n : counts) out << ' ' << n;
    if (valid)
      for (const auto& s : beat.sym) out << ' ' << s.re << ' ' << s.im;
    if (r.beat.valid)
      for (int i = 0; i < lanes; ++i)
        out << ' ' << r.beat.sym[i].re << ' ' << r.beat.sym[i].im << ' ' << int(r.beat.erase[i]) << ' '
            << int(r.beat.known[i]) << ' ' << int(r.beat.ref[i]);
    out << '\n';
  }
  return 0;
}
