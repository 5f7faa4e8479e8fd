// Runs the bit-exact equalizer model alone on residuals from a file and prints its slicer figures.
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "gdf_tlm_dfe.h"
#include "gdf_tlm_ref.h"
#include "replay_regs.h"

using namespace gdf_tlm;

namespace {

struct Schedule {
  int pam2_gear[3] = {4000, 4000, 12000};  // symbols at gears 0 to 2 in 2-PAM
  int pam2_gear3 = 0;                      // symbols at gear 3 in 2-PAM before the switch
  int data_gear2 = 10000;                  // symbols at gear 2 after the switch
  int window = 100000;                     // symbols measured at the end
  int block = 10000;                       // decisions a printed line
  bool receive_alone = false;              // 2-PAM throughout at the sequencer's gear times
  int gear_time[3] = {4000, 12000, 32000};
  int64_t train = 0;                       // decisions replaced by the sent levels, -1 for every one
  int64_t release_from = 0;                // the gain release is held high from this symbol
  int64_t release = 0;                     // to this one
};

// Double-precision LMS of the same structure and steps, for bisecting the bit-exact model.
// kappa = 0 takes sign(e), otherwise the step is scaled by e / kappa (full error).
struct ReferenceLms {
  std::array<double, kFfeTaps> c{};      // c[-i] at index i
  std::array<double, kFbfTaps + 1> b{};  // z LSB a level unit, b[j] at index j
  double g = 0.0;
  std::array<double, kFfeTaps> window{};       // x[n] .. x[n + 23]
  std::array<int, kFbfTaps + 1> decisions{};   // a[n-1], a[n-2], ...
  double prev_u = 0.0, prev_e = 0.0;
  bool prev_decided = false;
  int leak_count = 0;
  double kappa = 0.0;
  bool settle_ffe = false, settle_g = false;
  bool settle_cm1 = true;  // c[-1] follows the FFE's settling
  int quant_c = 0, quant_g = 0, quant_b = 0;  // fractional bits of the filter's copy, 0 for none

  static double floor_to(double value, int bits) {
    return bits == 0 ? value : std::floor(std::ldexp(value, bits)) * std::ldexp(1.0, -bits);
  }

  bool full_now = false;  // full error at gear 3 only, where the error is small

  double error_factor() const {
    if (kappa > 0.0 && full_now) return prev_e / kappa;
    return prev_e > 0.0 ? 1.0 : prev_e < 0.0 ? -1.0 : 0.0;
  }

