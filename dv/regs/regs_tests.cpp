#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>
#include <vector>

#include "gdf_regs.h"
#include "regs_bench.h"
#include "regs_map.h"
#include "verilated_cov.h"

namespace regsbench {
namespace {

// Documented behaviour that the header cannot carry
constexpr uint32_t kMaxDataConst = 4;
constexpr int kSoftResetCycles = 4;
constexpr uint32_t kCounterMax = 65535;
constexpr int kPgaLatency = 7;  // strobes between a code change and the sample it applies to
constexpr int kAfeRateDelay = 8;  // quiet receive symbols before o_afe_rate follows
constexpr int kFirstDecisionSample = 92;      // the 24th selected sample after the first one
constexpr uint64_t kFirstDecisionCycles = 13 + 33 + 21;  // its strobe to the decision: front end, canceller, equalizer
constexpr uint64_t kGainWatchdogSymbols = 64;  // margin, far past the first decision

constexpr int kDacMax = 8191;
constexpr int kDacMin = -8192;
constexpr int kAdcMax = 2047;

struct Options {
  uint64_t max_cycles = 0;
  uint32_t seed = 1;
  std::string header;
  std::string test;
  int address_width = 0;
};

uint32_t lowest_bit(uint32_t mask) { return mask & (~mask + 1); }

uint32_t field_get(uint32_t word, uint32_t mask) { return (word & mask) / lowest_bit(mask); }

uint32_t field_put(uint32_t word, uint32_t mask, uint32_t value) {
  return (word & ~mask) | ((value * lowest_bit(mask)) & mask);
}

uint32_t byte_mask(uint8_t strobes) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; ++byte)
    if (strobes & (1 << byte)) mask |= 0xFFu << (8 * byte);
  return mask;
}

// PGA GAIN UNDO AND DC REMOVAL
// An independent implementation of the receive front end's first two stages,
// used only to count the samples whose DC-free value is clamped.
class DcModel {
 public:
  DcModel() {
    for (int code = 0; code < 64; ++code) {
      const double undo = std::pow(10.0, -0.75 * code / 20.0);
      int exponent = 0;
      while (undo * std::ldexp(1.0, exponent) < 0.5) ++exponent;
      exponent_[code] = exponent;
      mantissa_[code] = static_cast<int64_t>(std::llround(undo * std::ldexp(1.0, 15 + exponent)));
    }
  }

  void reset() {
    accumulator_ = 0;
    codes_.clear();
    clamped = 0;
    lost = false;
  }

  void set_shift(int shift) { shift_ = shift; }

  void sample(uint64_t index, int code, int adc) {
    if (index != codes_.size()) lost = true;
    codes_.push_back(code);
    const int in_force = index < kPgaLatency ? 0 : codes_[index - kPgaLatency];
    const int64_t m = mantissa_[in_force];
    const int e = exponent_[in_force];
    const int64_t x = clamp((adc * m + (int64_t{1} << (6 + e))) >> (7 + e));
    const int64_t d = accumulator_ >> 12;
    const int64_t free = x - d;
    const int64_t y = clamp(free);
    if (y != free) ++clamped;
    int64_t increment;
    if (shift_ <= 12) {
      increment = y * (int64_t{1} << (12 - shift_));
    } else {
      increment = (y + (int64_t{1} << (shift_ - 13))) >> (shift_ - 12);
    }
    accumulator_ += increment;
  }

  uint64_t clamped = 0;
  bool lost = false;  // a strobe reached the model out of order

 private:
  static int64_t clamp(int64_t value) {
    const int64_t high = (int64_t{1} << 19) - 1;
    const int64_t low = -(int64_t{1} << 19);
    return value > high ? high : value < low ? low : value;
  }

  int64_t mantissa_[64];
  int exponent_[64];
  int64_t accumulator_ = 0;
  int shift_ = 0;
  std::vector<int> codes_;
};

class RegsTest {
 public:
  RegsTest(int argc, char** argv, const Options& options)
      : bench(argc, argv, options.max_cycles, options.seed, options.address_width) {
    const std::string error = map.read(options.header);
    if (!error.empty()) {
      std::printf("FAIL: register header: %s\n", error.c_str());
      std::exit(1);
    }
    bench.on_adc_strobe = [this](uint64_t index, int code, int sample) {
      dc.sample(index, code, sample);
      if (record_strobes_) strobe_cycles_.push_back(bench.cycle());
    };
    bench.on_dac_word = [this](int word) {
      if (word == kDacMax || word == kDacMin) ++dac_clamped;
    };
  }

  int run(const std::string& name);

  Bench bench;
  RegisterMap map;
  DcModel dc;
  uint64_t dac_clamped = 0;

 private:
  // CHECKS
  void check(bool ok, const char* format, ...) __attribute__((format(printf, 3, 4)));
  void expect_transfer(const Transfer& t, bool error, int waits, const std::string& what);
  uint32_t read_ok(uint32_t address, const std::string& what, int idle = 0);
  void write_ok(uint32_t address, uint32_t data, const std::string& what, uint8_t strobes = 0xF, int idle = 0);
  int waits_for(bool write, uint32_t address) const;
  uint32_t stored(const Register& reg, uint32_t old, uint32_t data, uint8_t strobes) const;

  // MODEL OF THE WRITABLE REGISTERS
  void reset_model();
  void write_model(uint32_t address, uint32_t data, uint8_t strobes = 0xF);
  uint32_t field_mask(const char* reg, const char* field) const { return map.get(reg).field(field); }

  // SCENARIOS
  void parser_matches_header();
  void first_access_after_hard_reset();
  void reset_values();
  void gain_from_reset();
  void gain_until_first_decision(const char* reset, const Transfer& first);
  void read_reset_cause();
  void access_types();
  void unmapped_addresses();
  void random_traffic(int transfers);
  void interrupts_and_retrain();
  void snapshot();
  void shadow_and_apply();
  void dac_saturation();
  void dc_saturation();
  void soft_reset();
  bool retrain_after_soft_reset(int cycles);
  void hard_reset(const char* label);
  void clear_irq_status();
  uint32_t status_field(const char* field);
  bool wait_status(const char* field, uint32_t value, uint64_t symbols);
  uint32_t sat_address(uint32_t point) const { return map.get("SAT_COUNT").address(point); }

  std::map<uint32_t, uint32_t> model_;  // RW registers by address
  uint64_t checks_ = 0;
  uint64_t failures_ = 0;
  uint32_t reset_cause_ = 0;
  uint32_t software_cause_ = 0;
  bool record_strobes_ = false;
  std::vector<uint64_t> strobe_cycles_;
};

// CHECKS
void RegsTest::check(bool ok, const char* format, ...) {
  ++checks_;
  if (ok) return;
  ++failures_;
  if (failures_ > 200) return;
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(bench.cycle()), text);
}

int RegsTest::waits_for(bool write, uint32_t address) const {
  uint32_t entry = 0;
  const Register* reg = map.at(address & ~3u, &entry);
  return !write && reg && reg->name == "SNAP" ? 2 : 1;
}

