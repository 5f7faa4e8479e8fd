// One gdf_top against a closed-loop model far end, replayed in lockstep by a twin model.
#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include <fcntl.h>
#include <sys/stat.h>
#include <sys/wait.h>
#include <unistd.h>

#include "Vgdf_top.h"
#include "Vgdf_top___024root.h"
#include "afe_model.h"
#include "gdf_regs.h"
#include "gdf_tlm_check.h"
#include "gdf_tlm_instance.h"
#include "link_channel.h"
#include "plusargs.h"
#include "replay_regs.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using linkbench::NoiseSettings;
using linkbench::Pulse;

namespace replay {

constexpr int kResetCycles = 16;
constexpr int kSoftResetCycles = 4;
constexpr uint32_t kSnapWords = GDF_SNAP_COUNT;
constexpr uint32_t kSnapEcWords = GDF_SNAP_FFE_BASE;

// APB MASTER, with the register shadow of the twin model
struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  std::function<void(uint32_t)> done;
};

// OPTIONS
struct Options {
  std::string test = "replay_master";
  std::string channel_dir;
  std::string loop = "loop1";
  std::string package;  // package source, for the layout of the mode vector
  uint64_t seed = 1;
  uint64_t max_cycles = 0;
  uint64_t max_symbols = 0;      // received symbols, 0 for cold start to data mode
  uint64_t data_symbols = 3000;  // after data mode
  uint64_t snapshot_symbols = 8192;
  uint64_t trace_symbols = 10000;
  int data_const = -1;  // data constellation code at both ends, the reset value when negative
  uint64_t status_from = 0;  // received symbol from which STATUS and MSE are read back-to-back, 0 for never
  bool crossed = false;      // the far-end path negated at both ends, as on a crossed pair
  uint64_t impulse_at = 0;       // data decisions before one burst at the design's input, 0 for none
  uint64_t impulse_lengths = 10;  // the burst's length in noise-model burst lengths
  uint64_t level_step_at = 0;    // data decisions before the far-end level at the design steps 3 dB up, 0 for none
  uint64_t level_step_symbols = 20000;  // data decisions until the level returns
  int rate = 0;              // rate step at both ends, applied before training
  uint32_t timers = 1;       // activation timers at their reset values over this, as the link tests do
  std::string out_dir;  // folder of the forked slave run's log, coverage and exit code
  bool fork_slave = false;
};

// BENCH
class Replay {
 public:
  Replay(const Options& options, int argc, char** argv);
  ~Replay() { top_->final(); }
  int run();
  void finish_slave(int code);

 private:
  Options options_;
  VerilatedContext context_;
  std::unique_ptr<Vgdf_top> top_;
  std::unique_ptr<FrontEnd> afe_[2];  // 0 the design, 1 the far end
  Pulse far_pulses_[8], echo_pulses_[8];
  const Pulse& pulse(int rate, bool echo);
  void follow_rate(int index, int rate);
  double reach(int index);
  bool master_ = true;
  std::unique_ptr<gdf_tlm::Package> package_;
  int mode_width_ = 0;

  // design end and its twin
  gdf_tlm::InstanceModel twin_{true};
  gdf_tlm::InstanceIn twin_in_;
  gdf_tlm::StreamOut twin_stream_;  // receive port for the coming cycle
  RegShadow shadow_;
  std::deque<ApbOp> apb_;
  enum class ApbState { kIdle, kSetup, kAccess } apb_state_ = ApbState::kIdle;
  bool apb_first_access_ = false;
  int reset_left_ = kResetCycles;
  int soft_left_ = 0;
  std::mt19937_64 random_;
  bool tx_has_beat_ = false;
  uint8_t tx_beat_ = 0;

  // far end
  gdf_tlm::InstanceModel far_{true};
  gdf_tlm::InstanceIn far_in_;
  int far_reset_left_ = kResetCycles;
  std::mt19937_64 far_random_;
  bool far_has_beat_ = false;

  // snapshot
  enum class Snap { kIdle, kRequested, kPolling, kReading } snap_ = Snap::kIdle;
  std::vector<uint32_t> snap_expected_;
  bool snap_expected_valid_ = false;
  uint64_t snap_next_ = 0;
  uint64_t snapshots_ = 0;
  uint64_t final_snapshot_ = 0;
  bool reset_test_ = false;     // a soft reset and then a hard reset in traffic
  uint64_t soft_reset_symbol_ = 0, hard_reset_symbol_ = 0;
  bool retrain_ = false;       // a software retrain once data mode is done, then data mode again
  bool retrain_sent_ = false;
  uint64_t data_mode_exits_ = 0;
  bool data_mode_ = false;  // count at which the run ends, 0 before data mode is done
  pid_t slave_pid_ = -1;
  bool forked_ = false;
  std::string coverage_file_;

  // progress and checks
  uint64_t checks_ = 0;
  uint64_t symbols_ = 0;  // received symbols of the twin
  uint64_t decisions_ = 0;
  int last_dec_idx_ = -1;
  uint64_t data_symbols_ = 0;
  uint64_t phase_steps_ = 0;
  uint64_t dac_words_ = 0;
  uint64_t rx_beats_ = 0;
  uint64_t suspect_beats_ = 0;
  int64_t last_g_ = 0;
  int last_snr_ = 0;  // monitor SNR, quarter dB
  int64_t link_up_symbol_ = -1;
  uint64_t data_decisions_ = 0;  // over every data-mode session
  uint64_t burst_length_ = 0;    // ADC samples
  bool burst_sent_ = false;
  double far_gain_ = 1.0;  // far-end path at the design's input
  int level_stage_ = 0;    // 0 before the step, 1 raised, 2 back
  int last_phase_ = -1;
  bool last_req_ = false;
  bool last_design_req_ = false;
  std::string failure_;
  std::deque<std::string> history_;  // recent model events, printed with a failure
  std::deque<gdf_tlm::MonOut> monitor_history_;  // the twin's monitor over the last cycles
  uint64_t status_reads_ = 0;
  bool model_far_ready_ = false;  // the twin's sequencer counts the far end as ready
  int far_pattern_ = -1;          // pattern the far end sends

  void note(const std::string& event);
  double received(int index, double t);
  void edge_design();
  void edge_far();
  void compare_cycle(const gdf_tlm::InstanceOut& out);
  void compare_symbols(const gdf_tlm::InstanceOut& out);
  void apb_drive();
  void schedule_snapshot();
  void read_status();
  void record_coefficients();
  template <typename T>
  void expect(const char* what, T seen, T expected);
  void fail(const std::string& message);
  bool failed() const { return !failure_.empty(); }
  void fork_slave();
};

