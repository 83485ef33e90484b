// DPI-C wrapper: one model instance, stepped by each ADC push
#include "dvk_model_dpi.h"

#include <cstring>
#include <memory>

#include "dvk_top.h"

namespace {

std::unique_ptr<dvk::Top<dvk::Fixed>> model;
dvk::Config config;
dvk::TopOut<int64_t> last;
dvk::ApbIn apb;
int follow_state = -1;

std::vector<int> unpack_codes(const uint32_t* bus, int lanes) {
  std::vector<int> codes(lanes);
  for (int l = 0; l < lanes; ++l) {
    int bit = 8 * l;
    int value = (bus[bit / 32] >> (bit % 32)) & 0xFF;
    codes[l] = value >= 128 ? value - 256 : value;
  }
  return codes;
}

void put_field(std::vector<uint32_t>& bus, int bit, uint64_t value, int width) {
  for (int b = 0; b < width; ++b, ++bit)
    if ((value >> b) & 1) bus[bit / 32] |= 1u << (bit % 32);
}

std::vector<uint32_t> pack_flags(const std::vector<uint8_t>& flags, int count, int width) {
  std::vector<uint32_t> bus((count * width + 31) / 32, 0);
  for (int i = 0; i < count && i < int(flags.size()); ++i) put_field(bus, i * width, flags[i], width);
  return bus;
}

// complex words of a beat, zeros when the beat is not valid
template <class Words>
std::vector<uint32_t> pack_words(bool valid, const Words& words, size_t count, int width) {
  Words padded(count);
  if (valid)
    for (size_t k = 0; k < count && k < words.size(); ++k) padded[k] = words[k];
  return dvk::pack_complex(padded, width);
}

}  // namespace

extern "C" int dvk_model_open(int spc, int nfft, int cdc_en, int qam64_en, int snap_en, int mod,
                              int cd_span) {
  config = dvk::Config{};
  config.spc = spc;
  config.nfft = nfft;
  config.cdc_en = cdc_en != 0;
  config.qam64_en = qam64_en != 0;
  config.snap_en = snap_en != 0;
  config.mod = mod;
  config.cd_span = cd_span;
  model = std::make_unique<dvk::Top<dvk::Fixed>>(config);
  last = dvk::TopOut<int64_t>{};
  follow_state = -1;
  return 0;
}

extern "C" void dvk_model_config_skew(int xi, int xq, int yi, int yq) {
  config.skew[0] = xi;
  config.skew[1] = xq;
  config.skew[2] = yi;
  config.skew[3] = yq;
  model = std::make_unique<dvk::Top<dvk::Fixed>>(config);
}

extern "C" void dvk_model_close(void) { model.reset(); }

extern "C" void dvk_model_reset(void) {
  if (model) model->reset();
  last = dvk::TopOut<int64_t>{};
}

extern "C" void dvk_model_follow(int state) { follow_state = state; }

extern "C" void dvk_model_push_adc(int valid, const uint32_t* xi, const uint32_t* xq, const uint32_t* yi,
                                   const uint32_t* yq) {
  if (!model) return;
  dvk::AdcBeat beat;
  beat.valid = valid != 0;
  const uint32_t* buses[4] = {xi, xq, yi, yq};
  for (int t = 0; t < 4; ++t) beat.code[t] = unpack_codes(buses[t], 2 * config.spc);
  last = model->step(beat, apb, follow_state);
}

extern "C" void dvk_model_apb(int psel, int penable, int pwrite, int paddr, int pwdata) {
  apb.psel = psel != 0;
  apb.penable = penable != 0;
  apb.pwrite = pwrite != 0;
  apb.paddr = uint32_t(paddr);
  apb.pwdata = uint32_t(pwdata);
}

