// Unit testbench of gdf_ec against the transaction-level model.
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <deque>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vgdf_ec.h"
#include "gdf_tlm_check.h"
#include "gdf_tlm_ec.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using namespace gdf_tlm;

namespace {

constexpr int kClockSteps[] = {24, 32, 40, 48, 64, 96, 128, 192};
constexpr int kUnitSpacing = 22;   // shortest receive spacing the unit takes
constexpr double kErleTarget = 50.0;  // requirement, dB after activation
constexpr int kLineMax = (1 << 19) - 1;
// Step tap learning as a dither on the equalizer error would use it (off by reset), and the dither
// of the timing loop
constexpr int kStepLearnWindow = 4096;
constexpr int kStepLearnShift = 2;
constexpr int kDitherSteps = 8;
// A master step changes the loop 1 echo by about -40 dB, so step taps within 12 dB of the true
// change leave about 52 dB after a compensated step.
constexpr double kStepTapErrorDb = -12.0;
// Loop 1 at 4 MBd under the reference noise, from the receiver model: far-end over echo power
// at the matched filter, the cursor's share of the far-end energy and the slicer SNR bound
constexpr double kFarOverEchoDb = 5.7;
constexpr double kCursorShare = 0.749;
constexpr double kReferenceSnrDb = 33.93;
// Register reset values of the canceller's steps and the master's dither, and settling turned on
constexpr std::array<int, 4> kMuShiftReset = {6, 7, 8, 8};
constexpr int kSettleMax = 4;
constexpr int kSettleTimeReset = 16;
constexpr int kDitherStepsReset = 8;
constexpr int kDitherIntervalReset = 4160;
constexpr int kStepLearnShiftReset = 1;
constexpr int kStepLearnWindowReset = 4096;
// Receive symbols over which the echo return loss enhancement after a step is taken
constexpr int kStepErleWindow = 4096;
constexpr int kStepLearnHoldReset = 64;
// Phase 3A of the master before its dither stage, on the own residual with the far end
constexpr int kP3aTimeReset = 20000;
// Clocks from receive symbol m + 23 to the DFE error of symbol m in the block
constexpr int kDfeErrorArrival = 54;

// Shortest receive spacing of the block at N clocks a symbol.
int block_spacing(int clocks) {
  return static_cast<int>(std::ceil(clocks * (1.0 - 1e-4) - clocks / 128.0 - 1.0));
}

struct Options {
  std::string test = "ec_converge";
  std::string package = "rtl/pkg/gdf_pkg.sv";
  uint64_t seed = 1;
  uint64_t max_cycles = 0;
  std::string channel;  // folder of the loop model's response files
};

// ECHO PATH
// Response in line LSB per level unit against the newest transmit symbol
// written before the receive strobe, which the pairing puts on tap 0. Taps
// 0 to 3 are zero, as the shaping filter delays the echo.
struct EchoPath {
  std::vector<double> taps;
  double peak = 0.0;
  bool smooth = false;  // taps from a continuous response at a fractional delay
  int sign_tap = -1;    // full-scale sample of the sign of one symbol, to drive a coefficient to its limit

  void random(std::mt19937_64& rng, double top) {
    std::normal_distribution<double> normal(0.0, 1.0);
    smooth = false;
    sign_tap = -1;
    taps.assign(kEcTaps, 0.0);
    for (int l = 4; l < kEcTaps - 6; ++l) {
      double envelope = top * std::exp(-(l - 4) / 30.0) + top * 0.002;
      taps[l] = envelope * (l < 8 ? 1.0 : normal(rng));
    }
  }

  // A decaying two-tone response with a smooth onset at 4 UI.
  void continuous(double top) {
    smooth = true;
    sign_tap = -1;
    peak = top;
    taps.assign(kEcTaps, 0.0);
    for (int l = 0; l < kEcTaps; ++l) taps[l] = at(l);
  }

  double at(double t) const {
    if (t <= 4.0 || t >= kEcTaps - 6) return 0.0;
    double onset = t < 8.0 ? (t - 4.0) * (t - 4.0) / 16.0 : 1.0;
    return peak * onset * std::exp(-(t - 4.0) / 30.0) * (std::cos(0.35 * t) + 0.5 * std::sin(0.13 * t));
  }
};

// ECHO AT MOVING PHASES
// The loop model's echo pulse on its fine grid (512 points a symbol, so a 1/128 UI step is
// 4 points), driven by the transmit shaping filter, sampled by the ADC four times a symbol at
// the receive phase and taken through the PGA, its undo and the matched filter.
class PhaseEcho {
 public:
  static constexpr int kPoints = 512;
  static constexpr int kSamplePoints = kPoints / 4;
  static constexpr int kStepPoints = kPoints / 128;
  static constexpr int kClocks = 24;   // 4 MBd
  static constexpr int kRxDelay = 13;  // ADC strobe to receive symbol in the front end
  static constexpr int kSelected = 3;  // sample phase of the matched filter output
  static constexpr int kTxGain = 111;
  static constexpr int kPgaCode = 16;
  // SHAPE_COEF as the specification gives it
  static constexpr int kShape[16] = {9, -6, -29, -36, 0, 83, 185, 255, 255, 185, 83, 0, -36, -29, -6, 9};

  bool load(const std::string& path, std::string& error) {
    std::ifstream in(path, std::ios::binary);
    if (!in) {
      error = path + ": cannot open";
      return false;
    }
    char header[64];
    if (!in.read(header, sizeof(header)) || std::memcmp(header, "GDFRESP1", 8) != 0) {
      error = path + ": not a response file";
      return false;
    }
    uint32_t kind = 0, points = 0;
    uint64_t count = 0;
    std::memcpy(&kind, header + 8, 4);
    std::memcpy(&points, header + 12, 4);
    std::memcpy(&count, header + 16, 8);
    if (kind != 2 || points != kPoints) {
      error = path + ": not an echo pulse at 512 points a symbol";
      return false;
    }
    pulse_.resize(count);
    if (!in.read(reinterpret_cast<char*>(pulse_.data()), static_cast<std::streamsize>(count * sizeof(double)))) {
      error = path + ": short file";
      return false;
    }
    return true;
  }

  void start(uint64_t seed, double noise_adc) {
    rng_.seed(seed);
    noise_ = noise_adc;
    levels_.clear();
    samples_.clear();
    clean_.clear();
    steps_.clear();
    phase_ = 0;
    double undo = std::pow(10.0, -0.75 * kPgaCode / 20.0);
    undo_exp_ = 0;
    while (undo * (1 << undo_exp_) < 0.5) ++undo_exp_;
    undo_mant_ = std::llround(undo * (int64_t{1} << (15 + undo_exp_)));
    pga_ = 1.0 / undo;
  }

  static int64_t cycle_of(int64_t points) { return points * kClocks / kPoints; }
  int64_t tx_cycle(int64_t k) const { return cycle_of(k * kPoints) + 2; }
  int64_t rx_cycle(int64_t k) { return cycle_of(strobe_time(4 * k + kSelected)) + kRxDelay; }

  // A step of dir steps in step_done cycle s moves every strobe from cycle s on. Moving a
  // strobe earlier must not take it back before s, so such a cycle is passed over.
  int64_t add_step(int64_t s, int dir) {
    int64_t near = s * kPoints / kClocks / kSamplePoints;
    for (int64_t j = std::max<int64_t>(0, near - 4); j <= near + 4; ++j) {
      int64_t t = j * kSamplePoints + phase_at(j);
      if (dir < 0 && cycle_of(t) == s && cycle_of(t - kStepPoints) < s) ++s;
    }
    steps_.push_back({s, dir * kStepPoints});
    phase_ += dir;
    return s;
  }
  int phase() const { return phase_; }

  void transmit(int level) { levels_.push_back(level); }

  // Matched filter output of symbol k and its noiseless echo.
  int64_t receive(int64_t k, double& clean) {
    int64_t acc = 0;
    double exact = 0.0;
    for (int i = 0; i < 16; ++i) {
      int64_t j = 4 * k + kSelected - i;
      if (j < 0) continue;
      acc += kShape[i] * line_sample(j);
      exact += kShape[i] * clean_.at(j);
    }
    clean = exact / 1024.0;
    bool hit = false;
    return sat_signed(asr(acc + 512, 10), 20, hit);
  }

 private:
  struct Step {
    int64_t cycle;
    int points;
  };

  int phase_at(int64_t j) const {
    int points = 0;
    for (const Step& step : steps_) {
      if (cycle_of(j * kSamplePoints + points) < step.cycle) break;
      points += step.points;
    }
    return points;
  }
  int64_t strobe_time(int64_t j) const { return j * kSamplePoints + phase_at(j); }

  int dac(int64_t n) const {
    int64_t k = n / 4;
    int p = static_cast<int>(n % 4);
    int64_t sum = 0;
    for (int i = 0; i < 4; ++i) {
      int64_t t = k - 1 - i;
      if (t >= 0 && t < static_cast<int64_t>(levels_.size())) sum += kShape[p + 4 * i] * levels_[t];
    }
    int64_t w = asr(sum * kTxGain + 64, 7);
    return static_cast<int>(std::min<int64_t>(std::max<int64_t>(w, -8192), 8191));
  }

  // Line-referred ADC sample j, computed once in strobe order.
  int64_t line_sample(int64_t j) {
    while (static_cast<int64_t>(samples_.size()) <= j) {
      int64_t index = static_cast<int64_t>(samples_.size());
      int64_t t = strobe_time(index);
      double volts = 0.0;
      for (int64_t n = std::max<int64_t>(0, (t - static_cast<int64_t>(pulse_.size())) / kSamplePoints); n * kSamplePoints <= t; ++n) {
        int64_t offset = t - n * kSamplePoints;
        if (offset < static_cast<int64_t>(pulse_.size())) volts += dac(n) / 8192.0 * pulse_[offset];
      }
      double adc_exact = volts * 2048.0 * pga_;
      double adc = std::nearbyint(adc_exact + std::normal_distribution<double>(0.0, noise_)(rng_));
      adc = std::min(2047.0, std::max(-2048.0, adc));
      int64_t a = static_cast<int64_t>(adc);
      samples_.push_back(asr(a * undo_mant_ + (int64_t{1} << (6 + undo_exp_)), 7 + undo_exp_));
      clean_.push_back(adc_exact * undo_mant_ / static_cast<double>(int64_t{1} << (7 + undo_exp_)));
    }
    return samples_[j];
  }

