// Top-level tests of two ends joined by the loop model.
#include <chrono>
#include <ctime>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include <fcntl.h>
#include <sys/stat.h>
#include <sys/wait.h>
#include <unistd.h>

#include "link_bench.h"
#include "link_regs.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using namespace linkbench;

namespace {

constexpr uint64_t kColdStartSymbols = 300000;  // requirement: cold start to data mode
constexpr double kSnrWindowDb = 0.5;             // requirement: slicer SNR against the model
constexpr double kErleDb = 50.0;                 // requirement: echo return loss enhancement
constexpr double kPhaseMeanSteps = 2.0;          // requirement: mean phase from the optimum, 1/128 UI
constexpr double kPhaseJitterSteps = 1.0;        // requirement: RMS jitter, 1/128 UI
constexpr uint64_t kTrackSymbols = 500000;       // requirement: window of the phase targets
constexpr uint64_t kPollSymbols = 1000;
constexpr uint64_t kStallSymbols = 1000;  // no receive beat in data mode for this long fails
constexpr uint64_t kSettleSymbols = 10000;  // data mode before the steady-state measurements
constexpr uint64_t kCoverSettleSymbols = 2000;  // data mode before the window of a cover run

// OPTIONS
struct Options {
  std::string test = "link_cold_start";
  std::string channel_dir = "build/channel";
  std::string model_dir;
  std::string loop = "loop1";
  int rate = -1;           // rate step of the run, the loop's own in the receiver model unless given
  std::string beta_file;  // beta table written at the start, as generated for the run's rate
  int64_t los_level = -1;  // CFG_LOS.LEVEL at both ends for diagnosis, the reset value if negative
  uint32_t timer_divisor = 1;  // test timers: activation timers at their reset values over this
  uint64_t seed = 1;
  double ppm_master = 20.0;
  double ppm_slave = -30.0;
  bool ppm_given = false;
  uint64_t budget_symbols = kColdStartSymbols;
  uint64_t traffic_symbols = 100000;  // the requirement's SNR window
  bool traffic_given = false;
  bool noise = true;
  bool impulse = false;
  uint64_t max_cycles = 0;
  bool mm_z = false;               // tracking on M&M on z (cfg.seq.track_mm_z)
  int master_loop_gear = -1;       // CFG_SEQ.MASTER_LOOP_GEAR at both ends, the reset value if negative
  uint64_t trace_symbols = 0;     // status dump period, 0 for none
  uint64_t snapshot_symbols = 0;  // coefficient snapshot of both ends at this symbol, 0 for none
  std::vector<std::string> branches;  // cases forked from the cold start at data mode
  std::string out_dir;                // test build folder, which holds one folder a case
  bool branch_only = false;           // end once the forked cases have ended
  bool branches_serial = false;       // fork each case only after the one before has ended
};

bool plusarg(const char* arg, const char* name, std::string& value) {
  size_t length = std::strlen(name);
  if (arg[0] != '+' || std::strncmp(arg + 1, name, length) != 0 || arg[1 + length] != '=') return false;
  value = arg + 2 + length;
  return true;
}

Options parse(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    std::string value;
    if (plusarg(argv[i], "test", value)) options.test = value;
    if (plusarg(argv[i], "channel", value)) options.channel_dir = value;
    if (plusarg(argv[i], "model", value)) options.model_dir = value;
    if (plusarg(argv[i], "loop", value)) options.loop = value;
    if (plusarg(argv[i], "rate", value)) options.rate = std::stoi(value);
    if (plusarg(argv[i], "beta", value)) options.beta_file = value;
    if (plusarg(argv[i], "los_level", value)) options.los_level = std::stoll(value, nullptr, 0);
    if (plusarg(argv[i], "timers", value)) options.timer_divisor = static_cast<uint32_t>(std::stoul(value));
    if (plusarg(argv[i], "seed", value)) options.seed = std::stoull(value);
    if (plusarg(argv[i], "ppm_master", value)) {
      options.ppm_master = std::stod(value);
      options.ppm_given = true;
    }
    if (plusarg(argv[i], "ppm_slave", value)) {
      options.ppm_slave = std::stod(value);
      options.ppm_given = true;
    }
    if (plusarg(argv[i], "budget", value)) options.budget_symbols = std::stoull(value);
    if (plusarg(argv[i], "traffic", value)) {
      options.traffic_symbols = std::stoull(value);
      options.traffic_given = true;
    }
    if (plusarg(argv[i], "noise", value)) options.noise = value != "0";
    if (plusarg(argv[i], "impulse", value)) options.impulse = value != "0";
    if (plusarg(argv[i], "max_cycles", value)) options.max_cycles = std::stoull(value);
    if (plusarg(argv[i], "mm_z", value)) options.mm_z = value != "0";
    if (plusarg(argv[i], "master_loop_gear", value)) options.master_loop_gear = std::stoi(value);
    if (plusarg(argv[i], "trace", value)) options.trace_symbols = std::stoull(value);
    if (plusarg(argv[i], "snapshot", value)) options.snapshot_symbols = std::stoull(value);
    if (plusarg(argv[i], "branches", value)) {
      std::istringstream names(value);
      for (std::string name; std::getline(names, name, ',');)
        if (!name.empty()) options.branches.push_back(name);
    }
    if (plusarg(argv[i], "out", value)) options.out_dir = value;
    if (plusarg(argv[i], "branch_only", value)) options.branch_only = value != "0";
    if (plusarg(argv[i], "branches_serial", value)) options.branches_serial = value != "0";
  }
  return options;
}

// CHECKS
class Checks {
 public:
  int count = 0;
  int failed = 0;
  bool expect(bool condition, const std::string& what) {
    ++count;
    if (!condition) ++failed;
    std::printf("%s: %s\n", condition ? "check" : "CHECK FAILED", what.c_str());
    std::fflush(stdout);
    return condition;
  }
};

std::string fixed(double value, int digits) {
  char text[64];
  std::snprintf(text, sizeof(text), "%.*f", digits, value);
  return text;
}

// TEST CONTEXT
class LinkTest {
 public:
  LinkTest(const Options& test_options, const BenchSettings& bench_settings, const EndSettings& master,
           const EndSettings& slave)
      : options(test_options), bench(bench_settings, master, slave) {
    bench.on_edge = [this](int index) { watch(index); };
  }

  const Options& options;
  Bench bench;
  Checks checks;
  uint64_t last_beat_cycle[2] = {0, 0};  // also the cycle of the last rise of o_link_up
  bool was_up[2] = {false, false};
  uint32_t last_status[2] = {0xffffffffu, 0xffffffffu};
  bool poll_busy[2] = {false, false};
  uint64_t next_poll = 24000;  // first status reads after reset and configuration
  uint64_t next_trace = 24000;
  uint64_t rx_count[2] = {0, 0};
  bool stall_watch = true;
  bool collect_snr = false;  // average the SNR register at every poll
  double snr_sum[2] = {0.0, 0.0};  // mean square error over symbol power, averaged linearly
  uint64_t snr_count[2] = {0, 0};
  bool snapshot_started = false;
  bool measured = false;  // a measurement window was opened
  bool reported = false;
  bool resumed = false;                // continues from the converged state of a cold start
  std::function<void()> on_converged;  // runs once, when both ends first reach data mode
  uint32_t data_const = (GDF_CFG_COMMON_RESET & GDF_CFG_COMMON_DATA_CONST_MASK) >> GDF_CFG_COMMON_DATA_CONST_SHIFT;
  int rate = 0;               // rate step both ends are configured to
  std::vector<uint32_t> beta;  // beta table to write, empty for the reset values

  std::string name(int end) const { return bench.ends[end]->settings.name; }
  int clocks(int end) const { return kClocksPerSymbol[bench.ends[end]->rate]; }

  // Phase log from the status registers and the receive progress watchdog.
  void watch(int index) {
    End& end = *bench.ends[index];
    bool up = bench.link_up(index);
    if (up && !was_up[index]) last_beat_cycle[index] = end.cycle;
    was_up[index] = up;
    if (end.stats.rx_beats != rx_count[index] || end.rx_stall) {
      rx_count[index] = end.stats.rx_beats;
      last_beat_cycle[index] = end.cycle;
    }
    if (stall_watch && bench.link_up(index) && !end.rx_stall && !end.in_reset() &&
        end.cycle - last_beat_cycle[index] > kStallSymbols * static_cast<uint64_t>(clocks(index)))
      bench.fail("watchdog: " + name(index) + " in data mode with no receive beat for " +
                 std::to_string(kStallSymbols) + " symbols");
    if (index == 0 && options.trace_symbols > 0 && end.cycle >= next_trace) {
      next_trace = end.cycle + options.trace_symbols * static_cast<uint64_t>(clocks(0));
      for (int i = 0; i < 2; ++i)
        if (!bench.ends[i]->in_reset()) trace(i);
    }
    if (index == 0 && options.snapshot_symbols > 0 && !snapshot_started &&
        end.cycle >= options.snapshot_symbols * static_cast<uint64_t>(clocks(0))) {
      snapshot_started = true;
      for (int i = 0; i < 2; ++i) snapshot(i);
    }
    if (index != 0 || end.cycle < next_poll) return;
    next_poll = end.cycle + kPollSymbols * static_cast<uint64_t>(clocks(0));
    for (int i = 0; i < 2; ++i) {
      if (poll_busy[i] || bench.ends[i]->in_reset()) continue;
      if (collect_snr && bench.link_up(i))
        bench.read_async(i, regs::kSnr.addr, [this, i](uint32_t word, bool) {
          snr_sum[i] += std::pow(10.0, -0.025 * regs::kSnr.get(word));
          ++snr_count[i];
        });
      poll_busy[i] = true;
      bench.read_async(i, regs::kPhase.addr, [this, i](uint32_t word, bool) {
        poll_busy[i] = false;
        if (word == last_status[i]) return;
        uint32_t old = last_status[i];
        last_status[i] = word;
        if (old != 0xffffffffu && regs::kPhase.get(old) == regs::kPhase.get(word) &&
            regs::kDataMode.get(old) == regs::kDataMode.get(word))
          return;
        std::ostringstream text;
        text << name(i) << ": phase " << regs::phase_name(regs::kPhase.get(word)) << ", cause "
             << regs::kCause.get(word) << ", data mode " << regs::kDataMode.get(word) << ", echo converged "
             << regs::kEchoConv.get(word) << ", margin " << regs::kMarginOk.get(word) << ", loss of signal "
             << regs::kLos.get(word);
        bench.log(text.str());
      });
    }
  }

  // Status dump of one end for diagnosis, read without stopping the run.
  void trace(int index) {
    static const uint32_t addrs[] = {GDF_STATUS_OFFSET, GDF_AGC_OFFSET,  GDF_GAIN_OFFSET, GDF_MSE_OFFSET,
                                     GDF_POWER_OFFSET,  GDF_FREQ_OFFSET, GDF_PHASE_OFFSET};
    constexpr size_t count = sizeof(addrs) / sizeof(addrs[0]);
    auto words = std::make_shared<std::vector<uint32_t>>();
    for (size_t k = 0; k < count; ++k) {
      bench.read_async(index, addrs[k], [this, index, words](uint32_t word, bool) {
        words->push_back(word);
        if (words->size() != count) return;
        const std::vector<uint32_t>& w = *words;
        char text[320];
        std::snprintf(text, sizeof(text),
                      "%s: status 0x%05x phase %s pga %u norm %u index %u atten %u g 0x%04x c-1 %d mse %u snr %.2f "
                      "resid %u input %u freq %d steps %d realign %u",
                      name(index).c_str(), w[0], regs::phase_name(regs::kPhase.get(w[0])), regs::kPgaCode.get(w[1]),
                      (w[1] >> GDF_AGC_NORM_SHIFT_SHIFT) & 0xf, (w[1] >> GDF_AGC_BETA_INDEX_SHIFT) & 0xf,
                      (w[1] >> GDF_AGC_ATTEN_SHIFT) & 0xff, w[2] & 0xffff, static_cast<int16_t>(w[2] >> 16),
                      regs::kMse.get(w[3]), 0.25 * regs::kSnr.get(w[3]), regs::kResidPower.get(w[4]),
                      regs::kInputPower.get(w[4]), static_cast<int32_t>(w[5] << 8) >> 8,
                      static_cast<int16_t>(regs::kPhaseCount.get(w[6])), regs::kRealign.get(w[6]));
        EndStats& stats = bench.ends[index]->stats;
        double dac_rms = stats.dac_window ? std::sqrt(stats.dac_square / stats.dac_window) : 0.0;
        double adc_rms = stats.adc_window ? std::sqrt(stats.adc_square / stats.adc_window) : 0.0;
        stats.dac_square = stats.adc_square = 0.0;
        stats.dac_window = stats.adc_window = 0;
        bench.log(std::string(text) + " dac_rms " + fixed(dac_rms, 1) + " adc_rms " + fixed(adc_rms, 1));
      });
    }
  }

  // Coefficient snapshot of one end for diagnosis: request it, wait out the capture, read the window.
  void snapshot(int index) {
    bench.log(name(index) + ": coefficient snapshot requested");
    ApbOp request;
    request.write = true;
    request.addr = GDF_CTRL_OFFSET;
    request.data = GDF_CTRL_SNAP_REQ_MASK;
    request.done = [this, index](uint32_t, bool) {
      End& end = *bench.ends[index];
      end.on_cycle_after = end.cycle + 4000;
      end.at_cycle = [this, index] { read_snapshot(index); };
    };
    bench.ends[index]->apb.push(request);
  }

  void read_snapshot(int index) {
    auto words = std::make_shared<std::vector<uint32_t>>(GDF_SNAP_COUNT, 0);
    auto count = std::make_shared<uint32_t>(0);
    for (uint32_t n = 0; n < GDF_SNAP_COUNT; ++n) {
      bench.read_async(index, GDF_SNAP_OFFSET(n), [this, index, words, count, n](uint32_t word, bool) {
        (*words)[n] = word;
        if (++*count != GDF_SNAP_COUNT) return;
        print_snapshot(index, *words);
      });
    }
  }

