// Standalone reference model: runs a channel vector directory and writes stream dumps
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <iostream>
#include <regex>
#include <sstream>
#include <string>
#include <sys/stat.h>

#include "dvk_top.h"

using namespace dvk;

static int usage() {
  std::fprintf(stderr,
               "usage: dvk_model --vec DIR --out DIR [--nfft N] [--mod 0|1|2] [--skew XI XQ YI YQ]\n"
               "                 [--los-level L] [--cd-span EIGHTHS] [--cd-mode M] [--cd-range R] [--no-cdc] [--no-firmware] [--tone-thr T] [--foe-len L]\n"
               "                 [--frm-checks | --no-frm-checks] [--eq-ctrl V] [--pilots] [--pa-len N] [--cpr-ctrl V] [--float]\n"
               "                 [--monitors FILE] [--timing FILE] [--quality FILE] [--dq-thr V] [--rde-dwell C] [--dd-dwell C]\n");
  return 2;
}

static bool header_int(const std::string& text, const std::string& key, int& value) {
  std::smatch match;
  std::regex pattern("\"" + key + "\":\\s*(-?[0-9]+)");
  if (!std::regex_search(text, match, pattern)) return false;
  value = std::stoi(match[1]);
  return true;
}

static bool read_beat(const std::string& line, int lanes, AdcBeat& beat) {
  std::istringstream fields(line);
  std::string valid, hex[4];
  fields >> valid >> hex[0] >> hex[1] >> hex[2] >> hex[3];
  if (!fields || (valid != "0" && valid != "1")) return false;
  beat.valid = valid == "1";
  for (int t = 0; t < 4; ++t) {
    if (int(hex[t].size()) != 2 * lanes) return false;
    beat.code[t].resize(lanes);
    for (int l = 0; l < lanes; ++l) {
      // lane 0 is the last byte of the printed bus
      int at = 2 * (lanes - 1 - l);
      int value = std::stoi(hex[t].substr(at, 2), nullptr, 16);
      beat.code[t][l] = value >= 128 ? value - 256 : value;
    }
  }
  return true;
}

template <class A, class Words>
static void dump(std::ostream& file, int64_t clock, bool valid, bool suspect, const Words& words) {
  if (!valid) return;
  file << clock << " 1 " << int(suspect) << ' ';
  if (A::exact) {
    file << bus_hex(pack_complex(words, 10), int(words.size()) * 20);
  } else {
    for (auto& s : words) file << A::real(s.re) << ' ' << A::real(s.im) << ' ';
  }
  file << '\n';
}

// registers the bring-up writes when given (negative: left at reset)
struct FirmwareOptions {
  int foe_len = -1;
  int eq_ctrl = -1;
  int pa_len = -1;
  int cpr_ctrl = -1;
  int64_t dq_thr = -1;
  int rde_dwell = -1;
  int dd_dwell = -1;
  bool pilots = false;
};

constexpr uint32_t CPR_CTRL_ADDRESS = 0x054;

