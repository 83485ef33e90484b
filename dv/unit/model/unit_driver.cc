// Clock-by-clock driver of single unit models for the model self-checks
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>

#include "dvk_cdc.h"
#include "dvk_cpr.h"
#include "dvk_ctl.h"
#include "dvk_dmp.h"
#include "dvk_fe.h"
#include "dvk_foe.h"
#include "dvk_frm.h"
#include "dvk_meq.h"
#include "dvk_mup.h"
#include "dvk_rsm.h"
#include "dvk_ted.h"

using namespace dvk;

// Options from the command line. "restart" puts the acq_restart bit first on every stimulus line,
// acting at the end of its clock as in the chain, and "modfield" puts the DMP's modulation after
// it. "sync" puts the framer's frm_sync after the DMP's force_erase, which is 1 without it.
// "full" ends every FOE output line with the beat number and suspect bit. "scale" ends every
// CPR stimulus line with seq_state and the DMP's sig_pow and noise_var words, and every CPR output
// line with the gains. With "-" as the files the driver runs as a coprocess and flushes every
// output line.
static bool g_restart = false;
static bool g_mod_field = false;
static bool g_full = false;
static bool g_snapshot = true;
static bool g_flush = false;
static bool g_timebase = false;
static bool g_scale = false;
static bool g_sync = false;

static void end_line(std::ostream& out) {
  out << '\n';
  if (g_flush) out.flush();
}

static bool read_restart(std::istringstream& fields) {
  int restart = 0;
  if (g_restart) fields >> restart;
  return restart != 0;
}

static int read_mod(std::istringstream& fields, int mod) {
  if (g_mod_field) fields >> mod;
  return mod;
}

static int usage() {
  std::fprintf(stderr, "usage: dvk_unit dmp|fe|rsm|gearbox|fft|cdc|meq|ctl|frm|foe|cpr|mup|ted SPC MOD STIMULUS OUTPUT [float] [nfft=N] [nocdc] [noqam64] [nosnap] [restart] [modfield] [sync] [full] [tb] [scale]\n");
  return 2;
}

template <class A>
static int run_dmp(const Config& config, std::istream& in, std::ostream& out) {
  Dmp<A> dmp(config);
  std::string line;
  const int lanes = 2 * config.spc;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    FrameBeat<typename A::V> beat;
    int valid, start, force, sync = 1;
    const bool restart = read_restart(fields);
    dmp.set_modulation(read_mod(fields, config.mod));
    fields >> valid >> start >> force;
    if (g_sync) fields >> sync;
    beat.valid = valid;
    beat.start = start;
    beat.sym.resize(lanes);
    beat.erase.resize(lanes);
    beat.known.resize(lanes);
    beat.ref.resize(lanes);
    for (int i = 0; i < lanes; ++i) {
      int re, im, erase, known, ref;
      fields >> re >> im >> erase >> known >> ref;
      beat.sym[i].re = re;
      beat.sym[i].im = im;
      beat.erase[i] = erase;
      beat.known[i] = known;
      beat.ref[i] = ref;
    }
    if (!fields) {
      std::fprintf(stderr, "dvk_unit: bad stimulus line\n");
      return 1;
    }
    auto result = dmp.step(beat, force, sync != 0);
    if (restart) dmp.restart();
    out << int(result.beat.valid) << ' ' << int(result.beat.valid && result.beat.start) << ' '
        << int(result.mon_valid);
    for (int p = 0; p < 2; ++p) out << ' ' << A::real(result.sig_pow[p]) << ' ' << A::real(result.noise_var[p]);
    if (result.beat.valid) {
      for (int i = 0; i < lanes; ++i) out << ' ' << int(result.beat.erase[i]);
      for (auto v : result.beat.llr) out << ' ' << A::real(v);
    }
    end_line(out);
  }
  return 0;
}

