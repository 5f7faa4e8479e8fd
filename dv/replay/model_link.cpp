// Two closed-loop models of gdf_top joined by the loop model, in the link testbench's order of events.
#include <algorithm>
#include <cctype>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "afe_model.h"
#include "gdf_regs.h"
#include "gdf_tlm_instance.h"
#include "link_channel.h"
#include "plusargs.h"
#include "replay_regs.h"

namespace modellink {

using replay::AfeInputs;
using replay::AfePorts;
using replay::FrontEnd;
using replay::kClocksPerSymbol;
using replay::kStepsPerUi;
using replay::plusarg;

constexpr int kResetCycles = 16;
constexpr uint64_t kColdStartSymbols = 300000;
constexpr uint64_t kPollSymbols = 1000;
constexpr uint64_t kFirstPoll = 24000;  // master cycles
constexpr uint64_t kSilentStrobes = 8;
constexpr double kSnrWindowDb = 0.5;
constexpr double kErleDb = 50.0;
const double kLevelStep = std::pow(10.0, 3.0 / 20.0);  // 3 dB, as the link testbench computes it
constexpr uint64_t kStepFollow = 10000;  // symbols after an own phase step over which the taps' movement is taken
constexpr uint64_t kSteerAfterStep = 2000;  // a steering request this soon after an own phase step is laid to it
// One product LSB in the coefficients' and the step taps' own LSB
constexpr double kCoefScale = double(int64_t{1} << gdf_tlm::kEcCoefLow);
constexpr double kStepScale = double(int64_t{1} << gdf_tlm::kEcStepFrac);

// OPTIONS
struct Override {
  uint32_t addr = 0;
  uint32_t mask = 0;
  uint32_t value = 0;  // already shifted
  std::string text;
};

struct Options {
  std::string channel_dir;
  std::string model_dir;
  std::string header = "sw/gdf_regs.h";
  std::string loop = "loop1";
  int rate = 0;
  int data_const = -1;  // data constellation code, the reset value when negative
  uint64_t seed = 1;
  double ppm_master = 20.0;
  double ppm_slave = -30.0;
  uint64_t budget = kColdStartSymbols;
  uint64_t settle = 10000;
  uint64_t traffic = 100000;
  bool noise = true;
  double echo_scale = 1.0;  // model only: scales the hybrid's echo
  double far_gain[2] = {1.0, 1.0};  // far-end level at each end over the first half of the window
  bool ideal_canceller[2] = {false, false};  // model only: the equalizer takes the input less its exact echo
  int miss_marker = -1;  // model only: the end whose sequencer misses the far end's first marker
  bool slave_flywheel_3a = false;  // model only: the slave's loop stays in flywheel through 3A
  uint64_t trace = 0;
  int impulse = -1;              // end hit by one burst at the start of the window
  uint64_t impulse_lengths = 10;  // the burst's length in noise-model burst lengths
  int level_step = -1;  // end whose far-end level steps 3 dB up and back in the window, as agc_step
  int burst = -1;                // end hit by one burst after the settling, as impulse_case
  bool agc_reads = false;        // the level step with agc_step's PGA code reads before the rise and the return
  uint64_t burst_lengths = 10;  // the burst's length in noise-model burst lengths
  bool crossed = false;  // far-end path negated at both ends, as the crossed-pair link tests
  int silence = -1;  // end that falls silent after the window
  bool steer_free = false;  // fail on a steering request in the window, for runs with a constant level
  uint64_t late[2] = {0, 0};  // symbols at the run's rate that an end stays in reset after the other
  std::string silence_kind = "hard";  // hard or soft reset, or retrain command
  std::string dump;  // file prefix for each end's equalizer input and decisions in the window
  int reset_end = -1;  // end that is hard reset in the master's phase 1, as link_reset_phase1
  std::string reset_kind = "hard";  // hard reset or retrain command
  uint64_t reset_into = 40000;  // symbols into the master's phase 1
  int master_p2_shift = 0;  // model only: steps the master's ADC strobes move later at its first phase 2
  std::vector<Override> overrides[2];  // master, slave
};

// Field or whole-register values from the register header, as REG=VALUE or REG.FIELD=VALUE.
class RegisterNames {
 public:
  explicit RegisterNames(const std::string& path) {
    std::ifstream in(path);
    std::string word, name, value;
    while (in >> word) {
      if (word != "#define" || !(in >> name >> value)) continue;
      if (name.rfind("GDF_", 0) != 0 || value.empty() || !std::isdigit(static_cast<unsigned char>(value[0]))) continue;
      defines_[name.substr(4)] = std::stoul(value, nullptr, 0);
    }
    for (uint32_t n = 0; n < GDF_CFG_BETA_COUNT; ++n) {
      defines_["CFG_BETA_" + std::to_string(n) + "_OFFSET"] = GDF_CFG_BETA_OFFSET(n);
      auto reset = defines_.find("CFG_BETA_RESET_" + std::to_string(n));
      if (reset != defines_.end()) defines_["CFG_BETA_" + std::to_string(n) + "_RESET"] = reset->second;
    }
    for (const auto& define : defines_) {
      const std::string& key = define.first;
      if (key.size() < 7 || key.compare(key.size() - 7, 7, "_OFFSET") != 0) continue;
      auto reset = defines_.find(key.substr(0, key.size() - 7) + "_RESET");
      if (reset != defines_.end()) resets_[static_cast<uint32_t>(define.second)] = static_cast<uint32_t>(reset->second);
    }
  }
  bool loaded() const { return !defines_.empty(); }
  uint32_t reset(uint32_t addr) const {
    auto found = resets_.find(addr);
    return found != resets_.end() ? found->second : 0u;
  }

  bool parse(const std::string& item, Override& out, std::string& error) const {
    const size_t equals = item.find('=');
    if (equals == std::string::npos) {
      error = "no value in " + item;
      return false;
    }
    const std::string target = item.substr(0, equals);
    const uint32_t value = static_cast<uint32_t>(std::stoul(item.substr(equals + 1), nullptr, 0));
    const size_t dot = target.find('.');
    const std::string reg = target.substr(0, dot);
    auto offset = defines_.find(reg + "_OFFSET");
    if (offset == defines_.end()) {
      error = "no register " + reg + " in the header";
      return false;
    }
    out.addr = static_cast<uint32_t>(offset->second);
    out.text = item;
    if (dot == std::string::npos) {
      out.mask = 0xffffffffu;
      out.value = value;
      return true;
    }
    const std::string field = reg + "_" + target.substr(dot + 1);
    auto mask = defines_.find(field + "_MASK");
    auto shift = defines_.find(field + "_SHIFT");
    if (mask == defines_.end() || shift == defines_.end()) {
      error = "no field " + target + " in the header";
      return false;
    }
    out.mask = static_cast<uint32_t>(mask->second);
    out.value = (value << shift->second) & out.mask;
    return true;
  }

 private:
  std::map<std::string, unsigned long> defines_;
  std::map<uint32_t, uint32_t> resets_;
};

// MEASUREMENTS
struct Measure {
  double echo_square = 0.0;
  double residual_square = 0.0;
  uint64_t echo_samples = 0;
  double phase_sum = 0.0;
  double phase_square = 0.0;
  uint64_t phase_samples = 0;
  double snr_sum = 0.0;  // mean square error over symbol power, averaged linearly
  uint64_t snr_count = 0;
  double decided_square = 0.0, error_square = 0.0;  // decision words, for an SNR of our own
  double adc_echo_square = 0.0, adc_rounding_square = 0.0;  // echo at the ADC and its rounding to a word
  uint64_t rx_beats = 0, suspect = 0;
  double silence_ratio_min = 1e30;  // fast over reference power of the silence detector, while armed
  uint64_t silence_rises = 0;
  uint64_t margin_dips = 0, margin_low_cycles = 0, burst_starts = 0;
  uint64_t steer_starts = 0, steer_after_step = 0;  // gain steering requests, and those soon after an own step
  std::map<int, uint64_t> dip_snr;  // monitor SNR in quarter dB at each dip
  static constexpr int kStepBins = 40;
  static constexpr uint64_t kStepBin = 250;  // residual samples a bin after an own phase step
  double step_echo[kStepBins] = {}, step_residual[kStepBins] = {};
  static constexpr uint64_t kStepTransient = 8;  // residuals after an own phase step that hold its transient
  double transient_echo = 0.0, transient_residual = 0.0;
  uint64_t realigns = 0, window_clips = 0;
  int64_t steps_start = 0;

  double erle_db() const {
    if (echo_samples == 0 || echo_square <= 0.0) return 0.0;
    if (residual_square <= 0.0) return 999.0;
    return 10.0 * std::log10(echo_square / residual_square);
  }
  double phase_mean() const { return phase_samples ? phase_sum / static_cast<double>(phase_samples) : 0.0; }
  double phase_jitter() const {
    if (phase_samples == 0) return 0.0;
    const double mean = phase_mean();
    return std::sqrt(std::max(0.0, phase_square / static_cast<double>(phase_samples) - mean * mean));
  }
  double snr() const { return snr_count ? -10.0 * std::log10(snr_sum / static_cast<double>(snr_count)) : 0.0; }
  double decision_snr() const { return error_square > 0.0 ? 10.0 * std::log10(decided_square / error_square) : 0.0; }
};

std::string fixed(double value) {
  char text[32];
  std::snprintf(text, sizeof(text), "%.1f", value);
  return text;
}

// ONE END
struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  std::function<void(uint32_t)> done;
};