  void print_snapshot(int index, const std::vector<uint32_t>& words) {
    auto value = [&](uint32_t n) { return static_cast<int32_t>(words[n]); };
    double energy = 0.0;
    uint32_t peak = 0;
    for (uint32_t j = 0; j < 240; ++j) {
      energy += static_cast<double>(value(GDF_SNAP_EC_BASE + j)) * value(GDF_SNAP_EC_BASE + j);
      if (std::abs(value(GDF_SNAP_EC_BASE + j)) > std::abs(value(GDF_SNAP_EC_BASE + peak))) peak = j;
    }
    std::ostringstream text;
    text << name(index) << ": snapshot EC energy " << energy << ", peak tap " << peak << " = "
         << value(GDF_SNAP_EC_BASE + peak) << ", taps 0-11";
    for (uint32_t j = 0; j < 12; ++j) text << " " << value(GDF_SNAP_EC_BASE + j);
    text << "; FFE c[-8..-1]";
    for (uint32_t j = 15; j < 23; ++j) text << " " << value(GDF_SNAP_FFE_BASE + j);
    text << "; FBF b[1..8]";
    for (uint32_t j = 0; j < 8; ++j) text << " " << value(GDF_SNAP_FBF_BASE + j);
    text << "; g " << value(GDF_SNAP_G_WORD);
    bench.log(text.str());
  }

  // Starts an ID read in the last reset cycle, so that its access phase is the first cycle after reset.
  void leave_reset(std::vector<int> indices) {
    struct Read {
      bool done = false;
      uint32_t value = 0;
      uint64_t latency = 0;
    };
    std::vector<Read> reads(indices.size());
    for (size_t k = 0; k < indices.size(); ++k) {
      End& end = *bench.ends[indices[k]];
      Read& read = reads[k];
      int index = indices[k];
      end.on_last_reset_cycle = [this, &end, &read, index] {
        bench.read_async(index, regs::kIdAddr, [&end, &read](uint32_t data, bool) {
          read.value = data;
          read.latency = end.cycle - end.last_reset_cycle;
          read.done = true;
        });
      };
    }
    bench.run_until(
        [&] {
          for (auto& read : reads)
            if (!read.done) return false;
          return true;
        },
        0, 1000, "first register read after reset");
    for (size_t k = 0; k < indices.size(); ++k)
      checks.expect(reads[k].done && reads[k].value == regs::kIdReset && reads[k].latency == 2,
                    name(indices[k]) + ": ID read with its access phase in the first cycle after reset returns 0x" +
                        hex(reads[k].value) + ", o_pready " + std::to_string(reads[k].latency) +
                        " cycles after reset");
  }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof(text), "%08x", value);
    return text;
  }

  void configure(int index, bool master) {
    uint32_t word = bench.read(index, regs::kMaster.addr);
    word = regs::kMaster.put(word, master ? 1 : 0);
    word = regs::kDataConst.put(word, data_const);
    word = regs::kRate.put(word, static_cast<uint32_t>(rate));
    bench.write(index, regs::kMaster.addr, word);
    uint32_t back = bench.read(index, regs::kMaster.addr);
    checks.expect(back == word, name(index) + ": CFG_COMMON reads back 0x" + hex(back));
    write_beta_table(index);
    if (options.timer_divisor > 1) write_test_timers(index);
    if (options.los_level >= 0) {
      uint32_t los = bench.read(index, GDF_CFG_LOS_OFFSET) & ~GDF_CFG_LOS_LEVEL_MASK;
      bench.write(index, GDF_CFG_LOS_OFFSET, los | (static_cast<uint32_t>(options.los_level) & GDF_CFG_LOS_LEVEL_MASK));
    }
    uint32_t active = bench.read(index, regs::kActiveConst.addr);
    if (regs::kActiveConst.get(active) != data_const || regs::kActiveRate.get(active) != static_cast<uint32_t>(rate))
      bench.write(index, regs::kCtrlAddr, regs::kApply);
    if (options.mm_z)
      bench.write(index, GDF_CFG_SEQ_OFFSET, bench.read(index, GDF_CFG_SEQ_OFFSET) | GDF_CFG_SEQ_TRACK_MM_Z_MASK);
    if (options.master_loop_gear >= 0) {
      uint32_t seq = bench.read(index, GDF_CFG_SEQ_OFFSET) & ~GDF_CFG_SEQ_MASTER_LOOP_GEAR_MASK;
      seq |= (static_cast<uint32_t>(options.master_loop_gear) << GDF_CFG_SEQ_MASTER_LOOP_GEAR_SHIFT) &
             GDF_CFG_SEQ_MASTER_LOOP_GEAR_MASK;
      bench.write(index, GDF_CFG_SEQ_OFFSET, seq);
      checks.expect(bench.read(index, GDF_CFG_SEQ_OFFSET) == seq, name(index) + ": CFG_SEQ reads back");
    }
  }

  // Every activation timer and the gear schedule are divided by the same number, so that their
  // order and the spec's fitting rules still hold. The quiet time keeps its reset value, because
  // the master retrains when its phase-2 stage still waits at the quiet time, and the stage left
  // its wait up to 3,128 symbols into phase 2 in model link runs. The dither stage keeps its reset
  // interval and the 3B limit that bounds it: the canceller's learning hold and window are not
  // timers, so a shorter interval would close every window early, and the slave waits out the
  // whole stage in its 3B.
  void write_test_timers(int index) {
    const uint32_t divisor = options.timer_divisor;
    const std::pair<uint32_t, uint32_t> timers[] = {
        {GDF_CFG_P1_TIME_OFFSET, GDF_CFG_P1_TIME_RESET},
        {GDF_CFG_P1_LIMIT_OFFSET, GDF_CFG_P1_LIMIT_RESET},
        {GDF_CFG_P2_LIMIT_OFFSET, GDF_CFG_P2_LIMIT_RESET},
        {GDF_CFG_P3A_TIME_OFFSET, GDF_CFG_P3A_TIME_RESET},
        {GDF_CFG_AGC_TIME_OFFSET, GDF_CFG_AGC_TIME_RESET},
        {GDF_CFG_GEAR_TIME1_OFFSET, GDF_CFG_GEAR_TIME1_RESET},
        {GDF_CFG_GEAR_TIME2_OFFSET, GDF_CFG_GEAR_TIME2_RESET},
        {GDF_CFG_GEAR_TIME3_OFFSET, GDF_CFG_GEAR_TIME3_RESET},
        {GDF_CFG_HANDOVER_TIME_OFFSET, GDF_CFG_HANDOVER_TIME_RESET},
        {GDF_CFG_HANDOVER_LIMIT_OFFSET, GDF_CFG_HANDOVER_LIMIT_RESET},
        {GDF_CFG_SETTLE_TIME_OFFSET, GDF_CFG_SETTLE_TIME_RESET},
    };
    bool same = true;
    for (const auto& timer : timers) {
      bench.write(index, timer.first, timer.second / divisor);
      same = same && bench.read(index, timer.first) == timer.second / divisor;
    }
    const regs::Field window{GDF_CFG_FREQ_HOLD_OFFSET, GDF_CFG_FREQ_HOLD_WINDOW_SHIFT, GDF_CFG_FREQ_HOLD_WINDOW_MASK};
    for (const regs::Field& field : {window}) {
      uint32_t word = bench.read(index, field.addr);
      word = field.put(word, field.get(word) / divisor);
      bench.write(index, field.addr, word);
      same = same && bench.read(index, field.addr) == word;
    }
    checks.expect(same, name(index) + ": activation timers divided by " + std::to_string(divisor) +
                            " written and read back");
  }

  // The beta table generated for the run's rate, written and read back entry by entry. The reset
  // values hold for 4 MBd alone.
  void write_beta_table(int index) {
    if (beta.empty()) {
      if (rate != 0)
        checks.expect(false, name(index) + ": beta table for rate step " + std::to_string(rate) + " given");
      return;
    }
    bool same = true;
    for (uint32_t entry = 0; entry < GDF_CFG_BETA_COUNT; ++entry) {
      bench.write(index, GDF_CFG_BETA_OFFSET(entry), beta[entry]);
      same = same && bench.read(index, GDF_CFG_BETA_OFFSET(entry)) == beta[entry];
    }
    checks.expect(same, name(index) + ": beta table for rate step " + std::to_string(rate) + " written and read back");
  }

  // Entries of a generated beta table, by index. A file that does not give every entry once fails.
  bool load_beta_table(const std::string& path) {
    std::ifstream in(path);
    std::vector<int> seen(GDF_CFG_BETA_COUNT, 0);
    beta.assign(GDF_CFG_BETA_COUNT, 0);
    std::string line;
    bool good = static_cast<bool>(in);
    while (good && std::getline(in, line)) {
      if (line.empty() || line[0] == '#') continue;
      std::istringstream fields(line);
      int entry = -1;
      int source = -1;
      double value = 0.0;
      long word = 0;
      good = static_cast<bool>(fields >> entry >> source >> value >> word) && entry >= 0 &&
             entry < static_cast<int>(GDF_CFG_BETA_COUNT) && seen[entry]++ == 0;
      if (good) beta[entry] = static_cast<uint32_t>(word) & 0xffffu;
    }
    for (int count : seen) good = good && count == 1;
    if (!good) beta.clear();
    return good;
  }

  // Scoreboard width from the active constellation.
  void set_width() {
    uint32_t active = bench.read(0, regs::kActiveConst.addr);
    uint32_t code = regs::kActiveConst.get(active);
    checks.expect(code == data_const, "ACTIVE holds data constellation code " + std::to_string(code));
    uint32_t bits = std::min<uint32_t>(code, 4) + 1;
    for (auto& board : bench.board) board.mask = (1u << bits) - 1u;
    std::printf("data constellation code %u, %u bits a beat\n", code, bits);
  }

  bool wait_link_up(uint64_t budget_symbols, int rate) {
    uint64_t budget = budget_symbols * static_cast<uint64_t>(kClocksPerSymbol[rate]);
    bench.run_until([&] { return bench.link_up(0) && bench.link_up(1); }, 0, budget, "data mode at both ends");
    return bench.link_up(0) && bench.link_up(1);
  }

  bool bring_up() {
    if (resumed) {
      for (int i = 0; i < 2; ++i)
        checks.expect(bench.link_up(i), name(i) + ": o_link_up high at the converged start");
      return bench.link_up(0) && bench.link_up(1) && !bench.failed();
    }
    leave_reset({0, 1});
    uint64_t start[2] = {bench.ends[0]->last_reset_cycle, bench.ends[1]->last_reset_cycle};
    configure(0, true);
    configure(1, false);
    set_width();
    bool up = wait_link_up(options.budget_symbols, rate);
    checks.expect(up, "both ends reach data mode within " + std::to_string(options.budget_symbols) + " symbols");
    for (int i = 0; i < 2; ++i) {
      End& end = *bench.ends[i];
      if (end.stats.link_up_cycle < 0) {
        std::printf("result: %s never reached data mode, requirement at most 300,000 symbols\n", name(i).c_str());
        continue;
      }
      uint64_t symbols = (static_cast<uint64_t>(end.stats.link_up_cycle) - start[i]) /
                         static_cast<uint64_t>(kClocksPerSymbol[end.rate]);
      std::printf("result: %s link-up time %llu symbols from reset, requirement at most 300,000\n", name(i).c_str(),
                  static_cast<unsigned long long>(symbols));
      checks.expect(symbols <= kColdStartSymbols, name(i) + ": cold start within 300,000 symbols");
      checks.expect(end.rate == rate, name(i) + ": front end at rate step " + std::to_string(end.rate) +
                                          ", configured " + std::to_string(rate));
    }
    bool converged = up && !bench.failed();
    if (converged && on_converged) {
      std::function<void()> branch = on_converged;
      on_converged = nullptr;
      branch();
    }
    return converged;
  }

  // Opens the window of the SNR, echo and phase figures.
  void start_measure() {
    for (int i = 0; i < 2; ++i) {
      bench.ends[i]->measure.clear();
      snr_sum[i] = 0.0;
      snr_count[i] = 0;
    }
    bench.measuring = true;
    collect_snr = true;
    measured = true;
  }

  void stop_measure() {
    bench.measuring = false;
    collect_snr = false;
  }

  // Sends random beats both ways and checks how many arrived in order.
  bool traffic(uint64_t symbols) {
    uint64_t before[2] = {bench.board[0].matched(), bench.board[1].matched()};
    if (!bench.run_cycles(0, symbols * static_cast<uint64_t>(clocks(0)))) return false;
    for (int i = 0; i < 2; ++i) {
      uint64_t moved = bench.board[i].matched() - before[i];
      uint64_t floor = symbols * 9 / 10 > 200 ? symbols * 9 / 10 - 200 : 0;
      checks.expect(moved >= floor, bench.board[i].name + ": " + std::to_string(moved) + " beats in order over " +
                                        std::to_string(symbols) + " symbols");
    }
    return true;
  }

  // The figures of both ends beside their requirements. The slicer SNR is the mean of the SNR
  // register read every 1,000 symbols of the window in data mode. With gate set, a missed SNR or echo figure
  // fails the test; the phase figures are gated by the tracking run alone.
  void report(bool gate) {
    reported = true;
    double model = model_value("feasible_snr_dB");
    report_model_optimum();
    for (int i = 0; i < 2; ++i) {
      const End& end = *bench.ends[i];
      const Measure& m = end.measure;
      double snr = snr_count[i] > 0 ? -10.0 * std::log10(snr_sum[i] / static_cast<double>(snr_count[i])) : 0.0;
      uint64_t symbols = m.echo_samples;
      if (model > 0.0)
        std::printf("result: %s slicer SNR %.2f dB over %llu readings, model %.2f dB, requirement within %.1f dB\n",
                    name(i).c_str(), snr, static_cast<unsigned long long>(snr_count[i]), model, kSnrWindowDb);
      else
        std::printf("result: %s slicer SNR %.2f dB over %llu readings, no model figure for this loop and noise\n",
                    name(i).c_str(), snr, static_cast<unsigned long long>(snr_count[i]));
      std::printf("result: %s echo return loss enhancement %.1f dB over %llu symbols, requirement at least %.0f dB\n",
                  name(i).c_str(), m.erle_db(), static_cast<unsigned long long>(symbols), kErleDb);
      if (m.phase_samples > 0)
        std::printf("result: %s sampling phase %+.2f/128 UI from the model's MMSE-optimal phase, RMS jitter %.2f/128 UI "
                    "over %llu symbols, requirement within %.0f/128 and at most %.0f/128 over 500,000 symbols\n",
                    name(i).c_str(), m.phase_mean(), m.phase_rms_jitter(),
                    static_cast<unsigned long long>(m.phase_samples), kPhaseMeanSteps, kPhaseJitterSteps);
      else
        std::printf("result: %s sampling phase not measured, no model optimum for this loop, rate and noise\n",
                    name(i).c_str());
      checks.expect(end.stats.front_samples > 0 && end.stats.front_mismatch == 0,
                    name(i) + ": front end model in step with the design's canceller input, " +
                        std::to_string(end.stats.front_mismatch) + " of " + std::to_string(end.stats.front_samples) +
                        " samples differ" +
                        (end.stats.first_mismatch.empty() ? "" : ", first " + end.stats.first_mismatch));
      if (!gate) continue;
      checks.expect(snr_count[i] > 0, name(i) + ": slicer SNR read in the window");
      if (model > 0.0)
        checks.expect(std::fabs(snr - model) <= kSnrWindowDb, name(i) + ": slicer SNR " + fixed(snr, 2) +
                                                                  " dB within 0.5 dB of the model's " +
                                                                  fixed(model, 2) + " dB");
      else
        checks.expect(false, "the receiver model's SNR for " + bench.settings.loop + " found in +model");
      checks.expect(symbols > 0 && m.erle_db() >= kErleDb,
                    name(i) + ": echo return loss enhancement " + fixed(m.erle_db(), 1) + " dB, at least 50 dB");
    }
  }

  // The targets refer to the model's MMSE-optimal phase, the least MMSE over the whole sweep. Where the
  // model's tracking optimum, downhill from the M&M lock, lies elsewhere, it is printed beside it.
  void report_model_optimum() const {
    if (model_value("feasible_snr_dB") <= 0.0) return;
    double tracking = model_signed("opt_phase");
    double best = model_signed("feasible_phase");
    if (std::isnan(tracking) || std::isnan(best) || tracking == best) return;
    std::printf("result: model's tracking optimum %+.0f/128 UI from its MMSE-optimal phase, slicer SNR %.2f dB there "
                "against %.2f dB, fraction of a UI %.2f/128 against %.2f/128 (printed, not gated)\n",
                tracking - best, model_value("snr_dB"), model_value("feasible_snr_dB"), model_value("opt_frac_steps"),
                model_value("feasible_frac_steps"));
  }

  // A column of the receiver model's row for this loop, rate and noise, or -1 if there is none.
  double model_value(const std::string& column) const {
    double row_rate = model_column("rate_step");
    if (row_rate < 0.0 || static_cast<int>(row_rate) != rate) return -1.0;
    return model_column(column);
  }

  // The same for a column that can be negative, NaN if there is none.
  double model_signed(const std::string& column) const {
    if (model_value("rate_step") < 0.0) return std::nan("");
    return model_column(column, std::nan(""));
  }

  double model_column(const std::string& column, double missing = -1.0) const {
    if (options.model_dir.empty() || !bench.settings.white_noise) return missing;
    std::ifstream in(options.model_dir + "/receiver_results.txt");
    std::string line;
    std::vector<std::string> columns;
    std::string scenario = bench.settings.xtalk_noise ? "white+next" : "white";
    while (std::getline(in, line)) {
      if (line.empty()) continue;
      std::istringstream words(line[0] == '#' ? line.substr(1) : line);
      std::vector<std::string> fields;
      for (std::string word; words >> word;) fields.push_back(word);
      if (line[0] == '#') {
        columns = fields;
        continue;
      }
      if (fields.size() < 2 || fields[0] != bench.settings.loop || fields[1] != scenario) continue;
      for (size_t k = 0; k < columns.size() && k < fields.size(); ++k)
        if (columns[k] == column) return std::stod(fields[k]);
    }
    return missing;
  }

  void report_streams() {
    for (int i = 0; i < 2; ++i) {
      const Scoreboard& board = bench.board[i];
      std::printf(
          "result: %s: %llu beats matched, %llu idle, %llu sessions, %llu skipped at alignments, "
          "%llu lost to a reset of the sender, %llu from a silent line after the sender closed, "
          "%llu suspect, %llu wrong in %llu runs\n",
          board.name.c_str(), static_cast<unsigned long long>(board.matched()),
          static_cast<unsigned long long>(board.idles()), static_cast<unsigned long long>(board.sessions()),
          static_cast<unsigned long long>(board.skipped()), static_cast<unsigned long long>(board.lost_at_reset()),
          static_cast<unsigned long long>(board.silent()), static_cast<unsigned long long>(board.suspect()),
          static_cast<unsigned long long>(board.errors()), static_cast<unsigned long long>(board.error_gaps()));
    }
    for (int i = 0; i < 2; ++i) {
      const EndStats& stats = bench.ends[i]->stats;
      std::printf("result: %s: %lld steps later, %lld earlier, %llu ADC samples clipped\n", name(i).c_str(),
                  static_cast<long long>(stats.steps_later), static_cast<long long>(stats.steps_earlier),
                  static_cast<unsigned long long>(stats.adc_clipped));
    }
  }

  int64_t net_steps(int index) const {
    const EndStats& stats = bench.ends[index]->stats;
    return static_cast<int64_t>(stats.steps_later) - static_cast<int64_t>(stats.steps_earlier);
  }

  // The slave follows the master's crystal, and the master's receive phase follows its own.
  void check_tracking(uint64_t symbols, int64_t slave_before, int64_t master_before, uint64_t slave_start_cycle) {
    End& slave = *bench.ends[1];
    double seconds = static_cast<double>(slave.cycle - slave_start_cycle) * slave.period;
    double offset = (bench.ends[0]->settings.ppm - slave.settings.ppm) * 1e-6;
    double expected = -offset * seconds / slave.ui() * kStepsPerUi;
    int64_t slave_moved = net_steps(1) - slave_before;
    int64_t master_moved = net_steps(0) - master_before;
    std::printf("result: over %llu symbols the slave stepped %lld (crystals predict %.1f), the master %lld\n",
                static_cast<unsigned long long>(symbols), static_cast<long long>(slave_moved), expected,
                static_cast<long long>(master_moved));
    checks.expect(std::fabs(static_cast<double>(slave_moved) - expected) <= 24.0,
                  "slave phase steps follow the crystal offset within 24 steps");
    checks.expect(std::llabs(master_moved) <= 24, "master receive phase stays within 24 steps");
  }

  void check_session(uint64_t sessions) {
    for (int i = 0; i < 2; ++i) {
      checks.expect(bench.ends[i]->stats.first_beats == sessions,
                    name(i) + ": " + std::to_string(bench.ends[i]->stats.first_beats) + " first-beat marks for " +
                        std::to_string(sessions) + " sessions");
      checks.expect(bench.board[1 - i].sessions() == sessions && bench.board[1 - i].aligned(),
                    bench.board[1 - i].name + ": aligned in every session");
    }
  }
};

