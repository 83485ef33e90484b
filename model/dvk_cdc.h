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
constexpr int CDC_OFS_FRAC = 7;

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

// Blind scan, register for register: each trial span gets K builds tagged with its number and is
// scored by the tone readings of the first M bins beats that its banks multiplied.
class CdcScan {
 public:
  struct In {
    bool reset = false;
    bool restart = false;
    int seq_state = 0;
    int cd_mode = 0;
    int cd_span = 0;
    int cd_range = 0;
    bool build_start = false;
    int active_bank = 0;
    bool bin_valid = false;
    int bin_bank = 0;
    bool tone_valid = false;
    int tone = 0;
    int tone_bank = 0;
  };

  CdcScan(int n, int spc) {
    limit_ = 4 * (n - 2 * spc);
    alias_ = (24 * n + 2) / 5;
    reads_ = 3072 / spc;
    const int build_length = n / 4 + 15;
    builds_ = (3 * reads_ + 2 * build_length - 1) / (2 * build_length);
    score_mask_ = (int64_t(1) << (16 + ceil_log2(reads_))) - 1;
  }

  struct Score {
    int tag;
    int span;
    int64_t score;
  };

  // scores of the current or last scan, in the order they were taken
  const std::vector<Score>& scores() const { return scores_; }

  bool own() const { return state_ != IDLE; }
  int span() const { return int(wrap(request_, 12)); }
  bool done() const { return state_ == DONE; }
  bool fail() const { return state_ == FAIL; }
  int state() const { return state_; }

