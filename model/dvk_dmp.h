// Demapper: max-log LLRs, pilot noise variance and scale
#pragma once
#include <algorithm>
#include <cstdlib>
#include <deque>

#include "dvk_arith.h"
#include "dvk_types.h"

namespace dvk {

constexpr int DMP_LATENCY = 8;
constexpr int DMP_UPDATE_BEAT = 32;
constexpr int DMP_SCALE_READ = 5;  // clocks from a beat's input to its scale read
constexpr int DMP_MIN_COUNT = 64;
// noise_var after reset and after a restart
constexpr int DMP_RESET_VAR = 1024;
// largest compression kept by the measure, and the LLR magnitude of a bit in reach of it
constexpr int DMP_COMP_MAX = 255;
constexpr int DMP_LLR_CAP = 7;

inline int dmp_recip(int index) { return int(std::lround(1048576.0 / (257 + 2 * index))); }

// index of the 7 bits below the leading one, left-aligned
inline int dmp_mantissa(uint64_t x) {
  int e = floor_log2(x);
  return int(((x << 7) >> e) & 0x7F);
}

// Region-table metric of one label bit, in units of 2D; bit 0 is the MSB of the dimension.
template <class A>
typename A::V dmp_metric(typename A::V y, int bits, int bit, int d) {
  using V = typename A::V;
  V a = y < 0 ? -y : y;
  int top = (1 << (bits - 1)) - 1;
  int region = 0;
  if (A::exact) {
    region = int(int64_t(a) / (2 * d));
  } else {
    region = int(std::floor(A::real(a) / (2.0 * d)));
  }
  if (region > top) region = top;
  V t = 0;
  if (bits == 1) {
    t = -2 * a;
  } else if (bits == 2) {
    static const int c0[2][2] = {{-2, 0}, {-4, 4}};
    static const int c1[2][2] = {{2, -4}, {2, -4}};
    const int(*c)[2] = bit == 0 ? c0 : c1;
    t = c[region][0] * a + V(c[region][1] * d);
  } else {
    static const int c0[4][2] = {{-2, 0}, {-4, 4}, {-6, 12}, {-8, 24}};
    static const int c1[4][2] = {{4, -12}, {2, -8}, {2, -8}, {4, -20}};
    static const int c2[4][2] = {{-2, 4}, {-2, 4}, {2, -12}, {2, -12}};
    const int(*c)[2] = bit == 0 ? c0 : (bit == 1 ? c1 : c2);
    t = c[region][0] * a + V(c[region][1] * d);
  }
  if (bit == 0 && y < 0) t = -t;
  return t;
}

// True when a level beyond one of the boundaries of label bit b > 0 lies above a
// and within reach of it, so that a point of that level compressed by at most
// reach could have landed on a. Boundaries: 16QAM bit 1 at 2D, 64QAM bit 1 at 4D,
// bit 2 at 2D and 6D.
template <class V>
bool dmp_in_reach(V a, V reach, int bits, int bit, int d) {
  auto near = [&](int edge) { return a < V(edge * d) && V((edge + 1) * d) - a <= reach; };
  if (bits == 2) return bit == 1 && near(2);
  if (bits == 3 && bit == 1) return near(4);
  if (bits == 3 && bit == 2) return near(2) || near(6);
  return false;
}

template <class A>
class Dmp {
 public:
  using V = typename A::V;

  struct Out {
    LlrBeat<V> beat;
    bool mon_valid = false;
    V sig_pow[2] = {0, 0};
    V noise_var[2] = {0, 0};
    V mon_sig_pow[2] = {0, 0};  // the same over every known symbol in sync, released or not
    V mon_noise_var[2] = {0, 0};
  };

  Dmp(const Config& config) : config_(config) { reset(); }

  void reset() {
    pipe_.clear();
    clear_state();
    last_ = FrameBeat<V>();
    last_sync_ = true;
  }

  void clear_state() {
    for (int p = 0; p < 2; ++p) {
      llr_est_[p] = Estimate{initial_scale()};
      mon_est_[p] = Estimate{initial_scale()};
      out_sig_[p] = out_mon_sig_[p] = 0;
      out_var_[p] = out_mon_var_[p] = DMP_RESET_VAR;
      has_[p] = mixed_[p] = fresh_[p] = measured_[p] = false;
    }
    since_start_ = -1;
  }

  // A restart erases every beat in flight and drops the measurement, but the
  // beat presented in the restart clock already counts towards the new sums.
  void restart() {
    for (Stage& stage : pipe_) {
      std::fill(stage.beat.llr.begin(), stage.beat.llr.end(), V(0));
      std::fill(stage.beat.erase.begin(), stage.beat.erase.end(), 1);
      for (int p = 0; p < 2; ++p) {
        stage.sig[p] = stage.mon_sig[p] = 0;
        stage.var[p] = stage.mon_var[p] = DMP_RESET_VAR;
      }
    }
    // the beat of the restart clock is no apply beat
    if (!pipe_.empty()) pipe_.back().mon = false;
    clear_state();
    if (last_.valid) count(last_);
    if (!last_sync_) lose_sync();
  }

