// Control unit: APB3 register file, shadowed configuration, sequencer, interrupts, monitors
#pragma once
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <vector>

#include "dvk_arith.h"
#include "dvk_types.h"

namespace dvk {

enum State { ST_IDLE, ST_SIGNAL, ST_CD_SCAN, ST_TIMING, ST_EQ_CMA, ST_FO_COARSE, ST_EQ_RDE, ST_FRAME, ST_EQ_DD, ST_LOCKED };
enum Cause { CAUSE_NONE, CAUSE_TIMEOUT, CAUSE_LOS, CAUSE_TIMING, CAUSE_OVERFLOW, CAUSE_FRAME, CAUSE_CD_FAIL, CAUSE_STOP, CAUSE_QUALITY };

// interrupt bits
enum Event { EV_LOS, EV_LOCK_GAINED, EV_LOCK_LOST, EV_GB_OVF, EV_CD_FAIL, EV_TIMEOUT, EV_FRM_LOSS, EV_SLIP, EV_TIM_LOSS, EV_DEGEN, EV_TAP_LIMIT, EV_QUALITY };

// register addresses
enum Address {
  REG_BUILD = 0x000, REG_STATUS = 0x004, REG_ACQ_CTRL = 0x008, REG_INT_STATUS = 0x00C, REG_INT_ENABLE = 0x010,
  REG_MODE = 0x020, REG_CD_CTRL = 0x024, REG_CD_SPAN = 0x028, REG_SKEW = 0x02C, REG_LOS_LEVEL = 0x030,
  REG_TONE_THR = 0x034, REG_FOE_LEN = 0x038, REG_PA_LEN = 0x03C, REG_RDE_DWELL = 0x040, REG_DD_DWELL = 0x044, REG_EQ_CTRL = 0x048,
  REG_DQ_THR = 0x04C, REG_DQ_WIN = 0x050, REG_CPR_CTRL = 0x054,
  REG_TIMEOUT = 0x080, REG_SNR_EST = 0x100, REG_FO_EST = 0x104, REG_CD_EST = 0x108, REG_DGD_EST = 0x10C, REG_SLIP_CNT = 0x110, REG_RESEED_CNT = 0x118, REG_DQ_CNT = 0x11C,
  REG_RETRY_CNT = 0x114, REG_CLIP_CNT = 0x120, REG_SNAP_CTRL = 0x200, REG_SNAP_ADDR = 0x204, REG_SNAP_DATA = 0x208
};

// log2 in 1/256 from the leading one and a table of the six bits below it
inline int ctl_log2(uint64_t w) {
  if (w == 0) return 0;
  const int e = floor_log2(w);
  const int i = int((e >= 6 ? w >> (e - 6) : w << (6 - e)) & 63);
  const int t = int(std::floor(256.0 * std::log2(1.0 + i / 64.0) + 0.5));
  return 256 * e + t;
}

// Es/N0 in 1/256 dB with the amplitude fitted from the two monitor words: the
// symbols sit at g times the corners with T = sig - noise + A^2 = 2 g A^2, so
// the signal is T^2 / 4A^2 and the noise sig less that
inline int ctl_snr(uint32_t sig, uint32_t noise, int mod) {
  sig &= 0xFFFF;
  noise &= 0xFFFF;
  if (sig <= noise) return -32768;
  const int64_t k = mod == MOD_64QAM ? -942 : (mod == MOD_16QAM ? -653 : 0);
  const int64_t a2 = int64_t(corner(mod)) * corner(mod);
  const int64_t t = int64_t(sig) - int64_t(noise) + a2;
  const int64_t num = t * t;
  const int64_t den = std::max<int64_t>(4 * a2 * int64_t(sig) - num, 1);
  const int64_t d = int64_t(ctl_log2(uint64_t(num))) - ctl_log2(uint64_t(den));
  return int(floor_shift(d * 12330 + 2048 + 4096 * k, 12));
}

struct CtlIn {
  bool rst_n = true;
  bool psel = false, penable = false, pwrite = false;
  uint32_t paddr = 0, pwdata = 0;
  bool los = false, fe_settled = false, cd_done = false, cd_fail = false, tim_lock = false, tim_loss = false;
  bool eq_conv = false, fo_done = false, frm_sync = false, frm_loss = false, frm_degen = false, frm_slip = false;
  bool gb_overflow = false;
  int32_t fo_est = 0, cd_est = 0;
  bool mon_valid = false;
  uint32_t sig_pow = 0, noise_var = 0;  // X in the low half
  uint32_t clip_cnt[4] = {0, 0, 0, 0};
  bool frm_slip_y = false;  // second bit of frm_slip, output polarization Y
  int tb_offset[2] = {0, 0};  // frame offset of CPR outputs 0 and 1, 13 bits each
  bool tap_limit = false, reseed_event = false;
  bool dq_valid = false;
  int dq_level = 0;
  int pa_mode = 0;  // bit p: CPR output p pilot-aided
  const std::vector<Cplx<int64_t>>* taps = nullptr;  // tap bus, filter * 15 + tap, null reads as zero
  bool tap_beat[3] = {false, false, false};  // a valid beat at the FE, MEQ and CPR snapshot taps
  // entries of that beat, index pol * n + lane with n = 2P at the FE and P at the symbol taps; null reads as zero
  const std::vector<Cplx<int>>* tap_data[3] = {nullptr, nullptr, nullptr};
};

struct CtlOut {
  uint32_t prdata = 0;
  bool pready = false, pslverr = false;
  bool irq = false;
  int seq_state = ST_IDLE;
  bool force_erase = true;
  bool acq_restart = false;
  bool clip_clear[4] = {false, false, false, false};
  uint32_t mode = 0, cd_ctrl = 0, cd_span = 0, skew = 0, los_level = 64, tone_thr = 512, foe_len = 7, pa_len = 8;
  uint32_t cd_range = 0;
  bool recentre_en = true, reseed_en = true, track_en = true;
  bool wj_en = false;
  int wj_thr = 6;
};

class Ctl {
 public:
  explicit Ctl(const Config& config)
      : config_(config), snap_ram_(2 * SNAP_ENTRIES), snap_row_(4 * size_t(config.spc)) {
    hard_reset();
  }

