// Dispersion compensator: overlap-save FFT, bank multiply, IFFT and coefficient generator
#pragma once
#include <cmath>
#include <deque>
#include <vector>

#include "dvk_arith.h"
#include "dvk_types.h"

namespace dvk {

constexpr int CDC_MANUAL = 0;
constexpr int CDC_HELD = 1;
constexpr int CDC_SCAN = 2;
constexpr int CDC_BAND_EDGE = 19661;
constexpr int CDC_WORD = 15;

inline int cdc_twiddle(int index, bool imag) {
  double angle = 2.0 * M_PI * index / 256.0;
  return int(std::lround(imag ? -16384.0 * std::sin(angle) : 16384.0 * std::cos(angle)));
}

inline int cdc_cos_table(int index) { return int(std::lround(16384.0 * std::cos(2.0 * M_PI * index / 4096.0))); }

// Radix-2 DIF pipeline, natural order in and out, scaled by 2^-floor(L/2).
template <class A>
std::vector<Cplx<typename A::V>> cdc_fft(std::vector<Cplx<typename A::V>> x, bool inverse) {
  using V = typename A::V;
  const int n = int(x.size());
  const int stages = floor_log2(uint64_t(n));
  for (int s = 0; s < stages; ++s) {
    const int h = n >> (s + 1);
    const int sigma = s & 1;
    for (int i = 0; i < n; ++i) {
      if (i & h) continue;
      int m = (i % h) << s;
      V wr, wi;
      if (A::exact) {
        wr = cdc_twiddle(m * 256 / n, false);
        wi = cdc_twiddle(m * 256 / n, true);
      } else {
        wr = V(16384.0 * std::cos(2.0 * M_PI * m / n));
        wi = V(-16384.0 * std::sin(2.0 * M_PI * m / n));
      }
      if (inverse) wi = -wi;
      Cplx<V> a = x[i], b = x[i + h];
      V dr = a.re - b.re, di = a.im - b.im;
      x[i] = {A::rnd_sat(a.re + b.re, sigma, CDC_WORD), A::rnd_sat(a.im + b.im, sigma, CDC_WORD)};
      x[i + h] = {A::rnd_sat(dr * wr - di * wi, 14 + sigma, CDC_WORD),
                  A::rnd_sat(dr * wi + di * wr, 14 + sigma, CDC_WORD)};
    }
  }
  std::vector<Cplx<V>> out(n);
  for (int i = 0; i < n; ++i) {
    int r = 0;
    for (int b = 0; b < stages; ++b)
      if (i & (1 << b)) r |= 1 << (stages - 1 - b);
    out[r] = x[i];
  }
  return out;
}

// One bank coefficient, 16384 as 1.0, from the span request (1/8 symbol) and offset estimate.
template <class A>
Cplx<typename A::V> cdc_coefficient(int k, int n, int spc, int span, int offset) {
  using V = typename A::V;
  const int stages = floor_log2(uint64_t(n));
  const int delay = (n - 2 * spc) / 2;
  int64_t s = clamp(span, -1023, 1023);
  int64_t kappa = k < n / 2 ? k : k - n;
  int64_t d = (kappa * (int64_t(1) << (16 - stages)) - offset) & 0xFFFF;
  if (d >= 32768) d -= 65536;
  int64_t e = (int64_t(k) * (n - delay)) % n;
  int64_t a = d < 0 ? -d : d;
  int64_t m1 = a, m2 = a;
  if (a > CDC_BAND_EDGE) {
    m1 = CDC_BAND_EDGE;
    m2 = 2 * a - CDC_BAND_EDGE;
  }
  if (!A::exact) {
    double scale = double(s) * 27307.0 / 1024.0;
    double q = double(m1) * double(m2) / 32768.0;
    double theta = double(e) * std::ldexp(1.0, 24 - stages) - scale * q;
    double angle = 2.0 * M_PI * theta / 16777216.0;
    return {V(16384.0 * std::cos(angle)), V(16384.0 * std::sin(angle))};
  }
  int64_t scale = floor_shift(s * 27307 + 512, 10);
  int64_t q = m1 * m2;
  int64_t qr = (q + (int64_t(1) << 14)) >> 15;
  int64_t product = scale * qr;
  int64_t theta = (e * (int64_t(1) << (24 - stages)) - product) & 0xFFFFFF;
  int64_t index = (((theta >> 11) + 1) >> 1) & 0xFFF;
  int u = int(index >> 10), r = int(index & 1023);
  int64_t t = cdc_cos_table(r), tc = cdc_cos_table(1024 - r);
  switch (u) {
    case 0: return {V(t), V(tc)};
    case 1: return {V(-tc), V(t)};
    case 2: return {V(-t), V(-tc)};
    default: return {V(tc), V(-t)};
  }
}

template <class A>
class Cdc {
 public:
  using V = typename A::V;

