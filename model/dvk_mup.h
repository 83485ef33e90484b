// Tap update engine: CMA, RDE and DD-LMS gradients, leakage, beat store, convergence flag,
// tap-centroid recentering and the singular-row re-seed
#pragma once
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdlib>
#include <deque>
#include <map>
#include <vector>

#include "dvk_arith.h"
#include "dvk_cpr.h"
#include "dvk_ctl.h"
#include "dvk_meq.h"
#include "dvk_types.h"

namespace dvk {

enum { EQ_HOLD, EQ_CMA, EQ_RDE, EQ_DD };

constexpr int MUP_STORE = 32;
constexpr int MUP_MEASURE_DELAY = 11;
constexpr int MUP_RESEED_CLOCKS = 5;
constexpr int MUP_RESEED_RUN = 256;
constexpr int MUP_OFFSET_MAX = 2;
constexpr int MUP_GAIN_DELAY = 7;   // gain estimate at the end of q + 7
constexpr int MUP_LEVEL_DELAY = 11;  // quality average at the end of q + 11
constexpr int MUP_LEVEL_RUN = 64;
constexpr int MUP_SCALE_ONE = 4096;

// velocity of the RDE and DD taps: 8 fraction bits below the master tap's LSB, 24 bits in all
constexpr int MUP_VELOCITY_FRACTION = 8;
constexpr int MUP_VELOCITY_WIDTH = 24;

// low-pass start taps of XX and YY from P = 32 on, in MEQ tap units, summing to 1024
constexpr int MUP_LOW_PASS_FROM = 32;
constexpr int MUP_LOW_PASS[15] = {-1, -3, 13, 12, -65, -23, 309, 540, 309, -23, -65, 12, 13, -3, -1};

inline int mup_algorithm(int seq_state, int mod) {
  const bool qpsk = mod == MOD_QPSK || mod == 3;
  if (seq_state == 4 || seq_state == 5) return EQ_CMA;
  if (seq_state == 6 || seq_state == 7) return qpsk ? EQ_CMA : EQ_RDE;
  if (seq_state == 8 || seq_state == 9) return EQ_DD;
  return EQ_HOLD;
}

template <class A>
class Mup {
 public:
  using V = typename A::V;

  struct Out {
    TapSet<V> taps;
    bool eq_conv = false;
    int dropped = 0;
    bool tap_limit = false;
    bool reseed_event = false;
    bool dq_valid = false;
    int dq_level = 0;  // 4096 per D^2
  };

  // measures of one tap set, as the MUP chapter defines them
  struct Measure {
    int64_t clock = 0;  // clock of the result, 11 after the set was on the port
    int64_t sent = 0;
    int64_t m0[2] = {0, 0}, m1[2] = {0, 0};
    int64_t cross_m0 = 0, cross_m1 = 0;  // filter 1 alone
    bool late = false, early = false, centred = false, singular = false;
  };

  explicit Mup(const Config& config) : config_(config) {
    grad_ = std::min(config.spc, 16);
    lg_ = floor_log2(uint64_t(grad_));
    reset();
  }

  void reset() {
    clock_ = 0;
    restart();
    dropped_ = 0;
    previous_state_ = ST_IDLE;
    previous_algorithm_ = EQ_HOLD;
  }

  void restart() {
    for (auto& f : master_)
      for (auto& t : f) t = {0, 0};
    clear_velocity();
    if (config_.spc >= MUP_LOW_PASS_FROM) {
      for (int k = 0; k < MEQ_TAPS; ++k) master_[0][k].re = master_[3][k].re = int64_t(MUP_LOW_PASS[k]) * 4096;
    } else {
      master_[0][7].re = master_[3][7].re = int64_t(1) << 22;
    }
    store_.assign(MUP_STORE, Entry{});
    pending_.clear();
    reads_.clear();
    outputs_.clear();
    counts_.clear();
    metric_ = count_ = 0;
    last_algorithm_ = -1;
    first_ = true;
    spike_pending_ = true;
    measures_.clear();
    offset_ = 0;
    block_down_ = block_up_ = limit_ = false;
    singular_run_ = 0;
    reseed_start_ = -1;
    reseed_point_ = 2 * (MEQ_TAPS / 2);
    reseed_event_clock_ = -1;
    last_event_ = INT64_MIN / 2;
    clear_quality();
  }