  std::vector<double> pulse_;
  std::vector<int> levels_;
  std::vector<int64_t> samples_;
  std::vector<double> clean_;
  std::vector<Step> steps_;
  std::mt19937_64 rng_;
  double noise_ = 0.0;
  double pga_ = 1.0;
  int64_t undo_mant_ = 0;
  int undo_exp_ = 0;
  int phase_ = 0;
};

// TRUE STEP CHANGE
// The echo response of PhaseEcho at a fixed phase in coefficient LSB by logical tap, fitted by
// least squares over random 2-PAM symbols with the unit's pairing rule (tap 0 is the newest
// symbol sent before the receive strobe). It does not use the design, so the difference of two
// neighbouring phases is the change that a step tap must learn.
std::vector<double> fit_response(const PhaseEcho& source, int phase, int64_t& offset) {
  constexpr int kFitSymbols = 24000;
  constexpr int kFitSkip = 2000;
  PhaseEcho echo = source;
  echo.start(5, 0.0);
  for (int i = 0; i < std::abs(phase); ++i) echo.add_step(0, phase > 0 ? 1 : -1);

  // Symbols and the newest one sent before each receive strobe
  std::mt19937_64 rng(11);
  std::bernoulli_distribution bit(0.5);
  std::vector<int> levels;
  std::vector<int64_t> newest;
  std::vector<double> clean;
  offset = 0;
  bool paired = false;
  for (int64_t cycle = 0, next_tx = 0; static_cast<int>(clean.size()) < kFitSymbols; ++cycle) {
    int64_t k = static_cast<int64_t>(clean.size());
    if (cycle == echo.rx_cycle(k)) {
      double value = 0.0;
      echo.receive(k, value);
      clean.push_back(value);
      newest.push_back(static_cast<int64_t>(levels.size()) - 1);
      if (!paired && !levels.empty()) {
        offset = newest.back() - k;
        paired = true;
      }
    }
    if (cycle == echo.tx_cycle(next_tx)) {
      levels.push_back(bit(rng) ? 16 : -16);
      echo.transmit(levels.back());
      ++next_tx;
    }
  }

  // Normal equations
  std::vector<std::vector<double>> gram(kEcTaps, std::vector<double>(kEcTaps, 0.0));
  std::vector<double> cross(kEcTaps, 0.0);
  std::vector<double> row(kEcTaps);
  for (int k = kFitSkip; k < kFitSymbols; ++k) {
    for (int j = 0; j < kEcTaps; ++j) {
      int64_t t = k + offset - j;
      row[j] = t >= 0 && t <= newest[k] ? levels[t] : 0.0;
    }
    for (int i = 0; i < kEcTaps; ++i) {
      if (row[i] == 0.0) continue;
      cross[i] += row[i] * clean[k];
      for (int j = 0; j < kEcTaps; ++j) gram[i][j] += row[i] * row[j];
    }
  }

  // Gaussian elimination; the matrix is close to diagonal, so no pivoting is needed
  for (int i = 0; i < kEcTaps; ++i) {
    for (int r = i + 1; r < kEcTaps; ++r) {
      double factor = gram[r][i] / gram[i][i];
      if (factor == 0.0) continue;
      for (int c = i; c < kEcTaps; ++c) gram[r][c] -= factor * gram[i][c];
      cross[r] -= factor * cross[i];
    }
  }
  std::vector<double> response(kEcTaps);
  for (int i = kEcTaps - 1; i >= 0; --i) {
    double value = cross[i];
    for (int c = i + 1; c < kEcTaps; ++c) value -= gram[i][c] * response[c];
    response[i] = value / gram[i][i];
  }

  // Line LSB per level unit to coefficient LSB
  for (double& tap : response) tap *= 256.0;
  return response;
}

struct StepTapFit {
  double truth_db = 0.0;       // true change over the response, dB
  double projection = 0.0;     // learned step taps projected on the true change
  double error_db = 0.0;       // learned less true change over the true change, dB
};

StepTapFit compare_step_taps(const EcModel& model, const std::vector<double>& response,
                             const std::vector<double>& change) {
  double response_energy = 0.0, change_energy = 0.0, error_energy = 0.0, inner = 0.0;
  for (int j = 0; j < kEcTaps; ++j) {
    double learned = model.step_tap(j) / static_cast<double>(1 << kEcStepFrac);
    response_energy += response[j] * response[j];
    change_energy += change[j] * change[j];
    error_energy += (learned - change[j]) * (learned - change[j]);
    inner += learned * change[j];
  }
  StepTapFit fit;
  fit.truth_db = 10.0 * std::log10(change_energy / response_energy);
  fit.projection = inner / change_energy;
  fit.error_db = 10.0 * std::log10(std::max(error_energy, 1e-12) / change_energy);
  return fit;
}

// TESTBENCH
class EcBench {
 public:
  EcBench(const Options& options, int argc, char** argv)
      : options_(options), package_(options.package), rng_(options.seed) {
    context_.commandArgs(argc, argv);
    dut_ = std::make_unique<Vgdf_ec>(&context_);
    snap_words_ = 1 << package_.constant("SNAP_ADDR_W");
    default_cfg();
  }

  ~EcBench() { dut_->final(); }

  Checks checks;
  Cfg cfg;
  Mode mode;
  bool freeze = false;
  bool snap_hold = false;
  int g_exp = 12;
  int norm_shift = 4;
  std::mt19937_64& rng() { return rng_; }

  // Stimulus settings
  EchoPath echo;
  double tau = 0.0;  // receive strobe after the newest transmit strobe, UI
  double noise = 1.0;
  int spacing_low = 23;  // receive spacing drawn from low .. high
  int spacing_high = 25;
  int lag_low = 1;  // transmit strobe this many clocks before the receive one
  int lag_high = 8;
  int constellation = kPam2;
  bool dfe_errors = false;
  int large_bound = 30000;
  int impulse = 0;  // added to the next receive samples while positive
  int impulse_left = 0;
  bool snap_reads = false;     // read coefficients between passes
  bool snap_any_time = false;  // under hold, read at any cycle
  bool level_fixed = false;    // every transmit symbol at +16
  bool sample_fixed = false;   // receive fixed_sample in place of the echo
  int64_t fixed_sample = 0;
  bool error_fixed = false;  // DFE error fixed_error in place of the residual's
  int64_t fixed_error = 0;
  std::vector<int64_t> far_end;    // far-end signal of each pass, which the DFE error leaves out
  std::vector<int64_t> far_noise;  // noise of each pass, which the DFE error keeps

  void default_cfg() {
    cfg = Cfg();
    cfg.ec.mu_shift = {5, 6, 7, 8};
    cfg.ec.leak_shift = 16;
    cfg.ec.leak_interval = 0;
    cfg.ec.err_clip = 65535;
    cfg.ec.step_boost_count = 0;
    cfg.ec.step_boost_gear = 0;
    cfg.dfe.g_init = 4096;
    mode = Mode();
    mode.phase = kPhase1;
    mode.master = 1;
    mode.ec_enable = 1;
    mode.ec_adapt = 1;
  }

  uint64_t cycle() const { return cycle_; }
  uint64_t passes() const { return model_.passes(); }
  const EcModel& model() const { return model_; }
  bool failed() const { return checks.failed > 0 || watchdog_; }
  const Options& options() const { return options_; }

  // One clock with the given pulses; level inputs come from the members.
  struct Pulses {
    bool tx = false;
    int tx_level = 0;
    bool rx = false;
    int64_t rx_sample = 0;
    bool realign = false;
    bool realign_later = false;
    bool step_done = false;
    bool step_later = false;
    bool reset = false;
  };

  void tick(const Pulses& in) {
    if (options_.max_cycles && cycle_ >= options_.max_cycles) {
      if (!watchdog_) std::printf("FAIL: watchdog, %llu cycles\n", (unsigned long long)cycle_);
      watchdog_ = true;
      return;
    }
    observe();

    // DFE ERROR DUE THIS CYCLE
    bool err_valid = false;
    int err_idx = 0;
    int64_t err_value = 0;
    bool err_large = false;
    if (!error_queue_.empty() && error_queue_.front().cycle == cycle_) {
      err_valid = !in.reset;
      err_idx = error_queue_.front().idx;
      err_value = error_queue_.front().error;
      err_large = error_queue_.front().large;
      error_queue_.pop_front();
    }

    // SNAPSHOT READ
    bool snap_rd = false;
    int snap_addr = 0;
    if (snap_reads && !in.reset && !in_reset_ && snap_window(in)) {
      snap_rd = true;
      snap_addr = snap_next_;
      snap_next_ = (snap_next_ + 1) % snap_words_;
      snap_queue_.push_back({cycle_ + kSnapReadLatency, model_.snap_word(snap_addr), snap_addr});
    }

    // MODEL, IN THE UNIT'S ORDER WITHIN A CYCLE
    if (in.reset) {
      model_.reset();
      result_queue_.clear();
      error_queue_.clear();
      snap_queue_.clear();
      realign_expected_ = 0;
      realign_change_ = {0, 0};
      overrun_cycle_ = ~uint64_t{0};
      tx_idx_ = 0;
      rx_idx_ = 0;
      history_.clear();
      residuals_.clear();
      far_end.clear();
      far_noise.clear();
      echoes_.clear();
      seen_.clear();
    } else {
      if (in.step_done) model_.step_done(static_cast<int64_t>(cycle_), mode, cfg.ec, in.step_later);
      if (in.realign) model_.realign(in.realign_later);
      if (err_valid)
        model_.dfe_error(cycle_, err_idx, err_value, err_large, g_exp, norm_shift, cfg.ec, freeze);
      if (out_pass_ >= 0) model_.residual_out(static_cast<uint64_t>(out_pass_), freeze);
      if (in.rx) {
        uint64_t pass = model_.passes();
        EcPass out = model_.receive(cycle_, in.rx_sample, mode, cfg.ec, freeze, snap_hold);
        result_queue_.push_back({cycle_ + kEcResLatency, pass, rx_idx_, out});
        realign_change_ = {cycle_ + 1, out.realign_count};
        if (out.overrun) overrun_cycle_ = cycle_ + 1;
        residuals_.push_back(out.residual);
        last_rx_ = cycle_;
        if (dfe_errors && pass >= 23) schedule_error(pass - 23);
      }
      if (in.tx) {
        model_.transmit(in.tx_level);
        history_.push_back(in.tx_level);
      }
    }

    // DRIVE
    // Packing by field name is slow, so it is redone only when a field changed.
    static_assert(std::is_trivially_copyable<Cfg>::value && std::is_trivially_copyable<Mode>::value);
    if (!packed_ || std::memcmp(&cfg, &packed_cfg_, sizeof(Cfg)) != 0 ||
        std::memcmp(&mode, &packed_mode_, sizeof(Mode)) != 0) {
      packed_cfg_ = cfg;
      packed_mode_ = mode;
      cfg_bits_ = pack(package_, cfg);
      mode_bits_ = pack(package_, mode);
      packed_ = true;
    }
    drive(dut_->i_cfg, cfg_bits_);
    drive(dut_->i_mode, mode_bits_);
    dut_->i_rst_n = !in.reset;
    dut_->i_tx_valid = in.tx;
    dut_->i_tx_level = static_cast<uint8_t>(in.tx_level) & 0x3f;
    dut_->i_tx_idx = tx_idx_ & 0xff;
    dut_->i_rx_valid = in.rx;
    dut_->i_rx_sample = static_cast<uint32_t>(in.rx_sample) & 0xfffff;
    dut_->i_rx_idx = rx_idx_ & 0xff;
    dut_->i_dfe_err_valid = err_valid;
    dut_->i_dfe_err = static_cast<uint16_t>(err_value);
    dut_->i_dfe_err_idx = err_idx & 0xff;
    dut_->i_dfe_err_large = err_large;
    dut_->i_g_exp = g_exp;
    dut_->i_norm_shift = norm_shift;
    dut_->i_freeze = freeze;
    dut_->i_snap_hold = snap_hold;
    dut_->i_realign = in.realign;
    dut_->i_realign_dir = in.realign_later;
    dut_->i_step_done = in.step_done;
    // The timing loop holds the direction of the last request between steps.
    if (in.step_done) step_dir_ = in.step_later;
    dut_->i_step_dir = step_dir_;
    dut_->i_snap_rd = snap_rd;
    dut_->i_snap_addr = snap_addr;
    dut_->i_clk = 0;
    dut_->eval();
    dut_->i_clk = 1;
    dut_->eval();
    context_.timeInc(1);

    if (!in.reset) {
      if (in.tx) ++tx_idx_;
      if (in.rx) ++rx_idx_;
    }
    in_reset_ = in.reset;
    started_ = started_ || in.reset;
    ++cycle_;
  }