template <class A>
static int run_fe(const Config& config, std::istream& in, std::ostream& out) {
  Config active = config;
  std::string line;
  std::streampos first = in.tellg();
  if (std::getline(in, line) && line.rfind("cfg", 0) == 0) {
    std::istringstream fields(line.substr(3));
    for (int t = 0; t < 4; ++t) fields >> active.skew[t];
    fields >> active.los_level;
  } else {
    in.seekg(first);
  }
  Fe<A> fe(active);
  const int lanes = 2 * config.spc;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    AdcBeat beat;
    int valid, clear_bits;
    const bool restart = read_restart(fields);
    fields >> valid >> clear_bits;
    beat.valid = valid;
    for (int t = 0; t < 4; ++t) {
      beat.code[t].resize(lanes);
      for (int l = 0; l < lanes; ++l) fields >> beat.code[t][l];
    }
    if (!fields) {
      std::fprintf(stderr, "dvk_unit: bad stimulus line\n");
      return 1;
    }
    bool clear[4];
    for (int t = 0; t < 4; ++t) clear[t] = (clear_bits >> t) & 1;
    auto result = fe.step(beat, clear);
    if (restart) fe.restart();
    out << int(result.beat.valid) << ' ' << int(result.beat.suspect) << ' ' << int(result.los) << ' '
        << int(result.settled);
    for (int t = 0; t < 4; ++t) out << ' ' << result.clip_cnt[t];
    if (result.beat.valid)
      for (auto& s : result.beat.smp) out << ' ' << A::real(s.re) << ' ' << A::real(s.im);
    end_line(out);
  }
  return 0;
}

template <class A>
static int run_rsm(const Config& config, std::istream& in, std::ostream& out) {
  Rsm<A> rsm(config);
  std::string line;
  const int lanes = 2 * config.spc;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    SampleBeat<typename A::V> beat;
    TimingWord word;
    int valid, suspect, word_valid;
    long long mu, step;
    const bool restart = read_restart(fields);
    fields >> valid >> suspect >> word_valid >> mu >> step;
    beat.valid = valid;
    beat.suspect = suspect;
    word.valid = word_valid;
    word.mu = mu;
    word.step = step;
    beat.smp.resize(2 * lanes);
    for (auto& s : beat.smp) {
      long long re, im;
      fields >> re >> im;
      s.re = re;
      s.im = im;
    }
    if (!fields) {
      std::fprintf(stderr, "dvk_unit: bad stimulus line\n");
      return 1;
    }
    auto result = rsm.step(beat, word, restart);
    out << int(result.beat.valid) << ' ' << int(result.beat.suspect) << ' ' << int(result.overflow);
    if (result.beat.valid)
      for (auto& s : result.beat.smp) out << ' ' << A::real(s.re) << ' ' << A::real(s.im);
    end_line(out);
  }
  return 0;
}

// The gearbox alone. Every sample is carried as the three numbers of the testbench's tag (x.re,
// x.im and y.re), with y.re also the sample's suspect bit, so the output gives the tags back.
static int run_gearbox(const Config& config, std::istream& in, std::ostream& out) {
  Rsm<Fixed> rsm(config);
  std::string line;
  const int lanes = 2 * config.spc;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    int flush, valid, parity, count;
    fields >> flush >> valid >> parity >> count;
    std::vector<Cplx<Fixed::V>> x(std::max(count, 0)), y(std::max(count, 0));
    std::vector<uint8_t> suspect(std::max(count, 0));
    for (int j = 0; j < count; ++j) {
      long long a, b, c;
      fields >> a >> b >> c;
      x[j] = {Fixed::V(a), Fixed::V(b)};
      y[j] = {Fixed::V(c), Fixed::V(0)};
      suspect[j] = c != 0;
    }
    if (!fields || count < 0) {
      std::fprintf(stderr, "dvk_unit: bad stimulus line\n");
      return 1;
    }
    auto r = rsm.gearbox_step(flush, valid, parity, x, y, suspect);
    out << int(r.beat.valid) << ' ' << int(r.overflow);
    if (r.beat.valid)
      for (int l = 0; l < lanes; ++l)
        out << ' ' << r.beat.smp[l].re << ' ' << r.beat.smp[l].im << ' ' << r.beat.smp[lanes + l].re;
    end_line(out);
  }
  return 0;
}

