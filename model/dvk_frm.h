// Frame sync: quadrant correlator, per-output sync state machines, aligned output stage
#pragma once
#include <array>
#include <cstdlib>
#include <deque>
#include <vector>

#include "dvk_arith.h"
#include "dvk_meq.h"
#include "dvk_types.h"

namespace dvk {

constexpr int FRM_LATENCY = 11;
constexpr int FRM_FSM = 7;
constexpr int FRM_STATUS = 9;
constexpr int FRM_HIT_STEPS = 48;
constexpr int FRM_HIT_ROT = 33;
constexpr int FRM_MISSES = 3;

// 9-bit LFSR sequence, (I bit, Q bit) per symbol, 1 gives +A
inline std::vector<std::array<int, 2>> frm_sequence(int seed, int count) {
  std::vector<std::array<int, 2>> out(count);
  int state = seed;
  for (int n = 0; n < 2 * count; ++n) {
    int bit = ((state >> 8) ^ (state >> 4)) & 1;
    state = ((state << 1) | bit) & 0x1FF;
    out[n / 2][n % 2] = bit;
  }
  return out;
}

inline int frm_quadrant(int64_t re, int64_t im) {
  int si = re < 0, sq = im < 0;
  return 2 * sq + (si ^ sq);
}

template <class V>
struct FrameOut {
  FrameBeat<V> beat;
  int offset[2] = {0, 0};
  bool swap = false;
  int conj = 0;
  int sync_bits = 0;
  bool fcorr_valid = false;
  bool fcorr_sign = false;
  bool frm_sync = false;
  bool frm_loss = false;
  bool frm_degen = false;
};

template <class A>
class Frm {
 public:
  using V = typename A::V;

  explicit Frm(const Config& config) : config_(config), spc_(config.spc) {
    train_[0] = frm_sequence(0x00E, TRAIN_LEN);
    train_[1] = frm_sequence(0x05C, TRAIN_LEN);
    pilot_[0] = frm_sequence(0x1FF, 254);
    pilot_[1] = frm_sequence(0x0AA, 254);
    for (int w = 0; w < 2; ++w)
      for (int n = 0; n < TRAIN_LEN; ++n) word_q_[w][n] = frm_quadrant(train_[w][n][0] ? 1 : -1, train_[w][n][1] ? 1 : -1);
    warmup_ = (63 + spc_ - 1) / spc_;
    depth_ = (8 + spc_ - 1) / spc_ + 2;
    reset();
  }

  void reset() {
    clock_ = 0;
    restart();
    queue_.clear();
    outputs_.clear();
    statuses_.clear();
    line_.clear();
    status_ = Status{};
  }

  void restart() {
    for (auto& f : fsm_) f = Fsm{};
    for (auto& w : window_) w.clear();
    seen_ = 0;
    holdoff_ = 0;
  }

  FrameOut<V> step(const SymbolBeat<V>& in, int mode, int seq_state) {
    const int64_t c = clock_;
    const bool running = seq_state == 7 || seq_state == 8 || seq_state == 9;
    if (!running) {
      for (auto& f : fsm_) f = Fsm{};
      holdoff_ = 0;
    }

    // correlator and state machines at the end of clock t + 7, output stage right after
    while (!queue_.empty() && queue_.front().clock + FRM_FSM == c) {
      process(queue_.front(), running, c);
      queue_.pop_front();
    }
    if (in.valid) queue_.push_back({c, in, mode});

    FrameOut<V> out;
    while (!statuses_.empty() && statuses_.front().first <= c) {
      status_ = statuses_.front().second;
      statuses_.pop_front();
    }
    out.offset[0] = status_.offset[0];
    out.offset[1] = status_.offset[1];
    out.swap = status_.swap;
    out.conj = status_.conj;
    out.sync_bits = status_.sync_bits;
    out.frm_sync = status_.sync;
    out.frm_degen = status_.degen;
    out.frm_loss = status_.loss_clock == c;
    out.fcorr_valid = status_.fcorr_clock == c;
    out.fcorr_sign = status_.fcorr_sign;
    while (!outputs_.empty() && outputs_.front().first <= c) {
      out.beat = outputs_.front().second;
      outputs_.pop_front();
    }
    ++clock_;
    return out;
  }

 private:
  enum { SEARCH, VERIFY, SYNC };

  struct Fsm {
    int state = SEARCH;
    int offset = 0, hyp = 0, rot = 0, misses = 0;
  };

  struct Input {
    int64_t clock;
    SymbolBeat<V> beat;
    int mode;  // 0 blind, 1 pilot-aided
  };

  struct Hit {
    bool hit = false;
    int lane = 0, hyp = 0, rot = 0;
    bool ramp = false;
    int ramp_bin = 1;
  };