  void idle(int count = 1) {
    for (int i = 0; i < count && !watchdog_; ++i) tick(Pulses());
  }

  void reset(int cycles_low = 3) {
    for (int i = 0; i < cycles_low; ++i) {
      Pulses p;
      p.reset = true;
      tick(p);
    }
  }

  // One symbol slot: transmit strobe lag clocks before the receive strobe,
  // either may be left out to move the receive timing by a whole symbol.
  struct Slot {
    bool tx = true;
    bool rx = true;
    bool realign = false;
    bool realign_later = false;
    bool step_done = false;
    bool step_later = false;
  };

  void slot(const Slot& s) {
    std::uniform_int_distribution<int> spacing(spacing_low, spacing_high);
    std::uniform_int_distribution<int> lag(lag_low, lag_high);
    int gap = spacing(rng_);
    int before = std::min(lag(rng_), gap - 1);
    next_rx_ = cycle_ + gap - 1;
    int realign_at = std::uniform_int_distribution<int>(1, gap)(rng_);
    int step_at = std::uniform_int_distribution<int>(1, gap)(rng_);
    for (int i = 1; i <= gap && !watchdog_; ++i) {
      Pulses p;
      if (s.realign && i == realign_at) {
        p.realign = true;
        p.realign_later = s.realign_later;
      }
      if (s.step_done && i == step_at) {
        p.step_done = true;
        p.step_later = s.step_later;
      }
      if (s.tx && i == gap - before) {
        p.tx = true;
        p.tx_level = random_level();
      }
      if (s.rx && i == gap) {
        p.rx = true;
        p.rx_sample = receive_sample();
      }
      tick(p);
    }
  }

  void run(int symbols, const std::function<void(int)>& each = nullptr) {
    for (int i = 0; i < symbols && !watchdog_; ++i) {
      if (each) each(i);
      slot(Slot());
    }
  }

  // Echo return loss enhancement over the last count passes, from the model.
  double erle(int count) const {
    double echo_power = 0.0, residual_power = 0.0;
    int n = static_cast<int>(residuals_.size());
    for (int i = std::max(0, n - count); i < n; ++i) {
      echo_power += echoes_[i] * echoes_[i];
      residual_power += static_cast<double>(residuals_[i]) * residuals_[i];
    }
    return 10.0 * std::log10(echo_power / std::max(residual_power, 1e-9));
  }
  double residual_power(int from, int to) const {
    double power = 0.0;
    for (int i = from; i < to; ++i) {
      double left = static_cast<double>(residuals_[i] - far_part(i) - noise_part(i));
      power += left * left;
    }
    return power / std::max(1, to - from);
  }
  int64_t far_part(size_t pass) const { return pass < far_end.size() ? far_end[pass] : 0; }
  int64_t noise_part(size_t pass) const { return pass < far_noise.size() ? far_noise[pass] : 0; }
  // The same figure from the unit's own residuals.
  double erle_seen(int count) const {
    double echo_power = 0.0, residual_power = 0.0;
    int n = static_cast<int>(seen_.size());
    for (int i = std::max(0, n - count); i < n; ++i) {
      echo_power += echoes_[seen_[i].first] * echoes_[seen_[i].first];
      residual_power += static_cast<double>(seen_[i].second) * seen_[i].second;
    }
    return 10.0 * std::log10(echo_power / std::max(residual_power, 1e-9));
  }
  size_t pass_count() const { return residuals_.size(); }

  // Symbols from tap 0 of the next pass to the newest transmit symbol it can
  // see; the pairing sets 0 and the receive timing may wander one either way.
  int64_t margin() const {
    return static_cast<int64_t>(model_.transmitted()) - 1 -
           (static_cast<int64_t>(model_.passes()) + model_.pairing_offset());
  }

  // Snapshot of every tap through the read port, compared as it returns.
  void snapshot_all() {
    bool old_reads = snap_reads, old_any = snap_any_time;
    snap_reads = true;
    snap_any_time = true;
    snap_next_ = 0;
    for (int i = 0; i < snap_words_ + kSnapReadLatency + 1; ++i) idle();
    snap_reads = old_reads;
    snap_any_time = old_any;
  }

  int realign_count_seen() const { return sign_extend(dut_->o_realign_count, 4); }
  uint64_t residual_mismatches() const { return mismatches_; }
  uint64_t residuals_compared() const { return compared_; }
  uint64_t snaps_compared() const { return snaps_; }
  uint64_t clip_pulses() const { return clip_pulses_; }
  uint64_t coef_sat_pulses() const { return coef_sat_pulses_; }
  uint64_t overruns() const { return overruns_; }
  uint64_t step_sat_pulses() const { return step_sat_pulses_; }
  uint64_t compensations() const { return compensations_; }
  uint64_t learned_passes() const { return learned_passes_; }

  void finish() {
    // Drain the residuals in flight.
    idle(kEcResLatency + 4);
    checks.expect(result_queue_.empty(), "every residual sent to the unit came back");
    checks.expect(!model_.read_ahead(), "stimulus kept tap 0 at most one symbol ahead of the newest transmit symbol");
#if VM_COVERAGE
    context_.coveragep()->write();
#endif
  }

 private:
  struct Result {
    uint64_t due;
    uint64_t pass;
    int idx;
    EcPass expected;
  };
  struct PendingError {
    uint64_t cycle;
    int idx;
    int64_t error;
    bool large;
  };
  struct PendingSnap {
    uint64_t due;
    uint32_t value;
    int addr;
  };

  int random_level() {
    if (level_fixed) return 16;
    int size = 2 << constellation;
    int i = std::uniform_int_distribution<int>(0, size - 1)(rng_);
    return (2 * i - size + 1) * 32 / size;
  }

  int64_t receive_sample() {
    double sum = 0.0;
    int64_t newest = static_cast<int64_t>(history_.size()) - 1;
    if (sample_fixed) {
      echoes_.push_back(static_cast<double>(fixed_sample));
      return fixed_sample;
    }
    if (echo.sign_tap >= 0) {
      int64_t t = newest - echo.sign_tap;
      int level = t >= 0 ? history_[t] : 0;
      sum = level > 0 ? kLineMax : level < 0 ? -kLineMax : 0;
    } else {
      for (int l = 0; l < kEcTaps; ++l) {
        int64_t t = newest - l;
        double tap = echo.smooth ? echo.at(l + tau) : echo.taps[l];
        if (t >= 0) sum += tap * history_[t];
      }
    }
    echoes_.push_back(sum);
    double value = sum + std::normal_distribution<double>(0.0, noise)(rng_);
    if (impulse_left > 0) {
      value += impulse;
      --impulse_left;
    }
    int64_t sample = static_cast<int64_t>(std::llround(value));
    return std::min<int64_t>(std::max<int64_t>(sample, -kLineMax - 1), kLineMax);
  }

  // The equalizer error of index m, made from the model's residual so that
  // the canceller sees a DFE error of the right sign and scale.
  void schedule_error(uint64_t m) {
    int64_t r = residuals_[m] - far_part(m);
    int64_t g = (int64_t{1} << g_exp) + (m * 37) % (int64_t{1} << g_exp);
    int64_t z_minus_a = asr(r * (int64_t{1} << norm_shift) * g, 16);
    bool hit = false;
    int64_t e = error_fixed ? fixed_error : sat_signed(-z_minus_a, 16, hit);
    int64_t magnitude = e < 0 ? -e : e;
    uint64_t at = cycle_ + kDfeErrorArrival + std::uniform_int_distribution<int>(0, 3)(rng_);
    error_queue_.push_back({at, static_cast<int>(m & 0xff), e, magnitude > large_bound});
  }

  bool snap_window(const Pulses& in) {
    if (snap_any_time) return snap_hold && !in.rx && !in.realign;
    // Between passes: after the last update clock of the previous pass and
    // with the value's cycle before the next receive strobe.
    return cycle_ >= last_rx_ + 26 && cycle_ + 2 <= next_rx_ && last_rx_ != 0;
  }