template <class A>
static int run_fft(const Config& config, std::istream& in, std::ostream& out) {
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    int inverse;
    fields >> inverse;
    std::vector<Cplx<typename A::V>> x(config.nfft);
    for (auto& v : x) {
      long long re, im;
      fields >> re >> im;
      v.re = re;
      v.im = im;
    }
    if (!fields) {
      std::fprintf(stderr, "dvk_unit: bad stimulus line\n");
      return 1;
    }
    for (auto& v : cdc_fft<A>(x, inverse)) out << A::real(v.re) << ' ' << A::real(v.im) << ' ';
    end_line(out);
  }
  return 0;
}

template <class A>
static int run_cdc(const Config& config, std::istream& in, std::ostream& out) {
  Cdc<A> cdc(config);
  std::string line;
  const int lanes = 2 * config.spc;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    SampleBeat<typename A::V> beat;
    int valid, suspect, mode, span;
    const bool restart = read_restart(fields);
    fields >> valid >> suspect >> mode >> span;
    beat.valid = valid;
    beat.suspect = suspect;
    beat.smp.resize(2 * lanes);
    for (auto& s : beat.smp) {
      long long re, im;
      fields >> re >> im;
      s.re = re;
      s.im = im;
    }
    if (!fields) {
      std::fprintf(stderr, "dvk_unit: bad stimulus line\n");
      return 1;
    }
    auto result = cdc.step(beat, mode, span);
    if (restart) cdc.restart();
    out << int(result.beat.valid) << ' ' << int(result.beat.suspect) << ' ' << int(result.bin_valid) << ' '
        << result.bin_bank << ' ' << result.cd_est << ' ' << int(result.cd_done);
    if (result.beat.valid)
      for (auto& s : result.beat.smp) out << ' ' << A::real(s.re) << ' ' << A::real(s.im);
    end_line(out);
  }
  return 0;
}

template <class A>
static int run_meq(const Config& config, std::istream& in, std::ostream& out) {
  Meq<A> meq(config);
  std::string line;
  const int lanes = 2 * config.spc;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    SampleBeat<typename A::V> beat;
    TapSet<typename A::V> taps;
    int valid, suspect, tap_valid;
    const bool restart = read_restart(fields);
    fields >> valid >> suspect >> tap_valid >> taps.offset;
    beat.valid = valid;
    beat.suspect = suspect;
    taps.valid = tap_valid;
    for (auto& t : taps.tap) {
      long long re, im;
      fields >> re >> im;
      t.re = re;
      t.im = im;
    }
    beat.smp.resize(2 * lanes);
    for (auto& s : beat.smp) {
      long long re, im;
      fields >> re >> im;
      s.re = re;
      s.im = im;
    }
    if (!fields) {
      std::fprintf(stderr, "dvk_unit: bad stimulus line\n");
      return 1;
    }
    auto result = meq.step(beat, taps);
    if (restart) meq.restart();
    out << int(result.valid) << ' ' << int(result.suspect) << ' ' << result.beat;
    if (result.valid) {
      for (auto& s : result.sym) out << ' ' << A::real(s.re) << ' ' << A::real(s.im);
      out << " w";
      for (auto& s : result.window) out << ' ' << A::real(s.re) << ' ' << A::real(s.im);
    }
    end_line(out);
  }
  return 0;
}

