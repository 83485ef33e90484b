// Chain of the unit models, stepped once per clock
#pragma once
#include <cmath>
#include <cstdint>
#include <string>
#include <vector>

#include "dvk_arith.h"
#include "dvk_cdc.h"
#include "dvk_cpr.h"
#include "dvk_ctl.h"
#include "dvk_dmp.h"
#include "dvk_fe.h"
#include "dvk_foe.h"
#include "dvk_frm.h"
#include "dvk_meq.h"
#include "dvk_mup.h"
#include "dvk_rsm.h"
#include "dvk_ted.h"
#include "dvk_types.h"

namespace dvk {

// Pack complex words {Q, I} of the given width, index 0 in the low bits.
template <class V>
std::vector<uint32_t> pack_complex(const std::vector<Cplx<V>>& words, int width) {
  std::vector<uint32_t> bus((words.size() * 2 * width + 31) / 32, 0);
  auto put = [&](size_t bit, int64_t value) {
    uint64_t field = uint64_t(value) & ((uint64_t(1) << width) - 1);
    for (int i = 0; i < width; ++i, ++bit)
      if ((field >> i) & 1) bus[bit / 32] |= uint32_t(1) << (bit % 32);
  };
  for (size_t k = 0; k < words.size(); ++k) {
    put(k * 2 * width, std::llround(double(words[k].re)));
    put(k * 2 * width + width, std::llround(double(words[k].im)));
  }
  return bus;
}

inline std::string bus_hex(const std::vector<uint32_t>& bus, int bits) {
  static const char digits[] = "0123456789abcdef";
  std::string text;
  for (int nibble = (bits + 3) / 4 - 1; nibble >= 0; --nibble) {
    int bit = nibble * 4;
    text += digits[(bus[bit / 32] >> (bit % 32)) & 0xF];
  }
  return text;
}

// One clock of every boundary stream that the model produces
template <class V>
struct TopOut {
  SampleBeat<V> fe;
  SampleBeat<V> cdc;
  SampleBeat<V> rsm;
  SymbolBeat<V> meq;
  SymbolBeat<V> foe;
  SymbolBeat<V> cpr;
  FrameBeat<V> frm;
  LlrBeat<V> llr;
  TapSet<V> taps;
  DecisionBeat<V> dec;
  V scale[2] = {0, 0};  // CPR m_scale, a_X and a_Y
  bool bin_valid = false;
  int bin_bank = 0;
  int bin_offset = 0;
  std::vector<Cplx<V>> bins;
  TimingWord tim;
  bool tone_valid = false;
  int tone_bank = 0;
  bool tim_loss = false;
  bool gb_overflow = false;
  int cd_est = 0;
  bool cd_done = false;
  bool cd_fail = false;
  int tone = 0;
  bool los = true;
  bool fe_settled = false;
  bool tim_lock = false;
  bool eq_conv = false;
  bool dq_valid = false;
  int dq_level = 0;
  int pa_mode = 0;
  bool fo_done = false;
  int fo_est = 0;
  bool frm_sync = false;
  int frm_slip = 0;  // bit o: slip counted on output polarization o
  bool mon_valid = false;
  V sig_pow[2] = {0, 0};
  V noise_var[2] = {0, 0};
  uint32_t clip_cnt[4] = {0, 0, 0, 0};
  CtlOut ctl;
};

struct ApbIn {
  bool psel = false, penable = false, pwrite = false;
  uint32_t paddr = 0, pwdata = 0;
};

// Every unit sees the outputs that the others present in the same clock. Feedback
// values (taps, residual phase, frequency correction, sequencer state) come from
// registers, so each unit first presents and then takes its inputs.
template <class A>
class Top {
 public:
  using V = typename A::V;

  explicit Top(const Config& config)
      : config_(config), ctl_(config), fe_(config), cdc_(config), ted_(config), rsm_(config), meq_(config),
        mup_(config), foe_(config), cpr_(config), frm_(config), dmp_(config) {
    ctl_.set_snapshot_built(config.snap_en);
  }

  void reset() {
    CtlIn low;
    low.rst_n = false;
    ctl_.step(low);
    fe_.reset();
    cdc_.reset();
    ted_.reset();
    rsm_.reset();
    meq_.reset();
    mup_.reset();
    foe_.reset();
    cpr_.reset();
    frm_.reset();
    dmp_.reset();
    held_taps_.clear();
  }