  // One clock; returns the output of the beat presented DMP_LATENCY clocks ago.
  Out step(const FrameBeat<V>& in, bool force_erase, bool frm_sync) {
    Stage stage;
    stage.valid = in.valid;
    last_ = in;
    last_sync_ = frm_sync;
    if (in.valid) {
      stage = process(in, force_erase, frm_sync);
    } else if (!frm_sync) {
      lose_sync();
    }
    pipe_.push_back(stage);

    // the monitor words change when the apply beat reads its scale
    if (pipe_.size() > size_t(DMP_SCALE_READ)) {
      const Stage& read = pipe_[pipe_.size() - 1 - DMP_SCALE_READ];
      if (read.valid && read.mon) {
        for (int p = 0; p < 2; ++p) {
          out_mon_sig_[p] = read.mon_sig[p];
          out_mon_var_[p] = read.mon_var[p];
        }
      }
    }

    Out out;
    if (pipe_.size() > size_t(DMP_LATENCY)) {
      Stage done = pipe_.front();
      pipe_.pop_front();
      out.beat = done.beat;
      out.beat.valid = done.valid;
      if (done.valid && done.mon) {
        for (int p = 0; p < 2; ++p) {
          out_sig_[p] = done.sig[p];
          out_var_[p] = done.var[p];
        }
        out.mon_valid = true;
      }
    }
    for (int p = 0; p < 2; ++p) {
      out.sig_pow[p] = out_sig_[p];
      out.noise_var[p] = out_var_[p];
      out.mon_sig_pow[p] = out_mon_sig_[p];
      out.mon_noise_var[p] = out_mon_var_[p];
    }
    return out;
  }

  void set_modulation(int mod) { config_.mod = mod; }

  V scale(int pol) const { return llr_est_[pol].scale; }
  V variance(int pol) const { return llr_est_[pol].var; }

  int modulation() const {
    int mod = config_.mod;
    if (mod == 3) mod = MOD_QPSK;
    if (mod == MOD_64QAM && !config_.qam64_en) mod = MOD_16QAM;
    return mod;
  }

  V initial_scale() const { return V(16 * grid_step(modulation())); }

  // scale from a per-dimension variance
  V scale_from(V var) const {
    int d = grid_step(modulation());
    if (!A::exact) return std::ldexp(double(d) / A::real(var), 14);
    uint64_t v = uint64_t(var);
    int e = floor_log2(v);
    int64_t r = dmp_recip(dmp_mantissa(v));
    return V(std::min<int64_t>(65535, floor_shift(4 * d * r, e)));
  }

  // per-dimension mean of a closed sum over count symbols
  V mean_of(V sum, int count) const {
    if (!A::exact) return std::min(65535.0, A::real(sum) / (2.0 * count));
    uint64_t x = uint64_t(sum);
    int en = floor_log2(uint64_t(count));
    int64_t rn = dmp_recip(dmp_mantissa(uint64_t(count)));
    int k = x == 0 ? 0 : std::max(0, floor_log2(x) - 15);
    int64_t m = int64_t(x >> k);
    return V(std::min<int64_t>(65535, floor_shift(m * rn, 13 + en - k)));
  }

 private:
  // One measure of the known symbols of a superframe: the sums, the result
  // closed at frame start and the values taken at the update beat. The LLR
  // scale counts only released symbols, the monitor every known one.
  struct Estimate {
    V err = 0, pow = 0, comp = 0;
    int count = 0;
    V var = DMP_RESET_VAR, sig = 0, scale = 0, reach = 0;
    V pending_var = DMP_RESET_VAR, pending_sig = 0, pending_scale = 0, pending_reach = 0;

    explicit Estimate(V initial = 0) : scale(initial), pending_scale(initial) {}
  };

  void close(Estimate& e) const {
    if (e.count >= DMP_MIN_COUNT) {
      e.pending_var = mean_of(e.err, e.count);
      if (e.pending_var == 0) e.pending_var = 1;
      e.pending_sig = mean_of(e.pow, e.count);
      e.pending_scale = scale_from(e.pending_var);
      e.pending_reach = 2 * e.comp;
    } else {
      e.pending_var = e.var;
      e.pending_sig = e.sig;
      e.pending_scale = e.scale;
      e.pending_reach = e.reach;
    }
    e.err = e.pow = e.comp = 0;
    e.count = 0;
  }

  static void take(Estimate& e) {
    e.var = e.pending_var;
    e.sig = e.pending_sig;
    e.scale = e.pending_scale;
    e.reach = e.pending_reach;
  }

  static void add(Estimate& e, V error, V power, V compression) {
    e.err += error;
    e.pow += power;
    e.comp = std::max(e.comp, compression);
    ++e.count;
  }

  struct Stage {
    bool valid = false;
    bool mon = false;
    LlrBeat<V> beat;
    V sig[2] = {0, 0};
    V var[2] = {0, 0};
    V mon_sig[2] = {0, 0};
    V mon_var[2] = {0, 0};
  };

  // A scale counts as measured only when its superframe held no counted
  // symbol from before a clock out of sync, so a relock never uses the old one.
  void lose_sync() {
    for (int p = 0; p < 2; ++p) {
      if (has_[p]) mixed_[p] = true;
      fresh_[p] = measured_[p] = false;
    }
  }