Replay::Replay(const Options& options, int argc, char** argv) : options_(options) {
  context_.fatalOnError(false);
  context_.commandArgs(argc, argv);
  top_.reset(new Vgdf_top{&context_, "dut"});
  master_ = options.test.rfind("replay_master", 0) == 0;
  retrain_ = options.test == "replay_retrain";
  reset_test_ = options.test == "replay_reset";
  if (reset_test_) {
    soft_reset_symbol_ = 30000;
    hard_reset_symbol_ = 45000;
  }
  random_.seed(options.seed * 7 + 1);
  far_random_.seed(options.seed * 7 + 2);
  snap_next_ = options.snapshot_symbols;

  try {
    package_.reset(new gdf_tlm::Package(options.package));
    mode_width_ = package_->width("mode_t");
  } catch (const std::exception& e) {
    fail(std::string("package: ") + e.what());
  }
  std::string error;
  pulse(0, false);
  pulse(0, true);
  NoiseSettings noise;
  // The burst model is loaded without its schedule, so it draws nothing before the one burst.
  if (!linkbench::load_noise(options.channel_dir, 0, true, true, options.impulse_at > 0, noise, error))
    fail("noise model: " + error);
  burst_length_ = noise.burst_length * options.impulse_lengths;
  noise.burst_starts.clear();
  afe_[0].reset(new FrontEnd(master_ ? 20.0 : -30.0, 0.0, options.seed * 2 + 1, options.seed * 7919, noise));
  afe_[1].reset(
      new FrontEnd(master_ ? -30.0 : 20.0, 0.37 / kClockHz, options.seed * 2 + 2, options.seed * 7919 + 104729, noise));

  // Both ends start from the reset defaults and set only their role, and the data constellation
  // where +const gives one, which an apply makes active before training.
  uint32_t common = GDF_CFG_COMMON_RESET;
  common = (common & ~GDF_CFG_COMMON_MASTER_MASK) | ((master_ ? 1u : 0u) << GDF_CFG_COMMON_MASTER_SHIFT);
  uint32_t far_common = (GDF_CFG_COMMON_RESET & ~GDF_CFG_COMMON_MASTER_MASK) |
                        ((master_ ? 0u : 1u) << GDF_CFG_COMMON_MASTER_SHIFT);
  if (options.data_const >= 0) {
    const uint32_t code = static_cast<uint32_t>(options.data_const) << GDF_CFG_COMMON_DATA_CONST_SHIFT;
    common = (common & ~GDF_CFG_COMMON_DATA_CONST_MASK) | (code & GDF_CFG_COMMON_DATA_CONST_MASK);
    far_common = (far_common & ~GDF_CFG_COMMON_DATA_CONST_MASK) | (code & GDF_CFG_COMMON_DATA_CONST_MASK);
  }
  if (options.rate != 0) {
    const uint32_t rate = static_cast<uint32_t>(options.rate) << GDF_CFG_COMMON_RATE_SHIFT;
    common = (common & ~GDF_CFG_COMMON_RATE_MASK) | (rate & GDF_CFG_COMMON_RATE_MASK);
    far_common = (far_common & ~GDF_CFG_COMMON_RATE_MASK) | (rate & GDF_CFG_COMMON_RATE_MASK);
  }
  const bool apply = options.data_const >= 0 || options.rate != 0;
  apb_.push_back({true, GDF_CFG_COMMON_OFFSET, common, nullptr});
  if (apply) apb_.push_back({true, GDF_CTRL_OFFSET, GDF_CTRL_APPLY_MASK, nullptr});
  RegShadow far_shadow;
  far_shadow.write(GDF_CFG_COMMON_OFFSET, far_common);
  if (apply) far_shadow.write(GDF_CTRL_OFFSET, GDF_CTRL_APPLY_MASK);

  // Test timers, divided as in the link tests: the quiet time, the dither interval and the 3B limit
  // keep their reset values
  if (options.timers > 1) {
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
    std::vector<std::pair<uint32_t, uint32_t>> writes;
    for (const auto& timer : timers) writes.push_back({timer.first, timer.second / options.timers});
    auto divided = [&](uint32_t reset, uint32_t mask, uint32_t shift) {
      return (reset & ~mask) | (((((reset & mask) >> shift) / options.timers) << shift) & mask);
    };
    writes.push_back({GDF_CFG_FREQ_HOLD_OFFSET, divided(GDF_CFG_FREQ_HOLD_RESET, GDF_CFG_FREQ_HOLD_WINDOW_MASK,
                                                        GDF_CFG_FREQ_HOLD_WINDOW_SHIFT)});
    for (const auto& write : writes) {
      apb_.push_back({true, write.first, write.second, nullptr});
      far_shadow.write(write.first, write.second);
    }
  }
  far_in_.cfg = far_shadow.cfg();
  far_in_.reset = true;
  far_in_.hard_reset = true;

  Vgdf_top& top = *top_;
  top.i_clk = 0;
  top.i_rst_n = 0;
  top.i_psel = 0;
  top.i_penable = 0;
  top.i_pwrite = 0;
  top.i_paddr = 0;
  top.i_pwdata = 0;
  top.i_pstrb = 0;
  top.i_pprot = 0;
  top.i_tx_tvalid = 0;
  top.i_tx_tdata = 0;
  top.i_rx_tready = 0;
  top.i_adc_valid = 0;
  top.i_adc_data = 0;
  top.i_dac_strobe = 0;
  top.i_phase_ack = 0;
  top.eval();
  twin_in_.cfg = shadow_.cfg();
  twin_in_.reset = true;
  twin_in_.hard_reset = true;
  snap_expected_.assign(kSnapWords, 0);
}

void Replay::fail(const std::string& message) {
  if (!failure_.empty()) return;
  std::ostringstream text;
   static const char* phases[] = {"quiet", "1", "2", "3A", "3B", "4", "6", "7"};
  text << message << " (cycle " << (afe_[0] ? afe_[0]->cycle : 0) << ", symbol " << symbols_ << ", last decision index "
       << last_dec_idx_ << ", phase " << (last_phase_ < 0 ? "none" : phases[last_phase_ & 7]) << ")";
  failure_ = text.str();
}

template <typename T>
void Replay::expect(const char* what, T seen, T expected) {
  ++checks_;
  if (seen == expected) return;
  std::ostringstream text;
  text << what << ": design " << seen << ", model " << expected;
  fail(text.str());
}