  void clock(const In& in) {
    const bool clear = in.reset || in.restart;
    const bool entry = in.seq_state == ST_SCAN && last_state_ != ST_SCAN && in.cd_mode == 2;
    const bool active = state_ >= RANGE && state_ <= DECIDE;
    const bool running = state_ >= COARSE && state_ <= WAIT_FINE;
    const bool coarse_phase = state_ == COARSE || state_ == WAIT_COARSE;
    const int64_t half = in.cd_range == 0 ? limit_ : 8 * int64_t(in.cd_range);
    const int fine_after = (fine_index_ + 1) & 7;
    const int fine_pick = state_ == FINE_PREP ? 0 : fine_after;
    const int64_t fine_offset = 8 * fine_pick - 32 + (fine_pick >= 4 ? 8 : 0);
    const bool take = in.build_start && issue_valid_;
    const bool trial_end = take && builds_done_ == builds_ - 1;
    const bool retry = entry && retry_armed_ && (retry_reuse_ || retry_seen_);
    const bool decide_win = state_ == DECIDE && !bad_ && best_coarse_ > threshold_ && in.seq_state == ST_SCAN;
    const bool past_eq = in.seq_state >= ST_FO_COARSE && in.seq_state <= ST_LOCKED;
    const bool confirm = state_ == DONE && past_eq && (!reused_ || in.seq_state == ST_LOCKED);
    const int64_t alias_low = best_span_ - alias_;
    const int64_t alias_high = best_span_ + alias_;

    // first bins beat of a trial, and beats that end one
    const bool beat_tagged = in.bin_valid && tag_valid_[in.bin_bank];
    const int beat_tag = tag_[in.bin_bank];
    const bool push = running && beat_tagged && (!started_ || beat_tag != last_tag_);
    const bool beat_other = running && started_ && in.bin_valid && (!beat_tagged || beat_tag != last_tag_);
    const bool short_trial = beat_other && beats_ < reads_;

    // window of the head trial
    const int offset = (read_number_ - queue_[0].start) & 0xFFF;
    const bool in_window = read_valid_ && queue_count_ != 0 && offset < reads_;
    const bool pop = in_window && offset == reads_ - 1;
    const bool misnumbered = in_window && offset == 0 && read_bank_ != queue_[0].bank;
    const int write_index = (queue_count_ - int(pop)) & 7;
    const int64_t acc_next = (acc_sum_ + acc_metric_) & score_mask_;
    const bool score_first = score_tag_ == 0;
    const bool coarse_scored = state_ == WAIT_COARSE && scored_ == coarse_count_;
    const bool fine_scored = state_ == WAIT_FINE && scored_ == ((coarse_count_ + 8) & 63);

    // registers as they stood in this clock
    const CdcScan old = *this;

    // sequence numbers and readings
    bin_seq_ = in.reset ? 0 : (bin_seq_ + int(in.bin_valid)) & 0xFFF;
    if (in.reset) read_seq_ = 0;
    else if (in.restart) read_seq_ = old.bin_seq_;
    else read_seq_ = (read_seq_ + int(in.tone_valid)) & 0xFFF;
    read_valid_ = !clear && in.tone_valid;
    read_metric_ = in.tone;
    read_bank_ = in.tone_bank;
    read_number_ = old.read_seq_;

    // accumulator
    acc_metric_ = old.read_metric_;
    acc_tag_ = old.queue_[0].tag;
    acc_span_ = old.queue_[0].span;
    score_ = acc_next;
    score_tag_ = old.acc_tag_;
    score_span_ = old.acc_span_;
    if (clear || entry) {
      acc_valid_ = acc_last_ = score_valid_ = false;
      acc_sum_ = 0;
    } else {
      acc_valid_ = in_window;
      acc_last_ = pop;
      score_valid_ = old.acc_valid_ && old.acc_last_;
      if (old.acc_valid_) acc_sum_ = old.acc_last_ ? 0 : acc_next;
    }
    if (clear || entry) scored_ = 0;
    else if (old.score_valid_) scored_ = (scored_ + 1) & 63;

    // best and smallest scores
    if (entry) scores_.clear();
    if (old.score_valid_ && running) {
      scores_.push_back({old.score_tag_, int(old.score_span_), old.score_});
      if (score_first || (coarse_phase && old.score_ > old.best_coarse_)) {
        best_coarse_ = old.score_;
        best_coarse_span_ = old.score_span_;
      }
      if (score_first || (coarse_phase && old.score_ < old.min_coarse_)) min_coarse_ = old.score_;
      if (score_first || old.score_ > old.best_) {
        best_ = old.score_;
        best_span_ = old.score_span_;
      }
    }
    threshold_ = (old.min_coarse_ + (old.min_coarse_ >> 3)) & score_mask_;

    // trial queue
    if (clear || entry) {
      queue_count_ = 0;
      started_ = false;
      expect_tag_ = 0;
      bad_ = false;
    } else {
      queue_count_ = (queue_count_ + int(push) - int(pop)) & 7;
      if (push) {
        started_ = true;
        last_tag_ = beat_tag;
        expect_tag_ = (beat_tag + 1) & 63;
      }
      if (push) beats_ = 1;
      else if (in.bin_valid && !beat_other && beats_ != reads_) beats_ = (beats_ + 1) & 0xFFF;
      if ((push && beat_tag != old.expect_tag_) || (push && write_index == 4) || short_trial || misnumbered)
        bad_ = true;
    }
    if (pop)
      for (int i = 0; i < 3; ++i) queue_[i] = old.queue_[i + 1];
    if (push && write_index < 4) queue_[write_index] = {old.bin_seq_, in.bin_bank, beat_tag, old.tag_span_[in.bin_bank]};

    // bank tags
    if (clear || entry) {
      pend_valid_ = done_valid_ = false;
      tag_valid_[0] = tag_valid_[1] = false;
    } else {
      if (in.build_start) {
        done_valid_ = old.pend_valid_;
        pend_valid_ = old.issue_valid_;
      }
      if (old.build_start_d_) tag_valid_[in.active_bank] = old.done_valid_;
    }
    build_start_d_ = in.build_start;
    if (in.build_start) {
      done_tag_ = old.pend_tag_;
      done_span_ = old.pend_span_;
      pend_tag_ = old.issue_tag_;
      pend_span_ = old.request_;
    }
    if (old.build_start_d_) {
      tag_[in.active_bank] = old.done_tag_;
      tag_span_[in.active_bank] = old.done_span_;
    }

    // span for the next entry instead of a sweep: the winner's alias, or a span the equalizer took
    if (decide_win) retry_span_ = alias_low >= old.low_ ? alias_low : alias_high;
    else if (confirm) retry_span_ = old.request_;
    if (clear) reused_ = false;
    else if (entry) reused_ = retry && retry_reuse_;
    if (clear || entry) {
      retry_armed_ = retry_reuse_ = retry_seen_ = false;
    } else {
      if (decide_win) {
        retry_armed_ = alias_low >= old.low_ || alias_high <= old.high_;
        retry_reuse_ = false;
      } else if (confirm) {
        retry_armed_ = retry_reuse_ = true;
      }
      if (old.retry_armed_ && in.seq_state == ST_EQ_CMA) retry_seen_ = true;
    }

    // builds of the current trial
    if (clear || entry || !old.issue_valid_ || trial_end) builds_done_ = 0;
    else if (take) ++builds_done_;

    // sequence
    if (clear) {
      state_ = IDLE;
      issue_valid_ = false;
    } else if (entry) {
      state_ = retry ? DONE : RANGE;
      issue_valid_ = false;
    } else {
      switch (old.state_) {
        case RANGE:
          low_ = wrap(in.cd_span - half, 13);
          high_ = wrap(in.cd_span + half, 13);
          state_ = CLAMP;
          break;
        case CLAMP:
          low_ = clamp(old.low_, -limit_, limit_);
          high_ = clamp(old.high_, -limit_, limit_);
          request_ = low_;
          issue_valid_ = true;
          issue_tag_ = 0;
          state_ = COARSE;
          break;
        case COARSE:
          if (trial_end) {
            issue_tag_ = (old.issue_tag_ + 1) & 63;
            if (old.request_ + 64 > old.high_) {
              issue_valid_ = false;
              coarse_count_ = issue_tag_;
              state_ = WAIT_COARSE;
            } else {
              request_ = old.request_ + 64;
            }
          }
          break;
        case WAIT_COARSE:
          if (coarse_scored) {
            fine_index_ = 0;
            state_ = FINE_PREP;
          }
          break;
        case FINE_PREP:
          state_ = FINE_LOAD;
          break;
        case FINE_LOAD:
          request_ = clamp(old.fine_raw_, old.low_, old.high_);
          issue_valid_ = true;
          state_ = FINE;
          break;
        case FINE:
          if (trial_end) {
            issue_tag_ = (old.issue_tag_ + 1) & 63;
            fine_index_ = fine_after;
            if (old.fine_index_ == 7) {
              issue_valid_ = false;
              state_ = WAIT_FINE;
            } else {
              request_ = clamp(old.fine_raw_, old.low_, old.high_);
            }
          }
          break;
        case WAIT_FINE:
          if (fine_scored) state_ = DECIDE;
          break;
        case DECIDE:
          if (old.bad_ || old.best_coarse_ <= old.threshold_) {
            state_ = FAIL;
          } else {
            request_ = old.best_span_;
            state_ = DONE;
          }
          break;
        default:
          break;
      }
      if (active && in.seq_state != ST_SCAN) {
        issue_valid_ = false;
        state_ = STOP;
      }
    }
    fine_raw_ = wrap(old.best_coarse_span_ + fine_offset, 13);
    if (entry) request_ = retry ? old.retry_span_ : in.cd_span;
    last_state_ = in.reset ? 0 : in.seq_state;
  }