// TESTS
bool link_cold_start(LinkTest& test) {
  if (!test.bring_up() || !test.traffic(kSettleSymbols)) return false;
  int64_t slave_before = test.net_steps(1);
  int64_t master_before = test.net_steps(0);
  uint64_t start = test.bench.ends[1]->cycle;
  uint64_t suspect_before[2] = {test.bench.board[0].suspect(), test.bench.board[1].suspect()};
  test.start_measure();
  if (!test.traffic(test.options.traffic_symbols)) return false;
  test.stop_measure();
  if (!test.options.impulse)
    for (int i = 0; i < 2; ++i)
      test.checks.expect(test.bench.board[i].suspect() == suspect_before[i],
                         test.bench.board[i].name + ": " +
                             std::to_string(test.bench.board[i].suspect() - suspect_before[i]) +
                             " beats marked suspect in steady traffic without impulses");
  test.check_tracking(test.options.traffic_symbols, slave_before, master_before, start);
  for (int i = 0; i < 2; ++i)
    test.checks.expect(test.bench.ends[i]->stats.link_up_falls == 0, test.name(i) + ": no retrain under traffic");
  test.check_session(1);
  test.report(true);
  test.report_streams();
  return true;
}

// Resets one end in mid-traffic and checks that both ends retrain and carry data again.
bool reset_under_traffic(LinkTest& test, int index, bool hard) {
  Bench& bench = test.bench;
  if (!test.bring_up() || !test.traffic(5000)) return false;
  uint32_t config_before = bench.read(index, regs::kMaster.addr);
  int far = 1 - index;
  uint64_t falls_before = bench.ends[far]->stats.link_up_falls;

  bench.run_cycles(0, 137);
  uint64_t reset_cycle = bench.ends[0]->cycle;
  if (hard) {
    // a bus transfer left waiting across the reset would take the first cycle after it
    bench.run_until([&] { return bench.ends[index]->apb.idle(); }, index, 1000, "idle register bus");
    bench.hard_reset(index, 24);
    test.leave_reset({index});
    uint32_t config = bench.read(index, regs::kMaster.addr);
    test.checks.expect(config == GDF_CFG_COMMON_RESET,
                       test.name(index) + ": hard reset restores CFG_COMMON to 0x" + LinkTest::hex(config));
    test.configure(index, index == 0);
  } else {
    bench.soft_reset(index);
    // The soft reset runs four cycles from the write's last cycle, so this read's access phase is
    // the first cycle after it.
    bench.run_cycles(index, 1);
    bool done = false;
    uint32_t status = 0;
    bench.read_async(index, regs::kPhase.addr, [&](uint32_t word, bool) {
      status = word;
      done = true;
    });
    bench.run_until([&] { return done; }, index, 100, "status read after soft reset");
    test.checks.expect(regs::kPhase.get(status) == regs::kPhaseQuiet && !regs::kDataMode.get(status),
                       test.name(index) + ": quiet state and no data mode read in the first cycles after soft reset");
    uint32_t config = bench.read(index, regs::kMaster.addr);
    test.checks.expect(config == config_before, test.name(index) + ": soft reset keeps CFG_COMMON");
  }
  test.checks.expect(!bench.link_up(index), test.name(index) + ": o_link_up low after the reset");

  // the far end must see loss of signal and retrain
  bench.run_until([&] { return bench.ends[far]->stats.link_up_falls > falls_before; }, 0,
                  20000ull * static_cast<uint64_t>(test.clocks(0)), "far end leaving data mode");
  test.checks.expect(bench.ends[far]->stats.link_up_falls > falls_before, test.name(far) + ": leaves data mode");

  bool up = test.wait_link_up(kColdStartSymbols, bench.ends[0]->rate);
  uint64_t symbols = (bench.ends[0]->cycle - reset_cycle) / static_cast<uint64_t>(test.clocks(0));
  std::printf("result: data mode again %llu symbols after the reset, requirement at most 300,000\n",
              static_cast<unsigned long long>(symbols));
  test.checks.expect(up, "both ends return to data mode within 300,000 symbols of the reset");
  if (!up || !test.traffic(2000)) return false;
  test.start_measure();
  if (!test.traffic(5000)) return false;
  test.stop_measure();
  test.check_session(2);
  test.report(false);
  test.report_streams();
  return true;
}

bool link_reset_hard_master(LinkTest& test) { return reset_under_traffic(test, 0, true); }
bool link_reset_hard_slave(LinkTest& test) { return reset_under_traffic(test, 1, true); }
bool link_reset_soft_master(LinkTest& test) { return reset_under_traffic(test, 0, false); }
bool link_reset_soft_slave(LinkTest& test) { return reset_under_traffic(test, 1, false); }

// Stalls the master's receive sink for 2,000 symbols, so that its FIFO overflows.
bool link_rx_backpressure(LinkTest& test) {
  Bench& bench = test.bench;
  if (!test.bring_up() || !test.traffic(3000)) return false;
  bench.read(0, regs::kRxOverflow.addr);
  bench.write(0, regs::kIrqStatusAddr, 0xffffffffu);
  bench.write(0, GDF_IRQ_ENABLE_OFFSET, GDF_IRQ_ENABLE_RX_OVERFLOW_MASK);
  test.checks.expect(!bench.ends[0]->top->o_irq, "o_irq low before the stall");

  bool irq_seen = false;
  bench.board[1].tolerate_drops = true;
  bench.ends[0]->rx_stall = true;
  test.start_measure();
  uint64_t stall = 2000ull * static_cast<uint64_t>(test.clocks(0));
  uint64_t stall_end = bench.ends[0]->cycle + stall;
  bench.run_until(
      [&] {
        irq_seen = irq_seen || bench.ends[0]->top->o_irq;
        return bench.ends[0]->cycle >= stall_end;
      },
      0, stall + 1, "end of the sink stall");
  bench.ends[0]->rx_stall = false;
  if (!test.traffic(5000)) return false;
  test.stop_measure();

  uint32_t count = regs::kRxOverflow.get(bench.read(0, regs::kRxOverflow.addr));
  uint32_t irq = bench.read(0, regs::kIrqStatusAddr);
  const Scoreboard& board = bench.board[1];
  std::printf("result: %u beats dropped for overflow, scoreboard found %llu missing in %llu gaps\n", count,
              static_cast<unsigned long long>(board.dropped()), static_cast<unsigned long long>(board.drop_gaps()));
  test.checks.expect(count > 0, "RX_OVERFLOW_COUNT counts the dropped beats");
  test.checks.expect(board.dropped() == count && board.drop_gaps() == 1,
                     "the beats missing at the sink are exactly the counted drops, in one gap");
  test.checks.expect((irq & regs::kIrqOverflow) != 0, "IRQ_STATUS.RX_OVERFLOW set");
  test.checks.expect(irq_seen, "o_irq raised for the overflow with IRQ_ENABLE.RX_OVERFLOW set");
  for (int i = 0; i < 2; ++i)
    test.checks.expect(bench.ends[i]->stats.link_up_falls == 0, test.name(i) + ": no retrain during the stall");
  test.report(false);
  test.report_streams();
  return true;
}