class End {
 public:
  End(const std::string& end_name, double ppm, double first_edge, uint64_t seed, uint64_t noise_seed,
      const linkbench::NoiseSettings& noise)
      : name(end_name), afe(ppm, first_edge, seed, noise_seed, noise, 0.0) {
    in.reset = true;
    in.hard_reset = true;
    in.cfg = shadow.cfg();
    uint32_t rxfe = GDF_CFG_RXFE_RESET;
    front_cfg.rxfe.sample_phase = static_cast<int>((rxfe & GDF_CFG_RXFE_SAMPLE_PHASE_MASK) >> GDF_CFG_RXFE_SAMPLE_PHASE_SHIFT);
    front_cfg.rxfe.dc_shift = static_cast<int>((rxfe & GDF_CFG_RXFE_DC_SHIFT_MASK) >> GDF_CFG_RXFE_DC_SHIFT_SHIFT);
    front_cfg.rxfe.power_shift = static_cast<int>((rxfe & GDF_CFG_RXFE_POWER_SHIFT_MASK) >> GDF_CFG_RXFE_POWER_SHIFT_SHIFT);
    words[GDF_CFG_COMMON_OFFSET] = GDF_CFG_COMMON_RESET;
  }

  std::string name;
  FrontEnd afe;
  gdf_tlm::InstanceModel model{true};
  gdf_tlm::InstanceIn in;       // inputs of the cycle that ends at the next edge
  AfeInputs afe_in;             // front end events of that cycle
  gdf_tlm::InstanceOut out;     // outputs of the cycle that ended at the last edge
  gdf_tlm::StreamOut stream;    // receive port of the coming cycle
  replay::RegShadow shadow;
  std::map<uint32_t, uint32_t> words;  // written values that reads return
  gdf_tlm::Cfg front_cfg;

  // register bus
  std::deque<ApbOp> apb;
  enum class Bus { kIdle, kSetup, kAccess } bus = Bus::kIdle;
  int access_cycles = 0;
  uint32_t read_data = 0;
  replay::Commands commands;  // of the write that acted at the last edge
  bool commands_ready = false;
  std::function<void()> on_last_reset_cycle;

  // reset and link state
  int reset_left = kResetCycles;
  int soft_left = 0;  // cycles of a soft reset still to come, as CTRL.SOFT_RESET holds it
  uint64_t last_reset_cycle = 0;
  bool rst_cycle = true, rst_prev = false;
  bool link_up = false;
  int64_t link_up_cycle = -1;
  bool p2_shifted = false;
  uint64_t link_up_rises = 0, link_up_falls = 0;
  int afe_rate = 0;
  uint64_t dac_zero_run = 0;
  int last_phase = -1;

  // streams
  bool tx_has_beat = false;
  uint8_t tx_beat = 0;
  uint64_t tx_beats = 0, rx_beats = 0, suspect = 0, adc_clipped = 0;

  // echo part of the canceller input, and the far-end symbol frame
  gdf_tlm::RxfeModel echo_front;
  std::deque<int64_t> echo_parts;
  std::deque<std::pair<int64_t, int64_t>> ec_inputs;
  uint64_t dac_strobes = 0;
  double frame_start = 0.0;
  bool have_frame = false;

  // canceller taps at the last own phase step, against their movement over the next 10,000 symbols
  std::vector<int64_t> coef_at_step, step_taps_at_step;
  int step_direction = 0;
  uint64_t step_symbol = 0;
  bool step_open = false;

  // residual samples since the last own phase step
  uint64_t steps_seen = 0;
  uint64_t since_step = ~0ull;

  double far_gain = 1.0;  // scales the far-end signal at this end's input

  // sent levels by DAC symbol slot, and the far-end slot of every beat formed here
  uint64_t slot_strobes = 0;
  std::vector<int8_t> sent;
  std::vector<int64_t> beat_slot;
  uint64_t formed_beats = 0, port_beats = 0;
  std::vector<bool> beat_marked;
  std::vector<int8_t> beat_level;        // decided level of every formed beat, after the inversion
  std::vector<int64_t> beat_clip_age;    // symbols from the last clipped ADC sample to the beat's decision
  uint64_t last_clip_cycle = 0;
  bool clipped_once = false;
  bool silent_flag = false;
  int64_t silent_rise_beat = -1;
  std::map<int64_t, uint64_t> lag_matches;
  uint64_t lag_decisions = 0;

  // equalizer inputs and decisions of the window, one text line each, for an offline fit
  std::FILE* dump = nullptr;

  // margin and monitor
  bool margin_ok = false;
  bool burst_active = false;
  bool steering = false;
  int64_t last_step_symbol = -1;  // own phase steps, at any time
  Measure measure;

  int64_t net_steps() const { return afe.steps_later - afe.steps_earlier; }
  void restart_front() {
    echo_front.reset();
    echo_parts.clear();
    ec_inputs.clear();
    dac_strobes = 0;
    have_frame = false;
  }
};

// LINK
class Link {
 public:
  explicit Link(const Options& options);
  Options options;
  RegisterNames names;
  std::unique_ptr<End> ends[2];
  bool measuring = false;
  uint64_t burst_length = 0;  // ADC samples of one burst of the noise model
  double far_gain[2] = {1.0, 1.0};
  double optimum_fraction = -1.0;
  std::string failure;

  void step();
  void track_symbols(End& end, int index, const gdf_tlm::StreamOut& port);
  int64_t best_lag(const End& end) const;
  bool run_cycles(int end, uint64_t cycles);
  bool run_until(const std::function<bool()>& done, int end, uint64_t max_cycles, const std::string& what);
  uint32_t read(int end, uint32_t addr);
  void write(int end, uint32_t addr, uint32_t data);
  void fail(const std::string& message) {
    if (failure.empty()) failure = message;
  }
  uint64_t symbols(int end) const { return ends[end]->afe.cycle / kClocksPerSymbol[ends[end]->afe.rate()]; }
  void log(const std::string& message) const {
    std::printf("[%10llu] %s\n", static_cast<unsigned long long>(symbols(0)), message.c_str());
    std::fflush(stdout);
  }
  double model_value(const std::string& column) const;

 private:
  linkbench::Pulse far_[8], echo_[8];
  uint64_t next_poll_ = kFirstPoll;
  uint64_t next_trace_ = kFirstPoll;
  bool poll_busy_[2] = {false, false};
  const linkbench::Pulse& pulse(int rate, bool echo);
  linkbench::NoiseSettings noise_settings(int rate);
  uint64_t noise_seed(int index, int rate) const {
    return options.seed * 7919 + static_cast<uint64_t>(index) * 104729 + static_cast<uint64_t>(rate);
  }
  double received(int index, double t, double& echo);
  void edge(int index);
  void before_edge(End& end, int index);
  void after_edge(End& end, int index);
  void observe(End& end, int index);
  void bus_drive(End& end);
  void bus_act(End& end);
  void poll();
  void trace(int index);
  double step_tap_energy(const End& end) const;
  void open_step(End& end, bool later);
  void close_step(End& end);
};

Link::Link(const Options& link_options) : options(link_options), names(link_options.header) {
  const double ppm[2] = {options.ppm_master, options.ppm_slave};
  const double first_edge[2] = {0.0, 0.37 / replay::kClockHz};
  const char* names[2] = {"master", "slave"};
  for (int i = 0; i < 2; ++i)
    ends[i].reset(new End(names[i], ppm[i], first_edge[i], options.seed * 2 + 1 + static_cast<uint64_t>(i),
                          noise_seed(i, 0), noise_settings(0)));
  if (!options.dump.empty())
    for (int i = 0; i < 2; ++i) {
      const std::string path = options.dump + "_" + names[i] + ".txt";
      ends[i]->dump = std::fopen(path.c_str(), "w");
      if (!ends[i]->dump) {
        std::printf("FAIL: cannot write %s\n", path.c_str());
        std::exit(1);
      }
    }
  for (int i = 0; i < 2; ++i) {
    if (!options.ideal_canceller[i]) continue;
    End& end = *ends[i];
    end.model.equalizer_input = [&end](int64_t residual) {
      if (end.ec_inputs.empty()) return residual;
      return end.ec_inputs.front().first - end.ec_inputs.front().second;
    };
  }
  // The slave's pull-back after phase 2 is moved from 3A to 3B, so that the master's dither stage sees a still slave.
  if (options.slave_flywheel_3a)
    ends[1]->model.timing_mode = [](const gdf_tlm::Mode& mode) {
      gdf_tlm::Mode held = mode;
      if (mode.phase == gdf_tlm::kPhase3a) held.tloop_flywheel = 1;
      return held;
    };
  if (options.miss_marker >= 0) {
    // The bit that would complete the far end's first marker reaches the sequencer inverted.
    End& end = *ends[options.miss_marker];
    auto window = std::make_shared<uint32_t>(0);
    auto hidden = std::make_shared<bool>(false);
    end.model.sequencer_bits = [this, &end, window, hidden](int bits) {
      const uint32_t next = (*window << 1) | static_cast<uint32_t>(bits & 1);
      const bool marker = next == gdf_tlm::kMarkerWord || next == ~gdf_tlm::kMarkerWord;
      if (marker && !*hidden && end.model.seq_out().mode.phase == gdf_tlm::kPhase3b) {
        *hidden = true;
        bits ^= 1;
        log(end.name + ": far marker hidden from the sequencer");
      }
      *window = (*window << 1) | static_cast<uint32_t>(bits & 1);
      return bits;
    };
  }
  std::string error;
  if (!linkbench::load_response(options.channel_dir, options.loop, 0, false, far_[0], error) ||
      !linkbench::load_response(options.channel_dir, options.loop, 0, true, echo_[0], error))
    fail("loop model: " + error);
}

