// Timing detector: Godard determinant detector, CORDIC, PI loop filter, NCO and lock
#pragma once
#include <cmath>
#include <deque>
#include <vector>

#include "dvk_arith.h"
#include "dvk_rsm.h"
#include "dvk_types.h"

namespace dvk {

struct BinBeat {
  bool valid = false;
  int bank = 0;
  int offset = 0;                     // Fs / 65536, signed
  std::vector<Cplx<int64_t>> bins;    // pol * N + k
};

inline int64_t ted_atan(int i) { return std::lround(std::atan(std::ldexp(1.0, -i)) * 65536.0 / (2.0 * M_PI)); }

inline int64_t isqrt(uint64_t v) {
  uint64_t r = uint64_t(std::sqrt(double(v)));
  while (r * r > v) --r;
  while ((r + 1) * (r + 1) <= v) ++r;
  return int64_t(r);
}

// tone metric and determinant angle of one bins beat
struct TedDetect {
  int64_t metric = 0;
  int64_t angle = 0;  // 2^16 per turn
};

// The bin set at N=16 holds about one bin of the roll-off band, and the matrix of
// one beat is then close to rank one, so its determinant carries little tone.
// From TIMING on we take the determinant of the sum of the last 16 matrices.
inline int ted_window(int n) { return n <= 16 ? 16 : 1; }

struct TedMatrix {
  Cplx<int64_t> j[2][2] = {};
};

inline TedMatrix ted_matrix(const BinBeat& beat, int n) {
  const int stages = floor_log2(uint64_t(n));
  int64_t h = floor_shift(beat.offset + (int64_t(1) << (15 - stages)), 16 - stages);
  h = clamp(h, -n / 8, n / 8);
  const int w = std::max(2, n / 32);
  Cplx<int64_t> j[2][2] = {};
  for (int d = -w; d <= w; ++d) {
    int a = int(((n / 4 + h + d) % n + n) % n);
    int b = (a + n / 2) % n;
    for (int p = 0; p < 2; ++p) {
      for (int q = 0; q < 2; ++q) {
        const auto& x = beat.bins[p * n + a];
        const auto& y = beat.bins[q * n + b];
        j[p][q].re += x.re * y.re + x.im * y.im;
        j[p][q].im += x.im * y.re - x.re * y.im;
      }
    }
  }
  TedMatrix out;
  for (int p = 0; p < 2; ++p)
    for (int q = 0; q < 2; ++q) out.j[p][q] = j[p][q];
  return out;
}

// metric_shift is 8 for one matrix and 8 + log2(window) for a sum
inline TedDetect ted_finish(TedMatrix matrix, int metric_shift) {
  auto& j = matrix.j;

  // common scale of the eight parts
  uint64_t any = 0;
  for (auto& row : j)
    for (auto& v : row) any |= uint64_t(v.re < 0 ? ~v.re : v.re) | uint64_t(v.im < 0 ? ~v.im : v.im);
  int m = any ? floor_log2(any) : -1;
  int e = m >= 13 ? m - 12 : 0;
  for (auto& row : j)
    for (auto& v : row) v = {floor_shift(v.re, e), floor_shift(v.im, e)};

  int64_t dr = j[0][0].re * j[1][1].re - j[0][0].im * j[1][1].im - (j[0][1].re * j[1][0].re - j[0][1].im * j[1][0].im);
  int64_t di = j[0][0].re * j[1][1].im + j[0][0].im * j[1][1].re - (j[0][1].re * j[1][0].im + j[0][1].im * j[1][0].re);

  // vectoring CORDIC
  int64_t z = 0;
  if (dr < 0) {
    dr = -dr;
    di = -di;
    z = 1 << 15;
  }
  for (int i = 0; i < 12; ++i) {
    int64_t xs = floor_shift(dr, i), ys = floor_shift(di, i);
    if (di >= 0) {
      dr += ys;
      di -= xs;
      z += ted_atan(i);
    } else {
      dr -= ys;
      di += xs;
      z -= ted_atan(i);
    }
  }
  TedDetect out;
  out.angle = z & 0xFFFF;
  out.metric = std::min<int64_t>(65535, (isqrt(uint64_t(std::max<int64_t>(dr, 0))) << e) >> metric_shift);
  return out;
}

inline TedDetect ted_detect(const BinBeat& beat, int n) { return ted_finish(ted_matrix(beat, n), 8); }

constexpr int TED_FREQ_SHIFT = 16;
// In the slow gear a difference of errors beyond an eighth of a turn is taken as a wrap on noise.
constexpr int TED_WRAP_GUARD = 8192;
// The slow gear starts from the mean of i over the errors of the last 2^12 symbols.
constexpr int TED_MEAN_SYMBOLS_LOG2 = 12;

// Fixed start steps of the loop in the order the acquisition attempts take them: 0,
// +1,000 and +500 ppm of the ADC clock (2^-21 sample per sample).
constexpr int64_t TED_START_STEPS[3] = {0, 2097, 1049};
// A loop whose mean |e| over its last 2^12 symbols lies below 7/8 of that of a uniform
// error (2^14) has held the phase, and the next attempt starts from its mean step.
constexpr int64_t TED_HELD_SPREAD = 14336;

class Ted {
 public:
  struct Out {
    TimingWord word;
    bool tone_valid = false;
    int tone = 0;
    int tone_bank = 0;
    bool tim_lock = false;
    bool tim_loss = false;
  };