// Writes the shadow rate at both ends and applies it: 4 MBd to 3 MBd.
bool link_rate_change(LinkTest& test) {
  Bench& bench = test.bench;
  if (!test.bring_up() || !test.traffic(3000)) return false;
  for (int i = 0; i < 2; ++i) {
    uint32_t word = bench.read(i, regs::kRate.addr);
    bench.write(i, regs::kRate.addr, regs::kRate.put(word, 1));
    uint32_t active = bench.read(i, regs::kActiveRate.addr);
    test.checks.expect(regs::kActiveRate.get(active) == 0, test.name(i) + ": shadow write leaves the active rate");
  }
  uint64_t start = bench.ends[0]->cycle;
  bench.write(0, regs::kCtrlAddr, regs::kApply);
  bench.write(1, regs::kCtrlAddr, regs::kApply);
  for (int i = 0; i < 2; ++i) {
    uint32_t active = bench.read(i, regs::kActiveRate.addr);
    test.checks.expect(regs::kActiveRate.get(active) == 1, test.name(i) + ": apply copies the rate to ACTIVE");
  }
  bench.run_until([&] { return bench.ends[0]->rate == 1 && bench.ends[1]->rate == 1; }, 0,
                  50000ull * kClocksPerSymbol[1], "front end at the new rate");
  bench.optimum_fraction = -1.0;
  test.rate = 1;
  bool up = test.wait_link_up(kColdStartSymbols, 1);
  uint64_t symbols = (bench.ends[0]->cycle - start) / static_cast<uint64_t>(kClocksPerSymbol[1]);
  std::printf("result: data mode at 3 MBd %llu symbols after the apply, requirement at most 300,000\n",
              static_cast<unsigned long long>(symbols));
  test.checks.expect(up, "both ends return to data mode at 3 MBd within 300,000 symbols");
  if (!up) return false;
  test.checks.expect(bench.ends[0]->rate == 1 && bench.ends[1]->rate == 1, "o_afe_rate is 1 at both ends");
  test.start_measure();
  if (!test.traffic(5000)) return false;
  test.stop_measure();
  test.check_session(2);
  test.report(false);
  test.report_streams();
  return true;
}

// Data in the test's constellation for the given number of symbols each way, with no retrain.
bool data_window(LinkTest& test, uint64_t symbols, uint64_t settle = kSettleSymbols) {
  if (!test.traffic(settle)) return false;
  test.start_measure();
  if (!test.traffic(symbols)) return false;
  test.stop_measure();
  for (int i = 0; i < 2; ++i)
    test.checks.expect(test.bench.ends[i]->stats.link_up_falls == 0, test.name(i) + ": no retrain under traffic");
  test.check_session(1);
  test.report(false);
  test.report_streams();
  return true;
}

bool link_constellation(LinkTest& test) { return test.bring_up() && data_window(test, 50000); }

// Cold start at one rate step and data constellation of the cover plan, then a short window of data.
// The rate comes from +rate and must not be the 4 MBd default.
bool link_rate_cover(LinkTest& test) {
  test.checks.expect(test.rate != 0, "cover run at rate step " + std::to_string(test.rate) + ", not 4 MBd");
  return test.bring_up() && data_window(test, test.options.traffic_symbols, kCoverSettleSymbols);
}

// Both ends see the far signal negated, which they must find before data mode.
bool link_crossed_pair(LinkTest& test) {
  if (!test.bring_up()) return false;
  for (int i = 0; i < 2; ++i) {
    uint32_t status = test.bench.read(i, regs::kRxInvert.addr);
    test.checks.expect(regs::kRxInvert.get(status) == 1, test.name(i) + ": STATUS.RX_INVERT set in data mode");
  }
  return data_window(test, 20000);
}

// One impulse burst at the slave's input in data mode must end in recovery or retrain, and every
// beat it corrupts must carry the suspect mark. The long case lasts ten reference impulses, past the
// monitor's gain release and short of its burst limit, so it must recover without a retrain. It
// comes after the gain steering has taken its reference, 8,192 residuals into data mode.
bool impulse_case(LinkTest& test, uint64_t lengths, uint64_t settle) {
  Bench& bench = test.bench;
  if (!test.bring_up() || !test.traffic(settle)) return false;
  bench.write(1, regs::kIrqStatusAddr, 0xffffffffu);
  double snr_before = 0.25 * regs::kSnr.get(bench.read(1, regs::kSnr.addr));
  Scoreboard& board = bench.board[0];
  board.tolerate_suspect = true;
  uint64_t skipped_before = board.skipped();
  uint64_t falls_before = bench.ends[1]->stats.link_up_falls;

  uint64_t length = bench.impulse_length(1) * lengths;
  test.checks.expect(length > 0, "impulse model gives a burst length, " + std::to_string(length) + " ADC samples");
  bench.ends[1]->noise.start_burst(length);
  if (!bench.run_cycles(0, 2000ull * static_cast<uint64_t>(test.clocks(0)))) return false;

  bool retrained = bench.ends[1]->stats.link_up_falls > falls_before;
  if (retrained) {
    bool up = test.wait_link_up(kColdStartSymbols, bench.ends[0]->rate);
    test.checks.expect(up, "after a retrain both ends return to data mode within 300,000 symbols");
    if (!up) return false;
  }
  test.start_measure();
  if (!test.traffic(5000)) return false;
  test.stop_measure();
  uint32_t irq = bench.read(1, regs::kIrqStatusAddr);
  double snr_after = 0.25 * regs::kSnr.get(bench.read(1, regs::kSnr.addr));
  std::printf("result: burst %s, %llu beats marked suspect in %llu runs, %llu skipped after them, SNR %.2f dB before "
              "and %.2f dB after\n",
              retrained ? "retrained the link" : "recovered in data mode",
              static_cast<unsigned long long>(board.unchecked()), static_cast<unsigned long long>(board.suspect_gaps()),
              static_cast<unsigned long long>(board.skipped() - skipped_before), snr_before, snr_after);
  test.checks.expect(board.unchecked() > 0, "the burst marks receive beats suspect");
  test.checks.expect(board.skipped() - skipped_before <= board.unchecked(),
                     "no more beats lost than were marked suspect");
  test.checks.expect((irq & GDF_IRQ_STATUS_BURST_START_MASK) != 0, "IRQ_STATUS.BURST_START set");
  test.checks.expect(snr_after >= snr_before - 1.0, "slicer SNR back within 1 dB, so nothing diverged");
  if (lengths > 1) test.checks.expect(!retrained, "a burst shorter than the burst limit ends without a retrain");
  test.report(false);
  test.report_streams();
  return true;
}

bool link_impulse_burst(LinkTest& test) { return impulse_case(test, 1, 3000); }
bool link_impulse_long(LinkTest& test) { return impulse_case(test, 10, kSettleSymbols); }

// The far-end signal at one end steps 3 dB up and, 20,000 symbols later, back down in data mode.
// The AGC must follow with single code steps, and neither end may retrain or pass an unmarked error.
bool agc_step(LinkTest& test, int index, double step_db = 3.0) {
  Bench& bench = test.bench;
  if (!test.bring_up() || !test.traffic(kSettleSymbols)) return false;
  const double kStep = std::pow(10.0, step_db / 20.0);
  uint32_t before = regs::kPgaCode.get(bench.read(index, regs::kPgaCode.addr));
  test.start_measure();
  bench.ends[index]->far_gain = kStep;
  if (!test.traffic(20000)) return false;
  uint32_t up = regs::kPgaCode.get(bench.read(index, regs::kPgaCode.addr));
  bench.ends[index]->far_gain = 1.0;
  if (!test.traffic(20000)) return false;
  test.stop_measure();
  uint32_t after = regs::kPgaCode.get(bench.read(index, regs::kPgaCode.addr));
  std::printf("result: %s PGA code %u before the step, %u after %+.1f dB, %u after it returned\n",
              test.name(index).c_str(), before, up, step_db, after);
  if (step_db >= kPgaStepDb)
    test.checks.expect(up < before, test.name(index) + ": the AGC lowers its code for the louder far end");
  if (step_db <= -kPgaStepDb)
    test.checks.expect(up > before, test.name(index) + ": the AGC raises its code for the quieter far end");
  for (int i = 0; i < 2; ++i)
    test.checks.expect(bench.ends[i]->stats.link_up_falls == 0, test.name(i) + ": no retrain across the AGC steps");
  test.check_session(1);
  test.report(false);
  test.report_streams();
  return true;
}

bool link_agc_step_master(LinkTest& test) { return agc_step(test, 0); }
bool link_agc_step_slave(LinkTest& test) { return agc_step(test, 1); }
bool link_agc_step_small(LinkTest& test) { return agc_step(test, 0, 0.5); }
bool link_agc_drop_master(LinkTest& test) { return agc_step(test, 0, -3.0); }

// Sets the slave's margin threshold below its slicer MSE in data mode, so that its margin flag
// drops. The slave must retrain with the margin cause once CFG_MARGIN_TIME has run out, and both
// ends must return to data mode after the threshold is restored.
bool link_margin(LinkTest& test) {
  Bench& bench = test.bench;
  if (!test.bring_up() || !test.traffic(3000)) return false;
  constexpr uint32_t kCauseMargin = 5;
  const regs::Field threshold{GDF_CFG_MON1_OFFSET, GDF_CFG_MON1_MARGIN_MSE_SHIFT, GDF_CFG_MON1_MARGIN_MSE_MASK};
  const regs::Field margin_time{GDF_CFG_MARGIN_TIME_OFFSET, GDF_CFG_MARGIN_TIME_VALUE_SHIFT,
                                GDF_CFG_MARGIN_TIME_VALUE_MASK};
  const int index = 1;
  const int far = 0;
  const uint64_t clocks = static_cast<uint64_t>(test.clocks(index));

  // Threshold at half the MSE
  bench.write(index, regs::kIrqStatusAddr, 0xffffffffu);
  uint32_t config = bench.read(index, threshold.addr);
  uint32_t limit = margin_time.get(bench.read(index, margin_time.addr));
  uint32_t mse = regs::kMse.get(bench.read(index, regs::kMse.addr));
  std::printf("%s: MSE %u against a margin threshold of %u\n", test.name(index).c_str(), mse, threshold.get(config));
  test.checks.expect(mse >= 4, test.name(index) + ": MSE large enough to halve");
  uint64_t falls[2] = {bench.ends[0]->stats.link_up_falls, bench.ends[1]->stats.link_up_falls};
  uint64_t start = bench.ends[index]->cycle;
  bench.write(index, threshold.addr, threshold.put(config, mse / 2));
  test.checks.expect(regs::kMarginOk.get(bench.read(index, regs::kMarginOk.addr)) == 0,
                     test.name(index) + ": margin flag low under the lowered threshold");

  // Retrain on the margin cause
  bench.run_until([&] { return bench.ends[index]->stats.link_up_falls > falls[index]; }, index,
                  (limit + 4000ull) * clocks, test.name(index) + " leaving data mode");
  uint64_t symbols = (bench.ends[index]->cycle - start) / clocks;
  uint32_t status = bench.read(index, regs::kCause.addr);
  uint32_t irq = bench.read(index, regs::kIrqStatusAddr);
  std::printf("result: %s left data mode %llu symbols after the threshold moved, margin time %u, cause %u\n",
              test.name(index).c_str(), static_cast<unsigned long long>(symbols), limit, regs::kCause.get(status));
  test.checks.expect(bench.ends[index]->stats.link_up_falls > falls[index], test.name(index) + ": leaves data mode");
  test.checks.expect(symbols >= limit, test.name(index) + ": not before the margin time has run out");
  test.checks.expect(regs::kCause.get(status) == kCauseMargin,
                     test.name(index) + ": STATUS.CAUSE is the margin cause (5), read " +
                         std::to_string(regs::kCause.get(status)));
  test.checks.expect((irq & GDF_IRQ_STATUS_RETRAIN_MASK) != 0, test.name(index) + ": IRQ_STATUS.RETRAIN set");
  bench.write(index, threshold.addr, config);

  // Both ends back in data mode
  bench.run_until([&] { return bench.ends[far]->stats.link_up_falls > falls[far]; }, index,
                  20000ull * clocks, test.name(far) + " leaving data mode");
  test.checks.expect(bench.ends[far]->stats.link_up_falls > falls[far], test.name(far) + ": leaves data mode");
  bool up = test.wait_link_up(kColdStartSymbols, bench.ends[index]->rate);
  symbols = (bench.ends[index]->cycle - start) / clocks;
  std::printf("result: data mode again %llu symbols after the threshold moved, requirement at most 300,000 after "
              "the retrain\n",
              static_cast<unsigned long long>(symbols));
  test.checks.expect(up, "both ends return to data mode within 300,000 symbols");
  if (!up || !test.traffic(2000)) return false;
  test.start_measure();
  if (!test.traffic(5000)) return false;
  test.stop_measure();
  test.check_session(2);
  test.report(false);
  test.report_streams();
  return true;
}