const linkbench::Pulse& Link::pulse(int rate, bool echo) {
  linkbench::Pulse& response = echo ? echo_[rate] : far_[rate];
  if (!response.loaded()) {
    std::string error;
    if (!linkbench::load_response(options.channel_dir, options.loop, rate, echo, response, error))
      fail("loop model: " + error);
  }
  return response;
}

linkbench::NoiseSettings Link::noise_settings(int rate) {
  linkbench::NoiseSettings noise;
  std::string error;
  // The burst model is loaded without its schedule, as the link testbench does for its impulse cases,
  // so it draws nothing until a burst is started.
  if (options.noise && !linkbench::load_noise(options.channel_dir, rate, true, true, options.impulse >= 0 || options.burst >= 0, noise, error))
    fail("noise model: " + error);
  burst_length = noise.burst_length;
  noise.burst_starts.clear();
  return noise;
}

// The far end through the loop, the own echo through the hybrid, and noise.
double Link::received(int index, double t, double& echo) {
  End& own = *ends[index];
  End& far = *ends[1 - index];
  echo = own.afe.dac.convolve(pulse(own.afe.rate(), true), t, 1.0);
  if (options.echo_scale != 1.0) echo *= options.echo_scale;
  double sign = options.crossed ? -1.0 : 1.0;
  return far.afe.dac.convolve(pulse(far.afe.rate(), false), t, sign * own.far_gain * far_gain[index]) + echo +
         own.afe.noise();
}

void Link::step() {
  edge(ends[0]->afe.next_edge() <= ends[1]->afe.next_edge() ? 0 : 1);
}

void Link::edge(int index) {
  End& end = *ends[index];
  before_edge(end, index);
  ++end.afe.cycle;
  after_edge(end, index);
  if (index == 0) poll();
}

// Outputs of the cycle that ends at this edge.
void Link::before_edge(End& end, int index) {
  end.out = end.model.clock(end.in);
  const gdf_tlm::InstanceOut& out = end.out;
  const gdf_tlm::StreamOut port = end.stream;
  end.stream = end.in.reset ? gdf_tlm::StreamOut() : out.stream;
  if (end.afe.cycle == 0) return;
  const bool transfers = !end.rst_cycle;

  if (end.in.dac_strobe) end.dac_zero_run = out.dac == 0 ? end.dac_zero_run + 1 : 0;
  track_symbols(end, index, port);
  observe(end, index);
  AfePorts ports;
  ports.dac = out.dac;
  ports.phase_req = out.phase_req;
  ports.phase_dir = out.phase_dir;
  const int64_t later_before = end.afe.steps_later;
  const uint64_t steps_before = end.afe.steps;
  end.afe.take_strobes(ports, end.rst_cycle);
  if (end.afe.steps != steps_before) end.last_step_symbol = static_cast<int64_t>(symbols(index));
  if (index == 0 && end.afe.steps != steps_before && measuring && end.link_up) open_step(end, end.afe.steps_later != later_before);
  if (end.step_open && symbols(index) >= end.step_symbol + kStepFollow) close_step(end);

  // register bus, one wait state
  if (transfers && end.bus == End::Bus::kAccess && end.access_cycles == 2) {
    ApbOp op = end.apb.front();
    end.apb.pop_front();
    end.bus = End::Bus::kIdle;
    if (op.done) op.done(end.read_data);
  }

  // streams
  if (transfers && end.in.tx_tvalid && out.tx_tready) {
    end.tx_has_beat = false;
    ++end.tx_beats;
  }
  if (transfers && port.rx_tvalid && end.in.rx_tready) {
    ++end.rx_beats;
    if (port.rx_tuser & 1) ++end.suspect;
    if (measuring && end.link_up) {
      ++end.measure.rx_beats;
      if (port.rx_tuser & 1) ++end.measure.suspect;
    }
  }

  // slicer error against the decided value, from the decision words
  if (measuring && end.link_up && out.dec_valid && out.decision.data_const) {
    const double decided = static_cast<double>(out.decision.z - out.decision.err);
    end.measure.decided_square += decided * decided;
    end.measure.error_square += static_cast<double>(out.decision.err) * static_cast<double>(out.decision.err);
  }

  // margin flag and bursts in data mode
  if (end.link_up && !out.monitor.margin_ok && end.margin_ok && measuring) {
    ++end.measure.margin_dips;
    ++end.measure.dip_snr[out.monitor.snr];
  }
  if (end.link_up && !out.monitor.margin_ok && measuring) ++end.measure.margin_low_cycles;
  if (end.link_up && out.monitor.burst_active && !end.burst_active && measuring) ++end.measure.burst_starts;
  end.margin_ok = out.monitor.margin_ok;
  end.burst_active = out.monitor.burst_active;

  // gain steering with no level change
  const bool steering = end.model.agc().steer().active;
  if (end.link_up && steering && !end.steering && measuring) {
    ++end.measure.steer_starts;
    const int64_t now = static_cast<int64_t>(symbols(&end == ends[0].get() ? 0 : 1));
    if (end.last_step_symbol >= 0 && now - end.last_step_symbol <= static_cast<int64_t>(kSteerAfterStep))
      ++end.measure.steer_after_step;
  }
  end.steering = steering;
}

// Sent levels, formed and delivered beats, and the silence detector's margin.
void Link::track_symbols(End& end, int index, const gdf_tlm::StreamOut& port) {
  const gdf_tlm::InstanceOut& out = end.out;
  const End& far = *ends[1 - index];
  if (end.in.dac_strobe) ++end.slot_strobes;
  const int64_t slot = static_cast<int64_t>(end.slot_strobes / 4);
  if (out.tx_sym) {
    if (end.sent.size() <= static_cast<size_t>(slot)) end.sent.resize(slot + 1, 0);
    end.sent[slot] = static_cast<int8_t>(out.tx_level);
  }
  if (end.in.reset) return;
  const int64_t far_slot = static_cast<int64_t>(far.slot_strobes / 4);
  if (out.dec_valid && out.decision.data_const) {
    if (measuring && end.link_up && end.dump)
      std::fprintf(end.dump, "d %d %lld %lld\n", out.decision.level,
                   static_cast<long long>(out.decision.g), static_cast<long long>(out.decision.cm1));
    end.beat_slot.push_back(far_slot);
    end.beat_level.push_back(static_cast<int8_t>(out.mode.rx_invert ? -out.decision.level : out.decision.level));
    end.beat_clip_age.push_back(end.clipped_once ? static_cast<int64_t>((end.afe.cycle - end.last_clip_cycle) /
                                                                        kClocksPerSymbol[end.afe.rate()])
                                                 : -1);
    ++end.formed_beats;
    if (measuring && end.link_up && end.lag_decisions < 20000) {
      ++end.lag_decisions;
      const int level = out.mode.rx_invert ? -out.decision.level : out.decision.level;
      for (int64_t lag = 0; lag < 1000 && lag <= far_slot; ++lag)
        if (static_cast<size_t>(far_slot - lag) < far.sent.size() && far.sent[far_slot - lag] == level)
          ++end.lag_matches[lag];
    }
  }
  const gdf_tlm::MonModel& monitor = end.model.monitor();
  // A rise counts against the detector only while the far end is in data mode and sending.
  const bool far_sending = far.link_up && far.reset_left == 0;
  if (out.monitor.silent && !end.silent_flag) {
    if (end.silent_rise_beat < 0) end.silent_rise_beat = static_cast<int64_t>(end.formed_beats);
    if (measuring && far_sending) ++end.measure.silence_rises;
  }
  end.silent_flag = out.monitor.silent;
  if (measuring && end.link_up && far_sending && monitor.armed() && !out.monitor.silent &&
      monitor.reference_power() > 0) {
    const double ratio = static_cast<double>(monitor.fast_power()) / static_cast<double>(monitor.reference_power());
    end.measure.silence_ratio_min = std::min(end.measure.silence_ratio_min, ratio);
  }
  if (!end.rst_cycle && port.rx_tvalid && end.in.rx_tready) {
    end.beat_marked.push_back((port.rx_tuser & 1) != 0);
    ++end.port_beats;
  }
}

int64_t Link::best_lag(const End& end) const {
  int64_t lag = -1;
  uint64_t most = 0;
  for (const auto& item : end.lag_matches)
    if (item.second > most) {
      most = item.second;
      lag = item.first;
    }
  return lag;
}