void RegsTest::expect_transfer(const Transfer& t, bool error, int waits, const std::string& what) {
  check(t.error == error, "%s: pslverr %d, expected %d", what.c_str(), t.error, error);
  check(t.waits == waits, "%s: %d wait states, expected %d", what.c_str(), t.waits, waits);
  if (t.error) check(t.data == 0, "%s: read data 0x%08X with pslverr, expected 0", what.c_str(), t.data);
}

uint32_t RegsTest::read_ok(uint32_t address, const std::string& what, int idle) {
  const Transfer t = bench.read(address, idle);
  expect_transfer(t, false, waits_for(false, address), what);
  return t.data;
}

void RegsTest::write_ok(uint32_t address, uint32_t data, const std::string& what, uint8_t strobes, int idle) {
  const Transfer t = bench.write(address, data, strobes, idle);
  expect_transfer(t, false, 1, what);
  write_model(address, data, strobes);
}

uint32_t RegsTest::stored(const Register& reg, uint32_t old, uint32_t data, uint8_t strobes) const {
  const uint32_t bytes = byte_mask(strobes);
  uint32_t value = ((old & ~bytes) | (data & bytes)) & reg.mask;
  if (reg.name == "CFG_COMMON") {
    const uint32_t mask = reg.field("DATA_CONST");
    if (field_get(value, mask) > kMaxDataConst) value = field_put(value, mask, kMaxDataConst);
  }
  return value;
}

void RegsTest::reset_model() {
  model_.clear();
  for (const Register& reg : map.registers())
    if (reg.access == Access::kRW)
      for (uint32_t n = 0; n < reg.count; ++n) model_[reg.address(n)] = reg.resets[n];
}

void RegsTest::write_model(uint32_t address, uint32_t data, uint8_t strobes) {
  uint32_t entry = 0;
  const Register* reg = map.at(address & ~3u, &entry);
  if (!reg || reg->access != Access::kRW) return;
  uint32_t& value = model_[reg->address(entry)];
  value = stored(*reg, value, data, strobes);
}

void RegsTest::hard_reset(const char* label) {
  dc.reset();
  dac_clamped = 0;
  const Transfer t = bench.hard_reset(8, GDF_ID_OFFSET);
  expect_transfer(t, false, 1, std::string("ID read in the first cycle after the hard reset before ") + label);
  check(t.data == map.get("ID").resets[0], "ID read after the hard reset: 0x%08X", t.data);
  reset_model();
}

void RegsTest::clear_irq_status() {
  write_ok(GDF_IRQ_STATUS_OFFSET, map.get("IRQ_STATUS").mask, "IRQ_STATUS clear");
}

uint32_t RegsTest::status_field(const char* field) {
  return field_get(read_ok(GDF_STATUS_OFFSET, "STATUS"), field_mask("STATUS", field));
}

bool RegsTest::wait_status(const char* field, uint32_t value, uint64_t symbols) {
  for (uint64_t i = 0; i < symbols; ++i) {
    if (status_field(field) == value) return true;
    bench.run_symbols(1);
  }
  return status_field(field) == value;
}

// PARSER
// The run-time reading of the header must agree with what the compiler sees.
void RegsTest::parser_matches_header() {
  check(map.get("ID").offset == GDF_ID_OFFSET && map.get("ID").resets[0] == GDF_ID_RESET, "header reading: ID");
  check(map.get("CFG_COMMON").resets[0] == GDF_CFG_COMMON_RESET, "header reading: CFG_COMMON reset");
  check(map.get("CFG_TX").offset == GDF_CFG_TX_OFFSET, "header reading: CFG_TX offset");
  check(map.get("SAT_COUNT").count == GDF_SAT_COUNT_COUNT, "header reading: SAT_COUNT entries");
  check(map.get("SAT_COUNT").offset == GDF_SAT_COUNT_OFFSET(0), "header reading: SAT_COUNT offset");
  check(map.get("CFG_BETA").count == GDF_CFG_BETA_COUNT, "header reading: CFG_BETA entries");
  check(map.get("CFG_BETA").resets[1] == GDF_CFG_BETA_RESET_1, "header reading: CFG_BETA reset 1");
  check(map.get("SNAP").count == GDF_SNAP_COUNT && map.get("SNAP").offset == GDF_SNAP_OFFSET(0),
        "header reading: SNAP window");
  check(map.get("IRQ_STATUS").access == Access::kW1C && map.get("CTRL").access == Access::kW1P,
        "header reading: access types");
  check(map.get("SNAP").address(map.get("SNAP").count) <= bench.address_space(),
        "snapshot window outside the %d-bit address", bench.address_width());
}

// FIRST ACCESS AFTER A HARD RESET
// The bench holds an access phase through reset and starts a read in the
// last reset cycle, so its access phase is the first cycle after reset.
void RegsTest::first_access_after_hard_reset() {
  // A full-scale square on the ADC while in reset, and none after
  bench.adc_source = [this](uint64_t) {
    return bench.top().i_rst_n ? 0 : (bench.cycle() / 6) & 1 ? kAdcMax : -kAdcMax - 1;
  };
  hard_reset("the first scenario");
  bench.adc_source = nullptr;
  const Register& sat = map.get("SAT_COUNT");
  for (uint32_t n = 0; n < sat.count; ++n)
    check(read_ok(sat.address(n), "SAT_COUNT after reset") == 0, "SAT_COUNT[%u] counted in reset", n);
  const Transfer t = bench.read(GDF_ID_OFFSET);
  expect_transfer(t, false, 1, "ID read back to back after the first one");
  check(t.data == GDF_ID_RESET, "ID 0x%08X", t.data);

  // Byte offsets inside a word select the same word
  for (uint32_t low = 1; low < 4; ++low) {
    const Transfer offset = bench.read(GDF_ID_OFFSET + low);
    expect_transfer(offset, false, 1, "ID read at byte offset " + std::to_string(low));
    check(offset.data == GDF_ID_RESET, "ID at byte offset %u reads 0x%08X", low, offset.data);
  }
}