 private:
  enum { IDLE, RANGE, CLAMP, COARSE, WAIT_COARSE, FINE_PREP, FINE_LOAD, FINE, WAIT_FINE, DECIDE, DONE, FAIL, STOP };
  static constexpr int ST_SCAN = 2, ST_EQ_CMA = 4, ST_FO_COARSE = 5, ST_LOCKED = 9;

  struct Trial {
    int start = 0;
    int bank = 0;
    int tag = 0;
    int64_t span = 0;
  };

  static int ceil_log2(int v) {
    int e = 0;
    while ((1 << e) < v) ++e;
    return e;
  }

  static int64_t wrap(int64_t v, int w) {
    const int64_t m = int64_t(1) << w;
    v &= m - 1;
    return v >= m / 2 ? v - m : v;
  }

  int64_t limit_, alias_;
  int reads_, builds_;
  int64_t score_mask_;
  int state_ = IDLE, last_state_ = 0;
  int64_t low_ = 0, high_ = 0, request_ = 0;
  bool issue_valid_ = false;
  int issue_tag_ = 0, coarse_count_ = 0, fine_index_ = 0;
  int64_t fine_raw_ = 0, best_coarse_span_ = 0, best_span_ = 0;
  int builds_done_ = 0;
  bool pend_valid_ = false, done_valid_ = false, build_start_d_ = false;
  int pend_tag_ = 0, done_tag_ = 0;
  int64_t pend_span_ = 0, done_span_ = 0;
  bool tag_valid_[2] = {false, false};
  int tag_[2] = {0, 0};
  int64_t tag_span_[2] = {0, 0};
  int bin_seq_ = 0, read_seq_ = 0;
  int queue_count_ = 0;
  Trial queue_[4];
  bool started_ = false, bad_ = false;
  int beats_ = 0, last_tag_ = 0, expect_tag_ = 0;
  bool read_valid_ = false;
  int read_metric_ = 0, read_bank_ = 0, read_number_ = 0;
  bool acc_valid_ = false, acc_last_ = false;
  int64_t acc_metric_ = 0, acc_sum_ = 0;
  int acc_tag_ = 0;
  int64_t acc_span_ = 0;
  bool score_valid_ = false;
  int64_t score_ = 0;
  int score_tag_ = 0;
  int64_t score_span_ = 0;
  int64_t best_coarse_ = 0, min_coarse_ = 0, best_ = 0, threshold_ = 0;
  int scored_ = 0;
  bool retry_armed_ = false, retry_reuse_ = false, retry_seen_ = false, reused_ = false;
  int64_t retry_span_ = 0;
  std::vector<Score> scores_;
};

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
    bool cd_fail = false;
    int offset = 0;
    bool scan_own = false;
    int scan_span = 0;
    int scan_state = 0;
  };

  explicit Cdc(const Config& config) : config_(config), scan_(config.nfft, config.spc) {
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
    scan_ = CdcScan(n_, config_.spc);
    scan_pending_ = false;
  }

  // acq_restart at the end of the last stepped clock: the beat of that clock is dropped, history
  // refills, a new build starts, the active bank stays and the offset tracker starts over
  void restart() {
    if (scan_pending_) {
      scan_in_.restart = true;
      scan_.clock(scan_in_);
      scan_pending_ = false;
    }
    const int64_t now = clock_ - 1;
    while (!pending_.empty() && pending_.back().clock >= now) pending_.pop_back();
    filled_ = 0;
    suspects_.clear();
    build_clock_ = 0;
    offset_ = 0;
    offset_acc_ = int64_t(1) << (CDC_OFS_FRAC - 1);
    tracker_clear();
    offset_updates_.clear();
  }

  // One clock. The span request follows cfg_cd_span one clock late except when held, and a
  // blind scan owns it from its start on. The scan takes this clock's tone reading through tone().
  Out step(const SampleBeat<V>& in, int cd_mode, int cd_span, int seq_state = 0, int cd_range = 0) {
    const int64_t c = clock_;
    const bool in_reset = build_clock_ < 0;
    Out out;
    if (scan_pending_) scan_.clock(scan_in_);
    scan_pending_ = false;
    const bool scan_own = config_.cdc_en && scan_.own();
    const int span_use = scan_own ? scan_.span() : request_;

    // offset tracker: held in IDLE, block results land 5L + 12 clocks after the beat
    tracking_ = seq_state != 0;
    if (!tracking_) {
      tracker_clear();
      offset_updates_.clear();
    }
    while (!offset_updates_.empty() && offset_updates_.front().first <= c) {
      offset_acc_ = (offset_acc_ + offset_updates_.front().second) & ((int64_t(1) << (16 + CDC_OFS_FRAC)) - 1);
      offset_ = wrap16(offset_acc_ >> CDC_OFS_FRAC);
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
    out.cd_done = config_.cdc_en && active_ >= 0 && bank_span_ == clamp(span_use, -1023, 1023) &&
                  (cd_mode != CDC_SCAN || scan_.done());
    out.cd_fail = config_.cdc_en && scan_.fail();
    out.scan_own = scan_own;
    out.scan_span = scan_.span();
    out.scan_state = scan_.state();

    if (in.valid) accept(in, c);

    // scan inputs of this clock, the bank id being the registered copy of the active bank
    if (config_.cdc_en) {
      scan_in_ = CdcScan::In{};
      scan_in_.reset = in_reset;
      scan_in_.seq_state = seq_state;
      scan_in_.cd_mode = cd_mode;
      scan_in_.cd_span = cd_span;
      scan_in_.cd_range = cd_range;
      scan_in_.build_start = build_clock_ <= 0;
      scan_in_.active_bank = previous_active_ > 0 ? 1 : 0;
      scan_in_.bin_valid = out.bin_valid;
      scan_in_.bin_bank = out.bin_bank;
      scan_pending_ = true;
    }

    // generator: latch at b = 0, the bank changes at the end of b = N/4 + 14
    previous_active_ = active_;
    if (build_clock_ == 0) {
      build_span_ = span_use;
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
    if (!in_reset && cd_mode != CDC_HELD) request_ = cd_span;
    ++clock_;
    return out;
  }

  // tone reading that the TED presents in the clock just stepped
  void tone(bool valid, int metric, int bank) {
    if (!scan_pending_) return;
    scan_in_.tone_valid = valid;
    scan_in_.tone = metric;
    scan_in_.tone_bank = bank;
  }

  int delay() const { return delay_; }
  int offset() const { return offset_; }
  const CdcScan& scan() const { return scan_; }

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
    if (config_.cdc_en && active_ < 0) return;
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
    int64_t u = a - 17408;
    int64_t t = 4096 - (u < 0 ? -u : u);
    int64_t w = t < 0 ? 0 : (d < 0 ? -t : t);
    return floor_shift(m * w + 256, 9);
  }

  void tracker_clear() {
    block_sum_ = 0;
    block_beats_ = 0;
    blocks_ = 0;
  }

  // Shift of a block's sum, in fractional units of the estimate: 8 blocks at L+4, then one more
  // each time the block count doubles, up to L+9 from block 128 on.
  int tracker_shift() const {
    int gear = 4;
    for (int edge = 8; edge <= 128 && blocks_ >= edge; edge *= 2) ++gear;
    return stages_ + gear - CDC_OFS_FRAC;
  }

  // one beat with output: add to the block, and at its end move the estimate
  void track(int64_t c, int64_t error) {
    const int shift = tracker_shift();
    const int64_t limit = int64_t(4096) << CDC_OFS_FRAC;
    if (block_beats_ == 0) block_sum_ = int64_t(1) << (shift - 1);
    block_sum_ += error;
    if (++block_beats_ < 32) return;
    int64_t move = clamp(floor_shift(block_sum_, shift), -limit, limit - 1);
    offset_updates_.push_back({c + 5 * stages_ + 12, move});
    block_beats_ = 0;
    if (blocks_ < 128) ++blocks_;
  }

  Config config_;
  int n_, lanes_, stages_, history_beats_, delay_, build_length_;
  int offset_ = 0;
  int64_t offset_acc_ = 0;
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
  CdcScan scan_;
  CdcScan::In scan_in_;
  bool scan_pending_ = false;
};

}  // namespace dvk