  CtlOut step(const CtlIn& in) {
    CtlOut out;

    // The unit registers rst_n once and applies reset at every edge at which
    // that copy is low. PREADY and the APB side follow rst_n itself.
    const bool reset_edge = !rst_copy_;
    rst_copy_ = in.rst_n;
    if (reset_edge) {
      present(out);
      out.pready = false;
      hard_reset();
      // the monitor words are sampled at every edge, reset or not
      sampled_.fo_est = in.fo_est;
      sampled_.cd_est = in.cd_est;
      sampled_.sig_pow = in.sig_pow;
      sampled_.noise_var = in.noise_var;
      sampled_.tb_offset[0] = in.tb_offset[0];
      sampled_.tb_offset[1] = in.tb_offset[1];
      // an access phase that spans the last reset edge takes effect at the next one
      phase_ = in.rst_n && in.psel ? 1 : 0;
      setup_in_reset_ = in.rst_n && in.psel;
      return out;
    }
    if (!in.rst_n) {
      // last clock before the copy falls: the unit runs, no access takes effect
      CtlIn quiet = in;
      quiet.rst_n = true;
      quiet.psel = quiet.penable = false;
      rst_copy_ = true;
      out = step(quiet);
      rst_copy_ = false;
      out.pready = false;
      out.clip_clear[0] = out.clip_clear[1] = out.clip_clear[2] = out.clip_clear[3] = false;
      return out;
    }

    // APB phase of this clock
    bool setup = in.psel && !in.penable;
    bool access_first = in.psel && in.penable && phase_ == 1;
    bool access_second = in.psel && in.penable && phase_ == 2;

    present(out);
    if (access_second) {
      out.pready = true;
      out.prdata = read_data_;
      out.pslverr = error_;
    }
    if (access_first && !in.pwrite && (in.paddr & ~0xCu) == REG_CLIP_CNT && !setup_in_reset_)
      out.clip_clear[(in.paddr >> 2) & 3] = true;

    // decide the edge at the end of this clock from the sampled copies
    uint32_t events = 0;
    uint32_t clear = 0;
    bool start = false, stop = false, commit = false, latch = false;
    bool read_slip = false, read_retry = false;
    read_reseed_ = false;
    read_dq_ = false;
    if (access_first) action(in, clear, start, stop, commit, latch, read_slip, read_retry);

    // unit events from sampled copies
    const Sampled& s = sampled_;
    if (s.los && !previous_.los) events |= 1u << EV_LOS;
    if (s.gb_overflow) events |= 1u << EV_GB_OVF;
    if (s.cd_fail && !previous_.cd_fail) events |= 1u << EV_CD_FAIL;
    if (s.frm_loss) events |= 1u << EV_FRM_LOSS;
    if (s.frm_slip || s.frm_slip_y) events |= 1u << EV_SLIP;
    if (s.tim_loss) events |= 1u << EV_TIM_LOSS;
    if (s.frm_degen && !previous_.frm_degen) events |= 1u << EV_DEGEN;
    if (s.tap_limit && !previous_.tap_limit) events |= 1u << EV_TAP_LIMIT;

    // sequencer
    int next = state_;
    int cause = cause_;
    bool timeout = false, quality = false;
    bool moved = start || stop;
    if (start) {
      next = ST_SIGNAL;
      cause = CAUSE_NONE;
    } else if (stop) {
      next = ST_IDLE;
      cause = CAUSE_STOP;
    } else {
      moved = sequence(next, cause, timeout, quality);
    }
    if (timeout) events |= 1u << EV_TIMEOUT;
    if (quality) events |= 1u << EV_QUALITY;
    if (next != state_ || start) {
      if (next == ST_LOCKED && state_ != ST_LOCKED) events |= 1u << EV_LOCK_GAINED;
      if (state_ == ST_LOCKED && next != ST_LOCKED) events |= 1u << EV_LOCK_LOST;
    }

    // registers at the edge
    int_status_ = (int_status_ & ~clear) | events;
    uint32_t sticky_events = 0;
    if (events & (1u << EV_GB_OVF)) sticky_events |= 1u << 16;
    if (events & (1u << EV_CD_FAIL)) sticky_events |= 1u << 17;
    if (events & (1u << EV_TIMEOUT)) sticky_events |= 1u << 18;
    if (events & (1u << EV_TIM_LOSS)) sticky_events |= 1u << 19;
    if (events & (1u << EV_FRM_LOSS)) sticky_events |= 1u << 20;
    sticky_ = (start ? 0 : sticky_) | sticky_events;

    uint32_t slip_inc = (s.frm_slip ? 1 : 0) + (s.frm_slip_y ? 1 : 0);
    uint32_t retry_inc = timeout ? 1 : 0;
    slip_cnt_ = read_slip ? slip_inc : sat_add(slip_cnt_, slip_inc);
    const uint32_t reseed_inc = s.reseed_event ? 1 : 0;
    reseed_cnt_ = read_reseed_ ? reseed_inc : sat_add(reseed_cnt_, reseed_inc);
    retry_cnt_ = read_retry ? retry_inc : sat_add(retry_cnt_, retry_inc);
    const uint32_t dq_inc = quality ? 1 : 0;
    dq_cnt_ = read_dq_ ? dq_inc : sat_add(dq_cnt_, dq_inc);

    // Run of bad decisions in EQ_DD and LOCKED, and its registered compare
    // with DQ_WIN, a window of 0 acting as 1. The sampled flags took the
    // thresholds of the active set of the clock in which the MUP drove them.
    const bool decision_directed = state_ == ST_EQ_DD || state_ == ST_LOCKED;
    const uint32_t window = std::max<uint32_t>(active_[SHADOW_DQ_WIN], 1);
    collapse_flag_ = decision_directed && run_ >= window;
    run_ = decision_directed && s.dq_bad ? std::min<uint32_t>(run_ + 1, (1u << 20) - 1) : 0;
    const uint32_t enter = active_[SHADOW_DQ_THR] & 0xFFFF, collapse = active_[SHADOW_DQ_THR] >> 16;
    const bool dq_ok_in = in.dq_valid && uint32_t(in.dq_level) <= enter;
    const bool dq_bad_in = in.dq_valid && uint32_t(in.dq_level) > collapse;

    // The timeout and dwell compares are registered, so they take the active
    // set and the count of this clock and act in the next.
    const bool acquiring = state_ >= ST_SIGNAL && state_ <= ST_EQ_DD;
    const uint32_t dwell_limit = state_ == ST_EQ_RDE ? active_[8] : active_[9];
    timeout_flag_ = !moved && acquiring && depth_ >= timeout_of(state_);
    dwell_flag_ = !moved && depth_ >= dwell_limit;

    if (latch) {
      mon_snr_ = live_snr_;
      mon_fo_ = uint32_t(s.fo_est);
      mon_cd_ = uint32_t(s.cd_est);
      mon_dgd_ = live_dgd_;
    }
    if (start || commit) {
      for (int r = 0; r < SHADOWS; ++r)
        if (start || (r != 0 && r != 1 && r != 7)) active_[r] = shadow_[r];
    }
    acq_restart_ = start;
    if (moved) depth_ = 0;
    else if (depth_ < (1 << 20) - 1) ++depth_;
    state_ = next;
    cause_ = cause;

    // SNR pipeline, eight stages from the sampled report to the live pair
    for (int k = SNR_STAGES - 1; k > 0; --k) snr_pipe_[k] = snr_pipe_[k - 1];
    snr_pipe_[0] = {s.mon_valid, s.sig_pow, s.noise_var, int(active_[0] & 3)};
    const SnrStage& last = snr_pipe_[SNR_STAGES - 1];
    if (last.valid)
      live_snr_ = (uint32_t(ctl_snr(last.sig >> 16, last.noise >> 16, last.mod)) << 16) |
                  (uint32_t(ctl_snr(last.sig & 0xFFFF, last.noise & 0xFFFF, last.mod)) & 0xFFFF);

    // snapshot capture: a write, or an armed event at this edge, starts it
    if (snap_addr_next_ >= 0) snap_addr_ = snap_addr_next_;
    snap_addr_next_ = -1;
    if (snap_busy_ && snap_beats_ == snap_needed_ && ++snap_tail_ == 3) {
      snap_busy_ = false;
      snap_done_ = true;
    }
    if (snap_busy_ && snap_beats_ < snap_needed_ && in.tap_beat[snap_ctrl_ & 3]) snap_take(in);
    const bool lock_event = ((snap_ctrl_ >> 4) & 1) && ((events >> EV_LOCK_LOST) & 1);
    const bool los_event = ((snap_ctrl_ >> 5) & 1) && ((events >> EV_LOS) & 1);
    const bool event_start = snap_armed_ && !snap_write_ && (lock_event || los_event);
    if (snap_write_) {
      snap_ctrl_ = snap_write_data_ & 0x33;
      snap_armed_ = (snap_write_data_ & 0x30) != 0 && !(snap_write_data_ & 0x100);
    }
    if (event_start || (snap_write_ && (snap_write_data_ & 0x100))) {
      snap_armed_ = false;
      snap_done_ = false;
      snap_busy_ = true;
      snap_beats_ = snap_tail_ = 0;
      snap_needed_ = ((snap_ctrl_ & 3) == 0 ? 2048 : 4096) / config_.spc;
    }
    snap_write_ = false;

    // DGD: one tap index per clock for 15 clocks, live 64 clocks after the sweep began
    dgd_step(in);

    // APB phase for the next clock
    if (setup) {
      phase_ = 1;
      setup_in_reset_ = false;
    } else if (access_first) {
      phase_ = 2;
    } else {
      phase_ = 0;
    }

    // sample the unit inputs at this edge
    previous_ = sampled_;
    sampled_.los = in.los;
    sampled_.fe_settled = in.fe_settled;
    sampled_.cd_done = in.cd_done;
    sampled_.cd_fail = in.cd_fail;
    sampled_.tim_lock = in.tim_lock;
    sampled_.tim_loss = in.tim_loss;
    sampled_.eq_conv = in.eq_conv;
    sampled_.fo_done = in.fo_done;
    sampled_.frm_sync = in.frm_sync;
    sampled_.frm_loss = in.frm_loss;
    sampled_.frm_degen = in.frm_degen;
    sampled_.frm_slip = in.frm_slip;
    sampled_.frm_slip_y = in.frm_slip_y;
    sampled_.tap_limit = in.tap_limit;
    sampled_.reseed_event = in.reseed_event;
    sampled_.gb_overflow = in.gb_overflow;
    sampled_.fo_est = in.fo_est;
    sampled_.cd_est = in.cd_est;
    sampled_.mon_valid = in.mon_valid;
    sampled_.sig_pow = in.sig_pow;
    sampled_.noise_var = in.noise_var;
    sampled_.tb_offset[0] = in.tb_offset[0];
    sampled_.tb_offset[1] = in.tb_offset[1];
    sampled_.dq_ok = dq_ok_in;
    sampled_.dq_bad = dq_bad_in;
    sampled_.pa_mode = in.pa_mode & 3;
    return out;
  }