// RESET VALUES
void RegsTest::reset_values() {
  hard_reset("the reset values");
  for (const Register& reg : map.registers()) {
    for (uint32_t n = 0; n < reg.count; ++n) {
      const std::string what = reg.name + "[" + std::to_string(n) + "] after reset";
      const uint32_t value = read_ok(reg.address(n), what, static_cast<int>(bench.random()() % 3));
      if (reg.access == Access::kW1P) {
        check(value == 0, "%s reads 0x%08X, a W1P register reads zero", what.c_str(), value);
      } else if (reg.has_reset) {
        check(value == reg.resets[n], "%s: 0x%08X, expected 0x%08X", what.c_str(), value, reg.resets[n]);
      } else if (reg.name != "SNAP") {
        check((value & ~reg.mask) == 0, "%s: reserved bits set in 0x%08X", what.c_str(), value);
      }
    }
  }

  // Hardware state that the documents define after reset
  check(status_field("PHASE") == 0, "STATUS.PHASE is not the quiet state after reset");
  reset_cause_ = status_field("CAUSE");
  const uint32_t agc = read_ok(GDF_AGC_OFFSET, "AGC");
  check(field_get(agc, GDF_AGC_PGA_CODE_MASK) == bench.top().o_pga_code, "AGC.PGA_CODE %u differs from o_pga_code %u",
        field_get(agc, GDF_AGC_PGA_CODE_MASK), bench.top().o_pga_code);
  const uint32_t gain = read_ok(GDF_GAIN_OFFSET, "GAIN");
  const uint32_t g_init = field_get(GDF_CFG_DFE_RESET, GDF_CFG_DFE_G_INIT_MASK);
  check(field_get(gain, GDF_GAIN_G_MASK) == g_init, "GAIN.G 0x%X after reset, expected G_INIT 0x%X",
        field_get(gain, GDF_GAIN_G_MASK), g_init);
  check(field_get(gain, GDF_GAIN_CM1_MASK) == 0, "GAIN.CM1 0x%X after reset", field_get(gain, GDF_GAIN_CM1_MASK));
  const uint32_t phase = read_ok(GDF_PHASE_OFFSET, "PHASE");
  check(phase == 0, "PHASE 0x%08X after reset, no step has been acknowledged", phase);
  check(!bench.top().o_irq, "o_irq high after reset");
}

// GAIN FROM A RESET TO THE FIRST DECISION
// GAIN reads 0 from a hard or a soft reset until the first decision, and then
// the newest decision's g and c[-1], which are CFG_DFE.G_INIT and 0 in the
// quiet state. The ADC samples are numbered from the end of the reset, the
// 24th selected one starts the first decision, and the decision follows its
// strobe by a fixed latency, so the cycle of the first decision is known.
void RegsTest::gain_from_reset() {
  record_strobes_ = true;
  strobe_cycles_.clear();
  dc.reset();
  dac_clamped = 0;
  const Transfer hard = bench.hard_reset(8, GDF_GAIN_OFFSET);
  reset_model();
  gain_until_first_decision("hard", hard);

  // A soft reset, with the first read's access phase in the first cycle after it
  const Transfer reset = bench.write(GDF_CTRL_OFFSET, GDF_CTRL_SOFT_RESET_MASK, 0xF, 0);
  expect_transfer(reset, false, 1, "CTRL.SOFT_RESET");
  const uint64_t first_after = reset.setup_cycle + 2 + kSoftResetCycles;
  const Transfer soft = bench.read(GDF_GAIN_OFFSET, static_cast<int>(first_after - 1 - bench.cycle()));
  check(soft.setup_cycle + 1 == first_after, "GAIN read not placed at the first cycle after the soft reset");
  gain_until_first_decision("soft", soft);
  record_strobes_ = false;
}

// Reads GAIN back to back after the first read until it changes. A read whose
// access phase starts before the first decision must read 0, and one that
// starts in its cycle or later must read the first decision's g and c[-1].
void RegsTest::gain_until_first_decision(const char* reset, const Transfer& first) {
  const uint64_t first_cycle = first.setup_cycle + 1;
  const uint32_t g_init = field_get(GDF_CFG_DFE_RESET, GDF_CFG_DFE_G_INIT_MASK);
  const uint32_t phase = field_get(GDF_CFG_RXFE_RESET, GDF_CFG_RXFE_SAMPLE_PHASE_MASK);
  check(g_init != 0, "CFG_DFE.G_INIT resets to 0, so GAIN.G cannot show the first decision");
  expect_transfer(first, false, 1, std::string("GAIN read in the first cycle after the ") + reset + " reset");
  check(first.data == 0, "GAIN 0x%08X in the first cycle after the %s reset, 0 until the first decision", first.data,
        reset);

  // Reads until the change, and the last read before it
  size_t start = 0;
  while (start < strobe_cycles_.size() && strobe_cycles_[start] < first_cycle) ++start;
  uint64_t before_cycle = first_cycle;
  Transfer t = first;
  while (t.data == first.data && strobe_cycles_.size() < start + 4 * kGainWatchdogSymbols) {
    before_cycle = t.setup_cycle + 1;
    t = bench.read(GDF_GAIN_OFFSET);
    expect_transfer(t, false, 1, std::string("GAIN after the ") + reset + " reset");
  }
  const uint64_t change_cycle = t.setup_cycle + 1;
  check(t.data != first.data, "GAIN 0x%08X unchanged %llu receive symbols after the %s reset", t.data,
        static_cast<unsigned long long>(kGainWatchdogSymbols), reset);

  // The cycle of the first decision from the strobes after the reset
  const size_t sample = start + phase + kFirstDecisionSample;
  check(sample < strobe_cycles_.size(), "no 24th selected sample after the %s reset", reset);
  if (sample < strobe_cycles_.size()) {
    const uint64_t decision = strobe_cycles_[sample] + kFirstDecisionCycles;
    check(change_cycle >= decision, "GAIN changed in cycle %llu after the %s reset, before the first decision in %llu",
          static_cast<unsigned long long>(change_cycle), reset, static_cast<unsigned long long>(decision));
    check(before_cycle < decision, "GAIN still 0 in cycle %llu after the %s reset, the first decision was in %llu",
          static_cast<unsigned long long>(before_cycle), reset, static_cast<unsigned long long>(decision));
    std::printf("GAIN after the %s reset: last zero read %lld cycles before the first decision, first new read %lld "
                "after\n", reset, static_cast<long long>(decision - before_cycle),
                static_cast<long long>(change_cycle - decision));
  }
  check(field_get(t.data, GDF_GAIN_G_MASK) == g_init, "GAIN.G 0x%X at the first decision after the %s reset, "
        "expected G_INIT 0x%X", field_get(t.data, GDF_GAIN_G_MASK), reset, g_init);
  check(field_get(t.data, GDF_GAIN_CM1_MASK) == 0, "GAIN.CM1 0x%X at the first decision after the %s reset",
        field_get(t.data, GDF_GAIN_CM1_MASK), reset);
}

void RegsTest::read_reset_cause() {
  hard_reset("the reset cause");
  check(status_field("PHASE") == 0, "STATUS.PHASE is not the quiet state after reset");
  reset_cause_ = status_field("CAUSE");
}

