// Unit testbench of gdf_dfe against the transaction-level model.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgdf_dfe.h"
#include "gdf_tlm_check.h"
#include "gdf_tlm_dfe.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using namespace gdf_tlm;

namespace {

constexpr int kBlockSpacing = 23;  // shortest residual spacing of the block, at 4 MBd
constexpr int kUnitSpacing = 21;   // shortest the unit takes
constexpr int kCfgReadClock = 20;  // data_const and err_large are read at T + 20
constexpr int kLineMax = (1 << 19) - 1;
constexpr double kLevelScale = 512.0;  // x LSB per level unit at g = 1.0 and a unit cursor

struct Options {
  std::string test = "dfe_converge";
  std::string package = "rtl/pkg/gdf_pkg.sv";
  uint64_t seed = 1;
  uint64_t max_cycles = 0;
};

std::string fixed(double value) {
  char text[32];
  std::snprintf(text, sizeof(text), "%.1f", value);
  return text;
}

// CHANNEL
// Symbol-spaced response with the main tap at index cursor; the decision of
// receive index n then belongs to symbol n - cursor.
struct Channel {
  std::vector<double> taps = {0.05, -0.15, 1.0, 0.4, 0.15, -0.08, 0.04};
  int cursor = 2;
  double gain = 0.8;
  double noise = 10.0;  // x LSB RMS

  void random(std::mt19937_64& rng, double isi) {
    std::uniform_real_distribution<double> uniform(-1.0, 1.0);
    taps.assign(12, 0.0);
    cursor = 2;
    taps[cursor] = 1.0;
    double total = 0.0;
    for (int l = 0; l < 12; ++l) {
      if (l == cursor) continue;
      double weight = l < cursor ? 0.3 : std::exp(-(l - cursor - 1) / 2.5);
      taps[l] = uniform(rng) * weight;
      total += std::fabs(taps[l]);
    }
    for (int l = 0; l < 12; ++l)
      if (l != cursor) taps[l] *= isi / total;
  }
};

// TESTBENCH
class DfeBench {
 public:
  DfeBench(const Options& options, int argc, char** argv)
      : options_(options), package_(options.package), rng_(options.seed) {
    context_.commandArgs(argc, argv);
    dut_ = std::make_unique<Vgdf_dfe>(&context_);
    default_cfg();
  }
  ~DfeBench() { dut_->final(); }

  Checks checks;
  Cfg cfg;
  Mode mode;
  bool freeze = false;
  bool g_release = false;
  int g_steer = 0;  // +1 up, -1 down
  bool snap_hold = false;
  int norm_shift = 4;
  Channel channel;
  int spacing_low = kBlockSpacing;
  int spacing_high = kBlockSpacing + 4;
  int tx_const = kPam2;  // constellation of the symbols sent
  int impulse = 0;
  int impulse_left = 0;
  double overdrive = 1.0;  // residual gain beyond the normalization
  int constant_level = 0;  // nonzero sends this level on every symbol
  bool snap_reads = false;
  bool snap_any_time = false;
  int snap_only = -1;  // unit-local address of every read, -1 for each address in turn
  std::mt19937_64& rng() { return rng_; }

  void default_cfg() {
    cfg = Cfg();
    cfg.common.data_const = kPam16;
    cfg.dfe.ffe_mu_shift = {3, 5, 7, 9};
    cfg.dfe.fbf_mu_shift = {5, 7, 9, 11};
    cfg.dfe.g_mu_shift = {3, 5, 7, 9};
    cfg.dfe.leak_shift = 16;
    cfg.dfe.leak_interval = 0;
    cfg.dfe.g_init = 4096;
    cfg.dfe.err_large = 0x7fff;
    mode = Mode();
    mode.phase = kPhase1;
    mode.ffe_adapt = 1;
    mode.fbf_adapt = 1;
    mode.g_adapt = 1;
    staged_ = cfg;
  }

  // Configuration changes take effect between passes, as the unit needs.
  void stage() { staged_ = cfg; }

  uint64_t cycle() const { return cycle_; }
  const DfeModel& model() const { return model_; }
  bool failed() const { return checks.failed > 0 || watchdog_; }

  struct Pulses {
    bool res = false;
    int64_t residual = 0;
    bool slice_switch = false;
    int switch_idx = 0;
    bool reset = false;
  };

  void tick(const Pulses& in) {
    if (options_.max_cycles && cycle_ >= options_.max_cycles) {
      if (!watchdog_) std::printf("FAIL: watchdog, %llu cycles\n", (unsigned long long)cycle_);
      watchdog_ = true;
      return;
    }
    observe();

    // Staged configuration in the gap between passes
    if (cycle_ >= last_res_ + kDfeDecLatency || !started_) applied_ = staged_;

    bool snap_rd = false;
    int snap_addr = 0;
    if (snap_reads && started_ && !in.reset && !in_reset_ && snap_window(in)) {
      snap_rd = true;
      if (snap_only >= 0) {
        snap_addr = snap_only;
      } else {
        snap_addr = snap_next_;
        snap_next_ = (snap_next_ + 1) % 128;
      }
      snap_queue_.push_back({cycle_ + kSnapReadLatency, model_.snap_word(snap_addr), snap_addr, cycle_});
    }

    // MODEL
    if (in.reset) {
      model_.reset(applied_.dfe.g_init);
      decision_queue_.clear();
      satx_queue_.clear();
      snap_queue_.clear();
      snap_valid_ = false;
      residuals_ = 0;
      have_decision_ = false;
    } else {
      if (in.slice_switch) model_.slice_switch(cycle_, in.switch_idx, applied_.common.data_const);
      if (in.res) {
        DfeModel::Start start = model_.residual(cycle_, in.residual, residuals_ & 0xff, norm_shift,
                                                mode, applied_, freeze, snap_hold, g_release, g_steer);
        satx_queue_.push_back({cycle_ + 1, start.sat_x});
        if (start.decides) decision_queue_.push_back(cycle_ + kDfeDecLatency);
        last_res_ = cycle_;
        ++residuals_;
      }
    }

    // DRIVE
    drive(dut_->i_cfg, pack(package_, applied_));
    drive(dut_->i_mode, pack(package_, mode));
    dut_->i_rst_n = !in.reset;
    dut_->i_res_valid = in.res;
    dut_->i_residual = static_cast<uint32_t>(in.residual) & 0xfffff;
    dut_->i_res_idx = residuals_in_ & 0xff;
    dut_->i_norm_shift = norm_shift;
    dut_->i_freeze = freeze;
    dut_->i_g_release = g_release;
    dut_->i_g_steer = g_steer != 0;
    dut_->i_g_steer_up = g_steer > 0;
    dut_->i_snap_hold = snap_hold;
    dut_->i_slice_switch = in.slice_switch;
    dut_->i_slice_switch_idx = in.switch_idx & 0xff;
    dut_->i_snap_rd = snap_rd;
    dut_->i_snap_addr = snap_addr;
    dut_->i_clk = 0;
    dut_->eval();
    dut_->i_clk = 1;
    dut_->eval();
    context_.timeInc(1);

    if (in.reset) {
      residuals_in_ = 0;
    } else if (in.res) {
      ++residuals_in_;
    }
    in_reset_ = in.reset;
    started_ = started_ || in.reset;
    ++cycle_;
  }