  // known symbols into the sums
  void count(const FrameBeat<V>& in) {
    const int spc = config_.spc;
    const int amp = corner(modulation());
    for (int p = 0; p < 2; ++p) {
      for (int lane = 0; lane < spc; ++lane) {
        int idx = p * spc + lane;
        if (!in.known[idx]) continue;
        V ci = (in.ref[idx] & 1) ? V(-amp) : V(amp);
        V cq = (in.ref[idx] & 2) ? V(-amp) : V(amp);
        V ei = in.sym[idx].re - ci, eq = in.sym[idx].im - cq;
        const V error = ei * ei + eq * eq;
        const V power = in.sym[idx].re * in.sym[idx].re + in.sym[idx].im * in.sym[idx].im;
        // how far the point fell short of its corner, towards the centre
        V ci_short = (ci < 0 ? ei : -ei), cq_short = (cq < 0 ? eq : -eq);
        const V compression = std::min(V(DMP_COMP_MAX), std::max({V(0), ci_short, cq_short}));
        add(mon_est_[p], error, power, compression);
        if (!in.erase[idx]) {
          add(llr_est_[p], error, power, compression);
          has_[p] = true;
        }
      }
    }
  }

  Stage process(const FrameBeat<V>& in, bool force_erase, bool frm_sync) {
    const int spc = config_.spc;
    const int mod = modulation();
    const int bits = dim_bits(mod);
    const int d = grid_step(mod);
    Stage stage;
    stage.valid = true;

    // The cap sees the open compression of the beats before this one, and a
    // frame-start beat that of the measurement it closes.
    const V open_comp[2] = {llr_est_[0].comp, llr_est_[1].comp};

    // close the measurement on frame start
    if (in.start) {
      for (int p = 0; p < 2; ++p) {
        fresh_[p] = !mixed_[p] && llr_est_[p].count >= DMP_MIN_COUNT;
        has_[p] = mixed_[p] = false;
        close(llr_est_[p]);
        close(mon_est_[p]);
      }
      since_start_ = 0;
    } else if (since_start_ >= 0) {
      ++since_start_;
    }

    // new scale from beat 32 on
    if (since_start_ == DMP_UPDATE_BEAT) {
      for (int p = 0; p < 2; ++p) {
        if (fresh_[p]) measured_[p] = true;
        take(llr_est_[p]);
        take(mon_est_[p]);
        stage.sig[p] = llr_est_[p].sig;
        stage.var[p] = llr_est_[p].var;
        stage.mon_sig[p] = mon_est_[p].sig;
        stage.mon_var[p] = mon_est_[p].var;
      }
      stage.mon = true;
      since_start_ = -1;
    }

    count(in);
    if (!frm_sync) lose_sync();

    // LLRs
    stage.beat.start = in.start;
    stage.beat.llr.assign(2 * spc * LLR_SLOTS, V(0));
    stage.beat.erase.assign(2 * spc, 0);
    for (int p = 0; p < 2; ++p) {
      for (int lane = 0; lane < spc; ++lane) {
        int idx = p * spc + lane;
        if (in.erase[idx] || force_erase || !measured_[p]) {
          stage.beat.erase[idx] = 1;
          continue;
        }
        // A known symbol is a corner, so any lower point is its own compression
        // and every boundary above it is in reach.
        const V reach = in.known[idx] ? V(2 * DMP_COMP_MAX) : std::max(llr_est_[p].reach, 2 * open_comp[p]);
        for (int dim = 0; dim < 2; ++dim) {
          const V y = dim ? in.sym[idx].im : in.sym[idx].re;
          const V a = y < 0 ? -y : y;
          for (int b = 0; b < bits; ++b) {
            V value = llr(dmp_metric<A>(y, bits, b, d), llr_est_[p].scale);
            if (dmp_in_reach(a, reach, bits, b, d)) value = A::lim(value, V(-DMP_LLR_CAP), V(DMP_LLR_CAP));
            stage.beat.llr[idx * LLR_SLOTS + dim * bits + b] = value;
          }
        }
      }
    }
    return stage;
  }

  // 0 marks an erasure, so a bit-exact LLR that rounds to 0 keeps its sign as +-1
  static V llr(V t, V scale) {
    V value = A::lim(A::rnd_sat(t * scale, 14, 32), -LLR_MAX, LLR_MAX);
    if (A::exact && value == 0) value = t * scale < 0 ? V(-1) : V(1);
    return value;
  }

  Config config_;
  std::deque<Stage> pipe_;
  Estimate llr_est_[2], mon_est_[2];
  V out_sig_[2], out_var_[2], out_mon_sig_[2], out_mon_var_[2];
  int since_start_;
  // per polarization: counted symbols in the open sums, some of them from
  // before a clock out of sync, a clean result waiting for its apply beat, and
  // a scale in use that was measured since the last clock out of sync
  bool has_[2], mixed_[2], fresh_[2], measured_[2];
  FrameBeat<V> last_;
  bool last_sync_ = true;
};

}  // namespace dvk