  explicit Ted(const Config& config) : config_(config) {
    n_ = config.nfft;
    lanes_ = 2 * config.spc;
    l_ = floor_log2(uint64_t(lanes_));
    int w = std::max(2, n_ / 32);
    levels_ = floor_log2(uint64_t(2 * w)) + 1;
    window_ = ted_window(n_);
    window_bits_ = floor_log2(uint64_t(window_));
    extra_ = window_ > 1 ? 2 : 0;
    step_max_ = std::min<int64_t>(32767, (int64_t(1) << 21) / (lanes_ + 2));
    mean_shift_ = TED_MEAN_SYMBOLS_LOG2 + 1 - l_;  // P symbols an error
    reset();
  }

  void reset() {
    clock_ = 0;
    words_.clear();
    previous_state_ = 0;
    loop_updates_.clear();
    metrics_.clear();
    overflow_ = false;
    last_beat_ = LastBeat{};
    restart();
  }

  // gb_overflow of the last stepped clock, cleared from the loop at that clock's end
  void overflow(bool flag) { overflow_ = flag; }

  // acq_restart at the end of the last stepped clock: beats in flight give no error and no
  // metric, their words are still sent, and the beat in the input register carries on
  void restart() {
    const int64_t now = clock_ - 1;
    start_index_ = 0;
    start_step_ = TED_START_STEPS[0];
    was_running_ = false;
    clear_loop();
    mu_ = 0;

    // the moving sum starts again from the beat of the acq_restart clock
    history_.clear();
    const bool keep = last_beat_.clock == now;
    TedDetect again;
    if (keep && window_ > 1) {
      history_.push_back(last_beat_.matrix);
      if (last_beat_.summed) again = ted_finish(last_beat_.matrix, 8 + window_bits_);
    }

    // the word of the bins of the acq_restart clock already carries the cleared NCO
    for (auto& word : words_)
      if (word.first == now + 2) word.second.mu = word.second.step = 0;
    while (!loop_updates_.empty() && loop_updates_.front().source < now) loop_updates_.pop_front();
    for (auto& update : loop_updates_)
      if (update.source == now) {
        if (keep && last_beat_.summed) update.angle = again.angle;
        update.error = wrap16(-update.angle);
      }
    while (!metrics_.empty() && metrics_.front().source < now) metrics_.pop_front();
    for (auto& metric : metrics_)
      if (metric.source == now && keep && last_beat_.summed) metric.metric = int(again.metric);
    lock_ = false;
    lock_count_ = 0;
    lock_out_ = false;
    loss_clock_ = -1;
  }