// Copies the stream's bus of the current clock into data; returns its valid bit, or -1 for a
// stream the model does not produce or a buffer that is too small.
extern "C" int dvk_model_pull(const char* stream, uint32_t* data, int words) {
  if (!model) return -1;
  const int spc = config.spc;
  const int grad = spc < 16 ? spc : 16;
  const std::string name = stream;
  std::vector<uint32_t> bus;
  bool valid = false;

  // forward streams
  if (name == "fe" || name == "cdc" || name == "rsm") {
    const auto& s = name == "fe" ? last.fe : (name == "cdc" ? last.cdc : last.rsm);
    valid = s.valid;
    bus = pack_words(valid, s.smp, 4 * spc, 10);
  } else if (name == "meq" || name == "foe" || name == "cpr") {
    const auto& s = name == "meq" ? last.meq : (name == "foe" ? last.foe : last.cpr);
    valid = s.valid;
    bus = pack_words(valid, s.sym, 2 * spc, 10);
  } else if (name == "cpr_jump") {
    valid = last.cpr.valid;
    std::vector<uint8_t> jump = last.cpr.jump;
    if (jump.empty()) jump.assign(2 * spc, 0);
    bus = pack_flags(valid ? jump : std::vector<uint8_t>(), 2 * spc, 1);
  } else if (name == "frm") {
    valid = last.frm.valid;
    bus = pack_words(valid, last.frm.sym, 2 * spc, 10);
  } else if (name == "frm_erase" || name == "frm_known") {
    valid = last.frm.valid;
    bus = pack_flags(valid ? (name == "frm_erase" ? last.frm.erase : last.frm.known) : std::vector<uint8_t>(), 2 * spc, 1);
  } else if (name == "frm_ref") {
    valid = last.frm.valid;
    bus = pack_flags(valid ? last.frm.ref : std::vector<uint8_t>(), 2 * spc, 2);

    // side streams of the front end
  } else if (name == "bin") {
    valid = last.bin_valid;
    bus = pack_words(valid, last.bins, 2 * config.nfft, 12);
  } else if (name == "tim") {
    valid = last.tim.valid;
    bus.assign(1, 0);
    if (valid) {
      put_field(bus, 0, uint64_t(last.tim.mu), 16);
      put_field(bus, 16, uint64_t(last.tim.step), 16);
    }
  } else if (name == "tone") {
    valid = last.tone_valid;
    bus.assign(1, 0);
    if (valid) put_field(bus, 0, uint64_t(last.tone), 16);

    // equalizer loop
  } else if (name == "win") {
    valid = last.meq.valid;
    bus = pack_words(valid, last.meq.window, 2 * (2 * grad + 14), 10);
  } else if (name == "taps") {
    valid = last.taps.valid;
    bus = pack_words(valid, last.taps.tap, 4 * 15, 12);
  } else if (name == "dec") {
    valid = last.dec.valid;
    bus = pack_words(valid, last.dec.decision, 2 * grad, 10);
  } else if (name == "dec_phasor") {
    valid = last.dec.valid;
    bus = pack_words(valid, last.dec.phasor, 2 * grad, 12);

    // LLR port
  } else if (name == "llr") {
    valid = last.llr.valid;
    bus.assign((2 * spc * 30 + 31) / 32, 0);
    for (int i = 0; valid && i < 2 * spc * 6 && i < int(last.llr.llr.size()); ++i)
      put_field(bus, 5 * i, uint64_t(last.llr.llr[i]) & 0x1F, 5);
  } else if (name == "tuser") {
    valid = last.llr.valid;
    bus.assign((2 * spc + 1 + 31) / 32, 0);
    if (valid) {
      put_field(bus, 0, last.llr.start ? 1 : 0, 1);
      for (int i = 0; i < 2 * spc && i < int(last.llr.erase.size()); ++i) put_field(bus, i + 1, last.llr.erase[i], 1);
    }

    // monitors
  } else if (name == "clip_cnt") {
    valid = true;
    bus.assign(4, 0);
    for (int i = 0; i < 4; ++i) bus[i] = last.clip_cnt[i];
  } else {
    return -1;
  }
  if (int(bus.size()) > words) return -1;
  std::memset(data, 0, sizeof(uint32_t) * words);
  std::memcpy(data, bus.data(), sizeof(uint32_t) * bus.size());
  return valid ? 1 : 0;
}

// Status of the current clock by name; -1 for a name the model does not produce.
extern "C" int dvk_model_status(const char* name) {
  if (!model) return -1;
  const std::string n = name;
  auto word16 = [](int64_t low, int64_t high) { return int((uint32_t(low) & 0xFFFF) | (uint32_t(high) & 0xFFFF) << 16); };
  if (n == "fe_suspect") return last.fe.valid && last.fe.suspect;
  if (n == "cdc_suspect") return last.cdc.valid && last.cdc.suspect;
  if (n == "rsm_suspect") return last.rsm.valid && last.rsm.suspect;
  if (n == "meq_suspect") return last.meq.valid && last.meq.suspect;
  if (n == "foe_suspect") return last.foe.valid && last.foe.suspect;
  if (n == "cpr_suspect") return last.cpr.valid && last.cpr.suspect;
  if (n == "meq_beat") return last.meq.valid ? last.meq.beat : 0;
  if (n == "foe_beat") return last.foe.valid ? last.foe.beat : 0;
  if (n == "cpr_beat") return last.cpr.valid ? last.cpr.beat : 0;
  if (n == "dec_beat") return last.dec.valid ? last.dec.beat : 0;
  if (n == "cpr_scale") return int((uint32_t(last.scale[0]) & 0x3FFF) | (uint32_t(last.scale[1]) & 0x3FFF) << 14);
  if (n == "frm_start") return last.frm.valid && last.frm.start;
  if (n == "bin_bank") return last.bin_valid ? last.bin_bank : 0;
  if (n == "bin_offset") return last.bin_valid ? last.bin_offset : 0;
  if (n == "tone_bank") return last.tone_valid ? last.tone_bank : 0;
  if (n == "tap_offset") return last.taps.valid ? last.taps.offset : 0;
  if (n == "cd_est") return last.cd_est;
  if (n == "cd_done") return last.cd_done;
  if (n == "cd_fail") return last.cd_fail;
  if (n == "tim_lock") return last.tim_lock;
  if (n == "tim_loss") return last.tim_loss;
  if (n == "gb_overflow") return last.gb_overflow;
  if (n == "eq_conv") return last.eq_conv;
  if (n == "fo_done") return last.fo_done;
  if (n == "fo_est") return last.fo_est;
  if (n == "frm_sync") return last.frm_sync;
  if (n == "mon_valid") return last.mon_valid;
  if (n == "sig_pow") return word16(last.sig_pow[0], last.sig_pow[1]);
  if (n == "noise_var") return word16(last.noise_var[0], last.noise_var[1]);
  if (n == "seq_state") return last.ctl.seq_state;
  if (n == "force_erase") return last.ctl.force_erase;
  if (n == "acq_restart") return last.ctl.acq_restart;
  if (n == "prdata") return int(last.ctl.prdata);
  if (n == "pready") return last.ctl.pready;
  if (n == "pslverr") return last.ctl.pslverr;
  if (n == "irq") return last.ctl.irq;
  if (n == "los") return last.los;
  if (n == "fe_settled") return last.fe_settled;
  return -1;
}