  int state() const { return state_; }

  // Sequencer flags of the coming edge, for the unit test's count of meeting
  // cases: a pending decision-quality fall-back, a pending timeout, an advance
  // of FRAME or EQ_DD held by the measure, and one that the measure lets pass.
  int sequencer_flags() const {
    const bool decision_directed = state_ == ST_EQ_DD || state_ == ST_LOCKED;
    const bool ready = depth_ >= 4 && ((state_ == ST_FRAME && sampled_.frm_sync) || (state_ == ST_EQ_DD && dwell_flag_));
    const bool acquiring = state_ >= ST_SIGNAL && state_ <= ST_EQ_DD;
    return int(decision_directed && collapse_flag_) | int(acquiring && timeout_flag_) << 1 |
           int(ready && !sampled_.dq_ok) << 2 | int(ready && sampled_.dq_ok) << 3;
  }

  // The build without the snapshot buffer answers its window with PSLVERR.
  void set_snapshot_built(bool built) { snap_en_ = built; }

  // registered outputs of this clock, for the units that step before the register file
  CtlOut outputs() const {
    CtlOut out;
    present(out);
    return out;
  }

 private:
  // MODE .. DD_DWELL, TIMEOUT_SIGNAL .. TIMEOUT_EQ_DD, EQ_CTRL, DQ_THR, DQ_WIN, CPR_CTRL
  static constexpr int SHADOWS = 22;
  static constexpr int SHADOW_EQ_CTRL = 18;
  static constexpr int SHADOW_DQ_THR = 19;
  static constexpr int SHADOW_DQ_WIN = 20;
  static constexpr int SHADOW_CPR_CTRL = 21;