// ACCESS TYPES
void RegsTest::access_types() {
  hard_reset("the access types");
  for (const Register& reg : map.registers()) {
    for (uint32_t n = 0; n < reg.count; ++n) {
      const uint32_t address = reg.address(n);
      const std::string what = reg.name + "[" + std::to_string(n) + "]";
      switch (reg.access) {
        case Access::kRW: {
          const uint32_t patterns[] = {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au,
                                       static_cast<uint32_t>(bench.random()())};
          for (uint32_t pattern : patterns) {
            write_ok(address, pattern, what + " write");
            const uint32_t value = read_ok(address, what + " read back");
            check(value == model_[address], "%s: wrote 0x%08X, read 0x%08X, expected 0x%08X", what.c_str(), pattern,
                  value, model_[address]);
          }
          // Each strobe pattern over a known word
          for (uint8_t strobes = 0; strobes < 16; ++strobes) {
            write_ok(address, 0x00000000u, what + " clear");
            const uint32_t data = bench.random()();
            write_ok(address, data, what + " strobed write", strobes);
            const uint32_t value = read_ok(address, what + " strobed read back");
            check(value == model_[address], "%s: strobes 0x%X data 0x%08X read 0x%08X, expected 0x%08X", what.c_str(),
                  strobes, data, value, model_[address]);
          }
          write_ok(address, reg.resets[n], what + " restore");
          break;
        }
        case Access::kRO:
        case Access::kRC: {
          const uint32_t before = read_ok(address, what + " read");
          const Transfer t = bench.write(address, ~before, 0xF, 0);
          expect_transfer(t, true, 1, what + " write to a read-only register");
          if (reg.access == Access::kRO && reg.has_reset) {
            const uint32_t after = read_ok(address, what + " read after a refused write");
            check(after == before, "%s changed from 0x%08X to 0x%08X by a refused write", what.c_str(), before, after);
          }
          break;
        }
        case Access::kW1C: {
          // Nothing sets the status here, so a write of ones leaves it clear
          const uint32_t before = read_ok(address, what + " read");
          write_ok(address, 0xFFFFFFFFu, what + " write ones");
          const uint32_t after = read_ok(address, what + " read after ones");
          check((after & ~before) == 0, "%s: writing ones set bits 0x%08X", what.c_str(), after & ~before);
          check((after & ~reg.mask) == 0, "%s: reserved bits 0x%08X", what.c_str(), after & ~reg.mask);
          break;
        }
        case Access::kW1P: {
          write_ok(address, 0x00000000u, what + " write of zeros");
          const uint32_t value = read_ok(address, what + " read");
          check(value == 0, "%s reads 0x%08X", what.c_str(), value);
          break;
        }
      }
    }
  }

  // A write of zeros to CTRL starts nothing
  check(!status_field("SNAP_BUSY"), "a write of zeros to CTRL started a snapshot");
}

// UNMAPPED ADDRESSES
// Every word of the address space that holds no register refuses reads and
// writes, and the writes leave every register as it was.
void RegsTest::unmapped_addresses() {
  hard_reset("the unmapped addresses");
  int unmapped = 0;
  for (uint32_t address = 0; address < bench.address_space(); address += 4) {
    uint32_t entry = 0;
    if (map.at(address, &entry)) continue;
    ++unmapped;
    char name[32];
    std::snprintf(name, sizeof name, "unmapped 0x%03X", address);
    const uint8_t low = static_cast<uint8_t>(bench.random()() & 3);
    expect_transfer(bench.read(address | low, unmapped & 1), true, 1, std::string(name) + " read");
    expect_transfer(bench.write(address | low, 0xFFFFFFFFu, 0xF, unmapped & 2), true, 1, std::string(name) + " write");
  }
  check(unmapped > 0, "no unmapped address in a %d-bit space", bench.address_width());

  for (const auto& entry : model_) {
    const uint32_t value = read_ok(entry.first, "register after the unmapped writes");
    check(value == entry.second, "register 0x%03X is 0x%08X after writes to unmapped addresses, expected 0x%08X",
          entry.first, value, entry.second);
  }
  check(read_ok(GDF_IRQ_STATUS_OFFSET, "IRQ_STATUS") == 0, "IRQ_STATUS set by unmapped writes");
  check(status_field("PHASE") == 0 && status_field("CAUSE") == reset_cause_, "unmapped writes started a command");
}

// BACK-TO-BACK AND WAITED TRANSFERS
// Random reads and writes of the writable registers, with and without idle
// cycles between them, against the model.
void RegsTest::random_traffic(int transfers) {
  std::vector<uint32_t> addresses;
  for (const auto& entry : model_) addresses.push_back(entry.first);
  for (int i = 0; i < transfers; ++i) {
    const uint32_t address = addresses[bench.random()() % addresses.size()];
    const int idle = bench.random()() % 4 == 0 ? static_cast<int>(bench.random()() % 5) : 0;
    if (bench.random()() & 1) {
      const uint8_t strobes = static_cast<uint8_t>(bench.random()() & 0xF);
      write_ok(address, bench.random()(), "random write", strobes, idle);
    } else {
      const uint32_t value = read_ok(address, "random read", idle);
      check(value == model_[address], "random read of 0x%03X: 0x%08X, expected 0x%08X", address, value,
            model_[address]);
    }
  }
}

// INTERRUPTS AND RETRAIN
void RegsTest::interrupts_and_retrain() {
  hard_reset("the interrupts");
  const Register& status = map.get("IRQ_STATUS");
  const uint32_t retrain = status.field("RETRAIN");

  check(read_ok(GDF_IRQ_STATUS_OFFSET, "IRQ_STATUS") == 0, "IRQ_STATUS not clear after reset");
  write_ok(GDF_CTRL_OFFSET, GDF_CTRL_RETRAIN_MASK, "CTRL.RETRAIN");
  bench.run_symbols(2);
  uint32_t value = read_ok(GDF_IRQ_STATUS_OFFSET, "IRQ_STATUS after a retrain");
  check(value == retrain, "IRQ_STATUS 0x%08X after a software retrain, expected 0x%08X", value, retrain);
  software_cause_ = status_field("CAUSE");
  check(software_cause_ != reset_cause_, "STATUS.CAUSE %u after a software retrain is the reset cause",
        software_cause_);
  check(status_field("PHASE") == 0, "STATUS.PHASE not quiet after a retrain");
  check(!bench.top().o_irq, "o_irq high with every interrupt disabled");

  // Enable, mask and strobes
  write_ok(GDF_IRQ_ENABLE_OFFSET, retrain, "IRQ_ENABLE.RETRAIN");
  check(bench.top().o_irq, "o_irq low in the cycle after enabling a set status bit");
  write_ok(GDF_IRQ_ENABLE_OFFSET, map.get("IRQ_ENABLE").mask & ~retrain, "IRQ_ENABLE all others");
  check(!bench.top().o_irq, "o_irq high with the set bit disabled");
  write_ok(GDF_IRQ_ENABLE_OFFSET, retrain, "IRQ_ENABLE.RETRAIN again");
  check(bench.top().o_irq, "o_irq low with the set bit enabled");

  write_ok(GDF_IRQ_STATUS_OFFSET, 0, "IRQ_STATUS write of zero");
  check(read_ok(GDF_IRQ_STATUS_OFFSET, "IRQ_STATUS") == retrain, "a write of zero cleared IRQ_STATUS");
  write_ok(GDF_IRQ_STATUS_OFFSET, retrain, "IRQ_STATUS strobed off", 0x0);
  check(read_ok(GDF_IRQ_STATUS_OFFSET, "IRQ_STATUS") == retrain, "a write with its strobe low cleared IRQ_STATUS");
  check(bench.top().o_irq, "o_irq dropped without a clear");
  write_ok(GDF_IRQ_STATUS_OFFSET, retrain, "IRQ_STATUS clear");
  check(!bench.top().o_irq, "o_irq high in the cycle after its status bit was cleared");
  check(read_ok(GDF_IRQ_STATUS_OFFSET, "IRQ_STATUS") == 0, "IRQ_STATUS not cleared by a 1");

  // A second retrain sets the bit again and raises o_irq
  write_ok(GDF_CTRL_OFFSET, GDF_CTRL_RETRAIN_MASK, "CTRL.RETRAIN");
  bench.run_symbols(2);
  check(bench.top().o_irq, "o_irq low after a retrain with its bit enabled");
  check(status_field("CAUSE") == software_cause_, "STATUS.CAUSE differs between two software retrains");
  write_ok(GDF_IRQ_ENABLE_OFFSET, 0, "IRQ_ENABLE off");
  clear_irq_status();
  check(!bench.top().o_irq, "o_irq high after clearing");

  // A command bit with its strobe low starts nothing
  write_ok(GDF_CTRL_OFFSET, GDF_CTRL_RETRAIN_MASK | GDF_CTRL_SNAP_REQ_MASK, "CTRL strobed off", 0x0);
  bench.run_symbols(2);
  check(read_ok(GDF_IRQ_STATUS_OFFSET, "IRQ_STATUS") == 0, "a CTRL write with its strobe low started a command");
  check(!status_field("SNAP_BUSY"), "a CTRL write with its strobe low started a snapshot");
}

