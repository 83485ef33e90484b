// Steps the reference model's control unit over the inputs of a ctl_unit trace
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "dvk_ctl.h"

using namespace dvk;

static bool read_entries(const std::string& field, size_t count, std::vector<Cplx<int>>& entries) {
  std::istringstream in(field);
  std::string first;
  if (!(in >> first) || first == "-") return false;
  in.clear();
  in.str(field);
  entries.assign(count, Cplx<int>{});
  for (auto& e : entries) in >> e.re >> e.im;
  if (!in) {
    std::fprintf(stderr, "ctl_step: short entry list\n");
    std::exit(1);
  }
  return true;
}

int main(int argc, char** argv) {
  if (argc < 5) {
    std::fprintf(stderr, "usage: ctl_step TRACE OUTPUT SPC NFFT [nocdc] [noqam64] [nosnap]\n");
    return 2;
  }
  Config config;
  config.spc = std::atoi(argv[3]);
  config.nfft = std::atoi(argv[4]);
  bool snap = true;
  for (int i = 5; i < argc; ++i) {
    const std::string option = argv[i];
    if (option == "nocdc") config.cdc_en = false;
    else if (option == "noqam64") config.qam64_en = false;
    else if (option == "nosnap") snap = false;
  }
  config.snap_en = snap;
  Ctl ctl(config);
  ctl.set_snapshot_built(snap);

  std::ifstream trace(argv[1]);
  std::ofstream out(argv[2]);
  if (!trace || !out) {
    std::fprintf(stderr, "ctl_step: cannot open the trace or the output\n");
    return 1;
  }
  const size_t spc = size_t(config.spc);
  std::vector<Cplx<int64_t>> taps(60);
  std::vector<Cplx<int>> stream[3];
  std::string line;
  long clock = 0;
  while (std::getline(trace, line)) {
    std::vector<std::string> parts;
    std::stringstream split(line);
    std::string part;
    while (std::getline(split, part, '|')) parts.push_back(part);
    if (parts.size() < 6) {
      std::fprintf(stderr, "ctl_step: clock %ld has %zu fields, not 7\n", clock, parts.size());
      return 1;
    }

    // scalar inputs
    std::istringstream fields(parts[0]);
    CtlIn c;
    int rst_n, psel, penable, pwrite, mon_valid;
    unsigned long long paddr, pwdata, mask, sig, noise, clip[4];
    long long fo, cd;
    fields >> rst_n >> psel >> penable >> pwrite >> paddr >> pwdata >> mask >> fo >> cd >> mon_valid >> sig >> noise;
    for (auto& v : clip) fields >> v;
    int dq_valid, dq_level, pa_mode, tb_offset[2];
    fields >> dq_valid >> dq_level >> pa_mode >> tb_offset[0] >> tb_offset[1];
    if (!fields) {
      std::fprintf(stderr, "ctl_step: bad input field at clock %ld\n", clock);
      return 1;
    }
    c.rst_n = rst_n;
    c.psel = psel;
    c.penable = penable;
    c.pwrite = pwrite;
    c.paddr = uint32_t(paddr);
    c.pwdata = uint32_t(pwdata);
    bool* flags[16] = {&c.los,      &c.fe_settled, &c.cd_done,   &c.cd_fail,     &c.tim_lock, &c.tim_loss,
                       &c.eq_conv,  &c.fo_done,    &c.frm_sync,  &c.frm_loss,    &c.frm_degen, &c.frm_slip,
                       &c.gb_overflow, &c.frm_slip_y, &c.tap_limit, &c.reseed_event};
    for (int i = 0; i < 16; ++i) *flags[i] = (mask >> i) & 1;
    c.fo_est = int32_t(fo);
    c.cd_est = int32_t(cd);
    c.mon_valid = mon_valid;
    c.sig_pow = uint32_t(sig);
    c.noise_var = uint32_t(noise);
    for (int i = 0; i < 4; ++i) c.clip_cnt[i] = uint32_t(clip[i]);
    c.dq_valid = dq_valid;
    c.dq_level = dq_level;
    c.pa_mode = pa_mode;
    c.tb_offset[0] = tb_offset[0];
    c.tb_offset[1] = tb_offset[1];

    // tap bus, held between changes
    std::vector<Cplx<int>> bus;
    if (read_entries(parts[1], 60, bus))
      for (size_t k = 0; k < 60; ++k) taps[k] = {bus[k].re, bus[k].im};
    c.taps = &taps;

    // snapshot tap streams
    const size_t entries[3] = {4 * spc, 2 * spc, 2 * spc};
    for (int t = 0; t < 3; ++t) {
      c.tap_beat[t] = read_entries(parts[2 + t], entries[t], stream[t]);
      c.tap_data[t] = &stream[t];
    }

    const int flags_before = ctl.sequencer_flags();
    auto r = ctl.step(c);
    int clear = 0;
    for (int i = 0; i < 4; ++i) clear |= int(r.clip_clear[i]) << i;
    out << r.prdata << ' ' << int(r.pready) << ' ' << int(r.pslverr) << ' ' << int(r.irq) << ' ' << r.seq_state << ' '
        << int(r.force_erase) << ' ' << int(r.acq_restart) << ' ' << clear << ' ' << (r.mode & 3) << ' '
        << ((r.mode >> 4) & 1) << ' ' << r.cd_ctrl << ' ' << r.cd_span << ' ' << r.cd_range << ' ' << r.skew << ' '
        << r.los_level << ' ' << r.tone_thr << ' ' << r.foe_len << ' ' << r.pa_len << ' ' << int(r.recentre_en) << ' '
        << int(r.reseed_en) << ' ' << int(r.track_en) << ' ' << int(r.wj_en) << ' ' << r.wj_thr << ' ' << flags_before << '\n';
    ++clock;
  }
  return 0;
}