  struct Sampled {
    bool los = false, fe_settled = false, cd_done = false, cd_fail = false, tim_lock = false, tim_loss = false;
    bool eq_conv = false, fo_done = false, frm_sync = false, frm_loss = false, frm_degen = false, frm_slip = false;
    bool frm_slip_y = false, tap_limit = false, reseed_event = false;
    bool gb_overflow = false;
    int32_t fo_est = 0, cd_est = 0;
    bool mon_valid = false;
    uint32_t sig_pow = 0, noise_var = 0;
    int tb_offset[2] = {0, 0};
    bool dq_ok = false, dq_bad = false;  // dq_level against DQ_ENTER and DQ_COLLAPSE, with dq_valid
    int pa_mode = 0;
  };

  struct SnrStage {
    bool valid = false;
    uint32_t sig = 0, noise = 0;
    int mod = 0;
  };

  static constexpr int SNR_STAGES = 8;
  static constexpr int SNAP_ENTRIES = 4096;

  static uint32_t sat_add(uint32_t a, uint32_t b) { return uint64_t(a) + b > 0xFFFFFFFFull ? 0xFFFFFFFFu : a + b; }

  // shadow index of an address, -1 when not shadowed
  static int shadow_index(uint32_t address) {
    if (address >= REG_MODE && address <= REG_DD_DWELL) return int((address - REG_MODE) / 4);
    if (address >= REG_TIMEOUT + 4 && address <= REG_TIMEOUT + 4 * ST_EQ_DD) return 10 + int((address - REG_TIMEOUT) / 4) - 1;
    if (address == REG_EQ_CTRL) return SHADOW_EQ_CTRL;
    if (address == REG_DQ_THR) return SHADOW_DQ_THR;
    if (address == REG_DQ_WIN) return SHADOW_DQ_WIN;
    if (address == REG_CPR_CTRL) return SHADOW_CPR_CTRL;
    return -1;
  }