// SNAPSHOT
void RegsTest::snapshot() {
  hard_reset("the snapshot");
  const Register& snap = map.get("SNAP");
  const uint32_t g_init = field_get(GDF_CFG_DFE_RESET, GDF_CFG_DFE_G_INIT_MASK);
  const uint32_t done = GDF_IRQ_STATUS_SNAP_DONE_MASK;
  write_ok(GDF_IRQ_ENABLE_OFFSET, done, "IRQ_ENABLE.SNAP_DONE");

  write_ok(GDF_CTRL_OFFSET, GDF_CTRL_SNAP_REQ_MASK, "CTRL.SNAP_REQ");
  check(status_field("SNAP_BUSY") == 1, "STATUS.SNAP_BUSY low right after a request");
  for (int i = 0; i < 4; ++i) {
    const uint32_t word = static_cast<uint32_t>(bench.random()() % snap.count);
    const uint32_t value = read_ok(snap.address(word), "SNAP read during a capture");
    check(value == 0, "SNAP[%u] reads 0x%08X during a capture", word, value);
  }
  check(!bench.top().o_irq, "o_irq high before the snapshot ended");
  check(wait_status("SNAP_BUSY", 0, 200), "snapshot still busy after 200 symbols");
  check(read_ok(GDF_IRQ_STATUS_OFFSET, "IRQ_STATUS") == done, "IRQ_STATUS.SNAP_DONE not set alone after a snapshot");
  check(bench.top().o_irq, "o_irq low with SNAP_DONE set and enabled");

  // Taken in the quiet state after reset, where no filter adapts
  for (uint32_t word = 0; word < snap.count; ++word) {
    const uint32_t value = read_ok(snap.address(word), "SNAP read", static_cast<int>(word % 3));
    const uint32_t expected = word == GDF_SNAP_G_WORD ? g_init : 0;
    check(value == expected, "SNAP[%u] 0x%08X after reset, expected 0x%08X", word, value, expected);
  }
  check((read_ok(GDF_SNAP_STATUS_OFFSET, "SNAP_STATUS") & ~map.get("SNAP_STATUS").mask) == 0,
        "SNAP_STATUS reserved bits");

  // A request during a capture is ignored, so busy does not rise again
  clear_irq_status();
  write_ok(GDF_CTRL_OFFSET, GDF_CTRL_SNAP_REQ_MASK, "CTRL.SNAP_REQ");
  bench.run(20);
  write_ok(GDF_CTRL_OFFSET, GDF_CTRL_SNAP_REQ_MASK, "CTRL.SNAP_REQ during a capture");
  check(wait_status("SNAP_BUSY", 0, 200), "snapshot still busy after 200 symbols");
  clear_irq_status();
  bool busy_again = false;
  for (int i = 0; i < 40; ++i) busy_again |= status_field("SNAP_BUSY") != 0;
  check(!busy_again, "a request during a capture started a second capture");
  check(read_ok(GDF_IRQ_STATUS_OFFSET, "IRQ_STATUS") == 0, "a second SNAP_DONE after an ignored request");
  write_ok(GDF_IRQ_ENABLE_OFFSET, 0, "IRQ_ENABLE off");

  // A soft reset ends a capture without SNAP_DONE, a read inside the soft
  // reset returns zero, and the RAM keeps its words
  write_ok(GDF_CTRL_OFFSET, GDF_CTRL_SNAP_REQ_MASK, "CTRL.SNAP_REQ");
  bench.run(20);
  write_ok(GDF_CTRL_OFFSET, GDF_CTRL_SOFT_RESET_MASK, "CTRL.SOFT_RESET during a capture");
  const uint32_t inside = read_ok(snap.address(GDF_SNAP_G_WORD), "SNAP read during the soft reset");
  check(inside == 0, "SNAP[%u] reads 0x%08X during a soft reset", GDF_SNAP_G_WORD, inside);
  check(!status_field("SNAP_BUSY"), "a soft reset left the capture running");
  bench.run_symbols(20);
  check(read_ok(GDF_IRQ_STATUS_OFFSET, "IRQ_STATUS") == 0, "SNAP_DONE after a capture ended by a soft reset");
  for (uint32_t word = 0; word < snap.count; word += 7) {
    const uint32_t value = read_ok(snap.address(word), "SNAP read after the soft reset");
    const uint32_t expected = word == GDF_SNAP_G_WORD ? g_init : 0;
    check(value == expected, "SNAP[%u] 0x%08X after a soft reset, expected 0x%08X", word, value, expected);
  }
  const uint32_t g_word = read_ok(snap.address(GDF_SNAP_G_WORD), "SNAP g word after the soft reset");
  check(g_word == g_init, "SNAP g word 0x%08X after a soft reset, expected 0x%08X", g_word, g_init);
}