void Replay::note(const std::string& event) {
  history_.push_back("cycle " + std::to_string(afe_[0]->cycle) + ": " + event);
  if (history_.size() > 24) history_.pop_front();
}

// Received voltage at one end's ADC instant: far end through the loop, own echo through the hybrid.
double Replay::received(int index, double t) {
  const double gain = index == 0 ? far_gain_ : 1.0;
  double v = afe_[1 - index]->dac.convolve(pulse(afe_[1 - index]->rate(), false), t, options_.crossed ? -gain : gain);
  v += afe_[index]->dac.convolve(pulse(afe_[index]->rate(), true), t, 1.0);
  return v + afe_[index]->noise();
}

const Pulse& Replay::pulse(int rate, bool echo) {
  Pulse& response = echo ? echo_pulses_[rate] : far_pulses_[rate];
  if (!response.loaded()) {
    std::string error;
    if (!linkbench::load_response(options_.channel_dir, options_.loop, rate, echo, response, error))
      fail("loop model: " + error);
  }
  return response;
}

double Replay::reach(int index) {
  const int rate = afe_[index]->rate();
  return std::max(pulse(rate, false).span(), pulse(rate, true).span());
}

// A front end takes a new rate with the noise model of that rate, and its strobe grids restart one
// strobe period later, as in the link tests. The far end follows its configuration at once, which is
// applied before it trains.
void Replay::follow_rate(int index, int rate) {
  FrontEnd& afe = *afe_[index];
  if (rate == afe.rate()) return;
  afe.change_rate(rate, afe.now() + kClocksPerSymbol[rate] * afe.period() / 4.0);
  NoiseSettings noise;
  std::string error;
  if (!linkbench::load_noise(options_.channel_dir, rate, true, true, false, noise, error)) fail("noise model: " + error);
  afe.setup_noise(noise, options_.seed * 7919 + static_cast<uint64_t>(index) * 104729 + static_cast<uint64_t>(rate));
  std::printf("symbol %llu: the %s front end takes rate step %d\n", static_cast<unsigned long long>(symbols_),
              index == 0 ? "design's" : "far end's", rate);
}

void Replay::compare_cycle(const gdf_tlm::InstanceOut& out) {
  Vgdf_top& top = *top_;
  if (twin_in_.dac_strobe) {
    expect("DAC word", sign_extend(top.o_dac_data, 14), out.dac);
    ++dac_words_;
  }
  expect("PGA code", static_cast<int>(top.o_pga_code), out.pga_code);
  expect("phase step request", static_cast<int>(top.o_phase_req), static_cast<int>(out.phase_req));
  if (out.phase_req) expect("phase step direction", static_cast<int>(top.o_phase_dir), static_cast<int>(out.phase_dir));
  if (out.phase_req && twin_in_.phase_ack) ++phase_steps_;
  expect("transmit ready", static_cast<int>(top.o_tx_tready), static_cast<int>(out.tx_tready));
  expect("receive valid", static_cast<int>(top.o_rx_tvalid), static_cast<int>(twin_stream_.rx_tvalid));
  if (twin_stream_.rx_tvalid) {
    expect("receive data", static_cast<int>(top.o_rx_tdata), twin_stream_.rx_tdata);
    expect("receive marks", static_cast<int>(top.o_rx_tuser), twin_stream_.rx_tuser);
  }
  expect("link up (data mode)", static_cast<int>(top.o_link_up), static_cast<int>(out.data_mode));
  expect("loop-timed DAC", static_cast<int>(top.o_tx_loop_timed), out.mode.loop_timed);
  // The model has no front end rate output, and the interface lets o_afe_rate follow a new active rate
  // anywhere within the quiet state, so the rate is compared outside it.
  if (out.mode.phase != gdf_tlm::kPhaseQuiet)
    expect("front end rate", static_cast<int>(top.o_afe_rate), twin_in_.cfg.common.rate);
}

