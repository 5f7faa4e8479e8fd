#include "afe_model.h"

#include <algorithm>
#include <cmath>

namespace replay {

FrontEnd::FrontEnd(double ppm, double first_edge, uint64_t seed, uint64_t noise_seed,
                   const linkbench::NoiseSettings& noise, double tx_offset)
    : first_edge_(first_edge) {
  period_ = 1.0 / (kClockHz * (1.0 + ppm * 1e-6));
  random_.seed(seed);
  noise_.setup(noise, noise_seed);
  rx_base_ = first_edge + ui() / 4.0;
  tx_base_ = first_edge + ui() * tx_offset;
}

void FrontEnd::take(const AfePorts& ports, bool in_reset) {
  take_strobes(ports, in_reset);
  follow_pga(ports.pga_code);
  follow_clock(ports.loop_timed, next_edge());
}

void FrontEnd::take_strobes(const AfePorts& ports, bool in_reset) {
  if (dac_now_) {
    dac.push(dac_instant_ + kDacDelay, ports.dac * kDacVolts);
    last_dac_ = dac_instant_;
  }
  if (ack_now_) {
    const bool later = req_dir_ == kPhaseDirLater;
    phase_ += later ? 1 : -1;
    ++(later ? steps_later : steps_earlier);
    req_pending_ = false;
    ++steps;
  } else if (!req_pending_ && ports.phase_req && !in_reset) {
    req_pending_ = true;
    req_dir_ = ports.phase_dir;
    std::uniform_int_distribution<int> latency(4, 12);
    ack_countdown_ = latency(random_);
  }
}

void FrontEnd::follow_pga(int code) {
  if (code == pga_seen_) return;
  pga_seen_ = code;
  pga_pending_.push_back({code, kPgaLatency});
}

void FrontEnd::follow_clock(bool loop_timed, double at) {
  if (loop_timed == loop_timed_) return;
  loop_timed_ = loop_timed;
  rebase_tx(at);
}

void FrontEnd::change_rate(int rate, double at) {
  rate_ = rate;
  rebase_rx(at);
  rebase_tx(at);
}

AfeInputs FrontEnd::next(const Received& received) {
  AfeInputs in;
  const double t = now();
  if (adc_time(adc_index_) <= t) {
    for (auto& change : pga_pending_) --change.remaining;
    while (!pga_pending_.empty() && pga_pending_.front().remaining <= 0) {
      pga_applied_ = pga_pending_.front().code;
      pga_pending_.pop_front();
    }
    double echo = 0.0;
    const double instant = adc_time(adc_index_);
    const double volts = received(instant, echo);
    const double gain = std::pow(10.0, kPgaStepDb * pga_applied_ / 20.0);
    double value = std::nearbyint(volts * gain * kAdcLsbPerVolt);
    in.adc_clipped = value > 2047.0 || value < -2048.0;
    value = std::min(2047.0, std::max(-2048.0, value));
    const double echo_value = std::min(2047.0, std::max(-2048.0, std::nearbyint(echo * gain * kAdcLsbPerVolt)));
    in.adc_valid = true;
    in.adc = static_cast<int>(value);
    in.adc_echo = static_cast<int>(echo_value);
    in.adc_time = instant;
    ++adc_index_;
  }
  dac_now_ = false;
  if (dac_time(dac_index_) <= t) {
    dac_now_ = true;
    dac_instant_ = dac_time(dac_index_);
    in.dac_strobe = true;
    in.dac_time = dac_instant_;
    ++dac_index_;
  }
  ack_now_ = false;
  if (req_pending_ && --ack_countdown_ <= 0) {
    ack_now_ = true;
    in.phase_ack = true;
  }
  return in;
}

void FrontEnd::prune(double reach) {
  if ((cycle & 0x3ff) == 0) dac.prune(now() - reach - 4.0 * ui());
}

double FrontEnd::adc_time(int64_t n) const {
  return rx_base_ + static_cast<double>(32 * n + phase_) * ui() / kStepsPerUi;
}

double FrontEnd::dac_time(int64_t n) const {
  if (loop_timed_) return adc_time(n);
  return tx_base_ + static_cast<double>(32 * n) * ui() / kStepsPerUi;
}

// A new receive grid starts one strobe period after the given time.
void FrontEnd::rebase_rx(double at) {
  rx_base_ = at + ui() / 4.0 - static_cast<double>(32 * adc_index_ + phase_) * ui() / kStepsPerUi;
}

// A new transmit grid starts a quarter symbol after the last strobe, so no strobe is added.
void FrontEnd::rebase_tx(double at) {
  double earliest = std::max(at, last_dac_ + ui() / 4.0 * (1.0 - 1.0 / 32.0));
  if (loop_timed_) {
    double steps = (earliest - rx_base_) * kStepsPerUi / ui() - static_cast<double>(phase_);
    dac_index_ = static_cast<int64_t>(std::ceil(steps / 32.0));
  } else {
    tx_base_ = earliest - static_cast<double>(32 * dac_index_) * ui() / kStepsPerUi;
  }
}

}  // namespace replay