  static uint32_t shadow_mask(int index) {
    if (index == SHADOW_EQ_CTRL) return 0x7;
    if (index == SHADOW_DQ_THR) return 0xFFFFFFFF;
    if (index == SHADOW_DQ_WIN) return 0xFFFFF;
    if (index == SHADOW_CPR_CTRL) return 0x1F01;
    static const uint32_t masks[10] = {0x13, 0xFF03, 0xFFF, 0x1F1F1F1F, 0xFFFF, 0xFFFF, 0xF, 0xF, 0xFFFFF, 0xFFFFF};
    return index < 10 ? masks[index] : 0xFFFFF;
  }

  uint32_t reset_value(int index) const {
    const uint32_t scale = 64 / uint32_t(config_.spc);
    switch (index) {
      case 4: return 64;
      case 5: return floor_log2(uint64_t(config_.nfft)) % 2 ? config_.nfft : config_.nfft / 2;
      case 6: return 7;
      case 7: return 8;
      case 8: case 9: case SHADOW_DQ_WIN: return 256 * scale;
      case SHADOW_DQ_THR: return 3072 | 3584u << 16;
      case SHADOW_CPR_CTRL: return (config_.qam64_en ? 6u : 3u) << 8 | 1u;
      default: break;
    }
    static const uint32_t timeouts[8] = {256, 6000, 1024, 4096, 512, 1024, 768, 1024};
    if (index == SHADOW_EQ_CTRL) return 0x7;
    if (index == 10 + ST_FO_COARSE - 1) return std::max<uint32_t>(timeouts[index - 10] * scale, 2048);
    if (index >= 10) return timeouts[index - 10] * scale;
    return 0;
  }

  void hard_reset() {
    hard_state_reset();
    phase_ = 0;
    setup_in_reset_ = false;
    sampled_ = Sampled{};
    previous_ = Sampled{};
  }

  void hard_state_reset() {
    for (int r = 0; r < SHADOWS; ++r) shadow_[r] = active_[r] = reset_value(r);
    state_ = ST_IDLE;
    cause_ = CAUSE_NONE;
    depth_ = 0;
    timeout_flag_ = dwell_flag_ = false;
    run_ = 0;
    collapse_flag_ = false;
    dq_cnt_ = 0;
    int_status_ = int_enable_ = 0;
    sticky_ = 0;
    slip_cnt_ = retry_cnt_ = reseed_cnt_ = 0;
    mon_snr_ = mon_fo_ = mon_cd_ = mon_dgd_ = 0;
    live_snr_ = live_dgd_ = dgd_result_ = 0;
    dgd_clock_ = 0;
    dgd_x_ = dgd_yr_ = dgd_yi_ = dgd_e_ = 0;
    snap_ctrl_ = 0;
    snap_armed_ = snap_busy_ = snap_done_ = snap_write_ = false;
    snap_write_data_ = 0;
    snap_addr_ = 0;
    snap_addr_next_ = -1;
    snap_beats_ = snap_needed_ = snap_tail_ = 0;
    acq_restart_ = false;
    for (auto& stage : snr_pipe_) stage = SnrStage{};
    read_data_ = 0;
    error_ = false;
  }

  void present(CtlOut& out) const {
    out.irq = (int_status_ & int_enable_) != 0;
    out.seq_state = state_;
    out.force_erase = state_ != ST_LOCKED;
    out.acq_restart = acq_restart_;
    out.mode = active_[0];
    out.cd_ctrl = config_.cdc_en ? active_[1] & 3 : 0;
    out.cd_range = config_.cdc_en ? (active_[1] >> 8) & 0xFF : 0;
    out.recentre_en = active_[SHADOW_EQ_CTRL] & 1;
    out.reseed_en = (active_[SHADOW_EQ_CTRL] >> 1) & 1;
    out.track_en = (active_[SHADOW_EQ_CTRL] >> 2) & 1;
    out.wj_en = active_[SHADOW_CPR_CTRL] & 1;
    out.wj_thr = int((active_[SHADOW_CPR_CTRL] >> 8) & 31);
    out.cd_span = config_.cdc_en ? active_[2] : 0;
    uint32_t skew = active_[3];
    out.skew = (skew & 0x1F) | (((skew >> 8) & 0x1F) << 5) | (((skew >> 16) & 0x1F) << 10) | (((skew >> 24) & 0x1F) << 15);
    out.los_level = active_[4];
    out.tone_thr = active_[5];
    out.foe_len = active_[6];
    out.pa_len = active_[7];
  }

