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

std::vector<int> unpack_codes(const uint32_t* bus, int lanes) {
  std::vector<int> codes(lanes);
  for (int l = 0; l < lanes; ++l) {
    int bit = 8 * l;
    int value = (bus[bit / 32] >> (bit % 32)) & 0xFF;
    codes[l] = value >= 128 ? value - 256 : value;
  }
  return codes;
}

}  // namespace

extern "C" int dvk_model_open(int spc, int nfft, int cdc_en, int qam64_en, int mod, int cd_span) {
  config = dvk::Config{};
  config.spc = spc;
  config.nfft = nfft;
  config.cdc_en = cdc_en != 0;
  config.qam64_en = qam64_en != 0;
  config.mod = mod;
  config.cd_span = cd_span;
  model = std::make_unique<dvk::Top<dvk::Fixed>>(config);
  last = dvk::TopOut<int64_t>{};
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

extern "C" void dvk_model_push_adc(int valid, const uint32_t* xi, const uint32_t* xq, const uint32_t* yi,
                                   const uint32_t* yq) {
  if (!model) return;
  dvk::AdcBeat beat;
  beat.valid = valid != 0;
  const uint32_t* buses[4] = {xi, xq, yi, yq};
  for (int t = 0; t < 4; ++t) beat.code[t] = unpack_codes(buses[t], 2 * config.spc);
  last = model->step(beat, apb);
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
  auto copy = [&](const std::vector<uint32_t>& bus) {
    if (int(bus.size()) > words) return false;
    std::memset(data, 0, sizeof(uint32_t) * words);
    std::memcpy(data, bus.data(), sizeof(uint32_t) * bus.size());
    return true;
  };
  const dvk::SampleBeat<int64_t>* samples = nullptr;
  if (std::strcmp(stream, "fe") == 0) samples = &last.fe;
  if (std::strcmp(stream, "cdc") == 0) samples = &last.cdc;
  if (std::strcmp(stream, "rsm") == 0) samples = &last.rsm;
  if (samples) {
    if (!copy(dvk::pack_complex(samples->valid ? samples->smp : std::vector<dvk::Cplx<int64_t>>(4 * config.spc), 10)))
      return -1;
    return samples->valid ? 1 : 0;
  }
  const dvk::SymbolBeat<int64_t>* symbols = nullptr;
  if (std::strcmp(stream, "meq") == 0) symbols = &last.meq;
  if (std::strcmp(stream, "foe") == 0) symbols = &last.foe;
  if (std::strcmp(stream, "cpr") == 0) symbols = &last.cpr;
  if (symbols) {
    if (!copy(dvk::pack_complex(symbols->valid ? symbols->sym : std::vector<dvk::Cplx<int64_t>>(2 * config.spc), 10)))
      return -1;
    return symbols->valid ? 1 : 0;
  }
  if (std::strcmp(stream, "frm") == 0) {
    if (!copy(dvk::pack_complex(last.frm.valid ? last.frm.sym : std::vector<dvk::Cplx<int64_t>>(2 * config.spc), 10)))
      return -1;
    return last.frm.valid ? 1 : 0;
  }
  if (std::strcmp(stream, "llr") == 0 || std::strcmp(stream, "tuser") == 0) {
    std::vector<uint32_t> bus;
    const int lanes = 2 * config.spc;
    if (stream[0] == 'l') {
      bus.assign((lanes * 30 + 31) / 32, 0);
      for (int i = 0; last.llr.valid && i < lanes * 6; ++i) {
        uint32_t field = uint32_t(last.llr.llr[i]) & 0x1F;
        for (int b = 0; b < 5; ++b)
          if ((field >> b) & 1) bus[(5 * i + b) / 32] |= 1u << ((5 * i + b) % 32);
      }
    } else {
      bus.assign((lanes + 1 + 31) / 32, 0);
      if (last.llr.valid) {
        bus[0] |= last.llr.start ? 1u : 0u;
        for (int i = 0; i < lanes; ++i)
          if (last.llr.erase[i]) bus[(i + 1) / 32] |= 1u << ((i + 1) % 32);
      }
    }
    if (!copy(bus)) return -1;
    return last.llr.valid ? 1 : 0;
  }
  return -1;
}

// Status of the current clock by name; -1 for a name the model does not produce.
extern "C" int dvk_model_status(const char* name) {
  if (!model) return -1;
  if (std::strcmp(name, "fe_suspect") == 0) return last.fe.valid && last.fe.suspect;
  if (std::strcmp(name, "cdc_suspect") == 0) return last.cdc.valid && last.cdc.suspect;
  if (std::strcmp(name, "cd_est") == 0) return last.cd_est;
  if (std::strcmp(name, "tim_lock") == 0) return last.tim_lock;
  if (std::strcmp(name, "eq_conv") == 0) return last.eq_conv;
  if (std::strcmp(name, "fo_done") == 0) return last.fo_done;
  if (std::strcmp(name, "fo_est") == 0) return last.fo_est;
  if (std::strcmp(name, "frm_sync") == 0) return last.frm_sync;
  if (std::strcmp(name, "seq_state") == 0) return last.ctl.seq_state;
  if (std::strcmp(name, "prdata") == 0) return int(last.ctl.prdata);
  if (std::strcmp(name, "pready") == 0) return last.ctl.pready;
  if (std::strcmp(name, "pslverr") == 0) return last.ctl.pslverr;
  if (std::strcmp(name, "irq") == 0) return last.ctl.irq;
  if (std::strcmp(name, "los") == 0) return last.los;
  if (std::strcmp(name, "fe_settled") == 0) return last.fe_settled;
  return -1;
}