  // One pass; returns z of the decided symbol, leaves the caller to slice.
  double pass(double x, bool decides, const Mode& mode, const Cfg& cfg, int settle) {
    for (int i = 0; i + 1 < kFfeTaps; ++i) window[i] = window[i + 1];
    window[kFfeTaps - 1] = x;

    bool leak = false;
    if (mode.phase == kPhaseQuiet) {
      leak_count = 0;
    } else if (cfg.dfe.leak_interval != 0 && leak_count + 1 >= cfg.dfe.leak_interval) {
      leak = true;
      leak_count = 0;
    } else {
      leak_count = cfg.dfe.leak_interval == 0 ? 0 : leak_count + 1;
    }
    const double leak_factor = leak ? std::ldexp(1.0, -cfg.dfe.leak_shift) : 0.0;

    if (mode.phase == kPhaseQuiet) {
      c.fill(0.0);
      b.fill(0.0);
      g = std::ldexp(cfg.dfe.g_init, -12);
    } else if (prev_decided) {
      full_now = mode.dfe_gear == 3;
      const double s = error_factor();
      const int gear = mode.dfe_gear;
      const int ffe_mu = cfg.dfe.ffe_mu_shift[gear] + (settle_ffe ? settle : 0);
      const int g_mu = cfg.dfe.g_mu_shift[gear] + (settle_g ? settle : 0);
      const int fbf_mu = cfg.dfe.fbf_mu_shift[gear] + settle;
      for (int i = 1; i < kFfeTaps; ++i) {
        const int mu = i == 1 && !settle_cm1 ? cfg.dfe.ffe_mu_shift[gear] : ffe_mu;
        c[i] += s * std::ldexp(window[i - 1], -(mu + 22)) - leak_factor * c[i];
      }
      if (gear == 2) {
        // gear 2 acquires g by a relative step, floored at half its start, as the block does
        g += s * (prev_u < 0.0 ? -1.0 : 1.0) * std::ldexp(g, -9) - leak_factor * g;
        g = std::max(g, std::ldexp(cfg.dfe.g_init, -13));
      } else if (gear == 3) {
        g += s * (prev_u < 0.0 ? -1.0 : 1.0) * std::ldexp(g, -(g_mu + 9)) - leak_factor * g;
      } else {
        g += s * std::ldexp(prev_u, -(g_mu + 20)) - leak_factor * g;
      }
      for (int j = 1; j <= kFbfTaps; ++j) b[j] -= s * std::ldexp(decisions[j], -fbf_mu) + leak_factor * b[j];
    }
    if (!decides) return 0.0;
    double u = window[0];
    for (int i = 1; i < kFfeTaps; ++i) u += floor_to(c[i], quant_c) * window[i];
    double feedback = 0.0;
    for (int j = 1; j <= kFbfTaps; ++j) feedback += floor_to(b[j], quant_b) * decisions[j - 1];
    prev_u = u;
    return floor_to(g, quant_g) * u - feedback;
  }

  void decided(int level, double error) {
    for (int j = kFbfTaps; j > 0; --j) decisions[j] = decisions[j - 1];
    decisions[0] = level;
    prev_e = error;
    prev_decided = true;
  }
};

// Nearest level of the constellation code, as the slicer takes it
int slice_level(double z, int constellation) {
  const int size = 2 << constellation;
  const int h = 14 - constellation;
  double q = std::floor(z / std::ldexp(1.0, h));
  q = std::min(std::max(q, -size / 2.0), size / 2.0 - 1.0);
  return static_cast<int>((2.0 * q + 1.0) * std::ldexp(1.0, h - 10));
}

bool option(const char* arg, const char* name, std::string& value) {
  size_t size = std::strlen(name);
  if (std::strncmp(arg, name, size) != 0 || arg[size] != '=') return false;
  value = arg + size + 1;
  return true;
}

// Four comma-separated shifts, one a gear
void shifts(const std::string& text, std::array<int, 4>& out) {
  int gear = 0;
  for (const char* p = text.c_str(); *p && gear < 4; ++gear) {
    out[gear] = std::atoi(p);
    const char* comma = std::strchr(p, ',');
    if (!comma) break;
    p = comma + 1;
  }
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: dfe_channel FILE [ffe=a,b,c,d] [fbf=...] [g=...] [leak=interval,shift] [settle=max,time] [const=code] [pam2_gear3=N] [data_gear2=N] [window=N] [alone=1] [train=N] [unbounded=1] [reference=1|sign|full,K] [ginit=G] [gears=t1,t2,t3] [release=from,to] [block=N]\n");
    return 2;
  }

  // REGISTER RESET VALUES
  Cfg cfg = replay::RegShadow().cfg();
  Schedule schedule;
  int data_const = kPam4;
  ReferenceLms reference;
  bool reference_on = false, reference_train = false;
  bool unbounded = false;
  bool regenerate = false;