// Echo part of the canceller input, residual echo and the sampling phase.
void Link::observe(End& end, int index) {
  if (end.in.reset) {
    end.restart_front();
    return;
  }
  const End& far = *ends[1 - index];
  const AfeInputs& strobes = end.afe_in;
  if (strobes.dac_strobe) {
    if ((end.dac_strobes & 3) == 0) {
      end.frame_start = strobes.dac_time + replay::kDacDelay;
      end.have_frame = true;
    }
    ++end.dac_strobes;
  }
  if (strobes.adc_valid && measuring && end.link_up) {
    const double rounding = strobes.adc_echo - strobes.adc_echo_exact;
    end.measure.adc_echo_square += strobes.adc_echo_exact * strobes.adc_echo_exact;
    end.measure.adc_rounding_square += rounding * rounding;
  }
  if (strobes.adc_valid) {
    gdf_tlm::RxfeOut echo = end.echo_front.sample(strobes.adc_echo, end.out.pga_code, end.front_cfg);
    if (echo.valid) {
      end.echo_parts.push_back(echo.sample);
      if (measuring && end.link_up && far.have_frame && optimum_fraction >= 0.0) {
        double position = (strobes.adc_time - far.frame_start) / far.afe.ui();
        double error = (position - std::floor(position) - optimum_fraction) * kStepsPerUi;
        error -= kStepsPerUi * std::floor(error / kStepsPerUi + 0.5);
        end.measure.phase_sum += error;
        end.measure.phase_square += error * error;
        ++end.measure.phase_samples;
      }
    }
  }
  if (end.out.realign && measuring && end.link_up) ++end.measure.realigns;
  if (end.out.rx_valid) {
    int64_t echo = 0;
    if (!end.echo_parts.empty()) {
      echo = end.echo_parts.front();
      end.echo_parts.pop_front();
    }
    end.ec_inputs.push_back({end.out.rx_sample, echo});
  }
  if (end.out.res_valid && !end.ec_inputs.empty()) {
    auto input = end.ec_inputs.front();
    end.ec_inputs.pop_front();
    if (end.afe.steps != end.steps_seen) {
      end.steps_seen = end.afe.steps;
      end.since_step = 0;
    }
    if (measuring && end.link_up && end.dump)
      std::fprintf(end.dump, "r %lld %lld %d\n", static_cast<long long>(end.out.residual),
                   static_cast<long long>(input.first - input.second), end.out.norm_shift);
    if (measuring && end.link_up) {
      const double echo = static_cast<double>(input.second);
      const double left = echo - static_cast<double>(input.first - end.out.residual);
      end.measure.echo_square += echo * echo;
      end.measure.residual_square += left * left;
      ++end.measure.echo_samples;
      if (end.since_step < Measure::kStepTransient) {
        end.measure.transient_echo += echo * echo;
        end.measure.transient_residual += left * left;
      }
      const uint64_t bin = end.since_step / Measure::kStepBin;
      if (bin < static_cast<uint64_t>(Measure::kStepBins)) {
        end.measure.step_echo[bin] += echo * echo;
        end.measure.step_residual[bin] += left * left;
      }
    }
    if (end.since_step != ~0ull) ++end.since_step;
  }
}

// Inputs of the cycle that starts at this edge.
void Link::after_edge(End& end, int index) {
  const double t = end.afe.now();
  gdf_tlm::InstanceIn in;

  // reset
  end.rst_prev = end.rst_cycle;
  end.rst_cycle = end.reset_left > 0;
  if (end.reset_left > 0) {
    --end.reset_left;
    in.reset = true;
    in.hard_reset = true;
    end.shadow.reset();
    end.last_reset_cycle = end.afe.cycle;
    if (end.reset_left == 0 && end.on_last_reset_cycle) {
      auto hook = std::move(end.on_last_reset_cycle);
      end.on_last_reset_cycle = nullptr;
      hook();
    }
  }

  if (end.soft_left > 0 && end.reset_left == 0) {
    --end.soft_left;
    in.reset = true;
  }

  // link state and sequencer phase after the edge
  const gdf_tlm::SeqOut& seq = end.model.seq_out();
  const bool up = seq.data_mode && !end.rst_prev;
  if (up != end.link_up) {
    end.link_up = up;
    if (up) {
      ++end.link_up_rises;
      if (end.link_up_cycle < 0) end.link_up_cycle = static_cast<int64_t>(end.afe.cycle);
    } else {
      ++end.link_up_falls;
    }
    log(end.name + (up ? ": data mode" : ": data mode left, cause " + std::to_string(seq.cause)));
  }
  if (seq.mode.phase != end.last_phase && !end.rst_cycle) {
    end.last_phase = seq.mode.phase;
    log(end.name + ": phase " + std::to_string(seq.mode.phase) + ", cause " + std::to_string(seq.cause) +
        ", step taps " + fixed(step_tap_energy(end)) + " dB of the coefficients' energy");
  }

  // front end rate, taken once the block has been silent
  const int rate = end.shadow.cfg().common.rate;
  if (rate != end.afe_rate && end.dac_zero_run >= kSilentStrobes) {
    end.afe_rate = rate;
    end.afe.change_rate(rate, t);
    end.afe.setup_noise(noise_settings(rate), noise_seed(index, rate));
    log(end.name + ": front end rate step " + std::to_string(rate));
  }
  end.afe.follow_clock(seq.mode.loop_timed != 0, t);
  if (index == 0 && options.master_p2_shift > 0 && !end.p2_shifted && seq.mode.phase == 2) {
    end.p2_shifted = true;
    end.afe.shift_rx(options.master_p2_shift);
    log(end.name + ": receive phase moved " + std::to_string(options.master_p2_shift) + "/128 UI later");
  }

  // strobes, and the PGA code from the next ADC sample on
  end.afe_in = end.afe.next([this, index](double instant, double& echo) { return received(index, instant, echo); });
  if (end.afe_in.adc_clipped) {
    if (measuring && end.link_up) ++end.measure.window_clips;
    ++end.adc_clipped;
    end.last_clip_cycle = end.afe.cycle;
    end.clipped_once = true;
  }
  end.afe.follow_pga(end.model.agc().pga_code());
  in.adc_valid = end.afe_in.adc_valid;
  in.adc_data = end.afe_in.adc;
  in.dac_strobe = end.afe_in.dac_strobe;
  in.phase_ack = end.afe_in.phase_ack;

  // register bus: a write acts at the end of the first access cycle
  if (!in.reset && end.bus == End::Bus::kAccess && end.access_cycles == 1) bus_act(end);
  bus_drive(end);
  if (end.commands_ready) {
    in.apply = end.commands.apply;
    in.const_apply = end.commands.const_apply;
    in.retrain_cmd = end.commands.retrain;
    in.snap_req = end.commands.snap_req;
    end.commands_ready = false;
  }
  in.cfg = end.shadow.cfg();

  // transmit source and receive sink
  std::mt19937_64& random = end.afe.random();
  std::uniform_real_distribution<double> coin(0.0, 1.0);
  if (!end.tx_has_beat && coin(random) < 0.7) {
    end.tx_has_beat = true;
    end.tx_beat = static_cast<uint8_t>(random() & 0xff);
  }
  in.tx_tvalid = end.tx_has_beat;
  in.tx_tdata = end.tx_beat;
  in.rx_tready = coin(random) < 0.8;
  end.in = in;
  end.afe.prune(std::max(pulse(end.afe.rate(), false).span(), pulse(end.afe.rate(), true).span()));
}

// REGISTER BUS
void Link::bus_drive(End& end) {
  if (end.bus == End::Bus::kSetup) {
    end.bus = End::Bus::kAccess;
    end.access_cycles = 1;
  } else if (end.bus == End::Bus::kAccess) {
    ++end.access_cycles;
  } else if (!end.apb.empty()) {
    end.bus = End::Bus::kSetup;
  }
}

void Link::bus_act(End& end) {
  const ApbOp& op = end.apb.front();
  const uint32_t addr = op.addr & 0xffcu;
  if (op.write) {
    end.commands = end.shadow.write(addr, op.data);
    end.commands_ready = true;
    if (addr != GDF_CTRL_OFFSET) end.words[addr] = op.data;
    return;
  }
  const gdf_tlm::Cfg& cfg = end.shadow.cfg();
  const gdf_tlm::MonOut& monitor = end.out.monitor;
  switch (addr) {
    case GDF_ID_OFFSET:
      end.read_data = GDF_ID_RESET;
      break;
    case GDF_ACTIVE_OFFSET:
      end.read_data = (static_cast<uint32_t>(cfg.common.rate) << GDF_ACTIVE_RATE_SHIFT) |
                      (static_cast<uint32_t>(cfg.common.data_const) << GDF_ACTIVE_DATA_CONST_SHIFT);
      break;
    case GDF_MSE_OFFSET:
      end.read_data = (static_cast<uint32_t>(monitor.snr) << GDF_MSE_SNR_SHIFT) |
                      (static_cast<uint32_t>(monitor.mse) << GDF_MSE_MSE_SHIFT);
      break;
    default: {
      auto word = end.words.find(addr);
      end.read_data = word != end.words.end() ? word->second : names.reset(addr);
    }
  }
}

// Status poll of both ends every 1,000 master symbols, with the SNR register inside the window.
// Energy of what the step taps add at a step against that of the coefficients, both in the
// product's LSB.
double Link::step_tap_energy(const End& end) const {
  const gdf_tlm::EcModel& ec = end.model.ec();
  double held = 0.0, taps = 0.0;
  for (int tap = 0; tap < gdf_tlm::kEcTaps; ++tap) {
    const double step = static_cast<double>(ec.step_tap(tap)) / kStepScale;
    const double coef = static_cast<double>(ec.coef_fine(tap)) / kCoefScale;
    held += step * step;
    taps += coef * coef;
  }
  if (taps <= 0.0) return 0.0;
  return held > 0.0 ? 10.0 * std::log10(held / taps) : -999.0;
}