static int run_ctl(const Config& config, std::istream& in, std::ostream& out) {
  Ctl ctl(config);
  ctl.set_snapshot_built(g_snapshot);
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    CtlIn c;
    int rst_n, psel, penable, pwrite, mon_valid;
    unsigned long long paddr, pwdata, mask, sig, noise;
    long long fo, cd;
    fields >> rst_n >> psel >> penable >> pwrite >> paddr >> pwdata >> mask >> fo >> cd >> mon_valid >> sig >> noise;
    for (auto& v : c.clip_cnt) {
      unsigned long long count;
      fields >> count;
      v = uint32_t(count);
    }
    int dq_valid, dq_level;
    fields >> dq_valid >> dq_level;
    if (!fields) {
      std::fprintf(stderr, "dvk_unit: bad stimulus line\n");
      return 1;
    }
    c.dq_valid = dq_valid;
    c.dq_level = dq_level;
    c.rst_n = rst_n;
    c.psel = psel;
    c.penable = penable;
    c.pwrite = pwrite;
    c.paddr = uint32_t(paddr);
    c.pwdata = uint32_t(pwdata);
    bool* flags[13] = {&c.los, &c.fe_settled, &c.cd_done, &c.cd_fail, &c.tim_lock, &c.tim_loss, &c.eq_conv,
                       &c.fo_done, &c.frm_sync, &c.frm_loss, &c.frm_degen, &c.frm_slip, &c.gb_overflow};
    for (int i = 0; i < 13; ++i) *flags[i] = (mask >> i) & 1;
    c.fo_est = int32_t(fo);
    c.cd_est = int32_t(cd);
    c.mon_valid = mon_valid;
    c.sig_pow = uint32_t(sig);
    c.noise_var = uint32_t(noise);
    auto r = ctl.step(c);
    int clear = 0;
    for (int i = 0; i < 4; ++i) clear |= int(r.clip_clear[i]) << i;
    out << r.prdata << ' ' << int(r.pready) << ' ' << int(r.pslverr) << ' ' << int(r.irq) << ' ' << r.seq_state << ' '
        << int(r.force_erase) << ' ' << int(r.acq_restart) << ' ' << clear << ' ' << r.mode << ' ' << r.cd_ctrl << ' '
        << r.cd_span << ' ' << r.skew << ' ' << r.los_level << '\n';
  }
  return 0;
}

template <class A>
static int run_frm(const Config& config, std::istream& in, std::ostream& out) {
  Frm<A> frm(config);
  std::string line;
  const int lanes = 2 * config.spc;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    SymbolBeat<typename A::V> beat;
    int valid, suspect, mode, state;
    const bool restart = read_restart(fields);
    fields >> valid >> beat.beat >> suspect >> mode >> state;
    beat.valid = valid;
    beat.suspect = suspect;
    beat.sym.resize(lanes);
    for (auto& s : beat.sym) {
      long long re, im;
      fields >> re >> im;
      s.re = re;
      s.im = im;
    }
    if (!fields) {
      std::fprintf(stderr, "dvk_unit: bad stimulus line\n");
      return 1;
    }
    auto r = frm.step(beat, mode, state);
    if (restart) frm.restart();
    out << int(r.beat.valid) << ' ' << int(r.beat.valid && r.beat.start) << ' ' << int(r.frm_sync) << ' '
        << int(r.frm_degen) << ' ' << int(r.frm_loss) << ' ' << int(r.fcorr_valid) << ' ' << int(r.fcorr_sign) << ' '
        << int(r.swap) << ' ' << r.conj << ' ' << r.sync_bits << ' ' << r.offset[0] << ' ' << r.offset[1];
    if (r.beat.valid)
      for (int i = 0; i < lanes; ++i)
        out << ' ' << A::real(r.beat.sym[i].re) << ' ' << A::real(r.beat.sym[i].im) << ' ' << int(r.beat.erase[i])
            << ' ' << int(r.beat.known[i]) << ' ' << int(r.beat.ref[i]);
    end_line(out);
  }
  return 0;
}