  void idle(int count = 1) {
    for (int i = 0; i < count && !watchdog_; ++i) tick(Pulses());
  }

  void reset(int low = 3) {
    Pulses p;
    p.reset = true;
    for (int i = 0; i < low; ++i) tick(p);
    symbols_.clear();
    decisions.clear();
    outputs.clear();
    first_symbol_ = 0;
  }

  // One residual after a random gap, with an optional slicer switch pulse at
  // a random cycle of the gap.
  void slot(bool slice_switch = false, int switch_idx = 0) {
    int gap = std::uniform_int_distribution<int>(spacing_low, spacing_high)(rng_);
    next_res_ = cycle_ + gap - 1;
    int switch_at = std::uniform_int_distribution<int>(1, gap)(rng_);
    for (int i = 1; i <= gap && !watchdog_; ++i) {
      Pulses p;
      if (slice_switch && i == switch_at) {
        p.slice_switch = true;
        p.switch_idx = switch_idx;
      }
      if (i == gap) {
        p.res = true;
        p.residual = next_residual();
      }
      tick(p);
    }
  }

  void run(int count, const std::function<void(int)>& each = nullptr) {
    for (int i = 0; i < count && !watchdog_; ++i) {
      if (each) each(i);
      slot();
    }
  }

  // Symbol sent at the residual index that decision n cursors on.
  int sent(uint64_t n) const {
    int64_t t = static_cast<int64_t>(n) - channel.cursor;
    if (t < static_cast<int64_t>(first_symbol_) || t >= static_cast<int64_t>(symbols_.size())) return 0;
    return symbols_[t];
  }
  uint64_t residual_count() const { return residuals_; }

  // Decision errors and slicer SNR over the last count decisions, from the model.
  struct Quality {
    int errors = 0;
    double snr_db = 0.0;
  };
  Quality quality(int count) const {
    Quality q;
    double signal = 0.0, noise = 0.0;
    int total = static_cast<int>(decisions.size());
    int first = std::max(0, total - count);
    for (int i = first; i < total; ++i) {
      const DfeDecision& d = decisions[i];
      uint64_t n = decision_index(i);
      if (d.level != sent(n)) ++q.errors;
      signal += static_cast<double>(d.level) * d.level * kLevelScale * kLevelScale;
      noise += static_cast<double>(d.err) * d.err;
    }
    q.snr_db = 10.0 * std::log10(signal / std::max(noise, 1.0));
    return q;
  }

  void snapshot_all() {
    bool reads = snap_reads, any = snap_any_time;
    snap_reads = true;
    snap_any_time = true;
    snap_next_ = 0;
    idle(128 + kSnapReadLatency + 1);
    snap_reads = reads;
    snap_any_time = any;
  }

  uint64_t compared() const { return compared_; }
  uint64_t snaps() const { return snaps_; }
  int sat_count(int which) const { return sat_counts_[which]; }

  void finish() {
    idle(kDfeDecLatency + 4);
    checks.expect(decision_queue_.empty(), "every decision due came out");
#if VM_COVERAGE
    context_.coveragep()->write();
#endif
  }

  std::vector<DfeDecision> decisions;  // since the last reset

  // The unit's own outputs at each decision since the last reset, with the last snapshot word read
  // after that decision's pass had updated.
  struct Seen {
    int64_t level = 0, z = 0, err = 0, x_cursor = 0, cm1 = 0, g = 0;
    bool snapped = false;
    int snap_addr = 0;
    int64_t snap_word = 0;
  };
  std::vector<Seen> outputs;

 private:
  struct DueFlag {
    uint64_t due;
    bool value;
  };
  struct DueSnap {
    uint64_t due;
    uint32_t value;
    int addr;
    uint64_t issued;
  };

  // Decision i since reset cursors on residual i of the same count.
  uint64_t decision_index(int i) const { return static_cast<uint64_t>(i); }

  int random_level(int constellation) {
    int size = 2 << constellation;
    int i = std::uniform_int_distribution<int>(0, size - 1)(rng_);
    return (2 * i - size + 1) * 32 / size;
  }

  int64_t next_residual() {
    symbols_.push_back(constant_level ? constant_level : random_level(tx_const));
    int64_t t = static_cast<int64_t>(symbols_.size()) - 1;
    double x = 0.0;
    for (size_t l = 0; l < channel.taps.size(); ++l) {
      int64_t s = t - static_cast<int64_t>(l);
      if (s >= 0) x += channel.taps[l] * symbols_[s];
    }
    x = x * channel.gain * kLevelScale + std::normal_distribution<double>(0.0, channel.noise)(rng_);
    if (impulse_left > 0) {
      x += impulse;
      --impulse_left;
    }
    // Line units before the shift of the normalization
    double r = x * std::pow(2.0, 4 - norm_shift) * overdrive;
    int64_t value = static_cast<int64_t>(std::llround(r));
    return std::min<int64_t>(std::max<int64_t>(value, -kLineMax - 1), kLineMax);
  }

  bool snap_window(const Pulses& in) {
    if (snap_any_time) return snap_hold && !in.res;
    return last_res_ != 0 && cycle_ >= last_res_ + 13 && cycle_ + 1 <= next_res_;
  }