// Nets between the units, which the harness build keeps visible at the top level. A netlist
// has none of them, so its build (REPLAY_PORTS_ONLY) compares the ports and the snapshot only.
#ifndef REPLAY_PORTS_ONLY
void Replay::compare_symbols(const gdf_tlm::InstanceOut& out) {
  const Vgdf_top___024root& net = *top_->rootp;
  expect("decision valid", static_cast<int>(net.gdf_top__DOT__dec_valid), static_cast<int>(out.dec_valid));
  if (out.dec_valid) {
    const gdf_tlm::DfeDecision& d = out.decision;
    expect("decision level", sign_extend(net.gdf_top__DOT__dec_level, 6), d.level);
    expect("decision index", static_cast<int>(net.gdf_top__DOT__dec_idx), d.idx);
    expect("decision error", sign_extend(net.gdf_top__DOT__dec_err, 16), static_cast<int>(d.err));
    expect("decision large error", static_cast<int>(net.gdf_top__DOT__dec_err_large), static_cast<int>(d.err_large));
    expect("decision z", sign_extend(net.gdf_top__DOT__dec_z, 16), static_cast<int>(d.z));
    expect("decision x cursor", sign_extend(net.gdf_top__DOT__dec_x_cursor, 16), static_cast<int>(d.x_cursor));
    expect("decision constellation", static_cast<int>(net.gdf_top__DOT__dec_const), d.constellation);
    expect("decision data flag", static_cast<int>(net.gdf_top__DOT__dec_data_const), static_cast<int>(d.data_const));
    expect("precursor tap c[-1]", sign_extend(net.gdf_top__DOT__cm1, 16), static_cast<int>(d.cm1));
    expect("gain g", sign_extend(net.gdf_top__DOT__g, 16), static_cast<int>(d.g));
    expect("gain exponent", static_cast<int>(net.gdf_top__DOT__g_exp), d.g_exp);
  }
  expect("normalization shift", static_cast<int>(net.gdf_top__DOT__norm_shift), out.norm_shift);
  expect("beta index", static_cast<int>(net.gdf_top__DOT__beta_index), out.beta_index);
  expect("receive sample valid", static_cast<int>(net.gdf_top__DOT__rx_valid), static_cast<int>(out.rx_valid));
  if (out.rx_valid) expect("receive sample", sign_extend(net.gdf_top__DOT__rx_sample, 20), static_cast<int>(out.rx_sample));
  expect("residual valid", static_cast<int>(net.gdf_top__DOT__res_valid), static_cast<int>(out.res_valid));
  if (out.res_valid) expect("residual", sign_extend(net.gdf_top__DOT__residual, 20), static_cast<int>(out.residual));
  // configuration, once a symbol
  if (package_ && out.rx_valid) {
    ++checks_;
    gdf_tlm::Bits expected = gdf_tlm::pack(*package_, twin_in_.cfg);
    gdf_tlm::Bits seen = gdf_tlm::sample(net.gdf_top__DOT__cfg, expected.width());
    if (seen.words() != expected.words()) {
      std::ostringstream text;
      text << "configuration:";
      for (size_t w = 0; w < seen.words().size(); ++w)
        if (seen.words()[w] != expected.words()[w])
          text << " word " << w << " design " << std::hex << seen.words()[w] << " model " << expected.words()[w]
               << std::dec << ";";
      for (const gdf_tlm::Field& f : package_->fields("cfg_t"))
        if (f.width <= 64 && seen.get(f.offset, f.width) != expected.get(f.offset, f.width))
          text << " " << f.path << " design " << seen.get(f.offset, f.width) << " model "
               << expected.get(f.offset, f.width) << ";";
      fail(text.str());
    }
  }
  expect("step done", static_cast<int>(net.gdf_top__DOT__step_done), static_cast<int>(out.step_done));
  expect("realign", static_cast<int>(net.gdf_top__DOT__realign), static_cast<int>(out.realign));
  expect("phase count", sign_extend(net.gdf_top__DOT__phase_count, 16), out.phase_count);
  expect("slicer switch", static_cast<int>(net.gdf_top__DOT__slice_switch), static_cast<int>(out.slice_switch));
  // The mode vector is wider than one word since the step-tap and dither fields.
  const uint64_t mode = package_ ? gdf_tlm::pack(*package_, out.mode).get(0, mode_width_) : 0u;
  ++checks_;
  if (package_ && static_cast<uint64_t>(net.gdf_top__DOT__mode) != mode) {
    gdf_tlm::Mode seen = gdf_tlm::unpack_mode(*package_, gdf_tlm::sample(net.gdf_top__DOT__mode, mode_width_));
    std::ostringstream text;
    text << "mode vector: design phase " << seen.phase << " ted_sel " << seen.ted_sel << " tloop gear "
         << seen.tloop_gear << " dfe gear " << seen.dfe_gear << " ec gear " << seen.ec_gear << " tx_src "
         << seen.tx_src << " pattern " << seen.tx_pattern << ", model phase " << out.mode.phase << " ted_sel "
         << out.mode.ted_sel << " tloop gear " << out.mode.tloop_gear << " dfe gear " << out.mode.dfe_gear
         << " ec gear " << out.mode.ec_gear << " tx_src " << out.mode.tx_src << " pattern " << out.mode.tx_pattern
         << std::hex << " (packed design 0x" << net.gdf_top__DOT__mode << ", model 0x" << mode << ")" << std::dec
         << "; model sequencer: far end ready " << twin_.seq().far_ready() << ", ready count "
         << twin_.seq().ready_count() << ", far marker seen " << twin_.seq().far_marker_seen();
    fail(text.str());
  }
  expect("timing error valid", static_cast<int>(net.gdf_top__DOT__te_valid), static_cast<int>(out.te_valid));
  if (out.te_valid) expect("timing error", sign_extend(net.gdf_top__DOT__te, 16), static_cast<int>(out.te));
}
#endif

void Replay::record_coefficients() {
  for (uint32_t n = 0; n < kSnapWords; ++n) {
    if (n < kSnapEcWords)
      snap_expected_[n] = static_cast<uint32_t>(static_cast<int32_t>(twin_.ec().coef(static_cast<int>(n))));
    else if (n >= GDF_SNAP_STEP_BASE)
      snap_expected_[n] = twin_.ec().snap_word(static_cast<int>(gdf_tlm::kEcTaps + n - GDF_SNAP_STEP_BASE));
    else
      snap_expected_[n] = twin_.dfe().snap_word(static_cast<int>(n - kSnapEcWords));
  }
  snap_expected_valid_ = true;
}

// Snapshot request, wait for the capture, then every word of the window.
void Replay::schedule_snapshot() {
  snap_ = Snap::kRequested;
  snap_expected_valid_ = false;
  apb_.push_back({true, GDF_CTRL_OFFSET, GDF_CTRL_SNAP_REQ_MASK, [this](uint32_t) { snap_ = Snap::kPolling; }});
  std::function<void(uint32_t)> poll;
  auto read_words = [this]() {
    snap_ = Snap::kReading;
    if (!snap_expected_valid_) fail("snapshot: the model never held its coefficients for the capture");
    for (uint32_t n = 0; n < kSnapWords; ++n) {
      apb_.push_back({false, GDF_SNAP_OFFSET(n), 0, [this, n](uint32_t data) {
                        static const char* names[] = {"EC tap", "FFE/FBF/g word", "EC step tap"};
                        std::ostringstream what;
                        what << "snapshot " << names[n < kSnapEcWords ? 0 : n < GDF_SNAP_STEP_BASE ? 1 : 2] << " (word " << n
                             << ")";
                        expect(what.str().c_str(), data, snap_expected_[n]);
                        if (n + 1 == kSnapWords) {
                          snap_ = Snap::kIdle;
                          ++snapshots_;
                        }
                      }});
    }
  };
  auto status = std::make_shared<std::function<void(uint32_t)>>();
  *status = [this, status, read_words](uint32_t data) {
    if (data & GDF_STATUS_SNAP_BUSY_MASK)
      apb_.push_back({false, GDF_STATUS_OFFSET, 0, *status});
    else
      read_words();
  };
  apb_.push_back({false, GDF_STATUS_OFFSET, 0, *status});
}

// Bus inputs of the cycle that starts now. The register file acts in the first access cycle,
// so its effect reaches the twin from the cycle after.
void Replay::apb_drive() {
  Vgdf_top& top = *top_;
  apb_first_access_ = false;
  if (apb_state_ == ApbState::kSetup) {
    apb_state_ = ApbState::kAccess;
    apb_first_access_ = true;
  } else if (apb_state_ == ApbState::kIdle && !apb_.empty()) {
    apb_state_ = ApbState::kSetup;
  }
  if (apb_state_ == ApbState::kIdle) {
    top.i_psel = 0;
    top.i_penable = 0;
    top.i_pwrite = 0;
    return;
  }
  const ApbOp& op = apb_.front();
  top.i_psel = 1;
  top.i_penable = apb_state_ == ApbState::kAccess;
  top.i_pwrite = op.write;
  top.i_paddr = op.addr & 0x1fff;
  top.i_pwdata = op.data;
  top.i_pstrb = op.write ? 0xf : 0x0;
  top.i_pprot = 0;
}