  // A non-negative state_override replaces the sequencer state that the units see, so the
  // front end can be checked against a design whose later units take other paths.
  TopOut<V> step(const AdcBeat& adc, const ApbIn& apb, int state_override = -1) {
    TopOut<V> out;
    const CtlOut cfg = ctl_.outputs();
    const int state = state_override >= 0 ? state_override : cfg.seq_state;
    const int mod = int(cfg.mode & 3);
    const bool restart = cfg.acq_restart;
    out.ctl = cfg;

    // configuration from the active registers
    int skew[4];
    for (int t = 0; t < 4; ++t) skew[t] = int((cfg.skew >> (5 * t)) & 0x1F);
    fe_.configure(skew, int(cfg.los_level));
    dmp_.set_modulation(mod);
    frm_.set_modulation(int(cfg.mode & 3));

    // clip counter clear in the first access clock of a CLIP_CNT read
    bool clear[4] = {false, false, false, false};
    if (apb.psel && apb.penable && !apb.pwrite && apb_phase_ == 1 && (apb.paddr & ~0xCu) == REG_CLIP_CNT)
      clear[(apb.paddr >> 2) & 3] = true;

    auto fe = fe_.step(adc, clear);
    out.fe = fe.beat;
    out.los = fe.los;
    out.fe_settled = fe.settled;
    for (int i = 0; i < 4; ++i) out.clip_cnt[i] = fe.clip_cnt[i];

    int cd_span = int(cfg.cd_span & 0xFFF);
    if (cd_span >= 2048) cd_span -= 4096;
    auto cdc = cdc_.step(fe.beat, int(cfg.cd_ctrl & 3), cd_span, state, int(cfg.cd_range));
    out.cdc = cdc.beat;
    out.bin_valid = cdc.bin_valid;
    out.bin_bank = cdc.bin_bank;
    out.bins = cdc.bins;
    out.bin_offset = cdc.offset;
    out.cd_est = cdc.cd_est;
    out.cd_done = cdc.cd_done;
    out.cd_fail = cdc.cd_fail;

    BinBeat bins;
    bins.valid = cdc.bin_valid;
    bins.bank = cdc.bin_bank;
    bins.offset = cdc.offset;
    if (bins.valid)
      for (const auto& b : cdc.bins) bins.bins.push_back({std::llround(A::real(b.re)), std::llround(A::real(b.im))});
    auto ted = ted_.step(bins, state, int(cfg.tone_thr));
    out.tone = ted.tone;
    out.tone_valid = ted.tone_valid;
    out.tone_bank = ted.tone_bank;
    cdc_.tone(ted.tone_valid, ted.tone, ted.tone_bank);
    out.tim = ted.word;
    out.tim_lock = ted.tim_lock;
    out.tim_loss = ted.tim_loss;

    auto rsm = rsm_.step(cdc.beat, ted.word, restart);
    out.rsm = rsm.beat;
    out.gb_overflow = rsm.overflow;
    ted_.overflow(rsm.overflow);

    auto taps = mup_.present();
    out.taps = taps.taps;
    if (taps.taps.valid) {
      held_taps_.resize(taps.taps.tap.size());
      for (size_t k = 0; k < held_taps_.size(); ++k)
        held_taps_[k] = {std::llround(A::real(taps.taps.tap[k].re)), std::llround(A::real(taps.taps.tap[k].im))};
    }
    out.eq_conv = taps.eq_conv;
    out.dq_valid = taps.dq_valid;
    out.dq_level = taps.dq_level;
    auto meq = meq_.step(rsm.beat, taps.taps);
    out.meq = meq;

    auto foe = foe_.present();
    out.foe = foe.beat;
    out.fo_est = foe.fo_est;
    out.fo_done = foe.fo_done;
    cpr_.configure((cfg.mode >> 4) & 1, int(cfg.pa_len & 15), cfg.wj_en, cfg.wj_thr);
    auto cpr = cpr_.step(foe.beat, foe.phasor, mod, state);
    out.cpr = cpr.beat;
    out.dec = cpr.dec;
    out.scale[0] = cpr.scale[0];
    out.scale[1] = cpr.scale[1];
    out.pa_mode = cpr.pa_mode;
    mup_.advance(state, mod, meq, cpr.dec, restart, cfg.recentre_en, cfg.reseed_en, cfg.track_en,
                 {int(std::llround(A::real(cpr.scale[0]))), int(std::llround(A::real(cpr.scale[1])))});

    auto frm = frm_.step(cpr.beat, cpr.mode, state);
    cpr_.request_slip(frm.slip_valid, frm.slip_pol, frm.slip_turn);
    Timebase tb;
    tb.offset[0] = frm.offset[0];
    tb.offset[1] = frm.offset[1];
    tb.swap = frm.swap;
    tb.conj = frm.conj;
    tb.sync = frm.sync_bits;
    cpr_.timebase(tb);
    out.frm = frm.beat;
    out.frm_slip = frm.frm_slip;
    out.frm_sync = frm.frm_sync;
    foe_.advance(meq, state, int(cfg.foe_len), cpr.res_valid, cpr.res_phase, frm.fcorr_valid, frm.fcorr_sign);

    auto dmp = dmp_.step(frm.beat, cfg.force_erase, frm.frm_sync);
    out.llr = dmp.beat;
    out.mon_valid = dmp.mon_valid;
    for (int p = 0; p < 2; ++p) {
      out.sig_pow[p] = dmp.sig_pow[p];
      out.noise_var[p] = dmp.noise_var[p];
    }

    // the CPR's scale targets read the DMP's output registers of this clock
    cpr_.scale_targets(dmp.sig_pow, dmp.noise_var, frm.swap);

    // register file and sequencer take the status of this clock
    CtlIn status;
    status.psel = apb.psel;
    status.penable = apb.penable;
    status.pwrite = apb.pwrite;
    status.paddr = apb.paddr;
    status.pwdata = apb.pwdata;
    status.los = fe.los;
    status.fe_settled = fe.settled;
    status.cd_done = cdc.cd_done;
    status.cd_fail = cdc.cd_fail;
    status.tim_lock = ted.tim_lock;
    status.tim_loss = ted.tim_loss;
    status.eq_conv = taps.eq_conv;
    status.tap_limit = taps.tap_limit;
    status.reseed_event = taps.reseed_event;
    status.dq_valid = taps.dq_valid;
    status.dq_level = taps.dq_level;
    status.pa_mode = cpr.pa_mode;
    status.fo_done = foe.fo_done;
    status.frm_sync = frm.frm_sync;
    status.frm_loss = frm.frm_loss;
    status.frm_degen = frm.frm_degen;
    status.frm_slip = frm.frm_slip & 1;
    status.frm_slip_y = (frm.frm_slip >> 1) & 1;
    status.tb_offset[0] = frm.offset[0];
    status.tb_offset[1] = frm.offset[1];
    status.gb_overflow = rsm.overflow;
    status.fo_est = foe.fo_est;
    status.cd_est = cdc.cd_est;
    status.mon_valid = dmp.mon_valid;
    status.sig_pow =
        uint32_t(std::llround(A::real(dmp.mon_sig_pow[0]))) | uint32_t(std::llround(A::real(dmp.mon_sig_pow[1]))) << 16;
    status.noise_var =
        uint32_t(std::llround(A::real(dmp.mon_noise_var[0]))) | uint32_t(std::llround(A::real(dmp.mon_noise_var[1]))) << 16;
    for (int i = 0; i < 4; ++i) status.clip_cnt[i] = fe.clip_cnt[i];
    status.taps = &held_taps_;
    status.tap_beat[0] = fe.beat.valid;
    status.tap_beat[1] = meq.valid;
    status.tap_beat[2] = cpr.beat.valid;
    snap_entries(fe.beat.valid, fe.beat.smp, snap_data_[0]);
    snap_entries(meq.valid, meq.sym, snap_data_[1]);
    snap_entries(cpr.beat.valid, cpr.beat.sym, snap_data_[2]);
    for (int t = 0; t < 3; ++t) status.tap_data[t] = &snap_data_[t];
    out.ctl = ctl_.step(status);
    apb_phase_ = (apb.psel && !apb.penable) ? 1 : (apb.psel && apb.penable && apb_phase_ == 1 ? 2 : 0);

    // acq_restart acts at the end of its clock
    if (restart) {
      fe_.restart();
      cdc_.restart();
      ted_.restart();
      meq_.restart();
      foe_.restart();
      cpr_.restart();
      frm_.restart();
      dmp_.restart();
    }
    return out;
  }