template <class A>
static int run_foe(const Config& config, std::istream& in, std::ostream& out) {
  Foe<A> foe(config);
  std::string line;
  const int lanes = 2 * config.spc;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    SymbolBeat<typename A::V> beat;
    int valid, suspect, state, length, res_valid, res, corr_valid, corr_sign;
    const bool restart = read_restart(fields);
    fields >> valid >> beat.beat >> suspect >> state >> length >> res_valid >> res >> corr_valid >> corr_sign;
    beat.valid = valid;
    beat.suspect = suspect;
    beat.sym.resize(lanes);
    for (auto& s : beat.sym) {
      long long re, im;
      fields >> re >> im;
      s.re = re;
      s.im = im;
    }
    if (!fields) {
      std::fprintf(stderr, "dvk_unit: bad stimulus line\n");
      return 1;
    }
    auto r = foe.step(beat, state, length, res_valid, res, corr_valid, corr_sign);
    if (restart) foe.restart();
    out << int(r.beat.valid) << ' ' << r.fo_est << ' ' << int(r.fo_done);
    if (r.beat.valid) {
      for (auto& s : r.beat.sym) out << ' ' << A::real(s.re) << ' ' << A::real(s.im);
      out << " p";
      for (auto& s : r.phasor) out << ' ' << A::real(s.re) << ' ' << A::real(s.im);
      if (g_full) out << " b " << r.beat.beat << ' ' << int(r.beat.suspect);
    }
    end_line(out);
  }
  return 0;
}

template <class A>
static int run_cpr(const Config& config, std::istream& in, std::ostream& out) {
  Cpr<A> cpr(config);
  std::string line;
  const int lanes = 2 * config.spc;
  const int grad = std::min(config.spc, 16);
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    SymbolBeat<typename A::V> beat;
    int valid, suspect;
    const bool restart = read_restart(fields);
    fields >> valid >> beat.beat >> suspect;
    beat.valid = valid;
    beat.suspect = suspect;
    beat.sym.resize(lanes);
    for (auto& s : beat.sym) {
      long long re, im;
      fields >> re >> im;
      s.re = re;
      s.im = im;
    }
    std::vector<Cplx<typename A::V>> phasor(grad);
    for (auto& s : phasor) {
      long long re, im;
      fields >> re >> im;
      s.re = re;
      s.im = im;
    }
    // "tb": slip request, MODE.PILOTS, PA_LEN, the s_tb_* ports of the clock and CPR_CTRL follow the phasors
    int slip_valid = 0, slip_pol = 0, slip_turn = 0, pilots = 0, pa_len = 8, jump_en = 0, jump_thr = 6;
    Timebase tb;
    if (g_timebase) {
      int swap;
      fields >> slip_valid >> slip_pol >> slip_turn >> pilots >> pa_len >> tb.offset[0] >> tb.offset[1] >> swap >>
          tb.conj >> tb.sync >> jump_en >> jump_thr;
      tb.swap = swap;
    }

    // without "scale" the state stays LOCKED and the DMP has no measure
    int state = ST_LOCKED;
    long long sig_pow = 0, noise_var = 0;
    if (g_scale) fields >> state >> sig_pow >> noise_var;
    if (!fields) {
      std::fprintf(stderr, "dvk_unit: bad stimulus line\n");
      return 1;
    }
    const typename A::V sig[2] = {typename A::V(sig_pow & 0xFFFF), typename A::V((sig_pow >> 16) & 0xFFFF)};
    const typename A::V var[2] = {typename A::V(noise_var & 0xFFFF), typename A::V((noise_var >> 16) & 0xFFFF)};
    cpr.configure(pilots, pa_len, jump_en, jump_thr);
    auto r = cpr.step(beat, phasor, config.mod, state);
    cpr.request_slip(slip_valid, slip_pol, slip_turn);
    cpr.timebase(tb);
    cpr.scale_targets(sig, var, tb.swap);
    if (restart) cpr.restart();
    out << int(r.beat.valid) << ' ' << r.beat.beat << ' ' << int(r.beat.suspect) << ' ' << r.res_phase << ' '
        << int(r.dec.valid) << ' ' << r.dec.beat;
    if (g_timebase) out << ' ' << r.mode << ' ' << r.beat.turn << ' ' << int(r.res_valid);
    if (r.beat.valid)
      for (auto& s : r.beat.sym) out << ' ' << A::real(s.re) << ' ' << A::real(s.im);
    if (r.dec.valid) {
      out << " d";
      for (size_t i = 0; i < r.dec.decision.size(); ++i)
        out << ' ' << A::real(r.dec.decision[i].re) << ' ' << A::real(r.dec.decision[i].im) << ' '
            << A::real(r.dec.phasor[i].re) << ' ' << A::real(r.dec.phasor[i].im);
    }
    // jump flags of the main beat, and the winners of a blind one
    if (g_timebase && r.beat.valid) {
      out << " j";
      for (int i = 0; i < lanes; ++i) out << ' ' << int(r.beat.jump.empty() ? 0 : r.beat.jump[i]);
      if (!r.winners.empty()) {
        out << " w";
        for (int b : r.winners) out << ' ' << b;
      }
    }
    if (g_scale) out << " s " << A::real(r.scale[0]) << ' ' << A::real(r.scale[1]);
    end_line(out);
  }
  return 0;
}