// SILENT LINE
// Once an end's transmit direction closes, the far end may deliver beats from the silent line only
// with the suspect mark, so every unmarked beat must be the next one sent. The cases stop once both
// ends have left data mode and their delay lines and FIFOs have drained.
constexpr uint64_t kSilenceSymbols = 20000;  // silence to the far end leaving data mode
constexpr uint64_t kDrainSymbols = 1000;     // delay line, receive FIFO and sink after a closing
constexpr uint64_t kStatusSymbols = 100;     // status poll of the marker case

enum class Silence { kHardReset, kSoftReset, kCut };

// Where each direction's sender fell silent, in cycles of its receiving end.
struct SilenceLog {
  bool silent[2] = {false, false};
  uint64_t at[2] = {0, 0};
  bool closed[2] = {false, false};  // the receiving end left data mode
  uint64_t closed_at[2] = {0, 0};
};

int64_t symbols_after(LinkTest& test, int receiver, uint64_t cycle, uint64_t start) {
  return (static_cast<int64_t>(cycle) - static_cast<int64_t>(start)) / test.clocks(receiver);
}

// The figures of one direction after its sender fell silent, and the rule.
void report_silence(LinkTest& test, int sender, const SilenceLog& log, uint64_t silent_before = 0) {
  Scoreboard& board = test.bench.board[sender];
  board.close_check();
  int receiver = 1 - sender;
  std::ostringstream text;
  text << "result: " << board.name << ": ";
  if (!log.silent[sender]) {
    text << "the sender did not close, ";
  } else if (board.unsent() > 0) {
    text << board.unsent() << " unmarked beats that were not sent, the first "
         << symbols_after(test, receiver, board.first_unsent_cycle(), log.at[sender]) << " and the last "
         << symbols_after(test, receiver, board.last_unsent_cycle(), log.at[sender])
         << " symbols after the silence, ";
  } else {
    text << "no unmarked beat that was not sent, ";
  }
  text << board.silent() - silent_before << " beats from the silent line";
  if (log.silent[sender] && log.closed[receiver] && log.closed_at[receiver] >= log.at[sender])
    text << ", " << test.name(receiver) << " left data mode "
         << symbols_after(test, receiver, log.closed_at[receiver], log.at[sender]) << " symbols after the silence";
  std::printf("%s\n", text.str().c_str());
  test.checks.expect(board.unsent() == 0, board.name + ": " + std::to_string(board.unsent()) +
                                              " unmarked beats that were not sent" +
                                              (board.unsent() > 0 ? ", first " + board.first_unsent : ""));
}

// Runs until both ends have left data mode, noting when each did, then drains.
bool wait_both_closed(LinkTest& test, SilenceLog& log, const uint64_t falls[2]) {
  Bench& bench = test.bench;
  auto note = [&] {
    for (int i = 0; i < 2; ++i) {
      if (log.closed[i] || bench.ends[i]->stats.link_up_falls == falls[i]) continue;
      log.closed[i] = true;
      log.closed_at[i] = bench.ends[i]->cycle;
      // its own transmit direction closed with it
      if (!log.silent[i]) {
        log.silent[i] = true;
        log.at[i] = bench.ends[1 - i]->cycle;
      }
    }
    return log.closed[0] && log.closed[1];
  };
  bench.run_until(note, 0, kSilenceSymbols * static_cast<uint64_t>(test.clocks(0)), "both ends leaving data mode");
  for (int i = 0; i < 2; ++i)
    test.checks.expect(log.closed[i], test.name(i) + ": leaves data mode within " + std::to_string(kSilenceSymbols) +
                                          " symbols of the silence");
  return !bench.failed() && bench.run_cycles(0, kDrainSymbols * static_cast<uint64_t>(test.clocks(0)));
}

bool silent_line(LinkTest& test, int far, Silence silence) {
  Bench& bench = test.bench;
  if (!test.bring_up() || !test.traffic(3000)) return false;
  const int near = 1 - far;
  for (Scoreboard& board : bench.board) board.strict_silence = true;
  uint64_t falls[2] = {bench.ends[0]->stats.link_up_falls, bench.ends[1]->stats.link_up_falls};
  SilenceLog log;

  bench.run_cycles(0, 137);
  if (silence == Silence::kHardReset) {
    bench.run_until([&] { return bench.ends[far]->apb.idle(); }, far, 1000, "idle register bus");
    log.at[far] = bench.ends[near]->cycle;
    bench.hard_reset(far, 24);
    test.leave_reset({far});
    test.configure(far, far == 0);
  } else if (silence == Silence::kSoftReset) {
    bench.soft_reset(far);
    log.at[far] = bench.ends[near]->cycle;
  } else {
    // The beats the sender accepts from here on are lost, as after a closing of the receiving end.
    bench.ends[far]->line_cut = true;
    bench.board[far].sender_closed();
    bench.board[far].receiver_closed();
    log.at[far] = bench.ends[near]->cycle;
  }
  log.silent[far] = true;

  if (!wait_both_closed(test, log, falls)) return false;
  for (int i = 0; i < 2; ++i) report_silence(test, i, log);
  test.report_streams();
  return true;
}

bool link_silent_reset_hard_master(LinkTest& test) { return silent_line(test, 0, Silence::kHardReset); }
bool link_silent_reset_hard_slave(LinkTest& test) { return silent_line(test, 1, Silence::kHardReset); }
bool link_silent_reset_soft_master(LinkTest& test) { return silent_line(test, 0, Silence::kSoftReset); }
bool link_silent_reset_soft_slave(LinkTest& test) { return silent_line(test, 1, Silence::kSoftReset); }
bool link_silent_cut_master(LinkTest& test) { return silent_line(test, 0, Silence::kCut); }
bool link_silent_cut_slave(LinkTest& test) { return silent_line(test, 1, Silence::kCut); }

// Runs a copy of this process until the sender's transmit port first takes a beat and returns the
// receiving end's cycle at that point, or 0 if the port stayed closed within the budget.
uint64_t scout_opening(LinkTest& test, int sender, uint64_t budget_cycles) {
  int fds[2];
  if (pipe(fds) != 0) return 0;
  std::fflush(stdout);
  std::fflush(stderr);
  pid_t pid = fork();
  if (pid < 0) {
    close(fds[0]);
    close(fds[1]);
    return 0;
  }
  Bench& bench = test.bench;
  if (pid == 0) {
    close(fds[0]);
    int null = open("/dev/null", O_WRONLY);
    if (null >= 0) {
      dup2(null, 1);
      dup2(null, 2);
    }
    uint64_t found = 0;
    bench.run_until(
        [&] {
          if (bench.ends[sender]->top->o_tx_tready) found = bench.ends[1 - sender]->cycle;
          return found != 0;
        },
        sender, budget_cycles, "transmit opening");
    ssize_t written = write(fds[1], &found, sizeof(found));
    _exit(written == sizeof(found) ? 0 : 1);
  }
  close(fds[1]);
  uint64_t found = 0;
  if (read(fds[0], &found, sizeof(found)) != sizeof(found)) found = 0;
  close(fds[0]);
  int status = 0;
  waitpid(pid, &status, 0);
  return found;
}

// A software retrain at the master, then an impulse burst at the slave's input over the master's
// switch marker of the next activation. The burst starts 70 symbols before the master's transmit
// port opens, so its 100 symbols at 4 MBd cover the marker's 32 symbols and the gap behind them.
// The rule is checked on both directions from the burst until the slave has either opened its
// receive port and carried data or retrained, and the master has followed.
bool link_silent_marker_burst(LinkTest& test) {
  Bench& bench = test.bench;
  const int sender = 0;
  const int receiver = 1;
  if (!test.bring_up() || !test.traffic(3000)) return false;
  uint64_t falls[2] = {bench.ends[0]->stats.link_up_falls, bench.ends[1]->stats.link_up_falls};
  SilenceLog closing;
  bench.write(sender, regs::kCtrlAddr, GDF_CTRL_RETRAIN_MASK);
  if (!wait_both_closed(test, closing, falls)) return false;

  // Master in phase 3B
  constexpr uint32_t kPhase3b = 4;
  const uint64_t poll = kStatusSymbols * static_cast<uint64_t>(test.clocks(0));
  const uint64_t start = bench.ends[0]->cycle;
  const uint64_t budget = kColdStartSymbols * static_cast<uint64_t>(test.clocks(0));
  while (regs::kPhase.get(bench.read(sender, regs::kPhase.addr)) != kPhase3b) {
    if (bench.ends[0]->cycle - start > budget) {
      test.checks.expect(false, "master reaches phase 3B within 300,000 symbols of the retrain");
      return false;
    }
    if (!bench.run_cycles(0, poll)) return false;
  }
  std::printf("master in phase 3B %llu symbols after the retrain\n",
              static_cast<unsigned long long>((bench.ends[0]->cycle - start) / test.clocks(0)));

  uint64_t limit = GDF_CFG_P3B_LIMIT_RESET * static_cast<uint64_t>(test.clocks(sender));
  uint64_t opening = scout_opening(test, sender, limit);
  const uint64_t clocks = static_cast<uint64_t>(test.clocks(receiver));
  const uint64_t lead = 70 * clocks;
  bool hit = opening > lead && opening - lead > bench.ends[receiver]->cycle;
  test.checks.expect(hit, "master's transmit port opens in phase 3B more than 70 symbols after its entry");
  if (!hit) return false;

  // Burst over the marker
  for (Scoreboard& board : bench.board) board.strict_silence = true;
  uint64_t sessions[2] = {bench.board[0].sessions(), bench.board[1].sessions()};
  uint64_t silent_before[2] = {bench.board[0].silent(), bench.board[1].silent()};
  uint64_t length = bench.impulse_length(receiver);
  test.checks.expect(length >= 4 * 90, "impulse model gives a burst of " + std::to_string(length) +
                                           " ADC samples, at least the 90 symbols from the lead to the gap's end");
  bench.run_until([&] { return bench.ends[receiver]->cycle >= opening - lead; }, receiver,
                  opening - lead - bench.ends[receiver]->cycle + 2 * clocks, "start of the burst");
  bench.ends[receiver]->noise.start_burst(length);
  uint64_t burst_at = bench.ends[0]->cycle;

  // Until the slave carries data or leaves phase 3B
  SilenceLog log;
  bool retrained = false;
  bool opened = false;
  uint64_t end_budget = (GDF_CFG_P3B_LIMIT_RESET + kSilenceSymbols) * static_cast<uint64_t>(test.clocks(0));
  while (bench.ends[0]->cycle - burst_at < end_budget) {
    if (!bench.run_cycles(0, poll)) return false;
    opened = bench.board[sender].sessions() > sessions[sender];
    if (bench.link_up(0) && bench.link_up(1)) break;
    if (regs::kPhase.get(bench.read(receiver, regs::kPhase.addr)) < kPhase3b) {
      retrained = true;
      log.silent[receiver] = true;
      log.at[receiver] = bench.ends[sender]->cycle;
      break;
    }
  }
  uint64_t after_burst = (bench.ends[0]->cycle - burst_at) / static_cast<uint64_t>(test.clocks(0));
  std::printf("result: the slave %s the master's marker under the burst, %s within %llu symbols of the burst\n",
              opened ? "found" : "did not find",
              retrained ? "and retrained"
                        : (bench.link_up(0) && bench.link_up(1) ? "and both ends are in data mode"
                                                                : "and neither retrained nor reached data mode"),
              static_cast<unsigned long long>(after_burst));
  test.checks.expect(retrained || (bench.link_up(0) && bench.link_up(1)),
                     "the slave retrains or both ends reach data mode within phase 3B's limit");
  if (retrained && bench.link_up(sender)) {
    bench.run_until([&] { return !bench.link_up(sender); }, sender,
                    kSilenceSymbols * static_cast<uint64_t>(test.clocks(sender)), "master leaving data mode");
    log.closed[sender] = !bench.link_up(sender);
    log.closed_at[sender] = bench.ends[sender]->cycle;
    test.checks.expect(log.closed[sender], "master leaves data mode within 20,000 symbols of the slave's retrain");
    log.silent[sender] = true;
    log.at[sender] = bench.ends[receiver]->cycle;
  }
  if (retrained && !bench.run_cycles(0, kDrainSymbols * static_cast<uint64_t>(test.clocks(0)))) return false;
  if (!retrained && bench.link_up(0) && bench.link_up(1) && !test.traffic(2000)) return false;
  for (int i = 0; i < 2; ++i) report_silence(test, i, log, silent_before[i]);
  test.report_streams();
  return true;
}

// RESETS IN THE MASTER'S PHASE 1
// A hard reset of one end while the master sends phase 1. The slave is reset early in that phase,
// and the master once the slave adapts on it, or the master retrains by software there. Both ends
// must reach data mode within the cold start budget of 300,000 symbols counted from that event.
constexpr uint64_t kSlaveResetSymbols = 5000;    // into the master's phase 1
constexpr uint64_t kMasterResetSymbols = 40000;  // into the master's phase 1, the slave in ADAPT