  void observe() {
    if (!started_) return;
    std::string at = "cycle " + std::to_string(cycle_);
    if (in_reset_) checks.expect(!dut_->o_dec_valid, "no decision in reset, " + at);

    if (!satx_queue_.empty() && satx_queue_.front().due == cycle_) {
      checks.equal(dut_->o_sat_x, satx_queue_.front().value, "x saturation, " + at);
      satx_queue_.pop_front();
    } else if (!in_reset_) {
      checks.equal(dut_->o_sat_x, 0, "x saturation only after a residual, " + at);
    }

    bool valid = dut_->o_dec_valid;
    if (!decision_queue_.empty() && decision_queue_.front() == cycle_) {
      DfeDecision d = model_.take();
      decisions.push_back(d);
      decision_queue_.pop_front();
      at = "decision " + std::to_string(d.idx) + " " + at;
      if (checks.expect(valid, "decision valid, " + at)) {
        ++compared_;
        checks.equal(sign_extend(dut_->o_dec_level, 6), d.level, "level, " + at);
        checks.equal(dut_->o_dec_idx, d.idx, "index, " + at);
        checks.equal(dut_->o_dec_data_const, d.data_const, "data constellation flag, " + at);
        checks.equal(dut_->o_dec_const, d.constellation, "constellation, " + at);
        checks.equal(sign_extend(dut_->o_z, 16), d.z, "z, " + at);
        checks.equal(sign_extend(dut_->o_err, 16), d.err, "error, " + at);
        checks.equal(dut_->o_err_large, d.err_large, "large error, " + at);
        checks.equal(sign_extend(dut_->o_x_cursor, 16), d.x_cursor, "x cursor, " + at);
        checks.equal(sign_extend(dut_->o_cm1, 16), d.cm1, "c[-1], " + at);
        checks.equal(dut_->o_g, d.g, "g, " + at);
        checks.equal(dut_->o_g_exp, d.g_exp, "g exponent, " + at);
        const bool seen[6] = {static_cast<bool>(dut_->o_sat_u),   static_cast<bool>(dut_->o_sat_z),
                              static_cast<bool>(dut_->o_sat_err), static_cast<bool>(dut_->o_sat_ffe),
                              static_cast<bool>(dut_->o_sat_fbf), static_cast<bool>(dut_->o_sat_g)};
        const bool expected[6] = {d.sat_u, d.sat_z, d.sat_err, d.sat_ffe, d.sat_fbf, d.sat_g};
        const char* names[6] = {"u", "z", "error", "FFE", "FBF", "g"};
        for (int i = 0; i < 6; ++i) {
          checks.equal(seen[i], expected[i], std::string(names[i]) + " saturation, " + at);
          if (seen[i]) ++sat_counts_[i];
        }
        last_ = d;
        have_decision_ = true;
        Seen unit;
        unit.level = sign_extend(dut_->o_dec_level, 6);
        unit.z = sign_extend(dut_->o_z, 16);
        unit.err = sign_extend(dut_->o_err, 16);
        unit.x_cursor = sign_extend(dut_->o_x_cursor, 16);
        unit.cm1 = sign_extend(dut_->o_cm1, 16);
        unit.g = dut_->o_g;
        // Passes write their coefficients up to T + 13.
        if (snap_valid_ && last_snap_.issued >= last_res_ + 13) {
          unit.snapped = true;
          unit.snap_addr = last_snap_.addr;
          unit.snap_word = static_cast<int32_t>(last_snap_.value);
        }
        outputs.push_back(unit);
      }
    } else {
      checks.expect(!valid, "no unexpected decision, " + at);
      checks.expect(!dut_->o_sat_u && !dut_->o_sat_z && !dut_->o_sat_err && !dut_->o_sat_ffe &&
                        !dut_->o_sat_fbf && !dut_->o_sat_g,
                    "saturation pulses only with a decision, " + at);
      if (have_decision_ && !in_reset_) {
        checks.equal(sign_extend(dut_->o_dec_level, 6), last_.level, "level held, " + at);
        checks.equal(sign_extend(dut_->o_z, 16), last_.z, "z held, " + at);
      }
    }

    if (!snap_queue_.empty() && snap_queue_.front().due == cycle_) {
      DueSnap s = snap_queue_.front();
      snap_queue_.pop_front();
      ++snaps_;
      checks.equal(dut_->o_snap_data, s.value, "snapshot word " + std::to_string(s.addr) + ", " + at);
      last_snap_ = {s.due, static_cast<uint32_t>(dut_->o_snap_data), s.addr, s.issued};
      snap_valid_ = true;
    }
  }

