// Lockstep check of gdf_mon against the monitor model, snapshot excluded.
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>
#include <random>
#include <string>

#include "Vgdf_mon.h"
#include "gdf_tlm_check.h"
#include "gdf_tlm_mon.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using namespace gdf_tlm;

constexpr int kSilentLosTime = 64;  // SILENT_LOS_TIME as tlm.mk sets it, so a held silence reaches it
constexpr uint64_t kRandomCycles = 400000;
constexpr int kSymbolCycles = 40;

// Directed disturbances after the random part: symbols, residual scale and large errors. The
// receive direction opens after the first segment, so the reference starts from the signal.
struct Segment {
  int symbols;
  double scale;
  bool large;
  bool open;
};
const Segment kSegments[] = {
    {3000, 2000.0, false, false}, {3000, 2000.0, false, true},  {3200, 20000.0, true, true},
    {3000, 2000.0, false, true},  {1000, 20000.0, true, true},  {500, 2000.0, false, true},
    {1000, 20000.0, true, true},  {500, 2000.0, false, true},   {1000, 20000.0, true, true},
    {500, 2000.0, false, true},   {1000, 20000.0, true, true},  {500, 2000.0, false, true},
    {1000, 20000.0, true, true},  {500, 2000.0, false, true},   {1000, 20000.0, true, true},
    {2000, 2000.0, false, true},  {1000, 20.0, false, true},
};
constexpr int kSegmentCount = sizeof(kSegments) / sizeof(kSegments[0]);
namespace {

// Margin and entry thresholds, written from the monitor's specification
int margin_threshold(const Cfg& cfg) {
  const int m = cfg.mon.margin_mse;
  const int margin[5] = {std::min(4 * m, 65535), m, m >> 2, m >> 4, m >> 6};
  return margin[std::min(cfg.common.data_const, 4)];
}

int entry_threshold(const Cfg& cfg) {
  const int m = margin_threshold(cfg);
  if (cfg.common.data_const < kPam8) return m;
  const int entry[4] = {m, m - (m >> 2), m - (m >> 2) - (m >> 3), (m >> 1) + (m >> 4)};
  return entry[cfg.mon.entry_guard];
}

}  // namespace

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
    auto dut = std::make_unique<Vgdf_mon>(&context);
    MonModel model;
    model.set_silent_los_time(kSilentLosTime);
    std::mt19937_64 rng(seed);
    auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };
    std::normal_distribution<double> normal(0.0, 1.0);
    Cfg cfg;
    Mode mode;
    MonOut expected;
    bool started = false;
    int spacing = 40, slot = 0;
    double rx_scale = 20000.0, res_scale = 300.0, err_scale = 500.0;
    uint64_t bursts = 0, next_settings = 0, reset_end = 0, snaps = 0, snr_after_reset = 0;
    uint64_t releases = 0, release_tails = 0, watch_rises = 0, watch_falls = 0;
    bool released = false, watched = false;
    int agreement = 0;  // sign(e) sign(x) forced at most decisions, 0 for none
    bool open = true;
    uint64_t silent_rises = 0, silent_alone = 0, silent_los = 0;
    bool was_silent = false;
    // Overload hold from the rule itself: decisions after the last full-scale ADC word
    constexpr int kOverloadHold = 40;
    bool full_seen = false;
    int since_full = 0, clip_left = 0;
    uint64_t overload_checks = 0, overload_alone = 0, overload_ends = 0, load_on_decision = 0;
    bool was_overload = false;
    bool margin_seen[5][2] = {};
    // Both flags against their thresholds once the MSE and the settings have held for three cycles
    int held_cycles = 0, held_mse = -1, held_margin = -1, held_entry = -1;
    uint64_t flag_checks = 0, entry_apart[2] = {0, 0};
    int dec_idx = 0, last_raddr = 0, older_raddr = 0;
    bool read_while_busy = false;  // the read now returning was made while busy
    bool older_while_busy = false;

    int segment = 0, segment_symbols = 0;
    uint64_t directed_false_silence = 0, directed_silence = 0;
    uint64_t directed_cycles = 0;
    for (const Segment& part : kSegments) directed_cycles += static_cast<uint64_t>(part.symbols) * kSymbolCycles;
    for (uint64_t cycle = 0; cycle < kRandomCycles + directed_cycles + 3; ++cycle) {
      if (max_cycles && cycle >= max_cycles) {
        std::printf("FAIL: watchdog\n");
        return 1;
      }
      std::string at = "cycle " + std::to_string(cycle);

      // OBSERVE
      if (started) {
        checks.equal(dut->o_mse, expected.mse, "MSE, " + at);
        checks.equal(dut->o_snr, expected.snr, "SNR, " + at);
        if (cycle < reset_end + 8) {
          checks.equal(dut->o_snr, MonModel::snr_of(0xffff, kPam2), "SNR of the reset MSE, " + at);
          ++snr_after_reset;
        }
        checks.equal(dut->o_input_power, expected.input_power, "input power, " + at);
        checks.equal(dut->o_resid_power, expected.resid_power, "residual power, " + at);
        checks.equal(dut->o_margin_ok, expected.margin_ok, "margin, " + at);
        checks.equal(dut->o_margin_entry, expected.margin_entry, "entry margin, " + at);
        margin_seen[std::min(cfg.common.data_const, 4)][expected.margin_ok] = true;
        const int margin = margin_threshold(cfg), entry = entry_threshold(cfg);
        const bool held = expected.mse == held_mse && margin == held_margin && entry == held_entry;
        held_cycles = held ? held_cycles + 1 : 0;
        held_mse = expected.mse;
        held_margin = margin;
        held_entry = entry;
        if (held_cycles >= 3) {
          checks.expect(expected.margin_ok == (expected.mse < margin), "margin flag against its threshold, " + at);
          checks.expect(expected.margin_entry == (expected.mse < entry), "entry flag against its threshold, " + at);
          ++flag_checks;
          // The two flags differ where the MSE lies between the thresholds.
          if (entry < margin) ++entry_apart[expected.margin_ok && !expected.margin_entry];
        }
        checks.equal(dut->o_echo_conv, expected.echo_conv, "echo converged, " + at);
        checks.equal(dut->o_los, expected.los, "loss of signal, " + at);
        checks.equal(dut->o_suspect, expected.suspect, "suspect, " + at);
        checks.equal(dut->o_burst_active, expected.burst_active, "burst active, " + at);
        checks.equal(dut->o_burst_start, expected.burst_start, "burst start, " + at);
        checks.equal(dut->o_burst_limit, expected.burst_limit, "burst limit, " + at);
        checks.equal(dut->o_g_release, expected.g_release, "gain release, " + at);
        watch_rises += expected.gain_watch && !watched;
        watch_falls += !expected.gain_watch && watched;
        watched = expected.gain_watch;
        releases += expected.g_release && !released;
        release_tails += expected.g_release && !expected.burst_active;
        released = expected.g_release;
        checks.equal(dut->o_sat_mon, expected.sat_mon, "MSE saturation, " + at);
        checks.equal(dut->o_snap_busy, expected.snap_busy, "snapshot busy, " + at);
        checks.equal(dut->o_snap_hold, expected.snap_hold, "snapshot hold, " + at);
        checks.equal(dut->o_snap_rd, expected.snap_rd, "snapshot read, " + at);
        if (expected.snap_rd) checks.equal(dut->o_snap_addr, expected.snap_addr, "snapshot address, " + at);
        if (expected.snap_hold) checks.equal(dut->o_snap_idx, expected.snap_idx, "snapshot index, " + at);
        checks.equal(dut->o_snap_done, expected.snap_done, "snapshot done, " + at);
        if (older_while_busy || model.word_known(older_raddr))
          checks.equal(dut->o_snap_rdata, expected.snap_rdata, "snapshot RAM read, " + at);
        snaps += expected.snap_done;
        bursts += expected.burst_start;
        silent_rises += expected.silent && !was_silent;
        silent_alone += expected.silent && !expected.los_below && !expected.burst_active && expected.margin_ok;
        was_silent = expected.silent;
        const bool overload = full_seen && since_full < kOverloadHold;
        checks.expect(expected.overload == overload, "overload hold of 40 decisions, " + at);
        ++overload_checks;
        overload_ends += was_overload && !overload;
        was_overload = overload;
        overload_alone += overload && !expected.los_below && !expected.burst_active && expected.margin_ok && !expected.silent;
        silent_los += expected.los && !expected.los_below;
        if (cycle > kRandomCycles && segment < kSegmentCount - 1) directed_false_silence += expected.silent;
        if (cycle > kRandomCycles && segment == kSegmentCount - 1) directed_silence += expected.silent;
      }

      // STIMULUS
      const bool directed = cycle >= kRandomCycles;
      bool reset = cycle < 3 || (!directed && pick(0, 150000) == 0) || cycle == kRandomCycles;
      // The datapath reset restarts the sequencer too, so phase 4 never outlives it.
      if (reset && mode.phase == kPhase4) mode.phase = kPhaseQuiet;
      if (directed) {
        cfg.mon.mse_shift = 8;
        cfg.mon.power_shift = 8;
        cfg.mon.margin_mse = 65535;
        cfg.mon.los_level = 1;
        cfg.mon.los_time = 1000;
        cfg.mon.burst_window = 32;
        cfg.mon.burst_count = 8;
        cfg.mon.burst_limit = 60000;
        cfg.common.data_const = kPam4;
        // Phase 4 only once the reset SNR has been checked in 2-PAM
        mode.phase = cycle > kRandomCycles + 16 ? kPhase4 : kPhaseQuiet;
        mode.burst_arm = 1;
        next_settings = ~uint64_t{0};
        spacing = kSymbolCycles;
        if (cycle == kRandomCycles) slot = 0;
        if (slot == 0 && cycle > kRandomCycles && ++segment_symbols >= kSegments[segment].symbols &&
            segment < kSegmentCount - 1) {
          ++segment;
          segment_symbols = 0;
        }
        res_scale = kSegments[segment].scale;
        open = kSegments[segment].open;
      }
      if (cycle >= next_settings && slot == spacing - 2) {
        next_settings = cycle + 15000;
        cfg.mon.mse_shift = pick(0, 12);
        cfg.mon.power_shift = pick(0, 12);
        cfg.mon.margin_mse = pick(0, 65535);
        cfg.mon.echo_ratio = pick(0, 65535);
        cfg.mon.los_level = pick(0, 65535);
        cfg.mon.los_time = pick(0, 40);
        cfg.mon.burst_window = pick(0, 80);
        cfg.mon.burst_count = pick(0, 20);
        cfg.mon.burst_limit = pick(0, 60);
        cfg.common.data_const = pick(0, 7);
        cfg.mon.entry_guard = static_cast<int>(next_settings / 15000 % 4);  // every guard in turn, off the random stream

        // Mostly a threshold near the present MSE for the chosen constellation, so the flag moves
        if (pick(0, 2) != 0) {
          const int scale[5] = {-2, 0, 2, 4, 6};
          const int shift = scale[std::min(cfg.common.data_const, 4)];
          const double target = std::max(expected.mse, 1) * std::exp2(shift) *
                                std::uniform_real_distribution<double>(0.5, 2.0)(rng);
          cfg.mon.margin_mse = static_cast<int>(std::min(target, 65535.0));
        }

        // Only the silence detector can raise the suspect mark on the codes that repeat PAM-32
        if (cfg.common.data_const > 4) {
          cfg.mon.los_level = 0;
          cfg.mon.burst_count = 0;
          cfg.mon.margin_mse = 65535;
        }
        spacing = pick(24, 64);
        slot = 0;
        rx_scale = std::exp(std::uniform_real_distribution<double>(3.0, 12.0)(rng));
        res_scale = std::exp(std::uniform_real_distribution<double>(1.0, 11.0)(rng));
        err_scale = std::exp(std::uniform_real_distribution<double>(2.0, 10.0)(rng));
      }
      if (!directed && slot == 0 && pick(0, 300) == 0) {
        mode.phase = pick(0, 5);
        mode.burst_arm = pick(0, 4) != 0;
        mode.ec_err_dfe = pick(0, 1);
      }
      if (!directed && slot == 0 && pick(0, 600) == 0) open = pick(0, 3) != 0;
      if (slot == 0 && pick(0, 400) == 0) agreement = directed ? 0 : pick(-1, 1);
      if (!directed && slot == 0 && pick(0, 1500) == 0) res_scale /= std::exp(std::uniform_real_distribution<double>(0.5, 4.0)(rng));
      MonIn in;
      in.rx_valid = !reset && slot == 0;
      in.res_valid = !reset && slot == 7;
      in.dec_valid = !reset && slot == 12;

      // ADC words, with a short run of full-scale words now and then. The strobe of slot 12 meets the
      // decision, where the load must win over the count.
      in.adc_valid = !reset && slot % 4 == 0;
      if (!directed && slot == 0 && pick(0, 120) == 0) clip_left = pick(1, 6);
      in.adc_data = pick(-2047, 2046);
      if (in.adc_valid && clip_left > 0) {
        --clip_left;
        in.adc_data = pick(0, 1) ? 2047 : -2048;
      }
      in.rx_sample = std::max<int64_t>(-(1 << 19), std::min<int64_t>((1 << 19) - 1, std::llround(rx_scale * normal(rng))));
      in.residual = std::max<int64_t>(-(1 << 19), std::min<int64_t>((1 << 19) - 1, std::llround(res_scale * normal(rng))));
      in.err = std::max<int64_t>(-32768, std::min<int64_t>(32767, std::llround(err_scale * normal(rng))));
      in.x_cursor = pick(0, 100) == 0 ? 0 : std::max<int64_t>(-32768, std::min<int64_t>(32767, std::llround(12000.0 * normal(rng))));
      if (agreement != 0 && pick(0, 9) != 0 && in.err != 0 && (in.err > 0) != ((in.x_cursor >= 0) == (agreement > 0)))
        in.err = -std::max<int64_t>(in.err, -32767);
      if (pick(0, 50) == 0) in.err = 0;
      in.err_large = directed ? kSegments[segment].large : pick(0, 9) < 3;
      in.dec_data_const = open;
      in.g_exp = pick(0, 15);
      in.dec_idx = dec_idx & 0xff;
      if (in.dec_valid) ++dec_idx;
      in.snap_req = pick(0, 5000) == 0;
      in.ec_snap_data = static_cast<uint32_t>(rng());
      in.dfe_snap_data = static_cast<uint32_t>(rng());
      in.snap_raddr = pick(0, 1023);
      in.norm_shift = pick(0, 15);
      slot = (slot + 1) % spacing;

      const bool full = in.adc_valid && (in.adc_data == 2047 || in.adc_data == -2048);
      if (reset) {
        full_seen = false;
      } else if (full) {
        full_seen = true;
        since_full = 0;
        load_on_decision += in.dec_valid;
      } else if (in.dec_valid) {
        ++since_full;
      }

      const bool busy_now = expected.snap_busy;
      if (reset) {
        model.reset();
        expected = MonOut();
        expected.snr = MonModel::snr_of(0xffff, kPam2);
        slot = 1;
        reset_end = cycle + 1;
      } else {
        expected = model.clock(in, mode, cfg);
      }

      drive(dut->i_cfg, pack(package, cfg));
      drive(dut->i_mode, pack(package, mode));
      dut->i_rst_n = !reset;
      dut->i_adc_valid = in.adc_valid;
      dut->i_adc_data = static_cast<uint16_t>(in.adc_data) & 0xfff;
      dut->i_rx_valid = in.rx_valid;
      dut->i_rx_sample = static_cast<uint32_t>(in.rx_sample) & 0xfffff;
      dut->i_res_valid = in.res_valid;
      dut->i_residual = static_cast<uint32_t>(in.residual) & 0xfffff;
      dut->i_dec_valid = in.dec_valid;
      dut->i_dec_idx = in.dec_idx;
      dut->i_dec_data_const = in.dec_data_const;
      dut->i_err = static_cast<uint16_t>(in.err);
      dut->i_err_large = in.err_large;
      dut->i_x_cursor = static_cast<uint16_t>(in.x_cursor);
      dut->i_g_exp = in.g_exp;
      dut->i_norm_shift = in.norm_shift;
      dut->i_snap_req = in.snap_req;
      dut->i_snap_raddr = in.snap_raddr;
      older_raddr = last_raddr;
      older_while_busy = read_while_busy;
      last_raddr = in.snap_raddr;
      read_while_busy = busy_now;
      dut->i_ec_snap_data = in.ec_snap_data;
      dut->i_dfe_snap_data = in.dfe_snap_data;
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
    checks.expect(bursts > 0 && snaps > 0, "bursts detected and snapshots taken");
    checks.expect(snr_after_reset > 0, "SNR compared right after a reset");
    checks.expect(silent_rises > 0 && silent_alone > 0, "silence detected, some of it with no other suspect condition");
    checks.expect(silent_los > 0, "loss of signal after a held silence");
    checks.expect(overload_ends > 0 && overload_alone > 0, "overload holds ended, some cycles marked by the hold alone");
    checks.expect(load_on_decision > 0, "full-scale words in a decision's cycle");
    std::printf("result: overload hold checked in %llu cycles, %llu holds ended, %llu cycles marked by it alone, %llu loads "
                "in a decision's cycle\n",
                (unsigned long long)overload_checks, (unsigned long long)overload_ends, (unsigned long long)overload_alone,
                (unsigned long long)load_on_decision);
    checks.expect(directed_false_silence == 0, "no silence after a 3,200-symbol burst at +20 dB or a train of six 1,000-symbol bursts");
    checks.expect(directed_silence > 0, "a 40 dB drop after the bursts still detected");
    checks.expect(releases > 0 && release_tails > 0, "gain releases, some held past their burst by the margin flag");
    checks.expect(watch_rises > 0 && watch_falls > 0, "gain watch set and cleared");
    std::printf("result: both margin flags checked against their thresholds in %llu cycles, %llu of them with the MSE between the two\n",
                (unsigned long long)flag_checks, (unsigned long long)entry_apart[1]);
    checks.expect(entry_apart[0] > 0 && entry_apart[1] > 0, "entry flag below and between the thresholds");
    for (int constellation = 0; constellation < 5; ++constellation)
      checks.expect(margin_seen[constellation][0] && margin_seen[constellation][1],
                    "margin flag both ways with constellation code " + std::to_string(constellation));
    std::printf("result: %llu bursts, %llu gain releases, %llu gain watches, %llu snapshots, %llu silence rises (%llu cycles marked by it alone)\n",
                (unsigned long long)bursts, (unsigned long long)releases, (unsigned long long)watch_rises, (unsigned long long)snaps,
                (unsigned long long)silent_rises, (unsigned long long)silent_alone);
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