  void observe() {
    bool valid = dut_->o_res_valid;
    out_pass_ = -1;
    if (!started_) return;  // outputs are unknown until the first reset
    if (in_reset_) {
      checks.expect(!valid, "no residual in reset, cycle " + std::to_string(cycle_));
    }
    if (!result_queue_.empty() && result_queue_.front().due == cycle_) {
      Result r = result_queue_.front();
      result_queue_.pop_front();
      out_pass_ = static_cast<int64_t>(r.pass);
      std::string at = "pass " + std::to_string(r.pass) + " cycle " + std::to_string(cycle_);
      if (checks.expect(valid, "residual valid, " + at)) {
        int64_t seen = sign_extend(dut_->o_residual, 20);
        ++compared_;
        if (seen != r.expected.residual) ++mismatches_;
        checks.equal(seen, r.expected.residual, "residual, " + at);
        checks.equal(dut_->o_res_idx, r.idx & 0xff, "residual index, " + at);
        checks.equal(dut_->o_sat_coef, r.expected.sat_coef, "coefficient saturation, " + at);
        checks.equal(dut_->o_sat_step, r.expected.sat_step, "step tap saturation, " + at);
        checks.equal(dut_->o_sat_resid, r.expected.sat_resid, "residual saturation, " + at);
        checks.equal(dut_->o_sat_err_clip, r.expected.sat_err_clip, "error clip pulse, " + at);
        if (dut_->o_sat_err_clip) ++clip_pulses_;
        if (dut_->o_sat_coef) ++coef_sat_pulses_;
        if (dut_->o_sat_step) ++step_sat_pulses_;
        if (r.expected.compensation != 0) ++compensations_;
        if (r.expected.learned) ++learned_passes_;
        seen_.push_back({r.pass, seen});
      }
    } else {
      checks.expect(!valid, "no unexpected residual, cycle " + std::to_string(cycle_));
      checks.expect(!dut_->o_sat_coef && !dut_->o_sat_step && !dut_->o_sat_resid && !dut_->o_sat_err_clip,
                    "saturation pulses only with a residual, cycle " + std::to_string(cycle_));
    }

    // Realign position and overrun, from the cycle after the pass
    if (realign_change_.first != 0 && cycle_ >= realign_change_.first)
      realign_expected_ = realign_change_.second;
    if (!in_reset_) {
      checks.equal(realign_count_seen(), realign_expected_,
                   "realign position, cycle " + std::to_string(cycle_));
      bool overrun = overrun_cycle_ == cycle_;
      if (dut_->o_realign_overrun) ++overruns_;
      checks.equal(dut_->o_realign_overrun, overrun, "realign overrun, cycle " + std::to_string(cycle_));
    }

    if (!snap_queue_.empty() && snap_queue_.front().due == cycle_) {
      PendingSnap s = snap_queue_.front();
      snap_queue_.pop_front();
      ++snaps_;
      checks.equal(sign_extend(dut_->o_snap_data, 32), sign_extend(s.value, 32),
                   "snapshot of tap " + std::to_string(s.addr) + ", cycle " + std::to_string(cycle_));
    }
  }