  struct Out {
    SampleBeat<V> beat;
    bool bin_valid = false;
    int bin_bank = 0;
    std::vector<Cplx<V>> bins;
    int cd_est = 0;
    bool cd_done = false;
    int offset = 0;
  };

  explicit Cdc(const Config& config) : config_(config) {
    n_ = config.nfft;
    lanes_ = 2 * config.spc;
    stages_ = floor_log2(uint64_t(n_));
    history_beats_ = n_ / lanes_ - 1;
    delay_ = (n_ - lanes_) / 2;
    build_length_ = n_ / 4 + 15;
    reset();
  }

  void reset() {
    clock_ = 0;
    request_ = 0;
    active_ = previous_active_ = -1;
    bank_span_ = 0;
    restart();
    build_clock_ = -1;
    pending_.clear();
    out_queue_.clear();
    bin_queue_.clear();
    frames_[0].assign(n_, Cplx<V>{});
    frames_[1].assign(n_, Cplx<V>{});
  }

  // acq_restart at the end of the last stepped clock: the beat of that clock is dropped, history
  // refills, a new build starts, the active bank stays and the offset tracker starts over
  void restart() {
    const int64_t now = clock_ - 1;
    while (!pending_.empty() && pending_.back().clock >= now) pending_.pop_back();
    filled_ = 0;
    suspects_.clear();
    build_clock_ = 0;
    offset_ = 0;
    tracker_clear();
    offset_updates_.clear();
  }

  // One clock. The span request follows cfg_cd_span one clock late except when held.
  Out step(const SampleBeat<V>& in, int cd_mode, int cd_span, int seq_state = 0) {
    const int64_t c = clock_;
    Out out;

    // offset tracker: held in IDLE, block results land 5L + 10 clocks after the beat
    tracking_ = seq_state != 0;
    if (!tracking_) {
      tracker_clear();
      offset_updates_.clear();
    }
    while (!offset_updates_.empty() && offset_updates_.front().first <= c) {
      offset_ = wrap16(offset_ + offset_updates_.front().second);
      offset_updates_.pop_front();
    }
    out.offset = offset_;

    // FFT outputs of this clock meet the bank of the clock before
    while (!pending_.empty() && pending_.front().clock + 4 * stages_ + 1 == c) {
      transform(pending_.front(), previous_active_);
      pending_.pop_front();
    }
    while (!bin_queue_.empty() && bin_queue_.front().first <= c) {
      out.bin_valid = true;
      out.bin_bank = bin_queue_.front().second.bank;
      out.bins = bin_queue_.front().second.bins;
      bin_queue_.pop_front();
    }
    while (!out_queue_.empty() && out_queue_.front().first <= c) {
      out.beat = out_queue_.front().second;
      out_queue_.pop_front();
    }
    out.cd_est = config_.cdc_en && active_ >= 0 ? bank_span_ : 0;
    out.cd_done = config_.cdc_en && active_ >= 0 && bank_span_ == clamp(request_, -1023, 1023);

    if (in.valid) accept(in, c);

    // generator: latch at b = 0, the bank changes at the end of b = N/4 + 14
    previous_active_ = active_;
    if (build_clock_ == 0) {
      build_span_ = request_;
      build_offset_ = offset_;
    }
    if (build_clock_ == build_length_ - 1) {
      // the first build after reset fills bank 1, a restart keeps writing the inactive bank
      const int id = next_bank_;
      bank_[id].resize(n_);
      for (int k = 0; k < n_; ++k)
        bank_[id][k] = cdc_coefficient<A>(k, n_, config_.spc, build_span_, build_offset_);
      active_ = id;
      bank_span_ = int(clamp(build_span_, -1023, 1023));
      next_bank_ = 1 - id;
      build_clock_ = 0;
    } else {
      ++build_clock_;
    }
    if (cd_mode != CDC_HELD) request_ = cd_span;
    ++clock_;
    return out;
  }

  int delay() const { return delay_; }
  int offset() const { return offset_; }

 private:
  struct Bins {
    int bank;
    std::vector<Cplx<V>> bins;
  };

  struct Pending {
    int64_t clock;
    bool suspect;
    std::vector<Cplx<V>> frame[2];
  };

  void accept(const SampleBeat<V>& in, int64_t c) {
    suspects_.push_back(in.suspect);
    while (int(suspects_.size()) > history_beats_ + 1) suspects_.pop_front();
    for (int p = 0; p < 2; ++p) {
      auto& frame = frames_[p];
      frame.erase(frame.begin(), frame.begin() + lanes_);
      for (int l = 0; l < lanes_; ++l) frame.push_back(in.smp[p * lanes_ + l]);
    }
    if (filled_ < history_beats_) {
      ++filled_;
      return;
    }
    Pending beat{c, false, {frames_[0], frames_[1]}};
    for (bool s : suspects_) beat.suspect = beat.suspect || s;
    pending_.push_back(beat);
  }