  struct Status {
    int offset[2] = {0, 0};
    bool swap = false;
    int conj = 0;
    int sync_bits = 0;
    bool sync = false;
    bool degen = false;
    int64_t loss_clock = -1;
    int64_t fcorr_clock = -1;
    bool fcorr_sign = false;
  };

  // first hit and first ramp of one CPR output in one beat
  Hit correlate(int p, const SymbolBeat<V>& beat) {
    auto& window = window_[p];
    for (int lane = 0; lane < spc_; ++lane) {
      const auto& s = beat.sym[p * spc_ + lane];
      window.push_back(frm_quadrant(int64_t(s.re), int64_t(s.im)));
    }
    while (int(window.size()) > 63 + spc_) window.pop_front();
    Hit result;
    if (int(window.size()) < 64) return result;
    const int first = int(window.size()) - spc_;
    for (int lane = 0; lane < spc_; ++lane) {
      const int end = first + lane;
      if (end < 63) continue;
      for (int h = 0; h < 4; ++h) {
        const int w = h / 2;
        const int sign = (h & 1) ? -1 : 1;
        int bins[4] = {0, 0, 0, 0};
        int low = 0, high = 0;
        for (int n = 0; n < 64; ++n) {
          int wn = window[end - 63 + n];
          // expected quadrant, 3 - Q for a conjugated word
          int expected_q = (h & 1) ? 3 - word_q_[w][n] : word_q_[w][n];
          int error = ((wn - expected_q) % 4 + 4) % 4;
          low += error & 1;
          high += (error >> 1) & 1;
          if (n == 0) continue;
          int d = ((wn - window[end - 64 + n]) % 4 + 4) % 4;
          int expected = ((sign * (word_q_[w][n] - word_q_[w][n - 1])) % 4 + 8) % 4;
          bins[((d - expected) % 4 + 4) % 4]++;
        }
        int rot = (high >= FRM_HIT_ROT ? 2 : 0) | (low >= FRM_HIT_ROT ? 1 : 0);
        if (!result.hit && bins[0] >= FRM_HIT_STEPS) {
          result.hit = true;
          result.lane = lane;
          result.hyp = h;
          result.rot = rot;
        }
        if (!result.ramp && (bins[1] >= FRM_HIT_STEPS || bins[3] >= FRM_HIT_STEPS)) {
          result.ramp = true;
          result.ramp_bin = bins[1] >= FRM_HIT_STEPS ? 1 : 3;
        }
      }
    }
    return result;
  }

  void process(const Input& input, bool running, int64_t c) {
    const SymbolBeat<V>& beat = input.beat;
    const int beats = SF_LEN / spc_;
    Hit hits[2] = {correlate(0, beat), correlate(1, beat)};
    const bool warm = seen_ >= warmup_;
    ++seen_;

    const Status before = derive();
    const Fsm fsm_before[2] = {fsm_[0], fsm_[1]};
    bool was_sync = before.sync;
    bool lost = false;
    if (running && warm) {
      for (int p = 0; p < 2; ++p) {
        Fsm& f = fsm_[p];
        const Hit& hit = hits[p];
        int offset = int(((int64_t(beat.beat) * spc_ + hit.lane - 63) % SF_LEN + SF_LEN) % SF_LEN);
        bool expected = beat.beat == ((f.offset + 63) % SF_LEN) / spc_;
        bool match = hit.hit && offset == f.offset && hit.hyp == f.hyp;
        switch (f.state) {
          case SEARCH:
            if (hit.hit) f = Fsm{VERIFY, offset, hit.hyp, hit.rot, 0};
            break;
          case VERIFY:
            if (match) {
              f.state = SYNC;
              f.rot = hit.rot;
              f.misses = 0;
            } else if (hit.hit) {
              f = Fsm{VERIFY, offset, hit.hyp, hit.rot, 0};
            } else if (expected) {
              f = Fsm{};
            }
            break;
          default:
            if (expected && match) {
              f.rot = hit.rot;
              f.misses = 0;
            } else if (expected) {
              if (++f.misses >= FRM_MISSES) {
                lost = true;
                f = Fsm{};
              }
            }
            break;
        }
      }
    }

    // frequency correction request, output 0 first
    bool fcorr = false, fcorr_sign = false;
    if (holdoff_ > 0) {
      --holdoff_;
    } else if (running && warm) {
      for (int p = 0; p < 2 && !fcorr; ++p) {
        if (hits[p].ramp) {
          fcorr = true;
          fcorr_sign = hits[p].ramp_bin == 3;
        }
      }
      if (fcorr) holdoff_ = beats;
    }

    // registered status one clock after the state machines
    Status next = derive();
    next.loss_clock = (lost && was_sync) ? c + 2 : -1;
    next.fcorr_clock = fcorr ? c + 2 : -1;
    next.fcorr_sign = fcorr_sign;
    statuses_.push_back({c + 2, next});

    // the output stage reads registers that hold the state left by the earlier beats
    line_.push_back(input);
    while (int(line_.size()) > depth_) line_.pop_front();
    outputs_.push_back({input.clock + FRM_LATENCY, align(before, fsm_before)});
  }