  void clear_velocity() {
    for (auto& f : velocity_)
      for (auto& t : f) t = {0, 0};
  }

  void clear_quality() {
    gains_.clear();
    levels_.clear();
    gain_ = level_ = 0;
    level_count_ = 0;
  }

  Out step(int seq_state, int mod, const SymbolBeat<V>& sym, const DecisionBeat<V>& dec, bool acq_restart) {
    Out out = present();
    advance(seq_state, mod, sym, dec, acq_restart);
    return out;
  }

  // master taps and velocities as registers, for the unit tests
  const std::array<std::array<Cplx<int64_t>, MEQ_TAPS>, 4>& master() const { return master_; }
  const std::array<std::array<Cplx<int64_t>, MEQ_TAPS>, 4>& velocity() const { return velocity_; }

  // outputs of this clock, which depend on no input of this clock; a unit test of the recentering
  // can have another set measured in place of the one on the port
  Out present(const TapSet<V>* measured = nullptr) {
    const int64_t c = clock_;
    Out out;
    if (spike_pending_) {
      out.taps = rounded();
      out.taps.valid = true;
      out.taps.offset = 0;
      spike_pending_ = false;
    }
    while (!outputs_.empty() && outputs_.front().clock <= c) {
      out.taps = outputs_.front().taps;
      outputs_.pop_front();
    }
    if (measured) {
      if (measured->valid) measures_.push_back(measure(*measured, c));
    } else if (out.taps.valid) {
      measures_.push_back(measure(out.taps, c));
    }
    out.eq_conv = count_ == 64;
    out.dropped = dropped_;
    out.tap_limit = limit_;
    out.reseed_event = reseed_event_clock_ == c;
    out.dq_level = int(std::min<int64_t>(65535, level_ >> 6));
    out.dq_valid = level_count_ == MUP_LEVEL_RUN;
    return out;
  }