// The customer's bring-up: configuration, ACQ_START, then STATUS polled every 256 clocks.
class Firmware {
 public:
  Firmware(const Config& config, const FirmwareOptions& options, bool monitor_reads) : monitor_reads_(monitor_reads) {
    uint32_t skew = 0;
    for (int t = 0; t < 4; ++t) skew |= uint32_t(config.skew[t] & 0x1F) << (8 * t);
    queue_.push_back({true, REG_MODE, uint32_t(config.mod) | (options.pilots ? 0x10u : 0u)});
    if (config.cdc_en) {
      queue_.push_back({true, REG_CD_CTRL, uint32_t(config.cd_mode & 3) | uint32_t(config.cd_range & 0xFF) << 8});
      queue_.push_back({true, REG_CD_SPAN, uint32_t(config.cd_span) & 0xFFF});
    }
    queue_.push_back({true, REG_SKEW, skew});
    queue_.push_back({true, REG_LOS_LEVEL, uint32_t(config.los_level)});
    if (config.tone_thr >= 0) queue_.push_back({true, REG_TONE_THR, uint32_t(config.tone_thr)});
    if (options.foe_len >= 0) queue_.push_back({true, REG_FOE_LEN, uint32_t(options.foe_len)});
    if (options.pa_len >= 0) queue_.push_back({true, REG_PA_LEN, uint32_t(options.pa_len)});
    if (options.cpr_ctrl >= 0) queue_.push_back({true, CPR_CTRL_ADDRESS, uint32_t(options.cpr_ctrl)});
    if (options.eq_ctrl >= 0) queue_.push_back({true, REG_EQ_CTRL, uint32_t(options.eq_ctrl)});
    if (options.dq_thr >= 0) queue_.push_back({true, REG_DQ_THR, uint32_t(options.dq_thr)});
    if (options.rde_dwell >= 0) queue_.push_back({true, REG_RDE_DWELL, uint32_t(options.rde_dwell)});
    if (options.dd_dwell >= 0) queue_.push_back({true, REG_DD_DWELL, uint32_t(options.dd_dwell)});
    queue_.push_back({true, REG_ACQ_CTRL, 1});
  }

  ApbIn drive(int64_t clock) {
    if (phase_ == 0 && queue_.empty() && clock % 256 == 0) {
      queue_.push_back({false, REG_STATUS, 0});
      // the set that this STATUS read latches
      if (monitor_reads_)
        for (uint32_t address : {REG_SNR_EST, REG_FO_EST, REG_CD_EST, REG_DGD_EST}) queue_.push_back({false, address, 0});
    }
    ApbIn apb;
    if (queue_.empty()) return apb;
    const auto& t = queue_.front();
    apb.psel = true;
    apb.penable = phase_ > 0;
    apb.pwrite = t.write;
    apb.paddr = t.address;
    apb.pwdata = t.data;
    if (++phase_ == 3) {
      phase_ = 0;
      queue_.pop_front();
    }
    return apb;
  }

 private:
  struct Transfer {
    bool write;
    uint32_t address, data;
  };
  std::deque<Transfer> queue_;
  int phase_ = 0;
  bool monitor_reads_ = false;
};

