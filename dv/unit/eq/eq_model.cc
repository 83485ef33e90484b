// MEQ and MUP of the reference model in closed loop, one stimulus line per clock
#include <cstdio>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>

#include "dvk_arith.h"
#include "dvk_meq.h"
#include "dvk_mup.h"
#include "dvk_types.h"

using namespace dvk;

// in:  valid state restart dec_valid dec_beat recentre_en reseed_en, 4P sample pairs, 2S x (d_i d_q c_i c_q)
// out: sym_valid beat tap_valid eq_conv dropped tap_limit reseed_event offset win_offset, symbols, "t" taps
template <class A>
static int run(const Config& config, std::istream& in, std::ostream& out) {
  Meq<A> meq(config);
  Mup<A> mup(config);
  const int lanes = 2 * config.spc;
  const int grad = std::min(config.spc, 16);
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty()) continue;
    std::istringstream fields(line);
    SampleBeat<typename A::V> pairs;
    DecisionBeat<typename A::V> dec;
    int valid, state, restart, dec_valid, recentre_en, reseed_en;
    fields >> valid >> state >> restart >> dec_valid >> dec.beat >> recentre_en >> reseed_en;
    pairs.valid = valid;
    dec.valid = dec_valid;
    pairs.smp.resize(2 * lanes);
    for (auto& s : pairs.smp) {
      long long re, im;
      fields >> re >> im;
      s.re = re;
      s.im = im;
    }
    dec.decision.resize(2 * grad);
    dec.phasor.resize(2 * grad);
    for (int i = 0; i < 2 * grad; ++i) {
      long long a, b, c, d;
      fields >> a >> b >> c >> d;
      dec.decision[i] = {typename A::V(a), typename A::V(b)};
      dec.phasor[i] = {typename A::V(c), typename A::V(d)};
    }
    if (!fields) {
      std::fprintf(stderr, "eq_model: bad stimulus line\n");
      return 1;
    }
    auto result = mup.present();
    auto sym = meq.step(pairs, result.taps);
    mup.advance(state, config.mod, sym, dec, restart, recentre_en, reseed_en);
    if (restart) meq.restart();
    out << int(sym.valid) << ' ' << sym.beat << ' ' << int(result.taps.valid) << ' ' << int(result.eq_conv) << ' '
        << result.dropped << ' ' << int(result.tap_limit) << ' ' << int(result.reseed_event) << ' '
        << result.taps.offset << ' ' << sym.offset;
    if (sym.valid)
      for (auto& s : sym.sym) out << ' ' << A::real(s.re) << ' ' << A::real(s.im);
    if (result.taps.valid) {
      out << " t";
      for (auto& t : result.taps.tap) out << ' ' << A::real(t.re) << ' ' << A::real(t.im);
    }
    out << '\n';
  }
  return 0;
}

int main(int argc, char** argv) {
  if (argc < 5) {
    std::fprintf(stderr, "usage: eq_model spc mod in out [float]\n");
    return 2;
  }
  Config config;
  config.spc = std::atoi(argv[1]);
  config.mod = std::atoi(argv[2]);
  std::ifstream in(argv[3]);
  std::ofstream out(argv[4]);
  if (!in || !out) {
    std::fprintf(stderr, "eq_model: cannot open %s or %s\n", argv[3], argv[4]);
    return 2;
  }
  const bool use_float = argc > 5 && std::string(argv[5]) == "float";
  return use_float ? run<Float>(config, in, out) : run<Fixed>(config, in, out);
}