// MEQ and MUP in closed loop; the test feeds pairs, the sequencer state, the EQ_CTRL enables and CPR-style decisions
template <class A>
static int run_mup(const Config& config, std::istream& in, std::ostream& out) {
  Meq<A> meq(config);
  Mup<A> mup(config);
  std::string line;
  const int lanes = 2 * config.spc;
  const int grad = std::min(config.spc, 16);
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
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
      std::fprintf(stderr, "dvk_unit: bad stimulus line\n");
      return 1;
    }

    // optional TRACK_EN and the CPR's gains a_X, a_Y, then the pairs' suspect bit; without them V is off,
    // both gains are 1.0 and no pair is suspect
    int track_en = 0, suspect = 0;
    std::array<int, 2> scale = {MUP_SCALE_ONE, MUP_SCALE_ONE};
    if (fields >> track_en && !(fields >> scale[0] >> scale[1])) {
      std::fprintf(stderr, "dvk_unit: bad stimulus line\n");
      return 1;
    }
    if (fields >> suspect) pairs.suspect = suspect != 0;
    auto result = mup.present();
    auto sym = meq.step(pairs, result.taps);
    mup.advance(state, config.mod, sym, dec, restart, recentre_en, reseed_en, track_en, scale);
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
    out << " q " << int(result.dq_valid) << ' ' << result.dq_level;
    end_line(out);
  }
  return 0;
}

// MUP recentering and re-seed in open loop: the test gives the tap sets to measure, and no beat
// reaches the MUP, so the master taps change only by its own shifts and re-seeds
static int run_mup_centre(const Config& config, std::istream& in, std::ostream& out) {
  Mup<Fixed> mup(config);
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    int state, recentre_en, reseed_en, valid;
    fields >> state >> recentre_en >> reseed_en >> valid;
    TapSet<Fixed::V> measured;
    measured.valid = valid;
    for (auto& t : measured.tap) {
      long long re, im;
      fields >> re >> im;
      t = {Fixed::V(re), Fixed::V(im)};
    }
    if (!fields) {
      std::fprintf(stderr, "dvk_unit: bad stimulus line\n");
      return 1;
    }
    auto result = mup.present(&measured);
    mup.advance(state, config.mod, SymbolBeat<Fixed::V>{}, DecisionBeat<Fixed::V>{}, false, recentre_en, reseed_en);
    out << int(result.taps.valid) << ' ' << result.taps.offset << ' ' << int(result.tap_limit) << ' '
        << int(result.reseed_event);
    end_line(out);
  }
  return 0;
}

static int run_ted(const Config& config, std::istream& in, std::ostream& out) {
  Ted ted(config);
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    BinBeat bins;
    int valid, state, threshold;
    const bool restart = read_restart(fields);
    fields >> valid >> bins.bank >> bins.offset >> state >> threshold;
    bins.valid = valid;
    bins.bins.resize(2 * config.nfft);
    for (auto& b : bins.bins) fields >> b.re >> b.im;
    if (!fields) {
      std::fprintf(stderr, "dvk_unit: bad stimulus line\n");
      return 1;
    }
    // gb_overflow of this clock, optional after the bins
    int overflow = 0;
    if (!(fields >> overflow)) overflow = 0;
    auto r = ted.step(bins, state, threshold);
    ted.overflow(overflow != 0);
    if (restart) ted.restart();
    out << int(r.word.valid) << ' ' << r.word.mu << ' ' << r.word.step << ' ' << int(r.tone_valid) << ' ' << r.tone
        << ' ' << r.tone_bank << ' ' << int(r.tim_lock) << ' ' << int(r.tim_loss);
    // detector angle of this clock's bins, for the timing-phase check
    if (bins.valid) out << ' ' << ted_detect(bins, config.nfft).angle;
    end_line(out);
  }
  return 0;
}