// The monitor's flags in STATUS and the MSE register against the twin's monitor. The register file
// may show a value up to three cycles after the monitor, so any of the last four cycles matches.
void Replay::read_status() {
  apb_.push_back({false, GDF_STATUS_OFFSET, 0, [this](uint32_t word) {
                    ++status_reads_;
                    const bool margin = (word & GDF_STATUS_MARGIN_OK_MASK) != 0;
                    const bool echo = (word & GDF_STATUS_ECHO_CONV_MASK) != 0;
                    const bool los = (word & GDF_STATUS_LOS_MASK) != 0;
                    std::ostringstream seen;
                    for (const gdf_tlm::MonOut& m : monitor_history_) {
                      if (m.margin_ok == margin && m.echo_conv == echo && m.los == los) return;
                      seen << " " << m.margin_ok << m.echo_conv << m.los;
                    }
                    std::ostringstream text;
                    text << "STATUS margin, echo converged and loss of signal: design " << margin << echo << los
                         << ", model over the last cycles" << seen.str();
                    fail(text.str());
                  }});
  apb_.push_back({false, GDF_MSE_OFFSET, 0, [this](uint32_t word) {
                    ++status_reads_;
                    const int mse = static_cast<int>((word & GDF_MSE_MSE_MASK) >> GDF_MSE_MSE_SHIFT);
                    std::ostringstream seen;
                    for (const gdf_tlm::MonOut& m : monitor_history_) {
                      if (m.mse == mse) return;
                      seen << " " << m.mse;
                    }
                    std::ostringstream text;
                    text << "MSE: design " << mse << ", model over the last cycles" << seen.str();
                    fail(text.str());
                  }});
}

void Replay::edge_design() {
  Vgdf_top& top = *top_;
  FrontEnd& afe = *afe_[0];
  const bool in_reset = !top.i_rst_n;

  // TWIN, with the inputs the design has in this cycle
  gdf_tlm::InstanceOut out = twin_.clock(twin_in_);
  monitor_history_.push_back(out.monitor);
  if (monitor_history_.size() > 4) monitor_history_.pop_front();
#ifndef REPLAY_PORTS_ONLY
  expect("datapath reset", static_cast<int>(!top.i_rst_n || !top_->rootp->gdf_top__DOT__dp_rst_n),
         static_cast<int>(twin_in_.reset));
#endif
  if (!twin_in_.reset) {
    compare_cycle(out);
#ifndef REPLAY_PORTS_ONLY
    compare_symbols(out);
#endif
    if (out.rx_valid) ++symbols_;
    if (out.dec_valid) {
      ++decisions_;
      last_dec_idx_ = out.decision.idx;
      last_g_ = out.decision.g;
      last_snr_ = out.monitor.snr;
      if (out.data_mode) {
        ++data_symbols_;
        ++data_decisions_;
      }
    }
    if (out.mode.phase != last_phase_) {
      note("phase " + std::to_string(out.mode.phase) + ", master " + std::to_string(out.mode.master));
      std::printf("symbol %llu, cycle %llu: the twin enters phase code %d\n", static_cast<unsigned long long>(symbols_),
                  static_cast<unsigned long long>(afe.cycle), out.mode.phase);
    }
    last_phase_ = out.mode.phase;
    if (out.te_valid) {
      std::ostringstream text;
      text << "te " << out.te << ", ted_sel " << out.mode.ted_sel << ", loop " << out.mode.tloop_enable << " gear "
           << out.mode.tloop_gear << " flywheel " << out.mode.tloop_flywheel << " int_freeze "
           << out.mode.tloop_int_freeze << ", freeze " << out.monitor.burst_active << ", phase count "
           << out.phase_count << ", decision " << last_dec_idx_;
      note(text.str());
    }
    if (out.phase_req != last_req_) note(std::string("model request ") + (out.phase_req ? "raised" : "dropped") +
                                         ", direction " + std::to_string(out.phase_dir));
    if (top_->o_phase_req != last_design_req_)
      note(std::string("design request ") + (top_->o_phase_req ? "raised" : "dropped") + ", direction " +
           std::to_string(top_->o_phase_dir));
    if (twin_in_.phase_ack) note("acknowledge");
    last_req_ = out.phase_req;
    last_design_req_ = top_->o_phase_req;
    if (out.monitor.snap_hold) record_coefficients();
    if (twin_.seq().far_ready() != model_far_ready_) {
      model_far_ready_ = twin_.seq().far_ready();
      std::printf("symbol %llu, cycle %llu: the twin %s the far end as ready\n",
                  static_cast<unsigned long long>(symbols_), static_cast<unsigned long long>(afe.cycle),
                  model_far_ready_ ? "counts" : "no longer counts");
    }
    if (data_mode_ && !out.data_mode) {
      ++data_mode_exits_;
      link_up_symbol_ = -1;
      data_symbols_ = 0;
      std::printf("data mode left at symbol %llu (cycle %llu)\n", static_cast<unsigned long long>(symbols_),
                  static_cast<unsigned long long>(afe.cycle));
    }
    data_mode_ = out.data_mode;
    if (out.data_mode && link_up_symbol_ < 0) {
      link_up_symbol_ = static_cast<int64_t>(symbols_);
      std::printf("data mode at symbol %llu (cycle %llu)\n", static_cast<unsigned long long>(symbols_),
                  static_cast<unsigned long long>(afe.cycle));
    }
  }
  twin_stream_ = twin_in_.reset ? gdf_tlm::StreamOut() : out.stream;

  // FRONT END, STREAMS AND BUS in this cycle
  AfePorts ports;
  ports.dac = sign_extend(top.o_dac_data, 14);
  ports.pga_code = top.o_pga_code;
  ports.phase_req = top.o_phase_req;
  ports.phase_dir = top.o_phase_dir;
  ports.loop_timed = top.o_tx_loop_timed;
  // Before the first clock edge the outputs still hold the random start state, which differs
  // between the RTL and a netlist. The front end keeps its own reset state for that cycle, so
  // both take the same path.
  if (afe.cycle == 0) ports = AfePorts();
  afe.take(ports, in_reset);
  if (!in_reset) {
    if (top.i_tx_tvalid && top.o_tx_tready) tx_has_beat_ = false;
    if (top.o_rx_tvalid && top.i_rx_tready) {
      ++rx_beats_;
      if (top.o_rx_tuser & 1) ++suspect_beats_;
    }
    if (apb_state_ == ApbState::kAccess && top.o_pready) {
      ApbOp op = apb_.front();
      apb_.pop_front();
      apb_state_ = ApbState::kIdle;
      if (op.done) op.done(top.o_prdata);
    }
  }

  // EDGE
  context_.time(static_cast<uint64_t>(afe.next_edge() * 1e12));
  top.i_clk = 1;
  top.eval();
  ++afe.cycle;
  if (context_.gotError()) fail("assertion failed in the design");

  // INPUTS OF THE NEXT CYCLE
  gdf_tlm::InstanceIn in;
  const bool write_taken = apb_first_access_ && apb_.front().write;
  const ApbOp taken = write_taken ? apb_.front() : ApbOp();
  if (reset_left_ > 0) {
    --reset_left_;
    top.i_rst_n = 0;
    shadow_.reset();
    in.reset = true;
    in.hard_reset = true;
  } else {
    top.i_rst_n = 1;
    if (write_taken && (soft_left_ == 0 || (taken.addr & 0xffc) != GDF_CTRL_OFFSET)) {
      Commands commands = shadow_.write(taken.addr, taken.data);
      in.apply = commands.apply;
      in.const_apply = commands.const_apply;
      in.retrain_cmd = commands.retrain;
      in.snap_req = commands.snap_req;
      if (commands.soft_reset) soft_left_ = kSoftResetCycles;
    }
    if (soft_left_ > 0) {
      --soft_left_;
      in.reset = true;
    }
  }
  in.cfg = shadow_.cfg();

  AfeInputs afe_in = afe.next([this](double t, double&) { return received(0, t); });
  top.i_adc_valid = afe_in.adc_valid;
  top.i_adc_data = static_cast<uint16_t>(afe_in.adc & 0xfff);
  top.i_dac_strobe = afe_in.dac_strobe;
  top.i_phase_ack = afe_in.phase_ack;
  in.adc_valid = afe_in.adc_valid;
  in.adc_data = afe_in.adc;
  in.dac_strobe = afe_in.dac_strobe;
  in.phase_ack = afe_in.phase_ack;

  // The bus starts a transfer no earlier than the last reset cycle, so that its access
  // phase can start in the first cycle after reset.
  if (in.reset && in.hard_reset && reset_left_ > 0) {
    apb_state_ = ApbState::kIdle;
    apb_first_access_ = false;
    top.i_psel = 0;
    top.i_penable = 0;
    top.i_pwrite = 0;
  } else {
    apb_drive();
  }
  in.snap_raddr = 0;
  if (apb_state_ != ApbState::kIdle && !apb_.front().write) {
    uint32_t addr = apb_.front().addr & 0xffc;
    if (addr >= GDF_SNAP_OFFSET(0) && addr < GDF_SNAP_OFFSET(kSnapWords)) in.snap_raddr = (addr - GDF_SNAP_OFFSET(0)) / 4;
  }

  // transmit source with random gaps, receive sink with random backpressure
  std::uniform_real_distribution<double> coin(0.0, 1.0);
  if (!tx_has_beat_ && coin(random_) < 0.7) {
    tx_has_beat_ = true;
    tx_beat_ = static_cast<uint8_t>(random_() & 0xff);
  }
  top.i_tx_tvalid = tx_has_beat_;
  top.i_tx_tdata = tx_beat_;
  top.i_rx_tready = coin(random_) < 0.8;
  in.tx_tvalid = top.i_tx_tvalid;
  in.tx_tdata = top.i_tx_tdata;
  in.rx_tready = top.i_rx_tready;

  top.i_clk = 0;
  top.eval();
  twin_in_ = in;
  if (!in.reset) follow_rate(0, top.o_afe_rate);
  afe.prune(reach(0));
}