  const Config& config() const { return config_; }
  const CdcScan& scan() const { return cdc_.scan(); }
  int64_t timing_words_discarded() const { return rsm_.discarded(); }
  int64_t timing_fifo_empty() const { return rsm_.empty_pops(); }
  int64_t frm_slips() const { return frm_.slips(); }
  const typename Frm<A>::CheckCounts& frm_checks() const { return frm_.check_counts(); }

 private:
  Config config_;
  Ctl ctl_;
  Fe<A> fe_;
  Cdc<A> cdc_;
  Ted ted_;
  Rsm<A> rsm_;
  Meq<A> meq_;
  Mup<A> mup_;
  Foe<A> foe_;
  Cpr<A> cpr_;
  Frm<A> frm_;
  Dmp<A> dmp_;
  int apb_phase_ = 0;
  std::vector<Cplx<int64_t>> held_taps_;  // tap bus between strobes, zero before the first
  std::vector<Cplx<int>> snap_data_[3];  // snapshot tap streams of this clock, as integers

  static void snap_entries(bool valid, const std::vector<Cplx<V>>& words, std::vector<Cplx<int>>& entries) {
    entries.clear();
    if (!valid) return;
    for (const auto& w : words) entries.push_back({int(std::llround(A::real(w.re))), int(std::llround(A::real(w.im)))});
  }
};

}  // namespace dvk
