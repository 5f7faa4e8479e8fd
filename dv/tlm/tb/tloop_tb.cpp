// Lockstep check of gdf_tloop against the timing loop model.
#include <cstdio>
#include <memory>
#include <random>
#include <string>

#include "Vgdf_tloop.h"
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
  for (int i = 1; i < argc; ++i) {
    if (plusarg(argv[i], "package", value)) package_file = value;
    if (plusarg(argv[i], "seed", value)) seed = std::stoull(value);
    if (plusarg(argv[i], "max_cycles", value)) max_cycles = std::stoull(value);
  }
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Checks checks;
  try {
    Package package(package_file);
    auto dut = std::make_unique<Vgdf_tloop>(&context);
    TloopModel model;
    std::mt19937_64 rng(seed);
    auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };
    Cfg cfg;
    Mode mode;
    mode.tloop_enable = 1;
    TloopOut expected;
    bool started = false;
    int ack_in = -1;
    int symbol = 0, spacing = 24;
    int64_t drift = 0, freq_at_te = 0;
    uint64_t steps = 0, realigns = 0, bounded = 0;
    int bound_updates = 0;  // integrator updates since the bound last changed
    // Dither episodes, checked against the stated rules as well as the model
    bool episode = false;
    int episode_left = 0, dither_raised = 0, rx_since_ack = 0;
    int p_minus_a_at_start = 0, count_at_start = 0;
    bool req_seen = false, done_seen = false, ack_in_episode = false;
    uint64_t episodes_done = 0, odd_episodes = 0, dither_steps_seen = 0, next_episode = 20000;

    for (uint64_t cycle = 0; cycle < 500000; ++cycle) {
      if (max_cycles && cycle >= max_cycles) {
        std::printf("FAIL: watchdog\n");
        return 1;
      }
      std::string at = "cycle " + std::to_string(cycle);

      // OBSERVE
      if (started) {
        checks.equal(dut->o_phase_req, expected.phase_req, "request, " + at);
        checks.equal(dut->o_phase_dir, expected.phase_dir, "direction, " + at);
        checks.equal(dut->o_step_done, expected.step_done, "step done, " + at);
        checks.equal(dut->o_dither_done, expected.dither_done, "dither done, " + at);
        checks.equal(dut->o_realign, expected.realign, "realign, " + at);
        checks.equal(dut->o_realign_dir, expected.realign_dir, "realign direction, " + at);
        checks.equal(sign_extend(dut->o_phase_count, 16), expected.phase_count, "phase count, " + at);
        checks.equal(dut->o_sat_int, expected.sat_int, "integrator saturation, " + at);
        checks.equal(dut->o_sat_out, expected.sat_out, "output saturation, " + at);
        steps += expected.step_done;
        realigns += expected.realign;

        // Dither rules: alternating single steps from positive, spaced from each ack, then done.
        if (episode && mode.tloop_dither) {
          bool rise = dut->o_phase_req && !req_seen;
          if (rise) {
            checks.equal(dut->o_phase_dir, dither_raised % 2 == 0, "dither step sign, " + at);
            if (ack_in_episode) {
              checks.expect(rx_since_ack >= cfg.tloop.dither_interval, "dither step spacing, " + at);
            }
            ++dither_raised;
            ++dither_steps_seen;
          }
          if (dut->o_dither_done && !done_seen) {
            // An odd count is rounded up to even.
            checks.equal(dither_raised, cfg.tloop.dither_steps + (cfg.tloop.dither_steps & 1),
                         "dither steps before done, " + at);
            checks.equal(static_cast<int>(model.count()), count_at_start, "dither ends on its starting phase, " + at);
            checks.equal(dut->o_phase_req, 0, "no request at dither done, " + at);
            int p_minus_a = static_cast<int>(((model.phase() >> 25) - static_cast<uint64_t>(model.count())) & 0xffff);
            checks.equal(p_minus_a, p_minus_a_at_start, "phase register moved with the dither, " + at);
            done_seen = true;
            ++episodes_done;
            odd_episodes += cfg.tloop.dither_steps & 1;
          }
        }
        req_seen = dut->o_phase_req;
      }

      // STIMULUS
      if (cycle % 30000 == 0) {
        for (int g = 0; g < 4; ++g) {
          cfg.tloop.kp_shift[g] = pick(0, 12);
          cfg.tloop.ki_shift[g] = pick(0, 31);
        }
        cfg.tloop.dead_band = pick(0, 3) == 0 ? 0 : pick(0, 255);
        cfg.tloop.freq_limit = pick(0, 3) == 0 ? 32767 : pick(0, 4000);
        bound_updates = 0;
        cfg.tloop.min_step_interval = pick(0, 2) == 0 ? 0 : pick(0, 3);
        spacing = pick(20, 64);
        drift = pick(-3000, 3000);
      }

      // A whole dither episode now and then, with no request outstanding at its start
      bool episode_started = false;
      if (!episode && cycle >= next_episode && !expected.phase_req && !mode.tloop_dither) {
        episode_started = true;
        next_episode = cycle + 40000;
        episode = true;
        episode_left = 0;
        mode.tloop_dither = 1;
        cfg.tloop.dither_steps = pick(0, 5) == 0 ? 255 - pick(0, 1) : pick(0, 9);
        cfg.tloop.dither_interval = cfg.tloop.dither_steps > 200 ? pick(0, 2) : pick(0, 30);
        dither_raised = 0;
        rx_since_ack = 0;
        ack_in_episode = false;
        done_seen = false;
        req_seen = false;
        p_minus_a_at_start = static_cast<int>(((model.phase() >> 25) - static_cast<uint64_t>(model.count())) & 0xffff);
        count_at_start = static_cast<int>(model.count());
      } else if (episode && done_seen && ++episode_left > 200) {
        episode = false;
        mode.tloop_dither = 0;
      }
      if (!episode && !episode_started && pick(0, 3000) == 0) {
        mode.phase = pick(0, 5);
        mode.master = pick(0, 1);
        mode.tloop_enable = pick(0, 9) != 0;
        mode.tloop_flywheel = pick(0, 9) == 0;
        mode.tloop_int_freeze = pick(0, 9) == 0;
        mode.tloop_dither = pick(0, 9) == 0;
        mode.tloop_gear = pick(0, 3);
        cfg.tloop.dither_steps = pick(0, 7);
        cfg.tloop.dither_interval = pick(0, 3) == 0 ? 0 : pick(1, 40);
      }
      bool reset = cycle < 3 || pick(0, 200000) == 0;
      TloopIn in;
      int slot = static_cast<int>(cycle % spacing);
      in.rx_valid = slot == 0;
      in.te_valid = slot == 9;
      in.te = std::max(-32768, std::min(32767, static_cast<int>(drift) + pick(-2000, 2000)));
      if (pick(0, 50) == 0) in.te = pick(-32768, 32767);
      in.freeze = pick(0, 20) == 0;

      // Front end: one ack a request after a random delay, and a stray ack now and then
      if (expected.phase_req && ack_in < 0) ack_in = pick(0, 20);
      in.phase_ack = ack_in == 0 || pick(0, 500) == 0;
      if (ack_in >= 0) --ack_in;
      if (in.phase_ack && ack_in < 0 && !expected.phase_req) ack_in = -1;
      if (episode) {
        if (in.phase_ack && expected.phase_req) {
          rx_since_ack = 0;
          ack_in_episode = true;
        } else if (in.rx_valid) {
          ++rx_since_ack;
        }
      }

      if (started && in.te_valid) {
        checks.equal(sign_extend(dut->o_freq, 24), freq_at_te, "frequency estimate, " + at);
        // The estimate stays within its bound once an update has run under it.
        if (bound_updates > 0) {
          const int64_t limit = static_cast<int64_t>(cfg.tloop.freq_limit) << 8;
          checks.expect(std::abs(sign_extend(dut->o_freq, 24)) <= limit, "frequency estimate within its bound, " + at);
          bounded += std::abs(sign_extend(dut->o_freq, 24)) == limit;
        }
      }
      if (in.te_valid && mode.tloop_enable && !mode.tloop_dither && !in.freeze && !mode.tloop_int_freeze &&
          !mode.tloop_flywheel)
        ++bound_updates;
      if (reset) {
        model.reset();
        expected = TloopOut();
        ack_in = -1;
        freq_at_te = 0;
        if (episode) {
          episode = false;
          mode.tloop_dither = 0;
        }
      } else {
        expected = model.clock(in, mode, cfg);
        if (in.te_valid) freq_at_te = expected.freq;
      }
      ++symbol;

      drive(dut->i_cfg, pack(package, cfg));
      drive(dut->i_mode, pack(package, mode));
      dut->i_rst_n = !reset;
      dut->i_rx_valid = in.rx_valid;
      dut->i_te_valid = in.te_valid;
      dut->i_te = static_cast<uint16_t>(in.te);
      dut->i_freeze = in.freeze;
      dut->i_phase_ack = in.phase_ack;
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
    std::printf("result: %llu steps, %llu realigns, %llu dither episodes done with %llu dither steps\n",
                (unsigned long long)steps, (unsigned long long)realigns, (unsigned long long)episodes_done,
                (unsigned long long)dither_steps_seen);
    checks.expect(steps > 100 && realigns > 0, "steps and realigns happened");
    checks.expect(episodes_done >= 5 && dither_steps_seen > 0, "dither episodes completed");
    checks.expect(odd_episodes > 0, "dither episodes with an odd count completed");
    std::printf("result: %llu updates found the estimate at its bound\n", (unsigned long long)bounded);
    checks.expect(bounded > 0, "frequency estimate held at its bound");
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