// SHADOWED RATE AND CONSTELLATION
// The master sends 2-PAM in phase 1, so the apply's retrain is seen as the
// return to the quiet state, a silent DAC and then the new rate.
void RegsTest::shadow_and_apply() {
  hard_reset("the shadowed rate and constellation");
  const uint32_t active_reset = map.get("ACTIVE").resets[0];
  const uint32_t rate_mask = GDF_CFG_COMMON_RATE_MASK;
  const uint32_t const_mask = GDF_CFG_COMMON_DATA_CONST_MASK;
  const uint32_t reset_rate = field_get(active_reset, GDF_ACTIVE_RATE_MASK);

  // A master leaves the quiet state only with loss of signal, which a silent line raises at once
  // with no loss-of-signal time
  write_ok(GDF_CFG_LOS_OFFSET, GDF_CFG_LOS_RESET & ~GDF_CFG_LOS_TIME_MASK, "CFG_LOS without a time");
  write_ok(GDF_CFG_QUIET_TIME_OFFSET, 64, "CFG_QUIET_TIME");
  write_ok(GDF_CFG_P1_TIME_OFFSET, GDF_CFG_P1_TIME_VALUE_MASK, "CFG_P1_TIME");
  write_ok(GDF_CFG_P1_LIMIT_OFFSET, GDF_CFG_P1_LIMIT_VALUE_MASK, "CFG_P1_LIMIT");
  const uint32_t common = field_put(field_put(field_put(0, GDF_CFG_COMMON_MASTER_MASK, 1), rate_mask, 1), const_mask, 7);
  write_ok(GDF_CFG_COMMON_OFFSET, common, "CFG_COMMON shadow");
  const uint32_t shadow = read_ok(GDF_CFG_COMMON_OFFSET, "CFG_COMMON");
  check(field_get(shadow, const_mask) == kMaxDataConst, "constellation code 7 stored as %u, expected 4",
        field_get(shadow, const_mask));
  check(read_ok(GDF_ACTIVE_OFFSET, "ACTIVE") == active_reset, "ACTIVE changed by a shadow write");

  // The master leaves the quiet state after its quiet time and sends
  check(wait_status("PHASE", 1, 200), "master not in phase 1 after its quiet time");
  check(bench.top().o_afe_rate == reset_rate, "o_afe_rate %u before any apply", bench.top().o_afe_rate);
  uint64_t nonzero = 0;
  bench.on_dac_word = [&nonzero](int word) { nonzero += word != 0; };
  bench.run_symbols(50);
  check(nonzero > 0, "master in phase 1 sent no DAC word");

  // Apply while sending: the front end keeps its rate for the quiet symbols
  clear_irq_status();
  write_ok(GDF_CTRL_OFFSET, GDF_CTRL_APPLY_MASK, "CTRL.APPLY");
  const uint32_t active = read_ok(GDF_ACTIVE_OFFSET, "ACTIVE after apply");
  check(field_get(active, GDF_ACTIVE_RATE_MASK) == 1 && field_get(active, GDF_ACTIVE_DATA_CONST_MASK) == kMaxDataConst,
        "ACTIVE 0x%08X after apply, expected rate 1 and constellation 4", active);
  const uint64_t applied = bench.adc_strobes();
  bool early = false;
  while (bench.adc_strobes() < applied + 4 * (kAfeRateDelay - 1)) {
    bench.step();
    early |= bench.top().o_afe_rate != reset_rate;
  }
  check(!early, "o_afe_rate changed within %d receive symbols of the apply", kAfeRateDelay - 1);
  bool followed = false;
  while (bench.adc_strobes() < applied + 4 * (kAfeRateDelay + 4)) {
    bench.step();
    followed |= bench.top().o_afe_rate == 1;
  }
  check(followed, "o_afe_rate did not follow the active rate");
  check(read_ok(GDF_IRQ_STATUS_OFFSET, "IRQ_STATUS") == GDF_IRQ_STATUS_RETRAIN_MASK, "no retrain event after apply");
  const uint32_t apply_cause = status_field("CAUSE");
  check(apply_cause != reset_cause_ && apply_cause != software_cause_,
        "STATUS.CAUSE %u after apply is not a cause of its own", apply_cause);
  check(status_field("PHASE") == 0, "STATUS.PHASE not quiet right after an apply");
  nonzero = 0;
  bench.run_symbols(8);
  check(nonzero == 0, "%llu DAC words not zero in the quiet state after an apply",
        static_cast<unsigned long long>(nonzero));

  // An apply that changes nothing still retrains
  check(wait_status("PHASE", 1, 200), "master not back in phase 1 after the apply");
  clear_irq_status();
  write_ok(GDF_CTRL_OFFSET, GDF_CTRL_APPLY_MASK, "CTRL.APPLY unchanged");
  bench.run_symbols(2);
  check(read_ok(GDF_IRQ_STATUS_OFFSET, "IRQ_STATUS") == GDF_IRQ_STATUS_RETRAIN_MASK,
        "no retrain event after an apply that changes nothing");
  check(status_field("PHASE") == 0 && status_field("CAUSE") == apply_cause, "apply without change: not quiet");
  check(read_ok(GDF_ACTIVE_OFFSET, "ACTIVE") == active, "ACTIVE changed by an apply without change");

  // Back to the reset rate and constellation
  write_ok(GDF_CFG_COMMON_OFFSET, map.get("CFG_COMMON").resets[0], "CFG_COMMON reset");
  write_ok(GDF_CTRL_OFFSET, GDF_CTRL_APPLY_MASK, "CTRL.APPLY back");
  check(read_ok(GDF_ACTIVE_OFFSET, "ACTIVE") == active_reset, "ACTIVE not back at its reset value");
  bench.on_dac_word = [this](int word) {
    if (word == kDacMax || word == kDacMin) ++dac_clamped;
  };
}

// SATURATION COUNTER OF THE DAC WORD
// At the largest transmit gain, 2-PAM clamps some words. No unclamped word
// can equal a full-scale value at that gain, so the count is read off the port.
void RegsTest::dac_saturation() {
  hard_reset("the DAC saturation");
  const uint32_t counter = sat_address(GDF_SAT_TX_DAC);
  write_ok(GDF_CFG_LOS_OFFSET, GDF_CFG_LOS_RESET & ~GDF_CFG_LOS_TIME_MASK, "CFG_LOS without a time");
  write_ok(GDF_CFG_QUIET_TIME_OFFSET, 16, "CFG_QUIET_TIME");
  write_ok(GDF_CFG_P1_TIME_OFFSET, GDF_CFG_P1_TIME_VALUE_MASK, "CFG_P1_TIME");
  write_ok(GDF_CFG_P1_LIMIT_OFFSET, GDF_CFG_P1_LIMIT_VALUE_MASK, "CFG_P1_LIMIT");
  write_ok(GDF_CFG_TX_OFFSET, GDF_CFG_TX_GAIN_MASK, "CFG_TX largest gain");
  write_ok(GDF_CFG_COMMON_OFFSET, GDF_CFG_COMMON_RESET | GDF_CFG_COMMON_MASTER_MASK, "CFG_COMMON master");
  check(wait_status("PHASE", 1, 200), "master not in phase 1");

  uint64_t total = 0;
  int reads = 0;
  for (int block = 0; block < 20; ++block) {
    bench.run_symbols(100);
    total += read_ok(counter, "SAT_COUNT[SAT_TX_DAC]");
    ++reads;
  }
  write_ok(GDF_CFG_TX_OFFSET, GDF_CFG_TX_RESET, "CFG_TX reset gain");
  bench.run_symbols(10);
  total += read_ok(counter, "SAT_COUNT[SAT_TX_DAC] after the gain drop");
  check(dac_clamped > 0, "no DAC word clamped at the largest gain");
  check(total == dac_clamped, "SAT_TX_DAC counted %llu over %d reads, the port showed %llu clamped words",
        static_cast<unsigned long long>(total), reads, static_cast<unsigned long long>(dac_clamped));
  check(read_ok(counter, "SAT_COUNT[SAT_TX_DAC] again") == 0, "SAT_TX_DAC not cleared by its read");
  const Transfer refused = bench.write(counter, 0xFFFF, 0xF, 0);
  expect_transfer(refused, true, 1, "write to a saturation counter");
  check(read_ok(counter, "SAT_COUNT[SAT_TX_DAC]") == 0, "a refused write changed SAT_TX_DAC");
  std::printf("DAC saturation: %llu clamped words counted\n", static_cast<unsigned long long>(dac_clamped));
}