  // inputs of this clock; with acq_restart high or on entry to SIGNAL they are ignored. scale holds the
  // CPR's gains a_X and a_Y of this clock (1.0 = 4096)
  void advance(int seq_state, int mod, const SymbolBeat<V>& sym, const DecisionBeat<V>& dec, bool acq_restart,
               bool recentre_en = false, bool reseed_en = false, bool track_en = false,
               std::array<int, 2> scale = {MUP_SCALE_ONE, MUP_SCALE_ONE}) {
    const int64_t c = clock_;
    const int algorithm = mup_algorithm(seq_state, mod);
    const bool track = track_en && (algorithm == EQ_RDE || algorithm == EQ_DD);
    const bool changed = seq_state != previous_state_ || algorithm != previous_algorithm_;
    const bool quality_clear = algorithm == EQ_HOLD || algorithm != previous_algorithm_;
    const bool signal_entry = seq_state == ST_SIGNAL && previous_state_ != ST_SIGNAL;
    previous_state_ = seq_state;
    previous_algorithm_ = algorithm;
    if (acq_restart || signal_entry) {
      restart();
      ++clock_;
      return;
    }

    // the re-seed load restarts the blind stage like a state change
    const bool reseed_load = reseed_start_ >= 0 && c == reseed_start_ + MUP_RESEED_CLOCKS;
    const bool conv_clear = changed || reseed_load;

    // count at the end of E + 5 from F of the same update
    while (!counts_.empty() && counts_.front().clock <= c) {
      const Count& next = counts_.front();
      if (!conv_clear) {
        const int base = next.load ? 0 : count_;
        count_ = next.metric < next.threshold ? std::min(64, base + 1) : 0;
      }
      counts_.pop_front();
    }

    {
      bool dd_read = false;
      if (dec.valid && algorithm != EQ_HOLD) {
        const Entry& entry = store_[dec.beat % MUP_STORE];
        const bool hit = entry.valid && entry.beat == dec.beat;
        if (hit && !entry.suspect) quality(entry, dec, c, mod, scale);
        if (algorithm == EQ_DD) {
          if (hit) {
            dd_read = true;
            if (!entry.suspect) dd_error(entry, dec, c, mod);
          } else if (dropped_ < 65535) {
            ++dropped_;
          }
        }
      }

      // CMA and RDE windows are read three clocks after their beat; DD wins the port
      while (!reads_.empty() && reads_.front().clock <= c) {
        if (!dd_read)
          schedule(reads_.front().entry, reads_.front().error, reads_.front().dispersion, reads_.front().algorithm, mod,
                   c + 2);
        reads_.pop_front();
      }

      if (sym.valid) {
        Entry entry;
        entry.valid = true;
        entry.beat = sym.beat;
        entry.sym = sym.sym;
        entry.window = sym.window;
        entry.offset = sym.offset;
        entry.suspect = sym.suspect;
        store_[sym.beat % MUP_STORE] = entry;
        if ((algorithm == EQ_CMA || algorithm == EQ_RDE) && !sym.suspect) {
          std::vector<int64_t> dispersion;
          auto error = blind_error(entry, algorithm, mod, dispersion);
          reads_.push_back({c + 3, entry, error, dispersion, algorithm});
        }
      }
    }

    // recentering and re-seed from the result of this clock
    bool shift_down = false, shift_up = false;
    {
      const bool busy = reseed_start_ >= 0;
      Measure result;
      bool use = false;
      while (!measures_.empty() && measures_.front().clock <= c) {
        if (measures_.front().clock == c) {
          result = measures_.front();
          use = true;
        }
        measures_.pop_front();
      }

      // a set rounded before the last shift or re-seed no longer describes the master taps
      use = use && last_event_ < result.sent - 1 && !busy;
      const bool blind = algorithm == EQ_CMA || algorithm == EQ_RDE;
      const bool reseed_start = use && reseed_en && blind && result.singular && singular_run_ == MUP_RESEED_RUN - 1;
      if (!reseed_en || !blind || busy || reseed_start)
        singular_run_ = 0;
      else if (use)
        singular_run_ = result.singular ? singular_run_ + 1 : 0;

      const bool shift_ok = use && recentre_en && algorithm != EQ_HOLD && !reseed_start;
      const bool want_down = shift_ok && !block_down_ && result.late;
      const bool want_up = shift_ok && !block_up_ && result.early;
      shift_down = want_down && offset_ != MUP_OFFSET_MAX;
      shift_up = want_up && offset_ != -MUP_OFFSET_MAX;
      if (!recentre_en || (use && result.centred)) {
        block_down_ = block_up_ = limit_ = false;
      } else {
        if (shift_down) block_up_ = true;
        if (shift_up) block_down_ = true;
        if ((want_down && !shift_down) || (want_up && !shift_up)) limit_ = true;
      }

      if (reseed_start) {
        reseed_start_ = c;
        // filter 1 never held the centre spike, so it shows where the X row is heading
        const int row = reversal_point(result.m0[0], result.m1[0]);
        const int cross = reversal_point(result.cross_m0, result.cross_m1);
        reseed_point_ = std::max(row - 1, std::min(row + 1, cross));
      }
    }

    // master taps: a shift or re-seed at the end of this clock, or the updates of E + 4
    const bool event = shift_down || shift_up || reseed_load;
    if (reseed_load) {
      reseed();
      reseed_start_ = -1;
      reseed_event_clock_ = c + 1;
    }
    if (shift_down || shift_up) {
      shift(shift_down ? 2 : -2);
      offset_ += shift_down ? 1 : -1;
    }

    // taps on the port in E + 6; an update is dropped in the clock of an event and when
    // its beat was filtered at another offset, but it still counts for F and the strobe
    while (!pending_.empty() && pending_.begin()->first <= c) {
      const Update& update = pending_.begin()->second;
      if (!event && update.entry.offset == offset_) apply(update, track && update.algorithm == algorithm);
      if (!conv_clear) converge(update, c + 1);
      outputs_.push_back({c + 2, port()});
      pending_.erase(pending_.begin());
    }
    if (event) {
      outputs_.push_back({c + 2, port()});
      last_event_ = c;
    }

    // outside RDE and DD, or with TRACK_EN low, the loop is first order and V restarts from zero
    if (!track) clear_velocity();

    // gain estimate and quality average; hold and a change of algorithm restart them
    while (!gains_.empty() && gains_.front().clock <= c) {
      const int weight = gains_.front().mod == MOD_64QAM ? 2 : 3;
      gain_ = sat_signed(gain_ + floor_shift(gains_.front().value, lg_ + 1 + weight) - floor_shift(gain_, 4), 22);
      gains_.pop_front();
    }
    while (!levels_.empty() && levels_.front().clock <= c) {
      level_ = level_count_ == 0 ? levels_.front().value << 6 : level_ + levels_.front().value - (level_ >> 6);
      level_count_ = std::min(MUP_LEVEL_RUN, level_count_ + 1);
      levels_.pop_front();
    }
    if (quality_clear) clear_quality();

    // a change of state or algorithm clears F and the count at the end of this clock
    if (conv_clear) {
      metric_ = count_ = 0;
      first_ = true;
      counts_.clear();
    }
    ++clock_;
  }

