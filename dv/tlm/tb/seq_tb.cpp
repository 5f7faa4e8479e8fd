// Lockstep check of gdf_seq against the sequencer model, driven by a scripted far end.
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vgdf_seq.h"
#include "gdf_tlm_check.h"
#include "gdf_tlm_front.h"
#include "gdf_tlm_seq.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using namespace gdf_tlm;

namespace {

// Bits the far end puts on the descrambled 2-PAM stream.
class FarEnd {
 public:
  int source = 0;  // 0 noise, 1 idle ones, 2 pattern, 3 marker then data
  int pattern = 0;
  bool complement = false;
  int position = 0;
  int marker_left = 0;
  int broken_bit = -1;  // marker bit sent inverted, -1 for none

  int next(std::mt19937_64& rng) {
    int b = 0;
    if (source == 0) {
      b = static_cast<int>(rng() & 1);
    } else if (source == 1) {
      b = 1;
    } else if (source == 2) {
      b = (kPatWords[pattern] >> (15 - position)) & 1;
      position = (position + 1) % 16;
    } else {
      if (marker_left > 8) {
        b = (kMarkerWord >> (marker_left - 9)) & 1;
        if (marker_left - 9 == broken_bit) b ^= 1;
      } else if (marker_left > 0) {
        b = 1;
      } else {
        b = static_cast<int>(rng() & 1);
      }
      if (marker_left > 0) --marker_left;
    }
    return complement ? b ^ 1 : b;
  }
  void send(int new_source, int new_pattern = 0) {
    if (new_source == 3 && source != 3) marker_left = 40;
    if (new_source != source || new_pattern != pattern) position = 0;
    source = new_source;
    pattern = new_pattern;
  }
};

}  // namespace

