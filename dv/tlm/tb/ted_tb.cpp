// Lockstep check of gdf_ted against the timing error detector model.
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vgdf_ted.h"
#include "gdf_tlm_check.h"
#include "gdf_tlm_timing.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using namespace gdf_tlm;

int main(int argc, char** argv) {
  std::string package_file = "rtl/pkg/gdf_pkg.sv", value;
  uint64_t seed = 1, max_cycles = 0;
  bool bounds = false;  // drive c[-1] and the beta ramp at their exact limits
  for (int i = 1; i < argc; ++i) {
    if (plusarg(argv[i], "package", value)) package_file = value;
    if (plusarg(argv[i], "case", value)) bounds = value == "bounds";
    if (plusarg(argv[i], "seed", value)) seed = std::stoull(value);
    if (plusarg(argv[i], "max_cycles", value)) max_cycles = std::stoull(value);
  }
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Checks checks;
  try {
    Package package(package_file);
    auto dut = std::make_unique<Vgdf_ted>(&context);
    TedModel model;
    std::mt19937_64 rng(seed);
    auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };
    Cfg cfg;
    Mode mode;
    std::deque<std::pair<uint64_t, TedOut>> due;
    std::deque<std::pair<uint64_t, TedOut>> beta_due;
    int64_t beta_expected = 0;
    bool settled_expected = false;
    uint64_t settled_cycles = 0, settled_rises = 0, code3_decisions = 0;
    bool started = false;
    uint64_t compared = 0;
    int next = 0;
    int handovers_at_bound = 0, ramps_at_bound = 0;
    bool was_eq = false;  // the last decision ran the equalizer detector

    for (uint64_t cycle = 0; cycle < 400000; ++cycle) {
      if (max_cycles && cycle >= max_cycles) {
        std::printf("FAIL: watchdog\n");
        return 1;
      }
      std::string at = "cycle " + std::to_string(cycle);

      // OBSERVE
      if (started) {
        if (!due.empty() && due.front().first == cycle) {
          if (checks.expect(dut->o_te_valid, "te valid, " + at)) {
            checks.equal(sign_extend(dut->o_te, 16), due.front().second.te, "te, " + at);
            checks.equal(dut->o_sat_ted, due.front().second.sat, "saturation, " + at);
            ++compared;
          }
          due.pop_front();
        } else {
          checks.equal(dut->o_te_valid, 0, "no unexpected te, " + at);
          checks.equal(dut->o_sat_ted, 0, "saturation only with te, " + at);
        }
        if (!beta_due.empty() && beta_due.front().first == cycle) {
          beta_expected = beta_due.front().second.beta_eff;
          settled_rises += beta_due.front().second.beta_settled && !settled_expected;
          settled_expected = beta_due.front().second.beta_settled;
          beta_due.pop_front();
        }
        checks.equal(sign_extend(dut->o_beta_eff, 16), beta_expected, "effective beta, " + at);
        checks.equal(dut->o_beta_settled, settled_expected, "beta settled, " + at);
        settled_cycles += settled_expected;
      }

      // STIMULUS
      bool reset = cycle < 3 || pick(0, 20000) == 0;
      if (cycle % 2000 == 0) {
        cfg.ted.mm_negate = pick(0, 1);
        cfg.ted.mm_shift = pick(0, 15);
        cfg.ted.eq_negate = pick(0, 1);
        cfg.ted.eq_shift = pick(0, 15);
        cfg.ted.beta_slew = pick(0, 3) == 0 ? 0 : pick(1, 255);
        for (int& entry : cfg.ted.beta_table) entry = pick(-32768, 32767);
      }
      if (pick(0, bounds ? 6 : 200) == 0) mode.ted_sel = pick(0, 3);
      bool valid = !reset && next-- <= 0;
      int level = pick(-31, 31);
      int64_t x = pick(-32768, 32767), z = pick(-32768, 32767), cm1 = pick(0, 50) == 0 ? -32768 : pick(-32768, 32767);
      int index = pick(0, 15);

      // Boundary values: c[-1] next to -2.0, whose negation just fits, and a
      // target exactly one slew, or one LSB either side of it, from beta.
      if (bounds && valid) {
        const int64_t near_limit[] = {-32768, -32767, -32766, 32767, 0};
        cm1 = near_limit[pick(0, 4)];
        if (cfg.ted.beta_slew == 0) cfg.ted.beta_slew = pick(1, 255);
        bool first = mode.ted_sel == 2 && !was_eq;
        if (first && cm1 == -32767) ++handovers_at_bound;
        if (mode.ted_sel == 2 && !first) {
          int64_t distance = cfg.ted.beta_slew + pick(-1, 1);
          int64_t target = model.beta_eff() + (pick(0, 1) ? distance : -distance);
          if (target >= -32768 && target <= 32767) {
            cfg.ted.beta_table[index] = static_cast<int>(target);
            if (distance == cfg.ted.beta_slew) ++ramps_at_bound;
          }
        }
      }
      if (valid) {
        was_eq = mode.ted_sel == 2;
        code3_decisions += mode.ted_sel == 3;
        next = pick(0, bounds ? 3 : 30);
        TedOut out = model.decision(level, x, z, cm1, index, mode, cfg);
        due.push_back({cycle + 4, out});
        beta_due.push_back({cycle + 2, out});
      }
      if (reset) {
        model.reset();
        was_eq = false;
        due.clear();
        beta_due.clear();
        beta_expected = 0;
        settled_expected = false;
      }

      drive(dut->i_cfg, pack(package, cfg));
      drive(dut->i_mode, pack(package, mode));
      dut->i_rst_n = !reset;
      dut->i_dec_valid = valid;
      dut->i_dec_level = static_cast<uint8_t>(level) & 0x3f;
      dut->i_x_cursor = static_cast<uint16_t>(x);
      dut->i_z = static_cast<uint16_t>(z);
      dut->i_cm1 = static_cast<uint16_t>(cm1);
      dut->i_beta_index = index;
      dut->i_clk = 0;
      dut->eval();
      dut->i_clk = 1;
      dut->eval();
      context.timeInc(1);
      started = started || reset;
    }
    dut->final();
#if VM_COVERAGE
    context.coveragep()->write();
#endif
    if (bounds) {
      checks.expect(handovers_at_bound > 0, "handover with c[-1] one LSB above -2.0 reached");
      checks.expect(ramps_at_bound > 0, "beta target exactly one slew away reached");
      std::printf("result: %d handovers at c[-1] = -32767, %d ramps of exactly one slew\n", handovers_at_bound,
                  ramps_at_bound);
    }
    std::printf("result: %llu errors compared, beta settled %llu times for %llu cycles, %llu decisions with ted_sel 3\n",
                (unsigned long long)compared, (unsigned long long)settled_rises, (unsigned long long)settled_cycles,
                (unsigned long long)code3_decisions);
    checks.expect(settled_rises > 0 && code3_decisions > 0, "beta settled and ted_sel 3 reached");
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