// SATURATION COUNTER OF THE DC REMOVAL
// A full-scale ADC square at the strobe rate, with the DC estimate following
// every sample, clamps nearly every DC-free sample. The reads run back to
// back, so many of them meet an increment, and their sum must still equal
// the count of the independent model.
void RegsTest::dc_saturation() {
  hard_reset("the DC saturation");
  const uint32_t counter = sat_address(GDF_SAT_RX_DC);
  const uint32_t rxfe = field_put(GDF_CFG_RXFE_RESET, GDF_CFG_RXFE_DC_SHIFT_MASK, 0);
  write_ok(GDF_CFG_RXFE_OFFSET, rxfe, "CFG_RXFE first difference");
  dc.set_shift(0);
  check(read_ok(counter, "SAT_COUNT[SAT_RX_DC]") == 0, "SAT_RX_DC counted with a zero input");

  bench.adc_source = [](uint64_t strobe) { return strobe & 1 ? kAdcMax : -kAdcMax - 1; };
  uint64_t total = 0;
  const uint64_t stop = bench.adc_strobes() + 4 * 500;
  int reads = 0;
  while (bench.adc_strobes() < stop) {
    total += read_ok(counter, "SAT_COUNT[SAT_RX_DC] back to back");
    // A refused write between the reads must neither clear nor add
    if (++reads % 16 == 0) expect_transfer(bench.write(counter, 0, 0xF, 0), true, 1, "write to SAT_RX_DC");
  }
  bench.adc_source = [](uint64_t) { return kAdcMax; };
  bench.run_symbols(4);
  total += read_ok(counter, "SAT_COUNT[SAT_RX_DC] after the square");
  check(!dc.lost, "the DC model missed a strobe");
  check(dc.clamped > 1000, "the model clamps only %llu samples", static_cast<unsigned long long>(dc.clamped));
  check(total == dc.clamped, "SAT_RX_DC counted %llu over back-to-back reads, the model %llu",
        static_cast<unsigned long long>(total), static_cast<unsigned long long>(dc.clamped));

  // Past the counter's range without a read
  bench.adc_source = [](uint64_t strobe) { return strobe & 1 ? kAdcMax : -kAdcMax - 1; };
  const uint64_t start = dc.clamped;
  while (dc.clamped - start < kCounterMax + 100) bench.step();
  const uint32_t full = read_ok(counter, "SAT_COUNT[SAT_RX_DC] past its range");
  check(full == kCounterMax, "SAT_RX_DC reads %u after %llu events, expected %u", full,
        static_cast<unsigned long long>(dc.clamped - start), kCounterMax);

  // The read of the saturated counter lost nothing that came after it
  const uint64_t at_read = dc.clamped;
  uint64_t after = 0;
  for (int i = 0; i < 50; ++i) after += read_ok(counter, "SAT_COUNT[SAT_RX_DC] after saturation");
  bench.adc_source = [](uint64_t) { return kAdcMax; };
  bench.run_symbols(4);
  after += read_ok(counter, "SAT_COUNT[SAT_RX_DC] at the end");
  const uint64_t before_read = dc.clamped - start - after;
  check(before_read >= kCounterMax && before_read + 4 >= at_read - start && before_read <= at_read - start + 4,
        "events up to the saturated read %llu, the model had %llu",
        static_cast<unsigned long long>(before_read), static_cast<unsigned long long>(at_read - start));
  check(read_ok(counter, "SAT_COUNT[SAT_RX_DC]") == 0, "SAT_RX_DC not cleared");
  bench.adc_source = nullptr;
  std::printf("DC saturation: %llu clamped samples counted\n", static_cast<unsigned long long>(dc.clamped));

  // Every counter reads within its field
  const Register& sat = map.get("SAT_COUNT");
  for (uint32_t n = 0; n < sat.count; ++n) {
    const uint32_t value = read_ok(sat.address(n), "SAT_COUNT");
    check((value & ~sat.mask) == 0, "SAT_COUNT[%u] reserved bits 0x%08X", n, value);
  }
}

// SOFT RESET
// A soft reset, then a retrain command that acts the given number of cycles
// after the first soft reset cycle. Returns whether the retrain was taken.
bool RegsTest::retrain_after_soft_reset(int cycles) {
  const Transfer reset = bench.write(GDF_CTRL_OFFSET, GDF_CTRL_SOFT_RESET_MASK, 0xF, 0);
  const uint64_t acts = reset.setup_cycle + 2 + static_cast<uint64_t>(cycles);
  const Transfer command =
      bench.write(GDF_CTRL_OFFSET, GDF_CTRL_RETRAIN_MASK, 0xF, static_cast<int>(acts - 1 - bench.cycle()));
  check(command.setup_cycle + 1 == acts, "retrain not placed %d cycles into the soft reset", cycles);
  bench.run_symbols(2);
  const uint32_t status = read_ok(GDF_IRQ_STATUS_OFFSET, "IRQ_STATUS after a retrain near a soft reset");
  check((status & ~GDF_IRQ_STATUS_RETRAIN_MASK) == 0, "IRQ_STATUS 0x%08X after a retrain near a soft reset", status);
  return status != 0;
}