 private:
  struct Entry {
    bool valid = false;
    bool suspect = false;
    int beat = -1;
    int offset = 0;
    std::vector<Cplx<V>> sym, window;
  };

  struct Read {
    int64_t clock;
    Entry entry;
    std::vector<Cplx<int64_t>> error;
    std::vector<int64_t> dispersion;
    int algorithm;
  };

  struct Update {
    Entry entry;
    std::vector<Cplx<int64_t>> error;
    std::vector<int64_t> dispersion;
    int algorithm;
    int mod;
    std::vector<Cplx<int64_t>> plain;  // DD error without the gain term, for the flag
  };

  struct Result {
    int64_t clock;
    TapSet<V> taps;
  };

  struct Count {
    int64_t clock;
    int metric;
    int threshold;
    bool load;
  };

  // one decision beat's gain sum, or its mean error power in units of D^2 / 4096
  struct Sample {
    int64_t clock;
    int64_t value;
    int mod;
  };

  // 2^22 / D^2, so that (mean |e|^2 * scale) >> 10 is in units of D^2 / 4096
  static int64_t level_scale(int mod) { return mod == MOD_64QAM ? 5350 : (mod == MOD_16QAM ? 1291 : 256); }

  static int64_t radius(int mod) { return mod == MOD_64QAM ? 45472 : (mod == MOD_16QAM ? 42887 : 32768); }

  static std::vector<int64_t> rings(int mod) {
    static const int r16[] = {2, 10, 18};
    static const int r64[] = {2, 10, 18, 26, 34, 50, 58, 74, 98};
    std::vector<int64_t> out;
    int64_t d2 = int64_t(grid_step(mod)) * grid_step(mod);
    if (mod == MOD_16QAM)
      for (int r : r16) out.push_back(r * d2);
    if (mod == MOD_64QAM)
      for (int r : r64) out.push_back(r * d2);
    return out;
  }

