// Carrier phase recovery: blind phase search, unwrapping, decisions for the equalizer update, pilot-aided mode
#pragma once
#include <array>
#include <cmath>
#include <cstdlib>
#include <deque>
#include <map>
#include <vector>

#include "dvk_arith.h"
#include "dvk_cpr_scale.h"
#include "dvk_foe.h"
#include "dvk_frm.h"
#include "dvk_meq.h"
#include "dvk_ted.h"
#include "dvk_types.h"

namespace dvk {

constexpr int CPR_HALF = 16;
constexpr int CPR_PA_REACH = 319;  // symbols an estimate reaches ahead

// FRM timebase at the CPR's s_tb_* port
struct Timebase {
  int offset[2] = {0, 0};
  bool swap = false;
  int conj = 0;
  int sync = 0;
};

template <class V>
struct DecisionBeat {
  bool valid = false;
  int beat = 0;
  std::vector<Cplx<V>> decision;  // pol * S + lane
  std::vector<Cplx<V>> phasor;
};

template <class A>
class Cpr {
 public:
  using V = typename A::V;

  struct Out {
    SymbolBeat<V> beat;
    int mode = 0;  // 1 for a pilot-aided main beat
    int pa_mode = 0;  // bit p: mode tag of the last valid main beat, one clock late
    std::vector<int> winners;  // blind main beat, pol * P + lane
    bool res_valid = false;
    int res_phase = 0;
    DecisionBeat<V> dec;
    V scale[2] = {0, 0};  // gains of the input multiply in this clock
  };

  explicit Cpr(const Config& config) : config_(config), spc_(config.spc), scale_(config) {
    phases_ = config.qam64_en ? 32 : 16;
    grad_ = std::min(spc_, 16);
    look_ = (CPR_HALF + spc_ - 1) / spc_;
    look_dec_ = (grad_ + 15) / spc_;
    const int lp = floor_log2(uint64_t(spc_));
    const int lb = floor_log2(uint64_t(phases_));
    dec_latency_ = 3 + (lp + 1) / 2 + 1 + (lb + 1) / 2;
    main_latency_ = dec_latency_ + 1 + (lp + 2) / 2 + 4;
    look_pa_ = (CPR_PA_REACH + spc_ - 1) / spc_;
    pa_latency_ = 35 + (lp + 1) / 2;
    sync_beats_ = (640 + spc_ - 1) / spc_ + 2 * look_pa_;
    keep_ = std::max(look_ + look_dec_ + 3, look_pa_ + (320 + spc_ - 1) / spc_ + 4);
    train_[0] = frm_sequence(0x00E, TRAIN_LEN);
    train_[1] = frm_sequence(0x05C, TRAIN_LEN);
    pilot_[0] = frm_sequence(0x1FF, 254);
    pilot_[1] = frm_sequence(0x0AA, 254);
    for (int b = 0; b < phases_; ++b) {
      int address = (((b - phases_ / 2) * 256 / phases_) % 1024 + 1024) % 1024;
      test_.push_back(foe_sincos(address));
    }
    reset();
  }

  void reset() {
    clock_ = 0;
    scale_.reset();
    jump_en_ = jump_next_en_ = false;
    jump_thr_ = jump_next_thr_ = 0;
    restart();
  }

  void restart() {
    scale_.restart();
    staged_ = SymbolBeat<V>{};
    staged_phasor_.clear();
    held_ = SymbolBeat<V>{};
    held_phasor_.clear();
    history_.clear();
    count_ = 0;
    last_winner_[0] = last_winner_[1] = phases_ / 2;
    carry_[0] = carry_[1] = 0;
    applied_[0] = applied_[1] = 0;
    request_ = Slip{};
    unwrap_queue_.clear();
    pending_beats_.clear();
    main_queue_.clear();
    res_queue_.clear();
    dec_queue_.clear();
    pa_queue_.clear();
    blind_ready_.clear();
    sync_run_ = 0;
    fresh_ = false;
    pa_mode_ = 0;
  }