  uint32_t status_word() const {
    const Sampled& s = sampled_;
    return uint32_t(state_ == ST_LOCKED) | uint32_t(s.los) << 1 | uint32_t(s.fe_settled) << 2 |
           uint32_t(s.tim_lock) << 3 | uint32_t(s.eq_conv) << 4 | uint32_t(s.frm_sync) << 5 |
           uint32_t(s.tap_limit) << 6 |
           uint32_t(state_) << 8 | uint32_t(cause_) << 12 | sticky_ | uint32_t(s.pa_mode) << 24;
  }

  static bool skew_ok(uint32_t value) {
    for (int f = 0; f < 4; ++f) {
      int field = int((value >> (8 * f)) & 0x1F);
      if (field & 0x10) field -= 32;
      if (field < -8 || field > 8) return false;
    }
    return true;
  }

  // the action edge of a transfer
  void action(const CtlIn& in, uint32_t& clear, bool& start, bool& stop, bool& commit, bool& latch,
              bool& read_slip, bool& read_retry) {
    const uint32_t a = in.paddr & 0xFFF;
    const bool write = in.pwrite;
    const uint32_t data = in.pwdata;
    read_data_ = 0;
    error_ = false;
    auto fail = [&]() { error_ = true; read_data_ = 0; };

    if (a & 3) return fail();
    if (a >= REG_SNAP_CTRL && a <= REG_SNAP_DATA && !snap_en_) return fail();
    bool cd_register = a == REG_CD_CTRL || a == REG_CD_SPAN || a == REG_CD_EST || a == REG_TIMEOUT + 4 * ST_CD_SCAN;
    if (cd_register && !config_.cdc_en) return fail();

    int shadow = shadow_index(a);
    if (shadow >= 0) {
      if (!write) {
        read_data_ = shadow_[shadow];
        return;
      }
      uint32_t value = data & shadow_mask(shadow);
      if (a == REG_MODE && ((value & 3) == 3 || ((value & 3) == MOD_64QAM && !config_.qam64_en))) return fail();
      if (a == REG_CD_CTRL && (value & 3) == 3) return fail();
      if (a == REG_SKEW && !skew_ok(value)) return fail();
      shadow_[shadow] = value;
      return;
    }

    switch (a) {
      case REG_BUILD:
        if (write) return fail();
        read_data_ = uint32_t(config_.spc & 0xFF) | uint32_t(config_.nfft & 0xFFFF) << 8 |
                     uint32_t(config_.cdc_en) << 24 | uint32_t(config_.qam64_en) << 25 | uint32_t(snap_en_) << 26 |
                     1u << 27;
        return;
      case REG_STATUS:
        if (write) return fail();
        read_data_ = status_word();
        latch = true;
        return;
      case REG_ACQ_CTRL:
        if (!write) return;
        if ((data & 1) && (data & 2)) return fail();
        start = data & 1;
        stop = (data >> 1) & 1;
        commit = (data >> 2) & 1;
        latch = latch || ((data >> 3) & 1);
        return;
      case REG_INT_STATUS:
        if (write) clear = data & 0xFFF;
        else read_data_ = int_status_;
        return;
      case REG_INT_ENABLE:
        if (write) int_enable_ = data & 0xFFF;
        else read_data_ = int_enable_;
        return;
      case REG_SNR_EST: case REG_FO_EST: case REG_CD_EST:
        if (write) return fail();
        read_data_ = a == REG_SNR_EST ? mon_snr_ : (a == REG_FO_EST ? sign20(mon_fo_) : sign12(mon_cd_));
        return;
      case REG_DGD_EST:
        if (write) return fail();
        read_data_ = mon_dgd_;
        return;
      case REG_SNAP_CTRL:
        if (!write) {
          read_data_ = snap_ctrl_ | uint32_t(snap_armed_) << 16 | uint32_t(snap_busy_) << 17 | uint32_t(snap_done_) << 18;
          return;
        }
        if (snap_busy_ || (data & 3) == 3) return fail();
        snap_write_ = true;
        snap_write_data_ = data;
        return;
      case REG_SNAP_ADDR:
        if (write) snap_addr_next_ = int(data & 0x1FFF);
        else read_data_ = uint32_t(snap_addr_);
        return;
      case REG_SNAP_DATA:
        if (write || snap_busy_) return fail();
        read_data_ = (uint32_t(snap_ram_[snap_addr_].im) & 0xFFFF) << 16 | (uint32_t(snap_ram_[snap_addr_].re) & 0xFFFF);
        snap_addr_next_ = (snap_addr_ + 1) % 8192;
        return;
      case REG_RESEED_CNT:
        if (write) return fail();
        read_data_ = reseed_cnt_;
        read_reseed_ = true;
        return;
      case REG_DQ_CNT:
        if (write) return fail();
        read_data_ = dq_cnt_;
        read_dq_ = true;
        return;
      case REG_SLIP_CNT:
        if (write) return fail();
        read_data_ = slip_cnt_;
        read_slip = true;
        return;
      case REG_RETRY_CNT:
        if (write) return fail();
        read_data_ = retry_cnt_;
        read_retry = true;
        return;
      case REG_CLIP_CNT: case REG_CLIP_CNT + 4: case REG_CLIP_CNT + 8: case REG_CLIP_CNT + 12:
        if (write) return fail();
        read_data_ = in.clip_cnt[(a >> 2) & 3];
        return;
      default:
        return fail();
    }
  }