  void transform(const Pending& pending, int id) {
    if (config_.cdc_en && id < 0) return;
    const int64_t c = pending.clock;
    SampleBeat<V> beat;
    beat.valid = true;
    beat.suspect = pending.suspect;
    beat.smp.resize(2 * lanes_);
    Bins bins{config_.cdc_en ? id : 0, std::vector<Cplx<V>>(2 * n_)};
    int64_t edge_error = 0;
    const int out_shift = 3 + (stages_ & 1);
    for (int p = 0; p < 2; ++p) {
      const auto& frame = pending.frame[p];
      std::vector<Cplx<V>> x(n_);
      for (int i = 0; i < n_; ++i) x[i] = {frame[i].re * 8, frame[i].im * 8};
      auto spectrum = cdc_fft<A>(x, false);
      for (int k = 0; k < n_; ++k) edge_error += edge_term(k, spectrum[k]);
      if (!config_.cdc_en) {
        for (int k = 0; k < n_; ++k)
          bins.bins[p * n_ + k] = {A::rnd_sat(spectrum[k].re, 3, 12), A::rnd_sat(spectrum[k].im, 3, 12)};
        for (int l = 0; l < lanes_; ++l) beat.smp[p * lanes_ + l] = frame[delay_ + l];
        continue;
      }
      const auto& coef = bank_[id];
      std::vector<Cplx<V>> product(n_);
      for (int k = 0; k < n_; ++k) {
        V yr = spectrum[k].re * coef[k].re - spectrum[k].im * coef[k].im;
        V yi = spectrum[k].re * coef[k].im + spectrum[k].im * coef[k].re;
        product[k] = {A::rnd_sat(yr, 14, CDC_WORD), A::rnd_sat(yi, 14, CDC_WORD)};
        bins.bins[p * n_ + k] = {A::rnd_sat(yr, 17, 12), A::rnd_sat(yi, 17, 12)};
      }
      auto time = cdc_fft<A>(product, true);
      for (int l = 0; l < lanes_; ++l) {
        const auto& v = time[n_ - lanes_ + l];
        beat.smp[p * lanes_ + l] = {A::rnd_sat(v.re, out_shift, 10), A::rnd_sat(v.im, out_shift, 10)};
      }
    }
    if (tracking_) track(c, edge_error);
    bin_queue_.push_back({c + 4 * stages_ + 4, bins});
    out_queue_.push_back({c + 8 * stages_ + 5, beat});
  }

  static int wrap16(int64_t v) {
    v &= 0xFFFF;
    return int(v >= 32768 ? v - 65536 : v);
  }

  // band-edge weight of one FFT output bin against the current estimate
  int64_t edge_term(int k, const Cplx<V>& bin) const {
    int64_t kappa = k < n_ / 2 ? k : k - n_;
    int64_t d = wrap16(kappa * (int64_t(1) << (16 - stages_)) - offset_);
    int64_t re = std::llround(A::real(bin.re)), im = std::llround(A::real(bin.im));
    int64_t m = ((re < 0 ? -re : re) + (im < 0 ? -im : im)) >> 1;
    int64_t a = d < 0 ? -d : d;
    int64_t u = a - 16384;
    int64_t t = 4096 - (u < 0 ? -u : u);
    int64_t w = t < 0 ? 0 : (d < 0 ? -t : t);
    return floor_shift(m * w, 9);
  }

  void tracker_clear() {
    block_sum_ = 0;
    block_beats_ = 0;
    blocks_ = 0;
  }

  // one beat with output: add to the block, and at its end move the estimate
  void track(int64_t c, int64_t error) {
    const int shift = stages_ + (blocks_ < 16 ? 5 : (blocks_ < 32 ? 7 : 9));
    if (block_beats_ == 0) block_sum_ = int64_t(1) << (shift - 1);
    block_sum_ += error;
    if (++block_beats_ < 32) return;
    int64_t move = clamp(floor_shift(block_sum_, shift), -4096, 4095);
    offset_updates_.push_back({c + 5 * stages_ + 10, move});
    block_beats_ = 0;
    if (blocks_ < 32) ++blocks_;
  }

  Config config_;
  int n_, lanes_, stages_, history_beats_, delay_, build_length_;
  int offset_ = 0;
  int build_offset_ = 0;
  bool tracking_ = false;
  int64_t block_sum_ = 0;
  int block_beats_ = 0;
  int blocks_ = 0;
  std::deque<std::pair<int64_t, int64_t>> offset_updates_;
  int64_t clock_ = 0;
  int request_ = 0;
  int next_bank_ = 1;
  int active_ = -1, previous_active_ = -1;
  int bank_span_ = 0;
  int build_clock_ = 0;
  int build_span_ = 0;
  std::vector<Cplx<V>> bank_[2];
  int filled_ = 0;
  std::deque<bool> suspects_;
  std::vector<Cplx<V>> frames_[2];
  std::deque<Pending> pending_;
  std::deque<std::pair<int64_t, SampleBeat<V>>> out_queue_;
  std::deque<std::pair<int64_t, Bins>> bin_queue_;
};

}  // namespace dvk