  Status derive() const {
    Status s;
    int word[2], out_search[2];
    for (int p = 0; p < 2; ++p) {
      word[p] = fsm_[p].hyp / 2;
      out_search[p] = fsm_[p].state == SEARCH;
      s.offset[p] = fsm_[p].offset;
      if (fsm_[p].hyp & 1) s.conj |= 1 << p;
    }
    s.swap = (!out_search[0] && word[0] == 1) || (out_search[0] && !out_search[1] && word[1] == 0);
    for (int p = 0; p < 2; ++p) {
      int want = (p == int(s.swap)) ? 0 : 1;
      if (fsm_[p].state == SYNC && word[p] == want) s.sync_bits |= 1 << p;
    }
    s.degen = !out_search[0] && !out_search[1] && word[0] == word[1];
    int distance = std::abs(fsm_[0].offset - fsm_[1].offset);
    distance = std::min(distance, SF_LEN - distance);
    s.sync = fsm_[0].state == SYNC && fsm_[1].state == SYNC && word[0] != word[1] && distance <= 8;
    return s;
  }

  const Input* find(int number) const {
    for (auto it = line_.rbegin(); it != line_.rend(); ++it)
      if (it->beat.beat == number) return &*it;
    return nullptr;
  }

  FrameBeat<V> align(const Status& status, const Fsm* fsm) {
    const int beats = SF_LEN / spc_;
    const Input& newest = line_.back();
    FrameBeat<V> out;
    out.valid = true;
    out.sym.assign(2 * spc_, Cplx<V>{});
    out.erase.assign(2 * spc_, 1);
    out.known.assign(2 * spc_, 0);
    out.ref.assign(2 * spc_, 0);

    if (!status.sync) {
      // previous valid input beat unchanged
      if (line_.size() >= 2) {
        const Input& previous = line_[line_.size() - 2];
        for (int i = 0; i < 2 * spc_; ++i) out.sym[i] = previous.beat.sym[i];
      }
      return out;
    }

    int whole[2], rest[2];
    for (int p = 0; p < 2; ++p) {
      whole[p] = fsm[p].offset / spc_;
      rest[p] = fsm[p].offset % spc_;
    }
    // the later of the two beat offsets, circularly
    int late = whole[0];
    int diff = ((whole[1] - whole[0]) % beats + beats) % beats;
    if (diff != 0 && diff < beats / 2) late = whole[1];
    const int m = ((newest.beat.beat - 1 - late) % beats + beats) % beats;
    out.start = m == 0;

    for (int o = 0; o < 2; ++o) {
      const int p = o == 0 ? int(status.swap) : 1 - int(status.swap);
      const Fsm& f = fsm[p];
      const Input* first = find((m + whole[p]) % beats);
      const Input* second = find((m + whole[p] + 1) % beats);
      for (int j = 0; j < spc_; ++j) {
        const int source_lane = j < spc_ - rest[p] ? rest[p] + j : j - (spc_ - rest[p]);
        const Input* source = j < spc_ - rest[p] ? first : second;
        const int idx = o * spc_ + j;
        const int pos = m * spc_ + j;
        if (pos < TRAIN_LEN || pos % PILOT_GAP == 0) {
          const auto& bits = pos < TRAIN_LEN ? train_[o][pos] : pilot_[o][pos / PILOT_GAP - 2];
          out.known[idx] = 1;
          out.ref[idx] = uint8_t((bits[0] ? 0 : 1) | (bits[1] ? 0 : 2));
        }
        if (!source) continue;
        Cplx<V> s = source->beat.sym[p * spc_ + source_lane];
        if (source->mode == 0)
          for (int r = 0; r < f.rot; ++r) s = {s.im, A::sat(-s.re, 10)};
        if (f.hyp & 1) s.im = A::sat(-s.im, 10);
        out.sym[idx] = s;
        out.erase[idx] = source->beat.suspect ? 1 : 0;
      }
    }
    return out;
  }

  Config config_;
  int spc_, warmup_, depth_;
  std::vector<std::array<int, 2>> train_[2], pilot_[2];
  int word_q_[2][TRAIN_LEN];
  int64_t clock_ = 0;
  Fsm fsm_[2];
  std::deque<int> window_[2];
  int64_t seen_ = 0;
  int holdoff_ = 0;
  std::deque<Input> queue_;
  std::deque<Input> line_;
  std::deque<std::pair<int64_t, FrameBeat<V>>> outputs_;
  std::deque<std::pair<int64_t, Status>> statuses_;
  Status status_;
};

}  // namespace dvk