  static uint32_t sign20(uint32_t v) { return (v & 0x80000) ? (v | 0xFFF00000u) : (v & 0xFFFFF); }
  static uint32_t sign12(uint32_t v) { return (v & 0x800) ? (v | 0xFFFFF000u) : (v & 0xFFF); }

  uint32_t timeout_of(int state) const { return active_[10 + state - 1]; }

  // One beat into the row register. A row holds 2P entries per polarization
  // and reaches the buffer when it is full, so a symbol row takes two beats.
  void snap_take(const CtlIn& in) {
    const int src = int(snap_ctrl_ & 3);
    const int row_len = 2 * config_.spc;
    const int n = src == 0 ? row_len : config_.spc;
    const std::vector<Cplx<int>>* data = in.tap_data[src];
    for (int pol = 0; pol < 2; ++pol)
      for (int lane = 0; lane < n; ++lane) {
        Cplx<int> entry{};
        if (data && int(data->size()) >= 2 * n) entry = (*data)[size_t(pol * n + lane)];
        entry.re = sign_extend(entry.re, 10);
        entry.im = sign_extend(entry.im, 10);
        snap_row_[size_t(pol * row_len + (snap_beats_ * n + lane) % row_len)] = entry;
      }
    if (src == 0 || snap_beats_ % 2 == 1) {
      const int row = snap_beats_ * n / row_len;
      for (int pol = 0; pol < 2; ++pol)
        for (int w = 0; w < row_len; ++w)
          snap_ram_[size_t(pol * SNAP_ENTRIES + row * row_len + w)] = snap_row_[size_t(pol * row_len + w)];
    }
    ++snap_beats_;
  }

  static int sign_extend(int v, int bits) {
    const int m = 1 << bits;
    v &= m - 1;
    return v >= m / 2 ? v - m : v;
  }

  void dgd_step(const CtlIn& in) {
    const int k = int(dgd_clock_ % 64);
    if (k == 0) dgd_x_ = dgd_yr_ = dgd_yi_ = dgd_e_ = 0;
    if (k < 15) {
      Cplx<int64_t> h[4];
      for (int f = 0; f < 4; ++f)
        if (in.taps && int(in.taps->size()) >= 60) h[f] = (*in.taps)[f * 15 + k];
      auto power = [](const Cplx<int64_t>& v) { return v.re * v.re + v.im * v.im; };
      // the Y row moved by the frame offset difference, two taps a symbol
      const int delta = sampled_.frm_sync ? sign_extend(sampled_.tb_offset[1] - sampled_.tb_offset[0], 5) : 0;
      const int64_t weight_x = k - 7, weight_y = k - 7 + 2 * delta;
      const int64_t power_x = power(h[0]) - power(h[1]), power_y = power(h[2]) - power(h[3]);
      const int64_t cross_x_re = h[0].re * h[1].re + h[0].im * h[1].im;
      const int64_t cross_y_re = h[2].re * h[3].re + h[2].im * h[3].im;
      const int64_t cross_x_im = h[0].re * h[1].im - h[0].im * h[1].re;
      const int64_t cross_y_im = h[2].re * h[3].im - h[2].im * h[3].re;
      dgd_x_ += weight_x * power_x + weight_y * power_y;
      dgd_yr_ += weight_x * cross_x_re + weight_y * cross_y_re;
      dgd_yi_ += weight_x * cross_x_im + weight_y * cross_y_im;
      dgd_e_ += power(h[0]) + power(h[1]) + power(h[2]) + power(h[3]);
    }
    if (k == 14) {
      uint64_t u = uint64_t(std::llabs(dgd_x_)), v = uint64_t(std::llabs(2 * dgd_yr_)),
               w = uint64_t(std::llabs(2 * dgd_yi_)), e = uint64_t(dgd_e_);
      while (u >= (1u << 15) || v >= (1u << 15) || w >= (1u << 15) || e >= (1u << 15)) {
        u >>= 1;
        v >>= 1;
        w >>= 1;
        e >>= 1;
      }
      uint64_t sum = u * u + v * v + w * w;
      uint64_t root = uint64_t(std::sqrt(double(sum)));
      while (root * root > sum) --root;
      while ((root + 1) * (root + 1) <= sum) ++root;
      dgd_result_ = e == 0 ? 0 : uint32_t(std::min<uint64_t>(65535, 256 * root / e));
    }
    if (k == 63) live_dgd_ = dgd_result_;
    ++dgd_clock_;
  }

