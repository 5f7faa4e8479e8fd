#include "link_channel.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>

namespace linkbench {

namespace {

// RESPONSE FILE HEADER
// 64 bytes, little endian: magic, kind, points a symbol, count, symbol rate, sample rate,
// time of the first point, loop, rate step, version, pad.
constexpr char kMagic[8] = {'G', 'D', 'F', 'R', 'E', 'S', 'P', '1'};
constexpr size_t kHeaderBytes = 64;

struct Header {
  uint32_t kind;
  uint32_t points_per_symbol;
  uint64_t count;
  double symbol_rate;
  double sample_rate;
  double t0;
  uint32_t loop;
  uint32_t rate_step;
  uint32_t version;
};

template <typename T>
T take(const unsigned char* raw, size_t offset) {
  T value;
  std::memcpy(&value, raw + offset, sizeof(T));
  return value;
}

bool read_file(const std::string& path, Header& header, std::vector<double>& data, std::string& error) {
  std::ifstream in(path, std::ios::binary);
  if (!in) {
    error = path + ": cannot open";
    return false;
  }
  unsigned char raw[kHeaderBytes];
  in.read(reinterpret_cast<char*>(raw), kHeaderBytes);
  if (in.gcount() != static_cast<std::streamsize>(kHeaderBytes)) {
    error = path + ": shorter than the header";
    return false;
  }
  if (std::memcmp(raw, kMagic, sizeof(kMagic)) != 0) {
    error = path + ": bad magic";
    return false;
  }
  header.kind = take<uint32_t>(raw, 8);
  header.points_per_symbol = take<uint32_t>(raw, 12);
  header.count = take<uint64_t>(raw, 16);
  header.symbol_rate = take<double>(raw, 24);
  header.sample_rate = take<double>(raw, 32);
  header.t0 = take<double>(raw, 40);
  header.loop = take<uint32_t>(raw, 48);
  header.rate_step = take<uint32_t>(raw, 52);
  header.version = take<uint32_t>(raw, 56);
  if (header.count == 0 || header.count > (1ull << 28)) {
    error = path + ": implausible point count";
    return false;
  }
  data.resize(header.count);
  in.read(reinterpret_cast<char*>(data.data()), static_cast<std::streamsize>(header.count * sizeof(double)));
  if (in.gcount() != static_cast<std::streamsize>(header.count * sizeof(double))) {
    error = path + ": header count does not match the data";
    return false;
  }
  char extra;
  if (in.read(&extra, 1)) {
    error = path + ": data past the header count";
    return false;
  }
  return true;
}

}  // namespace

// PULSE
bool Pulse::load(const std::string& path, std::string& error) {
  Header header;
  std::vector<double> data;
  if (!read_file(path, header, data, error)) return false;
  if (header.sample_rate <= 0.0 || header.symbol_rate <= 0.0) {
    error = path + ": bad rates in the header";
    return false;
  }
  points_ = std::move(data);
  segments_.assign(points_.size() + 1, Segment{0.0, 0.0});
  for (size_t i = 0; i + 1 < points_.size(); ++i) segments_[i] = {points_[i], points_[i + 1] - points_[i]};
  sample_rate_ = header.sample_rate;
  symbol_rate_ = header.symbol_rate;
  t0_ = header.t0;
  span_ = t0_ + static_cast<double>(points_.size() - 1) / sample_rate_;
  return true;
}

double Pulse::at(double t) const {
  double x = (t - t0_) * sample_rate_;
  if (x < 0.0) return 0.0;
  size_t i = static_cast<size_t>(x);
  if (i + 1 >= points_.size()) return 0.0;
  double frac = x - static_cast<double>(i);
  return points_[i] + frac * (points_[i + 1] - points_[i]);
}

// DAC HISTORY
void DacHistory::push(double time, double volts) { samples_.push_back({time, volts}); }

// The same sum as Pulse::at over every sample, on the samples the pulse reaches at t, found first
// so that the loop has no branch. Two zero segments past the end take rounding at the far edge.
double DacHistory::convolve(const Pulse& pulse, double t, double sign) const {
  const double t0 = pulse.t0_;
  const double rate = pulse.sample_rate_;
  const Pulse::Segment* segments = pulse.segments_.data();
  size_t high = samples_.size();
  while (high > start_ && samples_[high - 1].time > t - t0) --high;
  auto first = std::lower_bound(samples_.begin() + static_cast<long>(start_), samples_.begin() + static_cast<long>(high),
                                t - pulse.span(), [](const DacSample& sample, double time) { return sample.time < time; });
  double sum = 0.0;
  for (size_t k = static_cast<size_t>(first - samples_.begin()); k < high; ++k) {
    double x = (t - samples_[k].time - t0) * rate;
    size_t i = static_cast<size_t>(x);
    sum += samples_[k].volts * (segments[i].value + (x - static_cast<double>(i)) * segments[i].slope);
  }
  return sign * sum;
}

void DacHistory::prune(double before) {
  while (start_ < samples_.size() && samples_[start_].time < before) ++start_;
  if (start_ > 4096 && start_ * 2 > samples_.size()) {
    samples_.erase(samples_.begin(), samples_.begin() + static_cast<long>(start_));
    start_ = 0;
  }
}

// NOISE
void ShapedNoise::setup(const std::vector<double>& taps) {
  taps_ = taps;
  state_.assign(taps_.size(), 0.0);
  pos_ = 0;
}

double ShapedNoise::next(std::mt19937_64& random, std::normal_distribution<double>& gauss) {
  size_t n = taps_.size();
  state_[pos_] = gauss(random);
  double sum = 0.0;
  size_t k = 0;
  for (size_t i = pos_ + 1; i-- > 0; ++k) sum += taps_[k] * state_[i];
  for (size_t i = n; i-- > pos_ + 1; ++k) sum += taps_[k] * state_[i];
  pos_ = (pos_ + 1) % n;
  return sum;
}

void Noise::setup(const NoiseSettings& settings, uint64_t seed) {
  settings_ = settings;
  random_.seed(seed);
  white_.setup(settings_.white_fir);
  xtalk_.setup(settings_.xtalk_fir);
  burst_.setup(settings_.burst_fir);
  sample_ = 0;
  next_burst_ = 0;
  burst_left_ = 0;
  bursts_ = 0;
}

double Noise::next() {
  double value = 0.0;
  if (white_.active()) value += white_.next(random_, gauss_);
  if (xtalk_.active()) value += xtalk_.next(random_, gauss_);

  // impulse bursts on the fixed schedule, in ADC samples of this end
  if (next_burst_ < settings_.burst_starts.size() && sample_ >= settings_.burst_starts[next_burst_]) {
    burst_left_ = settings_.burst_length;
    ++next_burst_;
    ++bursts_;
  }
  if (burst_left_ > 0 && burst_.active()) {
    value += settings_.burst_rms * burst_.next(random_, gauss_);
    --burst_left_;
  }
  ++sample_;
  return value;
}

// FILES
bool load_response(const std::string& dir, const std::string& loop, int rate, bool echo, Pulse& pulse,
                   std::string& error) {
  std::string path = dir + "/" + loop + "_rate" + std::to_string(rate) + (echo ? "_echo" : "_far") + ".f64";
  return pulse.load(path, error);
}

namespace {

bool load_fir(const std::string& path, std::vector<double>& taps, std::string& error) {
  Header header;
  if (!read_file(path, header, taps, error)) return false;
  if (header.kind != 3) {
    error = path + ": not a noise shaping filter";
    return false;
  }
  return true;
}

}  // namespace

bool load_noise(const std::string& dir, int rate, bool white, bool xtalk, bool impulse, NoiseSettings& settings,
                std::string& error) {
  std::string tag = "_rate" + std::to_string(rate);
  settings = NoiseSettings();
  if (white && !load_fir(dir + "/noise_white" + tag + ".f64", settings.white_fir, error)) return false;
  if (xtalk && !load_fir(dir + "/noise_next" + tag + ".f64", settings.xtalk_fir, error)) return false;
  if (!impulse) return true;
  if (!load_fir(dir + "/noise_burst" + tag + ".f64", settings.burst_fir, error)) return false;

  // schedule: a header line with the burst RMS and length, then one start sample a line
  std::string path = dir + "/impulse" + tag + ".txt";
  std::ifstream in(path);
  if (!in) {
    error = path + ": cannot open";
    return false;
  }
  std::string line;
  bool have_header = false;
  while (std::getline(in, line)) {
    if (line.empty()) continue;
    if (line[0] == '#') {
      char rms_key[16] = {0};
      char length_key[32] = {0};
      double rms = 0.0;
      unsigned long long length = 0;
      if (std::sscanf(line.c_str(), "# %15s %lf %31s %llu", rms_key, &rms, length_key, &length) == 4 &&
          std::string(rms_key) == "rms_v" && std::string(length_key) == "length_samples") {
        settings.burst_rms = rms;
        settings.burst_length = length;
        have_header = true;
      }
      continue;
    }
    char* end = nullptr;
    unsigned long long start = std::strtoull(line.c_str(), &end, 10);
    if (end == line.c_str()) {
      error = path + ": unreadable line " + line;
      return false;
    }
    settings.burst_starts.push_back(start);
  }
  if (!have_header) {
    error = path + ": no rms_v and length_samples header";
    return false;
  }
  return true;
}

}  // namespace linkbench