// The movement the coefficients make after a step is what the step taps should have held. A step
// adds S to C, both in the coefficient's LSB.
void Link::open_step(End& end, bool later) {
  if (end.step_open) close_step(end);
  const gdf_tlm::EcModel& ec = end.model.ec();
  end.coef_at_step.resize(gdf_tlm::kEcTaps);
  end.step_taps_at_step.resize(gdf_tlm::kEcTaps);
  for (int tap = 0; tap < gdf_tlm::kEcTaps; ++tap) {
    end.coef_at_step[tap] = ec.coef_fine(tap);
    end.step_taps_at_step[tap] = ec.step_tap(tap);
  }
  end.step_direction = later ? 1 : -1;
  end.step_symbol = symbols(&end == ends[0].get() ? 0 : 1);
  end.step_open = true;
}

void Link::close_step(End& end) {
  end.step_open = false;
  const gdf_tlm::EcModel& ec = end.model.ec();
  double moved = 0.0, held = 0.0, left = 0.0, taps = 0.0;
  for (int tap = 0; tap < gdf_tlm::kEcTaps; ++tap) {
    const double delta = static_cast<double>(ec.coef_fine(tap) - end.coef_at_step[tap]) / kCoefScale;
    const double step = end.step_direction * static_cast<double>(end.step_taps_at_step[tap]) / kStepScale;
    moved += delta * delta;
    held += step * step;
    left += (delta - step) * (delta - step);
    const double coef = static_cast<double>(end.coef_at_step[tap]) / kCoefScale;
    taps += coef * coef;
  }
  char text[240];
  std::snprintf(text, sizeof(text),
                "%s: step %s, coefficients moved %.1f dB of their energy over %llu symbols, step taps held %.1f dB, "
                "movement less step taps %.1f dB",
                end.name.c_str(), end.step_direction > 0 ? "later" : "earlier", 10.0 * std::log10(moved / taps),
                static_cast<unsigned long long>(kStepFollow), 10.0 * std::log10(held / taps),
                10.0 * std::log10(left / taps));
  log(text);
}

void Link::poll() {
  End& master = *ends[0];
  if (options.trace > 0 && master.afe.cycle >= next_trace_) {
    next_trace_ = master.afe.cycle + options.trace * static_cast<uint64_t>(kClocksPerSymbol[master.afe.rate()]);
    for (int i = 0; i < 2; ++i)
      if (ends[i]->reset_left == 0) trace(i);
  }
  if (master.afe.cycle < next_poll_) return;
  next_poll_ = master.afe.cycle + kPollSymbols * static_cast<uint64_t>(kClocksPerSymbol[master.afe.rate()]);
  for (int i = 0; i < 2; ++i) {
    End& end = *ends[i];
    if (poll_busy_[i] || end.reset_left > 0) continue;
    if (measuring && end.link_up)
      end.apb.push_back({false, GDF_MSE_OFFSET, 0, [&end](uint32_t word) {
                           end.measure.snr_sum += std::pow(10.0, -0.025 * ((word & GDF_MSE_SNR_MASK) >> GDF_MSE_SNR_SHIFT));
                           ++end.measure.snr_count;
                         }});
    poll_busy_[i] = true;
    end.apb.push_back({false, GDF_STATUS_OFFSET, 0, [this, i](uint32_t) { poll_busy_[i] = false; }});
  }
}

void Link::trace(int index) {
  const End& end = *ends[index];
  const gdf_tlm::InstanceOut& out = end.out;
  char text[360];
  std::snprintf(text, sizeof(text),
                "%s: phase %d pga %d norm %d index %d mse %d snr %.2f resid %d input %d steps %lld margin %d "
                "burst %d release %d g %lld steer %c armed %d watch %d %d",
                end.name.c_str(), out.mode.phase, out.pga_code, out.norm_shift, out.beta_index, out.monitor.mse,
                0.25 * out.monitor.snr, out.monitor.resid_power, out.monitor.input_power,
                static_cast<long long>(end.net_steps()), out.monitor.margin_ok ? 1 : 0, out.monitor.burst_active ? 1 : 0,
                out.monitor.g_release ? 1 : 0, static_cast<long long>(end.model.dfe().g_visible()),
                !end.model.agc().steer().active ? '.' : end.model.agc().steer().up ? '+' : '-',
                end.model.agc().level_armed() ? 1 : 0, out.monitor.gain_watch ? 1 : 0, end.model.mon().gain_sign());
  log(text);
}

// TIME AND BLOCKING ACCESS
bool Link::run_cycles(int end, uint64_t cycles) {
  const uint64_t stop = ends[end]->afe.cycle + cycles;
  while (ends[end]->afe.cycle < stop && failure.empty()) step();
  return failure.empty();
}

bool Link::run_until(const std::function<bool()>& done, int end, uint64_t max_cycles, const std::string& what) {
  const uint64_t stop = ends[end]->afe.cycle + max_cycles;
  while (!done()) {
    if (!failure.empty()) return false;
    if (ends[end]->afe.cycle >= stop) {
      fail("watchdog: " + what + " not reached within " + std::to_string(max_cycles) + " cycles");
      return false;
    }
    step();
  }
  return failure.empty();
}

uint32_t Link::read(int end, uint32_t addr) {
  bool complete = false;
  uint32_t value = 0;
  ends[end]->apb.push_back({false, addr, 0, [&](uint32_t data) {
                              value = data;
                              complete = true;
                            }});
  run_until([&] { return complete; }, end, 10000, "register read");
  return value;
}

void Link::write(int end, uint32_t addr, uint32_t data) {
  bool complete = false;
  ends[end]->apb.push_back({true, addr, data, [&](uint32_t) { complete = true; }});
  run_until([&] { return complete; }, end, 10000, "register write");
}

// A column of the receiver model's row for this loop with white and crosstalk noise, or -1.
double Link::model_value(const std::string& column) const {
  if (options.model_dir.empty() || !options.noise) return -1.0;
  std::ifstream in(options.model_dir + "/receiver_results.txt");
  std::string line;
  std::vector<std::string> columns;
  while (std::getline(in, line)) {
    if (line.empty()) continue;
    std::istringstream words(line[0] == '#' ? line.substr(1) : line);
    std::vector<std::string> fields;
    for (std::string word; words >> word;) fields.push_back(word);
    if (line[0] == '#') {
      columns = fields;
      continue;
    }
    if (fields.size() < 2 || fields[0] != options.loop || fields[1] != "white+next") continue;
    for (size_t k = 0; k < columns.size() && k < fields.size(); ++k)
      if (columns[k] == column) return std::stod(fields[k]);
  }
  return -1.0;
}

// SILENT LINE
// One end falls silent after the window, and every beat that the other end decodes from the silent
// line must carry the suspect mark. A beat's far-end symbol is found from the lag at which the
// decisions of the window match the levels that the far end sent.
void silent_line(Link& link, int quiet, const std::function<void(bool, const std::string&)>& check) {
  End& far = *link.ends[quiet];
  End& near = *link.ends[1 - quiet];
  const int64_t lag = link.best_lag(near);
  const double matched = near.lag_decisions ? static_cast<double>(near.lag_matches[lag]) / near.lag_decisions : 0.0;
  std::printf("result: %s decisions match the %s's levels at a lag of %lld symbols in %.4f of %llu decisions\n",
              near.name.c_str(), far.name.c_str(), static_cast<long long>(lag), matched,
              static_cast<unsigned long long>(near.lag_decisions));
  check(matched > 0.999, near.name + ": decisions aligned with the far end's levels");

  const int64_t event_slot = static_cast<int64_t>(far.slot_strobes / 4);
  const double reference = static_cast<double>(near.model.monitor().reference_power());
  double floor = 1e30;
  auto lowest = [&] { floor = std::min(floor, static_cast<double>(near.model.monitor().fast_power())); };
  const uint64_t event_beat = near.formed_beats;
  near.silent_rise_beat = -1;
  const std::string& kind = link.options.silence_kind;
  link.log(far.name + ": falls silent by " + kind);
  if (kind == "soft")
    far.soft_left = 4;
  else if (kind == "retrain")
    link.write(quiet, GDF_CTRL_OFFSET, GDF_CTRL_RETRAIN_MASK);
  else
    far.reset_left = kResetCycles;
  const uint64_t clocks = static_cast<uint64_t>(kClocksPerSymbol[near.afe.rate()]);
  for (int symbol = 0; symbol < 400 && link.failure.empty(); ++symbol) {
    link.run_cycles(1 - quiet, clocks);
    lowest();
  }
  link.run_cycles(1 - quiet, 5600ull * clocks);

  int64_t last_real = event_slot - 64;
  while (static_cast<size_t>(last_real + 1) < far.sent.size() && far.sent[last_real + 1] != 0) ++last_real;
  int64_t first_silent = -1;
  for (uint64_t n = event_beat > 2000 ? event_beat - 2000 : 0; n < near.formed_beats; ++n)
    if (near.beat_slot[n] - lag > last_real) {
      first_silent = static_cast<int64_t>(n);
      break;
    }
  uint64_t unmarked = 0, silent_beats = 0;
  int64_t first_marked = -1;
  for (uint64_t n = event_beat > 2000 ? event_beat - 2000 : 0; n < near.port_beats && n < near.beat_slot.size(); ++n) {
    if (first_marked < 0 && near.beat_marked[n]) first_marked = static_cast<int64_t>(n);
    if (first_silent >= 0 && static_cast<int64_t>(n) >= first_silent) {
      ++silent_beats;
      if (!near.beat_marked[n]) ++unmarked;
    }
  }
  std::printf("result: %s's last real symbol at slot %lld, %s's first beat from the silent line is beat %lld, the "
              "detector rose at beat %lld (%lld decisions after it), the first marked beat lies %lld symbols after "
              "the last real symbol, %llu of %llu delivered beats from the silent line unmarked, %llu formed after\n",
              far.name.c_str(), static_cast<long long>(last_real), near.name.c_str(), static_cast<long long>(first_silent),
              static_cast<long long>(near.silent_rise_beat), static_cast<long long>(near.silent_rise_beat - first_silent),
              static_cast<long long>(first_marked >= 0 ? near.beat_slot[first_marked] - lag - last_real : -1),
              static_cast<unsigned long long>(unmarked), static_cast<unsigned long long>(silent_beats),
              static_cast<unsigned long long>(near.formed_beats - (first_silent >= 0 ? first_silent : 0)));
  std::printf("result: %s's lowest fast power in the 400 symbols after the event %.2f dB under the reference at the "
              "event, which is %.0f (units of 2^-8 ADC LSB^2)\n",
              near.name.c_str(), 10.0 * std::log10(reference / std::max(floor, 1.0)), reference);
  check(first_silent >= 0 && silent_beats > 0, near.name + ": beats from the silent line delivered");
  check(unmarked == 0, near.name + ": every beat from the silent line marked suspect");
}

