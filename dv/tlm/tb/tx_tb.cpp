// Lockstep check of gdf_tx against the transmitter model.
#include <algorithm>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <string>

#include "Vgdf_tx.h"
#include "gdf_tlm_check.h"
#include "gdf_tlm_front.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using namespace gdf_tlm;

// LOCK-UP GUARD CASE
// Data beats are chosen from the line bits seen so far so that every
// scrambled bit would be 1 without the guard, then the FIFO runs empty.
// Without the guard the all-ones state and the all-ones idle input keep the
// line at one level.
namespace {

constexpr int kGuardConst = kPam16;
constexpr int kGuardBits = 4;
constexpr int kGuardDataSymbols = 200;
constexpr int kGuardIdleSymbols = 600;
constexpr uint32_t kLineMask = 0x7fffff;  // the 23 scrambled bits of the feedback

// The model's scrambler and pattern constants must be the package's.
void check_constants(const Package& package, Checks& checks) {
  checks.equal(package.constant("SCR_TAPS"), int64_t{kScrTaps}, "SCR_TAPS of the model");
  checks.equal(package.constant("SCR_GUARD_RUN"), int64_t{kScrGuardRun}, "SCR_GUARD_RUN of the model");
  checks.equal(package.constant("MARKER_WORD"), int64_t{kMarkerWord}, "MARKER_WORD of the model");
  checks.equal(package.constant("PAT_WORD_NOT_READY"), int64_t{kPatWords[0]}, "PAT_WORD_NOT_READY of the model");
  checks.equal(package.constant("PAT_WORD_READY"), int64_t{kPatWords[1]}, "PAT_WORD_READY of the model");
  checks.equal(package.constant("PAT_WORD_ECHO_CONV"), int64_t{kPatWords[2]}, "PAT_WORD_ECHO_CONV of the model");
}

// Scrambled bits of a mapped level, first in time at bit 0
int line_word(int level, int bits) {
  const int index = (level / (1 << (5 - bits)) + (1 << bits) - 1) / 2;
  return index ^ (index >> 1);
}

struct GuardSymbol {
  TxStrobe strobe;
  int given = 0;  // input bits of a switched symbol
  bool idle = false;
};

int guard_case(const std::string& package_file, uint64_t max_cycles, VerilatedContext& context) {
  Checks checks;
  try {
    Package package(package_file);
    check_constants(package, checks);

    // Feedback taps h[2], h[5], h[8], h[16], h[21] and h[23] from the package, bit 0 is h[1]
    const uint32_t line_taps = static_cast<uint32_t>(package.constant("SCR_TAPS"));
    const int guard_run = static_cast<int>(package.constant("SCR_GUARD_RUN"));
    auto dut = std::make_unique<Vgdf_tx>(&context);
    TxModel model;
    StreamRxModel receiver;
    Cfg cfg;
    cfg.tx.gain = 111;
    cfg.common.data_const = kGuardConst;
    Mode mode;
    mode.phase = kPhase4;
    mode.tx_src = kTxPattern;
    mode.tx_pattern = kPatMarker;

    std::deque<std::pair<uint64_t, GuardSymbol>> symbols;
    std::deque<uint64_t> pops;
    uint32_t line = 0;  // line bits from the model's levels, bit 0 the newest
    bool idle = false;
    int txd_data = 0;
    bool txd_valid = false;
    int next_strobe = 0, expected_dac = 0;
    bool dac_due = false;
    int data_sent = 0, idle_sent = 0, idle_seen = 0, data_seen = 0;
    std::set<int> idle_levels;
    int run = 0, last_bit = -1, longest_run = 0;
    int recovered_wrong = 0;
    uint64_t compared = 0;
    const int mask = (1 << kGuardBits) - 1;

    for (uint64_t cycle = 0;; ++cycle) {
      if ((max_cycles && cycle >= max_cycles) || cycle >= 200000) {
        std::printf("FAIL: watchdog\n");
        return 1;
      }
      if (idle_sent >= kGuardIdleSymbols && symbols.empty()) break;
      std::string at = "cycle " + std::to_string(cycle);

      // STIMULUS
      const bool reset = cycle < 3;
      const bool strobe = !reset && next_strobe-- <= 0;
      if (strobe) {
        next_strobe = 5;
        if (model.data_active()) mode.tx_src = kTxData;
        if (!idle && data_sent >= kGuardDataSymbols && (line & kLineMask) == kLineMask) idle = true;
        txd_valid = model.data_active() && !idle;
        uint32_t history = line;
        txd_data = 1 << kGuardBits;  // an upper bit the constellation ignores
        for (int n = 0; n < kGuardBits; ++n) {
          const int bit = 1 ^ __builtin_parity(history & line_taps);
          txd_data |= bit << n;
          history = (history << 1) | 1;
        }
      }

      // OBSERVE
      if (cycle >= 3) {
        if (dac_due) {
          checks.equal(sign_extend(dut->o_dac_data, 14), expected_dac, "DAC word, " + at);
        }
        if (!symbols.empty() && symbols.front().first == cycle) {
          const GuardSymbol& expected = symbols.front().second;
          const TxStrobe& s = expected.strobe;
          if (checks.expect(dut->o_sym_valid, "symbol valid, " + at)) {
            const int level = static_cast<int>(sign_extend(dut->o_sym_level, 6));
            checks.equal(level, s.level, "level, " + at);
            checks.equal(dut->o_sym_idx, s.idx, "index, " + at);
            checks.equal(dut->o_data_active, s.data_active, "data active, " + at);
            ++compared;

            // Receive demapper and descrambler on the sent level
            const int bits = receiver.decision(level, dut->o_data_active, kGuardConst, false);
            if (s.data_active) {
              data_seen += !expected.idle;
              if (!checks.equal(bits, expected.given, "descrambled bits, " + at)) ++recovered_wrong;
            }

            // Line seen in the idle stretch
            if (expected.idle) {
              ++idle_seen;
              idle_levels.insert(level);
              const int word = line_word(level, kGuardBits);
              for (int n = 0; n < kGuardBits; ++n) {
                const int bit = (word >> n) & 1;
                run = bit == last_bit ? run + 1 : 1;
                last_bit = bit;
                longest_run = std::max(longest_run, run);
              }
            }
          }
          symbols.pop_front();
        } else {
          checks.equal(dut->o_sym_valid, 0, "no unexpected symbol, " + at);
        }
        const bool pop_due = !pops.empty() && pops.front() == cycle;
        if (pop_due) pops.pop_front();
        checks.equal(dut->o_txd_pop, pop_due, "pop, " + at);
      }
      dac_due = false;

      if (strobe) {
        TxStrobe s = model.strobe(mode, cfg, txd_valid, txd_data);
        expected_dac = s.dac;
        dac_due = true;
        if (s.mapped) {
          const int bits = s.data_active ? kGuardBits : 1;
          const int word = line_word(s.level, bits);
          for (int n = 0; n < bits; ++n) line = ((line << 1) | ((word >> n) & 1)) & kLineMask;
          GuardSymbol symbol;
          symbol.strobe = s;
          symbol.given = txd_valid ? txd_data & mask : mask;
          symbol.idle = s.data_active && !txd_valid && idle;
          data_sent += s.data_active && txd_valid;
          idle_sent += symbol.idle;
          symbols.push_back({cycle + 4, symbol});
        }
        if (s.pop) pops.push_back(cycle + 1);
      }
      if (reset) {
        model.reset();
        receiver.reset();
      }

      drive(dut->i_cfg, pack(package, cfg));
      drive(dut->i_mode, pack(package, mode));
      dut->i_rst_n = !reset;
      dut->i_dac_strobe = strobe;
      dut->i_txd_valid = txd_valid;
      dut->i_txd_data = txd_data;
      dut->i_clk = 0;
      dut->eval();
      if (dac_due) {
        checks.equal(sign_extend(dut->o_dac_data, 14), expected_dac,
                     "DAC word at the strobe, " + at);
        dac_due = false;
      }
      dut->i_clk = 1;
      dut->eval();
      context.timeInc(1);
    }
    dut->final();
#if VM_COVERAGE
    context.coveragep()->write();
#endif

    // The guard keeps the idle line moving
    checks.expect(data_seen >= kGuardDataSymbols, "data symbols sent before the underrun");
    checks.expect(idle_seen >= kGuardIdleSymbols, "idle symbols seen on the line");
    checks.expect(idle_levels.size() > 1, "idle line takes more than one level (" +
                                              std::to_string(idle_levels.size()) + " seen)");
    checks.expect(longest_run <= guard_run + 1,
                  "longest idle run of equal line bits " + std::to_string(longest_run));
    std::printf("result: %llu symbols compared, %d data, %d idle, %zu idle levels, ",
                (unsigned long long)compared, data_seen, idle_seen, idle_levels.size());
    std::printf("longest idle run %d, %d wrong beats\n", longest_run, recovered_wrong);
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

}  // namespace

int main(int argc, char** argv) {
  std::string package_file = "rtl/pkg/gdf_pkg.sv", value, test_case;
  uint64_t seed = 1, max_cycles = 0;
  for (int i = 1; i < argc; ++i) {
    if (plusarg(argv[i], "package", value)) package_file = value;
    if (plusarg(argv[i], "seed", value)) seed = std::stoull(value);
    if (plusarg(argv[i], "max_cycles", value)) max_cycles = std::stoull(value);
    if (plusarg(argv[i], "case", value)) test_case = value;
  }
  VerilatedContext context;
  context.commandArgs(argc, argv);
  if (test_case == "guard") return guard_case(package_file, max_cycles, context);
  if (!test_case.empty()) {
    std::printf("FAIL: unknown case %s\n", test_case.c_str());
    return 1;
  }
  Checks checks;
  try {
    Package package(package_file);
    check_constants(package, checks);
    auto dut = std::make_unique<Vgdf_tx>(&context);
    TxModel model;
    std::mt19937_64 rng(seed);
    auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };
    Cfg cfg;
    cfg.tx.gain = 111;
    cfg.common.data_const = kPam16;
    Mode mode;
    std::deque<std::pair<uint64_t, TxStrobe>> symbols;
    std::deque<uint64_t> pops;
    std::deque<uint64_t> sats;
    bool started = false;
    int gap = 6, next_strobe = 0, block_left = 0, sat_seen = 0;
    int txd_data = 0;
    bool txd_valid = false;
    uint64_t compared = 0, switched = 0, opened = 0;
    int expected_dac = 0;
    bool dac_due = false;

    for (uint64_t cycle = 0; cycle < 400000; ++cycle) {
      if (max_cycles && cycle >= max_cycles) {
        std::printf("FAIL: watchdog\n");
        return 1;
      }
      std::string at = "cycle " + std::to_string(cycle);

      // STROBE AND THE VALUES THE UNIT TAKES ONE CLOCK LATER
      bool reset = cycle < 3 || pick(0, 150000) == 0;
      bool strobe = !reset && next_strobe-- <= 0;
      if (strobe) {
        next_strobe = gap - 1;
        if (--block_left <= 0) {
          block_left = pick(20, 400);
          gap = pick(0, 3) == 0 ? 5 : pick(5, 48);
          int kind = pick(0, 9);
          if (kind < 3) {
            mode.phase = pick(3, 5);
            mode.tx_src = kTxPattern;
            mode.tx_pattern = kPatMarker;
            block_left = pick(100, 500);
          } else if (kind < 5) {
            mode.tx_src = kTxData;
          } else {
            mode.phase = pick(0, 5);
            mode.tx_src = pick(0, 3);
            mode.tx_pattern = pick(0, 3);
          }
          cfg.tx.gain = pick(0, 4) == 0 ? pick(0, 255) : 111;
          cfg.common.data_const = pick(0, 7);
        }
        // The marker's sequence hands over to data within the block
        if (model.data_active() && mode.tx_src == kTxPattern && pick(0, 20) == 0) mode.tx_src = kTxData;
        txd_valid = pick(0, 9) != 0;
        txd_data = pick(0, 31);
      }

      // OBSERVE
      if (started) {
        if (dac_due) checks.equal(sign_extend(dut->o_dac_data, 14), expected_dac, "DAC word, " + at);
        if (!symbols.empty() && symbols.front().first == cycle) {
          const TxStrobe& s = symbols.front().second;
          if (checks.expect(dut->o_sym_valid, "symbol valid, " + at)) {
            checks.equal(sign_extend(dut->o_sym_level, 6), s.level, "level, " + at);
            checks.equal(dut->o_sym_idx, s.idx, "index, " + at);
            checks.equal(dut->o_data_active, s.data_active, "data active, " + at);
            ++compared;
            switched += s.data_active;
          }
          symbols.pop_front();
        } else {
          checks.equal(dut->o_sym_valid, 0, "no unexpected symbol, " + at);
        }
        bool pop_due = !pops.empty() && pops.front() == cycle;
        if (pop_due) pops.pop_front();
        checks.equal(dut->o_txd_pop, pop_due, "pop, " + at);
        bool sat_due = !sats.empty() && sats.front() == cycle;
        if (sat_due) sats.pop_front();
        checks.equal(dut->o_sat_dac, sat_due, "DAC saturation pulse, " + at);
        sat_seen += sat_due;
      }
      dac_due = false;

      // The last symbol was mapped at least four clocks ago, so the switch state has settled.
      const bool open_expected = model.open(mode);
      if (strobe) {
        TxStrobe s = model.strobe(mode, cfg, txd_valid, txd_data);
        expected_dac = s.dac;
        dac_due = true;
        if (s.sat_dac) sats.push_back(cycle + 4);
        if (s.mapped) symbols.push_back({cycle + 4, s});
        if (s.pop) pops.push_back(cycle + 1);
      }
      if (reset) {
        model.reset();
        symbols.clear();
        pops.clear();
        sats.clear();
      }

      drive(dut->i_cfg, pack(package, cfg));
      drive(dut->i_mode, pack(package, mode));
      dut->i_rst_n = !reset;
      dut->i_dac_strobe = strobe;
      dut->i_txd_valid = txd_valid;
      dut->i_txd_data = txd_data;
      dut->i_clk = 0;
      dut->eval();
      if (dac_due) {
        // o_dac_data is taken in the strobe cycle, before the edge
        checks.equal(sign_extend(dut->o_dac_data, 14), expected_dac, "DAC word at the strobe, " + at);
        dac_due = false;
      }
      if (strobe && started) {
        checks.equal(dut->o_tx_open, open_expected, "transmit direction open, " + at);
        opened += open_expected;
      }
      dut->i_clk = 1;
      dut->eval();
      context.timeInc(1);
      started = started || reset;
    }
    dut->final();
#if VM_COVERAGE
    context.coveragep()->write();
#endif
    checks.expect(sat_seen > 0, "DAC saturation pulses seen");
    checks.expect(switched > 0, "symbols sent after a switch to data");
    checks.expect(opened > 0, "strobes with the transmit direction open");
    std::printf("result: %llu symbols compared, %llu switched\n", (unsigned long long)compared,
                (unsigned long long)switched);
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