  // MODE.PILOTS, PA_LEN and CPR_CTRL of the clock of the next step(). The control unit changes
  // MODE only in the clock of acq_restart. CPR_CTRL is registered and acts from the clock after.
  void configure(bool pilots, int pa_len, bool wj_en = false, int wj_thr = 6) {
    pilots_ = pilots;
    pa_len_ = pa_len & 15;
    jump_next_en_ = wj_en;
    jump_next_thr_ = wj_thr & 31;
  }

  // s_tb_* of the clock of the last step(), taken by the beat presented two clocks before
  void timebase(const Timebase& tb) {
    if (!fresh_) return;
    fresh_ = false;
    Stored& s = history_.back();
    s.tb = tb;
    sync_run_ = tb.sync == 3 ? sync_run_ + 1 : 0;
    s.sync_run = sync_run_;
    if (pilots_ && s.index - look_pa_ >= 0) pilot_output(s.index - look_pa_, clock_ - 1);
  }

  // A beat presented in clock c is scaled into the product register at the end of c, reaches
  // the input register at the end of c + 1 and is taken in c + 2.
  Out step(const SymbolBeat<V>& in, const std::vector<Cplx<V>>& foe_phasor, int mod, int seq_state) {
    const int64_t c = clock_;
    fresh_ = false;
    if (held_.valid) accept(held_, held_phasor_, mod, c);
    held_ = staged_;
    held_phasor_ = staged_phasor_;
    staged_ = scale_.step(in, mod, seq_state, c);
    staged_phasor_ = foe_phasor;

    // unwrap in its last clock, then the slip turn registered in the clock before
    while (!unwrap_queue_.empty() && unwrap_queue_.front().clock <= c) {
      unwrap(unwrap_queue_.front());
      unwrap_queue_.pop_front();
    }
    if (request_.valid) {
      carry_[request_.pol] = (carry_[request_.pol] + request_.turn) & 3;
      applied_[request_.pol] = (applied_[request_.pol] + request_.turn) & 3;
    }
    request_ = Slip{};

    Out out;
    out.scale[0] = scale_.used(0);
    out.scale[1] = scale_.used(1);
    while (!main_queue_.empty() && main_queue_.front().clock <= c) {
      out.beat = main_queue_.front().beat;
      out.winners = main_queue_.front().winners;
      main_queue_.pop_front();
    }
    while (!pa_queue_.empty() && pa_queue_.front().clock <= c) {
      pa_output(pa_queue_.front(), out);
      pa_queue_.pop_front();
    }
    while (!res_queue_.empty() && res_queue_.front().first <= c) {
      out.res_valid = true;
      out.res_phase = res_queue_.front().second;
      res_queue_.pop_front();
    }
    while (!dec_queue_.empty() && dec_queue_.front().clock <= c) {
      out.dec = dec_queue_.front().dec;
      dec_queue_.pop_front();
    }
    out.pa_mode = pa_mode_;
    if (out.beat.valid) pa_mode_ = out.mode ? 3 : 0;
    jump_en_ = jump_next_en_;
    jump_thr_ = jump_next_thr_;
    ++clock_;
    return out;
  }

  // DMP sig_pow, noise_var and s_tb_swap of the clock of the last step()
  void scale_targets(const V sig_pow[2], const V noise_var[2], bool swap) {
    scale_.targets(sig_pow, noise_var, swap, clock_ - 1);
  }

  // FRM slip request presented in the clock of the last step(), added to the carry at the end of the next
  void request_slip(bool valid, int pol, int turn) {
    request_ = Slip{};
    if (valid) request_ = {true, pol & 1, turn & 3};
  }

 private:
  struct Slip {
    bool valid = false;
    int pol = 0, turn = 0;
  };

  struct Unwrap {
    int64_t clock;
    int64_t index;
    std::vector<int> winners;  // pol * P + lane
  };