template <class A>
static int run(const Config& config, const std::string& vec, const std::string& out_dir, bool use_firmware,
               const FirmwareOptions& options, const std::string& monitors, const std::string& timing,
               const std::string& quality) {
  std::ifstream adc(vec + "/adc.txt");
  if (!adc) {
    std::fprintf(stderr, "dvk_model: cannot read %s/adc.txt\n", vec.c_str());
    return 1;
  }
  mkdir(out_dir.c_str(), 0755);
  const char* names[] = {"fe", "cdc", "rsm", "meq", "foe", "cpr", "frm"};
  std::ofstream files[7];
  for (int i = 0; i < 7; ++i) {
    files[i].open(out_dir + "/" + names[i] + ".txt");
    files[i] << "# clock valid suspect words (pol*lanes+lane, {Q,I} 10-bit)\n";
  }
  std::ofstream llr(out_dir + "/llr.txt"), status(out_dir + "/status.txt");
  llr << "# clock start erasures(lane order X then Y) llrs(slot 0 first, per symbol)\n";
  status << "# clock seq_state los fe_settled tim_lock eq_conv fo_done frm_sync fo_est cd_est prdata_of_status\n";

  Top<A> top(config);
  Firmware firmware(config, options, !monitors.empty());
  std::ofstream monitor_file;
  if (!monitors.empty()) {
    monitor_file.open(monitors);
    monitor_file << "# R clock seq_state address prdata, for every register read\n"
                 << "# F clock start symbols (pol*P+lane, I Q), for every framer output beat\n";
  }
  std::ofstream timing_file;
  if (!timing.empty()) {
    timing_file.open(timing);
    timing_file << "# clock seq_state mu step gb_overflow, for every timing word\n";
  }
  std::ofstream quality_file;
  if (!quality.empty()) {
    quality_file.open(quality);
    quality_file << "# clock seq_state dq_valid dq_level, every 64 clocks\n";
  }
  const int lanes = 2 * config.spc;
  std::string line;
  int64_t clock = 0, line_number = 0;
  int last_state = -1;
  while (std::getline(adc, line)) {
    ++line_number;
    AdcBeat beat;
    if (!read_beat(line, lanes, beat)) {
      std::fprintf(stderr, "dvk_model: bad adc line %lld\n", (long long)line_number);
      return 1;
    }
    ApbIn apb = use_firmware ? firmware.drive(clock) : ApbIn{};
    auto out = top.step(beat, apb);
    dump<A>(files[0], clock, out.fe.valid, out.fe.suspect, out.fe.smp);
    dump<A>(files[1], clock, out.cdc.valid, out.cdc.suspect, out.cdc.smp);
    dump<A>(files[2], clock, out.rsm.valid, out.rsm.suspect, out.rsm.smp);
    dump<A>(files[3], clock, out.meq.valid, out.meq.suspect, out.meq.sym);
    dump<A>(files[4], clock, out.foe.valid, out.foe.suspect, out.foe.sym);
    dump<A>(files[5], clock, out.cpr.valid, out.cpr.suspect, out.cpr.sym);
    dump<A>(files[6], clock, out.frm.valid, false, out.frm.sym);
    if (out.llr.valid) {
      llr << clock << ' ' << int(out.llr.start) << ' ';
      for (auto e : out.llr.erase) llr << int(e);
      for (auto v : out.llr.llr) llr << ' ' << A::real(v);
      llr << '\n';
    }
    if (quality_file.is_open() && clock % 64 == 0)
      quality_file << clock << ' ' << out.ctl.seq_state << ' ' << int(out.dq_valid) << ' ' << out.dq_level << '\n';
    if (timing_file.is_open() && out.tim.valid)
      timing_file << clock << ' ' << out.ctl.seq_state << ' ' << out.tim.mu << ' ' << out.tim.step << ' '
                  << int(out.gb_overflow) << '\n';
    if (monitor_file.is_open()) {
      if (out.ctl.pready && !apb.pwrite)
        monitor_file << "R " << clock << ' ' << out.ctl.seq_state << ' ' << apb.paddr << ' ' << out.ctl.prdata << '\n';
      if (out.frm.valid) {
        monitor_file << "F " << clock << ' ' << int(out.frm.start);
        for (auto& s : out.frm.sym) monitor_file << ' ' << A::real(s.re) << ' ' << A::real(s.im);
        monitor_file << '\n';
      }
    }
    if (out.ctl.seq_state != last_state || (out.ctl.pready && !apb.pwrite)) {
      status << clock << ' ' << out.ctl.seq_state << ' ' << int(out.los) << ' ' << int(out.fe_settled) << ' '
             << int(out.tim_lock) << ' ' << int(out.eq_conv) << ' ' << int(out.fo_done) << ' ' << int(out.frm_sync)
             << ' ' << out.fo_est << ' ' << out.cd_est << ' ' << out.ctl.prdata << '\n';
      last_state = out.ctl.seq_state;
    }
    ++clock;
  }
  std::printf("dvk_model: %lld clocks, final state %d, timing words discarded %lld, empty pops %lld, frm slips %lld -> %s\n",
              (long long)clock, last_state, (long long)top.timing_words_discarded(), (long long)top.timing_fifo_empty(),
              (long long)top.frm_slips(), out_dir.c_str());
  if (config.frm_checks) {
    const auto& n = top.frm_checks();
    std::printf("dvk_model: frm checks none %lld good %lld turn %lld bad %lld, hard failures %lld; slots decided %lld, "
                "released %lld, erased by release %lld, misaligned %lld, slip %lld, winner jump %lld; slips confirmed %lld\n",
                (long long)n.result[0], (long long)n.result[1], (long long)n.result[2], (long long)n.result[3],
                (long long)n.hard, (long long)n.decided, (long long)n.released, (long long)n.failed,
                (long long)n.misaligned, (long long)n.slip, (long long)n.jump, (long long)n.confirmed);
  }
  return 0;
}