// WRONG BEATS
// Every beat of the window that differs from the level the far end sent must carry the suspect mark.
void wrong_beats(Link& link, int index, uint64_t first, uint64_t last,
                 const std::function<void(bool, const std::string&)>& check) {
  End& near = *link.ends[index];
  const End& far = *link.ends[1 - index];
  const int64_t lag = link.best_lag(near);
  if (lag < 0) return;
  uint64_t wrong = 0, unmarked = 0, marked = 0, clip_near = 0;
  int64_t oldest_age = -1;
  std::map<int64_t, uint64_t> ages;
  for (uint64_t n = first; n < last && n < near.port_beats; ++n) {
    const int64_t slot = near.beat_slot[n] - lag;
    if (slot < 0 || static_cast<size_t>(slot) >= far.sent.size()) continue;
    if (near.beat_marked[n]) ++marked;
    if (near.beat_level[n] == far.sent[slot]) continue;
    ++wrong;
    if (near.beat_marked[n]) continue;
    ++unmarked;
    const int64_t age = near.beat_clip_age[n];
    ++ages[age < 0 ? -1 : age / 16 * 16];
    if (age >= 0 && age < 128) ++clip_near;
    oldest_age = std::max(oldest_age, age);
    if (unmarked <= 40)
      std::printf("wrong beat: %s beat %llu, level %d where %d was sent, %lld symbols after a clipped sample\n",
                  near.name.c_str(), static_cast<unsigned long long>(n), near.beat_level[n], far.sent[slot],
                  static_cast<long long>(age));
  }
  std::ostringstream text;
  for (const auto& item : ages) text << " " << item.first << ":" << item.second;
  std::printf("result: %s %llu of the window's beats wrong, %llu of them unmarked (%llu within 128 symbols of a "
              "clipped sample), %llu marked, clip ages of the unmarked by 16 symbols%s\n",
              near.name.c_str(), static_cast<unsigned long long>(wrong), static_cast<unsigned long long>(unmarked),
              static_cast<unsigned long long>(clip_near), static_cast<unsigned long long>(marked), text.str().c_str());
  check(unmarked == 0, near.name + ": every wrong beat of the window marked suspect");
}