void Replay::edge_far() {
  FrontEnd& afe = *afe_[1];
  gdf_tlm::InstanceOut out = far_.clock(far_in_);
  AfePorts ports;
  ports.dac = out.dac;
  ports.pga_code = out.pga_code;
  ports.phase_req = out.phase_req;
  ports.phase_dir = out.phase_dir;
  ports.loop_timed = out.mode.loop_timed != 0;
  afe.take(ports, far_in_.reset);
  if (!far_in_.reset && far_in_.tx_tvalid && out.tx_tready) far_has_beat_ = false;
  if (out.mode.tx_src == 2 && out.mode.tx_pattern != far_pattern_) {
    far_pattern_ = out.mode.tx_pattern;
    std::printf("symbol %llu: the far end sends pattern %d\n", static_cast<unsigned long long>(symbols_), far_pattern_);
  }
  ++afe.cycle;

  gdf_tlm::InstanceIn in;
  in.cfg = far_in_.cfg;
  if (far_reset_left_ > 0) {
    --far_reset_left_;
    in.reset = true;
    in.hard_reset = true;
  }
  AfeInputs afe_in = afe.next([this](double t, double&) { return received(1, t); });
  in.adc_valid = afe_in.adc_valid;
  in.adc_data = afe_in.adc;
  in.dac_strobe = afe_in.dac_strobe;
  in.phase_ack = afe_in.phase_ack;
  std::uniform_real_distribution<double> coin(0.0, 1.0);
  if (!far_has_beat_ && coin(far_random_) < 0.7) {
    far_has_beat_ = true;
    in.tx_tdata = static_cast<int>(far_random_() & 0xff);
  } else {
    in.tx_tdata = far_in_.tx_tdata;
  }
  in.tx_tvalid = far_has_beat_;
  in.rx_tready = coin(far_random_) < 0.8;
  far_in_ = in;
  follow_rate(1, far_in_.cfg.common.rate);
  afe.prune(reach(1));
}