  Options options_;
  VerilatedContext context_;
  std::unique_ptr<Vgdf_dfe> dut_;
  Package package_;
  DfeModel model_;
  std::mt19937_64 rng_;
  Cfg staged_, applied_;
  uint64_t cycle_ = 0;
  bool watchdog_ = false;
  bool in_reset_ = false;
  bool started_ = false;
  uint64_t last_res_ = 0;
  uint64_t next_res_ = 0;
  uint64_t residuals_ = 0;
  uint64_t residuals_in_ = 0;
  uint64_t first_symbol_ = 0;
  std::vector<int> symbols_;
  std::deque<uint64_t> decision_queue_;  // o_dec_valid cycles
  std::deque<DueFlag> satx_queue_;
  std::deque<DueSnap> snap_queue_;
  DfeDecision last_;
  bool have_decision_ = false;
  int snap_next_ = 0;
  DueSnap last_snap_{};
  bool snap_valid_ = false;
  uint64_t compared_ = 0, snaps_ = 0;
  int sat_counts_[6] = {0, 0, 0, 0, 0, 0};
};

void gears(DfeBench& bench, int i, int step) { bench.mode.dfe_gear = std::min(3, i / step); }

// Trains on 2-PAM from reset and reports the model's decision errors and SNR.
DfeBench::Quality train(DfeBench& bench, int symbols) {
  bench.reset();
  bench.mode.phase = kPhase1;
  bench.tx_const = kPam2;
  bench.run(symbols, [&](int i) { gears(bench, i, symbols / 3); });
  return bench.quality(symbols / 4);
}

// Moves sender and slicer to the data constellation at a decision index some
// symbols ahead, the way the sequencer does after the far end's marker.
// Returns the index of the first decision that must use the data constellation.
uint64_t switch_constellation(DfeBench& bench, int constellation, int ahead) {
  bench.cfg.common.data_const = constellation;
  bench.stage();
  bench.mode.phase = kPhase4;
  bench.run(2);

  // The decision of index n cursors on the symbol sent with residual n - cursor,
  // which is still to come, so the pulse arms the switch ahead of its index.
  uint64_t next = bench.residual_count();
  uint64_t n = next + bench.channel.cursor + ahead;
  bench.slot(true, static_cast<int>(n & 0xff));
  for (int i = 1; i < ahead; ++i) bench.slot();
  bench.tx_const = constellation;
  return n;
}

// The slicer changes exactly at the index the pulse named.
void check_switch_index(DfeBench& bench, uint64_t n) {
  const std::vector<DfeDecision>& d = bench.decisions;
  bool seen = n >= 1 && n < d.size();
  bench.checks.expect(seen && !d[n - 1].data_const && d[n].data_const,
                      "slicer switched exactly at decision " + std::to_string(n));
}

// TESTS

// The reference channel with precursor and postcursor taps: FFE, FBF and g
// converge on 2-PAM, then the slicer moves to each data constellation.
void dfe_converge(DfeBench& bench) {
  bench.channel.noise = 8.0;
  DfeBench::Quality q = train(bench, 9000);
  bench.checks.equal(q.errors, 0, "decision errors after 2-PAM training");
  bench.checks.expect(q.snr_db > 30.0, "slicer SNR after training " + fixed(q.snr_db) + " dB");
  double g = bench.model().g_visible() / 4096.0;
  bench.checks.expect(std::fabs(g * bench.channel.gain - 1.0) < 0.1,
                      "g " + std::to_string(g) + " against the channel's 1 / " + std::to_string(bench.channel.gain));
  double cm1 = bench.model().c_visible(1) / 16384.0;
  bench.checks.expect(cm1 > 0.1 && cm1 < 0.2, "c[-1] " + std::to_string(cm1) + " against 0.15 that cancels the precursor -0.15");
  double b1 = bench.model().b_visible(1) / (kLevelScale * (1 << kFbfFrac));
  bench.checks.expect(std::fabs(b1 - 0.4) < 0.1, "b[1] " + std::to_string(b1) + " against the postcursor 0.4");

  for (int constellation = kPam4; constellation <= kPam32; ++constellation) {
    uint64_t n = switch_constellation(bench, constellation, 30);
    bench.run(1500);
    check_switch_index(bench, n);
    DfeBench::Quality data = bench.quality(1000);
    bench.checks.equal(data.errors, 0, "decision errors on PAM-" + std::to_string(2 << constellation));
    bench.checks.expect(bench.decisions.back().data_const, "slicer on the data constellation");
    // Back to 2-PAM through a phase that clears the data flag
    bench.mode.phase = kPhase3a;
    bench.tx_const = kPam2;
    bench.run(100);
  }
  bench.snap_hold = true;
  bench.run(2);
  bench.snapshot_all();
  bench.snap_hold = false;
  bench.run(5);
}

// Random channels with precursor and postcursor ISI and a few dB of noise
// margin, every constellation, coefficients read between passes.
void dfe_channels(DfeBench& bench) {
  bench.spacing_low = 40;
  bench.spacing_high = 44;
  bench.snap_reads = true;
  for (int c = 0; c < 3; ++c) {
    bench.channel.random(bench.rng(), 0.5);
    bench.channel.gain = std::uniform_real_distribution<double>(0.75, 1.35)(bench.rng());
    bench.channel.noise = 6.0;
    DfeBench::Quality q = train(bench, 6000);
    bench.checks.equal(q.errors, 0, "decision errors after training on channel " + std::to_string(c));
    std::printf("channel %d: gain %.2f, SNR %.1f dB\n", c, bench.channel.gain, q.snr_db);
    int constellation = kPam4 + c;
    uint64_t n = switch_constellation(bench, constellation, 40);
    bench.run(1200);
    check_switch_index(bench, n);
    DfeBench::Quality data = bench.quality(800);
    bench.checks.equal(data.errors, 0, "decision errors on PAM-" + std::to_string(2 << constellation));
  }
  bench.checks.expect(bench.snaps() > 1000, "coefficients read between passes");
  bench.snap_reads = false;
}

// Freeze, snapshot hold, large-error gating, leakage, adapt bits, the clear
// on the quiet phase and saturation of every kind that can occur.
void dfe_controls(DfeBench& bench) {
  bench.spacing_low = 23;
  bench.spacing_high = 30;
  train(bench, 3000);
  bench.freeze = true;
  bench.run(100);
  bench.freeze = false;
  bench.snap_hold = true;
  bench.run(100);
  bench.snap_hold = false;

  // Large-error gating with an impulse on the line, with and without burst_arm
  bench.cfg.dfe.err_large = 3000;
  bench.stage();
  for (int armed = 0; armed < 2; ++armed) {
    bench.mode.burst_arm = armed;
    bench.impulse = 20000;
    bench.impulse_left = 3;
    bench.run(200);
  }
  bench.cfg.dfe.err_large = 0x7fff;
  bench.stage();

  // Each adapt bit alone, and every gear
  for (int bits = 0; bits < 8; ++bits) {
    bench.mode.ffe_adapt = bits & 1;
    bench.mode.fbf_adapt = (bits >> 1) & 1;
    bench.mode.g_adapt = (bits >> 2) & 1;
    bench.mode.dfe_gear = bits % 4;
    bench.run(40);
  }
  bench.mode.ffe_adapt = bench.mode.fbf_adapt = bench.mode.g_adapt = 1;

  // Leakage
  const int leaks[][2] = {{1, 10}, {3, 6}, {50, 2}, {255, 0}};
  for (const auto& l : leaks) {
    bench.cfg.dfe.leak_interval = l[0];
    bench.cfg.dfe.leak_shift = l[1];
    bench.stage();
    bench.run(120);
  }
  bench.cfg.dfe.leak_interval = 0;
  bench.stage();

  // Data-mode settling: levels of 256, 512 and 1024 passes, a freeze holds it, a lower gear restarts it
  bench.cfg.dfe.settle_max = 3;
  bench.cfg.dfe.settle_time = 1;
  bench.cfg.dfe.leak_interval = 8;
  bench.stage();
  bench.mode.phase = kPhase4;
  bench.mode.dfe_gear = 3;
  bench.run(1000);
  bench.checks.equal(bench.model().settle_shift(), 2, "settle shift after 1,000 passes at gear 3 in data mode");
  bench.freeze = true;
  bench.run(40);
  bench.checks.equal(bench.model().settle_shift(), 2, "settle shift held through a freeze");
  bench.freeze = false;
  bench.run(1000);
  bench.checks.equal(bench.model().settle_shift(), 3, "settle shift at its limit");
  bench.mode.dfe_gear = 2;
  bench.run(3);
  bench.checks.equal(bench.model().settle_shift(), 0, "settle shift restarted at gear 2");
  bench.mode.dfe_gear = 3;
  bench.mode.phase = kPhase3b;
  bench.run(300);
  bench.checks.equal(bench.model().settle_shift(), 0, "no settling in phase 3B");
  bench.mode.phase = kPhase1;
  bench.cfg.dfe.settle_max = 0;
  bench.cfg.dfe.leak_interval = 0;
  bench.stage();

  // Quiet phase clears to g_init, then training again
  bench.cfg.dfe.g_init = 3000;
  bench.stage();
  bench.run(2);
  bench.mode.phase = kPhaseQuiet;
  bench.run(5);
  bench.checks.equal(bench.model().g_visible(), 3000, "g cleared to g_init in the quiet phase");
  bench.mode.phase = kPhase1;
  bench.run(1500, [&](int i) { gears(bench, i, 500); });

  // Saturation: normalization and u from a large residual, coefficients and
  // g from a gear without a shift
  bench.overdrive = 8.0;
  bench.run(60);
  bench.overdrive = 1.0;

  // FFE coefficients: a constant symbol with g at its smallest leaves the
  // error positive, so every c[-i] climbs to its limit.
  bench.cfg.dfe.ffe_mu_shift[0] = 0;
  bench.cfg.dfe.g_init = 1;
  bench.stage();
  bench.mode.phase = kPhaseQuiet;
  bench.run(3);
  bench.mode.phase = kPhase1;
  bench.mode.dfe_gear = 0;
  bench.mode.fbf_adapt = 0;
  bench.mode.g_adapt = 0;
  bench.constant_level = 16;
  bench.overdrive = 3.0;
  bench.run(400);
  bench.overdrive = 1.0;

  // g: a channel gain of 0.04 needs g = 25, past its Q4.12 range. The
  // constant symbol keeps the uncorrected ISI from flipping the error sign.
  bench.cfg.dfe.g_init = 0xffff;
  bench.stage();
  bench.mode.phase = kPhaseQuiet;
  bench.run(3);
  bench.mode.phase = kPhase1;
  bench.mode.ffe_adapt = 0;
  bench.channel.gain = 0.04;
  bench.run(kFfeTaps + 2);  // flush the overdriven samples from the window
  bench.cfg.dfe.g_mu_shift[0] = 0;
  bench.stage();
  bench.mode.g_adapt = 1;
  bench.run(300);
  bench.constant_level = 0;
  bench.channel.gain = 0.8;

  // The FBF limit lies beyond any z the unit can form (32767 z LSB per
  // level unit), so it is not reached here.
  const char* names[6] = {"u", "z", "error", "FFE", "FBF", "g"};
  for (int i : {0, 1, 3, 5})
    bench.checks.expect(bench.sat_count(i) > 0, std::string(names[i]) + " saturation reached and pulsed");
}

// Normalization shifts from 0 to 15 on a trained equalizer.
void dfe_norm(DfeBench& bench) {
  bench.channel.noise = 4.0;
  train(bench, 3000);
  for (int s = 0; s < 16; ++s) {
    bench.norm_shift = s;
    bench.run(60);
  }
  bench.norm_shift = 4;
  bench.run(200);
  DfeBench::Quality q = bench.quality(150);
  bench.checks.equal(q.errors, 0, "decision errors after the shift sweep");
}

// Shortest spacing of the block, 23 clocks, without a gap.
void dfe_spacing(DfeBench& bench) {
  bench.spacing_low = bench.spacing_high = kBlockSpacing;
  DfeBench::Quality q = train(bench, 3000);
  bench.checks.equal(q.errors, 0, "decision errors at spacing 23");
  uint64_t n = switch_constellation(bench, kPam8, 30);
  bench.run(600);
  check_switch_index(bench, n);
  bench.checks.equal(bench.quality(300).errors, 0, "decision errors on PAM-8 at spacing 23");
}

// The unit's own shortest spacing, 21 clocks.
void dfe_spacing_unit(DfeBench& bench) {
  bench.spacing_low = bench.spacing_high = kUnitSpacing;
  DfeBench::Quality q = train(bench, 2000);
  bench.checks.equal(q.errors, 0, "decision errors at spacing 21");
}

// Reset at several clocks of a pass, with a residual in the first cycle after it.
void dfe_reset(DfeBench& bench) {
  bench.spacing_low = 23;
  bench.spacing_high = 28;
  train(bench, 600);
  for (int offset : {1, 2, 7, 13, 20, 21}) {
    bench.slot();
    bench.idle(offset - 1);
    bench.reset(1 + offset % 3);
    DfeBench::Pulses first;
    first.res = true;
    first.residual = 4000;
    bench.tick(first);
    bench.run(300, [&](int i) { gears(bench, i, 100); });
    bench.checks.expect(!bench.decisions.empty(), "decisions after reset at pass clock " + std::to_string(offset));
  }
}

// Random spacing, modes, switches and controls over a long run.
void dfe_random(DfeBench& bench) {
  std::mt19937_64& rng = bench.rng();
  std::uniform_int_distribution<int> pick(0, 99);
  bench.channel.random(rng, 0.4);
  train(bench, 2000);
  for (int block = 0; block < 40; ++block) {
    bench.spacing_low = std::uniform_int_distribution<int>(23, 30)(rng);
    bench.spacing_high = bench.spacing_low + std::uniform_int_distribution<int>(0, 20)(rng);
    bench.mode.phase = pick(rng) < 5 ? kPhaseQuiet : std::uniform_int_distribution<int>(1, 5)(rng);
    bench.mode.dfe_gear = std::uniform_int_distribution<int>(0, 3)(rng);
    bench.mode.burst_arm = pick(rng) < 50;
    bench.mode.ffe_adapt = pick(rng) < 90;
    bench.mode.fbf_adapt = pick(rng) < 90;
    bench.mode.g_adapt = pick(rng) < 90;
    bench.cfg.common.data_const = std::uniform_int_distribution<int>(0, 7)(rng);
    bench.cfg.dfe.err_large = std::uniform_int_distribution<int>(500, 0xffff)(rng);
    bench.cfg.dfe.leak_interval = pick(rng) < 30 ? std::uniform_int_distribution<int>(1, 60)(rng) : 0;
    bench.cfg.dfe.leak_shift = std::uniform_int_distribution<int>(4, 20)(rng);
    bench.cfg.dfe.settle_max = std::uniform_int_distribution<int>(0, 7)(rng);
    bench.cfg.dfe.settle_time = std::uniform_int_distribution<int>(0, 1)(rng);
    bench.cfg.dfe.g_init = std::uniform_int_distribution<int>(2048, 8192)(rng);
    bench.stage();
    bench.norm_shift = pick(rng) < 80 ? 4 : std::uniform_int_distribution<int>(0, 15)(rng);
    bench.tx_const = pick(rng) < 70 ? kPam2 : std::uniform_int_distribution<int>(1, 4)(rng);
    for (int i = 0; i < 100; ++i) {
      bench.freeze = pick(rng) < 5;
      bench.g_release = pick(rng) < 5;
      bench.g_steer = pick(rng) < 5 ? (pick(rng) < 50 ? 1 : -1) : 0;
      bench.snap_hold = pick(rng) < 5;
      if (pick(rng) < 3) {
        bench.impulse = std::uniform_int_distribution<int>(-60000, 60000)(rng);
        bench.impulse_left = 2;
      }
      if (pick(rng) < 2) {
        int idx = static_cast<int>(bench.residual_count() + std::uniform_int_distribution<int>(-40, 200)(rng));
        bench.slot(true, idx & 0xff);
      } else {
        bench.slot();
      }
    }
    if (pick(rng) < 5) bench.reset();
  }
  bench.freeze = false;
  bench.g_release = false;
  bench.g_steer = 0;
  bench.snap_hold = false;
}

// A 3 dB level step during a burst freeze: only a released g may move, on large errors as well,
// and it must follow within 2,000 decisions while the FFE and FBF keep their values.
void dfe_gain_release(DfeBench& bench) {
  bench.channel.noise = 8.0;
  train(bench, 9000);
  bench.mode.dfe_gear = 3;
  bench.mode.burst_arm = 1;
  bench.cfg.dfe.err_large = 0x0800;  // 4 levels, so that the step's errors are large
  bench.stage();
  bench.run(200);
  const int64_t g_before = bench.model().g_visible();
  const int64_t cm1_before = bench.model().c_visible(1);
  const int64_t b1_before = bench.model().b_visible(1);

  constexpr double kStep = 1.4125;
  bench.overdrive = kStep;
  bench.freeze = true;
  bench.run(400);
  bench.checks.equal(bench.model().g_visible(), g_before, "g held by the freeze after the level step");

  bench.g_release = true;
  bench.run(2000);
  bench.g_release = false;
  bench.run(50);
  bench.freeze = false;
  const double ratio = static_cast<double>(bench.model().g_visible()) / static_cast<double>(g_before);
  std::printf("result: g ratio %.4f after the release against %.4f\n", ratio, 1.0 / kStep);
  bench.checks.expect(std::fabs(ratio * kStep - 1.0) < 0.05,
                      "released g follows the step, g ratio " + fixed(ratio) + " against " + fixed(1.0 / kStep));
  bench.checks.equal(bench.model().c_visible(1), cm1_before, "c[-1] held through the release");
  bench.checks.equal(bench.model().b_visible(1), b1_before, "b[1] held through the release");
  bench.checks.equal(bench.quality(50).errors, 0, "decision errors after the release");

  // Snapshot hold still stops a released g
  bench.g_release = true;
  bench.freeze = true;
  bench.overdrive = 1.0;
  bench.snap_hold = true;
  const int64_t g_held = bench.model().g_visible();
  bench.run(300);
  bench.checks.equal(bench.model().g_visible(), g_held, "released g held by the snapshot hold");
  bench.snap_hold = false;
  bench.run(2000);
  bench.checks.expect(std::fabs(static_cast<double>(bench.model().g_visible()) / g_before - 1.0) < 0.05,
                      "released g returns after the step down");
  bench.g_release = false;
  bench.freeze = false;
  bench.run(200);
  bench.checks.equal(bench.quality(150).errors, 0, "decision errors after the step down");

  // The same step down in PAM-4, where the outer levels pass the inner decision boundary
  uint64_t n = switch_constellation(bench, kPam4, 40);
  bench.run(2000);
  check_switch_index(bench, n);
  const int64_t g_pam4 = bench.model().g_visible();
  bench.overdrive = 1.0 / kStep;
  bench.freeze = true;
  bench.g_release = true;
  bench.run(2000);
  bench.g_release = false;
  bench.freeze = false;
  bench.run(50);
  const double rise = static_cast<double>(bench.model().g_visible()) / static_cast<double>(g_pam4);
  std::printf("result: g ratio %.4f after the PAM-4 step down against %.4f\n", rise, kStep);
  bench.checks.expect(std::fabs(rise / kStep - 1.0) < 0.05, "released g follows a PAM-4 step down, ratio " + fixed(rise));
  bench.overdrive = 1.0;

  bench.freeze = true;
  bench.g_release = true;
  bench.run(2000);
  bench.g_release = false;
  bench.freeze = false;

  // Gear 3 follows a 0.5 dB step by its relative step of 2^-14, without a release
  constexpr double kSmallStep = 1.0593;
  const int64_t g_level = bench.model().g_visible();
  bench.cfg.dfe.g_mu_shift[3] = 5;
  bench.stage();
  bench.overdrive = kSmallStep;
  bench.run(8000);
  const double back = static_cast<double>(bench.model().g_visible()) / static_cast<double>(g_level);
  std::printf("result: g ratio %.4f after 8,000 decisions at gear 3 against %.4f\n", back, 1.0 / kSmallStep);
  bench.checks.expect(std::fabs(back * kSmallStep - 1.0) < 0.01, "gear 3 follows a 0.5 dB step, g ratio " + fixed(back));
  bench.checks.equal(bench.quality(150).errors, 0, "decision errors after g followed at gear 3");

  // Past its useful range the shift rounds the step to zero below g = 2.0
  bench.cfg.dfe.g_mu_shift[3] = 13;
  bench.stage();
  bench.run(10);
  const int64_t g_fixed = bench.model().g_visible();
  bench.run(500);
  if (g_fixed < 8192 - 64)
    bench.checks.equal(bench.model().g_visible(), g_fixed, "gear 3 step of g zero at shift 13 below g = 2.0");
  else
    bench.checks.expect(bench.model().g_visible() != g_fixed, "gear 3 step of g moves g at shift 13 from g = 2.0");
}

int64_t floor_div(int64_t a, int64_t b) { return a >= 0 ? a / b : -((-a + b - 1) / b); }

// A step of d stored LSB moves the visible value, the stored one shifted right by 8, by exactly d / 256
// when d is a multiple of 256, and otherwise by floor(d / 256) or one more, as the low bits carry.
bool visible_step(int64_t seen, int64_t d) {
  const int64_t low = floor_div(d, 256);
  return seen == low || (d % 256 != 0 && seen == low + 1);
}

// R(v, mu), rounded half away from zero
int64_t rounded_step(int64_t v, int mu) {
  if (mu == 0) return v;
  const int64_t magnitude = ((v < 0 ? -v : v) + (int64_t{1} << (mu - 1))) >> mu;
  return v < 0 ? -magnitude : magnitude;
}

struct ReleasedCounts {
  int outside = 0;        // passes after a decision beyond the outer boundary
  int outside_moved = 0;  // of them, passes that moved g
  int inside = 0;         // passes that took the released step
  int b_checked = 0;
};

// Pass n of the unit's outputs against the released update of g, which gear 2 with the release and the
// steer low also takes, and the sign-error steps of c[-1] and b[1] at the given gear.
void check_released_passes(DfeBench& bench, size_t first, size_t end, int gear, bool filters_held,
                           ReleasedCounts& counts) {
  const std::vector<DfeBench::Seen>& seen = bench.outputs;
  end = std::min(end, seen.size());
  for (size_t n = std::max<size_t>(first, 2); n < end; ++n) {
    const DfeBench::Seen& before = seen[n - 1];
    const DfeBench::Seen& now = seen[n];
    const std::string at = "pass " + std::to_string(n);
    const int s = before.err > 0 ? 1 : (before.err < 0 ? -1 : 0);

    // g: held after a clamped decision, otherwise sign(e) sign(u) (G >> 9), which is the visible g halved
    const int64_t q = before.z >> 14;
    const int64_t dg = now.g - before.g;
    if (q < -1 || q > 0) {
      bench.checks.equal(dg, 0, "g after z " + std::to_string(before.z) + " beyond the outer boundary, " + at);
      ++counts.outside;
      counts.outside_moved += dg != 0;
    } else if (s != 0) {
      const int64_t step = before.g / 2;
      const bool taken = visible_step(dg, step) || visible_step(dg, -step);
      bench.checks.expect(taken && dg != 0, "g moved by its released step, " + std::to_string(dg) + " from " +
                                                std::to_string(before.g) + ", " + at);
      ++counts.inside;
    }

    // c[-1] on x[n] and b[1] on a[n - 2]
    const int64_t dc = now.cm1 - before.cm1;
    const int64_t dc_rule = s * rounded_step(now.x_cursor, bench.cfg.dfe.ffe_mu_shift[gear]);
    if (filters_held) {
      bench.checks.equal(dc, 0, "c[-1] held, " + at);
    } else {
      bench.checks.expect(visible_step(dc, dc_rule), "c[-1] stepped by x[n], " + std::to_string(dc) + " for x " +
                                                        std::to_string(now.x_cursor) + ", " + at);
    }
    if (now.snapped && before.snapped) {
      const int64_t db = now.snap_word - before.snap_word;
      const int64_t db_rule = -s * rounded_step(seen[n - 2].level * 4096, bench.cfg.dfe.fbf_mu_shift[gear]);
      bench.checks.expect(filters_held ? db == 0 : visible_step(db, db_rule),
                          "b[1] step " + std::to_string(db) + ", " + at);
      ++counts.b_checked;
    }
  }
}

// Gear 2 of a receive-alone stage and a released g at gears 2 and 3: the pass after a decision beyond the
// outer boundary keeps g while c and b update, and inside the boundary g steps through a freeze and
// through large errors under burst_arm.
void dfe_gear2_outside(DfeBench& bench) {
  constexpr int kSnapB1 = kFfeTaps - 1;
  bench.channel.noise = 8.0;
  train(bench, 9000);
  bench.mode.dfe_gear = 2;
  // The gear-0 shifts of the training, so that the steps of c[-1] and b[1] show in their visible bits
  for (int gear = 2; gear <= 3; ++gear) {
    bench.cfg.dfe.ffe_mu_shift[gear] = bench.cfg.dfe.ffe_mu_shift[0];
    bench.cfg.dfe.fbf_mu_shift[gear] = bench.cfg.dfe.fbf_mu_shift[0];
  }
  bench.stage();
  bench.snap_reads = true;
  bench.snap_only = kSnapB1;
  bench.run(30);
  bench.checks.expect(bench.model().g_visible() > bench.cfg.dfe.g_init,
                      "g above g_init, so the floor of half g_init stays out of reach");

  // Impulses that clamp the slicer, free filters
  ReleasedCounts free;
  size_t first = bench.outputs.size() + 1;
  for (int k = 0; k < 12; ++k) {
    bench.impulse = k % 2 ? -30000 : 30000;
    bench.impulse_left = 1;
    bench.run(30);
  }
  bench.idle(kDfeDecLatency + 1);
  check_released_passes(bench, first, bench.outputs.size(), 2, false, free);
  std::printf("result: %d passes after a decision beyond the outer boundary, %d of them moved g, %d released steps of g, "
              "%d b[1] steps\n", free.outside, free.outside_moved, free.inside, free.b_checked);
  bench.checks.expect(free.outside >= 12 && free.inside > 200 && free.b_checked > 200,
                      "clamped decisions and released steps of g at gear 2");

  // Freeze, then large errors under burst_arm, with one impulse each
  for (int kind = 0; kind < 2; ++kind) {
    ReleasedCounts held;
    bench.freeze = kind == 0;
    bench.mode.burst_arm = kind == 1;
    bench.cfg.dfe.err_large = kind == 1 ? 0 : 0x7fff;  // every nonzero error is large
    bench.stage();
    bench.run(1);
    first = bench.outputs.size() + 1;
    bench.run(40);
    bench.impulse = 30000;
    bench.impulse_left = 1;
    bench.run(40);
    bench.idle(kDfeDecLatency + 1);
    check_released_passes(bench, first, bench.outputs.size(), 2, true, held);
    std::printf("result: %s, %d passes after a clamped decision, %d of them moved g, %d released steps of g\n",
                kind == 0 ? "freeze" : "large errors under burst_arm", held.outside, held.outside_moved, held.inside);
    bench.checks.expect(held.outside >= 1 && held.inside > 50,
                        std::string("released steps of g through ") + (kind == 0 ? "the freeze" : "large errors"));
  }
  bench.freeze = false;
  bench.mode.burst_arm = 0;
  bench.cfg.dfe.err_large = 0x7fff;
  bench.stage();

  // RELEASED G
  // Freeze and burst_arm are low here, so the ordinary enable alone would move g after a clamped decision.
  for (int gear = 2; gear <= 3; ++gear) {
    ReleasedCounts free_released;
    bench.mode.dfe_gear = gear;
    bench.g_release = true;
    bench.run(1);
    first = bench.outputs.size() + 1;
    for (int k = 0; k < 6; ++k) {
      bench.impulse = k % 2 ? -30000 : 30000;
      bench.impulse_left = 1;
      bench.run(30);
    }
    bench.idle(kDfeDecLatency + 1);
    check_released_passes(bench, first, bench.outputs.size(), gear, false, free_released);
    std::printf("result: released at gear %d, %d passes after a clamped decision, %d of them moved g, "
                "%d released steps of g, %d b[1] steps\n",
                gear, free_released.outside, free_released.outside_moved, free_released.inside,
                free_released.b_checked);
    bench.checks.expect(free_released.outside >= 6 && free_released.inside > 100 && free_released.b_checked > 100,
                        "clamped decisions and released steps of g with the release at gear " + std::to_string(gear));

    ReleasedCounts frozen_released;
    bench.freeze = true;
    bench.run(1);
    first = bench.outputs.size() + 1;
    bench.run(60);
    bench.idle(kDfeDecLatency + 1);
    check_released_passes(bench, first, bench.outputs.size(), gear, true, frozen_released);
    std::printf("result: released and frozen at gear %d, %d released steps of g\n", gear, frozen_released.inside);
    bench.checks.expect(frozen_released.outside == 0 && frozen_released.inside > 40,
                        "released steps of g through the freeze at gear " + std::to_string(gear));
    bench.freeze = false;
    bench.g_release = false;
  }
  bench.snap_reads = false;
  bench.snap_only = -1;
  bench.run(20);
}

// Share of the decisions from first on whose z lay beyond the outer 2-PAM boundary
double outside_share(const DfeBench& bench, size_t first) {
  const std::vector<DfeDecision>& d = bench.decisions;
  int outside = 0;
  for (size_t i = first; i < d.size(); ++i) outside += (d[i].z >> 14) < -1 || (d[i].z >> 14) > 0;
  return d.size() > first ? static_cast<double>(outside) / static_cast<double>(d.size() - first) : 0.0;
}

// Gear 2 of a receive-alone stage on a silent line, at the release's register values: noise alone at
// 13.6 dB below the far end raises g, and the far end's 2-PAM must then bring g back within the gear.
// The recovery checks fail while review finding R169 stands.
void dfe_gear2_noise(DfeBench& bench) {
  constexpr int kSilent = 20000;
  constexpr int kArrived = 12000;
  bench.cfg.dfe.ffe_mu_shift = {1, 1, 2, 6};
  bench.cfg.dfe.fbf_mu_shift = {4, 5, 6, 10};
  bench.cfg.dfe.g_mu_shift = {4, 5, 6, 5};
  bench.cfg.dfe.leak_shift = 18;
  bench.cfg.dfe.leak_interval = 64;
  bench.cfg.dfe.g_init = 8192;
  bench.stage();
  bench.reset();
  bench.mode.phase = kPhase1;
  bench.mode.dfe_gear = 2;
  bench.tx_const = kPam2;

  // SILENT LINE
  const double far_gain = bench.channel.gain;
  bench.channel.gain = 0.0;
  bench.channel.noise = 1500.0;
  int64_t g_peak = 0;
  bench.run(kSilent, [&](int) { g_peak = std::max(g_peak, bench.model().g_visible()); });
  const int64_t g_silent = bench.model().g_visible();
  const double silent_outside = outside_share(bench, 1000);
  std::printf("result: silent line, g peak %lld, g %lld, %.3f of the decisions beyond the outer boundary\n",
              static_cast<long long>(g_peak), static_cast<long long>(g_silent), silent_outside);
  bench.checks.expect(g_silent > 2 * bench.cfg.dfe.g_init, "g rose on the silent line, " + std::to_string(g_silent));
  bench.checks.expect(silent_outside > 0.05 && silent_outside < 0.95,
                      "decisions on both sides of the outer boundary on the silent line, " + fixed(100.0 * silent_outside) + " %");

  // FAR END ARRIVES
  bench.channel.gain = far_gain;
  bench.channel.noise = 8.0;
  const size_t arrival = bench.decisions.size();
  for (int block = 0; block < kArrived / 2000; ++block) {
    const size_t first = bench.decisions.size();
    bench.run(2000);
    std::printf("result: %d decisions after the arrival, g %lld, c[-1] %lld, %.3f beyond the boundary, %d errors\n",
                (block + 1) * 2000, static_cast<long long>(bench.model().g_visible()),
                static_cast<long long>(bench.model().c_visible(1)), outside_share(bench, first),
                bench.quality(2000).errors);
  }
  const double g = bench.model().g_visible() / 4096.0;
  bench.checks.expect(bench.decisions.size() > arrival + kArrived / 2, "decisions after the arrival");
  bench.checks.expect(std::fabs(g * far_gain - 1.0) < 0.1,
                      "g back at the channel's 1 / " + fixed(far_gain) + " within gear 2, " + std::to_string(g));
  bench.checks.equal(bench.quality(1000).errors, 0, "decision errors at the end of gear 2");

  // Gear 3 steps g after every decision, so its figures show how long the stage takes to recover.
  bench.mode.dfe_gear = 3;
  for (int block = 0; block < 5; ++block) {
    const size_t first = bench.decisions.size();
    bench.run(6000);
    std::printf("result: %d decisions into gear 3, g %lld, c[-1] %lld, %.3f beyond the boundary, %d errors\n",
                (block + 1) * 6000, static_cast<long long>(bench.model().g_visible()),
                static_cast<long long>(bench.model().c_visible(1)), outside_share(bench, first),
                bench.quality(6000).errors);
  }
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
  }