  Options options_;
  VerilatedContext context_;
  std::unique_ptr<Vgdf_ec> dut_;
  Package package_;
  EcModel model_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  bool watchdog_ = false;
  bool in_reset_ = false;
  bool started_ = false;
  int tx_idx_ = 0;
  int rx_idx_ = 0;
  uint64_t last_rx_ = 0;
  uint64_t next_rx_ = 0;
  std::vector<int> history_;
  std::vector<int64_t> residuals_;
  std::vector<double> echoes_;
  std::vector<std::pair<uint64_t, int64_t>> seen_;
  std::deque<Result> result_queue_;
  std::deque<PendingError> error_queue_;
  std::deque<PendingSnap> snap_queue_;
  int realign_expected_ = 0;
  std::pair<uint64_t, int> realign_change_{0, 0};
  uint64_t overrun_cycle_ = ~uint64_t{0};
  int snap_next_ = 0;
  int64_t out_pass_ = -1;  // pass whose residual is due this cycle
  uint64_t mismatches_ = 0, compared_ = 0, snaps_ = 0;
  uint64_t clip_pulses_ = 0, coef_sat_pulses_ = 0, overruns_ = 0;
  uint64_t step_sat_pulses_ = 0, compensations_ = 0, learned_passes_ = 0;
  bool step_dir_ = false;
  int snap_words_ = 1 << 9;
  bool packed_ = false;
  Cfg packed_cfg_;
  Mode packed_mode_;
  Bits cfg_bits_;
  Bits mode_bits_;
};

std::string fixed(double value) {
  char text[32];
  std::snprintf(text, sizeof(text), "%.1f", value);
  return text;
}

// Gears advance on a fixed schedule of passes, as the sequencer's timers do.
void gear_schedule(EcBench& bench, int pass, int step) {
  bench.mode.ec_gear = std::min(3, pass / step);
}

// Converges the canceller on its own residual at 4 MBd.
double converge(EcBench& bench, int symbols) {
  bench.echo.random(bench.rng(), 1000.0);
  bench.reset();
  bench.run(symbols, [&](int i) {
    gear_schedule(bench, i, symbols / 4);
    if (i > 0 && i % 1000 == 0)
      std::printf("pass %d, gear %d, ERLE %.1f dB\n", i, bench.mode.ec_gear, bench.erle(500));
  });
  return bench.erle(2000);
}

// TESTS

// Every rate step, a hard reset between them, with coefficient reads between passes.
void ec_rates(EcBench& bench) {
  bench.echo.random(bench.rng(), 2000.0);
  for (int clocks : kClockSteps) {
    bench.reset();
    bench.spacing_low = block_spacing(clocks);
    bench.spacing_high = clocks + 1;
    bench.lag_high = clocks / 3;
    bench.snap_reads = clocks >= 32;
    uint64_t before = bench.snaps_compared();
    bench.run(400, [&](int i) { gear_schedule(bench, i, 100); });
    bench.checks.expect(clocks < 32 || bench.snaps_compared() > before,
                        "coefficient reads at " + std::to_string(clocks) + " clocks a symbol");
    bench.checks.note("rate with " + std::to_string(clocks) + " clocks a symbol, ERLE " +
                      fixed(bench.erle(100)) + " dB");
  }
  bench.snap_reads = false;
}

// Shortest spacing: the block's at N = 24, 128 and 192, and the unit's own.
void ec_spacing(EcBench& bench) {
  bench.echo.random(bench.rng(), 2000.0);
  const int cases[][2] = {{24, 23}, {128, 126}, {192, 190}, {24, kUnitSpacing}};
  for (const auto& c : cases) {
    bench.reset();
    if (c[1] != kUnitSpacing)
      bench.checks.equal(block_spacing(c[0]), c[1], "block spacing rule at " + std::to_string(c[0]) + " clocks");
    bench.spacing_low = bench.spacing_high = c[1];
    bench.lag_high = std::min(8, c[1] - 1);
    int symbols = c[0] == 24 ? 1500 : 300;
    bench.run(symbols, [&](int i) { gear_schedule(bench, i, symbols / 4); });
    bench.checks.note("spacing " + std::to_string(c[1]) + ", ERLE " + fixed(bench.erle(100)) + " dB");
  }
}

// A 240-tap echo path, own residual, gears 0 to 3: the ERLE figure comes from
// the model and must meet the requirement, and the unit must match it.
void ec_converge(EcBench& bench) {
  bench.spacing_low = 23;
  bench.spacing_high = 26;
  double model_erle = converge(bench, 12000);
  double seen_erle = bench.erle_seen(2000);
  bench.checks.expect(model_erle >= kErleTarget, "model ERLE " + fixed(model_erle) + " dB against the 50 dB target");
  bench.checks.expect(std::fabs(seen_erle - model_erle) < 0.05,
                      "unit ERLE " + fixed(seen_erle) + " dB against the model's " + fixed(model_erle));

  // Coefficients against the echo path itself, an independent check of the model.
  int far = 0;
  for (int j = 0; j < kEcTaps - 2; ++j) {
    double expected = bench.echo.taps[j + kEcPairMargin] * 256.0;
    if (std::fabs(bench.model().coef(j) - expected) > 0.02 * 1000.0 * 256.0) ++far;
  }
  bench.checks.equal(far, 0, "model coefficients within 2% of the path's peak of the echo path");

  // Every coefficient through the read port under hold, then one pass later.
  bench.snap_hold = true;
  bench.run(2);
  bench.snapshot_all();
  bench.run(3);
  bench.snap_hold = false;
}

// Moves the receive strobe by distance UI in steps of step UI, one step every
// slots slots. Crossing a transmit strobe leaves out a receive strobe (later)
// or a transmit strobe (earlier), so the echo stays continuous in time.
void slide(EcBench& bench, double distance, double step, int slots) {
  double left = distance;
  while (std::fabs(left) > 1e-9 && !bench.failed()) {
    double d = std::max(-step, std::min(step, left));
    left -= d;
    double next = bench.tau + d;
    EcBench::Slot s;
    if (next >= 1.0 - 1e-9) {
      next -= 1.0;
      s.rx = false;
    } else if (next < -1e-9) {
      next += 1.0;
      s.tx = false;
    }
    bench.tau = next;
    bench.slot(s);
    bench.run(slots - 1);
  }
}

// Realign in both directions during adaptation, with the estimate continuous
// across each, a dither across the wrap point, and overruns at both ends.
void ec_realign(EcBench& bench) {
  bench.spacing_low = 23;
  bench.spacing_high = 25;
  bench.echo.continuous(1000.0);
  bench.tau = 0.5;
  bench.reset();
  bench.run(6000, [&](int i) { bench.mode.ec_gear = std::min(2, i / 2000); });
  bench.mode.ec_gear = 1;
  const double step = 1.0 / 64.0;
  double echo_power = 0.0;
  for (double tap : bench.echo.taps) echo_power += tap * tap * 256.0;

  auto realign = [&](bool later) {
    // Settle at the present timing first, so the comparison is not masked by
    // the tracking error of the slide.
    bench.run(1500);
    size_t before = bench.pass_count();
    EcBench::Slot s;
    s.realign = true;
    s.realign_later = later;
    bench.slot(s);
    bench.run(200);
    double power_before = bench.residual_power(before - 200, before);
    double power_after = bench.residual_power(before + 1, before + 201);
    // A realign that moved only the pairing would leave about the whole echo.
    bench.checks.expect(power_after < 2.0 * power_before + echo_power * 1e-5,
                        std::string("estimate continuous across a realign ") + (later ? "later" : "earlier") +
                            ": residual power " + fixed(10 * std::log10(power_after + 1)) + " dB after, " +
                            fixed(10 * std::log10(power_before + 1)) + " dB before");
  };

  // One UI later with a wrap, then back two UI, one realign a UI.
  slide(bench, 0.75, step, 20);
  realign(true);
  bench.checks.equal(bench.model().realign_count(), 1, "realign position after a move later");
  slide(bench, -1.0, step, 20);
  realign(false);
  slide(bench, -1.0, step, 20);
  realign(false);
  bench.checks.equal(bench.model().realign_count(), -1, "realign position after two moves earlier");

  // Dither across the wrap point, four steps either way, with no realign.
  slide(bench, bench.tau - 0.03, step, 20);
  size_t from = bench.pass_count();
  double base = bench.residual_power(from - 200, from);
  for (int i = 0; i < 10; ++i) slide(bench, i % 2 == 0 ? 4.0 / 128 : -4.0 / 128, 1.0 / 128, 10);
  double dither = bench.residual_power(from, bench.pass_count());
  bench.checks.expect(dither < echo_power * 3e-3, "estimate continuous through a dither across the wrap: " +
                                                       fixed(10 * std::log10(dither + 1)) + " dB against " +
                                                       fixed(10 * std::log10(base + 1)) + " dB");

  // Overruns: a whole UI at once with a realign, up to and past each end.
  auto jump = [&](bool later, bool with_realign) {
    EcBench::Slot s;
    if (later) {
      s.rx = false;
    } else {
      s.tx = false;
    }
    s.realign = with_realign;
    s.realign_later = later;
    bench.slot(s);
    bench.run(30);
  };
  uint64_t overruns = bench.overruns();
  for (int i = 0; i < 12 && bench.model().realign_count() < kEcRealignRange; ++i) jump(true, true);
  jump(true, true);
  bench.checks.equal(bench.overruns(), overruns + 1, "one overrun past the upper end");
  jump(false, false);  // undo the timing of the refused move
  for (int i = 0; i < 12 && bench.model().realign_count() > -kEcRealignRange; ++i) jump(false, true);
  jump(false, true);
  bench.checks.equal(bench.overruns(), overruns + 2, "one overrun past the lower end");
  jump(true, false);
  bench.run(200);
}

// The error source switches from the own residual to the DFE error and back,
// with the residual power continuous, at several g exponents and shifts.
void ec_error_source(EcBench& bench) {
  bench.spacing_low = 23;
  bench.spacing_high = 26;
  bench.dfe_errors = true;
  converge(bench, 6000);
  bench.mode.ec_gear = 3;
  double before = bench.residual_power(bench.pass_count() - 200, bench.pass_count());
  bench.mode.ec_err_dfe = 1;
  const int exps[][2] = {{12, 4}, {13, 3}, {10, 6}, {14, 0}, {11, 9}};
  for (const auto& e : exps) {
    bench.g_exp = e[0];
    bench.norm_shift = e[1];
    bench.run(400);
  }
  double during = bench.residual_power(bench.pass_count() - 200, bench.pass_count());
  bench.checks.expect(during < before * 4.0 + 100.0,
                      "residual power continuous on the DFE error: " + fixed(10 * std::log10(during + 1)) +
                          " dB against " + fixed(10 * std::log10(before + 1)) + " dB");
  bench.g_exp = 12;
  bench.norm_shift = 4;
  bench.mode.ec_err_dfe = 0;
  bench.run(400);
  double after = bench.residual_power(bench.pass_count() - 200, bench.pass_count());
  bench.checks.expect(after < before * 4.0 + 100.0, "residual power continuous back on the own residual");
}

// An impulse on the line while adapting on the DFE error: the clip bounds
// the step, large errors are discarded under burst_arm, and the canceller recovers.
void ec_impulse(EcBench& bench) {
  bench.spacing_low = 23;
  bench.spacing_high = 26;
  bench.dfe_errors = true;
  converge(bench, 6000);
  bench.mode.ec_gear = 3;
  bench.mode.ec_err_dfe = 1;
  bench.run(200);
  bench.cfg.ec.err_clip = 3000;
  bench.large_bound = 8000;

  for (int armed = 0; armed < 2; ++armed) {
    bench.mode.burst_arm = armed;
    uint64_t clips = bench.clip_pulses();
    bench.impulse = 200000;
    bench.impulse_left = 4;
    bench.run(300);
    bench.checks.expect(armed || bench.clip_pulses() > clips, "clipped errors pulse o_sat_err_clip");
    double erle = bench.erle(100);
    bench.checks.expect(erle > 40.0, "ERLE after an impulse, burst_arm " + std::to_string(armed) + ": " +
                                         fixed(erle) + " dB");
  }
  bench.cfg.ec.err_clip = 0;
  bench.run(100);
}

// Freeze, snapshot hold, adapt off, enable off, leakage, step boost and the
// clear on the quiet phase.
void ec_controls(EcBench& bench) {
  bench.spacing_low = 40;
  bench.spacing_high = 48;
  bench.snap_reads = true;
  converge(bench, 3000);
  bench.mode.ec_gear = 1;

  bench.freeze = true;
  bench.run(100);
  bench.freeze = false;
  bench.snap_hold = true;
  bench.run(100);
  bench.snap_hold = false;
  bench.mode.ec_adapt = 0;
  bench.run(100);
  bench.mode.ec_adapt = 1;
  bench.mode.ec_enable = 0;
  bench.run(100);
  bench.mode.ec_enable = 1;
  bench.run(100);

  // Leakage at several intervals and shifts
  const int leaks[][2] = {{1, 12}, {4, 10}, {16, 3}, {255, 0}};
  for (const auto& l : leaks) {
    bench.cfg.ec.leak_interval = l[0];
    bench.cfg.ec.leak_shift = l[1];
    bench.run(100);
  }
  bench.cfg.ec.leak_interval = 0;

  // Boost after master steps, one a slot, then as a slave.
  bench.cfg.ec.step_boost_count = 20;
  bench.cfg.ec.step_boost_gear = 0;
  bench.mode.ec_gear = 3;
  for (int master = 1; master >= 0; --master) {
    bench.mode.master = master;
    for (int i = 0; i < 100; ++i) {
      EcBench::Slot s;
      s.step_done = i % 30 == 0;
      bench.slot(s);
    }
  }
  bench.mode.master = 1;

  // Quiet phase clears, and the next pass sets the pairing again.
  bench.mode.phase = kPhaseQuiet;
  bench.run(5);
  bench.checks.expect(!bench.model().paired(), "quiet phase drops the pairing");
  bench.mode.phase = kPhase1;
  bench.run(200);

  // Coefficient saturation: a full-scale sample on the sign of one PAM-4
  // symbol needs a coefficient past the format, and a gear with no shift gets there.
  bench.constellation = kPam4;
  bench.echo.sign_tap = 6;
  bench.cfg.ec.mu_shift[0] = 0;
  bench.mode.ec_gear = 0;
  bench.run(1500);
  bench.checks.expect(bench.coef_sat_pulses() > 0, "coefficient saturation reached and pulsed");
  bench.snap_reads = false;
}

// Reset in mid-pass at several points of the pass, with a receive symbol and
// a transmit symbol in the first cycle after reset.
void ec_reset(EcBench& bench) {
  bench.echo.random(bench.rng(), 2000.0);
  bench.spacing_low = 23;
  bench.spacing_high = 30;
  bench.reset();
  bench.run(300);
  for (int offset : {1, 5, 12, 20, 31, 32}) {
    // Receive strobe, then reset offset clocks later.
    EcBench::Slot s;
    bench.slot(s);
    bench.idle(offset - 1);
    bench.reset(1 + offset % 3);
    EcBench::Pulses first;
    first.rx = true;
    first.rx_sample = 1000;
    first.tx = offset % 2 == 0;
    first.tx_level = 16;
    bench.tick(first);
    bench.idle(30);
    bench.run(300, [&](int i) { gear_schedule(bench, i, 100); });
    bench.checks.note("reset at pass clock " + std::to_string(offset) + ", ERLE " + fixed(bench.erle(50)) + " dB");
  }
}

// Errors exactly at the clip bounds and one past them, on the own residual
// and on the DFE error, then a coefficient stepped exactly onto its lower limit.
void ec_bounds(EcBench& bench) {
  bench.sample_fixed = true;
  bench.spacing_low = 23;
  bench.spacing_high = 25;

  // Own error: the residual is the sample while every coefficient is zero,
  // so each value starts from a reset.
  const int64_t own[][2] = {{65535, 0}, {-65535, 0}, {65536, 1}, {-65536, 1}, {65534, 0}};
  for (const auto& o : own) {
    bench.reset();
    bench.fixed_sample = 0;
    bench.run(40);
    uint64_t clips = bench.clip_pulses();
    bench.fixed_sample = o[0];
    bench.run(1);
    bench.fixed_sample = 0;
    bench.run(40);
    bench.checks.equal(bench.clip_pulses() - clips, static_cast<uint64_t>(o[1]),
                       "clip pulses for an own residual of " + std::to_string(o[0]));
  }

  // DFE error with h = 0, so v = -e, against a bound of 1000
  bench.reset();
  bench.mode.ec_err_dfe = 1;
  bench.dfe_errors = true;
  bench.error_fixed = true;
  bench.fixed_error = 0;
  bench.g_exp = 12;
  bench.norm_shift = 4;
  bench.cfg.ec.err_clip = 1000;
  bench.run(60);
  const int64_t dfe[][2] = {{-1000, 0}, {1000, 0}, {-1001, 1}, {1001, 1}, {-999, 0}};
  for (const auto& d : dfe) {
    uint64_t clips = bench.clip_pulses();
    bench.fixed_error = d[0];
    bench.run(1);
    bench.fixed_error = 0;
    bench.run(40);
    bench.checks.equal(bench.clip_pulses() - clips, static_cast<uint64_t>(d[1]),
                       "clip pulses for a DFE error of " + std::to_string(d[0]));
  }

  // Every regressor +16 and a step of -2^15 with h = 1 and no shift, so each
  // tap falls by 2^15 product LSB a pass and lands exactly on -2^23 after 256 updates.
  bench.reset();
  bench.level_fixed = true;
  bench.cfg.ec.err_clip = 65535;
  bench.cfg.ec.mu_shift[0] = 0;
  bench.mode.ec_gear = 0;
  bench.norm_shift = 3;
  bench.fixed_error = 16384;
  // Runs passes until some tap of the array reads exactly its negative limit with no saturation
  // pulse yet.
  auto lands_on_limit = [&](int passes, int64_t limit, const std::function<int64_t(int)>& tap,
                            const std::function<uint64_t()>& pulses) {
    bool exact = false;
    for (int i = 0; i < passes; ++i) {
      bench.run(1);
      for (int j = 0; j < kEcTaps && !exact; ++j) exact = tap(j) == limit && pulses() == 0;
    }
    return exact;
  };
  bool exact = lands_on_limit(700, -(int64_t{1} << 35), [&](int j) { return bench.model().coef_fine(j); },
                              [&] { return bench.coef_sat_pulses(); });
  bench.checks.expect(exact, "a coefficient reached exactly -2^35 (-2^23 product LSB) before any saturation pulse");
  bench.checks.expect(bench.coef_sat_pulses() > 0, "coefficient saturation pulsed past -2^35");

  // The same step upward saturates a coefficient at 2^35 - 1, which the product rounds up to
  // 2^23. The residuals are compared with the model's at every pass, so a product that wrapped
  // to -2^23 would show there.
  bench.reset();
  bench.fixed_error = -16384;
  uint64_t pulses = bench.coef_sat_pulses();
  bench.run(700);
  bool top = false;
  for (int j = 0; j < kEcTaps; ++j) top = top || bench.model().coef_fine(j) == (int64_t{1} << 35) - 1;
  bench.checks.expect(top, "a coefficient held at 2^35 - 1 (2^23 product LSB after rounding)");
  bench.checks.expect(bench.coef_sat_pulses() > pulses, "coefficient saturation pulsed past 2^35 - 1");
  bench.fixed_error = 16384;

  // The same update learned by the step taps at its own size after one master step, so a
  // step tap lands exactly on -2^31 after 16 updates.
  bench.reset();
  bench.mode.ec_step_en = 1;
  bench.cfg.ec.step_learn_window = 65535;
  bench.cfg.ec.step_learn_shift = 0;
  bench.run(40);
  EcBench::Slot step;
  step.step_done = true;
  step.step_later = true;
  bench.slot(step);
  exact = lands_on_limit(100, -(int64_t{1} << 31), [&](int j) { return bench.model().step_tap(j); },
                         [&] { return bench.step_sat_pulses(); });
  bench.checks.expect(exact, "a step tap reached exactly -2^31 before any saturation pulse");
  bench.checks.expect(bench.step_sat_pulses() > 0, "step tap saturation pulsed past -2^31");
  bench.mode.ec_step_en = 0;
  bench.level_fixed = false;
  bench.sample_fixed = false;
  bench.error_fixed = false;
}

// Drives the unit from the echo at moving phases, one clock at a time, with master steps and
// realigns placed in their step_done cycles.
class PhaseRun {
 public:
  PhaseRun(EcBench& bench, PhaseEcho& echo) : bench_(bench), echo_(echo) {}