  std::vector<Cplx<int64_t>> blind_error(const Entry& entry, int algorithm, int mod,
                                        std::vector<int64_t>& dispersion) const {
    std::vector<Cplx<int64_t>> error(2 * grad_);
    dispersion.assign(2 * grad_, 0);
    const auto ring = rings(mod == 3 ? MOD_QPSK : mod);
    for (int p = 0; p < 2; ++p) {
      for (int n = 0; n < grad_; ++n) {
        const auto& y = entry.sym[p * config_.spc + n];
        int64_t yi = std::llround(A::real(y.re)), yq = std::llround(A::real(y.im));
        int64_t s = yi * yi + yq * yq;
        int64_t target = radius(mod == 3 ? MOD_QPSK : mod);
        if (algorithm == EQ_RDE && !ring.empty()) {
          size_t index = 0;
          for (size_t i = 0; i + 1 < ring.size(); ++i)
            if (s >= (ring[i] + ring[i + 1]) / 2) index = i + 1;
          target = ring[index];
        }
        int64_t r = sat_signed(floor_shift(target + 32 - s, 6), 14);
        dispersion[p * grad_ + n] = std::min<int64_t>(2047, r < 0 ? -r - 1 : r);

        // the ring error alone has a false gain at 0.4 of the scale, so a quarter of the CMA error anchors it,
        // and the gain term from the decisions takes the rest of the way to the constellation scale
        if (algorithm == EQ_RDE && !ring.empty()) {
          const int64_t cma = radius(mod == 3 ? MOD_QPSK : mod);
          r = sat_signed(floor_shift(target + floor_shift(cma, 2) + sat_signed(floor_shift(gain_, 1), 18) - s -
                                   floor_shift(s, 2) + 32, 6), 14);
        }
        error[p * grad_ + n] = {Fixed::rnd_sat(yi * r, 8, 12), Fixed::rnd_sat(yq * r, 8, 12)};
      }
    }
    return error;
  }

  // d conj(c) / 1024 rounded half up: the decision in the MEQ output's domain
  static Cplx<int64_t> derotated(const DecisionBeat<V>& dec, int i) {
    const int64_t di = std::llround(A::real(dec.decision[i].re)), dq = std::llround(A::real(dec.decision[i].im));
    const int64_t ci = std::llround(A::real(dec.phasor[i].re)), cq = std::llround(A::real(dec.phasor[i].im));
    return {floor_shift(di * ci + dq * cq + 512, 10), floor_shift(dq * ci - di * cq + 512, 10)};
  }

  void dd_error(const Entry& entry, const DecisionBeat<V>& dec, int64_t c, int mod) {
    std::vector<Cplx<int64_t>> error(2 * grad_), plain(2 * grad_);
    for (int p = 0; p < 2; ++p) {
      for (int n = 0; n < grad_; ++n) {
        const int i = p * grad_ + n;
        const Cplx<int64_t> u = derotated(dec, i);
        const int64_t ui = u.re, uq = u.im;
        const auto& y = entry.sym[p * config_.spc + n];
        const int64_t yi = std::llround(A::real(y.re)), yq = std::llround(A::real(y.im));
        const int64_t g = sat_signed(floor_shift(gain_, 5), 12);
        error[i] = {sat_signed(ui - yi + floor_shift(yi * g + 2048, 12), 12),
                    sat_signed(uq - yq + floor_shift(yq * g + 2048, 12), 12)};
        plain[i] = {sat_signed(ui - yi, 12), sat_signed(uq - yq, 12)};
      }
    }
    schedule(entry, error, {}, EQ_DD, mod, c + 2, plain);
  }

