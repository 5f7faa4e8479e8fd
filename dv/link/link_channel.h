// Loop, hybrid and noise model between the DACs and ADCs of the two ends.
#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

namespace linkbench {

// PULSE RESPONSE
// Response at the receiver input to one DAC sample of 1 V, on the loop model's fine grid.
class Pulse {
 public:
  bool load(const std::string& path, std::string& error);
  double at(double t) const;
  double span() const { return span_; }
  double symbol_rate() const { return symbol_rate_; }
  bool loaded() const { return !points_.empty(); }

 private:
  friend class DacHistory;
  struct Segment {
    double value;
    double slope;  // to the next point
  };
  std::vector<double> points_;
  std::vector<Segment> segments_;
  double sample_rate_ = 0.0;
  double symbol_rate_ = 0.0;
  double t0_ = 0.0;
  double span_ = 0.0;
};

// DAC HISTORY
struct DacSample {
  double time;   // analog instant, s
  double volts;  // at the line into a matched load
};

// Kept in one vector from a moving start, so the convolution walks contiguous memory.
class DacHistory {
 public:
  void push(double time, double volts);
  double convolve(const Pulse& pulse, double t, double sign) const;
  void prune(double before);
  bool empty() const { return start_ >= samples_.size(); }
  void clear() {
    samples_.clear();
    start_ = 0;
  }

 private:
  std::vector<DacSample> samples_;
  size_t start_ = 0;
};

// NOISE
// White and crosstalk-shaped Gaussian noise and impulse bursts, one value an ADC sample.
// Each source is unit Gaussian noise through a shaping filter whose taps are in volts.
struct NoiseSettings {
  std::vector<double> white_fir;
  std::vector<double> xtalk_fir;
  std::vector<double> burst_fir;  // unit energy
  double burst_rms = 0.0;         // V at the receiver input
  uint64_t burst_length = 0;      // ADC samples
  std::vector<uint64_t> burst_starts;
};

class ShapedNoise {
 public:
  void setup(const std::vector<double>& taps);
  double next(std::mt19937_64& random, std::normal_distribution<double>& gauss);
  bool active() const { return !taps_.empty(); }

 private:
  std::vector<double> taps_;
  std::vector<double> state_;
  size_t pos_ = 0;
};

class Noise {
 public:
  void setup(const NoiseSettings& settings, uint64_t seed);
  double next();
  uint64_t bursts() const { return bursts_; }
  bool in_burst() const { return burst_left_ > 0; }
  void start_burst(uint64_t length) {
    burst_left_ = length;
    ++bursts_;
  }

 private:
  NoiseSettings settings_;
  std::mt19937_64 random_;
  std::normal_distribution<double> gauss_{0.0, 1.0};
  ShapedNoise white_;
  ShapedNoise xtalk_;
  ShapedNoise burst_;
  uint64_t sample_ = 0;
  size_t next_burst_ = 0;
  uint64_t burst_left_ = 0;
  uint64_t bursts_ = 0;
};

// RESPONSE FILES
// The loop model writes one far-end and one echo file a loop and rate step.
bool load_response(const std::string& dir, const std::string& loop, int rate, bool echo, Pulse& pulse,
                   std::string& error);
bool load_noise(const std::string& dir, int rate, bool white, bool xtalk, bool impulse, NoiseSettings& settings,
                std::string& error);

}  // namespace linkbench
