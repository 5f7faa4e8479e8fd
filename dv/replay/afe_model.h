// Analog front end of one end on its own crystal, shared by the replay and the model link.
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <random>

#include "link_channel.h"

namespace replay {

// FRONT END CONSTANTS
constexpr double kClockHz = 96.0e6;
constexpr int kClocksPerSymbol[8] = {24, 32, 40, 48, 64, 96, 128, 192};
constexpr int kStepsPerUi = 128;
constexpr int kPgaLatency = 8;  // ADC samples
constexpr double kPgaStepDb = 0.75;
constexpr double kDacVolts = 1.0 / 8192.0;
constexpr double kAdcLsbPerVolt = 2048.0;
constexpr double kDacDelay = 3.0 / kClockHz;
constexpr int kPhaseDirLater = 1;

inline int sign_extend(uint32_t value, int bits) {
  const uint32_t mask = (1u << bits) - 1u;
  value &= mask;
  return (value & (1u << (bits - 1))) ? static_cast<int>(value) - (1 << bits) : static_cast<int>(value);
}

// Port values of one cycle that the front end acts on.
struct AfePorts {
  int dac = 0;
  int pga_code = 0;
  bool phase_req = false;
  int phase_dir = 0;
  bool loop_timed = false;
};

struct AfeInputs {
  bool adc_valid = false;
  int adc = 0;
  int adc_echo = 0;       // echo part of the ADC word, for the measurements
  double adc_echo_exact = 0.0;  // the same before rounding, in ADC LSB
  double adc_time = 0.0;  // s
  bool adc_clipped = false;
  bool dac_strobe = false;
  double dac_time = 0.0;
  bool phase_ack = false;
};

// Voltage at an ADC instant, with its echo part.
using Received = std::function<double(double, double&)>;

class FrontEnd {
 public:
  // The first DAC grid starts tx_offset UI after the first edge.
  FrontEnd(double ppm, double first_edge, uint64_t seed, uint64_t noise_seed, const linkbench::NoiseSettings& noise,
           double tx_offset = 0.125);

  uint64_t cycle = 0;
  linkbench::DacHistory dac;
  uint64_t steps = 0;
  int64_t steps_later = 0, steps_earlier = 0;

  double next_edge() const { return first_edge_ + static_cast<double>(cycle) * period_; }
  double now() const { return first_edge_ + static_cast<double>(cycle - 1) * period_; }
  double period() const { return period_; }
  double ui() const { return kClocksPerSymbol[rate_] * period_; }
  int rate() const { return rate_; }
  double noise() { return noise_.next(); }
  void start_burst(uint64_t length) { noise_.start_burst(length); }
  std::mt19937_64& random() { return random_; }
  void setup_noise(const linkbench::NoiseSettings& noise, uint64_t seed) { noise_.setup(noise, seed); }

  // Outputs of the cycle that ends at the coming edge: DAC word, phase handshake, and PGA code
  // and clock source seen there.
  void take(const AfePorts& ports, bool in_reset);
  // The same without the PGA code and clock source, which a caller may follow after the edge.
  void take_strobes(const AfePorts& ports, bool in_reset);
  void follow_pga(int code);
  void follow_clock(bool loop_timed, double at);
  void change_rate(int rate, double at);

  // Inputs of the cycle that starts at the edge just taken.
  AfeInputs next(const Received& received);
  void prune(double reach);

 private:
  struct PgaChange {
    int code;
    int remaining;
  };
  double first_edge_;
  double period_ = 0.0;
  int rate_ = 0;
  std::mt19937_64 random_;
  linkbench::Noise noise_;
  int64_t phase_ = 0;
  double rx_base_ = 0.0, tx_base_ = 0.0;
  int64_t adc_index_ = 0, dac_index_ = 0;
  bool loop_timed_ = false;
  double last_dac_ = -1.0;
  bool dac_now_ = false;
  double dac_instant_ = 0.0;
  std::deque<PgaChange> pga_pending_;
  int pga_seen_ = 0, pga_applied_ = 0;
  bool req_pending_ = false, ack_now_ = false;
  int req_dir_ = 0, ack_countdown_ = 0;

  double adc_time(int64_t n) const;
  double dac_time(int64_t n) const;
  void rebase_rx(double at);
  void rebase_tx(double at);
};

}  // namespace replay