void RegsTest::soft_reset() {
  hard_reset("the soft reset");

  // Configuration away from its reset values, a count and a status bit
  for (auto& entry : model_) write_ok(entry.first, bench.random()(), "configuration");
  write_ok(GDF_CFG_QUIET_TIME_OFFSET, 0x10000, "CFG_QUIET_TIME long");
  write_ok(GDF_IRQ_ENABLE_OFFSET, GDF_IRQ_ENABLE_RETRAIN_MASK, "IRQ_ENABLE.RETRAIN");
  write_ok(GDF_CTRL_OFFSET, GDF_CTRL_RETRAIN_MASK, "CTRL.RETRAIN");
  bench.run_symbols(2);
  check(read_ok(GDF_IRQ_STATUS_OFFSET, "IRQ_STATUS") == GDF_IRQ_STATUS_RETRAIN_MASK, "no retrain event");

  // Soft reset with the other bits set, then a CTRL write inside it
  const Transfer reset = bench.write(GDF_CTRL_OFFSET,
                                     GDF_CTRL_SOFT_RESET_MASK | GDF_CTRL_SNAP_REQ_MASK | GDF_CTRL_APPLY_MASK, 0xF, 0);
  expect_transfer(reset, false, 1, "CTRL.SOFT_RESET");
  const Transfer inside = bench.write(GDF_CTRL_OFFSET, GDF_CTRL_SNAP_REQ_MASK | GDF_CTRL_RETRAIN_MASK, 0xF, 0);
  expect_transfer(inside, false, 1, "CTRL write during the soft reset");
  check(inside.setup_cycle + 1 < reset.setup_cycle + 2 + kSoftResetCycles,
        "the CTRL write did not fall inside the soft reset");
  bench.run_symbols(4);
  check(!status_field("SNAP_BUSY"), "a CTRL write with or during the soft reset started a snapshot");
  const uint32_t irq = read_ok(GDF_IRQ_STATUS_OFFSET, "IRQ_STATUS after the soft reset");
  check(irq == GDF_IRQ_STATUS_RETRAIN_MASK, "IRQ_STATUS 0x%08X after a soft reset, expected the retrain bit kept", irq);
  check(bench.top().o_irq, "o_irq dropped by a soft reset");
  check(status_field("PHASE") == 0, "STATUS.PHASE not quiet after a soft reset");
  check(status_field("CAUSE") == reset_cause_, "STATUS.CAUSE after a soft reset differs from the hard reset's");
  const uint32_t active = read_ok(GDF_ACTIVE_OFFSET, "ACTIVE");
  check(active == map.get("ACTIVE").resets[0], "APPLY with SOFT_RESET changed ACTIVE to 0x%08X", active);
  for (const auto& entry : model_) {
    const uint32_t value = read_ok(entry.first, "configuration after a soft reset");
    check(value == entry.second, "register 0x%03X is 0x%08X after a soft reset, expected 0x%08X", entry.first, value,
          entry.second);
  }

  // A second soft reset raises no retrain event and counts no saturation,
  // and a read whose access phase is the first cycle after it is served
  const Register& sat = map.get("SAT_COUNT");
  for (uint32_t n = 0; n < sat.count; ++n) read_ok(sat.address(n), "SAT_COUNT clear");
  clear_irq_status();
  const Transfer again = bench.write(GDF_CTRL_OFFSET, GDF_CTRL_SOFT_RESET_MASK | GDF_CTRL_RETRAIN_MASK, 0xF, 0);
  expect_transfer(again, false, 1, "CTRL.SOFT_RESET again");
  const uint64_t first_after = again.setup_cycle + 2 + kSoftResetCycles;
  const Transfer first = bench.read(GDF_STATUS_OFFSET, static_cast<int>(first_after - 1 - bench.cycle()));
  check(first.setup_cycle + 1 == first_after, "read not placed at the first cycle after the soft reset");
  expect_transfer(first, false, 1, "STATUS read in the first cycle after the soft reset");
  check(field_get(first.data, GDF_STATUS_PHASE_MASK) == 0, "STATUS.PHASE not quiet after a soft reset");
  check(field_get(first.data, GDF_STATUS_CAUSE_MASK) == reset_cause_, "STATUS.CAUSE %u after a soft reset, %u after "
        "a hard reset", field_get(first.data, GDF_STATUS_CAUSE_MASK), reset_cause_);
  bench.run_symbols(4);
  check(read_ok(GDF_IRQ_STATUS_OFFSET, "IRQ_STATUS") == 0, "a soft reset raised an interrupt status bit");

  // The soft reset lasts exactly its four cycles: a command that acts in the
  // last of them is ignored, and one that acts in the cycle after is taken
  check(!retrain_after_soft_reset(kSoftResetCycles - 1), "a retrain acting in the last soft reset cycle was taken");
  check(retrain_after_soft_reset(kSoftResetCycles),
        "a retrain acting in the first cycle after the soft reset was ignored");
  check(status_field("CAUSE") != reset_cause_, "the retrain after the soft reset left the reset cause");
  clear_irq_status();

  // SAT_EC_STEP is left to regs_reset
  for (uint32_t n = 0; n < sat.count; ++n) {
    if (n == GDF_SAT_EC_STEP) continue;
    const uint32_t count = read_ok(sat.address(n), "SAT_COUNT after the soft reset");
    check(count == 0, "SAT_COUNT[%u] counted %u across a soft reset in the quiet state", n, count);
  }
  check(!bench.top().o_irq, "o_irq high after a soft reset with the status clear");
  write_ok(GDF_IRQ_ENABLE_OFFSET, 0, "IRQ_ENABLE off");
  clear_irq_status();
}

int RegsTest::run(const std::string& name) {
  parser_matches_header();
  if (name == "regs_reset") {
    first_access_after_hard_reset();
    reset_values();
    gain_from_reset();
  } else if (name == "regs_access") {
    read_reset_cause();
    access_types();
    unmapped_addresses();
    random_traffic(2000);
  } else if (name == "regs_irq") {
    read_reset_cause();
    interrupts_and_retrain();
    snapshot();
  } else if (name == "regs_apply") {
    read_reset_cause();
    interrupts_and_retrain();
    shadow_and_apply();
  } else if (name == "regs_sat") {
    dac_saturation();
    dc_saturation();
  } else if (name == "regs_soft_reset") {
    read_reset_cause();
    soft_reset();
  } else {
    std::printf("FAIL: unknown test %s\n", name.c_str());
    return 1;
  }

  for (const std::string& rule : bench.violations) check(false, "%s", rule.c_str());
  bench.context().coveragep()->write();
  if (failures_) {
    std::printf("FAIL: %llu of %llu checks\n", static_cast<unsigned long long>(failures_),
                static_cast<unsigned long long>(checks_));
    return 1;
  }
  std::printf("PASS: %llu checks\n", static_cast<unsigned long long>(checks_));
  return 0;
}

bool plusarg(const char* arg, const char* name, std::string* value) {
  const std::string prefix = std::string("+") + name + "=";
  if (std::strncmp(arg, prefix.c_str(), prefix.size()) != 0) return false;
  *value = arg + prefix.size();
  return true;
}

}  // namespace
}  // namespace regsbench

int main(int argc, char** argv) {
  regsbench::Options options;
  for (int i = 1; i < argc; ++i) {
    std::string value;
    if (regsbench::plusarg(argv[i], "max_cycles", &value)) options.max_cycles = std::stoull(value);
    if (regsbench::plusarg(argv[i], "seed", &value)) options.seed = static_cast<uint32_t>(std::stoul(value));
    if (regsbench::plusarg(argv[i], "regs_header", &value)) options.header = value;
    if (regsbench::plusarg(argv[i], "test", &value)) options.test = value;
    if (regsbench::plusarg(argv[i], "paddr_width", &value)) options.address_width = std::stoi(value);
  }
  if (options.header.empty()) {
    std::printf("FAIL: +regs_header=FILE not given\n");
    return 1;
  }
  if (options.address_width < 8 || options.address_width > 16) {
    std::printf("FAIL: +paddr_width=N missing or out of range\n");
    return 1;
  }
  regsbench::RegsTest test(argc, argv, options);
  return test.run(options.test);
}