bool reset_in_phase1(LinkTest& test, int index, uint64_t into_phase, bool retrain = false) {
  Bench& bench = test.bench;
  test.leave_reset({0, 1});
  test.configure(0, true);
  test.configure(1, false);
  test.set_width();

  // Into the master's phase 1
  constexpr uint32_t kPhase1 = 1;
  const uint64_t poll = kStatusSymbols * static_cast<uint64_t>(test.clocks(0));
  const uint64_t budget = kColdStartSymbols * static_cast<uint64_t>(test.clocks(0));
  while (regs::kPhase.get(bench.read(0, regs::kPhase.addr)) != kPhase1) {
    if (bench.ends[0]->cycle > budget) {
      test.checks.expect(false, "master reaches phase 1");
      return false;
    }
    if (!bench.run_cycles(0, poll)) return false;
  }
  if (!bench.run_cycles(0, into_phase * static_cast<uint64_t>(test.clocks(0)))) return false;
  uint32_t status = bench.read(1 - index, regs::kPhase.addr);
  std::printf("result: %s %s %llu symbols into the master's phase 1, %s in phase %s\n", test.name(index).c_str(),
              retrain ? "retrains" : "reset", static_cast<unsigned long long>(into_phase),
              test.name(1 - index).c_str(), regs::phase_name(regs::kPhase.get(status)));

  bench.run_until([&] { return bench.ends[index]->apb.idle(); }, index, 1000, "idle register bus");
  uint64_t reset_cycle = bench.ends[0]->cycle;
  if (retrain) {
    bench.write(index, regs::kCtrlAddr, GDF_CTRL_RETRAIN_MASK);
  } else {
    bench.hard_reset(index, 24);
    test.leave_reset({index});
    test.configure(index, index == 0);
  }

  bool up = test.wait_link_up(kColdStartSymbols, bench.ends[0]->rate);
  uint64_t symbols = (bench.ends[0]->cycle - reset_cycle) / static_cast<uint64_t>(test.clocks(0));
  std::printf("result: %s at both ends %llu symbols after the event, requirement at most 300,000\n",
              up ? "data mode" : "no data mode", static_cast<unsigned long long>(symbols));
  test.checks.expect(up, "both ends reach data mode within 300,000 symbols of the event");
  if (!up || !test.traffic(2000)) return false;
  test.start_measure();
  if (!test.traffic(5000)) return false;
  test.stop_measure();
  test.check_session(1);
  test.report(false);
  test.report_streams();
  return true;
}

bool link_reset_phase1_slave(LinkTest& test) { return reset_in_phase1(test, 1, kSlaveResetSymbols); }
bool link_reset_phase1_master(LinkTest& test) { return reset_in_phase1(test, 0, kMasterResetSymbols); }
bool link_retrain_phase1_master(LinkTest& test) { return reset_in_phase1(test, 0, kMasterResetSymbols, true); }

// BETA RAMP IN DATA MODE
// Software moves the slave's active beta entry, so beta ramps to the new target at the slew rate, and in
// one case an impulse burst is placed inside that ramp. The burst holds c[-1] while beta keeps moving, so
// the proportional path alone moves the phase until it ends. Both cases must end as any burst must.
constexpr int32_t kRampBetaMove = 400;       // C LSB added to the active entry, about 2 steps of the detector
constexpr uint64_t kRampBurstDelay = 100;    // symbols from the write to the burst
constexpr uint64_t kRampFollowSymbols = 5000;

bool beta_ramp(LinkTest& test, bool burst) {
  Bench& bench = test.bench;
  const int slave = 1;
  if (!test.bring_up() || !test.traffic(kSettleSymbols)) return false;
  bench.write(slave, regs::kIrqStatusAddr, 0xffffffffu);
  double snr_before = 0.25 * regs::kSnr.get(bench.read(slave, regs::kSnr.addr));
  Scoreboard& board = bench.board[0];
  board.tolerate_suspect = true;
  uint64_t skipped_before = board.skipped();
  uint64_t falls_before = bench.ends[slave]->stats.link_up_falls;
  const EndStats& stats = bench.ends[slave]->stats;
  auto net_steps = [&] { return static_cast<int64_t>(stats.steps_later) - static_cast<int64_t>(stats.steps_earlier); };
  auto beta_eff = [&] {
    return static_cast<int16_t>(bench.read(slave, GDF_BETA_EFF_OFFSET) & GDF_BETA_EFF_VALUE_MASK);
  };

  // Target and slew
  uint32_t agc = bench.read(slave, GDF_AGC_OFFSET);
  uint32_t index = (agc & GDF_AGC_BETA_INDEX_MASK) >> GDF_AGC_BETA_INDEX_SHIFT;
  uint32_t entry = bench.read(slave, GDF_CFG_BETA_OFFSET(index));
  int32_t target = static_cast<int16_t>(entry & 0xffffu);
  uint32_t slew = (bench.read(slave, GDF_CFG_TED_OFFSET) & GDF_CFG_TED_BETA_SLEW_MASK) >> GDF_CFG_TED_BETA_SLEW_SHIFT;
  int16_t settled = beta_eff();
  test.checks.expect(settled == target, "slave: beta settled on entry " + std::to_string(index) + " (" +
                                            std::to_string(settled) + ", table " + std::to_string(target) + ")");
  test.checks.expect(slew > 0, "slave: beta slew " + std::to_string(slew) + " C LSB a symbol, so the entry ramps");
  if (slew == 0) return false;

  // Ramp start
  const int32_t moved = target + kRampBetaMove;
  const uint64_t ramp = static_cast<uint64_t>(kRampBetaMove) / slew;
  int64_t steps_write = net_steps();
  bench.write(slave, GDF_CFG_BETA_OFFSET(index), (entry & ~0xffffu) | (static_cast<uint32_t>(moved) & 0xffffu));
  if (!bench.run_cycles(0, kRampBurstDelay * static_cast<uint64_t>(test.clocks(0)))) return false;
  int16_t at_burst = beta_eff();
  test.checks.expect(at_burst != settled && at_burst != moved,
                     "slave: beta ramping " + std::to_string(kRampBurstDelay) + " symbols after the write (" +
                         std::to_string(at_burst) + ")");

  // Burst inside the ramp
  uint64_t length = 0;
  int64_t steps_burst = net_steps();
  int16_t at_end = at_burst;
  if (burst) {
    length = bench.impulse_length(slave);
    test.checks.expect(length > 0 && length / 4 + kRampBurstDelay < ramp,
                       "impulse of " + std::to_string(length) + " ADC samples ends inside the ramp of " +
                           std::to_string(ramp) + " symbols");
    bench.ends[slave]->noise.start_burst(length);
    if (!bench.run_cycles(0, (length / 4 + 1) * static_cast<uint64_t>(test.clocks(0)))) return false;
    at_end = beta_eff();
    test.checks.expect(at_end != moved, "slave: beta still ramping at the end of the burst (" +
                                            std::to_string(at_end) + ")");
  }
  int64_t steps_end = net_steps();

  // Ramp end and the follow window
  uint64_t waited = 0;
  while (beta_eff() != moved && waited < 4 * ramp) {
    if (!bench.run_cycles(0, 16ull * static_cast<uint64_t>(test.clocks(0)))) return false;
    waited += 16;
  }
  test.checks.expect(beta_eff() == moved, "slave: beta reaches the new entry " + std::to_string(moved));
  int64_t steps_ramp = net_steps();
  if (!bench.run_cycles(0, kRampFollowSymbols * static_cast<uint64_t>(test.clocks(0)))) return false;
  int64_t steps_follow = net_steps();

  bool retrained = bench.ends[slave]->stats.link_up_falls > falls_before;
  if (retrained) {
    bool up = test.wait_link_up(kColdStartSymbols, bench.ends[0]->rate);
    test.checks.expect(up, "after a retrain both ends return to data mode within 300,000 symbols");
    if (!up) return false;
  }
  test.start_measure();
  if (!test.traffic(5000)) return false;
  test.stop_measure();
  uint32_t irq = bench.read(slave, regs::kIrqStatusAddr);
  double snr_after = 0.25 * regs::kSnr.get(bench.read(slave, regs::kSnr.addr));

  std::printf("result: slave beta %d moved to %d over %llu symbols%s, %s\n", target, moved,
              static_cast<unsigned long long>(ramp),
              burst ? (", impulse of " + std::to_string(length) + " ADC samples " + std::to_string(kRampBurstDelay) +
                       " symbols into the ramp (beta " + std::to_string(at_burst) + " to " + std::to_string(at_end) + ")")
                          .c_str()
                    : "",
              retrained ? "retrained the link" : "held data mode");
  std::printf("result: slave net phase steps: %lld before the burst, %lld during it, %lld to the end of the ramp, "
              "%lld in the %llu symbols after it, %lld in all\n",
              static_cast<long long>(steps_burst - steps_write), static_cast<long long>(steps_end - steps_burst),
              static_cast<long long>(steps_ramp - steps_end), static_cast<long long>(steps_follow - steps_ramp),
              static_cast<unsigned long long>(kRampFollowSymbols), static_cast<long long>(steps_follow - steps_write));
  std::printf("result: slave SNR %.2f dB before the write and %.2f dB after, %llu beats marked suspect, %llu skipped\n",
              snr_before, snr_after, static_cast<unsigned long long>(board.unchecked()),
              static_cast<unsigned long long>(board.skipped() - skipped_before));
  if (burst) {
    test.checks.expect((irq & GDF_IRQ_STATUS_BURST_START_MASK) != 0, "IRQ_STATUS.BURST_START set, so c[-1] was held");
    test.checks.expect(board.unchecked() > 0, "the burst marks receive beats suspect");
  } else {
    test.checks.expect((irq & GDF_IRQ_STATUS_BURST_START_MASK) == 0, "no burst flagged by the ramp alone");
    test.checks.expect(!retrained, "the ramp alone does not retrain the link");
  }
  test.checks.expect(board.skipped() - skipped_before <= board.unchecked(), "no more beats lost than were marked suspect");
  test.checks.expect(snr_after >= snr_before - 1.0, "slicer SNR back within 1 dB, so nothing diverged");
  test.report(false);
  test.report_streams();
  return true;
}

bool link_beta_ramp(LinkTest& test) { return beta_ramp(test, false); }
bool link_beta_ramp_burst(LinkTest& test) { return beta_ramp(test, true); }

// CONSTELLATION APPLY IN DATA MODE
// The master's transmit source offers a beat in every cycle, so its FIFO stays full, and software
// applies PAM-8 there, in the second case with a rate step as well. The master must send every
// queued beat at PAM-4, one a symbol with o_tx_tready low, and retrain with the apply cause at the
// first receive tick after its FIFO has emptied. The case ends before the link trains again.
constexpr uint32_t kCauseApply = 2;
constexpr uint32_t kAppliedConst = 2;      // PAM-8
constexpr uint32_t kAppliedRate = 1;       // 3 MBd
constexpr uint64_t kFifoBeats = 16;        // transmit FIFO of the stream
constexpr uint64_t kDrainLimitTicks = 65;  // the sequencer retrains at this tick, drained or not
constexpr uint64_t kFarSymbols = 1000;     // the far end's line, delay line and receive FIFO