  struct Stored {
    SymbolBeat<V> beat;
    std::vector<Cplx<V>> phasor;
    int64_t index;                       // valid beats since reset
    Timebase tb;                         // timebase of the arrival clock
    int64_t sync_run = 0;                // valid beats in a row up to this one with both sync bits
    std::vector<std::vector<int>> dist;  // [pol * P + lane][b]
    std::vector<std::vector<Cplx<int64_t>>> decision;
  };

  struct MainOut {
    int64_t clock;
    SymbolBeat<V> beat;
    int res;
    std::vector<int> winners;
  };

  struct DecOut {
    int64_t clock;
    DecisionBeat<V> dec;
  };

  struct PaOut {
    int64_t clock;
    int64_t index;
    bool pilot;
    bool suspect;
    std::vector<Cplx<V>> sym;
  };

  int effective(int mod) const {
    if (mod == 3) return MOD_QPSK;
    if (mod == MOD_64QAM && !config_.qam64_en) return MOD_16QAM;
    return mod;
  }

  void accept(const SymbolBeat<V>& in, const std::vector<Cplx<V>>& foe_phasor, int mod_in, int64_t c) {
    const int mod = effective(mod_in);
    const int levels = 1 << dim_bits(mod);
    const int d = grid_step(mod);
    const int shift = mod == MOD_64QAM ? 3 : (mod == MOD_16QAM ? 4 : 5);
    Stored s;
    s.beat = in;
    s.phasor = foe_phasor;
    s.index = count_++;
    fresh_ = true;
    s.dist.assign(2 * spc_, std::vector<int>(phases_));
    s.decision.assign(2 * spc_, std::vector<Cplx<int64_t>>(phases_));
    for (int i = 0; i < 2 * spc_; ++i) {
      // the search works on integer words in both builds
      int64_t x = std::llround(A::real(in.sym[i].re)), y = std::llround(A::real(in.sym[i].im));
      for (int b = 0; b < phases_; ++b) {
        int64_t ri = floor_shift(x * test_[b].re + y * test_[b].im, 10);
        int64_t rq = floor_shift(y * test_[b].re - x * test_[b].im, 10);
        int64_t ei, eq, li, lq;
        slice(ri, levels, d, li, ei);
        slice(rq, levels, d, lq, eq);
        int64_t ai = std::min<int64_t>((ei >= 0 ? ei : -ei - 1) >> shift, 7);
        int64_t aq = std::min<int64_t>((eq >= 0 ? eq : -eq - 1) >> shift, 7);
        s.dist[i][b] = int(std::min<int64_t>(ai * ai + aq * aq, 63));
        s.decision[i][b] = {li * d, lq * d};
      }
    }
    history_.push_back(s);
    while (int(history_.size()) > keep_) history_.pop_front();

    const int64_t newest = s.index;
    if (newest - look_dec_ >= 0) decide(newest - look_dec_, c);
    if (newest - look_ >= 0) main_output(newest - look_, c);
  }

  static void slice(int64_t r, int levels, int d, int64_t& level, int64_t& error) {
    int64_t i = (r >= 0 ? r / (2 * d) : -((-r + 2 * d - 1) / (2 * d))) + levels / 2;
    i = clamp(i, 0, levels - 1);
    level = 2 * i - (levels - 1);
    error = r - level * d;
  }

  // the history holds consecutive indices
  const Stored* find(int64_t index) const {
    if (history_.empty()) return nullptr;
    const int64_t k = index - history_.front().index;
    if (k < 0 || k >= int64_t(history_.size())) return nullptr;
    return &history_[size_t(k)];
  }

  // winner of the 33-symbol window centred on lane j of beat m, polarization p
  int winner(int64_t m, int p, int j) const {
    std::vector<int> sum(phases_, 0);
    for (int k = -CPR_HALF; k <= CPR_HALF; ++k) {
      int64_t g = m * spc_ + j + k;
      if (g < 0) continue;
      const Stored* s = find(g / spc_);
      if (!s) continue;
      for (int b = 0; b < phases_; ++b) sum[b] += s->dist[p * spc_ + int(g % spc_)][b];
    }
    int best = 0;
    for (int b = 1; b < phases_; ++b)
      if (sum[b] < sum[best]) best = b;
    return best;
  }