int main(int argc, char** argv) {
  std::string vec, out_dir;
  Config config;
  bool use_float = false, use_firmware = true;
  FirmwareOptions options;
  std::string monitors, timing, quality;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--vec" && i + 1 < argc) vec = argv[++i];
    else if (arg == "--out" && i + 1 < argc) out_dir = argv[++i];
    else if (arg == "--nfft" && i + 1 < argc) config.nfft = std::atoi(argv[++i]);
    else if (arg == "--mod" && i + 1 < argc) config.mod = std::atoi(argv[++i]);
    else if (arg == "--los-level" && i + 1 < argc) config.los_level = std::atoi(argv[++i]);
    else if (arg == "--cd-span" && i + 1 < argc) config.cd_span = std::atoi(argv[++i]);
    else if (arg == "--cd-mode" && i + 1 < argc) config.cd_mode = std::atoi(argv[++i]);
    else if (arg == "--cd-range" && i + 1 < argc) config.cd_range = std::atoi(argv[++i]);
    else if (arg == "--no-cdc") config.cdc_en = false;
    else if (arg == "--frm-checks") config.frm_checks = true;
    else if (arg == "--no-frm-checks") config.frm_checks = false;
    else if (arg == "--skew" && i + 4 < argc) for (int t = 0; t < 4; ++t) config.skew[t] = std::atoi(argv[++i]);
    else if (arg == "--float") use_float = true;
    else if (arg == "--no-firmware") use_firmware = false;
    else if (arg == "--tone-thr" && i + 1 < argc) config.tone_thr = std::atoi(argv[++i]);
    else if (arg == "--foe-len" && i + 1 < argc) options.foe_len = std::atoi(argv[++i]);
    else if (arg == "--eq-ctrl" && i + 1 < argc) options.eq_ctrl = std::atoi(argv[++i]);
    else if (arg == "--pilots") options.pilots = true;
    else if (arg == "--pa-len" && i + 1 < argc) options.pa_len = std::atoi(argv[++i]);
    else if (arg == "--cpr-ctrl" && i + 1 < argc) options.cpr_ctrl = int(std::strtol(argv[++i], nullptr, 0));
    else if (arg == "--dq-thr" && i + 1 < argc) options.dq_thr = std::strtoll(argv[++i], nullptr, 0);
    else if (arg == "--rde-dwell" && i + 1 < argc) options.rde_dwell = std::atoi(argv[++i]);
    else if (arg == "--dd-dwell" && i + 1 < argc) options.dd_dwell = std::atoi(argv[++i]);
    else if (arg == "--monitors" && i + 1 < argc) monitors = argv[++i];
    else if (arg == "--quality" && i + 1 < argc) quality = argv[++i];
    else if (arg == "--timing" && i + 1 < argc) timing = argv[++i];
    else return usage();
  }
  if (vec.empty() || out_dir.empty()) return usage();

  std::ifstream header_file(vec + "/header.json");
  std::stringstream header;
  header << header_file.rdbuf();
  if (!header_file || !header_int(header.str(), "spc", config.spc)) {
    std::fprintf(stderr, "dvk_model: no spc in %s/header.json\n", vec.c_str());
    return 1;
  }
  return use_float ? run<Float>(config, vec, out_dir, use_firmware, options, monitors, timing, quality)
                   : run<Fixed>(config, vec, out_dir, use_firmware, options, monitors, timing, quality);
}