  for (int i = 2; i < argc; ++i) {
    std::string value;
    if (option(argv[i], "ffe", value)) {
      shifts(value, cfg.dfe.ffe_mu_shift);
    } else if (option(argv[i], "fbf", value)) {
      shifts(value, cfg.dfe.fbf_mu_shift);
    } else if (option(argv[i], "g", value)) {
      shifts(value, cfg.dfe.g_mu_shift);
    } else if (option(argv[i], "leak", value)) {
      cfg.dfe.leak_interval = std::atoi(value.c_str());
      const char* comma = std::strchr(value.c_str(), ',');
      if (comma) cfg.dfe.leak_shift = std::atoi(comma + 1);
    } else if (option(argv[i], "settle", value)) {
      cfg.dfe.settle_max = std::atoi(value.c_str());
      const char* comma = std::strchr(value.c_str(), ',');
      if (comma) cfg.dfe.settle_time = std::atoi(comma + 1);
    } else if (option(argv[i], "const", value)) {
      data_const = std::atoi(value.c_str());
    } else if (option(argv[i], "pam2_gear3", value)) {
      schedule.pam2_gear3 = std::atoi(value.c_str());
    } else if (option(argv[i], "data_gear2", value)) {
      schedule.data_gear2 = std::atoi(value.c_str());
    } else if (option(argv[i], "reference", value) && value == "1") {
      regenerate = true;
    } else if (option(argv[i], "reference", value)) {
      // sign, or full with the error scale in z LSB (full,60)
      reference_on = true;
      const char* comma = std::strchr(value.c_str(), ',');
      if (value.compare(0, 4, "full") == 0) reference.kappa = comma ? std::atof(comma + 1) : 64.0;
    } else if (option(argv[i], "reference_settle", value)) {
      reference.settle_ffe = value.find("ffe") != std::string::npos;
      reference.settle_g = value.find(",g") != std::string::npos || value == "g";
      reference.settle_cm1 = value.find("cm1") == std::string::npos;  // ffe-cm1 keeps c[-1] at gear 3
    } else if (option(argv[i], "reference_quant", value)) {
      // c,g,b fractional bits of the coefficients the filter reads
      std::sscanf(value.c_str(), "%d,%d,%d", &reference.quant_c, &reference.quant_g, &reference.quant_b);
    } else if (option(argv[i], "reference_train", value)) {
      reference_train = std::atoi(value.c_str()) != 0;
    } else if (option(argv[i], "window", value)) {
      schedule.window = std::atoi(value.c_str());
    } else if (option(argv[i], "release", value)) {
      schedule.release = std::atoll(value.c_str());
      const char* comma = std::strchr(value.c_str(), ',');
      if (comma) {
        schedule.release_from = schedule.release;
        schedule.release = std::atoll(comma + 1);
      }
    } else if (option(argv[i], "ginit", value)) {
      cfg.dfe.g_init = std::atoi(value.c_str());
    } else if (option(argv[i], "gears", value)) {
      std::array<int, 4> times{};
      shifts(value, times);
      for (int gear = 0; gear < 3; ++gear) schedule.gear_time[gear] = times[gear];
    } else if (option(argv[i], "block", value)) {
      schedule.block = std::max(std::atoi(value.c_str()), 1);
    } else if (option(argv[i], "alone", value)) {
      schedule.receive_alone = std::atoi(value.c_str()) != 0;
    } else if (option(argv[i], "train", value)) {
      schedule.train = std::atoll(value.c_str());
    } else if (option(argv[i], "unbounded", value)) {
      unbounded = std::atoi(value.c_str()) != 0;
    } else {
      std::fprintf(stderr, "dfe_channel: unknown option %s\n", argv[i]);
      return 2;
    }
  }