// RUN
// Reset, configuration, cold start, settling traffic and the measurement window, as link_cold_start.
int run(Link& link) {
  const Options& options = link.options;
  int failed_checks = 0;
  auto check = [&](bool condition, const std::string& what) {
    if (!condition) ++failed_checks;
    std::printf("%s: %s\n", condition ? "check" : "CHECK FAILED", what.c_str());
  };

  // leave reset with an ID read at both ends
  bool id_done[2] = {false, false};
  uint64_t late_cycles = 0;
  for (int i = 0; i < 2; ++i) {
    End& end = *link.ends[i];
    end.reset_left += static_cast<int>(options.late[i] * static_cast<uint64_t>(kClocksPerSymbol[options.rate]));
    late_cycles = std::max(late_cycles, static_cast<uint64_t>(end.reset_left));
    end.on_last_reset_cycle = [&end, &id_done, i] {
      end.apb.push_back({false, GDF_ID_OFFSET, 0, [&id_done, i](uint32_t) { id_done[i] = true; }});
    };
  }

  // role, rate and overrides, the end that leaves reset first configured first
  const uint32_t data_const =
      options.data_const >= 0
          ? static_cast<uint32_t>(options.data_const)
          : (GDF_CFG_COMMON_RESET & GDF_CFG_COMMON_DATA_CONST_MASK) >> GDF_CFG_COMMON_DATA_CONST_SHIFT;
  auto configure = [&](int i) {
    uint32_t word = link.read(i, GDF_CFG_COMMON_OFFSET);
    word = (word & ~GDF_CFG_COMMON_MASTER_MASK) | ((i == 0 ? 1u : 0u) << GDF_CFG_COMMON_MASTER_SHIFT);
    word = (word & ~GDF_CFG_COMMON_DATA_CONST_MASK) | (data_const << GDF_CFG_COMMON_DATA_CONST_SHIFT);
    if (options.rate != 0)
      word = (word & ~GDF_CFG_COMMON_RATE_MASK) | (static_cast<uint32_t>(options.rate) << GDF_CFG_COMMON_RATE_SHIFT);
    link.write(i, GDF_CFG_COMMON_OFFSET, word);
    link.read(i, GDF_CFG_COMMON_OFFSET);
    const uint32_t active = link.read(i, GDF_ACTIVE_OFFSET);
    const uint32_t active_rate = (active & GDF_ACTIVE_RATE_MASK) >> GDF_ACTIVE_RATE_SHIFT;
    const uint32_t active_const = (active & GDF_ACTIVE_DATA_CONST_MASK) >> GDF_ACTIVE_DATA_CONST_SHIFT;
    if (active_const != data_const || active_rate != static_cast<uint32_t>(options.rate))
      link.write(i, GDF_CTRL_OFFSET, GDF_CTRL_APPLY_MASK);
    for (const Override& item : options.overrides[i]) {
      uint32_t value = link.read(i, item.addr);
      link.write(i, item.addr, (value & ~item.mask) | item.value);
      link.log(link.ends[i]->name + ": " + item.text);
    }
  };
  const int order[2] = {options.late[0] > options.late[1] ? 1 : 0, options.late[0] > options.late[1] ? 0 : 1};
  uint64_t start[2] = {0, 0};
  for (int i : order) {
    link.run_until([&] { return id_done[i]; }, 0, 1000 + late_cycles, "first register read after reset");
    start[i] = link.ends[i]->last_reset_cycle;
    if (options.late[i] > 0)
      link.log(link.ends[i]->name + ": leaves reset " + std::to_string(options.late[i]) + " symbols after the other end");
    configure(i);
  }
  link.read(0, GDF_ACTIVE_OFFSET);

  // cold start, or a reset or retrain of one end in the master's phase 1
  const int rate = options.rate;
  if (options.reset_end >= 0) {
    const int index = options.reset_end;
    End& end = *link.ends[index];
    const uint64_t clocks = static_cast<uint64_t>(kClocksPerSymbol[rate]);
    link.run_until([&] { return link.ends[0]->model.seq_out().mode.phase == 1; }, 0, kColdStartSymbols * clocks,
                   "master in phase 1");
    link.run_cycles(0, options.reset_into * clocks);
    link.log(end.name + ": " + options.reset_kind + " " + std::to_string(options.reset_into) +
             " symbols into the master's phase 1, the other end in phase " +
             std::to_string(link.ends[1 - index]->model.seq_out().mode.phase));
    for (int i = 0; i < 2; ++i) start[i] = link.ends[i]->afe.cycle;
    if (options.reset_kind == "retrain") {
      link.write(index, GDF_CTRL_OFFSET, GDF_CTRL_RETRAIN_MASK);
    } else {
      bool done = false;
      end.on_last_reset_cycle = [&end, &done] {
        end.apb.push_back({false, GDF_ID_OFFSET, 0, [&done](uint32_t) { done = true; }});
      };
      end.reset_left = kResetCycles;
      link.run_until([&] { return done; }, 0, 1000, "first register read after the reset");
      configure(index);
    }
  }
  link.run_until([&] { return link.ends[0]->link_up && link.ends[1]->link_up; }, 0,
                 (options.budget + 10000) * static_cast<uint64_t>(kClocksPerSymbol[rate]), "data mode at both ends");
  for (int i = 0; i < 2; ++i) {
    const End& end = *link.ends[i];
    if (end.link_up_cycle < 0) {
      std::printf("result: %s never reached data mode\n", end.name.c_str());
      check(false, end.name + ": data mode within " + std::to_string(options.budget) + " symbols");
      continue;
    }
    const uint64_t symbols = (static_cast<uint64_t>(end.link_up_cycle) - start[i]) /
                             static_cast<uint64_t>(kClocksPerSymbol[end.afe.rate()]);
    std::printf("result: %s link-up time %llu symbols from reset, requirement at most 300,000\n", end.name.c_str(),
                static_cast<unsigned long long>(symbols));
    check(symbols <= kColdStartSymbols, end.name + ": cold start within 300,000 symbols");
  }

  // settling, then the window
  const int clocks = kClocksPerSymbol[link.ends[0]->afe.rate()];
  if (link.failure.empty()) link.run_cycles(0, options.settle * static_cast<uint64_t>(clocks));

  // burst in the link testbench's order: interrupt clear, SNR read, burst, 2,000 symbols
  uint64_t burst_suspect = 0;
  uint64_t burst_falls = 0;
  if (options.burst >= 0 && link.failure.empty()) {
    End& hit = *link.ends[options.burst];
    link.write(options.burst, GDF_IRQ_STATUS_OFFSET, 0xffffffffu);
    const uint32_t mse = link.read(options.burst, GDF_MSE_OFFSET);
    const double snr_before = 0.25 * ((mse & GDF_MSE_SNR_MASK) >> GDF_MSE_SNR_SHIFT);
    const uint64_t length = link.burst_length * options.burst_lengths;
    check(length > 0, "impulse model gives a burst length");
    burst_suspect = link.ends[1 - options.burst]->suspect + hit.suspect;
    burst_falls = hit.link_up_falls;
    hit.afe.start_burst(length);
    std::printf("burst: %llu ADC samples at the %s's input at cycle %llu, SNR %.2f dB before\n",
                static_cast<unsigned long long>(length), hit.name.c_str(),
                static_cast<unsigned long long>(hit.afe.cycle), snr_before);
    link.run_cycles(0, 2000ull * static_cast<uint64_t>(clocks));
  }
  for (int i = 0; i < 2; ++i) {
    link.ends[i]->measure = Measure();
    link.ends[i]->measure.steps_start = link.ends[i]->net_steps();
  }
  const uint64_t falls[2] = {link.ends[0]->link_up_falls, link.ends[1]->link_up_falls};
  const uint64_t slave_start = link.ends[1]->afe.cycle;
  link.measuring = true;
  const uint64_t window_beats[2] = {link.ends[0]->formed_beats, link.ends[1]->formed_beats};
  const uint64_t blocks = 10;
  for (uint64_t block = 0; block < blocks && link.failure.empty(); ++block) {
    for (int i = 0; i < 2; ++i) link.far_gain[i] = block < blocks / 2 ? options.far_gain[i] : 1.0;
    Measure before[2] = {link.ends[0]->measure, link.ends[1]->measure};
    int64_t later[2], earlier[2];
    for (int i = 0; i < 2; ++i) {
      later[i] = link.ends[i]->afe.steps_later;
      earlier[i] = link.ends[i]->afe.steps_earlier;
    }
    if (options.level_step >= 0 && options.agc_reads && (block == 0 || block == blocks / 2)) {
      // The read keeps the link test's bus timing. The bus model returns no AGC register, so the code printed is the model's.
      link.read(options.level_step, GDF_AGC_OFFSET);
      std::printf("%s PGA code %d before the %s\n", link.ends[options.level_step]->name.c_str(),
                  link.ends[options.level_step]->out.pga_code, block == 0 ? "rise" : "return");
    }
    if (options.level_step >= 0) link.ends[options.level_step]->far_gain = block < blocks / 2 ? kLevelStep : 1.0;
    if (options.impulse >= 0 && block == 0) {
      const uint64_t length = link.burst_length * options.impulse_lengths;
      check(length > 0, "impulse model gives a burst length");
      link.ends[options.impulse]->afe.start_burst(length);
      std::printf("impulse: %llu ADC samples at the %s's input\n", static_cast<unsigned long long>(length),
                  link.ends[options.impulse]->name.c_str());
    }
    link.run_cycles(0, options.traffic / blocks * static_cast<uint64_t>(clocks));
    for (int i = 0; i < 2; ++i) {
      const End& end = *link.ends[i];
      Measure part = end.measure;
      part.echo_square -= before[i].echo_square;
      part.residual_square -= before[i].residual_square;
      part.echo_samples -= before[i].echo_samples;
      part.snr_sum -= before[i].snr_sum;
      part.snr_count -= before[i].snr_count;
      part.decided_square -= before[i].decided_square;
      part.error_square -= before[i].error_square;
      std::printf("block %llu: %s SNR %.2f dB (%.2f dB from the decisions), echo return loss enhancement %.1f dB, %lld steps later and %lld "
                  "earlier, %llu margin dips, %llu suspect beats\n",
                  static_cast<unsigned long long>(block), end.name.c_str(), part.snr(), part.decision_snr(), part.erle_db(),
                  static_cast<long long>(end.afe.steps_later - later[i]),
                  static_cast<long long>(end.afe.steps_earlier - earlier[i]),
                  static_cast<unsigned long long>(part.margin_dips - before[i].margin_dips),
                  static_cast<unsigned long long>(part.suspect - before[i].suspect));
    }
  }
  link.measuring = false;
  for (int i = 0; i < 2; ++i) wrong_beats(link, i, window_beats[i], link.ends[i]->formed_beats, check);
  if (options.burst >= 0) {
    const End& hit = *link.ends[options.burst];
    const uint32_t mse = link.read(options.burst, GDF_MSE_OFFSET);
    std::printf("result: burst %s, %llu beats marked suspect since the burst, SNR %.2f dB after\n",
                hit.link_up_falls > burst_falls ? "retrained the link" : "recovered in data mode",
                static_cast<unsigned long long>(link.ends[0]->suspect + link.ends[1]->suspect - burst_suspect),
                0.25 * ((mse & GDF_MSE_SNR_MASK) >> GDF_MSE_SNR_SHIFT));
  }

  // figures
  const double model = link.model_value("feasible_snr_dB");
  const End& slave = *link.ends[1];
  const double seconds = static_cast<double>(slave.afe.cycle - slave_start) * slave.afe.period();
  const double offset = (options.ppm_master - options.ppm_slave) * 1e-6;
  const double predicted = -offset * seconds / slave.afe.ui() * kStepsPerUi;
  for (int i = 0; i < 2; ++i) {
    const End& end = *link.ends[i];
    const Measure& m = end.measure;
    std::printf("result: %s slicer SNR %.2f dB over %llu readings, model %.2f dB, requirement within %.1f dB\n",
                end.name.c_str(), m.snr(), static_cast<unsigned long long>(m.snr_count), model, kSnrWindowDb);
    std::printf("result: %s SNR of the decision words %.2f dB (decided value over slicer error, not rounded)\n",
                end.name.c_str(), m.decision_snr());
    std::printf("result: %s echo return loss enhancement %.1f dB over %llu symbols, requirement at least %.0f dB\n",
                end.name.c_str(), m.erle_db(), static_cast<unsigned long long>(m.echo_samples), kErleDb);
    if (m.adc_rounding_square > 0.0)
      std::printf("result: %s echo at the ADC over its rounding to an ADC word %.1f dB\n", end.name.c_str(),
                  10.0 * std::log10(m.adc_echo_square / m.adc_rounding_square));
    if (m.phase_samples > 0)
      std::printf("result: %s sampling phase %+.2f/128 UI from the model's optimum, RMS jitter %.2f/128 UI over %llu "
                  "symbols\n",
                  end.name.c_str(), m.phase_mean(), m.phase_jitter(), static_cast<unsigned long long>(m.phase_samples));
    else
      std::printf("result: %s sampling phase not measured, no model optimum for this loop\n", end.name.c_str());
    std::printf("result: %s %lld net phase steps in the window, %llu retrains, %llu of %llu received beats marked "
                "suspect, %llu margin dips (%llu cycles low), %llu burst starts, %llu ADC samples clipped\n",
                end.name.c_str(), static_cast<long long>(end.net_steps() - m.steps_start),
                static_cast<unsigned long long>(end.link_up_falls - falls[i]), static_cast<unsigned long long>(m.suspect),
                static_cast<unsigned long long>(m.rx_beats), static_cast<unsigned long long>(m.margin_dips),
                static_cast<unsigned long long>(m.margin_low_cycles), static_cast<unsigned long long>(m.burst_starts),
                static_cast<unsigned long long>(end.adc_clipped));
    std::printf("result: %s %llu gain steering requests in the window, %llu of them within %llu symbols of an own phase "
                "step\n",
                end.name.c_str(), static_cast<unsigned long long>(m.steer_starts),
                static_cast<unsigned long long>(m.steer_after_step), static_cast<unsigned long long>(kSteerAfterStep));
    if (options.steer_free)
      check(m.steer_starts == 0, end.name + ": no gain steering request while the far-end level does not change");
    if (!m.dip_snr.empty()) {
      std::ostringstream text;
      text << "result: " << end.name << " monitor SNR at the margin dips:";
      for (const auto& item : m.dip_snr) text << " " << 0.25 * item.first << " dB x" << item.second;
      std::printf("%s\n", text.str().c_str());
    }
    if (m.step_echo[0] > 0.0) {
      std::ostringstream text;
      text << "result: " << end.name << " echo return loss enhancement after an own phase step, dB for each "
           << Measure::kStepBin << " symbols:";
      for (int bin = 0; bin < Measure::kStepBins && m.step_residual[bin] > 0.0; ++bin)
        text << " " << fixed(10.0 * std::log10(m.step_echo[bin] / m.step_residual[bin]));
      std::printf("%s\n", text.str().c_str());
    }
    // The own steps are frequent only with the crystals apart, so the residuals right after each are split off.
    if (m.transient_residual > 0.0 && m.residual_square > m.transient_residual)
      std::printf("result: %s echo left in the first %llu residuals after an own phase step %.1f%% of the window's, "
                  "echo return loss enhancement %.2f dB without them, %llu realigns and %llu ADC samples clipped in "
                  "the window\n",
                  end.name.c_str(), static_cast<unsigned long long>(Measure::kStepTransient),
                  100.0 * m.transient_residual / m.residual_square,
                  10.0 * std::log10((m.echo_square - m.transient_echo) / (m.residual_square - m.transient_residual)),
                  static_cast<unsigned long long>(m.realigns), static_cast<unsigned long long>(m.window_clips));
    check(m.snr_count > 0, end.name + ": slicer SNR read in the window");
    check(model > 0.0 && std::fabs(m.snr() - model) <= kSnrWindowDb, end.name + ": slicer SNR within 0.5 dB of the model");
    check(m.echo_samples > 0 && m.erle_db() >= kErleDb, end.name + ": echo return loss enhancement at least 50 dB");
    check(end.link_up_falls == falls[i], end.name + ": no retrain in the window");
    if (m.silence_ratio_min < 1e29)
      std::printf("result: %s silence detector lowest fast over reference power %.2f dB in the window, %llu rises\n",
                  end.name.c_str(), 10.0 * std::log10(std::max(m.silence_ratio_min, 1e-12)),
                  static_cast<unsigned long long>(m.silence_rises));
    check(m.silence_rises == 0, end.name + ": no silence detected in the window");
  }
  if (options.silence >= 0 && link.failure.empty()) silent_line(link, options.silence, check);
  std::printf("result: over %llu symbols the slave stepped %lld (crystals predict %.1f), the master %lld\n",
              static_cast<unsigned long long>(options.traffic),
              static_cast<long long>(link.ends[1]->net_steps() - link.ends[1]->measure.steps_start), predicted,
              static_cast<long long>(link.ends[0]->net_steps() - link.ends[0]->measure.steps_start));
  if (!link.failure.empty()) {
    std::printf("FAIL: %s\n", link.failure.c_str());
    return 1;
  }
  if (failed_checks > 0) {
    std::printf("FAIL: %d checks failed\n", failed_checks);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}

// OPTIONS
bool parse(int argc, char** argv, Options& options) {
  std::vector<std::pair<int, std::string>> items;  // end (2 for both) and REG[.FIELD]=VALUE
  for (int i = 1; i < argc; ++i) {
    std::string value;
    if (plusarg(argv[i], "channel", value)) options.channel_dir = value;
    if (plusarg(argv[i], "model", value)) options.model_dir = value;
    if (plusarg(argv[i], "header", value)) options.header = value;
    if (plusarg(argv[i], "loop", value)) options.loop = value;
    if (plusarg(argv[i], "rate", value)) options.rate = std::stoi(value);
    if (plusarg(argv[i], "const", value)) options.data_const = std::stoi(value);
    if (plusarg(argv[i], "seed", value)) options.seed = std::stoull(value);
    if (plusarg(argv[i], "ppm_master", value)) options.ppm_master = std::stod(value);
    if (plusarg(argv[i], "ppm_slave", value)) options.ppm_slave = std::stod(value);
    if (plusarg(argv[i], "budget", value)) options.budget = std::stoull(value);
    if (plusarg(argv[i], "settle", value)) options.settle = std::stoull(value);
    if (plusarg(argv[i], "traffic", value)) options.traffic = std::stoull(value);
    if (plusarg(argv[i], "noise", value)) options.noise = value != "0";
    if (plusarg(argv[i], "echo_scale", value)) options.echo_scale = std::stod(value);
    if (plusarg(argv[i], "far_gain_master", value)) options.far_gain[0] = std::stod(value);
    if (plusarg(argv[i], "far_gain_slave", value)) options.far_gain[1] = std::stod(value);
    if (plusarg(argv[i], "trace", value)) options.trace = std::stoull(value);
    if (plusarg(argv[i], "crossed", value)) options.crossed = value != "0";
    if (plusarg(argv[i], "steer_free", value)) options.steer_free = value != "0";
    if (plusarg(argv[i], "late_master", value)) options.late[0] = std::stoull(value);
    if (plusarg(argv[i], "late_slave", value)) options.late[1] = std::stoull(value);
    if (plusarg(argv[i], "silence", value)) options.silence = value == "master" ? 0 : value == "slave" ? 1 : -1;
    if (plusarg(argv[i], "silence_kind", value)) options.silence_kind = value;
    if (plusarg(argv[i], "dump", value)) options.dump = value;
    if (plusarg(argv[i], "impulse", value)) options.impulse = value == "master" ? 0 : value == "slave" ? 1 : -1;
    if (plusarg(argv[i], "impulse_lengths", value)) options.impulse_lengths = std::stoull(value);
    if (plusarg(argv[i], "reset_end", value)) options.reset_end = value == "master" ? 0 : value == "slave" ? 1 : -1;
    if (plusarg(argv[i], "reset_kind", value)) options.reset_kind = value;
    if (plusarg(argv[i], "reset_into", value)) options.reset_into = std::stoull(value);
    if (plusarg(argv[i], "master_p2_shift", value)) options.master_p2_shift = std::stoi(value) & 127;
    if (plusarg(argv[i], "level_step", value)) options.level_step = value == "master" ? 0 : value == "slave" ? 1 : -1;
    if (plusarg(argv[i], "agc_step", value)) {
      options.level_step = value == "master" ? 0 : value == "slave" ? 1 : -1;
      options.agc_reads = options.level_step >= 0;
    }
    if (plusarg(argv[i], "burst", value)) options.burst = value == "master" ? 0 : value == "slave" ? 1 : -1;
    if (plusarg(argv[i], "burst_lengths", value)) options.burst_lengths = std::stoull(value);
    if (plusarg(argv[i], "slave_flywheel_3a", value)) options.slave_flywheel_3a = value != "0";
    if (plusarg(argv[i], "miss_marker", value)) options.miss_marker = value == "master" ? 0 : (value == "slave" ? 1 : -1);
    if (plusarg(argv[i], "ideal_canceller", value)) {
      options.ideal_canceller[0] = value == "1" || value == "master";
      options.ideal_canceller[1] = value == "1" || value == "slave";
    }
    if (plusarg(argv[i], "beta_file", value)) {
      std::ifstream table(value);
      if (!table) {
        std::printf("FAIL: beta table %s not read\n", value.c_str());
        return false;
      }
      uint32_t entries = 0;
      for (std::string line; std::getline(table, line);) {
        if (line.empty() || line[0] == '#') continue;
        std::istringstream fields(line);
        std::string index, source, beta, code;
        if (!(fields >> index >> source >> beta >> code)) continue;
        items.push_back({2, "CFG_BETA_" + index + "=" + code});
        ++entries;
      }
      if (entries != GDF_CFG_BETA_COUNT) {
        std::printf("FAIL: beta table %s gives %u entries\n", value.c_str(), entries);
        return false;
      }
    }
    if (plusarg(argv[i], "beta", value))
      for (uint32_t n = 0; n < GDF_CFG_BETA_COUNT; ++n) items.push_back({2, "CFG_BETA_" + std::to_string(n) + "=" + value});
    const char* targets[3] = {"cfg_master", "cfg_slave", "cfg"};
    for (int end = 0; end < 3; ++end)
      if (plusarg(argv[i], targets[end], value)) {
        std::istringstream list(value);
        for (std::string item; std::getline(list, item, ',');) items.push_back({end, item});
      }
  }
  if (options.rate < 0 || options.rate > 7) {
    std::printf("FAIL: +rate=%d is not a rate step\n", options.rate);
    return false;
  }
  if (items.empty()) return true;
  RegisterNames names(options.header);
  if (!names.loaded()) {
    std::printf("FAIL: register header %s not read\n", options.header.c_str());
    return false;
  }
  for (const auto& item : items) {
    Override parsed;
    std::string error;
    if (!names.parse(item.second, parsed, error)) {
      std::printf("FAIL: %s\n", error.c_str());
      return false;
    }
    for (int end = 0; end < 2; ++end)
      if (item.first == end || item.first == 2) options.overrides[end].push_back(parsed);
  }
  return true;
}

}  // namespace modellink