  Out step(const BinBeat& bins, int seq_state, int tone_thr) {
    const int64_t c = clock_;
    const bool running = seq_state >= 3 && seq_state <= 9;
    const bool into_timing = seq_state == 3 && previous_state_ != 3;
    previous_state_ = seq_state;
    Out out;

    // the filter takes an error, and picks its gear, by seq_state in the error's own clock
    for (auto& update : loop_updates_)
      if (update.clock - 3 == c) {
        update.taken = running;
        update.slow = seq_state >= 8;  // EQ_DD and LOCKED
      }

    // after an overflow the loop restarts from the attempt's start step, and errors up to the
    // overflow clock are dropped
    if (overflow_) {
      for (auto& update : loop_updates_)
        if (update.clock <= c + 2) update.taken = false;
      clear_loop();
      overflow_ = false;
    }

    // The means take an error two clocks after its own clock, before its step reaches a word, so at an
    // attempt end they already hold the errors up to two clocks before it. Take those in flight first.
    if (was_running_ && !running) {
      for (auto& update : loop_updates_)
        if (update.clock <= c + 1 && update.taken) {
          filter(update.error, update.slow);
          update.taken = false;
        }
      next_start();
    }
    was_running_ = running;

    // loop filter updates that reach the word of this clock's bins
    while (!loop_updates_.empty() && loop_updates_.front().clock <= c) {
      if (running && loop_updates_.front().taken) filter(loop_updates_.front().error, loop_updates_.front().slow);
      loop_updates_.pop_front();
    }
    if (!running) {
      clear_loop();
      mu_ = 0;
      lock_ = false;
      lock_count_ = 0;
    }

    if (bins.valid) {
      TimingWord word{true, mu_, step_};
      words_.push_back({c + 2, word});
      advance_nco();
      const TedMatrix matrix = ted_matrix(bins, n_);
      const bool summed = window_ > 1 && running;
      TedDetect det;
      if (window_ > 1) {
        history_.push_back(matrix);
        if (int(history_.size()) > window_) history_.pop_front();
      }
      if (summed) {
        TedMatrix sum;
        for (const auto& past : history_)
          for (int p = 0; p < 2; ++p)
            for (int q = 0; q < 2; ++q) {
              sum.j[p][q].re += past.j[p][q].re;
              sum.j[p][q].im += past.j[p][q].im;
            }
        det = ted_finish(sum, 8 + window_bits_);
      } else {
        det = ted_finish(matrix, 8);
      }
      last_beat_ = LastBeat{c, matrix, summed};
      const int64_t e = wrap16(-det.angle - 2 * (word.mu & 0x7FFF));
      loop_updates_.push_back({c + levels_ + extra_ + 26, e, c, false, false, det.angle});
      metrics_.push_back({c + levels_ + extra_ + 40, int(det.metric), bins.bank, c});
    }

    while (!words_.empty() && words_.front().first <= c) {
      out.word = words_.front().second;
      words_.pop_front();
    }
    while (!metrics_.empty() && metrics_.front().clock <= c) {
      const auto& m = metrics_.front();
      out.tone_valid = true;
      out.tone = m.metric;
      out.tone_bank = m.bank;
      if (running && !into_timing) lock_step(m.metric, tone_thr, c);
      metrics_.pop_front();
    }
    if (into_timing) {
      lock_ = false;
      lock_count_ = 0;
    }
    out.tim_lock = lock_out_;
    out.tim_loss = loss_clock_ == c;
    lock_out_ = lock_;
    ++clock_;
    return out;
  }

 private:
  struct LoopUpdate {
    int64_t clock;
    int64_t error;
    int64_t source;
    bool taken;
    bool slow;
    int64_t angle;
  };

  static int64_t wrap16(int64_t value) {
    value &= 0xFFFF;
    return value >= 32768 ? value - 65536 : value;
  }

  struct Metric {
    int64_t clock;
    int metric;
    int bank;
    int64_t source;
  };

