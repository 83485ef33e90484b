// Frame sync: quadrant correlator, per-output sync state machines, aligned output stage
#pragma once
#include <algorithm>
#include <array>
#include <cstdlib>
#include <deque>
#include <map>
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
constexpr int FRM_CHECK_LATENCY = 21;
constexpr int FRM_CONFIRM = 18;
constexpr int FRM_SLOT = 32;
constexpr int FRM_SLOTS = SF_LEN / FRM_SLOT;
// scale check: level and spread means over 2^S and 2^SPREAD slots
constexpr int FRM_SCALE_SHIFT = 3;
constexpr int FRM_SPREAD_SHIFT = 5;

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
  int frm_slip = 0;  // bit o: a slip of output polarization o counted in this clock
  bool slip_valid = false;
  int slip_pol = 0;
  int slip_turn = 0;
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
    checks_ = config.frm_checks;
    hold_ = (1311 + spc_ - 1) / spc_;
    set_modulation(config.mod);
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
    held_.clear();
    aligned_clock_ = -1;
    slips_ = 0;
    counts_ = CheckCounts{};
  }

  void restart() {
    for (auto& f : fsm_) f = Fsm{};
    for (auto& w : window_) w.clear();
    seen_ = 0;
    holdoff_ = 0;
    for (auto& t : track_) t = Track{};
    for (int p = 0; p < 2; ++p) {
      base_[p] = 0;
      sent_[p] = 0;
      confirmed_[p].clear();
      waiting_[p] = -1;
      trusted_[p] = Trust{};
    }
    trust_events_.clear();
    confirmations_.clear();
    decisions_[0].clear();
    decisions_[1].clear();
    last_served_ = 1;

    // The output stage configuration clears in the restart clock as well, so
    // the beat that the state machines took in that clock leaves unsynced.
    if (clock_ > 0 && aligned_clock_ == clock_ - 1) {
      const Fsm idle[2];
      if (!checks_) {
        outputs_.back().second = align(Status{}, idle);
      } else {
        Entry entry;
        entry.beat = align(Status{}, idle, &entry);
        held_.back() = entry;
        if (released_)
          for (auto& e : outputs_.back().second.erase) e = 1;
      }
    }

    // status registers reset from the next clock, but a frequency request
    // raised before the restart still leaves
    Status fresh;
    for (const auto& s : statuses_)
      if (s.first == clock_ && s.second.fcorr_clock == clock_) {
        fresh.fcorr_clock = clock_;
        fresh.fcorr_sign = s.second.fcorr_sign;
      }
    statuses_.clear();
    statuses_.push_back({clock_, fresh});
  }

  // release window, allowed failures and clear threshold of the checks; 3 is checked as QPSK
  void set_modulation(int mod) {
    if (mod == 3) mod = MOD_QPSK;
    window_slots_ = mod == MOD_QPSK ? 40 : (mod == MOD_16QAM ? 20 : 10);
    allowed_ = mod == MOD_QPSK ? 8 : 0;
    clear_level_ = mod == MOD_64QAM ? 4 * grid_step(MOD_64QAM) : 0;

    // scale check, QPSK unchecked; the spread starts near its value at the SNR of the BER target
    scale_on_ = mod == MOD_16QAM || mod == MOD_64QAM;
    scale_nominal_ = int64_t(2 * corner(mod)) << FRM_SCALE_SHIFT;
    scale_margin_ = scale_nominal_ >> 5;
    spread_start_ = (int64_t(2 * corner(mod)) << FRM_SPREAD_SHIFT) >> (mod == MOD_64QAM ? 4 : 3);
  }

  // slips confirmed since reset, both polarizations
  int64_t slips() const { return slips_; }

  // slot checks by result and slot decisions by cause, both polarizations, since reset
  struct CheckCounts {
    int64_t result[4] = {0, 0, 0, 0};  // none, good, turn, bad
    int64_t hard = 0, decided = 0, released = 0, failed = 0, misaligned = 0, slip = 0, confirmed = 0;
    int64_t jump = 0;  // slots erased by the CPR's winner-jump flag alone
    int64_t scale = 0;  // failed scale checks
    int64_t scale_erased = 0;  // slots erased by the scale check alone
  };
  const CheckCounts& check_counts() const { return counts_; }

  // one record per slot check and output polarization, in the clock the check's
  // registers show it, kept only when a testbench asks for them
  struct CheckEvent {
    bool active = false;  // false when the checks restart because sync was lost
    int slot = 0, result = 0;
    bool misaligned = false, confirm = false, counted = false;
    int confirm_turn = 0;
    bool decided = false, erase = true;
    int turn = 0;  // correction of slot k - W in the output domain
    int64_t clock = 0;
    int o = 0;
  };
  bool log_checks = false;
  std::deque<CheckEvent> check_events;

  FrameOut<V> step(const SymbolBeat<V>& in, int mode, int seq_state) {
    const int64_t c = clock_;
    const bool running = seq_state == 7 || seq_state == 8 || seq_state == 9;

    // The output stage reads registers one clock behind the state machines, so
    // a beat in the clock that leaves the frame states still sees the old state.
    const Fsm seen[2] = {fsm_[0], fsm_[1]};
    if (!running) {
      for (auto& f : fsm_) f = Fsm{};
      holdoff_ = 0;
    }

    // correlator and state machines at the end of clock t + 7, output stage right after
    bool processed = false;
    while (!queue_.empty() && queue_.front().clock + FRM_FSM == c) {
      process(queue_.front(), running, c, seen);
      queue_.pop_front();
      processed = true;
    }
    // the status registers follow the cleared state machines without a beat as well
    if (!running && !processed) statuses_.push_back({c + 2, derive(fsm_)});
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
    if (checks_) requests(c, out);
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

  void process(const Input& input, bool running, int64_t c, const Fsm* seen) {
    const SymbolBeat<V>& beat = input.beat;
    const int beats = SF_LEN / spc_;
    Hit hits[2] = {correlate(0, beat), correlate(1, beat)};
    const bool warm = seen_ >= warmup_;
    ++seen_;

    const Status before = derive(seen);
    const Fsm fsm_before[2] = {seen[0], seen[1]};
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
              f.state = SEARCH;  // offset, hypothesis and rotation are kept
            }
            break;
          default:
            if (expected && match) {
              // with the checks the slip correction owns the quadrant once in sync
              if (!checks_) f.rot = hit.rot;
              f.misses = 0;
            } else if (expected) {
              if (++f.misses >= FRM_MISSES) {
                lost = true;
                f.state = SEARCH;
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
    Status next = derive(fsm_);
    next.loss_clock = (lost && was_sync) ? c + 2 : -1;
    next.fcorr_clock = fcorr ? c + 2 : -1;
    next.fcorr_sign = fcorr_sign;
    statuses_.push_back({c + 2, next});

    // the output stage reads registers that hold the state left by the earlier beats
    line_.push_back(input);
    while (int(line_.size()) > depth_) line_.pop_front();
    aligned_clock_ = c;
    released_ = false;
    if (!checks_) {
      outputs_.push_back({input.clock + FRM_LATENCY, align(before, fsm_before)});
      return;
    }
    Entry entry;
    entry.beat = align(before, fsm_before, &entry);
    check(entry, input.clock + FRM_CONFIRM);
    held_.push_back(entry);
    if (int(held_.size()) > hold_) {
      outputs_.push_back({input.clock + FRM_CHECK_LATENCY, release(held_.front(), entry)});
      held_.pop_front();
      released_ = true;
    }
  }

  Status derive(const Fsm* fsm) const {
    Status s;
    int word[2], out_search[2];
    for (int p = 0; p < 2; ++p) {
      word[p] = fsm[p].hyp / 2;
      out_search[p] = fsm[p].state == SEARCH;
      s.offset[p] = fsm[p].offset;
      if (fsm[p].hyp & 1) s.conj |= 1 << p;
    }
    s.swap = (!out_search[0] && word[0] == 1) || (out_search[0] && !out_search[1] && word[1] == 0);
    for (int p = 0; p < 2; ++p) {
      int want = (p == int(s.swap)) ? 0 : 1;
      if (fsm[p].state == SYNC && word[p] == want) s.sync_bits |= 1 << p;
    }
    s.degen = !out_search[0] && !out_search[1] && word[0] == word[1];
    int distance = std::abs(fsm[0].offset - fsm[1].offset);
    distance = std::min(distance, SF_LEN - distance);
    s.sync = fsm[0].state == SYNC && fsm[1].state == SYNC && word[0] != word[1] && distance <= 8;
    return s;
  }

  const Input* find(int number) const {
    for (auto it = line_.rbegin(); it != line_.rend(); ++it)
      if (it->beat.beat == number) return &*it;
    return nullptr;
  }

  // raw CPR symbol of every aligned position, for the checks and the hold output
  struct Entry {
    FrameBeat<V> beat;
    bool sync = false;
    int m = 0;
    int64_t period = 0;
    int source[2] = {0, 1};
    int rot[2] = {0, 0};
    bool conj[2] = {false, false};
    std::vector<Cplx<V>> raw;
    std::vector<int> mode, tag;
    std::vector<uint8_t> suspect, jump;
    std::vector<int64_t> slot;
  };

  FrameBeat<V> align(const Status& status, const Fsm* fsm, Entry* entry = nullptr) {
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
    if (entry) {
      entry->sync = true;
      entry->m = m;
      entry->raw.assign(2 * spc_, Cplx<V>{});
      entry->mode.assign(2 * spc_, 0);
      entry->tag.assign(2 * spc_, 0);
      entry->suspect.assign(2 * spc_, 1);
      entry->jump.assign(2 * spc_, 0);
      entry->slot.assign(2 * spc_, -1);
    }

    for (int o = 0; o < 2; ++o) {
      const int p = o == 0 ? int(status.swap) : 1 - int(status.swap);
      const Fsm& f = fsm[p];
      if (entry) {
        entry->source[o] = p;
        entry->rot[o] = f.rot;
        entry->conj[o] = f.hyp & 1;
      }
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
        if (entry) {
          entry->raw[idx] = s;
          entry->mode[idx] = source->mode;
          entry->tag[idx] = (source->beat.turn >> (2 * p)) & 3;
          entry->suspect[idx] = source->beat.suspect ? 1 : 0;
          entry->jump[idx] = source->beat.jump.empty() ? 0 : source->beat.jump[p * spc_ + source_lane];
        }
        if (source->mode == 0)
          s = quarter(s, f.rot);
        if (f.hyp & 1) s.im = A::sat(-s.im, 10);
        out.sym[idx] = s;
        out.erase[idx] = source->beat.suspect ? 1 : 0;
      }
    }
    return out;
  }


  enum { CHECK_NONE, CHECK_GOOD, CHECK_TURN, CHECK_BAD };

  struct Slot {
    int64_t index = 0;
    int check = CHECK_NONE;
    bool hard = false;
    bool slip_erase = false;
    bool jump = false;  // a symbol of the slot carries the CPR's winner-jump flag
    bool scale = false;  // the running mean of the known amplitude left its bounds
  };

  struct Decision {
    bool erase = true;
    int turn = 0;  // R_p(j)
  };

  struct Track {
    bool active = false;
    int64_t period = 0, epoch = 0, first = 0;
    int last_m = 0;
    int64_t slot = -1;
    bool none = false;
    int good = 0, turns[4] = {0, 0, 0, 0};
    int pilot = 0, pilot_turn = 0;
    int pending = 0;  // suspect turn, 0 for none
    int64_t pending_slot = 0, last_good = -1;
    bool misaligned = false, training_good = false;
    bool released = false;  // a slot released since the checks started
    bool jump = false, jump_before = false;  // flag in the current slot, and in the slot decided last
    int amplitude = 0;  // |I| + |Q| of the slot's first symbol
    int64_t level = 0;  // 2^S times the running mean of those amplitudes
    int64_t spread = 0;  // 2^SPREAD times the running mean of their steps
    int previous = 0;  // amplitude of the last slot with a check
    std::deque<Slot> slots;
  };

  // turned by -pi/2 times turns in one step, so that each part is negated at most once
  static Cplx<V> quarter(Cplx<V> s, int turns) {
    switch (turns & 3) {
      case 1:
        return {s.im, A::sat(-s.re, 10)};
      case 2:
        return {A::sat(-s.re, 10), A::sat(-s.im, 10)};
      case 3:
        return {A::sat(-s.im, 10), s.re};
      default:
        return s;
    }
  }

  int turn_of(int p, int64_t slot, bool all) const {
    int sum = base_[p];
    for (const auto& c : confirmed_[p])
      if (all || c.first <= slot) sum += c.second;
    return sum & 3;
  }

  // known-symbol checks of one aligned beat, in slot order per output polarization
  void check(Entry& entry, int64_t confirm_clock) {
    for (int o = 0; o < 2; ++o) {
      Track& t = track_[o];
      if (!entry.sync) {
        if (t.active) {
          log(confirm_clock, o, CheckEvent{});
          // the restart of the checks drops the requests that have not left
          confirmations_.push_back({confirm_clock, -1, 0, false, o});
          trust_events_.push_back({confirm_clock, o, Trust{}});
        }
        t.active = false;
        continue;
      }
      if (!t.active) {
        const int64_t period = t.period + 1;
        // the rotation of the new sync is measured on symbols that the CPR has
        // turned by the requests that left, so the correction starts from those
        for (int p = 0; p < 2; ++p) {
          base_[p] = sent_[p];
          confirmed_[p].clear();
        }
        t = Track{};
        t.active = true;
        t.period = period;
        t.first = entry.m * spc_ / FRM_SLOT;
        t.last_m = entry.m;
        t.last_good = t.first - 1;
        t.level = scale_nominal_;
        t.spread = spread_start_;
        t.previous = int(scale_nominal_ >> FRM_SCALE_SHIFT);
      }
      if (entry.m < t.last_m) ++t.epoch;
      t.last_m = entry.m;
      entry.period = t.period;
      const int p = entry.source[o];
      for (int j = 0; j < spc_; ++j) {
        const int idx = o * spc_ + j;
        const int pos = entry.m * spc_ + j;
        const int64_t slot = t.epoch * FRM_SLOTS + pos / FRM_SLOT;
        entry.slot[idx] = slot;
        if (slot != t.slot) {
          t.slot = slot;
          t.none = pos % FRM_SLOT != 0;
          t.good = 0;
          for (auto& n : t.turns) n = 0;
          t.pilot = CHECK_NONE;
          t.pilot_turn = 0;
          t.jump = false;
        }
        if (entry.jump[idx]) t.jump = true;
        const bool last = pos % FRM_SLOT == FRM_SLOT - 1;
        if (!entry.beat.known[idx]) {
          // a pilot slot is checked with the beat that holds its last symbol
          if (last && pos >= TRAIN_LEN)
            slot_check(o, p, slot, t.none ? CHECK_NONE : t.pilot, t.pilot_turn, entry.conj[o], confirm_clock);
          continue;
        }
        if (entry.suspect[idx]) t.none = true;
        if (pos % FRM_SLOT == 0) {
          const auto& s = entry.beat.sym[idx];
          t.amplitude = int(std::llabs(std::llround(A::real(s.re))) + std::llabs(std::llround(A::real(s.im))));
        }

        // turn and clear flag of the known symbol
        Cplx<V> y = entry.raw[idx];
        if (entry.mode[idx] == 0) y = quarter(y, entry.rot[o] + turn_of(p, slot, true) - entry.tag[idx]);
        if (entry.conj[o]) y.im = A::sat(-y.im, 10);
        const int64_t yi = std::llround(A::real(y.re)), yq = std::llround(A::real(y.im));
        const int ref = entry.beat.ref[idx];
        const int expected = frm_quadrant(ref & 1 ? -1 : 1, ref & 2 ? -1 : 1);
        const int e = (frm_quadrant(yi, yq) - expected + 4) & 3;
        const bool clear = std::llabs(yi) >= clear_level_ && std::llabs(yq) >= clear_level_;
        int result = !clear ? CHECK_BAD : (e == 0 ? CHECK_GOOD : CHECK_TURN);
        if (result == CHECK_TURN && entry.mode[idx] != 0) result = CHECK_BAD;

        if (pos >= TRAIN_LEN) {
          t.pilot = result;
          t.pilot_turn = e;
          continue;
        }
        if (result == CHECK_GOOD) ++t.good;
        if (result == CHECK_TURN) ++t.turns[e];
        if (!last) continue;
        int training = CHECK_BAD, turn = 0;
        if (t.good >= 28) training = CHECK_GOOD;
        for (int k = 1; k < 4; ++k)
          if (t.turns[k] >= 28) training = CHECK_TURN, turn = k;
        slot_check(o, p, slot, t.none ? CHECK_NONE : training, turn, entry.conj[o], confirm_clock);
      }
    }
  }

  void log(int64_t clock, int o, CheckEvent event) {
    if (!log_checks) return;
    event.clock = clock;
    event.o = o;
    check_events.push_back(event);
  }

  void slot_check(int o, int p, int64_t slot, int result, int e, bool conj, int64_t confirm_clock) {
    Track& t = track_[o];
    CheckEvent event;
    event.active = true;
    event.slot = int(slot % FRM_SLOTS);
    event.result = result;
    t.slots.push_back(Slot{slot, result, false, false, t.jump});
    ++counts_.result[result];

    // level and spread of the known amplitude, on slots with a check
    if (scale_on_ && result != CHECK_NONE) {
      const int64_t bound = scale_margin_ + (t.spread >> 2);
      t.spread += std::abs(t.amplitude - t.previous) - (t.spread >> FRM_SPREAD_SHIFT);
      t.previous = t.amplitude;
      t.level += t.amplitude - (t.level >> FRM_SCALE_SHIFT);
      t.slots.back().scale = std::llabs(t.level - scale_nominal_) > bound;
      counts_.scale += t.slots.back().scale;
    }

    // pending suspect from the slot before
    bool taken = false;
    if (t.pending) {
      const int s = t.pending;
      t.pending = 0;
      if (result == CHECK_TURN && e == s) {
        const int turn = conj ? (4 - s) & 3 : s;
        confirmed_[p].push_back({t.pending_slot, turn});
        for (auto& r : t.slots)
          if (r.index >= t.last_good && r.index <= t.pending_slot) r.slip_erase = true;
        // a misaligned polarization still corrects its slips but does not count them
        confirmations_.push_back({confirm_clock, p, turn, !t.misaligned, o});
        slips_ += !t.misaligned;
        ++counts_.confirmed;
        event.confirm = true;
        event.counted = !t.misaligned;
        event.confirm_turn = s;
        taken = true;
      } else if (result == CHECK_NONE) {
        taken = true;
      } else {
        for (auto& r : t.slots)
          if (r.index == t.pending_slot) r.hard = true;
      }
    }
    if (!taken) {
      if (result == CHECK_TURN) {
        t.pending = e;
        t.pending_slot = slot;
      }
      if (result == CHECK_BAD) t.slots.back().hard = true;
    }
    if (result == CHECK_GOOD) t.last_good = slot;

    // misalignment: bad training slot or too many hard failures, cleared by a good
    // training word only when neither holds
    const int position = int(slot % FRM_SLOTS);
    int hard = 0, failed = 0, unscaled = 0;
    const int64_t decided = slot - window_slots_;
    for (const auto& r : t.slots)
      if (r.index > decided) {
        hard += r.hard;
        failed += r.check != CHECK_GOOD || r.scale;
        unscaled += r.check != CHECK_GOOD;
      }
    // slots before sync are in the window without a check
    const int before_sync = int(std::max<int64_t>(0, std::min(t.first, slot + 1) - (decided + 1)));
    failed += before_sync;
    unscaled += before_sync;
    if (position == 0) t.training_good = result == CHECK_GOOD;
    if ((position < 2 && result == CHECK_BAD) || hard > allowed_)
      t.misaligned = true;
    else if (position == 1 && t.training_good && result == CHECK_GOOD)
      t.misaligned = false;

    // decision of slot j = k - W, taken at this check
    while (!t.slots.empty() && t.slots.front().index < decided) t.slots.pop_front();
    if (!t.slots.empty() && t.slots.front().index == decided) {
      const int before_failed = failed;
      Decision d;
      const bool jump = t.slots.front().jump || t.jump_before;
      d.erase = before_failed > allowed_ || t.misaligned || t.slots.front().slip_erase || jump;
      counts_.jump += jump && !(before_failed > allowed_ || t.misaligned || t.slots.front().slip_erase);
      counts_.scale_erased += before_failed > allowed_ && unscaled <= allowed_ && !t.misaligned &&
                              !t.slots.front().slip_erase && !jump;
      t.jump_before = t.slots.front().jump;
      ++counts_.decided;
      counts_.released += !d.erase;
      counts_.failed += before_failed > allowed_;
      counts_.misaligned += t.misaligned;
      counts_.slip += t.slots.front().slip_erase;
      for (const auto& r : t.slots) counts_.hard += r.index == decided + 1 && r.hard;
      t.released = t.released || !d.erase;
      d.turn = turn_of(p, decided, false);
      decisions_[o][key(t.period, decided)] = d;
      t.slots.pop_front();
      event.decided = true;
      event.erase = d.erase;
      event.turn = conj ? (4 - d.turn) & 3 : d.turn;
    } else {
      // a slot that began before sync is decided by the same rule; its beats are erased anyway
      Decision d;
      d.erase = failed > allowed_ || t.misaligned;
      t.jump_before = false;
      t.released = t.released || !d.erase;
      d.turn = turn_of(p, decided, false);
      decisions_[o][key(t.period, decided)] = d;
      event.decided = true;
      event.erase = d.erase;
      event.turn = conj ? (4 - d.turn) & 3 : d.turn;
    }
    event.misaligned = t.misaligned;
    log(confirm_clock, o, event);
    trust_events_.push_back({confirm_clock, o, Trust{p, t.released && !t.misaligned}});
    while (!confirmed_[p].empty() && confirmed_[p].front().first <= decided - 1) {
      base_[p] = (base_[p] + confirmed_[p].front().second) & 3;
      confirmed_[p].pop_front();
    }
  }

  static int64_t key(int64_t period, int64_t slot) { return period << 32 | (slot & 0xFFFFFFFF); }

  // hold output of an aligned beat, released by the newest one
  FrameBeat<V> release(const Entry& held, const Entry& newest) {
    FrameBeat<V> out = held.beat;
    const int beats = SF_LEN / spc_;
    const bool in_step = held.sync && newest.sync && held.m == ((newest.m - hold_) % beats + beats) % beats;
    for (int o = 0; o < 2; ++o) {
      auto& table = decisions_[o];
      for (int j = 0; j < spc_; ++j) {
        const int idx = o * spc_ + j;
        if (!in_step) {
          out.erase[idx] = 1;
          continue;
        }
        auto it = table.find(key(held.period, held.slot[idx]));
        if (it == table.end()) {
          out.erase[idx] = 1;
          continue;
        }
        // the correction turns the aligned symbol, in the output domain
        const int turn = it->second.turn - held.tag[idx];
        Cplx<V> y = held.beat.sym[idx];
        if (held.mode[idx] == 0) y = quarter(y, held.conj[o] ? -turn : turn);
        out.sym[idx] = y;
        if (it->second.erase) out.erase[idx] = 1;
      }
      if (held.sync) {
        const int64_t oldest = key(held.period, held.slot[o * spc_]);
        while (!table.empty() && table.begin()->first < oldest) table.erase(table.begin());
      }
    }
    return out;
  }

  // slip requests: raised one clock after the confirmation, one leaves per clock, outputs take turns
  // A request waits while the polarization fed by its CPR output is not trusted,
  // as the check registers showed it in the clock before.
  void requests(int64_t c, FrameOut<V>& out) {
    while (!trust_events_.empty() && trust_events_.front().clock < c) {
      trusted_[trust_events_.front().o] = trust_events_.front().trust;
      trust_events_.pop_front();
    }
    bool ready[2] = {false, false};
    for (int p = 0; p < 2; ++p)
      for (const auto& t : trusted_) ready[p] = ready[p] || (t.ok && t.pol == p && waiting_[p] >= 0);
    int pick = -1;
    if (ready[0] && ready[1]) pick = last_served_ == 0 ? 1 : 0;
    else if (ready[0]) pick = 0;
    else if (ready[1]) pick = 1;
    if (pick >= 0) {
      out.slip_valid = true;
      out.slip_pol = pick;
      out.slip_turn = waiting_[pick];
      sent_[pick] = (sent_[pick] + waiting_[pick]) & 3;
      waiting_[pick] = -1;
      last_served_ = pick;
    }
    for (const auto& n : confirmations_)
      if (n.clock == c && n.pol >= 0 && n.counted) out.frm_slip |= 1 << n.o;
    while (!confirmations_.empty() && confirmations_.front().clock < c) {
      const Confirmation& n = confirmations_.front();
      if (n.pol < 0) {
        waiting_[0] = waiting_[1] = -1;
      } else {
        waiting_[n.pol] = waiting_[n.pol] < 0 ? n.turn : (waiting_[n.pol] + n.turn) & 3;
      }
      confirmations_.pop_front();
    }
  }

  // pol -1 drops the waiting requests
  struct Confirmation {
    int64_t clock;
    int pol, turn;
    bool counted;
    int o;
  };

  struct Trust {
    int pol = 0;
    bool ok = false;
  };

  struct TrustEvent {
    int64_t clock;
    int o;
    Trust trust;
  };

  Config config_;
  int spc_, warmup_, depth_;
  bool checks_ = false;
  int hold_ = 0, window_slots_ = 20, allowed_ = 0;
  int64_t clear_level_ = 0;
  bool scale_on_ = false;
  int64_t scale_nominal_ = 0, scale_margin_ = 0, spread_start_ = 0;
  Track track_[2];
  int base_[2] = {0, 0};
  std::deque<std::pair<int64_t, int>> confirmed_[2];
  std::map<int64_t, Decision> decisions_[2];
  std::deque<Entry> held_;
  std::deque<Confirmation> confirmations_;
  int waiting_[2] = {-1, -1};
  int sent_[2] = {0, 0};
  Trust trusted_[2];
  std::deque<TrustEvent> trust_events_;
  int last_served_ = 1;
  int64_t slips_ = 0;
  CheckCounts counts_;
  std::vector<std::array<int, 2>> train_[2], pilot_[2];
  int word_q_[2][TRAIN_LEN];
  int64_t clock_ = 0;
  int64_t aligned_clock_ = -1;
  bool released_ = false;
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