  // INPUT
  // int32 pairs: residual in line LSB, then the far-end level sent with that symbol
  FILE* file = std::fopen(argv[1], "rb");
  if (!file) {
    std::fprintf(stderr, "dfe_channel: cannot open %s\n", argv[1]);
    return 1;
  }
  std::vector<int32_t> words;
  int32_t pair[2];
  while (std::fread(pair, sizeof(int32_t), 2, file) == 2) {
    words.push_back(pair[0]);
    words.push_back(pair[1]);
  }
  std::fclose(file);
  const int64_t symbols = static_cast<int64_t>(words.size() / 2);
  const int64_t pam2_gear2_end = schedule.pam2_gear[0] + schedule.pam2_gear[1] + schedule.pam2_gear[2];
  const int64_t pam2_end = pam2_gear2_end + schedule.pam2_gear3;
  const int64_t gear3_start = pam2_end + schedule.data_gear2;
  const int64_t needed = schedule.receive_alone ? schedule.window : gear3_start + schedule.window;
  if (symbols < needed + kFfeTaps) {
    std::fprintf(stderr, "dfe_channel: %lld symbols are too few for the schedule\n",
                 static_cast<long long>(symbols));
    return 1;
  }

  // RUN
  DfeModel model;
  model.reset(cfg.dfe.g_init);
  model.set_unbounded(unbounded);
  Mode mode;
  mode.ffe_adapt = mode.fbf_adapt = mode.g_adapt = 1;
  const int64_t spacing = 24;
  double error_sum = 0.0, decided_sum = 0.0, sent_sum = 0.0;
  int64_t measured = 0, wrong = 0;
  const int64_t window_start = symbols - kFfeTaps - schedule.window;
  ReferenceModel generator;
  int64_t lock_symbol = -1;

  // Mean square of the data levels on the grid, 512 z LSB a level unit, and 2-PAM's 256 when receiving alone
  const int points = schedule.receive_alone ? 2 : 2 << data_const;
  double level_power = 0.0;
  for (int i = 0; i < points; ++i) {
    const double level = (2.0 * i - points + 1.0) * 32.0 / points;
    level_power += level * level / points;
  }
  const double symbol_power = level_power * 512.0 * 512.0;
  double block_error = 0.0;
  int64_t block_wrong = 0, block_count = 0, block_outside = 0;
  double reference_sum = 0.0, reference_block = 0.0;
  int64_t reference_wrong = 0;
  reference.g = std::ldexp(cfg.dfe.g_init, -12);