  // From EQ_DD on the phase and frequency gains are a quarter of the TIMING gear's; the
  // frequency gain does not fall with P. The first error of the slow gear after a fast
  // one starts i from its mean, and the slow gear leaves out a difference beyond the guard.
  void filter(int64_t e, bool slow) {
    const int gear = slow ? 2 : 0;
    int64_t d = (e - last_error_) & 0xFFFF;
    if (d >= 32768) d -= 65536;
    if (slow && (d > TED_WRAP_GUARD || d < -TED_WRAP_GUARD)) d = 0;
    last_error_ = e;
    const int64_t base = slow && !last_slow_ ? floor_shift(mean_, mean_shift_) : integ_;
    mean_ += floor_shift(integ_ * (int64_t(1) << mean_shift_) - mean_, floor_log2(uint64_t(mean_count_ + 1)));
    spread_ += floor_shift(std::abs(e) * (int64_t(1) << mean_shift_) - spread_, floor_log2(uint64_t(mean_count_ + 1)));
    mean_count_ = std::min<int64_t>(mean_count_ + 1, int64_t(1) << mean_shift_);
    last_slow_ = slow;
    integ_ = clamp(base + floor_shift(e * 8192, l_ + 13 + gear) + floor_shift(d * 8192, TED_FREQ_SHIFT + gear),
                   -step_max_ * 256, step_max_ * 256);
    step_ = clamp(floor_shift(integ_, 8) + floor_shift(e * 32, l_ + 5 + gear), -step_max_, step_max_);
  }

  void advance_nco() {
    const int64_t unit = int64_t(1) << 15;
    int count = lanes_ + 1;
    for (int j = 0; j <= lanes_; ++j) {
      int64_t q = mu_ + floor_shift(j * step_, 6);
      if (j * unit + q >= lanes_ * unit) {
        count = j;
        break;
      }
    }
    mu_ = mu_ + floor_shift(count * step_, 6) + (count - lanes_) * unit;
  }

  // At an attempt end a loop that ran fewer than 2^A errors since its last clear is
  // tried again from the same step. A loop that held the phase hands its mean step to the
  // next attempt, and any other takes the next fixed step.
  void next_start() {
    if (mean_count_ < (int64_t(1) << mean_shift_)) return;
    if (spread_ < TED_HELD_SPREAD * (int64_t(1) << mean_shift_)) {
      start_step_ = clamp(floor_shift(mean_, mean_shift_ + 8), 0, TED_START_STEPS[1]);
    } else {
      start_index_ = (start_index_ + 1) % 3;
      start_step_ = TED_START_STEPS[start_index_];
    }
  }

  void clear_loop() {
    integ_ = start_step_ * 256;
    step_ = start_step_;
    last_error_ = 0;
    mean_ = integ_ * (int64_t(1) << mean_shift_);
    mean_count_ = 0;
    spread_ = 0;
    last_slow_ = false;
  }

  void lock_step(int metric, int threshold, int64_t c) {
    if (!lock_) {
      lock_count_ = metric > threshold ? lock_count_ + 1 : 0;
      if (lock_count_ >= 64) {
        lock_ = true;
        lock_count_ = 0;
      }
    } else {
      lock_count_ = metric <= threshold ? lock_count_ + 1 : 0;
      if (lock_count_ >= 64) {
        lock_ = false;
        lock_count_ = 0;
        loss_clock_ = c + 1;
      }
    }
  }

  struct LastBeat {
    int64_t clock = -1;
    TedMatrix matrix;
    bool summed = false;
  };

  Config config_;
  int n_, lanes_, l_, levels_, window_, window_bits_, extra_;
  int start_index_ = 0;
  int64_t start_step_ = 0;
  bool was_running_ = false;
  std::deque<TedMatrix> history_;
  LastBeat last_beat_;
  int64_t step_max_;
  int64_t clock_ = 0;
  int64_t integ_ = 0, step_ = 0, mu_ = 0, last_error_ = 0;
  int mean_shift_ = 0;
  int64_t mean_ = 0, mean_count_ = 0, spread_ = 0;
  bool last_slow_ = false;
  std::deque<std::pair<int64_t, TimingWord>> words_;
  std::deque<LoopUpdate> loop_updates_;
  std::deque<Metric> metrics_;
  bool lock_ = false, lock_out_ = false;
  int lock_count_ = 0;
  int64_t loss_clock_ = -1;
  int previous_state_ = 0;
  bool overflow_ = false;
};

}  // namespace dvk