int Replay::run() {
  auto start = std::chrono::steady_clock::now();
  uint64_t next_trace = options_.trace_symbols;
  while (!failed()) {
    if (options_.max_cycles > 0 && afe_[0]->cycle >= options_.max_cycles) {
      fail("watchdog: +max_cycles=" + std::to_string(options_.max_cycles) + " reached before the run ended");
      break;
    }
    if (options_.max_symbols > 0 && symbols_ >= options_.max_symbols) break;
    if (final_snapshot_ > 0 && snapshots_ >= final_snapshot_) break;
    if (afe_[0]->next_edge() <= afe_[1]->next_edge())
      edge_design();
    else
      edge_far();
    // resets in traffic, the role written again after the hard one
    if (reset_test_ && soft_reset_symbol_ > 0 && symbols_ >= soft_reset_symbol_ && snap_ == Snap::kIdle &&
        apb_.empty()) {
      soft_reset_symbol_ = 0;
      apb_.push_back({true, GDF_CTRL_OFFSET, GDF_CTRL_SOFT_RESET_MASK, nullptr});
      std::printf("soft reset at symbol %llu\n", static_cast<unsigned long long>(symbols_));
    }
    if (reset_test_ && hard_reset_symbol_ > 0 && symbols_ >= hard_reset_symbol_ && snap_ == Snap::kIdle &&
        apb_.empty() && apb_state_ == ApbState::kIdle) {
      hard_reset_symbol_ = 0;
      reset_left_ = kResetCycles;
      uint32_t common = (GDF_CFG_COMMON_RESET & ~GDF_CFG_COMMON_MASTER_MASK) |
                        ((master_ ? 1u : 0u) << GDF_CFG_COMMON_MASTER_SHIFT);
      apb_.push_back({true, GDF_CFG_COMMON_OFFSET, common, nullptr});
      std::printf("hard reset at symbol %llu\n", static_cast<unsigned long long>(symbols_));
    }
    // disturbances at the design's input
    if (options_.impulse_at > 0 && !burst_sent_ && data_decisions_ >= options_.impulse_at) {
      burst_sent_ = true;
      afe_[0]->start_burst(burst_length_);
      std::printf("impulse burst of %llu ADC samples at the design's input at symbol %llu (cycle %llu)\n",
                  static_cast<unsigned long long>(burst_length_), static_cast<unsigned long long>(symbols_),
                  static_cast<unsigned long long>(afe_[0]->cycle));
    }
    if (options_.level_step_at > 0 && level_stage_ < 2 &&
        data_decisions_ >= options_.level_step_at + (level_stage_ == 1 ? options_.level_step_symbols : 0)) {
      far_gain_ = level_stage_ == 0 ? std::pow(10.0, 3.0 / 20.0) : 1.0;
      ++level_stage_;
      std::printf("far-end level at the design %s 3 dB at symbol %llu (cycle %llu)\n",
                  level_stage_ == 1 ? "raised" : "lowered", static_cast<unsigned long long>(symbols_),
                  static_cast<unsigned long long>(afe_[0]->cycle));
    }

    // periodic snapshots, and a last one once enough data symbols were compared
    const bool done = link_up_symbol_ >= 0 && data_symbols_ >= options_.data_symbols;
    if (snap_ == Snap::kIdle && apb_.empty() && final_snapshot_ == 0) {
      if (done && retrain_ && !retrain_sent_ && options_.fork_slave && slave_pid_ < 0) fork_slave();
      if (done && retrain_ && !retrain_sent_) {
        retrain_sent_ = true;
        apb_.push_back({true, GDF_CTRL_OFFSET, GDF_CTRL_RETRAIN_MASK, nullptr});
        std::printf("software retrain at symbol %llu\n", static_cast<unsigned long long>(symbols_));
      } else if (done && (!retrain_ || data_mode_exits_ > 0)) {
        final_snapshot_ = snapshots_ + 1;
        schedule_snapshot();
      } else if (symbols_ >= snap_next_) {
        snap_next_ = symbols_ + options_.snapshot_symbols;
        schedule_snapshot();
      }
    }
    if (options_.status_from > 0 && symbols_ >= options_.status_from && snap_ == Snap::kIdle && apb_.empty() &&
        final_snapshot_ == 0)
      read_status();
    if (options_.trace_symbols > 0 && symbols_ >= next_trace) {
      next_trace += options_.trace_symbols;
      std::printf("symbol %llu: phase code %d, %llu decisions, %llu phase steps, %llu snapshots, %llu checks, g %lld, "
                  "SNR %.2f dB, %llu beats marked suspect\n",
                  static_cast<unsigned long long>(symbols_), last_phase_,
                  static_cast<unsigned long long>(decisions_), static_cast<unsigned long long>(phase_steps_),
                  static_cast<unsigned long long>(snapshots_), static_cast<unsigned long long>(checks_),
                  static_cast<long long>(last_g_), 0.25 * last_snr_, static_cast<unsigned long long>(suspect_beats_));
      std::fflush(stdout);
    }
  }
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("%llu cycles, %llu symbols, %llu decisions (%llu in data mode), %llu DAC words, %llu phase steps, "
              "%llu receive beats (%llu marked suspect), %llu snapshots, %.1f s\n",
              static_cast<unsigned long long>(afe_[0]->cycle), static_cast<unsigned long long>(symbols_),
              static_cast<unsigned long long>(decisions_), static_cast<unsigned long long>(data_symbols_),
              static_cast<unsigned long long>(dac_words_), static_cast<unsigned long long>(phase_steps_),
              static_cast<unsigned long long>(rx_beats_), static_cast<unsigned long long>(suspect_beats_),
              static_cast<unsigned long long>(snapshots_), seconds);
  if (options_.status_from > 0)
    std::printf("%llu reads of STATUS and MSE compared from symbol %llu\n",
                static_cast<unsigned long long>(status_reads_), static_cast<unsigned long long>(options_.status_from));
  if (!failed() && options_.max_symbols == 0 && link_up_symbol_ < 0) fail("data mode not reached");
  if (!failed() && snapshots_ == 0) fail("no coefficient snapshot was compared");
  if (!failed() && options_.max_symbols == 0 && retrain_ && data_mode_exits_ == 0) fail("the retrain never left data mode");
#if VM_COVERAGE
  if (coverage_file_.empty())
    context_.coveragep()->write();
  else
    context_.coveragep()->write(coverage_file_);
#endif
  if (failed()) {
    std::printf("events before the failure:\n");
    for (const std::string& event : history_) std::printf("  %s\n", event.c_str());
    std::printf("FAIL: %s\n", failure_.c_str());
    return 1;
  }
  std::printf("PASS: %llu checks\n", static_cast<unsigned long long>(checks_));
  return 0;
}

