// Lockstep check of gdf_stream against the stream model.
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <string>

#include "Vgdf_stream.h"
#include "gdf_tlm_check.h"
#include "gdf_tlm_stream.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using namespace gdf_tlm;

namespace {

// SESSION CASE
// The unit talks to itself over a line of a few symbols, with the testbench as the
// transmitter on the FIFO head and as the far slicer. The final check is the rule of
// which beats of a session arrive, kept apart from the model.
constexpr int kSymbolClocks = 30;
constexpr int kMapSlot = 0;
constexpr int kDecisionSlot = 12;
constexpr int kEventSlot = 18;     // openings, closings and resets, away from the other slots
constexpr int kLineSymbols = 5;    // symbols from a map to the decision of that symbol
constexpr int kWriteDelay = 3;     // clocks from a decision to its delay line write
constexpr size_t kDelay = 64;      // BURST_WINDOW_MAX
constexpr size_t kTxDepth = 16;
constexpr size_t kRxDepth = 32;
constexpr int kIdle = -1;          // idle beat of an underrun
constexpr int kNoise = -2;         // decision taken on a silent line

struct LineSymbol {
  int level = 0;
  bool data = false;  // sent in the data constellation
  bool first = false;  // first symbol of a transmit opening
  int id = kIdle;
  int value = 0;
};

struct RxBeat {
  int id = kIdle;
  int value = 0;
  bool first = false;
  bool suspect = false;  // still in the delay line when the receive direction closed
};

enum class Ending { kReceiverFirst, kTransmitterFirst, kSoftReset, kHardReset };

int session_case(const std::string& package_file, uint64_t seed, uint64_t max_cycles, VerilatedContext& context) {
  Checks checks;
  try {
    Package package(package_file);
    auto dut = std::make_unique<Vgdf_stream>(&context);
    std::mt19937_64 rng(seed);
    auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };
    Mode mode;
    Scrambler scrambler;

    // Link state
    int data_const = kPam4;
    bool tx_open = false, rx_open = false, rx_listening = true;
    bool opening_first = false;
    std::deque<LineSymbol> line;
    std::deque<std::pair<int, int>> tx_queue;  // id and value in the unit's transmit FIFO
    int next_id = 0;

    // Receive path as the specification states it
    std::deque<std::pair<uint64_t, std::pair<bool, RxBeat>>> pending;  // write cycle, open, beat
    std::deque<std::pair<bool, RxBeat>> delay;
    std::deque<RxBeat> rx_queue;  // receive FIFO, output register first
    bool first_pending = true, first_carry = false;

    // Fate of every accepted beat
    std::set<int> lost;
    std::vector<int> delivered;
    int accepted = 0, sent_after_close = 0, lost_tx_reset = 0, lost_rx_reset = 0, dropped = 0;
    int openings = 0, firsts = 0, idles = 0, noise = 0, underruns = 0, marked = 0;
    int stall_left = 0;
    int source_rate = 700;  // chance of tvalid a cycle, in thousandths
    int ending_counts[4] = {};

    // Session plan, in symbols
    enum class Stage { kClosed, kOpen, kTail } stage = Stage::kClosed;
    Ending ending = Ending::kReceiverFirst;
    int stage_left = 40;
    int reset_left = 0;
    bool hard = false;

    uint64_t symbol = 0;
    int slot = 0;
    const uint64_t limit = 2000000;
    for (uint64_t cycle = 0; cycle < limit; ++cycle) {
      if (max_cycles && cycle >= max_cycles) {
        std::printf("FAIL: watchdog\n");
        return 1;
      }
      const std::string at = "cycle " + std::to_string(cycle);
      const bool start = cycle < 3;

      // SESSION EVENTS
      bool soft_now = false, hard_now = start;
      if (!start && slot == kEventSlot && reset_left == 0) {
        if (--stage_left <= 0) {
          switch (stage) {
            case Stage::kClosed:
              // The transmitter switches: the next symbol is its first data symbol.
              tx_open = true;
              opening_first = true;
              rx_listening = true;
              stage = Stage::kOpen;
              stage_left = pick(0, 3) == 0 ? pick(5, 80) : pick(200, 900);
              ending = static_cast<Ending>(pick(0, 3));
              if (pick(0, 3) == 0) stall_left = pick(30, 120) * kSymbolClocks;
              // A slow source leaves the transmitter without a beat now and then.
              source_rate = pick(0, 2) == 0 ? pick(20, 40) : 700;
              break;
            case Stage::kOpen:
              ++ending_counts[static_cast<int>(ending)];
              if (ending == Ending::kReceiverFirst) {
                rx_open = false;
                rx_listening = false;
                stage = Stage::kTail;
                stage_left = pick(1, 30);
              } else if (ending == Ending::kTransmitterFirst) {
                tx_open = false;
                stage = Stage::kTail;
                stage_left = pick(1, 30);
              } else {
                hard = ending == Ending::kHardReset;
                reset_left = 4;
                stage = Stage::kClosed;
                stage_left = pick(30, 120);
              }
              break;
            case Stage::kTail:
              tx_open = false;
              rx_open = false;
              rx_listening = false;
              stage = Stage::kClosed;
              stage_left = pick(30, 120);
              break;
          }
        }
      }
      if (reset_left > 0) {
        if (hard) {
          hard_now = true;
        } else {
          soft_now = true;
        }
        --reset_left;
      }
      const bool rst_n = !hard_now;
      const bool dp_rst_n = rst_n && !soft_now;
      if (!dp_rst_n) {
        tx_open = rx_open = false;
        rx_listening = false;
      }

      // STIMULUS
      const bool tx_tvalid = pick(0, 999) < source_rate;
      const int tx_tdata = pick(0, 255);
      if (stall_left > 0) --stall_left;
      const bool rx_tready = stall_left == 0 && pick(0, 9) < 8;
      const bool pop = dp_rst_n && slot == kMapSlot && tx_open;
      bool dec_valid = false;
      LineSymbol decided;
      if (dp_rst_n && slot == kDecisionSlot && line.size() > kLineSymbols) {
        decided = line.front();
        line.pop_front();
        dec_valid = true;
      }
      const int bits = data_const + 1;
      const int mask = (1 << bits) - 1;

      drive(dut->i_mode, pack(package, mode));
      dut->i_rst_n = rst_n;
      dut->i_dp_rst_n = dp_rst_n;
      dut->i_data_mode = tx_open && rx_open;
      dut->i_tx_open = tx_open;
      dut->i_const_apply = 0;
      dut->i_tx_tvalid = tx_tvalid;
      dut->i_tx_tdata = tx_tdata;
      dut->i_rx_tready = rx_tready;
      dut->i_txd_pop = pop;
      dut->i_suspect = 0;
      dut->i_data_const = data_const;

      // Far receiver: opens on the first data symbol of a transmit opening
      bool dec_open = false;
      if (dec_valid) {
        if (decided.first && rx_listening) {
          rx_open = true;
          ++openings;
        }
        dec_open = rx_open;
        if (!decided.data && rx_open) {
          // A silent line under an open receiver: any level of the data grid
          decided.level = grid_level(pick(0, mask), bits);
          decided.id = kNoise;
        }
        if (decided.data && !rx_open && decided.id >= 0) {
          lost.insert(decided.id);
          ++sent_after_close;
        }
      }
      dut->i_dec_valid = dec_valid;
      dut->i_dec_level = static_cast<uint8_t>(decided.level) & 0x3f;
      dut->i_dec_idx = static_cast<uint8_t>(symbol);
      dut->i_dec_data_const = dec_open;
      dut->i_clk = 0;
      dut->eval();

      // TRANSMIT PORT
      if (!start) {
        const bool ready = dp_rst_n && tx_open && tx_queue.size() < kTxDepth;
        checks.equal(dut->o_tx_tready, ready, "transmit ready, " + at);
        checks.equal(dut->o_txd_valid, dp_rst_n && !tx_queue.empty(), "FIFO head valid, " + at);
        checks.equal(dut->o_tx_underrun_evt, pop && tx_queue.empty(), "underrun, " + at);
      }

      // TRANSMITTER: one symbol a symbol time, on the line kLineSymbols later
      if (slot == kMapSlot && !start) {
        LineSymbol sent;
        sent.data = tx_open;
        sent.first = tx_open && opening_first;
        opening_first = opening_first && !tx_open;
        int word_bits = 1, value = 1;
        if (pop && !tx_queue.empty()) {
          checks.equal(dut->o_txd_data & 0x1f, tx_queue.front().second, "FIFO head data, " + at);
          sent.id = tx_queue.front().first;
          value = tx_queue.front().second & mask;
          tx_queue.pop_front();
        } else if (pop) {
          value = mask;
          ++underruns;
        }
        if (sent.data) word_bits = bits;
        sent.value = value;
        int word = 0;
        for (int n = 0; n < word_bits; ++n) word |= scrambler.scramble((value >> n) & 1) << n;
        int index = 0;
        for (int n = word_bits - 1; n >= 0; --n) {
          const int upper = n == word_bits - 1 ? 0 : (index >> (n + 1)) & 1;
          index |= (upper ^ ((word >> n) & 1)) << n;
        }
        sent.level = grid_level(index, word_bits);
        line.push_back(sent);
      }

      // RECEIVE PATH: decisions enter the delay line kWriteDelay clocks later
      if (dec_valid) {
        RxBeat beat;
        beat.id = decided.data ? decided.id : kNoise;
        beat.value = decided.data ? decided.value : -1;
        pending.push_back({cycle + kWriteDelay, {dec_open, beat}});
      }
      bool expect_overflow = false;
      if (!pending.empty() && pending.front().first == cycle) {
        auto entry = pending.front().second;
        pending.pop_front();
        if (!entry.first) {
          first_pending = true;
          for (auto& older : delay) older.second.suspect = true;
        } else {
          entry.second.first = first_pending;
          first_pending = false;
        }
        delay.push_back(entry);
        if (delay.size() > kDelay) {
          auto leaving = delay.front();
          delay.pop_front();
          if (leaving.first) {
            RxBeat beat = leaving.second;
            beat.first = beat.first || first_carry;
            const size_t fifo_count = rx_queue.size() - (dut->o_rx_tvalid ? 1 : 0);
            if (fifo_count >= kRxDepth) {
              expect_overflow = true;
              first_carry = beat.first;
              if (beat.id >= 0) lost.insert(beat.id);
              ++dropped;
            } else {
              rx_queue.push_back(beat);
              first_carry = false;
            }
          }
        }
      }
      if (!start) checks.equal(dut->o_rx_overflow_evt, expect_overflow, "overflow, " + at);

      // RECEIVE PORT
      if (!start) {
        if (dut->o_rx_tvalid && rx_tready) {
          if (checks.expect(!rx_queue.empty(), "beat offered with none expected, " + at)) {
            const RxBeat beat = rx_queue.front();
            rx_queue.pop_front();
            checks.equal(dut->o_rx_tuser >> 1, beat.first, "first mark, " + at);
            checks.equal(dut->o_rx_tuser & 1, beat.suspect, "suspect mark, " + at);
            marked += beat.suspect;
            firsts += beat.first;
            if (beat.id == kNoise) {
              ++noise;
            } else {
              checks.equal(dut->o_rx_tdata, beat.value, "receive data, " + at);
              if (beat.id == kIdle) {
                checks.equal(beat.value, mask, "idle beat all ones, " + at);
                ++idles;
              } else {
                delivered.push_back(beat.id);
              }
            }
          }
        }
      }

      // TRANSFERS AT THE EDGE
      if (tx_tvalid && dut->o_tx_tready) {
        tx_queue.push_back({next_id++, tx_tdata & 0x1f});
        ++accepted;
      }
      if (!dp_rst_n) {
        // The transmit FIFO, the delay line and the receive FIFO are emptied, and only a hard
        // reset withdraws the offered beat.
        for (auto& queued : tx_queue) lost.insert(queued.first);
        lost_tx_reset += static_cast<int>(tx_queue.size());
        tx_queue.clear();
        const bool keep = rst_n && dut->o_rx_tvalid && !rx_tready && !rx_queue.empty();
        std::deque<RxBeat> gone;
        for (auto& entry : pending)
          if (entry.second.first) gone.push_back(entry.second.second);
        for (auto& entry : delay)
          if (entry.first) gone.push_back(entry.second);
        for (size_t n = keep ? 1 : 0; n < rx_queue.size(); ++n) gone.push_back(rx_queue[n]);
        for (auto& beat : gone)
          if (beat.id >= 0) {
            lost.insert(beat.id);
            ++lost_rx_reset;
          }
        pending.clear();
        delay.clear();
        if (keep) {
          rx_queue.resize(1);
        } else {
          rx_queue.clear();
        }
        first_pending = true;
        first_carry = false;

        // Symbols still on the line reach a receiver that has closed.
        for (auto& symbol_on_line : line)
          if (symbol_on_line.id >= 0) {
            lost.insert(symbol_on_line.id);
            ++sent_after_close;
          }
        line.clear();
        if (!rst_n && !start) data_const = pick(0, 4);
      }
      dut->i_clk = 1;
      dut->eval();
      context.timeInc(1);
      if (++slot == kSymbolClocks) {
        slot = 0;
        ++symbol;
      }
    }
    dut->final();
#if VM_COVERAGE
    context.coveragep()->write();
#endif

    // Every accepted beat arrived once and in order, or was lost for a cause the rule names
    int expected_next = 0, missing = 0;
    std::set<int> seen;
    for (int id : delivered) {
      checks.expect(seen.insert(id).second, "beat " + std::to_string(id) + " delivered twice");
      checks.expect(lost.count(id) == 0, "beat " + std::to_string(id) + " delivered after it was lost");
      while (expected_next < id) {
        if (!lost.count(expected_next)) ++missing;
        ++expected_next;
      }
      checks.expect(id >= expected_next, "beat " + std::to_string(id) + " out of order");
      expected_next = id + 1;
    }
    checks.equal(missing, 0, "accepted beats neither delivered nor lost for a stated cause");
    for (int ending = 0; ending < 4; ++ending)
      checks.expect(ending_counts[ending] > 0, "session ending " + std::to_string(ending) + " exercised");
    checks.expect(sent_after_close > 0 && lost_tx_reset > 0 && dropped > 0 && idles > 0 && noise > 0,
                  "losses after a receiver closed, at resets and for overflow, idle and noise beats seen");
    checks.expect(firsts > 0 && openings > 0, "receive openings with first marks");
    checks.expect(marked > 0, "beats marked by a close of the receive direction");
    std::printf("result: %d accepted, %zu delivered, %d idle, %d from a silent line, %d receive openings, "
                "%d first marks, %d marked at a close, lost: %d after the receiver closed, %d in the transmit FIFO "
                "and %d in the receive path at resets, %d overflow drops, %d underruns\n",
                accepted, delivered.size(), idles, noise, openings, firsts, marked, sent_after_close, lost_tx_reset,
                lost_rx_reset, dropped, underruns);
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
  if (test_case == "session") return session_case(package_file, seed, max_cycles, context);
  if (!test_case.empty()) {
    std::printf("FAIL: unknown case %s\n", test_case.c_str());
    return 1;
  }
  Checks checks;
  try {
    Package package(package_file);
    auto dut = std::make_unique<Vgdf_stream>(&context);
    StreamModel model;
    std::mt19937_64 rng(seed);
    auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };
    Mode mode;
    StreamOut expected;
    Scrambler scrambler;
    bool started = false, data_mode = false, data_flag = false, tx_open = false;
    int spacing = 24, slot = 0, idx = 0, data_const = 0, ready_percent = 90;
    uint64_t beats_out = 0, drops = 0, overflows = 0, underruns = 0, beats_in = 0;

    for (uint64_t cycle = 0; cycle < 400000; ++cycle) {
      if (max_cycles && cycle >= max_cycles) {
        std::printf("FAIL: watchdog\n");
        return 1;
      }
      std::string at = "cycle " + std::to_string(cycle);

      // REGISTERED OUTPUTS
      if (started) {
        checks.equal(dut->o_rx_tvalid, expected.rx_tvalid, "receive valid, " + at);
        if (expected.rx_tvalid) {
          checks.equal(dut->o_rx_tdata, expected.rx_tdata, "receive data, " + at);
          checks.equal(dut->o_rx_tuser, expected.rx_tuser, "receive user, " + at);
        }
        checks.equal(dut->o_rx_bits_valid, expected.rx_bits_valid, "bits valid, " + at);
        if (expected.rx_bits_valid) {
          checks.equal(dut->o_rx_bits, expected.rx_bits, "bits, " + at);
          checks.equal(dut->o_rx_bits_idx, expected.rx_bits_idx, "bits index, " + at);
        }
        if (checks.failed > 0) break;
      }

      // STIMULUS
      StreamIn in;
      in.rst_n = !(cycle < 3 || pick(0, 150000) == 0);
      in.dp_rst_n = in.rst_n && pick(0, 60000) != 0;
      if (pick(0, 4000) == 0) {
        data_mode = pick(0, 3) != 0;
        tx_open = pick(0, 3) != 0;
        data_flag = pick(0, 1);
        data_const = pick(0, 7);
        mode.rx_invert = pick(0, 5) == 0;
        spacing = pick(24, 48);
        ready_percent = pick(0, 2) == 0 ? pick(0, 30) : 95;
      }
      in.mode = mode;
      in.data_mode = data_mode;
      in.tx_open = tx_open;
      in.const_apply = pick(0, 1500) == 0;
      in.tx_tvalid = pick(0, 3) != 0;
      in.tx_tdata = pick(0, 255);
      in.rx_tready = pick(0, 99) < ready_percent;
      in.txd_pop = slot == 5 && tx_open && pick(0, 4) != 0;
      in.suspect = pick(0, 20) == 0;
      if (slot == 0) {
        int constellation = data_flag ? std::min(data_const, 4) : kPam2;
        int b = constellation + 1;
        int index = 0;
        for (int n = 0; n < b; ++n) index |= scrambler.scramble(pick(0, 1)) << n;
        in.dec_valid = true;
        in.dec_level = grid_level(index, b);
        in.dec_idx = idx++ & 0xff;
        in.dec_data_const = data_flag;
        in.data_const = data_const;
      }
      slot = (slot + 1) % spacing;

      // LEVELS, before the edge
      StreamLevels l = model.levels(in);
      drive(dut->i_mode, pack(package, mode));
      dut->i_rst_n = in.rst_n;
      dut->i_dp_rst_n = in.dp_rst_n;
      dut->i_data_mode = in.data_mode;
      dut->i_const_apply = in.const_apply;
      dut->i_tx_tvalid = in.tx_tvalid;
      dut->i_tx_tdata = in.tx_tdata;
      dut->i_rx_tready = in.rx_tready;
      dut->i_txd_pop = in.txd_pop;
      dut->i_tx_open = in.tx_open;
      dut->i_dec_valid = in.dec_valid;
      dut->i_dec_level = static_cast<uint8_t>(in.dec_level) & 0x3f;
      dut->i_dec_idx = in.dec_idx;
      dut->i_dec_data_const = in.dec_data_const;
      dut->i_data_const = in.data_const;
      dut->i_suspect = in.suspect;
      dut->i_clk = 0;
      dut->eval();
      if (started) {
        checks.equal(dut->o_tx_tready, l.tx_tready, "transmit ready, " + at);
        checks.equal(dut->o_txd_valid, l.txd_valid, "FIFO head valid, " + at);
        if (l.txd_valid) checks.equal(dut->o_txd_data, l.txd_data, "FIFO head, " + at);
        checks.equal(dut->o_tx_drained, l.tx_drained, "drained, " + at);
      }
      beats_in += in.tx_tvalid && l.tx_tready;
      bool offered = expected.rx_tvalid && in.rx_tready;
      expected = model.clock(in);
      if (!in.rst_n) expected = StreamOut();
      const StreamEvents& e = model.events();
      if (started) {
        checks.equal(dut->o_tx_underrun_evt, e.tx_underrun, "underrun, " + at);
        checks.equal(dut->o_rx_overflow_evt, e.rx_overflow, "overflow, " + at);
        checks.equal(dut->o_tx_flush_drop_evt, e.tx_flush_drop, "flush drop, " + at);
      }
      beats_out += offered;
      drops += e.tx_flush_drop;
      overflows += e.rx_overflow;
      underruns += e.tx_underrun;
      dut->i_clk = 1;
      dut->eval();
      context.timeInc(1);
      started = started || !in.rst_n;
    }
    dut->final();
#if VM_COVERAGE
    context.coveragep()->write();
#endif
    std::printf("result: %llu beats in, %llu beats out, %llu flush drops, %llu overflows, %llu underruns\n",
                (unsigned long long)beats_in, (unsigned long long)beats_out, (unsigned long long)drops,
                (unsigned long long)overflows, (unsigned long long)underruns);
    checks.expect(drops > 0 && overflows > 0 && underruns > 0, "flush, overflow and underrun happened");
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