  // G = sum of Re(u conj(e)) with e = u - y, and the mean |e|^2 in units of D^2 / 4096, over the
  // gradient lanes of one decision beat
  // quality: the error power is taken at the slicer's scale (y times the CPR's gain a_p of clock q),
  // while the gain sum stays at the MEQ's scale
  void quality(const Entry& entry, const DecisionBeat<V>& dec, int64_t c, int mod, const std::array<int, 2>& scale) {
    const int m = mod == 3 ? MOD_QPSK : mod;
    int64_t gain = 0, power = 0;
    for (int p = 0; p < 2; ++p) {
      for (int n = 0; n < grad_; ++n) {
        const int i = p * grad_ + n;
        const Cplx<int64_t> u = derotated(dec, i);
        const int64_t ui = u.re, uq = u.im;
        const auto& y = entry.sym[p * config_.spc + n];
        const int64_t yi = std::llround(A::real(y.re)), yq = std::llround(A::real(y.im));
        const int64_t ei = sat_signed(ui - yi, 12);
        const int64_t eq = sat_signed(uq - yq, 12);
        gain += ui * ei + uq * eq;
        const int64_t si = sat_signed(ui - floor_shift(yi * scale[p] + 2048, 12), 12);
        const int64_t sq = sat_signed(uq - floor_shift(yq * scale[p] + 2048, 12), 12);
        power += si * si + sq * sq;
      }
    }
    const int64_t mean = std::min<int64_t>(65535, power >> (lg_ + 1));
    if (m != MOD_QPSK) gains_.push_back({c + MUP_GAIN_DELAY, gain, m});
    levels_.push_back({c + MUP_LEVEL_DELAY, std::min<int64_t>(65535, (mean * level_scale(m)) >> 10), m});
  }

  // E is the clock whose end holds the error; M follows at the end of E + 4
  void schedule(const Entry& entry, const std::vector<Cplx<int64_t>>& error, const std::vector<int64_t>& dispersion,
                int algorithm, int mod, int64_t e, const std::vector<Cplx<int64_t>>& plain = {}) {
    pending_.emplace(e + 4, Update{entry, error, dispersion, algorithm, mod, plain});
  }

  // second-order steps: s_V = sigma + 2 log2(64 / P), l_V = 14 + log2(64 / P), so the loop's natural
  // frequency and V's leak per symbol are the same at every P
  int velocity_leak() const { return 14 + 6 - floor_log2(uint64_t(config_.spc)); }

  void apply(const Update& update, bool track) {
    const int mu = update.algorithm == EQ_DD ? 8 : 9;
    const int sigma = mu + lg_ - 9;
    const int shift_v = sigma + 2 * (6 - floor_log2(uint64_t(config_.spc))), leak_v = velocity_leak();
    const int64_t half_v = int64_t(1) << (MUP_VELOCITY_FRACTION - 1);
    const int elements = 2 * grad_ + 14;
    for (int p = 0; p < 2; ++p) {
      for (int q = 0; q < 2; ++q) {
        for (int k = 0; k < MEQ_TAPS; ++k) {
          int64_t gr = 0, gi = 0;
          for (int n = 0; n < grad_; ++n) {
            const auto& e = update.error[p * grad_ + n];
            const auto& w = update.entry.window[q * elements + 2 * n + k];
            int64_t wr = std::llround(A::real(w.re)), wi = std::llround(A::real(w.im));
            gr += e.re * wr + e.im * wi;
            gi += e.im * wr - e.re * wi;
          }
          auto& m = master_[2 * p + q][k];
          auto& v = velocity_[2 * p + q][k];
          int64_t step_re = 0, step_im = 0;
          if (track) {
            step_re = floor_shift(v.re + half_v, MUP_VELOCITY_FRACTION);
            step_im = floor_shift(v.im + half_v, MUP_VELOCITY_FRACTION);
            const int64_t half_g = int64_t(1) << (shift_v - 1);
            v.re = sat_signed(v.re + floor_shift(gr + half_g, shift_v) - floor_shift(v.re, leak_v), MUP_VELOCITY_WIDTH);
            v.im = sat_signed(v.im + floor_shift(gi + half_g, shift_v) - floor_shift(v.im, leak_v), MUP_VELOCITY_WIDTH);
          }
          m.re = sat_signed(m.re + floor_shift(gr, sigma) + step_re - floor_shift(m.re, 16), 24);
          m.im = sat_signed(m.im + floor_shift(gi, sigma) + step_im - floor_shift(m.im, 16), 24);
        }
      }
    }
  }