// SLAVE FROM THE RETRAIN
// Up to its retrain command replay_retrain runs exactly the cold start of replay_slave, with the same
// seed, role and snapshots. With +fork_slave it forks there, and the child ends as replay_slave would,
// with the final snapshot, writing its own log and coverage under +out.
void Replay::fork_slave() {
  std::string dir = options_.out_dir + "/replay_slave";
  std::fflush(stdout);
  std::fflush(stderr);
  struct stat log_stat;
  off_t log_bytes = fstat(1, &log_stat) == 0 && S_ISREG(log_stat.st_mode) ? log_stat.st_size : 0;
  pid_t pid = fork();
  if (pid != 0) {
    slave_pid_ = pid;
    if (pid < 0) std::printf("fork of replay_slave failed\n");
    return;
  }

  // child, which begins its log with the retrain's log so far
  int log = open((dir + "/sim.log").c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
  if (log < 0) _exit(3);
  int in = open("/proc/self/fd/1", O_RDONLY);
  char buffer[65536];
  while (in >= 0 && log_bytes > 0) {
    ssize_t got = read(in, buffer, static_cast<size_t>(std::min<off_t>(log_bytes, sizeof(buffer))));
    if (got <= 0 || write(log, buffer, static_cast<size_t>(got)) != got) break;
    log_bytes -= got;
  }
  if (in >= 0) close(in);
  dup2(log, 1);
  dup2(log, 2);
  close(log);
  forked_ = true;
  retrain_ = false;
  options_.test = "replay_slave";
  coverage_file_ = dir + "/coverage.dat";
  std::printf("test replay_slave continues from replay_retrain at symbol %llu\n",
              static_cast<unsigned long long>(symbols_));
}

// Waits for the forked slave and writes its exit code. A slave that never started fails, with a log
// that says why. The slave itself leaves through _exit, because at a normal exit it hung on a lock of
// the simulator's runtime that it had inherited from the fork.
void Replay::finish_slave(int code) {
  if (forked_) {
    std::fflush(stdout);
    std::fflush(stderr);
    _exit(code);
  }
  if (!options_.fork_slave) return;
  std::string dir = options_.out_dir + "/replay_slave";
  int slave_code = 1;
  if (slave_pid_ < 0) {
    std::FILE* log = std::fopen((dir + "/sim.log").c_str(), "w");
    if (log) {
      std::fprintf(log, "FAIL: replay_slave did not start, because replay_retrain did not reach its retrain\n");
      std::fclose(log);
    }
  } else {
    int status = 0;
    if (waitpid(slave_pid_, &status, 0) == slave_pid_)
      slave_code = WIFEXITED(status) ? WEXITSTATUS(status) : 128 + (WIFSIGNALED(status) ? WTERMSIG(status) : 0);
  }
  std::FILE* exit_file = std::fopen((dir + "/exit").c_str(), "w");
  if (exit_file) {
    std::fprintf(exit_file, "%d\n", slave_code);
    std::fclose(exit_file);
  }
}

// OPTIONS
Options parse(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    std::string value;
    if (plusarg(argv[i], "test", value)) options.test = value;
    if (plusarg(argv[i], "channel", value)) options.channel_dir = value;
    if (plusarg(argv[i], "loop", value)) options.loop = value;
    if (plusarg(argv[i], "package", value)) options.package = value;
    if (plusarg(argv[i], "seed", value)) options.seed = std::stoull(value);
    if (plusarg(argv[i], "max_cycles", value)) options.max_cycles = std::stoull(value);
    if (plusarg(argv[i], "max_symbols", value)) options.max_symbols = std::stoull(value);
    if (plusarg(argv[i], "data_symbols", value)) options.data_symbols = std::stoull(value);
    if (plusarg(argv[i], "snapshot_symbols", value)) options.snapshot_symbols = std::stoull(value);
    if (plusarg(argv[i], "trace_symbols", value)) options.trace_symbols = std::stoull(value);
    if (plusarg(argv[i], "const", value)) options.data_const = std::stoi(value);
    if (plusarg(argv[i], "status_from", value)) options.status_from = std::stoull(value);
    if (plusarg(argv[i], "crossed", value)) options.crossed = value != "0";
    if (plusarg(argv[i], "impulse_at", value)) options.impulse_at = std::stoull(value);
    if (plusarg(argv[i], "impulse_lengths", value)) options.impulse_lengths = std::stoull(value);
    if (plusarg(argv[i], "level_step_at", value)) options.level_step_at = std::stoull(value);
    if (plusarg(argv[i], "level_step_symbols", value)) options.level_step_symbols = std::stoull(value);
    if (plusarg(argv[i], "rate", value)) options.rate = std::stoi(value);
    if (plusarg(argv[i], "timers", value)) options.timers = static_cast<uint32_t>(std::stoul(value));
    if (plusarg(argv[i], "out", value)) options.out_dir = value;
    if (plusarg(argv[i], "fork_slave", value)) options.fork_slave = value != "0";
  }

  // The slave through the disturbances of link_impulse_long and link_agc_step_slave, 10,000 data
  // decisions into data mode.
  if (options.test == "replay_impulse_long" && options.impulse_at == 0) {
    options.impulse_at = 10000;
    options.data_symbols = std::max<uint64_t>(options.data_symbols, 16000);
  }
  if (options.test == "replay_agc_step_slave" && options.level_step_at == 0) {
    options.level_step_at = 10000;
    options.data_symbols = std::max<uint64_t>(options.data_symbols, 50000);
  }
  return options;
}

}  // namespace replay

int main(int argc, char** argv) {
  replay::Options options = replay::parse(argc, argv);
  const char* known_tests[] = {"replay_master",        "replay_slave",     "replay_retrain",
                                "replay_reset",         "replay_master_loop5", "replay_slave_loop5",
                                "replay_master_crossed_pam8", "replay_slave_crossed_pam8",
                                "replay_slave_rate2_third", "replay_master_rate2_third",
                                "replay_impulse_long",  "replay_agc_step_slave"};
  bool known = false;
  for (const char* name : known_tests) known = known || options.test == name;
  if (!known) {
    std::printf("FAIL: unknown test %s\n", options.test.c_str());
    return 2;
  }
  std::printf("test %s, %s, seed %llu, %s\n", options.test.c_str(), options.loop.c_str(),
              static_cast<unsigned long long>(options.seed),
              options.max_symbols ? ("bounded at " + std::to_string(options.max_symbols) + " symbols").c_str()
                                  : "cold start to data mode");
  if (options.fork_slave && (options.test != "replay_retrain" || options.out_dir.empty())) {
    std::printf("FAIL: replay_slave forks only from replay_retrain, with +out\n");
    return 2;
  }
  replay::Replay bench(options, argc, argv);
  int code = bench.run();
  bench.finish_slave(code);
  return code;
}