  void decide(int64_t m, int64_t c) {
    const Stored* s = find(m);
    DecisionBeat<V> dec;
    dec.valid = true;
    dec.beat = s->beat.beat;
    dec.decision.resize(2 * grad_);
    dec.phasor.resize(2 * grad_);
    for (int p = 0; p < 2; ++p) {
      for (int j = 0; j < grad_; ++j) {
        int b = winner(m, p, j);
        const auto& dv = s->decision[p * spc_ + j][b];
        dec.decision[p * grad_ + j] = {V(dv.re), V(dv.im)};
        const auto& f = s->phasor[j];
        const auto& t = test_[b];
        dec.phasor[p * grad_ + j] = {A::rnd_sat(f.re * V(t.re) + f.im * V(t.im), 10, 12),
                                     A::rnd_sat(f.im * V(t.re) - f.re * V(t.im), 10, 12)};
      }
    }
    dec_queue_.push_back({c + dec_latency_, dec});
  }

  // winners now, unwrap in its last clock so that a slip turn can reach the carry
  void main_output(int64_t m, int64_t c) {
    Unwrap u;
    u.clock = c + main_latency_ - 5;
    u.index = m;
    u.winners.resize(2 * spc_);
    for (int p = 0; p < 2; ++p)
      for (int j = 0; j < spc_; ++j) u.winners[p * spc_ + j] = winner(m, p, j);
    SymbolBeat<V> beat = find(m)->beat;
    for (int64_t k = m - look_; k <= m + look_; ++k) {
      const Stored* o = k >= 0 ? find(k) : nullptr;
      if (o && o->beat.suspect) beat.suspect = true;
    }
    pending_beats_.push_back(beat);
    unwrap_queue_.push_back(u);
  }

  void unwrap(const Unwrap& u) {
    SymbolBeat<V> beat = pending_beats_.front();
    pending_beats_.pop_front();
    const SymbolBeat<V> source = beat;
    beat.turn = applied_[0] | applied_[1] << 2;
    beat.jump.assign(2 * spc_, 0);
    int res = 0;
    for (int p = 0; p < 2; ++p) {
      for (int j = 0; j < spc_; ++j) {
        int b = u.winners[p * spc_ + j];
        int delta = b - last_winner_[p];
        int step = delta < -phases_ / 2 ? 1 : (delta > phases_ / 2 ? -1 : 0);
        beat.jump[p * spc_ + j] = jump_en_ && std::abs(delta + phases_ * step) >= jump_thr_;
        carry_[p] = (carry_[p] + step + 4) % 4;
        last_winner_[p] = b;
        int q = carry_[p];
        int t = (b + phases_ * q) % (4 * phases_);
        if (p == 0 && j == 0) {
          int64_t phase = (((t - phases_ / 2) % (4 * phases_)) + 4 * phases_) % (4 * phases_);
          res = int(int16_t(uint16_t(phase * 65536 / (4 * phases_))));
        }
        int64_t xi = std::llround(A::real(source.sym[p * spc_ + j].re));
        int64_t xq = std::llround(A::real(source.sym[p * spc_ + j].im));
        int64_t ri = xi, rq = xq;
        for (int r = 0; r < q; ++r) {
          int64_t keep = ri;
          ri = rq;
          rq = -keep;
        }
        const auto& tp = test_[b];
        beat.sym[p * spc_ + j] = {A::rnd_sat(V(ri * tp.re + rq * tp.im), 10, 10),
                                  A::rnd_sat(V(rq * tp.re - ri * tp.im), 10, 10)};
      }
    }
    res_queue_.push_back({u.clock + 5, res});
    if (pilots_)
      blind_ready_[u.index] = beat;
    else
      main_queue_.push_back({u.clock + 5, beat, res, u.winners});
  }