  // F at the end of E + 4, its count one clock later
  void converge(const Update& update, int64_t count_clock) {
    static const int thresholds[3][3] = {{3580, 5350, 5750}, {0, 1440, 600}, {830, 370, 185}};
    int64_t sum = 0;
    if (update.algorithm == EQ_DD) {
      for (const auto& e : update.plain) sum += (e.re < 0 ? -e.re - 1 : e.re) + (e.im < 0 ? -e.im - 1 : e.im);
    } else {
      for (int64_t d : update.dispersion) sum += 2 * d;
    }
    const bool load = first_ || update.algorithm != last_algorithm_;
    if (load)
      metric_ = int(sat_unsigned(sum >> (lg_ - 2), 15));
    else
      metric_ = int(sat_unsigned(metric_ + (sum >> (lg_ + 2)) - (metric_ >> 4), 15));
    first_ = false;
    last_algorithm_ = update.algorithm;
    const int mod = update.mod == 3 ? MOD_QPSK : update.mod;
    counts_.push_back({count_clock, metric_, thresholds[update.algorithm - 1][mod], load});
  }

  TapSet<V> port() const {
    TapSet<V> taps = rounded();
    taps.valid = true;
    taps.offset = offset_;
    return taps;
  }

  // energy moments per row from the taps shifted right by 4, band-centre determinant and row norms
  Measure measure(const TapSet<V>& taps, int64_t c) const {
    Measure out;
    out.clock = c + MUP_MEASURE_DELAY;
    out.sent = c;
    int64_t part[4][MEQ_TAPS][2];
    int64_t band[4][2] = {};
    for (int f = 0; f < 4; ++f) {
      for (int k = 0; k < MEQ_TAPS; ++k) {
        const auto& t = taps.tap[f * MEQ_TAPS + k];
        part[f][k][0] = std::llround(A::real(t.re));
        part[f][k][1] = std::llround(A::real(t.im));
        band[f][0] += part[f][k][0];
        band[f][1] += part[f][k][1];
      }
    }
    const int centre = MEQ_TAPS / 2;
    for (int p = 0; p < 2; ++p) {
      for (int k = 0; k < MEQ_TAPS; ++k) {
        int64_t energy = 0;
        for (int f = 2 * p; f < 2 * p + 2; ++f)
          for (int axis = 0; axis < 2; ++axis) {
            const int64_t coarse = floor_shift(part[f][k][axis], 4);
            energy += coarse * coarse;
          }
        out.m0[p] += energy;
        out.m1[p] += (k - centre) * energy;
      }
    }
    for (int k = 0; k < MEQ_TAPS; ++k) {
      int64_t energy = 0;
      for (int axis = 0; axis < 2; ++axis) {
        const int64_t coarse = floor_shift(part[1][k][axis], 4);
        energy += coarse * coarse;
      }
      out.cross_m0 += energy;
      out.cross_m1 += (k - centre) * energy;
    }
    const int64_t m0 = out.m0[0] + out.m0[1], m1 = out.m1[0] + out.m1[1];
    out.late = m1 > 2 * m0;
    out.early = m1 < -2 * m0;
    out.centred = -m0 <= m1 && m1 <= m0;

    int64_t h[4][2];
    for (int f = 0; f < 4; ++f)
      for (int axis = 0; axis < 2; ++axis) h[f][axis] = floor_shift(band[f][axis], 4);
    const int64_t det_i = h[0][0] * h[3][0] - h[0][1] * h[3][1] - (h[1][0] * h[2][0] - h[1][1] * h[2][1]);
    const int64_t det_q = h[0][0] * h[3][1] + h[0][1] * h[3][0] - (h[1][0] * h[2][1] + h[1][1] * h[2][0]);
    const int64_t norm_x = h[0][0] * h[0][0] + h[0][1] * h[0][1] + h[1][0] * h[1][0] + h[1][1] * h[1][1];
    const int64_t norm_y = h[2][0] * h[2][0] + h[2][1] * h[2][1] + h[3][0] * h[3][0] + h[3][1] * h[3][1];
    const int64_t di = sat_signed(floor_shift(det_i, 2), 16), dq = sat_signed(floor_shift(det_q, 2), 16);
    const int64_t nx = std::min<int64_t>(65535, norm_x >> 2), ny = std::min<int64_t>(65535, norm_y >> 2);
    out.singular = di * di + dq * dq < ((nx * ny) >> 4);
    return out;
  }