int main(int argc, char** argv) {
  if (argc < 6) return usage();
  std::string unit = argv[1];
  Config config;
  // the frm unit test builds CHECKS = 0; frm_checks has a driver of its own
  config.frm_checks = false;
  config.spc = std::atoi(argv[2]);
  config.mod = std::atoi(argv[3]);
  bool use_float = false;
  for (int i = 6; i < argc; ++i) {
    if (std::strcmp(argv[i], "float") == 0) use_float = true;
    if (std::strncmp(argv[i], "nfft=", 5) == 0) config.nfft = std::atoi(argv[i] + 5);
    if (std::strcmp(argv[i], "nocdc") == 0) config.cdc_en = false;
    if (std::strcmp(argv[i], "noqam64") == 0) config.qam64_en = false;
    if (std::strcmp(argv[i], "restart") == 0) g_restart = true;
    if (std::strcmp(argv[i], "modfield") == 0) g_mod_field = true;
    if (std::strcmp(argv[i], "sync") == 0) g_sync = true;
    if (std::strcmp(argv[i], "full") == 0) g_full = true;
    if (std::strcmp(argv[i], "nosnap") == 0) g_snapshot = false;
    if (std::strcmp(argv[i], "tb") == 0) g_timebase = true;
    if (std::strcmp(argv[i], "scale") == 0) g_scale = true;
  }
  std::ifstream in_file;
  std::ofstream out_file;
  if (std::strcmp(argv[4], "-") != 0) in_file.open(argv[4]);
  if (std::strcmp(argv[5], "-") != 0) out_file.open(argv[5]);
  std::istream& in = in_file.is_open() ? static_cast<std::istream&>(in_file) : std::cin;
  std::ostream& out = out_file.is_open() ? static_cast<std::ostream&>(out_file) : std::cout;
  g_flush = !out_file.is_open();
  if ((std::strcmp(argv[4], "-") != 0 && !in_file) || (std::strcmp(argv[5], "-") != 0 && !out_file)) {
    std::fprintf(stderr, "dvk_unit: cannot open files\n");
    return 1;
  }
  out.precision(10);
  if (unit == "dmp") return use_float ? run_dmp<Float>(config, in, out) : run_dmp<Fixed>(config, in, out);
  if (unit == "fft") return use_float ? run_fft<Float>(config, in, out) : run_fft<Fixed>(config, in, out);
  if (unit == "cdc") return use_float ? run_cdc<Float>(config, in, out) : run_cdc<Fixed>(config, in, out);
  if (unit == "ctl") return run_ctl(config, in, out);
  if (unit == "frm") return use_float ? run_frm<Float>(config, in, out) : run_frm<Fixed>(config, in, out);
  if (unit == "foe") return use_float ? run_foe<Float>(config, in, out) : run_foe<Fixed>(config, in, out);
  if (unit == "cpr") return use_float ? run_cpr<Float>(config, in, out) : run_cpr<Fixed>(config, in, out);
  if (unit == "mup") return use_float ? run_mup<Float>(config, in, out) : run_mup<Fixed>(config, in, out);
  if (unit == "mup_centre") return run_mup_centre(config, in, out);
  if (unit == "ted") return run_ted(config, in, out);
  if (unit == "meq") return use_float ? run_meq<Float>(config, in, out) : run_meq<Fixed>(config, in, out);
  if (unit == "gearbox") return run_gearbox(config, in, out);
  if (unit == "rsm") return use_float ? run_rsm<Float>(config, in, out) : run_rsm<Fixed>(config, in, out);
  if (unit == "fe") return use_float ? run_fe<Float>(config, in, out) : run_fe<Fixed>(config, in, out);
  return usage();
}