bool const_apply_drain(LinkTest& test, bool rate_step) {
  Bench& bench = test.bench;
  if (!test.bring_up() || !test.traffic(2000)) return false;
  const int sender = 0;
  const int receiver = 1;
  End& end = *bench.ends[sender];
  const uint64_t clocks = static_cast<uint64_t>(test.clocks(sender));
  const uint32_t mask = bench.board[sender].mask;

  // Beats at both ports, and the sender's ready and link state after the apply
  std::vector<uint8_t> accepted;
  std::vector<std::pair<uint8_t, uint8_t>> delivered;
  size_t accepted_at_apply = 0;
  uint64_t apply_cycle = 0;
  uint64_t fall_cycle = 0;
  uint64_t ready_cycles = 0;
  auto watch = bench.on_edge;
  bench.on_edge = [&, watch](int index) {
    watch(index);
    const Vgdf_top& top = *bench.ends[index]->top;
    if (!top.i_rst_n) return;
    if (index == sender) {
      if (top.i_tx_tvalid && top.o_tx_tready) accepted.push_back(static_cast<uint8_t>(top.i_tx_tdata & mask));
      if (apply_cycle == 0 || fall_cycle > 0) return;
      if (!top.o_link_up)
        fall_cycle = end.cycle;
      else if (top.o_tx_tready)
        ++ready_cycles;
    } else if (apply_cycle > 0 && top.o_rx_tvalid && top.i_rx_tready) {
      delivered.push_back({top.o_rx_tdata, top.o_rx_tuser});
    }
  };

  // Full transmit FIFO and cleared counters
  end.settings.tx_valid_prob = 1.0;
  bench.run_cycles(sender, 100 * clocks);
  bench.read(sender, GDF_TX_FLUSH_COUNT_OFFSET);
  bench.read(sender, GDF_TX_UNDERRUN_COUNT_OFFSET);

  // Shadow write, then the apply, whose pulse comes in the cycle in which o_pready completes the write
  uint32_t word = bench.read(sender, regs::kDataConst.addr);
  word = regs::kDataConst.put(word, kAppliedConst);
  if (rate_step) word = regs::kRate.put(word, kAppliedRate);
  bench.write(sender, regs::kDataConst.addr, word);
  bool applied = false;
  ApbOp apply;
  apply.write = true;
  apply.addr = regs::kCtrlAddr;
  apply.data = regs::kApply;
  apply.done = [&](uint32_t, bool) {
    applied = true;
    apply_cycle = end.cycle;
    accepted_at_apply = accepted.size();
  };
  end.apb.push(apply);
  bench.run_until([&] { return applied; }, sender, 1000, "apply write");
  test.checks.expect(bench.link_up(sender) && bench.link_up(receiver), "both ends in data mode at the apply");

  // Drain, then the retrain
  bench.run_until([&] { return fall_cycle > 0; }, sender, (kDrainLimitTicks + 2) * clocks,
                  test.name(sender) + " leaving data mode after the apply");
  if (bench.failed()) {
    bench.on_edge = watch;
    return false;
  }
  uint64_t drain = fall_cycle - apply_cycle;
  std::printf("result: %s left data mode %llu cycles (%.1f symbols) after the apply pulse, %llu beats accepted "
              "before it\n",
              test.name(sender).c_str(), static_cast<unsigned long long>(drain),
              static_cast<double>(drain) / static_cast<double>(clocks),
              static_cast<unsigned long long>(accepted_at_apply));
  test.checks.expect(drain >= (kFifoBeats - 2) * clocks,
                     test.name(sender) + ": stays in data mode while its queued beats go out, at least " +
                         std::to_string(kFifoBeats - 2) + " symbols");
  test.checks.expect(drain <= (kFifoBeats + 2) * clocks,
                     test.name(sender) + ": retrains at the first receive tick after its FIFO has emptied, within " +
                         std::to_string(kFifoBeats + 2) + " symbols");
  test.checks.expect(ready_cycles == 0, test.name(sender) + ": o_tx_tready low from the cycle after the apply to "
                                                            "the retrain, high in " +
                                            std::to_string(ready_cycles) + " cycles");
  test.checks.expect(accepted.size() == accepted_at_apply,
                     test.name(sender) + ": no beat accepted after the apply pulse");

  // Counters and status after the retrain
  bench.run_cycles(sender, 10 * clocks);
  uint32_t flushed = bench.read(sender, GDF_TX_FLUSH_COUNT_OFFSET) & GDF_TX_FLUSH_COUNT_COUNT_MASK;
  uint32_t underruns = bench.read(sender, GDF_TX_UNDERRUN_COUNT_OFFSET) & GDF_TX_UNDERRUN_COUNT_COUNT_MASK;
  uint32_t status = bench.read(sender, regs::kCause.addr);
  uint32_t active = bench.read(sender, regs::kActiveConst.addr);
  std::printf("result: TX_FLUSH_COUNT %u, TX_UNDERRUN_COUNT %u, cause %u, phase %s\n", flushed, underruns,
              regs::kCause.get(status), regs::phase_name(regs::kPhase.get(status)));
  test.checks.expect(flushed == 0,
                     test.name(sender) + ": TX_FLUSH_COUNT reads " + std::to_string(flushed) + ", no beat flushed");
  test.checks.expect(regs::kCause.get(status) == kCauseApply && regs::kPhase.get(status) == regs::kPhaseQuiet,
                     test.name(sender) + ": quiet state with STATUS.CAUSE the apply cause (2)");
  test.checks.expect(regs::kActiveConst.get(active) == kAppliedConst &&
                         regs::kActiveRate.get(active) == (rate_step ? kAppliedRate : 0u),
                     test.name(sender) + ": ACTIVE holds the applied constellation and rate");

  // The queued beats at the far end, in order and at PAM-4. The line runs about 10 dB above the PAM-4
  // margin, so a beat that the far end's silence detector marks is compared as well.
  bench.run_cycles(receiver, kFarSymbols * clocks);
  const size_t count = std::min<size_t>(kFifoBeats, accepted_at_apply);
  const size_t first = accepted_at_apply - count;
  size_t found = delivered.size();
  uint64_t marked = 0;
  for (size_t start = 0; start + count <= delivered.size() && found == delivered.size(); ++start) {
    size_t k = 0;
    while (k < count && delivered[start + k].first == accepted[first + k]) ++k;
    if (k == count) found = start;
  }
  if (found < delivered.size())
    for (size_t k = 0; k < count; ++k) marked += delivered[found + k].second & 1;
  std::printf("result: %s: the last %zu beats accepted before the apply %s among %zu beats delivered after it, %llu "
              "of them marked suspect\n",
              bench.board[sender].name.c_str(), count, found < delivered.size() ? "found in order" : "not found",
              delivered.size(), static_cast<unsigned long long>(marked));
  test.checks.expect(found < delivered.size(), bench.board[sender].name + ": the last " + std::to_string(count) +
                                                   " beats accepted before the apply arrive in order at PAM-4");

  bench.on_edge = watch;
  test.report_streams();
  return true;
}

bool link_const_apply_drain(LinkTest& test) { return const_apply_drain(test, false); }
bool link_const_apply_drain_rate(LinkTest& test) { return const_apply_drain(test, true); }

// FIRST CYCLE OF A RESET
// The slave's sink stalls so that a receive beat is offered, its transmit source stops so that
// o_tx_tready is high, and its front end holds off the acknowledge of a phase step. A hard reset then
// starts in the second access cycle of a register read, in which o_pready would complete it, or a soft
// reset by CTRL.SOFT_RESET. The outputs that the reset holds low must be low in its first cycle, and a
// soft reset must keep the offered beat.
constexpr uint64_t kRequestSymbols = 20000;  // longest wait for a step request of the slave
constexpr int kHardResetCycles = 24;

struct PortCycle {
  bool rst_n = true;
  bool setup = false;        // psel without penable
  bool soft_write = false;   // first access cycle of a CTRL write with SOFT_RESET
  bool read_access = false;  // first access cycle of a read
  bool pready = false;
  bool phase_req = false;
  bool tx_tready = false;
  bool rx_tvalid = false;
  uint8_t rx_tdata = 0;
  uint8_t rx_tuser = 0;
};

PortCycle sample_ports(const Vgdf_top& top, const PortCycle& before) {
  PortCycle now;
  bool access = top.i_psel && top.i_penable && before.setup;
  now.rst_n = top.i_rst_n;
  now.setup = top.i_psel && !top.i_penable;
  now.soft_write = access && top.i_pwrite && (top.i_paddr & ~3u) == GDF_CTRL_OFFSET &&
                   (top.i_pwdata & GDF_CTRL_SOFT_RESET_MASK) != 0;
  now.read_access = access && !top.i_pwrite;
  now.pready = top.o_pready;
  now.phase_req = top.o_phase_req;
  now.tx_tready = top.o_tx_tready;
  now.rx_tvalid = top.o_rx_tvalid;
  now.rx_tdata = top.o_rx_tdata;
  now.rx_tuser = top.o_rx_tuser;
  return now;
}

bool reset_first_cycle(LinkTest& test, bool hard) {
  Bench& bench = test.bench;
  if (!test.bring_up() || !test.traffic(2000)) return false;
  const int index = 1;
  End& end = *bench.ends[index];
  const Vgdf_top& top = *end.top;
  const uint64_t clocks = static_cast<uint64_t>(test.clocks(index));
  const std::string who = test.name(index) + ": ";
  const std::string kind = hard ? "hard" : "soft";

  // Port values of the slave's last two cycles. The soft reset starts in the cycle after the first
  // access cycle of its write, because the register file acts in that access cycle and drives its
  // command outputs from the next.
  PortCycle before;
  PortCycle now;
  bool armed = false;
  bool seen = false;
  auto watch = bench.on_edge;
  bench.on_edge = [&, watch](int i) {
    watch(i);
    if (i != index) return;
    before = now;
    now = sample_ports(top, before);
    if (armed && now.read_access) {
      bench.hard_reset(index, kHardResetCycles);
      armed = false;
    }
    bool first = hard ? !now.rst_n && before.rst_n : now.rst_n && before.soft_write;
    if (!first || seen) return;
    seen = true;
    std::printf("result: first cycle of the %s reset, cycle before: o_phase_req %d o_tx_tready %d o_rx_tvalid %d; "
                "first cycle: o_phase_req %d o_tx_tready %d o_rx_tvalid %d o_pready %d\n",
                kind.c_str(), before.phase_req, before.tx_tready, before.rx_tvalid, now.phase_req, now.tx_tready,
                now.rx_tvalid, now.pready);
    test.checks.expect(before.phase_req && before.tx_tready && before.rx_tvalid,
                       who + "step request held, o_tx_tready high and a receive beat offered before the reset");
    test.checks.expect(!now.phase_req, who + "o_phase_req low in the first cycle of the " + kind + " reset");
    test.checks.expect(!now.tx_tready, who + "o_tx_tready low in the first cycle of the " + kind + " reset");
    if (hard) {
      test.checks.expect(!now.rx_tvalid, who + "o_rx_tvalid low in the first cycle of the hard reset");
      test.checks.expect(!now.pready, who + "o_pready low in the first cycle of the hard reset, which is the second "
                                            "access cycle of a read");
      end.apb.drop();
      test.poll_busy[index] = false;
    } else {
      test.checks.expect(now.rx_tvalid && now.rx_tdata == before.rx_tdata && now.rx_tuser == before.rx_tuser,
                         who + "the offered receive beat unchanged in the first cycle of the soft reset");
      test.checks.expect(now.pready, who + "o_pready completes the soft reset write in that cycle");
    }
    end.ack_hold = false;
  };

  // Offered beat, open transmit port and a held step request
  end.rx_stall = true;
  end.settings.tx_valid_prob = 0.0;
  end.ack_hold = true;
  bench.run_until([&] { return top.o_rx_tvalid && top.o_tx_tready && top.o_phase_req; }, index,
                  kRequestSymbols * clocks, "offered beat, transmit ready and a held step request at the slave");

  if (hard) {
    bench.run_until([&] { return end.apb.idle(); }, index, 1000, "idle register bus");
    armed = true;
    bench.read_async(index, regs::kIdAddr, [](uint32_t, bool) {});
    bench.run_until([&] { return seen; }, index, 100, "first cycle of the hard reset");
    if (!bench.failed() && bench.run_cycles(index, 1)) test.leave_reset({index});
  } else {
    bench.soft_reset(index);
    if (bench.run_cycles(index, 1)) {
      bool done = false;
      uint32_t status = 0;
      bench.read_async(index, regs::kPhase.addr, [&](uint32_t word, bool) {
        status = word;
        done = true;
      });
      bench.run_until([&] { return done; }, index, 100, "status read after the soft reset");
      test.checks.expect(done && regs::kPhase.get(status) == regs::kPhaseQuiet && !regs::kDataMode.get(status),
                         who + "quiet state read in the first cycle after the soft reset");

      // The kept beat is the next one in order, which the scoreboard checks
      uint64_t beats = end.stats.rx_beats;
      end.rx_stall = false;
      bench.run_until([&] { return end.stats.rx_beats > beats; }, index, 100, "the kept beat taken");
      test.checks.expect(end.stats.rx_beats > beats, who + "the beat offered through the soft reset is taken");
    }
  }
  test.checks.expect(seen, who + "first cycle of the " + kind + " reset observed");

  bench.on_edge = watch;
  if (bench.failed()) return false;
  bench.run_cycles(0, 100 * clocks);
  test.report_streams();
  return true;
}

bool link_reset_first_cycle_hard(LinkTest& test) { return reset_first_cycle(test, true); }
bool link_reset_first_cycle_soft(LinkTest& test) { return reset_first_cycle(test, false); }

// Crystals 100 ppm apart; the main program sets the signs.
bool link_ppm(LinkTest& test) { return link_cold_start(test); }

// The requirement's tracking run: 500,000 symbols of data with all filters adapting and the
// crystals 100 ppm apart. The phase figures are gated unless the run tracks on M&M alone, whose
// drift is printed beside them. The phase is also printed for every tenth of the window.
bool link_track(LinkTest& test) {
  Bench& bench = test.bench;
  if (!test.bring_up() || !test.traffic(kSettleSymbols)) return false;
  test.start_measure();
  const uint64_t blocks = 10;
  double first[2] = {0.0, 0.0};
  double last[2] = {0.0, 0.0};
  for (uint64_t block = 0; block < blocks; ++block) {
    Measure start[2] = {bench.ends[0]->measure, bench.ends[1]->measure};
    if (!test.traffic(test.options.traffic_symbols / blocks)) return false;
    for (int i = 0; i < 2; ++i) {
      const Measure& now = bench.ends[i]->measure;
      uint64_t count = now.phase_samples - start[i].phase_samples;
      double mean = count ? (now.phase_sum - start[i].phase_sum) / static_cast<double>(count) : 0.0;
      if (block == 0) first[i] = mean;
      last[i] = mean;
      std::printf("result: %s block %llu sampling phase %+.2f/128 UI from the optimum\n", test.name(i).c_str(),
                  static_cast<unsigned long long>(block), mean);
    }
  }
  test.stop_measure();
  const char* what = test.options.mm_z ? "M&M-only tracking drift" : "tracking drift";
  for (int i = 0; i < 2; ++i) {
    const Measure& m = bench.ends[i]->measure;
    std::printf("result: %s %s %+.2f/128 UI from the first to the last tenth, mean %+.2f/128 UI, RMS jitter "
                "%.2f/128 UI (printed, not gated)\n",
                test.name(i).c_str(), what, last[i] - first[i], m.phase_mean(), m.phase_rms_jitter());
    test.checks.expect(m.phase_samples > 0, test.name(i) + ": sampling phase measured against the model's optimum");
    test.checks.expect(bench.ends[i]->stats.link_up_falls == 0, test.name(i) + ": no retrain in the tracking run");
    if (test.options.mm_z) continue;
    test.checks.expect(std::fabs(m.phase_mean()) <= kPhaseMeanSteps,
                       test.name(i) + ": mean sampling phase " + fixed(m.phase_mean(), 2) +
                           "/128 UI within 2/128 UI of the model's MMSE-optimal phase");
    test.checks.expect(m.phase_rms_jitter() <= kPhaseJitterSteps,
                       test.name(i) + ": RMS jitter " + fixed(m.phase_rms_jitter(), 2) + "/128 UI, at most 1/128 UI");
  }
  test.checks.expect(test.options.traffic_symbols >= kTrackSymbols || test.options.mm_z,
                     "tracking window of " + std::to_string(test.options.traffic_symbols) +
                         " symbols, at least 500,000");
  test.report(!test.options.mm_z);
  test.report_streams();
  return true;
}

// Throughput of the harness: reset, configuration and a stretch of activation, no data checks.
bool link_speed(LinkTest& test) {
  test.leave_reset({0, 1});
  test.configure(0, true);
  test.configure(1, false);
  bool ran = test.bench.run_cycles(0, test.options.budget_symbols * static_cast<uint64_t>(test.clocks(0)));
  test.checks.expect(ran, "ran " + std::to_string(test.options.budget_symbols) + " symbols");
  return ran;
}