  // twice a centroid offset, rounded, added to 14
  static int reversal_point(int64_t m0, int64_t m1) {
    const int mid = 2 * (MEQ_TAPS / 2);
    if (m0 == 0) return mid;
    const int64_t q = std::min<int64_t>(2 * (MEQ_TAPS / 2), (4 * std::llabs(m1) + m0) / (2 * m0));
    return m1 < 0 ? mid - int(q) : mid + int(q);
  }

  // Y row from the X row reversed about the reversal point, negation as ones' complement
  void reseed() {
    for (auto* taps : {&master_, &velocity_}) {
      auto& rows = *taps;
      const auto xx = rows[0], xy = rows[1];
      for (int k = 0; k < MEQ_TAPS; ++k) {
        const int j = reseed_point_ - k;
        if (j < 0 || j >= MEQ_TAPS) {
          rows[2][k] = {0, 0};
          rows[3][k] = {0, 0};
        } else {
          rows[2][k] = {-xy[j].re - 1, xy[j].im};
          rows[3][k] = {xx[j].re, -xx[j].im - 1};
        }
      }
    }
  }

  // every tap of every filter two positions towards tap 0 (down, step 2) or tap 14 (up, step -2)
  void shift(int step) {
    for (auto* taps : {&master_, &velocity_}) {
      for (auto& filter : *taps) {
        const auto old = filter;
        for (int k = 0; k < MEQ_TAPS; ++k) {
          const int from = k + step;
          filter[k] = (from >= 0 && from < MEQ_TAPS) ? old[from] : Cplx<int64_t>{0, 0};
        }
      }
    }
  }

  TapSet<V> rounded() const {
    TapSet<V> taps;
    for (int f = 0; f < 4; ++f)
      for (int k = 0; k < MEQ_TAPS; ++k)
        taps.tap[f * MEQ_TAPS + k] = {V(Fixed::rnd_sat(master_[f][k].re, 12, 12)),
                                      V(Fixed::rnd_sat(master_[f][k].im, 12, 12))};
    return taps;
  }

  Config config_;
  int grad_, lg_;
  int64_t clock_ = 0;
  std::array<std::array<Cplx<int64_t>, MEQ_TAPS>, 4> master_;
  std::array<std::array<Cplx<int64_t>, MEQ_TAPS>, 4> velocity_;
  std::vector<Entry> store_;
  std::deque<Read> reads_;
  std::multimap<int64_t, Update> pending_;
  std::deque<Result> outputs_;
  std::deque<Count> counts_;
  int metric_ = 0, count_ = 0, last_algorithm_ = -1;
  int previous_state_ = 0, previous_algorithm_ = EQ_HOLD;
  bool first_ = true;
  int dropped_ = 0;
  bool spike_pending_ = true;

  std::deque<Measure> measures_;
  int offset_ = 0;
  bool block_down_ = false, block_up_ = false, limit_ = false;
  int singular_run_ = 0;
  int64_t reseed_start_ = -1;  // clock of the result that started the running re-seed
  int reseed_point_ = 2 * (MEQ_TAPS / 2);
  int64_t reseed_event_clock_ = -1;
  int64_t last_event_ = INT64_MIN / 2;

  std::deque<Sample> gains_, levels_;
  int64_t gain_ = 0, level_ = 0;
  int level_count_ = 0;
};

}  // namespace dvk
