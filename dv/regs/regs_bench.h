#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgdf_top.h"
#include "verilated.h"

namespace regsbench {

struct Transfer {
  uint32_t data = 0;
  bool error = false;
  int waits = 0;
  uint64_t setup_cycle = 0;
};

class Bench {
 public:
  Bench(int argc, char** argv, uint64_t max_cycles, uint32_t seed, int address_width);
  ~Bench();

  // CLOCK
  void step();
  void run(uint64_t cycles);
  void run_symbols(uint64_t symbols);  // receive symbols, four ADC strobes each
  uint64_t cycle() const { return cycle_; }
  int address_width() const { return address_width_; }
  uint32_t address_space() const { return 1u << address_width_; }

  // RESETS
  // Holds i_rst_n low with the bus in an access phase, and ends with the setup
  // phase of a read of address in the last reset cycle, completed after reset.
  Transfer hard_reset(int cycles, uint32_t address);

  // APB
  Transfer read(uint32_t address, int idle = 0);
  Transfer write(uint32_t address, uint32_t data, uint8_t strobes = 0xF, int idle = 0);
  Transfer transfer(bool write, uint32_t address, uint32_t data, uint8_t strobes, int idle);

  // FRONT END
  // The ADC source gets the strobe number since the last hard reset.
  std::function<int(uint64_t)> adc_source;
  std::function<void(uint64_t, int, int)> on_adc_strobe;  // strobe number, PGA code and sample
  std::function<void(int)> on_dac_word;              // word taken at a DAC strobe
  uint64_t adc_strobes() const { return adc_strobes_; }
  uint64_t dac_strobes() const { return dac_strobes_; }
  int phase_steps() const { return phase_steps_; }

  Vgdf_top& top() { return *top_; }
  VerilatedContext& context() { return *context_; }
  std::mt19937& random() { return random_; }

  // Cycles in which a rule that holds at every cycle was broken
  std::vector<std::string> violations;

 private:
  void settle();  // inputs of the cycle driven, outputs read before the edge
  void edge();
  void access(Transfer* result);
  void drive_front_end();
  void watch();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vgdf_top> top_;
  std::mt19937 random_;
  uint64_t cycle_ = 0;
  uint64_t max_cycles_;
  int address_width_;

  int strobe_timer_ = 0;
  uint64_t adc_strobes_ = 0;
  int adc_sample_ = 0;
  uint64_t dac_strobes_ = 0;
  int ack_timer_ = 0;
  int phase_steps_ = 0;
};

}  // namespace regsbench