  for (int64_t k = 0; k < symbols; ++k) {
    const int64_t n = k - (kFfeTaps - 1);  // symbol this pass decides
    const int64_t cycle = (k + 1) * spacing;
    if (k == 0) {
      mode.phase = kPhaseQuiet;
    } else if (schedule.receive_alone) {
      mode.phase = kPhase2;
      mode.dfe_gear = n < schedule.gear_time[0] ? 0 : n < schedule.gear_time[1] ? 1 : n < schedule.gear_time[2] ? 2 : 3;
    } else if (n < std::min(pam2_gear2_end, pam2_end - 8)) {
      mode.phase = kPhase2;
      mode.dfe_gear = n < schedule.pam2_gear[0] ? 0 : n < schedule.pam2_gear[0] + schedule.pam2_gear[1] ? 1 : 2;
    } else if (n < pam2_end - 8) {
      mode.phase = kPhase3b;
      mode.dfe_gear = 3;
    } else {
      mode.phase = kPhase4;
      mode.dfe_gear = n < gear3_start ? 2 : 3;
    }

    // The slicer switch is armed only by passes in phase 4, so the phase changes a few symbols ahead.
    if (!schedule.receive_alone && n == pam2_end - 4) {
      model.slice_switch(cycle, static_cast<int>(pam2_end & 0xff), data_const);
    }

    const int settle_before = model.settle_shift();
    const bool release = n >= schedule.release_from && n < schedule.release;
    auto start = model.residual(cycle, words[2 * k], static_cast<int>(k & 0xff), 4, mode, cfg, false, false, release);
    if (reference_on) {
      // The bit-exact model's settle shift of this pass, which its own rule gave
      const int settle = mode.phase == kPhase4 && mode.dfe_gear == 3 ? settle_before : 0;
      const double z = reference.pass(static_cast<double>(words[2 * k]), start.decides, mode, cfg, settle);
      if (start.decides) {
        const int constellation = !schedule.receive_alone && n >= pam2_end ? data_const : kPam2;
        const int level = reference_train ? words[2 * n + 1] : slice_level(z, constellation);
        const double error = level * 512.0 - z;
        reference.decided(level, error);
        reference_block += error * error;
        if (n > window_start) {
          reference_sum += error * error;
          if (level != words[2 * n + 1]) ++reference_wrong;
        }
      }
    }
    if (!start.decides) continue;
    if (schedule.train < 0 || n < schedule.train) model.force_level(words[2 * n + 1]);
    if (regenerate && generator.locked()) model.force_level(generator.predict());
    DfeDecision decision = model.take();
    if (regenerate) {
      generator.decided(decision.slicer_level, n >= schedule.gear_time[0]);
      if (generator.locked() && lock_symbol < 0) lock_symbol = n;
    }
    block_error += static_cast<double>(decision.err) * static_cast<double>(decision.err);
    if (decision.slicer_level != words[2 * n + 1]) ++block_wrong;

    // z beyond the outer decision boundary, where the slicer's clamp acts
    const int size = 2 << decision.constellation;
    const int64_t q = asr(decision.z, 14 - decision.constellation);
    if (q < -size / 2 || q > size / 2 - 1) ++block_outside;
    if (++block_count == schedule.block) {
      std::printf("to %lld gear %d settle %d snr_dB %.2f wrong %lld g %lld cm1 %lld outside %lld\n",
                  static_cast<long long>(n), mode.dfe_gear, decision.settle_shift,
                  10.0 * std::log10(symbol_power * block_count / block_error), static_cast<long long>(block_wrong),
                  static_cast<long long>(decision.g), static_cast<long long>(decision.cm1),
                  static_cast<long long>(block_outside));
      if (reference_on)
        std::printf("to %lld reference snr_dB %.2f g %.5f cm1 %.5f\n", static_cast<long long>(n),
                    10.0 * std::log10(symbol_power * block_count / reference_block), reference.g, reference.c[1]);
      reference_block = 0.0;
      block_error = 0.0;
      block_wrong = block_count = block_outside = 0;
    }
    if (n > window_start) {
      const double error = static_cast<double>(decision.err);
      error_sum += error * error;
      const double decided = static_cast<double>(decision.z + decision.err);
      decided_sum += decided * decided;
      if (decision.slicer_level != words[2 * n + 1]) ++wrong;
      const double sent = static_cast<double>(words[2 * n + 1]) * 512.0 - static_cast<double>(decision.z);
      sent_sum += sent * sent;
      ++measured;
    }
  }

  // FIGURES
  if (regenerate)
    std::printf("reference locked %d inverted %d at %lld loads %lld unlocks %lld\n", generator.locked(),
                generator.inverted(), static_cast<long long>(lock_symbol),
                static_cast<long long>(generator.loads()), static_cast<long long>(generator.unlocks()));
  const double mse = error_sum / static_cast<double>(measured);
  std::printf("symbols %lld window %lld wrong %lld\n", static_cast<long long>(symbols),
              static_cast<long long>(measured), static_cast<long long>(wrong));
  std::printf("snr_nominal_dB %.3f snr_decided_dB %.3f snr_sent_dB %.3f\n", 10.0 * std::log10(symbol_power / mse),
              10.0 * std::log10(decided_sum / error_sum),
              10.0 * std::log10(symbol_power * static_cast<double>(measured) / sent_sum));
  std::printf("g %lld cm1 %lld clamp_hits %llu\n", static_cast<long long>(model.g_visible()),
              static_cast<long long>(model.c_visible(1)), static_cast<unsigned long long>(model.clamp_hits()));
  if (reference_on)
    std::printf("reference snr_dB %.3f wrong %lld\n", 10.0 * std::log10(symbol_power * measured / reference_sum),
                static_cast<long long>(reference_wrong));
  return wrong == 0 ? 0 : 3;
}