  double far_rms = 0.0;    // far-end signal at the residual, line LSB
  double noise_rms = 0.0;  // noise that the DFE error carries, line LSB

  void start() {
    bench_.reset();
    base_ = static_cast<int64_t>(bench_.cycle()) + 4;
    echo_.start(bench_.options().seed, 0.5);
    next_tx_ = next_rx_ = 0;
    clean_.clear();
    events_.clear();
  }

  void run(int symbols, const std::function<void(int)>& each = nullptr) {
    int64_t stop = next_rx_ + symbols;
    while (next_rx_ < stop && !bench_.failed()) {
      int64_t c = static_cast<int64_t>(bench_.cycle()) - base_;
      EcBench::Pulses p;
      if (c == echo_.tx_cycle(next_tx_)) {
        p.tx = true;
        p.tx_level = bit_(rng_) ? 16 : -16;
        echo_.transmit(p.tx_level);
        ++next_tx_;
      }
      if (c == echo_.rx_cycle(next_rx_)) {
        if (each) each(static_cast<int>(next_rx_));
        double clean = 0.0;
        p.rx = true;
        p.rx_sample = echo_.receive(next_rx_, clean);
        clean_.push_back(clean);
        if (far_rms > 0.0) {
          // PAM-4 far-end symbols, already equalized, and the slicer noise
          static constexpr int kPam4[4] = {-3, -1, 1, 3};
          int64_t far = std::llround(kPam4[level_(rng_)] / std::sqrt(5.0) * far_rms);
          int64_t noise = std::llround(normal_(rng_) * noise_rms);
          bench_.far_end.resize(static_cast<size_t>(next_rx_), 0);
          bench_.far_noise.resize(static_cast<size_t>(next_rx_), 0);
          bench_.far_end.push_back(far);
          bench_.far_noise.push_back(noise);
          p.rx_sample += far + noise;
        }
        ++next_rx_;
      }
      auto event = events_.find(c);
      if (event != events_.end()) {
        p.step_done = true;
        p.step_later = event->second.later;
        p.realign = event->second.realign;
        p.realign_later = event->second.later;
      }
      bench_.tick(p);
    }
  }

  // A master step three clocks from now, with a realign pulse beside it when asked; returns
  // the number of passes before it.
  size_t step(bool later, bool realign = false) {
    int64_t c = static_cast<int64_t>(bench_.cycle()) - base_ + 3;
    c = echo_.add_step(c, later ? 1 : -1);
    events_[c] = {later, realign};
    return bench_.pass_count();
  }

  double echo_power(size_t from, size_t to) const {
    double power = 0.0;
    for (size_t i = from; i < to; ++i) power += clean_[i] * clean_[i];
    return power / static_cast<double>(std::max<size_t>(1, to - from));
  }
  double erle(size_t from, size_t to) const {
    return 10.0 * std::log10(echo_power(from, to) / std::max(bench_.residual_power(from, to), 1e-9));
  }

