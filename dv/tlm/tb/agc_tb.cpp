// Lockstep check of gdf_agc against the AGC model.
#include <cmath>
#include <cstdio>
#include <memory>
#include <random>
#include <string>

#include "Vgdf_agc.h"
#include "gdf_tlm_check.h"
#include "gdf_tlm_front.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using namespace gdf_tlm;

namespace {

constexpr int kClocksPerSymbol[8] = {24, 32, 40, 48, 64, 96, 128, 192};
constexpr double kMegabaud[8] = {4.0, 3.0, 2.4, 2.0, 1.5, 1.0, 0.75, 0.5};
constexpr double kPgaStepDb = 0.75;
constexpr double kAdcFullScale = 2048.0;

// Mean square of a Gaussian signal of the given RMS after the ADC clips it.
double clipped_power(double rms) {
  if (rms <= 0.0) return 0.0;
  const double a = kAdcFullScale / rms;
  const double density = std::exp(-0.5 * a * a) / std::sqrt(2.0 * M_PI);
  const double inside = std::erf(a / std::sqrt(2.0));
  return rms * rms * (inside - 2.0 * a * density) + kAdcFullScale * kAdcFullScale * (1.0 - inside);
}

double pga_gain(int code) { return std::pow(10.0, kPgaStepDb * code / 20.0); }

// Reset values of the AGC settings, with a shorter interval
Cfg reference_cfg() {
  Cfg cfg;
  cfg.agc.power_target = 1024;
  cfg.agc.hysteresis = 2;
  cfg.agc.interval = 64;
  cfg.agc.norm_target = 2048;
  cfg.agc.index_hysteresis = 2;
  return cfg;
}

// FAR END AFTER A QUIET STATE
// One end acquires on background noise alone until its loss-of-signal flag rises, waits
// with the AGC idle, and then the far end appears. The noise falls with the rate, so at
// the low rates the code tops out at 63, where the far end clips. The ADC power is a
// smoothed mean square of a Gaussian line signal at the code the unit drives, as the
// front end would report it.
struct FarEndCase {
  int rate;
  double noise_rms;  // line-referred, ADC LSB at code 0
  double far_rms;
};

int run_far_end_case(Vgdf_agc& dut, VerilatedContext& context, const Package& package, const FarEndCase& test,
                     Checks& checks) {
  const uint64_t kNoiseTicks = 400, kWaitTicks = 200, kDescentTicks = 1200, kAcquireTicks = 500;
  const uint64_t kLastTick = kNoiseTicks + kWaitTicks + kDescentTicks + kAcquireTicks;
  const int spacing = kClocksPerSymbol[test.rate];
  const std::string name = "far end at rate step " + std::to_string(test.rate);
  AgcModel model;
  Cfg cfg = reference_cfg();
  Mode mode;
  const double target = 128.0 * cfg.agc.power_target;
  const double window_db = (4 * cfg.agc.hysteresis + 2) * 10.0 * std::log10(2.0) / 16.0;

  double average = 0.0;
  int code = 0, slot = 1, top_code = -1, wait_code = -1, descent_decisions = 0, previous = 0;
  uint64_t ticks = 0;
  bool up_while_idle = false, started = false;
  const Bits cfg_bits = pack(package, cfg);
  Bits mode_bits;
  int mode_stage = -1;
  for (uint64_t cycle = 0; ticks < kLastTick; ++cycle) {
    if (started) checks.equal(dut.o_pga_code, code, name + ", PGA code, cycle " + std::to_string(cycle));

    // Stages: noise with acquisition, wait on noise, far end while idle, acquisition
    const bool far = ticks >= kNoiseTicks + kWaitTicks;
    const bool idle = ticks >= kNoiseTicks && ticks < kNoiseTicks + kWaitTicks + kDescentTicks;
    mode.phase = far ? kPhase1 : kPhaseQuiet;
    mode.agc_acquire = !idle;
    mode.agc_track = false;
    mode.tx_src = kTxSilent;
    const int stage = (far ? 2 : 0) + (idle ? 1 : 0);
    if (stage != mode_stage) {
      mode_bits = pack(package, mode);
      mode_stage = stage;
    }

    const bool reset = cycle < 3;
    const bool sym_strobe = !reset && slot == 0;
    const bool rx_valid = !reset && slot == 12;
    slot = (slot + 1) % spacing;
    int adc_power = static_cast<int>(std::min(65535.0, std::floor(average / 128.0)));

    if (reset) {
      model.reset();
      code = 0;
      slot = 1;
    } else {
      if (sym_strobe) {
        model.sym_strobe();
        code = model.pga_code();
      }
      if (rx_valid) {
        const AgcTick t = model.tick(mode, cfg, adc_power, 4096);
        if (t.decision && idle && far) ++descent_decisions;
        ++ticks;
        const double gain = pga_gain(dut.o_pga_code);
        const double line = far ? std::hypot(test.noise_rms, test.far_rms) : test.noise_rms;
        average += (clipped_power(line * gain) - average) / 16.0;
        if (ticks == kNoiseTicks) top_code = code;
        if (ticks == kNoiseTicks + kWaitTicks) wait_code = code;
        if (idle && code > previous) up_while_idle = true;
        previous = code;
      }
    }

    drive(dut.i_cfg, cfg_bits);
    drive(dut.i_mode, mode_bits);
    dut.i_rst_n = !reset;
    dut.i_rx_valid = rx_valid;
    dut.i_sym_strobe = sym_strobe;
    dut.i_adc_power = adc_power;
    dut.i_res_valid = 0;
    dut.i_residual = 0;
    dut.i_g = 4096;
    dut.i_burst_active = 0;
    dut.i_clk = 0;
    dut.eval();
    dut.i_clk = 1;
    dut.eval();
    context.timeInc(1);
    started = started || reset;
  }

  // Expected levels from the line model alone
  const double far_db = 10.0 * std::log10(test.far_rms * test.far_rms / target);
  const double settled_db = 20.0 * std::log10(pga_gain(code)) + far_db;
  const double noise_db = 20.0 * std::log10(test.noise_rms * pga_gain(63)) - 10.0 * std::log10(target);
  std::printf("%s (%.2f MBd): noise %.1f dB at code 63, code %d after the noise, %d before the far end, %d at "
              "the end, far end %+.1f dB from the target, %d descent decisions\n",
              name.c_str(), kMegabaud[test.rate], noise_db, top_code, wait_code, code, settled_db,
              descent_decisions);
  checks.expect(noise_db >= -window_db || top_code == 63, name + ": noise below the target takes the code to 63");
  checks.expect(wait_code == top_code, name + ": the idle AGC holds the code on noise");
  checks.expect(!up_while_idle, name + ": the idle AGC never moves the code up");
  checks.expect(top_code < 63 || descent_decisions >= 1, name + ": the far end clipped at code 63 lowers the code");
  checks.expect(std::fabs(settled_db) <= kPgaStepDb, name + ": acquisition ends within a code of the target");
  return 0;
}

// LEVEL STEP IN DATA MODE
// A far end whose level steps by step_db while the end is in phase 4. The testbench plays the
// equalizer's part of the steering: while o_g_steer is high at a residual, g moves by 2^-9 of
// itself in the requested direction. The far-end cursor at the slicer is g times the level, so
// g must end step_db below where it started, whatever the unit's estimate says. The testbench also
// plays the monitor's burst, which lasts while the outer PAM-4 level misses the slicer by more than
// the large-error threshold, a quarter of the level spacing (a gain error above 1.4 dB). The unit
// steers only during the burst, so it must end the burst, and a smaller step is left to the
// decisions without any steering.
constexpr double kBurstGainDb = 1.4;

struct LevelCase {
  double step_db;
  int shift;
};

int run_level_case(Vgdf_agc& dut, VerilatedContext& context, const Package& package, const LevelCase& test,
                   std::mt19937_64& rng, Checks& checks) {
  const uint64_t kDataMode = 2048, kSettleResiduals = 4u << test.shift;
  const uint64_t kStepAt = kDataMode + kSettleResiduals + (2u << test.shift), kEnd = kStepAt + (12u << test.shift);
  const int spacing = 24;
  char label[64];
  std::snprintf(label, sizeof(label), "level step of %+.1f dB", test.step_db);
  const std::string name = label;
  std::normal_distribution<double> normal(0.0, 1.0);
  AgcModel model;
  Cfg cfg = reference_cfg();
  Mode mode;
  cfg.agc.level_enable = 1;
  cfg.agc.level_shift = test.shift;
  cfg.agc.level_window = 16;
  cfg.agc.level_coarse = 32;
  cfg.agc.level_settle = kSettleResiduals / 1024;
  const Bits cfg_bits = pack(package, cfg);
  mode.phase = kPhase3b;
  const Bits early_bits = pack(package, mode);
  mode.phase = kPhase4;
  const Bits mode_bits = pack(package, mode);

  int64_t g_stored = int64_t{9000} << 8;  // the equalizer's 24-bit g
  double g_before = 0.0;
  bool started = false, steered_before = false, burst = false;
  uint64_t burst_residuals = 0;
  uint64_t residuals = 0, steered = 0;
  int slot = 1;
  GainSteer steer_next;
  uint64_t steer_at = 0;
  bool steer = false, steer_up = false;
  for (uint64_t cycle = 0; residuals < kEnd; ++cycle) {
    if (steer_at == cycle) {
      steer = steer_next.active;
      steer_up = steer_next.up;
    }
    if (started) {
      checks.equal(dut.o_g_steer, steer, name + ", steering request, cycle " + std::to_string(cycle));
      checks.equal(dut.o_g_steer_up, steer_up, name + ", steering direction, cycle " + std::to_string(cycle));
    }

    const bool reset = cycle < 3;
    const bool res_valid = !reset && slot == 17;
    slot = (slot + 1) % spacing;
    const double level = residuals >= kStepAt ? std::pow(10.0, test.step_db / 20.0) : 1.0;
    int64_t residual = std::llround(3000.0 * level * normal(rng));
    residual = std::max<int64_t>(-(1 << 19), std::min<int64_t>((1 << 19) - 1, residual));
    const int g = static_cast<int>(g_stored >> 8);
    const bool data_mode = residuals >= kDataMode;

    if (reset) {
      model.reset();
      slot = 1;
    } else if (res_valid) {
      // the equalizer samples the request with the residual
      if (dut.o_g_steer) {
        g_stored += dut.o_g_steer_up ? g_stored >> 9 : -(g_stored >> 9);
        ++steered;
        if (residuals < kStepAt) steered_before = true;
      }
      mode.phase = data_mode ? kPhase4 : kPhase3b;
      const double error_db = 20.0 * std::log10(g * level / 9000.0);
      burst = std::fabs(error_db) > kBurstGainDb;
      burst_residuals += burst;
      model.residual(residual, mode, cfg, g, burst);
      steer_next = model.steer();
      steer_at = cycle + 9;
      ++residuals;
      if (residuals == kStepAt) g_before = g;
    }

    drive(dut.i_cfg, cfg_bits);
    drive(dut.i_mode, data_mode ? mode_bits : early_bits);
    dut.i_rst_n = !reset;
    dut.i_rx_valid = 0;
    dut.i_sym_strobe = 0;
    dut.i_adc_power = 1024;
    dut.i_res_valid = res_valid;
    dut.i_residual = static_cast<uint32_t>(residual) & 0xfffff;
    dut.i_g = g;
    dut.i_burst_active = burst;
    dut.i_clk = 0;
    dut.eval();
    dut.i_clk = 1;
    dut.eval();
    context.timeInc(1);
    started = started || reset;
  }

  const double moved_db = 20.0 * std::log10(static_cast<double>(g_stored >> 8) / g_before);
  std::printf("%s, fine average 2^%d residuals: g moved %+.2f dB in %llu steered residuals\n", name.c_str(),
              test.shift, moved_db, static_cast<unsigned long long>(steered));
  std::printf("%s: burst for %llu residuals, g ends %+.2f dB from the step\n", name.c_str(),
              static_cast<unsigned long long>(burst_residuals), moved_db + test.step_db);
  checks.expect(!steered_before, name + ": no steering before the step");
  checks.expect(!burst, name + ": the burst has ended");
  checks.expect(burst_residuals <= (2u << test.shift), name + ": the burst ends within two fine time constants");
  if (std::fabs(test.step_db) <= kBurstGainDb)
    checks.expect(steered == 0, name + ": a step inside the burst threshold is not steered");
  else
    checks.expect(std::fabs(moved_db + test.step_db) <= kBurstGainDb, name + ": g within 1.4 dB of the step");
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  std::string package_file = "rtl/pkg/gdf_pkg.sv", value;
  uint64_t seed = 1, max_cycles = 0;
  bool mid_resets = true;  // +mid_resets=0 leaves out the resets in traffic
  for (int i = 1; i < argc; ++i) {
    if (plusarg(argv[i], "package", value)) package_file = value;
    if (plusarg(argv[i], "seed", value)) seed = std::stoull(value);
    if (plusarg(argv[i], "max_cycles", value)) max_cycles = std::stoull(value);
    if (plusarg(argv[i], "mid_resets", value)) mid_resets = value != "0";
  }
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Checks checks;
  try {
    Package package(package_file);
    auto dut = std::make_unique<Vgdf_agc>(&context);
    AgcModel model;
    std::mt19937_64 rng(seed);
    auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };
    std::normal_distribution<double> normal(0.0, 1.0);
    Cfg cfg;
    Mode mode;
    bool started = false;
    int spacing = 32, next_spacing = 32, slot = 0;
    uint64_t next_settings = 0;
    int adc_power = 1000, g = 4096;
    bool burst_active = true;
    double residual_scale = 2000.0;
    int code = 0, atten = 0, index = 0, shift = 4;
    uint64_t atten_at = 0, index_at = 0, shift_at = 0, quiet_until = 0, steer_at = 0;
    int atten_next = 0, index_next = 0, shift_next = 4;
    GainSteer steer, steer_next;
    uint64_t ticks = 0, code_moves = 0, latches = 0, steered = 0;

    // ENTRY TO FULL DUPLEX
    // Receive alone, latch, the estimate from g, then this end starts to send and
    // its ADC power rises by the echo. g holds from kHoldG, so from kSettled on the
    // estimate and the index must not move.
    const uint64_t kLatch = 1200, kFromG = 1600, kHoldG = 1800, kSettled = 1900, kDuplex = 2000,
                   kDirectedEnd = 3000;
    int settled_atten = -1, settled_index = -1, duplex_checks = 0;

    for (uint64_t cycle = 0; cycle < 500000; ++cycle) {
      if (max_cycles && cycle >= max_cycles) {
        std::printf("FAIL: watchdog\n");
        return 1;
      }
      std::string at = "cycle " + std::to_string(cycle);
      if (atten_at == cycle) atten = atten_next;
      if (index_at == cycle) index = index_next;
      if (shift_at == cycle) shift = shift_next;
      if (steer_at == cycle) steer = steer_next;

      // OBSERVE
      if (started) {
        checks.equal(dut->o_pga_code, code, "PGA code, " + at);
        checks.equal(dut->o_atten, atten, "attenuation, " + at);
        checks.equal(dut->o_beta_index, index, "beta index, " + at);
        if (cycle >= quiet_until) checks.equal(dut->o_norm_shift, shift, "normalization shift, " + at);
        checks.equal(dut->o_g_steer, steer.active, "steering request, " + at);
        checks.equal(dut->o_g_steer_up, steer.up, "steering direction, " + at);
      }

      // The values that stand once kSettled's tick has landed are held to the end of
      // the directed case, so the model's estimate is checked for the same.
      const bool directed = ticks < kDirectedEnd;
      if (started && directed && ticks >= kSettled && (settled_atten >= 0 || index_at < cycle)) {
        if (settled_atten < 0) {
          settled_atten = dut->o_atten;
          settled_index = dut->o_beta_index;
          double expected = 20.0 * std::log10(g * std::ldexp(1.0, shift) * 13549.0 / std::ldexp(1.0, 25));
          checks.expect(std::fabs(0.5 * settled_atten - expected) <= 1.0,
                       "estimate " + std::to_string(0.5 * settled_atten) + " dB against " +
                           std::to_string(expected) + " dB from g and the shift");
        }
        checks.equal(dut->o_atten, settled_atten, "attenuation across full duplex, " + at);
        checks.equal(dut->o_beta_index, settled_index, "beta index across full duplex, " + at);
        if (ticks >= kDuplex) ++duplex_checks;
      }

      // STIMULUS
      bool reset = cycle < 3 || (!directed && pick(0, 150000) == 0 && mid_resets);
      if (directed) {
        mode.phase = ticks < kDuplex ? kPhase1 : kPhase3a;
        mode.agc_acquire = ticks < 1000;
        mode.agc_track = ticks >= 1000;
        mode.norm_latch = ticks == kLatch;
        mode.atten_from_g = ticks >= kFromG;
        mode.tx_src = ticks < kDuplex ? kTxSilent : kTxPattern;
        residual_scale = 3000.0;
        cfg.agc.power_target = 1024;
        cfg.agc.hysteresis = 2;
        cfg.agc.interval = 20;
        cfg.agc.norm_target = 2048;
        cfg.agc.index_hysteresis = 2;
        if (pick(0, 50) == 0) adc_power = pick(900, 1100) * (ticks < kDuplex ? 1 : 16);
        if (ticks < kHoldG && pick(0, 50) == 0) g = pick(6000, 14000);
      } else if (cycle >= next_settings) {
        // The unit reads every setting with the tick or the latching residual,
        // so settings may change in any cycle.
        next_settings = cycle + pick(1, 20000);
        cfg.agc.power_target = pick(0, 3) == 0 ? pick(0, 65535) : 1024;
        cfg.agc.hysteresis = pick(0, 15);
        cfg.agc.interval = pick(0, 40);
        cfg.agc.norm_target = pick(0, 3) == 0 ? pick(0, 65535) : 256;
        cfg.agc.index_hysteresis = pick(0, 15);
        cfg.agc.level_enable = pick(0, 3) != 0;
        cfg.agc.level_shift = pick(0, 6);
        cfg.agc.level_window = pick(0, 63);
        cfg.agc.level_coarse = pick(0, 63);
        cfg.agc.level_settle = pick(0, 1);
        next_spacing = pick(32, 64);
      }
      if (!directed && pick(0, 2000) == 0) {
        mode.phase = pick(0, 9) == 0 ? kPhaseQuiet : pick(1, 5);
        mode.agc_acquire = pick(0, 2) == 0;
        mode.agc_track = pick(0, 1);
        mode.atten_from_g = pick(0, 1);
        mode.tx_src = pick(0, 3);
        mode.norm_latch = pick(0, 3) == 0;
        residual_scale = std::exp(std::uniform_real_distribution<double>(2.0, 11.0)(rng));
      }
      if (!directed && pick(0, 50) == 0) adc_power = std::max(0, std::min(65535, adc_power + pick(-3000, 3000)));
      if (!directed && pick(0, 50) == 0) g = std::max(0, std::min(65535, g + pick(-800, 800)));
      if (pick(0, 200) == 0) burst_active = directed || pick(0, 1) == 1;

      bool sym_strobe = !reset && slot == 0;
      bool rx_valid = !reset && slot == 12;
      bool res_valid = !reset && slot == 17;
      int64_t residual = static_cast<int64_t>(std::llround(residual_scale * normal(rng)));
      residual = std::max<int64_t>(-(1 << 19), std::min<int64_t>((1 << 19) - 1, residual));
      slot = (slot + 1) % spacing;
      if (slot == 0) spacing = next_spacing;  // a new spacing starts with a symbol

      if (reset) {
        model.reset();
        code = atten = index = 0;
        shift = shift_next = 4;
        atten_at = index_at = shift_at = steer_at = 0;
        steer = steer_next = GainSteer();
        slot = 1;
      } else {
        if (sym_strobe && model.sym_strobe()) ++code_moves;
        if (sym_strobe) code = model.pga_code();  // visible from the next cycle, compared after the edge
        if (rx_valid) {
          AgcTick t = model.tick(mode, cfg, adc_power, g);
          atten_next = t.atten;
          index_next = t.beta_index;
          atten_at = cycle + 5;
          index_at = cycle + 6;
          ++ticks;
          if (mode.phase == kPhaseQuiet) {
            shift_next = 4;
            shift_at = cycle + 1;
            quiet_until = cycle + 10;
          }
        }
        if (res_valid && model.residual(residual, mode, cfg, g, burst_active)) {
          shift_next = model.pending_shift();
          shift_at = cycle + 7;
          ++latches;
          model.land_shift();
        }
        if (res_valid) {
          steer_next = model.steer();
          steer_at = cycle + 9;
          if (steer_next.active) ++steered;
        }
      }

      drive(dut->i_cfg, pack(package, cfg));
      drive(dut->i_mode, pack(package, mode));
      dut->i_rst_n = !reset;
      dut->i_rx_valid = rx_valid;
      dut->i_sym_strobe = sym_strobe;
      dut->i_adc_power = adc_power;
      dut->i_res_valid = res_valid;
      dut->i_residual = static_cast<uint32_t>(residual) & 0xfffff;
      dut->i_g = g;
      dut->i_burst_active = burst_active;
      dut->i_clk = 0;
      dut->eval();
      dut->i_clk = 1;
      dut->eval();
      context.timeInc(1);
      started = started || reset;
    }

    // One quiet state per rate, noise falling with the rate and the far end 3 dB weaker a step
    for (int rate = 0; rate < 8; ++rate) {
      FarEndCase test{rate, 1.7 * std::sqrt(kMegabaud[rate] / 4.0), 250.0 * std::pow(10.0, -3.0 * rate / 20.0)};
      run_far_end_case(*dut, context, package, test, checks);
    }

    // Level steps in both directions, large and small
    for (const LevelCase& test : {LevelCase{-3.0, 11}, LevelCase{3.0, 11}, LevelCase{-1.2, 11}, LevelCase{0.9, 11}})
      run_level_case(*dut, context, package, test, rng, checks);

    dut->final();
#if VM_COVERAGE
    context.coveragep()->write();
#endif
    std::printf("result: %llu ticks, %llu code moves, %llu latches, %llu steered residuals\n",
                (unsigned long long)ticks, (unsigned long long)code_moves, (unsigned long long)latches,
                (unsigned long long)steered);
    std::printf("entry to full duplex: attenuation %d (0.5 dB), beta index %d, %d checks in full duplex\n",
                settled_atten, settled_index, duplex_checks);
    checks.expect(duplex_checks > 0, "the directed case reached full duplex");
    checks.expect(steered > 0, "the random case steered g");
  } catch (const std::exception& error) {
    std::printf("FAIL: %s\n", error.what());
    return 1;
  }
  if (checks.failed || checks.count == 0) {
    std::printf("FAIL: %d of %d checks failed\n", checks.failed, checks.count);
    return 1;
  }
  std::printf("PASS: %d checks\n", checks.count);
  return 0;
}