// The checks that close every test, the throughput line and the verdict. Returns the exit code.
int finish(LinkTest& test, std::chrono::steady_clock::time_point start, const std::string& coverage_file) {
  // a test that stopped inside its window still prints what it measured
  if (test.measured && !test.reported) {
    test.stop_measure();
    test.report(false);
    test.report_streams();
  }
  for (const Scoreboard& board : test.bench.board)
    test.checks.expect(board.errors() == 0, board.name + ": " + std::to_string(board.errors()) +
                                                " wrong beats without the suspect mark" +
                                                (board.errors() > 0 ? ", first " + board.first_error : ""));
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  uint64_t cycles = test.bench.total_cycles();
#if VM_COVERAGE
  if (coverage_file.empty())
    test.bench.context.coveragep()->write();
  else
    test.bench.context.coveragep()->write(coverage_file);
#else
  (void)coverage_file;
#endif
  // A forked case's processor time starts at the fork, so it covers the case alone.
  double processor = static_cast<double>(std::clock()) / CLOCKS_PER_SEC;
  std::printf("result: %llu clock cycles of both ends in %.1f s, %.0f cycles a second, %.1f s of processor time\n",
              static_cast<unsigned long long>(cycles), seconds, seconds > 0 ? cycles / seconds : 0.0, processor);

  int code = 0;
  if (test.bench.failed()) {
    std::printf("FAIL: %s\n", test.bench.failure().c_str());
    code = 1;
  } else if (test.checks.failed > 0 || test.checks.count == 0) {
    std::printf("FAIL: %d of %d checks failed\n", test.checks.failed, test.checks.count);
    code = 1;
  } else {
    std::printf("PASS: %d checks\n", test.checks.count);
  }
  std::fflush(stdout);
  return code;
}

// CONVERGED START
// The cold start forks one process a case at the cycle in which both ends first reach data mode. Each case
// then runs from the state that it would have reached by its own cold start, because that start is the same
// for every case below, and writes its own log, coverage and exit code under its folder of +out.
const char* const kConvergedCases[] = {
    "link_reset_hard_master", "link_reset_hard_slave", "link_reset_soft_master", "link_reset_soft_slave",
    "link_rx_backpressure",   "link_rate_change",      "link_impulse_burst",     "link_pam4",
    "link_agc_step_master",   "link_agc_step_slave",    "link_margin",
    "link_agc_step_small",           "link_impulse_long",
    "link_silent_reset_hard_master", "link_silent_reset_hard_slave", "link_silent_reset_soft_master",
    "link_silent_reset_soft_slave",  "link_silent_cut_master",       "link_silent_cut_slave",
    "link_silent_marker_burst",      "link_beta_ramp",               "link_beta_ramp_burst",
    "link_const_apply_drain",        "link_const_apply_drain_rate",  "link_reset_first_cycle_hard",
    "link_reset_first_cycle_soft",
};

struct Branch {
  std::string name;
  std::function<bool(LinkTest&)> run;
  pid_t pid = -1;
  int code = -1;  // exit code, once waited for
};

int exit_code(int status) {
  return WIFEXITED(status) ? WEXITSTATUS(status) : 128 + (WIFSIGNALED(status) ? WTERMSIG(status) : 0);
}

void write_text(const std::string& path, const std::string& text) {
  std::ofstream out(path, std::ios::trunc);
  out << text;
}

// Copies the first bytes of this process's standard output file, the cold start's log so far, into fd.
void copy_log(off_t bytes, int fd) {
  int in = open("/proc/self/fd/1", O_RDONLY);
  if (in < 0) return;
  char buffer[65536];
  while (bytes > 0) {
    ssize_t got = read(in, buffer, static_cast<size_t>(std::min<off_t>(bytes, sizeof(buffer))));
    if (got <= 0) break;
    if (write(fd, buffer, static_cast<size_t>(got)) != got) break;
    bytes -= got;
  }
  close(in);
}

void fork_branches(LinkTest& test, Options& options, std::vector<Branch>& branches,
                   std::chrono::steady_clock::time_point start) {
  for (Branch& branch : branches) {
    std::fflush(stdout);
    std::fflush(stderr);
    struct stat log_stat;
    off_t log_bytes = fstat(1, &log_stat) == 0 && S_ISREG(log_stat.st_mode) ? log_stat.st_size : 0;
    pid_t pid = fork();
    if (pid < 0) {
      test.bench.log("fork for " + branch.name + " failed");
      continue;
    }
    if (pid > 0) {
      branch.pid = pid;
      int status = 0;
      if (options.branches_serial && waitpid(pid, &status, 0) == pid) branch.code = exit_code(status);
      continue;
    }

    // child
    std::string dir = options.out_dir + "/" + branch.name;
    int log = open((dir + "/sim.log").c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
    if (log < 0) _exit(3);
    copy_log(log_bytes, log);
    dup2(log, 1);
    dup2(log, 2);
    close(log);
    std::printf("test %s continues from the converged state of link_cold_start at master cycle %llu\n",
                branch.name.c_str(), static_cast<unsigned long long>(test.bench.ends[0]->cycle));
    options.test = branch.name;
    test.resumed = true;
    branch.run(test);
    int code = finish(test, start, dir + "/coverage.dat");
    _exit(code);
  }
}

// Waits for every forked case and writes its exit code. A case that never started fails with a log that
// says why.
void wait_branches(const Options& options, std::vector<Branch>& branches) {
  for (Branch& branch : branches) {
    std::string dir = options.out_dir + "/" + branch.name;
    int code = 1;
    if (branch.pid < 0) {
      write_text(dir + "/sim.log", "FAIL: " + branch.name +
                                       " did not start, because the cold start did not reach data mode at both ends\n");
    } else if (branch.code >= 0) {
      code = branch.code;
    } else {
      int status = 0;
      if (waitpid(branch.pid, &status, 0) == branch.pid) code = exit_code(status);
    }
    write_text(dir + "/exit", std::to_string(code) + "\n");
  }
}

}  // namespace

int main(int argc, char** argv) {
  Options options = parse(argc, argv);

  BenchSettings bench_settings;
  bench_settings.channel_dir = options.channel_dir;
  bench_settings.loop = options.loop;
  bench_settings.seed = options.seed;
  bench_settings.white_noise = options.noise;
  bench_settings.xtalk_noise = options.noise;
  bool burst_case = options.test == "link_impulse_burst" || options.test == "link_impulse_long" ||
                    options.test == "link_silent_marker_burst";
  bench_settings.impulse_noise = options.impulse || burst_case;
  bench_settings.impulse_schedule = !burst_case;
  // The impulse case needs the burst model loaded without its schedule. This draws no noise sample until a
  // burst starts, so the other cases run as they would without it.
  if (!options.branches.empty()) {
    bench_settings.impulse_noise = true;
    bench_settings.impulse_schedule = false;
  }
  bench_settings.crossed = options.test.rfind("link_crossed", 0) == 0;
  bench_settings.max_cycles = options.max_cycles;
  bench_settings.argc = argc;
  bench_settings.argv = argv;
  bool track = options.test == "link_track" || options.test == "link_track_mm";
  if (options.test == "link_track_mm") options.mm_z = true;
  if (track && !options.traffic_given) options.traffic_symbols = kTrackSymbols;
  if (!options.ppm_given && (options.test == "link_ppm_plus" || track)) {
    options.ppm_master = 50.0;
    options.ppm_slave = -50.0;
  }
  if (!options.ppm_given && options.test == "link_ppm_minus") {
    options.ppm_master = -50.0;
    options.ppm_slave = 50.0;
  }

  EndSettings master;
  master.name = "master";
  master.ppm = options.ppm_master;
  master.first_edge = 0.0;
  master.seed = options.seed * 2 + 1;
  EndSettings slave;
  slave.name = "slave";
  slave.ppm = options.ppm_slave;
  slave.first_edge = 0.37 / kClockHz;
  slave.seed = options.seed * 2 + 2;

  std::map<std::string, std::function<bool(LinkTest&)>> tests = {
      {"link_cold_start", link_cold_start},
      {"link_reset_hard_master", link_reset_hard_master},
      {"link_reset_hard_slave", link_reset_hard_slave},
      {"link_reset_soft_master", link_reset_soft_master},
      {"link_reset_soft_slave", link_reset_soft_slave},
      {"link_rx_backpressure", link_rx_backpressure},
      {"link_rate_change", link_rate_change},
      {"link_crossed_pair", link_crossed_pair},
      {"link_crossed_pam8", link_crossed_pair},
      {"link_crossed_pam16", link_crossed_pair},
      {"link_crossed_pam32", link_crossed_pair},
      {"link_impulse_burst", link_impulse_burst},
      {"link_ppm_plus", link_ppm},
      {"link_ppm_minus", link_ppm},
      {"link_pam4", link_constellation},
      {"link_pam8", link_constellation},
      {"link_pam16", link_constellation},
      {"link_pam32", link_constellation},
      {"link_agc_step_master", link_agc_step_master},
      {"link_agc_step_slave", link_agc_step_slave},
      {"link_agc_step_small", link_agc_step_small},
      {"link_agc_step_master_pam16", link_agc_step_master},
      {"link_agc_drop_master_pam16", link_agc_drop_master},
      {"link_impulse_long", link_impulse_long},
      {"link_reset_phase1_slave", link_reset_phase1_slave},
      {"link_reset_phase1_master", link_reset_phase1_master},
      {"link_retrain_phase1_master", link_retrain_phase1_master},
      {"link_margin", link_margin},
      {"link_beta_ramp", link_beta_ramp},
      {"link_beta_ramp_burst", link_beta_ramp_burst},
      {"link_const_apply_drain", link_const_apply_drain},
      {"link_const_apply_drain_rate", link_const_apply_drain_rate},
      {"link_reset_first_cycle_hard", link_reset_first_cycle_hard},
      {"link_reset_first_cycle_soft", link_reset_first_cycle_soft},
      {"link_silent_reset_hard_master", link_silent_reset_hard_master},
      {"link_silent_reset_hard_slave", link_silent_reset_hard_slave},
      {"link_silent_reset_soft_master", link_silent_reset_soft_master},
      {"link_silent_reset_soft_slave", link_silent_reset_soft_slave},
      {"link_silent_cut_master", link_silent_cut_master},
      {"link_silent_cut_slave", link_silent_cut_slave},
      {"link_silent_marker_burst", link_silent_marker_burst},
      {"link_rate2_pam8", link_rate_cover},
      {"link_rate2_third_pam8", link_rate_cover},
      {"link_rate3_pam16", link_rate_cover},
      {"link_rate4_pam4", link_rate_cover},
      {"link_rate5_pam4", link_rate_cover},
      {"link_rate6_pam8", link_rate_cover},
      {"link_rate7_pam16", link_rate_cover},
      {"link_track", link_track},
      {"link_track_mm", link_track},
      {"link_speed", link_speed},
  };
  // data constellation codes by the name's ending, the reset value otherwise
  const std::pair<const char*, uint32_t> endings[] = {{"_pam4", 1}, {"_pam8", 2}, {"_pam16", 3}, {"_pam32", 4}};
  auto found = tests.find(options.test);
  if (found == tests.end()) {
    std::printf("FAIL: unknown test %s\n", options.test.c_str());
    return 2;
  }

  LinkTest test(options, bench_settings, master, slave);
  for (const auto& ending : endings) {
    size_t length = std::strlen(ending.first);
    if (options.test.size() > length && options.test.compare(options.test.size() - length, length, ending.first) == 0)
      test.data_const = ending.second;
  }
  // the loop's own rate unless one is given
  double own_rate = test.model_column("rate_step");
  test.rate = options.rate >= 0 ? options.rate : (own_rate >= 0.0 ? static_cast<int>(own_rate) : 0);
  if (test.rate < 0 || test.rate > 7) {
    std::printf("FAIL: rate step %d\n", test.rate);
    return 2;
  }
  if (!options.beta_file.empty() && !test.load_beta_table(options.beta_file)) {
    std::printf("FAIL: beta table %s unreadable or incomplete\n", options.beta_file.c_str());
    return 2;
  }
  double optimum = test.model_value("feasible_frac_steps");
  if (optimum >= 0.0) test.bench.optimum_fraction = optimum / kStepsPerUi;
  std::printf("test %s, %s at rate step %d (%d clocks a symbol), seed %llu, crystals %+.1f and %+.1f ppm, noise %s, "
              "data constellation code %u%s\n",
              options.test.c_str(), options.loop.c_str(), test.rate, kClocksPerSymbol[test.rate],
              static_cast<unsigned long long>(options.seed),
              options.ppm_master, options.ppm_slave, options.noise ? "white and crosstalk" : "off", test.data_const,
              options.mm_z ? ", tracking on M&M on z" : "");
  if (options.los_level >= 0)
    std::printf("CFG_LOS.LEVEL %lld at both ends instead of the reset value, for diagnosis\n",
                static_cast<long long>(options.los_level));

  auto start = std::chrono::steady_clock::now();

  // converged start of the listed cases
  std::vector<Branch> branches;
  for (const std::string& name : options.branches) {
    bool known = false;
    for (const char* converged : kConvergedCases) known = known || name == converged;
    if (options.test != "link_cold_start" || !known || options.out_dir.empty()) {
      std::printf("FAIL: %s cannot start from the converged state of %s\n", name.c_str(), options.test.c_str());
      return 2;
    }
    branches.push_back({name, tests.at(name)});
  }
  if (!branches.empty()) {
    test.on_converged = [&] {
      fork_branches(test, options, branches, start);
      if (!options.branch_only) return;
      wait_branches(options, branches);
      std::fflush(stdout);
      _exit(0);
    };
  }

  found->second(test);
  int code = finish(test, start, "");
  if (!branches.empty()) wait_branches(options, branches);
  return code;
}