  std::map<std::string, std::function<void(DfeBench&)>> tests = {
      {"dfe_converge", dfe_converge}, {"dfe_channels", dfe_channels}, {"dfe_controls", dfe_controls},
      {"dfe_norm", dfe_norm},         {"dfe_spacing", dfe_spacing},   {"dfe_reset", dfe_reset},
      {"dfe_spacing_unit", dfe_spacing_unit},
      {"dfe_random", dfe_random},
      {"dfe_gain_release", dfe_gain_release},
      {"dfe_gear2_outside", dfe_gear2_outside},
      {"dfe_gear2_noise", dfe_gear2_noise},
  };
  auto found = tests.find(options.test);
  if (found == tests.end()) {
    std::printf("FAIL: unknown test %s\n", options.test.c_str());
    return 2;
  }

  std::unique_ptr<DfeBench> bench;
  try {
    bench = std::make_unique<DfeBench>(options, argc, argv);
    std::printf("test %s, seed %llu\n", options.test.c_str(), (unsigned long long)options.seed);
    found->second(*bench);
    bench->finish();
  } catch (const std::exception& error) {
    std::printf("FAIL: %s\n", error.what());
    return 1;
  }

  std::printf("result: %llu cycles, %llu decisions compared, %llu coefficient reads\n",
              (unsigned long long)bench->cycle(), (unsigned long long)bench->compared(),
              (unsigned long long)bench->snaps());
  if (bench->failed() || bench->checks.count == 0) {
    std::printf("FAIL: %d of %d checks failed\n", bench->checks.failed, bench->checks.count);
    return 1;
  }
  std::printf("PASS: %d checks\n", bench->checks.count);
  return 0;
}