  // Pilot-aided mode. Every beat leaves K_PA beats late; it is pilot-aided when the
  // last G valid beats up to beat m + K_PA all came with both sync bits.
  void pilot_output(int64_t m, int64_t c) {
    const Stored* newest = find(m + look_pa_);
    const Stored* s = find(m);
    PaOut o;
    o.clock = c + pa_latency_;
    o.index = m;
    o.pilot = newest->sync_run >= sync_beats_;
    o.suspect = false;
    if (!o.pilot) {
      pa_queue_.push_back(o);
      return;
    }
    for (int64_t k = m - look_pa_; k <= m + look_pa_; ++k) {
      const Stored* b = k >= 0 ? find(k) : nullptr;
      if (b && b->beat.suspect) o.suspect = true;
    }
    const int len = pa_len_ == 0 ? 1 : pa_len_;
    o.sym.resize(2 * spc_);
    for (int p = 0; p < 2; ++p) {
      for (int j = 0; j < spc_; ++j) {
        const int64_t stream = m * spc_ + j;
        const int pos = position(*s, p, j);
        const int i = pos & 31;
        const int first = pos - i;
        const double theta = slot_angle(s->tb, p, stream - i, first, len);
        const double next = slot_angle(s->tb, p, stream - i + 32, (first + 32) % SF_LEN, len);
        o.sym[p * spc_ + j] = rotate(s->beat.sym[p * spc_ + j], theta, next, i);
      }
    }
    pa_queue_.push_back(o);
  }

  void pa_output(const PaOut& o, Out& out) {
    auto ready = blind_ready_.find(o.index);
    if (ready == blind_ready_.end()) return;
    SymbolBeat<V> beat = ready->second;
    blind_ready_.erase(ready);
    if (o.pilot) {
      beat.sym = o.sym;
      beat.suspect = o.suspect;
      beat.jump.assign(2 * spc_, 0);
    }
    out.beat = beat;
    out.mode = o.pilot ? 1 : 0;
  }

  int position(const Stored& s, int p, int j) const {
    return int(((int64_t(s.beat.beat) * spc_ + j - s.tb.offset[p]) % SF_LEN + SF_LEN) % SF_LEN);
  }

  // y times the conjugate of the expected corner signs, 12 bits signed
  Cplx<V> known(const Timebase& tb, int p, int64_t stream, int pos) const {
    const Stored* s = find(stream >= 0 ? stream / spc_ : -1);
    if (!s) return {V(0), V(0)};
    const int word = p == int(tb.swap) ? 0 : 1;
    const auto& bits = pos < TRAIN_LEN ? train_[word][pos] : pilot_[word][pos / PILOT_GAP - 2];
    const int64_t sign_i = bits[0] ? 1 : -1;
    const int64_t sign_q = (bits[1] ? 1 : -1) * (((tb.conj >> p) & 1) ? -1 : 1);
    const auto& y = s->beat.sym[p * spc_ + int(stream % spc_)];
    const int64_t yi = std::llround(A::real(y.re)), yq = std::llround(A::real(y.im));
    return {V(sign_i * yi + sign_q * yq), V(sign_i * yq - sign_q * yi)};
  }

  // u_k: the pilot, or the training half summed and shifted by 5
  Cplx<V> slot_phasor(const Timebase& tb, int p, int64_t start, int first) const {
    if (first >= TRAIN_LEN) return known(tb, p, start, first);
    Cplx<V> sum{V(0), V(0)};
    for (int i = 0; i < PILOT_GAP; ++i) {
      auto u = known(tb, p, start + i, first + i);
      sum.re += u.re;
      sum.im += u.im;
    }
    return {A::asr(sum.re, 5), A::asr(sum.im, 5)};
  }