 private:
  struct Event {
    bool later;
    bool realign;
  };
  EcBench& bench_;
  PhaseEcho& echo_;
  std::uniform_int_distribution<int> level_{0, 3};
  std::normal_distribution<double> normal_{0.0, 1.0};
  int64_t base_ = 0;
  int64_t next_tx_ = 0;
  int64_t next_rx_ = 0;
  std::vector<double> clean_;
  std::map<int64_t, Event> events_;
  std::mt19937_64 rng_{7};
  std::bernoulli_distribution bit_{0.5};
};

// The loop model's loop 1 echo at 4 MBd, or a failed check if the +channel folder lacks it.
bool load_loop1_echo(EcBench& bench, PhaseEcho& echo) {
  std::string error;
  if (!bench.options().channel.empty() && echo.load(bench.options().channel + "/loop1_rate0_echo.f64", error))
    return true;
  bench.checks.expect(false, "loop model echo pulse: " + (error.empty() ? "no +channel folder" : error));
  return false;
}

// Step taps on the loop model's echo at moving phases: converge, learn by the master's dither,
// then single steps both ways, a step with a realign and a step after a long quiet spell. Every
// step after the dither must leave the residual within 3 dB of its level before the step, with
// the echo return loss enhancement at the target. The burst case takes the two steps after the
// dither in a burst freeze and in a snapshot hold instead, and the learning-burst case puts an
// impulse into the learning window of a last dither step, with no freeze, and lets the coefficients
// recover before the single steps.
enum class StepTapVariant { kPlain, kBurst, kLearningBurst };

void step_tap_case(EcBench& bench, StepTapVariant variant) {
  const bool burst = variant == StepTapVariant::kBurst;
  PhaseEcho echo;
  if (!load_loop1_echo(bench, echo)) return;
  const int window = kStepLearnWindow;
  // Gear 3 at shift 7, because the reset shift of 8 rounds this echo's residual errors to no
  // step at all near 49 dB.
  bench.cfg.ec.mu_shift = {6, 7, 8, 7};
  bench.cfg.ec.leak_shift = 16;
  bench.cfg.ec.leak_interval = 64;
  bench.cfg.ec.err_clip = 32768;
  bench.cfg.ec.step_boost_count = 255;
  bench.cfg.ec.step_boost_gear = 1;
  bench.cfg.ec.step_learn_window = window;
  bench.cfg.ec.step_learn_shift = kStepLearnShift;
  bench.cfg.ec.step_leak_shift = 16;
  bench.cfg.ec.step_leak_interval = 0;
  bench.mode.phase = kPhase3a;

  PhaseRun run(bench, echo);
  run.start();
  const int converge_symbols = 24000;
  run.run(converge_symbols, [&](int i) {
    bench.mode.ec_gear = std::min(3, i / (converge_symbols / 6));
    if (i > 0 && i % 2000 == 0)
      std::printf("pass %d, gear %d, ERLE %.1f dB\n", i, bench.mode.ec_gear, run.erle(i - 1000, i));
  });
  size_t now = bench.pass_count();
  double converged = run.erle(now - 2000, now);
  bench.checks.expect(converged >= kErleTarget, "ERLE after convergence " + fixed(converged) + " dB");

  // Measures the residual over the window after a step against the window before it.
  auto measure = [&](const std::string& what, size_t at, bool checked) {
    run.run(window);
    size_t end = bench.pass_count();
    double before = bench.residual_power(at - window, at);
    double after = bench.residual_power(at, end);
    double rise = 10.0 * std::log10(std::max(after, 1e-9) / std::max(before, 1e-9));
    double erle = run.erle(at, end);
    std::string figures = what + ": residual " + fixed(rise) + " dB against the window before, ERLE " +
                          fixed(erle) + " dB, phase " + std::to_string(echo.phase());
    bench.checks.note(figures);
    if (checked) {
      bench.checks.expect(rise <= 3.0, what + ": residual within 3 dB of the window before");
      bench.checks.expect(erle >= kErleTarget, what + ": ERLE at the target");
    }
  };

  // The same figures over a window without a step, for scale
  measure("no step", bench.pass_count(), false);

  // Dither, first step up, ending where it started
  bench.mode.ec_step_en = 1;
  for (int i = 0; i < kDitherSteps; ++i) {
    size_t at = run.step(i % 2 == 0);
    measure("dither step " + std::to_string(i + 1), at, false);
  }

  // An impulse of 100 symbols at the echo's own RMS, 1,000 symbols into the learning window of one
  // more dither step. The far-end level is set just above zero so that the run adds the noise.
  if (variant == StepTapVariant::kLearningBurst) {
    run.step(true);
    run.run(1000);
    size_t now = bench.pass_count();
    run.far_rms = 1e-9;
    run.noise_rms = std::sqrt(run.echo_power(now - 1000, now));
    run.run(100);
    run.far_rms = 0.0;
    run.noise_rms = 0.0;
    run.run(window - 1100);
    bench.checks.note("dither step with an impulse in its learning window: ERLE " +
                      fixed(run.erle(bench.pass_count() - 1000, bench.pass_count())) + " dB at its end, phase " +
                      std::to_string(echo.phase()));

    // The coefficients recover from the impulse first, so that the steps below show the step taps.
    run.run(20000);
    bench.checks.note("20,000 step-free symbols later: ERLE " +
                      fixed(run.erle(bench.pass_count() - 1000, bench.pass_count())) + " dB");
  }

  // A holding pass still compensates, and a snapshot hold defers the compensation to the first pass
  // after it, so neither step may leave the residual higher than the steps in the clear.
  if (burst) {
    bench.freeze = true;
    size_t at = run.step(true);
    measure("step later in a burst freeze", at, false);
    bench.checks.expect(bench.residual_power(at, at + window) <=
                            2.0 * bench.residual_power(at - window, at),
                        "step later in a burst freeze: residual within 3 dB of the window before");
    bench.freeze = false;
    run.run(window);

    const size_t compensated = bench.compensations();
    bench.snap_hold = true;
    at = run.step(false);
    run.run(64);
    bench.checks.expect(bench.compensations() == compensated, "no compensating pass in a snapshot hold");
    bench.snap_hold = false;
    measure("step earlier in a snapshot hold, 64 symbols", at, false);
    bench.checks.expect(bench.compensations() > compensated, "the held step compensated after the hold");
    bench.checks.expect(bench.residual_power(at + 80, at + window) <=
                            2.0 * bench.residual_power(at - window, at),
                        "step earlier after the hold: residual within 3 dB of the window before");
    return;
  }

  // Single steps both ways
  const bool singles[] = {true, true, false, false, false, true};
  for (bool later : singles) {
    size_t at = run.step(later);
    measure(std::string("single step ") + (later ? "later" : "earlier"), at, true);
  }

  // Steps that carry a realign, as the step completing a UI does
  size_t at = run.step(true, true);
  measure("step later with a realign", at, true);
  bench.checks.equal(bench.model().realign_count(), 1, "realign position after the step later");
  at = run.step(false, true);
  measure("step earlier with a realign", at, true);
  bench.checks.equal(bench.model().realign_count(), 0, "realign position after the step earlier");

  // A long step-free spell with the coefficient leakage running
  run.run(40000);
  at = run.step(true);
  measure("step after 40,000 step-free symbols", at, true);

  bench.checks.expect(bench.compensations() > 0, "compensating passes seen");
  bench.checks.expect(bench.learned_passes() > 0, "learning passes seen");
  bench.snap_hold = true;
  bench.idle(kEcResLatency);
  bench.snapshot_all();
  bench.snap_hold = false;
}

void ec_step_taps(EcBench& bench) { step_tap_case(bench, StepTapVariant::kPlain); }
void ec_step_burst(EcBench& bench) { step_tap_case(bench, StepTapVariant::kBurst); }
void ec_step_learn_burst(EcBench& bench) { step_tap_case(bench, StepTapVariant::kLearningBurst); }

// Register reset values of the canceller, a DFE error scale of 2^-4 and phase 1.
void full_duplex_settings(EcBench& bench) {
  bench.cfg.ec.mu_shift = kMuShiftReset;
  bench.cfg.ec.leak_shift = 18;
  bench.cfg.ec.leak_interval = 255;
  bench.cfg.ec.err_clip = 32768;
  bench.cfg.ec.step_boost_count = 0;
  bench.cfg.ec.step_boost_gear = 1;
  bench.cfg.ec.step_learn_window = kStepLearnWindowReset;
  bench.cfg.ec.step_learn_shift = kStepLearnShiftReset;
  bench.cfg.ec.step_learn_hold = kStepLearnHoldReset;
  bench.cfg.ec.step_leak_shift = 16;
  bench.cfg.ec.step_leak_interval = 0;
  bench.cfg.ec.settle_max = kSettleMax;
  bench.cfg.ec.settle_time = kSettleTimeReset;
  bench.g_exp = 12;
  bench.norm_shift = 4;
  bench.large_bound = 32767;
  bench.mode.phase = kPhase1;
}

// Full duplex on the loop model's echo at the register reset values. The canceller converges
// on its own residual, the far-end signal and the reference noise of loop 1 join in phase 3A,
// and the dither stage runs as the sequencer runs it: the DFE error at gear 3 for the learning
// hold, then the dither steps. Data mode follows: settling, single steps, steps with a realign
// and a step after a long step-free spell. The echo return loss enhancement must be at the
// target at the end of the settling and over every window after a step.
void ec_data_mode(EcBench& bench) {
  PhaseEcho echo;
  if (!load_loop1_echo(bench, echo)) return;
  const int window = kStepErleWindow;
  full_duplex_settings(bench);

  // Own residual alone, gears at the sequencer's default times
  PhaseRun run(bench, echo);
  run.start();
  auto gear_at = [](int symbols) { return symbols < 4000 ? 0 : symbols < 12000 ? 1 : symbols < 32000 ? 2 : 3; };
  const int own_symbols = 40000;
  run.run(own_symbols, [&](int i) { bench.mode.ec_gear = gear_at(i); });
  size_t now = bench.pass_count();
  double echo_rms = std::sqrt(run.echo_power(now - 4000, now));
  bench.checks.note("own residual alone: ERLE " + fixed(run.erle(now - 4000, now)) + " dB, echo " +
                    fixed(echo_rms) + " line LSB RMS");

  // Phase 3A: the far end joins on the own residual at gear 2
  run.far_rms = echo_rms * std::pow(10.0, kFarOverEchoDb / 20.0);
  run.noise_rms = std::sqrt(kCursorShare) * run.far_rms * std::pow(10.0, -kReferenceSnrDb / 20.0);
  bench.mode.phase = kPhase3a;
  bench.mode.ec_gear = 2;
  run.run(kP3aTimeReset);

  // Dither stage: the lead on the DFE error, then the steps
  bench.mode.ec_err_dfe = 1;
  bench.mode.ec_gear = 3;
  bench.mode.ec_step_en = 1;
  bench.dfe_errors = true;
  run.run(kStepLearnHoldReset << kEcLearnHoldUnit);
  for (int i = 0; i < kDitherStepsReset; ++i) {
    run.step(i % 2 == 0);
    run.run(kDitherIntervalReset);
  }
  now = bench.pass_count();
  bench.checks.note("after the dither: ERLE " + fixed(run.erle(now - window, now)) + " dB");

  // Data mode on the DFE error
  bench.mode.phase = kPhase4;
  bench.mode.burst_arm = 1;
  const int settle_symbols = 64000;
  int entry = static_cast<int>(bench.pass_count());
  run.run(settle_symbols, [&](int i) {
    if (i > entry && (i - entry) % 16000 == 0)
      bench.checks.note("DFE error, " + std::to_string(i - entry) + " symbols: ERLE " + fixed(run.erle(i - 4000, i)) +
                        " dB");
  });
  now = bench.pass_count();
  double settled = run.erle(now - window, now);
  bench.checks.note("DFE error at the reference noise: ERLE " + fixed(settled) + " dB");
  // A missed target must not stop the run, so the targets are checked at the end.
  std::vector<std::pair<std::string, bool>> targets;
  targets.push_back({"DFE error at the reference noise: ERLE " + fixed(settled) + " dB, at least 50 dB",
                     settled >= kErleTarget});

  // Each window after a step against the window before it
  auto measure = [&](const std::string& what, size_t at) {
    run.run(window);
    size_t end = bench.pass_count();
    double before = bench.residual_power(at - window, at);
    double after = bench.residual_power(at, end);
    double rise = 10.0 * std::log10(std::max(after, 1e-9) / std::max(before, 1e-9));
    double erle = run.erle(at, end);
    bench.checks.note(what + ": residual echo " + fixed(rise) + " dB against the window before, ERLE " + fixed(erle) +
                      " dB, phase " + std::to_string(echo.phase()));
    targets.push_back({what + " to phase " + std::to_string(echo.phase()) + ": ERLE " + fixed(erle) +
                           " dB, at least 50 dB",
                       erle >= kErleTarget});
  };
  const bool singles[] = {true, true, false, false};
  for (bool later : singles) {
    size_t at = run.step(later);
    measure(std::string("single step ") + (later ? "later" : "earlier"), at);
  }
  size_t at = run.step(true, true);
  measure("step later with a realign", at);
  at = run.step(false, true);
  measure("step earlier with a realign", at);
  run.run(20000);
  at = run.step(true);
  measure("step after 20,000 step-free symbols", at);
  bench.checks.expect(bench.compensations() > 0, "compensating passes seen");
  bench.checks.expect(bench.learned_passes() > 0, "learning passes seen");
  for (const auto& target : targets) bench.checks.expect(target.second, target.first);
}

// Step taps against the true change of the echo per master step, which a least squares fit of
// the loop model's echo at two neighbouring phases gives. The canceller converges on its own
// residual and then meets the dither stage as the sequencer runs it: the far end joins on the
// own residual at gear 2, the canceller switches to the DFE error at gear 3 for the learning
// hold, and the dither steps follow. The learned set must lie within kStepTapErrorDb of the true
// change, which is what 50 dB after a compensated step needs.
void ec_step_truth(EcBench& bench) {
  PhaseEcho echo;
  if (!load_loop1_echo(bench, echo)) return;
  int64_t offset = 0, offset_next = 0;
  std::vector<double> response = fit_response(echo, 0, offset);
  std::vector<double> next = fit_response(echo, 1, offset_next);
  bench.checks.equal(offset_next, offset, "pairing offset of the fits at both phases");

  const int dither_interval = kDitherIntervalReset;
  std::vector<std::pair<std::string, bool>> targets;
  {
    full_duplex_settings(bench);
    bench.mode.ec_step_en = 0;
    bench.mode.ec_err_dfe = 0;
    bench.dfe_errors = false;

    // Own residual alone
    PhaseRun run(bench, echo);
    run.start();
    auto gear_at = [](int symbols) { return symbols < 4000 ? 0 : symbols < 12000 ? 1 : symbols < 32000 ? 2 : 3; };
    run.run(40000, [&](int i) { bench.mode.ec_gear = gear_at(i); });
    size_t now = bench.pass_count();

    // The fit and the unit count their pairing from different starts, so the fit's taps are moved
    // to where they best match the converged coefficients.
    int64_t shift = 0;
    double best = -1.0;
    for (int64_t trial = -8; trial <= 8; ++trial) {
      double distance = 0.0;
      for (int j = 0; j < kEcTaps; ++j) {
        int64_t from = j + trial;
        double fitted = from >= 0 && from < kEcTaps ? response[from] : 0.0;
        double coefficient = static_cast<double>(bench.model().coef(j));
        distance += (coefficient - fitted) * (coefficient - fitted);
      }
      if (best < 0.0 || distance < best) {
        best = distance;
        shift = trial;
      }
    }
    bench.checks.note("fit moved by " + std::to_string(shift) + " taps onto the unit's pairing");
    std::vector<double> aligned(kEcTaps, 0.0), change(kEcTaps, 0.0);
    for (int j = 0; j < kEcTaps; ++j) {
      int64_t from = j + shift;
      if (from < 0 || from >= kEcTaps) continue;
      aligned[j] = response[from];
      change[j] = next[from] - response[from];
    }
    double echo_rms = std::sqrt(run.echo_power(now - 4000, now));

    // Phase 3A: the far end joins on the own residual at gear 2
    run.far_rms = echo_rms * std::pow(10.0, kFarOverEchoDb / 20.0);
    run.noise_rms = std::sqrt(kCursorShare) * run.far_rms * std::pow(10.0, -kReferenceSnrDb / 20.0);
    bench.mode.phase = kPhase3a;
    bench.mode.ec_gear = 2;
    run.run(kP3aTimeReset);
    now = bench.pass_count();
    bench.checks.note("own residual with the far end at gear 2: ERLE " + fixed(run.erle(now - 4000, now)) + " dB");

    // Dither stage: the lead on the DFE error at gear 3, then the steps
    bench.mode.ec_err_dfe = 1;
    bench.mode.ec_gear = 3;
    bench.mode.ec_step_en = 1;
    bench.dfe_errors = true;
    const std::string order = "as the sequencer runs it";
    uint64_t learned = bench.learned_passes();
    run.run(bench.cfg.ec.step_learn_hold << kEcLearnHoldUnit);
    now = bench.pass_count();
    bench.checks.note("DFE error at gear 3 before the dither: ERLE " + fixed(run.erle(now - 4000, now)) + " dB");
    targets.push_back({"no learning in the lead", bench.learned_passes() == learned});
    StepTapFit fit;
    for (int i = 0; i < kDitherStepsReset; ++i) {
      run.step(i % 2 == 0);
      run.run(dither_interval);
      fit = compare_step_taps(bench.model(), aligned, change);
      char projection[32];
      std::snprintf(projection, sizeof(projection), "%.2f", fit.projection);
      bench.checks.note("dither " + order + ", step " + std::to_string(i + 1) + ": projection on the true change " +
                        projection + ", error " + fixed(fit.error_db) + " dB of the true change (" +
                        fixed(fit.truth_db) + " dB of the echo response)");
    }
    targets.push_back({"step taps of the dither " + order + " within " + fixed(kStepTapErrorDb) +
                           " dB of the true change",
                       fit.error_db <= kStepTapErrorDb});
    targets.push_back({"learning passes seen in the dither " + order, bench.learned_passes() > learned});
    bench.mode.ec_step_en = 0;
    bench.mode.ec_err_dfe = 0;
    bench.dfe_errors = false;
    run.far_rms = 0.0;
    run.noise_rms = 0.0;
  }
  for (const auto& target : targets) bench.checks.expect(target.second, target.first);
}

// Random valid timing, modes, controls and realigns over a long run.
void ec_random(EcBench& bench) {
  bench.echo.random(bench.rng(), 2500.0);
  bench.dfe_errors = true;
  bench.reset();
  std::mt19937_64& rng = bench.rng();
  bool pending = false;  // a realign waits for the next pass
  for (int block = 0; block < 60; ++block) {
    std::uniform_int_distribution<int> pick(0, 99);
    bench.spacing_low = std::uniform_int_distribution<int>(23, 26)(rng);
    bench.spacing_high = bench.spacing_low + std::uniform_int_distribution<int>(0, 30)(rng);
    bench.constellation = pick(rng) < 70 ? kPam2 : std::uniform_int_distribution<int>(1, 4)(rng);
    bench.mode.ec_gear = std::uniform_int_distribution<int>(0, 3)(rng);
    bench.mode.ec_err_dfe = pick(rng) < 40;
    bench.mode.ec_adapt = pick(rng) < 90;
    bench.mode.ec_enable = pick(rng) < 95;
    bench.mode.burst_arm = pick(rng) < 50;
    bench.mode.master = pick(rng) < 70;
    bench.cfg.ec.leak_interval = pick(rng) < 30 ? std::uniform_int_distribution<int>(1, 40)(rng) : 0;
    bench.cfg.ec.leak_shift = std::uniform_int_distribution<int>(8, 20)(rng);
    bench.cfg.ec.err_clip = pick(rng) < 30 ? std::uniform_int_distribution<int>(0, 65535)(rng) : 65535;
    bench.cfg.ec.step_boost_count = std::uniform_int_distribution<int>(0, 30)(rng);
    bench.cfg.ec.step_boost_gear = std::uniform_int_distribution<int>(0, 3)(rng);
    bench.mode.ec_step_en = pick(rng) < 60;
    bench.cfg.ec.step_learn_window = pick(rng) < 10 ? 0 : std::uniform_int_distribution<int>(1, 400)(rng);
    bench.cfg.ec.step_learn_hold = pick(rng) < 70 ? 0 : std::uniform_int_distribution<int>(1, 2)(rng);
    bench.cfg.ec.step_learn_shift =
        pick(rng) < 80 ? std::uniform_int_distribution<int>(0, 8)(rng) : std::uniform_int_distribution<int>(9, 31)(rng);
    bench.cfg.ec.step_leak_interval = pick(rng) < 30 ? std::uniform_int_distribution<int>(1, 40)(rng) : 0;
    bench.cfg.ec.step_leak_shift = std::uniform_int_distribution<int>(0, 20)(rng);
    bench.snap_reads = pick(rng) < 50;
    bench.g_exp = std::uniform_int_distribution<int>(8, 15)(rng);
    bench.norm_shift = std::uniform_int_distribution<int>(0, 8)(rng);
    bench.mode.phase = pick(rng) < 5 ? kPhaseQuiet : std::uniform_int_distribution<int>(1, 5)(rng);
    for (int i = 0; i < 150; ++i) {
      EcBench::Slot s;
      bench.freeze = pick(rng) < 5;
      bench.snap_hold = pick(rng) < 3;
      s.step_done = pick(rng) < 4;
      s.step_later = pick(rng) < 50;
      // Timing moves that keep tap 0 within a symbol of its pairing margin
      int64_t margin = bench.margin();
      int position = bench.model().realign_count();
      int move = pending ? 99 : pick(rng);
      if (move < 2) {
        bool later = move == 0;
        bool in_range = later ? position < kEcRealignRange : position > -kEcRealignRange;
        if (in_range && later) s.rx = false;
        if (in_range && !later) s.tx = false;
        s.realign = true;
        s.realign_later = later;
      } else if (move == 2 && margin <= kEcPairMargin) {
        s.rx = false;
      } else if (move == 3 && margin >= kEcPairMargin) {
        s.tx = false;
      } else if (move == 4 && margin >= kEcPairMargin && position < kEcRealignRange) {
        s.realign = true;
        s.realign_later = true;
      } else if (move == 5 && margin <= kEcPairMargin && position > -kEcRealignRange) {
        s.realign = true;
        s.realign_later = false;
      }
      pending = s.realign && !s.rx;
      bench.slot(s);
    }
    if (pick(rng) < 8) bench.reset();
  }
  bench.freeze = false;
  bench.snap_hold = false;
  bench.snap_reads = false;
  bench.checks.expect(bench.compensations() > 0, "compensating passes seen");
  bench.checks.expect(bench.learned_passes() > 0, "learning passes seen");

  // Every coefficient and step tap through the read port under hold.
  bench.snap_hold = true;
  bench.idle(kEcResLatency);
  bench.snapshot_all();
  bench.snap_hold = false;
  bool step_taps_set = false;
  for (int j = 0; j < kEcTaps; ++j) step_taps_set = step_taps_set || bench.model().step_tap(j) != 0;
  bench.checks.expect(step_taps_set, "step taps learned a nonzero value");
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    std::string value;
    if (plusarg(argv[i], "test", value)) options.test = value;
    if (plusarg(argv[i], "package", value)) options.package = value;
    if (plusarg(argv[i], "seed", value)) options.seed = std::stoull(value);
    if (plusarg(argv[i], "max_cycles", value)) options.max_cycles = std::stoull(value);
    if (plusarg(argv[i], "channel", value)) options.channel = value;
  }