int main(int argc, char** argv) {
  modellink::Options options;
  if (!modellink::parse(argc, argv, options)) return 2;
  std::printf("model link, %s at rate step %d, seed %llu, crystals %+.1f and %+.1f ppm, noise %s, echo scale %g%s%s\n",
              options.loop.c_str(), options.rate, static_cast<unsigned long long>(options.seed), options.ppm_master,
              options.ppm_slave, options.noise ? "white and crosstalk" : "off", options.echo_scale,
              options.ideal_canceller[0] ? ", ideal canceller at the master" : "",
              options.ideal_canceller[1] ? ", ideal canceller at the slave" : "");
  modellink::Link link(options);
  const double optimum = link.model_value("feasible_frac_steps");
  if (optimum >= 0.0 && link.model_value("rate_step") == options.rate) link.optimum_fraction = optimum / modellink::kStepsPerUi;
  const auto start = std::chrono::steady_clock::now();
  const int status = modellink::run(link);
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  const uint64_t cycles = link.ends[0]->afe.cycle + link.ends[1]->afe.cycle;
  std::printf("result: %llu clock cycles of both ends in %.1f s, %.0f cycles a second\n",
              static_cast<unsigned long long>(cycles), seconds, seconds > 0 ? cycles / seconds : 0.0);
  return status;
}