int main(int argc, char** argv) {
  std::string package_file = "rtl/pkg/gdf_pkg.sv", value;
  uint64_t seed = 1, max_cycles = 0;
  bool mid_resets = true;  // +mid_resets=0 leaves out the resets in traffic
  bool late_marker = false;  // +late_marker=1 holds the far marker, so the ready count decides
  // +far_apart=1 makes the two ends ready far apart, in both orders, and has the far end send its
  // ready word from phase 3A on in every fourth session.
  bool far_apart = false;
  // +missed_marker=1 runs 3B sessions of five kinds: as before, a far marker with one bit broken, the
  // far words lost for 440 or 520 symbols, and far words changing quickly while the own flag flickers.
  bool missed_marker = false;
  // +apply_drain=1 replaces the random commands by applies around data mode, each checked against the drain rule.
  bool apply_drain = false;
  for (int i = 1; i < argc; ++i) {
    if (plusarg(argv[i], "package", value)) package_file = value;
    if (plusarg(argv[i], "seed", value)) seed = std::stoull(value);
    if (plusarg(argv[i], "max_cycles", value)) max_cycles = std::stoull(value);
    if (plusarg(argv[i], "mid_resets", value)) mid_resets = value != "0";
    if (plusarg(argv[i], "late_marker", value)) late_marker = value != "0";
    if (plusarg(argv[i], "far_apart", value)) far_apart = value != "0";
    if (plusarg(argv[i], "missed_marker", value)) missed_marker = value != "0";
    if (plusarg(argv[i], "apply_drain", value)) apply_drain = value != "0";
  }
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Checks checks;
  try {
    Package package(package_file);
    auto dut = std::make_unique<Vgdf_seq>(&context);
    SeqModel model;
    const int mode_width = package.width("mode_t");
    std::mt19937_64 rng(seed);
    auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };
    Cfg cfg;
    cfg.seq.quiet_time = 30;
    cfg.seq.p1_time = 150;
    cfg.seq.p1_limit = 500;
    cfg.seq.p2_limit = 500;
    cfg.seq.p3a_time = far_apart ? 100 : 40;
    cfg.seq.p3b_limit = missed_marker ? 1500 : (far_apart ? 1000 : 400);
    cfg.seq.agc_time = 10;
    cfg.seq.gear_time_1 = 5;
    cfg.seq.gear_time_2 = 15;
    cfg.seq.gear_time_3 = 40;
    cfg.seq.handover_time = 20;
    cfg.seq.settle_time = 8;
    cfg.seq.freq_window = 6;
    cfg.seq.freq_band = 100;
    cfg.seq.handover_limit = 40;
    cfg.tloop.freq_limit = 32767;
    cfg.tloop.dither_steps = 4;
    cfg.tloop.dither_interval = 5;
    cfg.seq.ready_count = 10;
    cfg.seq.margin_time = 30;
    cfg.seq.master_loop_gear = 2;
    SeqOut expected;
    FarEnd far;
    bool started = false;
    int spacing = 32, slot = 0, rx_idx = 0, marker_ticks = 0, phase_ticks = 0, last_phase = 0;
    bool echo_conv = false, margin_ok = false, margin_entry = false, los = true, tx_active = false;
    bool beta_settled = false, dither_done = false;
    int eq_ticks = 0, dither_ticks = 0, settle_after = 10, dither_after = 20;
    // Ready exchange in 3B: order 0 as scripted below, 1 this end ready long before the far end,
    // 2 the far end ready long before this end, 3 the far ready word already on the line in 3A
    int order = 0, apart = 0, own_marker_at = -1;
    bool far_early = false;
    uint64_t sessions_3a = 0, sessions_3b = 0;
    uint64_t order_ok[4] = {0, 0, 0, 0}, order_bad[4] = {0, 0, 0, 0};
    constexpr int kRunBits = 32;  // a word's run restarts at the detector's clear
    uint64_t handover_ticks = 0, dither_seen = 0, dither_exits = 0;
    uint64_t data_ups = 0, retrains = 0, switches = 0, bits_idx = 0;
    uint64_t phase_seen[6] = {0, 0, 0, 0, 0, 0};
    uint64_t markers_on_count = 0;  // own marker started before the far marker
    // Missed far marker: the symbol of its first bit, and the retrains that follow
    constexpr int kOpenLimit = 512;  // SEQ_OPEN_LIMIT
    constexpr int kReadyHold = 64;   // SEQ_READY_HOLD
    constexpr int kLossStart = 60;   // 3B tick after which the far words are lost
    constexpr int kLateMarker = 800;
    enum Kind { kNormal = 0, kBroken, kLossShort, kLossLong, kQuickWords };
    const int loss_length[5] = {0, 0, 440, 520, 0};
    int kind = kNormal, quick_word = kPatReady, quick_left = 0;
    int64_t far_marker_symbol = -1, loss_symbol = -1;
    int64_t open_delay_min = -1, open_delay_max = -1;
    uint64_t kind_sessions[5] = {0, 0, 0, 0, 0}, kind_retrains[5] = {0, 0, 0, 0, 0};
    // Own ready word: ticks in a row, and the ends of a run checked against the hold
    int ready_run = 0;
    uint64_t ready_ends = 0, ready_ends_flag = 0;
    const int marker_after_master = late_marker ? 200 : 30;
    const int marker_after_slave = late_marker ? 200 : 25;
    // Frequency estimate stand-in: noisy stretches and quiet ones, moving at any cycle
    int64_t freq = 0;
    bool freq_quiet = false;
    std::deque<int64_t> freq_ticks;  // estimate at each receive tick, newest last
    bool handed_seen = false;
    uint64_t handovers_steady = 0, handovers_checked = 0, held_ticks = 0;
    // Slave exit from phase 1: the margin must have been up in ADAPT for a loss-of-signal time.
    // In a late-margin session the flag rises only just before the master falls silent.
    bool late_margin = false;
    int64_t symbol = 0, margin_first = -1;
    uint64_t slave_exits = 0, late_sessions = 0, late_exits = 0;
    // Restarts: a slave still sending while the master is quiet, a master that falls silent and
    // starts again while the slave listens, and a slave that never answers the master's phase 2
    enum Listen { kOnce = 0, kBursts, kLong };
    int talk_ticks = 0, listen = kOnce, since_wait = 0;
    bool p2_silent = false, last_master = false;
    uint64_t held_quiets = 0, quiet_exits = 0, p1_timeouts = 0, unheard = 0;
    // Applies around data mode, with tick 0 the tick that takes the pulse. A pulse in a tick's own cycle
    // is taken at the next tick, so that tick is tick -1.
    enum Pulse { kBetweenTicks = 0, kEntryTick, kLeaveTick };
    struct ApplyCase {
      const char* name;
      Pulse pulse;
      bool rate, constellation;
      int drained_at;  // tick that first sees i_tx_drained high, -1 for never
    };
    const ApplyCase apply_cases[] = {
        {"rate and constellation in the cycle of the tick that enters phase 4", kEntryTick, true, true, -1},
        {"constellation alone in the cycle of the tick that enters phase 4", kEntryTick, false, true, -1},
        {"rate and constellation in the cycle of the tick that leaves phase 4 on loss of signal", kLeaveTick, true, true, -1},
        {"rate and constellation, drained at tick 1", kBetweenTicks, true, true, 1},
        {"rate and constellation, drained at tick 9", kBetweenTicks, true, true, 9},
        {"rate and constellation, drained at tick 64", kBetweenTicks, true, true, 64},
        {"rate and constellation, never drained", kBetweenTicks, true, true, -1},
        {"constellation alone, drained at tick 5", kBetweenTicks, false, true, 5},
        {"rate alone", kBetweenTicks, true, false, -1},
    };
    constexpr int kApplyCases = sizeof(apply_cases) / sizeof(apply_cases[0]);
    constexpr int kDrainTicks = 64;
    constexpr int kApplyLead = 12;  // data-mode ticks before the apply
    constexpr int kApplyArmed = -3;  // waiting for the tick that enters phase 4
    int apply_case = -1, next_case = 0;
    int apply_tick = -1;
    bool apply_due = false;  // the pulse goes out in this tick's interval
    uint64_t apply_runs[kApplyCases] = {};

    const uint64_t cycles = missed_marker ? 2400000 : 900000;
    for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
      if (max_cycles && cycle >= max_cycles) {
        std::printf("FAIL: watchdog\n");
        return 1;
      }
      std::string at = "cycle " + std::to_string(cycle);

      // OBSERVE
      // A constellation apply made in data mode and taken in phase 4 retrains at the first later tick that
      // sees the stream drained, or at the 65th. Every other apply retrains at the tick that takes it. A
      // tick's result shows two cycles after its i_rx_valid.
      if (started && apply_case >= 0 && apply_tick >= -1 && slot == 2) {
        const ApplyCase& c = apply_cases[apply_case];
        const bool drains = c.pulse == kBetweenTicks && c.constellation;
        const int due = !drains ? 0 : (c.drained_at >= 0 ? c.drained_at : kDrainTicks + 1);
        const std::string what = std::string(c.name) + ", tick " + std::to_string(apply_tick) + ", " + at;
        const int dut_phase = unpack_mode(package, sample(dut->o_mode, mode_width)).phase;
        if (apply_tick < 0 && c.pulse == kEntryTick) {
          checks.expect(dut->o_data_mode && dut_phase == kPhase4 && !dut->o_retrain_evt, "phase 4 entered, " + what);
        } else if (apply_tick < 0) {
          checks.expect(dut->o_retrain_evt && dut_phase == kPhaseQuiet, "retrain from phase 4, " + what);
          checks.equal(dut->o_cause, SeqModel::kCauseLos, "loss-of-signal cause, " + what);
        } else if (apply_tick < due) {
          checks.expect(dut->o_data_mode && dut_phase == kPhase4 && !dut->o_retrain_evt,
                        "data mode held while the stream drains, " + what);
        } else {
          checks.expect(dut->o_retrain_evt && dut_phase == kPhaseQuiet && !dut->o_data_mode,
                        "retrain at the tick that takes the apply or ends the drain, " + what);
          checks.equal(dut->o_cause, SeqModel::kCauseApply, "apply cause, " + what);
          ++apply_runs[apply_case];
          apply_case = -1;
        }
      }
      if (started) {
        Bits mode_bits = pack(package, expected.mode);
        checks.equal(dut->o_mode, mode_bits.get(0, mode_bits.width()), "mode vector, " + at);
        checks.equal(dut->o_slice_switch, expected.slice_switch, "slicer switch, " + at);
        if (expected.slice_switch) checks.equal(dut->o_slice_switch_idx, expected.slice_switch_idx, "switch index, " + at);
        checks.equal(dut->o_data_mode, expected.data_mode, "data mode, " + at);
        checks.equal(dut->o_cause, expected.cause, "cause, " + at);
        checks.equal(dut->o_retrain_evt, expected.retrain_evt, "retrain event, " + at);
        checks.equal(dut->o_data_up_evt, expected.data_up_evt, "data up event, " + at);
        if (checks.failed > 0) break;
        // Phase 1 of a slave times out only p1_limit ticks after its stage left WAIT, and a master's
        // phase 2 retrains on loss of signal a quiet time after its stage found nothing.
        if (expected.retrain_evt && !last_master && last_phase == kPhase1) {
          checks.expect(expected.cause != SeqModel::kCauseTimeout || since_wait == cfg.seq.p1_limit,
                        "slave phase 1 timed out p1_limit ticks after the master's signal, " + at);
          p1_timeouts += expected.cause == SeqModel::kCauseTimeout;
        }
        if (expected.retrain_evt && last_master && last_phase == kPhase2 &&
            expected.cause == SeqModel::kCauseLos) {
          checks.expect(p2_silent && phase_ticks == cfg.seq.quiet_time + 1,
                        "master phase 2 retrained a quiet time after finding no slave, " + at);
          ++unheard;
        }
        if (expected.retrain_evt && expected.cause == SeqModel::kCauseMissedMarker) {
          ++kind_retrains[kind];
          if (kind == kBroken) {
            // The words end within the marker's 32 bits, and the count needs the limit and a tick more.
            // It runs from the entry to 3B where no far word was present before the marker.
            const int64_t delay = far_marker_symbol >= 0 ? symbol - far_marker_symbol : -1;
            checks.expect(delay >= 0 && delay <= kOpenLimit + 32 + 3 && phase_ticks >= kOpenLimit,
                          "missed marker found within its bound, " + at);
            open_delay_min = open_delay_min < 0 ? delay : std::min(open_delay_min, delay);
            open_delay_max = std::max(open_delay_max, delay);
          } else if (kind == kLossLong) {
            const int64_t delay = symbol - loss_symbol;
            checks.expect(delay >= kOpenLimit && delay <= kOpenLimit + 16, "lost words found within the limit, " + at);
          } else {
            checks.expect(false, "missed-marker retrain with the far words intact, " + at);
          }
        }
        data_ups += expected.data_up_evt;
        retrains += expected.retrain_evt;
        switches += expected.slice_switch;
      }

      // FAR END AND FLAGS, scripted on this end's phase at each tick
      bool reset = cycle < 3 || (pick(0, 200000) == 0 && mid_resets);
      SeqIn in;
      if (pick(0, 30) == 0) {
        const int swing = freq_quiet ? 20 : 2500;
        freq = std::max<int64_t>(-(1 << 23), std::min<int64_t>((1 << 23) - 1, freq + pick(-swing, swing)));
      }
      if (slot == 0 && !reset) {
        const Mode& m = expected.mode;
        int phase = m.phase;
        // A master leaves the quiet state on loss of signal, or at its hold limit.
        if (m.master && last_phase == kPhaseQuiet && phase == kPhase1) {
          checks.expect(los || phase_ticks >= cfg.seq.quiet_time + cfg.seq.p2_limit,
                        "master left the quiet state with the far end silent, " + at);
          ++quiet_exits;
          held_quiets += talk_ticks > cfg.seq.quiet_time;
        }
        if (!m.master && last_phase == kPhase1 && phase == kPhase2) {
          // The exit was decided at the previous tick, and the margin cannot have been seen
          // before the symbol at which the testbench first raised it in ADAPT.
          checks.expect(margin_first >= 0 && symbol - margin_first >= cfg.mon.los_time + 1,
                        "slave left phase 1 on a margin up for the loss-of-signal time, " + at);
          ++slave_exits;
          late_exits += late_margin;
        }
        if (phase != last_phase) {
          phase_ticks = 0;
          if (phase == kPhase1 && !m.master) {
            late_margin = pick(0, 3) == 0;
            late_sessions += late_margin;
            listen = pick(0, 3) == 0 ? kBursts : (pick(0, 3) == 0 ? kLong : kOnce);
          }
          if (phase == kPhaseQuiet) talk_ticks = pick(0, 2) == 0 ? pick(0, 3 * cfg.seq.quiet_time) : 0;
          if (phase == kPhase2) p2_silent = pick(0, 3) == 0;
        }
        // The slave's stage is in WAIT when no AGC field is set.
        if (!m.master && phase == kPhase1) {
          since_wait = !m.agc_acquire && !m.norm_latch && !m.agc_track ? 0 : since_wait + 1;
        }
        last_phase = phase;
        last_master = m.master;
        ++symbol;
        ++phase_ticks;
        ++phase_seen[phase];
        if (cycle % 50000 < static_cast<uint64_t>(spacing)) {
          cfg.common.master = pick(0, 1);
          // A flip of the far polarity breaks a word's run, so it waits for a phase without words
          // that the marker checks time.
          if (phase != kPhase3a && phase != kPhase3b) far.complement = pick(0, 4) == 0;
          spacing = pick(24, 48);
          const int handover[] = {0, 20, 30};
          const int settle[] = {0, 8, 20};
          cfg.seq.handover_time = handover[pick(0, 2)];
          cfg.seq.settle_time = settle[pick(0, 2)];
          cfg.seq.track_mm_z = pick(0, 5) == 0;
          cfg.seq.master_loop_gear = pick(0, 3);
          cfg.mon.los_time = pick(0, 1) ? 0 : pick(1, 12);
          cfg.tloop.dither_steps = pick(0, 8);
          cfg.ec.step_learn_hold = cfg.tloop.dither_steps & 1;  // a dither lead of 0 or 256 ticks
          const int window[] = {0, 6, 12};
          const int band[] = {0, 100, 3000};
          const int limit[] = {cfg.seq.handover_time, cfg.seq.handover_time + 25, 100000};
          cfg.seq.freq_window = window[pick(0, 2)];
          cfg.seq.freq_band = band[pick(0, 2)];
          cfg.seq.handover_limit = limit[pick(0, 2)];
          cfg.tloop.freq_limit = pick(0, 1) ? 32767 : 600;
        }

        // Handover rules: the estimate was in its band for the window before the handover
        // unless the limit decides, and the integrator is held from the handover on.
        freq_ticks.push_back(freq);
        if (freq_ticks.size() > 64) freq_ticks.pop_front();
        const bool receive_alone = m.master ? phase == kPhase2 : phase <= kPhase1;
        const bool handed = receive_alone && m.ffe_adapt && m.ted_sel != 0;
        if (handed && !handed_seen && cfg.seq.handover_limit == 100000) {
          // The mode seen now was decided from the previous tick's inputs, which judged the
          // window of the ticks before that.
          const size_t need = static_cast<size_t>(cfg.seq.freq_window) + 3;
          if (freq_ticks.size() >= need) {
            int64_t low = freq_ticks[freq_ticks.size() - need], high = low;
            for (size_t k = freq_ticks.size() - need; k + 2 < freq_ticks.size(); ++k) {
              low = std::min(low, freq_ticks[k]);
              high = std::max(high, freq_ticks[k]);
            }
            checks.expect(high - low <= cfg.seq.freq_band, "frequency estimate in its band before the handover, " + at);
            // The band may start on an estimate at the bound, so only the window's later ticks are held inside it.
            const int64_t bound = static_cast<int64_t>(cfg.tloop.freq_limit) << 8;
            bool inside = true;
            for (size_t k = freq_ticks.size() - need + 1; k + 2 < freq_ticks.size(); ++k)
              inside = inside && freq_ticks[k] < bound && freq_ticks[k] > -bound;
            checks.expect(inside, "frequency estimate inside its bound before the handover, " + at);
            ++handovers_checked;
          }
          ++handovers_steady;
        }
        if (handed) {
          checks.expect(m.tloop_int_freeze, "integrator held after the handover, " + at);
          ++held_ticks;
        }
        handed_seen = handed;
        if (pick(0, 40) == 0) freq_quiet = !freq_quiet;

        // Detector and loop stand-ins: beta settles some ticks after the handover and drops now
        // and then, and the dither ends some ticks after it starts, or never.
        eq_ticks = m.ted_sel != 0 ? eq_ticks + 1 : 0;
        beta_settled = eq_ticks > settle_after && pick(0, 60) != 0;
        dither_ticks = m.tloop_dither ? dither_ticks + 1 : 0;
        dither_done = dither_ticks > dither_after;
        if (eq_ticks == 1) settle_after = pick(0, 12);
        if (dither_ticks == 1) dither_after = pick(0, 20) == 0 ? 1000 : pick(0, 30);
        if ((phase == kPhase1 || phase == kPhase2) && m.ted_sel != 0) ++handover_ticks;
        dither_seen += m.tloop_dither;
        if (phase == kPhase3b && phase_ticks == 1 && m.master) ++dither_exits;

        if (phase == kPhase3a && phase_ticks == 1) far_early = far_apart && sessions_3a++ % 4 == 3;
        if (phase == kPhase3b && phase_ticks == 1) {
          order = far_early ? 3 : (far_apart ? static_cast<int>(sessions_3b++ % 3) : 0);
          apart = cfg.seq.ready_count + pick(100, 200);
          own_marker_at = -1;
          kind = missed_marker ? pick(0, 4) : kNormal;
          ++kind_sessions[kind];
          far.broken_bit = kind == kBroken ? pick(0, 31) : -1;
          far_marker_symbol = loss_symbol = -1;
          quick_left = 0;
          ready_run = 0;
        }
        bool own_marker = (m.tx_src == kTxPattern && m.tx_pattern == kPatMarker) || m.tx_src == kTxData;
        if (phase == kPhase3b && own_marker && own_marker_at < 0) own_marker_at = phase_ticks;
        if (m.master) {
          if (phase == kPhaseQuiet && phase_ticks < talk_ticks) {
            far.send(2, kPatEchoConv);
            los = false;
          } else if (phase <= kPhase1) {
            far.send(0);
            los = true;
          } else if (phase == kPhase2 && p2_silent) {
            far.send(0);
            los = true;
          } else if (phase == kPhase2) {
            far.send(phase_ticks > 30 ? 2 : 0, kPatEchoConv);
            los = phase_ticks < 5 || pick(0, 300) == 0;
          } else if (phase == kPhase3a) {
            far.send(2, far_early ? kPatReady : kPatNotReady);
          } else if (phase == kPhase3b && kind < kLossShort) {
            far.send(phase_ticks > marker_after_master ? 3 : 2, kPatReady);
          }
        } else {
          if (phase <= kPhase1) {
            // A master that hears no slave in its phase 2 retrains on loss of signal and starts its next
            // phase 1 after the quiet state, so a slave back in WAIT hears it again.
            const int limit = static_cast<int>(cfg.seq.p1_limit);
            const int restart = 80 + 2 * (static_cast<int>(cfg.seq.quiet_time) + 1);
            bool present = phase == kPhase1 && (listen == kBursts ? phase_ticks % 200 < 80
                                                : listen == kLong ? phase_ticks < limit + 100
                                                                  : phase_ticks % restart < 80);
            far.send(present ? 1 : 0);
            los = !present;
          } else if (phase == kPhase2) {
            far.send(phase_ticks > 40 ? 2 : 0, pick(0, 1) ? kPatNotReady : kPatReady);
            los = false;
          } else if (phase == kPhase3a) {
            far.send(2, far_early ? kPatReady : kPatNotReady);
          } else if (phase == kPhase3b && kind < kLossShort) {
            far.send(phase_ticks > marker_after_slave ? 3 : 2, kPatReady);
          }
        }
        if (phase == kPhase3b && order == 1) {
          far.send(phase_ticks > apart ? 3 : 2, kPatNotReady);
        } else if (phase == kPhase3b && (order == 2 || order == 3)) {
          far.send(own_marker_at >= 0 && phase_ticks > own_marker_at + 30 ? 3 : 2, kPatReady);
        }
        if (phase == kPhase3b && (kind == kLossShort || kind == kLossLong || kind == kQuickWords)) {
          const int lost = loss_length[kind];
          if (phase_ticks > kLateMarker) {
            far.send(3);
          } else if (lost > 0 && phase_ticks > kLossStart && phase_ticks <= kLossStart + lost) {
            far.send(0);
            if (loss_symbol < 0) loss_symbol = symbol;
          } else if (kind == kQuickWords) {
            // The ready word at least for the hold, the not-ready word for less than a detection
            if (quick_left == 0) {
              quick_word = quick_word == kPatReady ? kPatNotReady : kPatReady;
              quick_left = quick_word == kPatReady ? pick(kReadyHold, 100) : pick(1, 47);
            }
            --quick_left;
            far.send(2, quick_word);
          } else {
            far.send(2, kPatReady);
          }
        }
        if (phase == kPhase3b && far.source == 3 && far_marker_symbol < 0) far_marker_symbol = symbol;
        if (phase != kPhase3b) {
          kind = kNormal;
          far.broken_bit = -1;
        }

        // A ready word that ends without the marker, data or a phase change has run for the hold.
        const bool ready_now = phase == kPhase3b && m.tx_src == kTxPattern && m.tx_pattern == kPatReady;
        const bool not_ready_now = phase == kPhase3b && m.tx_src == kTxPattern && m.tx_pattern == kPatNotReady;
        if (not_ready_now && ready_run > 0) {
          checks.expect(ready_run >= kReadyHold, "ready word held for its hold time, " + at);
          ++ready_ends;
        }
        ready_run = ready_now ? ready_run + 1 : 0;
        int marker_after = m.master ? marker_after_master : marker_after_slave;
        if (phase == kPhase3b && phase_ticks <= marker_after && m.tx_src == kTxPattern && m.tx_pattern == kPatMarker)
          ++markers_on_count;
        if (phase >= kPhase3a) los = pick(0, 400) == 0;
        if (apply_drain && phase >= kPhase3a) los = false;
        if (apply_drain && apply_case >= 0) {
          const bool between = apply_cases[apply_case].pulse == kBetweenTicks;
          if (between && phase != kPhase4 && apply_tick < 0) apply_case = -1;
          if (apply_tick >= -1 && apply_case >= 0) ++apply_tick;
        } else if (apply_drain && apply_cases[next_case].pulse == kEntryTick) {
          apply_case = next_case;
          next_case = (next_case + 1) % kApplyCases;
          apply_tick = kApplyArmed;
        } else if (apply_drain && phase == kPhase4 && phase_ticks == kApplyLead) {
          apply_case = next_case;
          next_case = (next_case + 1) % kApplyCases;
          apply_tick = -2;
          apply_due = true;
          if (apply_cases[apply_case].pulse == kLeaveTick) los = true;
        }
        if (missed_marker && phase == kPhase3b) los = false;
        echo_conv = phase_ticks > 15 ? pick(0, 30) != 0 : pick(0, 3) == 0;
        margin_ok = phase_ticks > 10 ? pick(0, 40) != 0 : pick(0, 2) == 0;
        if (!m.master && phase == kPhase1 && late_margin) margin_ok = phase_ticks > 78;
        if (!m.master && phase == kPhase1 && listen == kLong) margin_ok = false;
        const bool slave_adapt = !m.master && phase == kPhase1 && m.ffe_adapt;
        if (!slave_adapt) {
          margin_first = -1;
        } else if (margin_ok && margin_first < 0) {
          margin_first = symbol;
        }
        margin_entry = margin_ok && pick(0, 5) != 0;
        if (phase == kPhase3b && kind == kQuickWords && phase_ticks < kLateMarker) {
          echo_conv = margin_ok = true;
          margin_entry = pick(0, 1) == 0;
          ready_ends_flag += ready_run > 0 && !margin_entry;
        }
        if (phase == kPhase3b && order != 0) {
          echo_conv = margin_ok = margin_entry = order == 1 || order == 3 ? phase_ticks > 2 : phase_ticks > apart;
          los = false;
        }
        if (phase == kPhase4 && phase_ticks == 1 && order != 0) {
          // An end ready first answers the far marker, and one ready last sends its own at once.
          bool ok = order == 1 ? own_marker_at > apart : (own_marker_at > apart && own_marker_at <= apart + 3);
          // A ready word left over from 3A must not count, so the ready count starts on the word found
          // in 3B. Both ends are ready from tick 3, and the switch bound of 48 + ready count + 3 runs from there.
          if (order == 3)
            ok = own_marker_at > kRunBits + cfg.seq.ready_count && own_marker_at <= 3 + 48 + cfg.seq.ready_count + 3;
          (ok ? order_ok : order_bad)[order]++;
        }
        marker_ticks = (m.tx_src == kTxPattern && m.tx_pattern == kPatMarker) || m.tx_src == kTxData ? marker_ticks + 1 : 0;
        tx_active = marker_ticks > 40;
        in.rx_valid = true;
        in.rx_idx = rx_idx & 0xff;
        ++rx_idx;
      }
      if (!reset && slot == 12) {
        in.bits_valid = true;
        in.bits = far.next(rng);
        in.bits_idx = static_cast<int>(bits_idx++ & 0xff);
      }
      in.echo_conv = echo_conv;
      in.margin_ok = margin_ok;
      in.margin_entry = margin_entry;
      in.los = los;
      in.tx_data_active = tx_active;
      in.tx_drained = pick(0, 20) == 0;
      if (apply_drain && apply_case >= 0) {
        const int drained_at = apply_cases[apply_case].drained_at;
        in.tx_drained = drained_at >= 0 && apply_tick >= drained_at;
      }
      in.beta_settled = beta_settled;
      in.dither_done = dither_done;
      in.freq = freq;
      if (!reset) {
        // Fewer retrain causes where whole ready exchanges must complete
        const int rare = far_apart || missed_marker ? 10 : 1;
        in.retrain_cmd = pick(0, 60000 * rare) == 0;
        in.apply = pick(0, 80000 * rare) == 0;
        in.const_apply = pick(0, 30000 * rare) == 0;
        in.realign_overrun = pick(0, 60000 * rare) == 0;
        in.burst_limit = pick(0, 30000 * rare) == 0;
        if (apply_drain) {
          in.retrain_cmd = in.apply = in.const_apply = in.realign_overrun = in.burst_limit = false;
          bool pulse = false;
          if (apply_case >= 0 && apply_cases[apply_case].pulse == kBetweenTicks) {
            pulse = apply_due && slot == spacing / 2;
          } else if (apply_case >= 0 && apply_cases[apply_case].pulse == kLeaveTick) {
            pulse = apply_due && slot == 1;
          } else if (apply_case >= 0 && apply_tick == kApplyArmed && slot == 1) {
            // A copy of the model tells whether the tick of this cycle enters phase 4. Only the timing of
            // the pulse comes from it, because the pulse is held past this tick.
            SeqModel probe = model;
            pulse = probe.clock(in, cfg).data_mode && !expected.data_mode;
          }
          if (pulse) {
            const ApplyCase& c = apply_cases[apply_case];
            checks.expect(dut->o_data_mode == (c.pulse != kEntryTick),
                          std::string("data mode in the apply cycle, ") + c.name + ", " + at);
            in.apply = c.rate;
            in.const_apply = c.constellation;
            apply_due = false;
            apply_tick = -1;
          }
        }
      }
      slot = (slot + 1) % spacing;

      if (reset) {
        apply_case = -1;
        apply_due = false;
        model.reset();
        expected = SeqOut();
        slot = 1;
        rx_idx = 0;
        bits_idx = 0;
      } else {
        expected = model.clock(in, cfg);
      }

      drive(dut->i_cfg, pack(package, cfg));
      dut->i_rst_n = !reset;
      dut->i_rx_valid = in.rx_valid;
      dut->i_rx_idx = in.rx_idx;
      dut->i_rx_bits_valid = in.bits_valid;
      dut->i_rx_bits = in.bits;
      dut->i_rx_bits_idx = in.bits_idx;
      dut->i_echo_conv = in.echo_conv;
      dut->i_margin_ok = in.margin_ok;
      dut->i_margin_entry = in.margin_entry;
      dut->i_los = in.los;
      dut->i_burst_limit = in.burst_limit;
      dut->i_realign_overrun = in.realign_overrun;
      dut->i_tx_data_active = in.tx_data_active;
      dut->i_tx_drained = in.tx_drained;
      dut->i_beta_settled = in.beta_settled;
      dut->i_dither_done = in.dither_done;
      dut->i_freq = static_cast<uint32_t>(in.freq) & 0xffffff;
      dut->i_retrain_cmd = in.retrain_cmd;
      dut->i_apply = in.apply;
      dut->i_const_apply = in.const_apply;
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
    std::printf("result: %llu entries to data mode, %llu retrains, %llu slicer switches; ticks in quiet, 1, 2, 3A, 3B, 4: %llu %llu %llu %llu %llu %llu\n",
                (unsigned long long)data_ups, (unsigned long long)retrains, (unsigned long long)switches,
                (unsigned long long)phase_seen[0], (unsigned long long)phase_seen[1], (unsigned long long)phase_seen[2],
                (unsigned long long)phase_seen[3], (unsigned long long)phase_seen[4], (unsigned long long)phase_seen[5]);
    std::printf("result: %llu ticks on the tracking detector in phases 1 and 2, %llu dither ticks, %llu master entries to 3B\n",
                (unsigned long long)handover_ticks, (unsigned long long)dither_seen, (unsigned long long)dither_exits);
    checks.expect(data_ups > 0, "data mode reached");
    checks.expect(handover_ticks > 0, "handover in receive-alone acquisition");
    std::printf("result: %llu handovers without a limit, %llu of them checked against the band, %llu held ticks\n",
                (unsigned long long)handovers_steady, (unsigned long long)handovers_checked,
                (unsigned long long)held_ticks);
    checks.expect(handovers_checked > 0 && held_ticks > 0, "handovers on a steady frequency estimate");
    checks.expect(dither_seen > 0 && dither_exits > 0, "master dither stage run and left");
    std::printf("result: %llu slave exits from phase 1, %llu late-margin sessions, %llu of them left phase 1\n",
                (unsigned long long)slave_exits, (unsigned long long)late_sessions, (unsigned long long)late_exits);
    checks.expect(slave_exits > 0 && late_sessions > 0, "slave exits from phase 1 and late-margin sessions run");
    std::printf("result: %llu master exits from the quiet state, %llu of them held by the far end, %llu slave phase 1 "
                "timeouts, %llu master phase 2 retrains on a silent slave\n",
                (unsigned long long)quiet_exits, (unsigned long long)held_quiets, (unsigned long long)p1_timeouts,
                (unsigned long long)unheard);
    checks.expect(held_quiets > 0 && p1_timeouts > 0 && unheard > 0, "restart cases run");
    if (far_apart) {
      std::printf("result: ready far apart, this end first: %llu as expected, %llu not; far end first: %llu as expected, %llu not\n",
                  (unsigned long long)order_ok[1], (unsigned long long)order_bad[1], (unsigned long long)order_ok[2],
                  (unsigned long long)order_bad[2]);
      std::printf("result: far ready word sent since 3A: %llu as expected, %llu not\n",
                  (unsigned long long)order_ok[3], (unsigned long long)order_bad[3]);
      checks.expect(order_ok[1] > 0 && order_ok[2] > 0, "data mode with the ends ready far apart in both orders");
      checks.expect(order_bad[1] == 0 && order_bad[2] == 0, "marker timing with the ends ready far apart");
      checks.expect(order_ok[3] > 0 && order_bad[3] == 0, "ready count started on the far word found in 3B");
    }
    std::printf("result: %llu ready words ended, each after its hold, %llu ticks with the entry flag low in a ready run\n",
                (unsigned long long)ready_ends, (unsigned long long)ready_ends_flag);
    if (missed_marker) {
      std::printf("result: 3B sessions as before, broken marker, words lost 440 and 520, quick words: %llu %llu %llu %llu %llu\n",
                  (unsigned long long)kind_sessions[0], (unsigned long long)kind_sessions[1],
                  (unsigned long long)kind_sessions[2], (unsigned long long)kind_sessions[3],
                  (unsigned long long)kind_sessions[4]);
      std::printf("result: missed-marker retrains in them: %llu %llu %llu %llu %llu, %lld to %lld symbols after a broken marker's first bit\n",
                  (unsigned long long)kind_retrains[0], (unsigned long long)kind_retrains[1],
                  (unsigned long long)kind_retrains[2], (unsigned long long)kind_retrains[3],
                  (unsigned long long)kind_retrains[4], (long long)open_delay_min, (long long)open_delay_max);
      checks.expect(kind_retrains[kBroken] > 0 && kind_retrains[kLossLong] > 0, "retrains on a missed marker and on lost words");
      checks.expect(kind_sessions[kLossShort] > 0 && kind_sessions[kQuickWords] > 0, "short losses and quick words run");
      checks.expect(ready_ends_flag > 0, "ready words held against a low entry flag");
    }
    if (apply_drain) {
      std::printf("result: applies around data mode checked against the drain rule:");
      for (int k = 0; k < kApplyCases; ++k) std::printf(" %llu", (unsigned long long)apply_runs[k]);
      std::printf("\n");
      for (int k = 0; k < kApplyCases; ++k)
        checks.expect(apply_runs[k] > 0, std::string("apply case run: ") + apply_cases[k].name);
    }
    if (late_marker) {
      std::printf("result: %llu ticks of own marker before the far marker\n", (unsigned long long)markers_on_count);
      checks.expect(markers_on_count > 0, "own marker sent on the ready count alone");
    }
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