  std::map<std::string, std::function<void(EcBench&)>> tests = {
      {"ec_rates", ec_rates},       {"ec_spacing", ec_spacing}, {"ec_converge", ec_converge},
      {"ec_realign", ec_realign},   {"ec_error_source", ec_error_source},
      {"ec_impulse", ec_impulse},   {"ec_controls", ec_controls}, {"ec_reset", ec_reset},
      {"ec_random", ec_random},     {"ec_bounds", ec_bounds},   {"ec_step_taps", ec_step_taps},
      {"ec_data_mode", ec_data_mode}, {"ec_step_truth", ec_step_truth}, {"ec_step_burst", ec_step_burst},
      {"ec_step_learn_burst", ec_step_learn_burst},
  };
  auto found = tests.find(options.test);
  if (found == tests.end()) {
    std::printf("FAIL: unknown test %s\n", options.test.c_str());
    return 2;
  }

  std::unique_ptr<EcBench> bench;
  try {
    bench = std::make_unique<EcBench>(options, argc, argv);
    std::printf("test %s, seed %llu\n", options.test.c_str(), (unsigned long long)options.seed);
    found->second(*bench);
    bench->finish();
  } catch (const std::exception& error) {
    std::printf("FAIL: %s\n", error.what());
    return 1;
  }

  std::printf("result: %llu cycles, %llu passes, %llu residuals compared, %llu differ, %llu coefficient reads\n",
              (unsigned long long)bench->cycle(), (unsigned long long)bench->passes(),
              (unsigned long long)bench->residuals_compared(), (unsigned long long)bench->residual_mismatches(),
              (unsigned long long)bench->snaps_compared());
  if (bench->failed() || bench->checks.count == 0) {
    std::printf("FAIL: %d of %d checks failed\n", bench->checks.failed, bench->checks.count);
    return 1;
  }
  std::printf("PASS: %d checks\n", bench->checks.count);
  return 0;
}
