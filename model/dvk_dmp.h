// Demapper: max-log LLRs, pilot noise variance and scale
#pragma once
#include <array>
#include <cstdlib>
#include <deque>

#include "dvk_arith.h"
#include "dvk_types.h"

namespace dvk {

constexpr int DMP_LATENCY = 8;
constexpr int DMP_UPDATE_BEAT = 32;
constexpr int DMP_MIN_COUNT = 64;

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
    for (int p = 0; p < 2; ++p) {
      err_[p] = pow_[p] = 0;
      count_[p] = 0;
      var_[p] = 1024;
      sig_[p] = 0;
      pending_var_[p] = 1024;
      pending_sig_[p] = 0;
      scale_[p] = pending_scale_[p] = initial_scale();
      out_sig_[p] = 0;
      out_var_[p] = 1024;
      mon_err_[p] = mon_pow_[p] = 0;
      mon_count_[p] = 0;
      mon_var_[p] = pending_mon_var_[p] = out_mon_var_[p] = 1024;
      mon_sig_[p] = pending_mon_sig_[p] = out_mon_sig_[p] = 0;
    }
    since_start_ = -1;
  }

  void restart() { reset(); }

  // One clock; returns the output of the beat presented DMP_LATENCY clocks ago.
  Out step(const FrameBeat<V>& in, bool force_erase) {
    Stage stage;
    stage.valid = in.valid;
    if (in.valid) stage = process(in, force_erase);
    pipe_.push_back(stage);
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
          out_mon_sig_[p] = done.mon_sig[p];
          out_mon_var_[p] = done.mon_var[p];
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

  V scale(int pol) const { return scale_[pol]; }
  V variance(int pol) const { return var_[pol]; }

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
  struct Stage {
    bool valid = false;
    bool mon = false;
    LlrBeat<V> beat;
    V sig[2] = {0, 0};
    V var[2] = {0, 0};
    V mon_sig[2] = {0, 0};
    V mon_var[2] = {0, 0};
  };

  Stage process(const FrameBeat<V>& in, bool force_erase) {
    const int spc = config_.spc;
    const int mod = modulation();
    const int bits = dim_bits(mod);
    const int d = grid_step(mod);
    const int amp = corner(mod);
    Stage stage;
    stage.valid = true;

    // close the measurement on frame start
    if (in.start) {
      for (int p = 0; p < 2; ++p) {
        if (count_[p] >= DMP_MIN_COUNT) {
          pending_var_[p] = mean_of(err_[p], count_[p]);
          if (pending_var_[p] == 0) pending_var_[p] = 1;
          pending_sig_[p] = mean_of(pow_[p], count_[p]);
          pending_scale_[p] = scale_from(pending_var_[p]);
        } else {
          pending_var_[p] = var_[p];
          pending_sig_[p] = sig_[p];
          pending_scale_[p] = scale_[p];
        }
        err_[p] = pow_[p] = 0;
        count_[p] = 0;
        if (mon_count_[p] >= DMP_MIN_COUNT) {
          pending_mon_var_[p] = mean_of(mon_err_[p], mon_count_[p]);
          if (pending_mon_var_[p] == 0) pending_mon_var_[p] = 1;
          pending_mon_sig_[p] = mean_of(mon_pow_[p], mon_count_[p]);
        } else {
          pending_mon_var_[p] = mon_var_[p];
          pending_mon_sig_[p] = mon_sig_[p];
        }
        mon_err_[p] = mon_pow_[p] = 0;
        mon_count_[p] = 0;
      }
      since_start_ = 0;
    } else if (since_start_ >= 0) {
      ++since_start_;
    }

    // new scale from beat 32 on
    if (since_start_ == DMP_UPDATE_BEAT) {
      for (int p = 0; p < 2; ++p) {
        var_[p] = pending_var_[p];
        sig_[p] = pending_sig_[p];
        scale_[p] = pending_scale_[p];
        stage.sig[p] = sig_[p];
        stage.var[p] = var_[p];
        mon_var_[p] = pending_mon_var_[p];
        mon_sig_[p] = pending_mon_sig_[p];
        stage.mon_sig[p] = mon_sig_[p];
        stage.mon_var[p] = mon_var_[p];
      }
      stage.mon = true;
      since_start_ = -1;
    }

    // accumulate known symbols
    for (int p = 0; p < 2; ++p) {
      for (int lane = 0; lane < spc; ++lane) {
        int idx = p * spc + lane;
        if (!in.known[idx]) continue;
        V ci = (in.ref[idx] & 1) ? V(-amp) : V(amp);
        V cq = (in.ref[idx] & 2) ? V(-amp) : V(amp);
        V ei = in.sym[idx].re - ci, eq = in.sym[idx].im - cq;
        const V error = ei * ei + eq * eq;
        const V power = in.sym[idx].re * in.sym[idx].re + in.sym[idx].im * in.sym[idx].im;
        mon_err_[p] += error;
        mon_pow_[p] += power;
        ++mon_count_[p];
        if (in.erase[idx]) continue;
        err_[p] += error;
        pow_[p] += power;
        ++count_[p];
      }
    }

    // LLRs
    stage.beat.start = in.start;
    stage.beat.llr.assign(2 * spc * LLR_SLOTS, V(0));
    stage.beat.erase.assign(2 * spc, 0);
    for (int p = 0; p < 2; ++p) {
      for (int lane = 0; lane < spc; ++lane) {
        int idx = p * spc + lane;
        if (in.erase[idx] || force_erase) {
          stage.beat.erase[idx] = 1;
          continue;
        }
        for (int b = 0; b < bits; ++b) {
          stage.beat.llr[idx * LLR_SLOTS + b] = llr(dmp_metric<A>(in.sym[idx].re, bits, b, d), scale_[p]);
          stage.beat.llr[idx * LLR_SLOTS + bits + b] = llr(dmp_metric<A>(in.sym[idx].im, bits, b, d), scale_[p]);
        }
      }
    }
    return stage;
  }

  static V llr(V t, V scale) { return A::lim(A::rnd_sat(t * scale, 14, 32), -LLR_MAX, LLR_MAX); }

  Config config_;
  std::deque<Stage> pipe_;
  V err_[2], pow_[2];
  int count_[2];
  V var_[2], sig_[2], scale_[2];
  V pending_var_[2], pending_sig_[2], pending_scale_[2];
  V out_sig_[2], out_var_[2];
  V mon_err_[2], mon_pow_[2];
  int mon_count_[2];
  V mon_var_[2], mon_sig_[2], pending_mon_var_[2], pending_mon_sig_[2], out_mon_var_[2], out_mon_sig_[2];
  int since_start_;
};

}  // namespace dvk
