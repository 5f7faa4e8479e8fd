// Runs the bit-exact equalizer model alone on residuals from a file and prints its slicer figures.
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
  int data_gear2 = 10000;                  // symbols at gear 2 after the switch
  int window = 100000;                     // symbols measured at the end
  bool receive_alone = false;              // 2-PAM throughout at the sequencer's gear times
  int gear_time[3] = {4000, 12000, 32000};
  int64_t train = 0;                       // decisions replaced by the sent levels, -1 for every one
  int64_t release_from = 0;                // the gain release is held high from this symbol
  int64_t release = 0;                     // to this one
};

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
    std::fprintf(stderr, "usage: dfe_channel FILE [ffe=a,b,c,d] [fbf=...] [g=...] [leak=interval,shift] [settle=max,time] [window=N] [alone=1] [train=N] [unbounded=1] [reference=1] [ginit=G] [gears=t1,t2,t3] [release=from,to]\n");
    return 2;
  }

  // REGISTER RESET VALUES
  Cfg cfg = replay::RegShadow().cfg();
  Schedule schedule;
  bool unbounded = false;
  bool reference = false;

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
    } else if (option(argv[i], "alone", value)) {
      schedule.receive_alone = std::atoi(value.c_str()) != 0;
    } else if (option(argv[i], "train", value)) {
      schedule.train = std::atoll(value.c_str());
    } else if (option(argv[i], "reference", value)) {
      reference = std::atoi(value.c_str()) != 0;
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
  const int64_t pam2_end = schedule.pam2_gear[0] + schedule.pam2_gear[1] + schedule.pam2_gear[2];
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

  // PAM-4 on the level grid has a mean square of 320 level units, 512 z LSB each, and 2-PAM 256
  const double symbol_power = (schedule.receive_alone ? 256.0 : 320.0) * 512.0 * 512.0;
  double block_error = 0.0;
  int64_t block_wrong = 0, block_count = 0;

  for (int64_t k = 0; k < symbols; ++k) {
    const int64_t n = k - (kFfeTaps - 1);  // symbol this pass decides
    const int64_t cycle = (k + 1) * spacing;
    if (k == 0) {
      mode.phase = kPhaseQuiet;
    } else if (schedule.receive_alone) {
      mode.phase = kPhase2;
      mode.dfe_gear = n < schedule.gear_time[0] ? 0 : n < schedule.gear_time[1] ? 1 : n < schedule.gear_time[2] ? 2 : 3;
    } else if (n < pam2_end - 8) {
      mode.phase = kPhase2;
      mode.dfe_gear = n < schedule.pam2_gear[0] ? 0 : n < schedule.pam2_gear[0] + schedule.pam2_gear[1] ? 1 : 2;
    } else {
      mode.phase = kPhase4;
      mode.dfe_gear = n < gear3_start ? 2 : 3;
    }

    // The slicer switch is armed only by passes in phase 4, so the phase changes a few symbols ahead.
    if (!schedule.receive_alone && n == pam2_end - 4) model.slice_switch(cycle, static_cast<int>(pam2_end & 0xff), kPam4);

    const bool release = n >= schedule.release_from && n < schedule.release;
    auto start = model.residual(cycle, words[2 * k], static_cast<int>(k & 0xff), 4, mode, cfg, false, false, release);
    if (!start.decides) continue;
    if (schedule.train < 0 || n < schedule.train) model.force_level(words[2 * n + 1]);
    if (reference && generator.locked()) model.force_level(generator.predict());
    DfeDecision decision = model.take();
    if (reference) {
      generator.decided(decision.slicer_level, n >= schedule.gear_time[0]);
      if (generator.locked() && lock_symbol < 0) lock_symbol = n;
    }
    block_error += static_cast<double>(decision.err) * static_cast<double>(decision.err);
    if (decision.slicer_level != words[2 * n + 1]) ++block_wrong;
    if (++block_count == 10000) {
      std::printf("to %lld gear %d settle %d snr_dB %.2f wrong %lld g %lld cm1 %lld\n", static_cast<long long>(n),
                  mode.dfe_gear, decision.settle_shift,
                  10.0 * std::log10(symbol_power * block_count / block_error), static_cast<long long>(block_wrong),
                  static_cast<long long>(decision.g), static_cast<long long>(decision.cm1));
      block_error = 0.0;
      block_wrong = block_count = 0;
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
  if (reference)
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
  return wrong == 0 ? 0 : 3;
}