  // true when a rule fires, so that d restarts even on re-entry
  bool sequence(int& next, int& cause, bool& timeout, bool& quality) {
    const Sampled& s = sampled_;
    const int st = state_;
    const bool after_scan = st >= ST_CD_SCAN && st <= ST_LOCKED;
    const bool after_cma = st >= ST_EQ_CMA && st <= ST_LOCKED;
    const int mod = int(active_[0] & 3);
    const bool scan = config_.cdc_en && (active_[1] & 3) == 2;
    if (after_scan && s.los) { next = ST_SIGNAL; cause = CAUSE_LOS; return true; }
    if (after_cma && s.gb_overflow) { next = ST_TIMING; cause = CAUSE_OVERFLOW; return true; }
    if (after_cma && s.tim_loss) { next = ST_TIMING; cause = CAUSE_TIMING; return true; }
    if ((st == ST_EQ_DD || st == ST_LOCKED) && s.frm_loss) { next = ST_FRAME; cause = CAUSE_FRAME; return true; }
    if ((st == ST_EQ_DD || st == ST_LOCKED) && collapse_flag_) {
      next = ST_EQ_RDE;
      cause = CAUSE_QUALITY;
      quality = true;
      return true;
    }
    if (st == ST_CD_SCAN && s.cd_fail && depth_ >= 4) { next = ST_SIGNAL; cause = CAUSE_CD_FAIL; return true; }
    if (depth_ >= 4) {
      switch (st) {
        case ST_SIGNAL: if (!s.los && s.fe_settled) { next = scan ? ST_CD_SCAN : ST_TIMING; return true; } break;
        case ST_CD_SCAN: if (s.cd_done) { next = ST_TIMING; return true; } break;
        case ST_TIMING: if (s.tim_lock) { next = ST_EQ_CMA; return true; } break;
        case ST_EQ_CMA: if (s.eq_conv) { next = ST_FO_COARSE; return true; } break;
        case ST_FO_COARSE: if (s.fo_done) { next = mod == MOD_QPSK ? ST_FRAME : ST_EQ_RDE; return true; } break;
        case ST_EQ_RDE: if (dwell_flag_) { next = ST_FRAME; return true; } break;
        case ST_FRAME: if (s.frm_sync && s.dq_ok) { next = ST_EQ_DD; return true; } break;
        case ST_EQ_DD: if (dwell_flag_ && s.dq_ok) { next = ST_LOCKED; return true; } break;
        default: break;
      }
    }
    if (st >= ST_SIGNAL && st <= ST_EQ_DD && timeout_flag_) {
      next = ST_SIGNAL;
      cause = CAUSE_TIMEOUT;
      timeout = true;
      return true;
    }
    return false;
  }

  Config config_;
  bool rst_copy_ = true;
  uint32_t reseed_cnt_ = 0, dq_cnt_ = 0;
  bool read_reseed_ = false, read_dq_ = false;
  uint32_t run_ = 0;  // consecutive clocks of bad decisions in EQ_DD and LOCKED, up to the last one
  bool collapse_flag_ = false;
  bool snap_en_ = true;
  uint32_t mon_dgd_ = 0, live_dgd_ = 0, dgd_result_ = 0;
  int64_t dgd_clock_ = 0, dgd_x_ = 0, dgd_yr_ = 0, dgd_yi_ = 0, dgd_e_ = 0;
  uint32_t snap_ctrl_ = 0, snap_write_data_ = 0;
  bool snap_armed_ = false, snap_busy_ = false, snap_done_ = false, snap_write_ = false;
  int snap_addr_ = 0, snap_addr_next_ = -1, snap_beats_ = 0, snap_needed_ = 0, snap_tail_ = 0;
  // the buffer keeps its content through reset
  std::vector<Cplx<int>> snap_ram_, snap_row_;
  int phase_ = 0;
  bool setup_in_reset_ = false;
  uint32_t shadow_[SHADOWS], active_[SHADOWS];
  int state_ = ST_IDLE, cause_ = CAUSE_NONE;
  uint32_t depth_ = 0;
  bool timeout_flag_ = false, dwell_flag_ = false;
  uint32_t int_status_ = 0, int_enable_ = 0, sticky_ = 0;
  uint32_t slip_cnt_ = 0, retry_cnt_ = 0;
  uint32_t mon_snr_ = 0, mon_fo_ = 0, mon_cd_ = 0, live_snr_ = 0;
  bool acq_restart_ = false;
  SnrStage snr_pipe_[SNR_STAGES];
  uint32_t read_data_ = 0;
  bool error_ = false;
  Sampled sampled_, previous_;
};

}  // namespace dvk