  // theta_k in 2^16 per turn from the N slots around slot k, without slot k
  double slot_angle(const Timebase& tb, int p, int64_t start, int first, int len) const {
    const int before = len / 2, after = len - before;
    Cplx<V> v{V(0), V(0)};
    for (int r = -before; r <= after; ++r) {
      if (r == 0) continue;
      auto u = slot_phasor(tb, p, start + PILOT_GAP * r, ((first + PILOT_GAP * r) % SF_LEN + SF_LEN) % SF_LEN);
      v.re += u.re;
      v.im += u.im;
    }
    if (!A::exact) return std::atan2(A::real(v.im), A::real(v.re)) * 65536.0 / (2.0 * M_PI);
    return double(pa_cordic(int64_t(A::real(v.re)), int64_t(A::real(v.im))));
  }

  // vectoring CORDIC of the timing detector, 12 iterations
  static int64_t pa_cordic(int64_t x, int64_t y) {
    int64_t z = 0;
    if (x < 0) {
      x = -x;
      y = -y;
      z = 1 << 15;
    }
    for (int i = 0; i < 12; ++i) {
      const int64_t xs = floor_shift(x, i), ys = floor_shift(y, i);
      if (y >= 0) {
        x += ys;
        y -= xs;
        z += ted_atan(i);
      } else {
        x -= ys;
        y += xs;
        z -= ted_atan(i);
      }
    }
    return z & 0xFFFF;
  }

  // symbol i of the slot, phase interpolated towards the next slot's estimate
  Cplx<V> rotate(const Cplx<V>& x, double theta, double next, int i) const {
    const int64_t xi = std::llround(A::real(x.re)), xq = std::llround(A::real(x.im));
    Cplx<int64_t> t;
    if (A::exact) {
      const int64_t step = int64_t(int16_t(uint16_t(int64_t(next) - int64_t(theta))));
      const int64_t phase = (int64_t(theta) + floor_shift(i * step, 5)) & 0xFFFF;
      t = foe_sincos(int(((phase + 32) >> 6) & 1023));
      return {A::rnd_sat(V(xi * t.re + xq * t.im), 10, 10), A::rnd_sat(V(xq * t.re - xi * t.im), 10, 10)};
    }
    const double step = std::remainder(next - theta, 65536.0);
    const double phase = (theta + i * step / 32.0) * 2.0 * M_PI / 65536.0;
    const double c = 1024.0 * std::cos(phase), sn = 1024.0 * std::sin(phase);
    return {A::rnd_sat(V(xi * c + xq * sn), 10, 10), A::rnd_sat(V(xq * c - xi * sn), 10, 10)};
  }

  Config config_;
  int spc_, phases_, grad_, look_, look_dec_, dec_latency_, main_latency_;
  int look_pa_, pa_latency_, sync_beats_, keep_;
  bool pilots_ = false;
  int pa_len_ = 8;
  bool jump_en_ = false, jump_next_en_ = false;  // CPR_CTRL as registered, and at the ports
  int jump_thr_ = 6, jump_next_thr_ = 6;
  int pa_mode_ = 0;
  CprScale<A> scale_;
  SymbolBeat<V> staged_, held_;
  std::vector<Cplx<V>> staged_phasor_, held_phasor_;
  bool fresh_ = false;  // a beat was taken in the last step() and waits for its timebase
  int64_t sync_run_ = 0;
  std::vector<std::array<int, 2>> train_[2], pilot_[2];
  std::vector<Cplx<int64_t>> test_;
  int64_t clock_ = 0;
  std::deque<Stored> history_;
  int64_t count_ = 0;
  int last_winner_[2], carry_[2];
  int applied_[2] = {0, 0};  // A_p
  Slip request_;
  std::deque<Unwrap> unwrap_queue_;
  std::deque<SymbolBeat<V>> pending_beats_;
  std::deque<MainOut> main_queue_;
  std::deque<std::pair<int64_t, int>> res_queue_;
  std::deque<DecOut> dec_queue_;
  std::deque<PaOut> pa_queue_;
  std::map<int64_t, SymbolBeat<V>> blind_ready_;
};

}  // namespace dvk
