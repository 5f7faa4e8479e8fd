// Beta table from the bit-exact receive front end, AGC and equalizer at each cable's tracking phase.
#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <deque>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "gdf_tlm_dfe.h"
#include "gdf_tlm_front.h"
#include "link_channel.h"
#include "replay_regs.h"

using namespace gdf_tlm;

namespace {

// RUN LENGTHS, IN RECEIVE SYMBOLS
constexpr int kWaitSymbols = 200;        // far-end signal fills the front end before acquisition
constexpr int kSettleSymbols = 10000;    // at the final gear before the window
constexpr int kWindowSymbols = 30000;    // c[-1] is averaged over this window
constexpr int kAlignSymbols = 2000;      // decisions used to find the far-end symbol lag
constexpr int kMaxLag = 600;
constexpr int kPgaDelayStrobes = 7;      // the code passed at strobe J is applied to ADC word J + 7
constexpr double kAdcLsbPerVolt = 2048.0;
constexpr double kDacVoltsPerLsb = 1.0 / 8192.0;
constexpr double kPgaStepDb = 0.75;
constexpr int kCoefFrac = 14;
constexpr double kDriftLimit = 0.005;    // c[-1] change between the window halves, under one phase step
constexpr double kErrorRateLimit = 1e-3;
constexpr double kModelDistance = 0.05;  // c[-1] further from the model's at the phase, about 7 steps on loop1
constexpr double kSnrShortfallDb = 5.0;  // SNR further below the model's at the phase
constexpr int kWalkInterval = 64;        // symbols a phase step on the walk from the M&M lock

struct Cable {
  std::string name, gauge;
  int length = 0;
  double loss_nyquist = 0.0, lock = 0.0, t_s = 0.0, model_cm1 = 0.0, model_snr = 0.0;
  int phase = 0;
};

struct Result {
  Cable cable;
  double cm1 = 0.0, drift = 0.0, snr_db = 0.0, error_rate = 1.0;
  int atten = 0, index = 0, index_low = 0, index_high = 0, shift = 0, pga = 0;
  int64_t g = 0;
  int lag = -1;
  bool walked = false;
  bool inverted = false;
  bool settled = false;
};

int gear_of(int s, const CfgSeq& seq) {
  if (s >= seq.gear_time_3) return 3;
  if (s >= seq.gear_time_2) return 2;
  if (s >= seq.gear_time_1) return 1;
  return 0;
}

bool read_sweep(const std::string& path, int& rate, std::vector<Cable>& cables, std::string& error) {
  std::ifstream in(path);
  if (!in) {
    error = path + ": cannot open";
    return false;
  }
  rate = -1;
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty()) continue;
    if (line[0] == '#') {
      std::sscanf(line.c_str(), "# rate_step %d", &rate);
      continue;
    }
    std::istringstream fields(line);
    Cable c;
    if (!(fields >> c.name >> c.gauge >> c.length >> c.loss_nyquist >> c.lock >> c.phase >> c.t_s >> c.model_cm1 >>
          c.model_snr)) {
      error = path + ": unreadable line " + line;
      return false;
    }
    cables.push_back(c);
  }
  if (rate < 0 || rate > 7) error = path + ": no rate_step line";
  else if (cables.empty()) error = path + ": no cables";
  return error.empty();
}

// ONE CABLE
// The far end sends 2-PAM idle as a master does in phase 1. This end runs the slave's
// receive-alone stages with its sampling instants fixed at the tracking phase. With walk
// set, it starts at the M&M lock instead and steps to the tracking phase from gear 2 on,
// one step every kWalkInterval symbols, which ends well before gear 3.
Result run_cable(const Cable& cable, const std::string& dir, int rate, uint64_t seed, bool walk, bool trace,
                 std::string& error) {
  Result result;
  result.cable = cable;
  result.walked = walk;

  linkbench::Pulse pulse;
  linkbench::NoiseSettings noise_settings;
  if (!linkbench::load_response(dir, cable.name, rate, false, pulse, error)) return result;
  if (!linkbench::load_noise(dir, rate, true, true, false, noise_settings, error)) return result;
  linkbench::Noise noise;
  noise.setup(noise_settings, seed);
  linkbench::DacHistory dac;

  replay::RegShadow registers;
  Cfg cfg = registers.cfg();
  cfg.common.master = 0;
  Cfg far_cfg = cfg;
  far_cfg.common.master = 1;
  Mode far_mode;
  far_mode.phase = kPhase1;
  far_mode.master = 1;
  far_mode.tx_src = kTxIdle;

  // Symbol k's first DAC word is taken at strobe 4k + 4, so the selected ADC sample of
  // every symbol must fall t_s after a whole symbol period.
  const double symbol = 1.0 / pulse.symbol_rate();
  const double strobe = symbol / 4.0;
  const double fraction = std::fmod(cable.t_s, 1.0) * symbol;
  const double offset = std::fmod(fraction - cfg.rxfe.sample_phase * strobe + 2.0 * symbol, symbol);
  const double step = symbol / 128.0;
  int walk_steps = walk ? static_cast<int>(std::lround(cable.lock)) - cable.phase : 0;

  TxModel tx;
  RxfeModel rxfe;
  AgcModel agc;
  DfeModel dfe;
  dfe.reset(cfg.dfe.g_init);
  std::deque<int> codes(kPgaDelayStrobes, 0);
  std::vector<int> sent;
  std::vector<int> decided;

  const int acquire_end = kWaitSymbols + cfg.seq.agc_time;
  const int adapt_start = acquire_end + 1;
  const int window_start = adapt_start + cfg.seq.gear_time_3 + kSettleSymbols;
  const int total = window_start + kWindowSymbols;
  double cm1_sum[2] = {0.0, 0.0};
  double error_square = 0.0;
  int index_low = 15, index_high = 0;
  double trace_square = 0.0;

  uint64_t dac_index = 0;
  int symbols = 0;
  for (uint64_t adc_index = 0; symbols < total; ++adc_index) {
    const double t = static_cast<double>(adc_index) * strobe + offset + walk_steps * step;

    // FAR END
    while (static_cast<double>(dac_index) * strobe <= t) {
      TxStrobe word = tx.strobe(far_mode, far_cfg, false, 0);
      if (word.mapped) sent.push_back(word.level);
      dac.push(static_cast<double>(dac_index) * strobe, word.dac * kDacVoltsPerLsb);
      ++dac_index;
    }
    if ((adc_index & 0x3ff) == 0) dac.prune(t - pulse.span() - symbol);

    // ADC WORD WITH THE CODE IN FORCE
    const double volts = dac.convolve(pulse, t, 1.0) + noise.next();
    const double gain = std::pow(10.0, kPgaStepDb * codes.front() / 20.0);
    const double word = std::nearbyint(volts * gain * kAdcLsbPerVolt);
    const int adc = static_cast<int>(std::min(2047.0, std::max(-2048.0, word)));
    codes.pop_front();
    codes.push_back(agc.pga_code());
    RxfeOut out = rxfe.sample(adc, agc.pga_code(), cfg);
    if (!out.valid) continue;

    // RECEIVE-ALONE STAGES
    Mode mode;
    mode.phase = kPhase1;
    mode.loop_timed = 1;
    mode.tx_src = kTxSilent;
    const int s = symbols - adapt_start;
    if (symbols >= kWaitSymbols && symbols < acquire_end) mode.agc_acquire = 1;
    if (symbols == acquire_end) mode.norm_latch = 1;
    if (s >= 0) {
      mode.agc_track = 1;
      mode.ffe_adapt = mode.fbf_adapt = mode.g_adapt = 1;
      mode.dfe_gear = gear_of(s, cfg.seq);
      mode.atten_from_g = s >= cfg.seq.gear_time_2;
    }

    if (walk_steps != 0 && s >= cfg.seq.gear_time_2 && s % kWalkInterval == 0)
      walk_steps += walk_steps > 0 ? -1 : 1;

    agc.sym_strobe();
    AgcTick tick = agc.tick(mode, cfg, out.adc_power, static_cast<int>(dfe.g_visible()));
    agc.residual(out.sample, mode, cfg, static_cast<int>(dfe.g_visible()));
    agc.land_shift();
    dfe.residual(symbols, out.sample, out.idx, agc.norm_shift(), mode, cfg, false, false);
    DfeDecision decision = dfe.take();
    if (decision.valid) decided.push_back(decision.level);

    trace_square += static_cast<double>(decision.err) * static_cast<double>(decision.err);
    if (trace && symbols % 2000 == 1999) {
      std::printf("  %s symbol %d gear %d walk %d snr %.2f c_m1 %lld g %lld pga %d shift %d atten %d index %d\n",
                  cable.name.c_str(), symbols, mode.dfe_gear, walk_steps,
                  10.0 * std::log10(256.0 * 512.0 * 512.0 / std::max(1.0, trace_square / 2000.0)),
                  static_cast<long long>(dfe.c_visible(1)), static_cast<long long>(dfe.g_visible()), agc.pga_code(),
                  agc.norm_shift(), tick.atten, tick.beta_index);
      trace_square = 0.0;
    }

    // WINDOW
    if (symbols >= window_start) {
      const int half = (symbols - window_start) * 2 / kWindowSymbols;
      cm1_sum[half] += static_cast<double>(dfe.c_visible(1));
      error_square += static_cast<double>(decision.err) * static_cast<double>(decision.err);
      index_low = std::min(index_low, tick.beta_index);
      index_high = std::max(index_high, tick.beta_index);
      result.atten = tick.atten;
      result.index = tick.beta_index;
    }
    ++symbols;
  }

  const double scale = 1.0 / static_cast<double>(1 << kCoefFrac);
  const double half_count = kWindowSymbols / 2.0;
  result.cm1 = (cm1_sum[0] + cm1_sum[1]) / kWindowSymbols * scale;
  result.drift = (cm1_sum[1] - cm1_sum[0]) / half_count * scale;
  result.snr_db = 10.0 * std::log10(256.0 * 512.0 * 512.0 / std::max(1.0, error_square / kWindowSymbols));
  result.index_low = index_low;
  result.index_high = index_high;
  result.shift = agc.norm_shift();
  result.pga = agc.pga_code();
  result.g = dfe.g_visible();

  // Decision j is the far-end symbol j - lag, or its negative when the equalizer has
  // settled on an inverted cursor. The lag and sign are the ones that match best just
  // before the window, and the errors are counted over the window.
  const int first = static_cast<int>(decided.size()) - kWindowSymbols;
  int best_matches = -1;
  for (int lag = 0; lag <= kMaxLag; ++lag) {
    int matches = 0;
    for (int j = first - kAlignSymbols; j < first; ++j)
      if (j - lag >= 0) matches += decided[j] == sent[j - lag] ? 1 : (decided[j] == -sent[j - lag] ? -1 : 0);
    if (std::abs(matches) > best_matches) {
      best_matches = std::abs(matches);
      result.lag = lag;
      result.inverted = matches < 0;
    }
  }
  const int sign = result.inverted ? -1 : 1;
  int errors = 0;
  for (int j = first; j < static_cast<int>(decided.size()); ++j)
    if (j - result.lag < 0 || decided[j] != sign * sent[j - result.lag]) ++errors;
  result.error_rate = static_cast<double>(errors) / kWindowSymbols;
  // An equalizer that ends several dB below the model at the same phase has found another
  // solution, whose c[-1] can lie 0.05 to 0.1 from the model's with no drift and no errors.
  // Such a cable is left out, because it pulls its index's entry by several steps.
  result.settled = std::fabs(result.drift) <= kDriftLimit && result.error_rate <= kErrorRateLimit && !result.inverted &&
                   std::fabs(result.cm1 - cable.model_cm1) <= kModelDistance &&
                   result.snr_db >= cable.model_snr - kSnrShortfallDb;
  return result;
}

}  // namespace

int main(int argc, char** argv) {
  std::string dir, table_path, rows_path;
  uint64_t seed = 1;
  bool trace = false;
  for (int i = 1; i + 1 < argc; i += 2) {
    std::string key = argv[i];
    if (key == "--dir") dir = argv[i + 1];
    else if (key == "--table") table_path = argv[i + 1];
    else if (key == "--rows") rows_path = argv[i + 1];
    else if (key == "--seed") seed = std::stoull(argv[i + 1]);
    else if (key == "--trace") trace = std::string(argv[i + 1]) != "0";
    else {
      std::fprintf(stderr, "unknown option %s\n", key.c_str());
      return 2;
    }
  }
  if (dir.empty() || table_path.empty() || rows_path.empty()) {
    std::fprintf(stderr, "usage: beta_table --dir SWEEP --table FILE --rows FILE [--seed N] [--trace 1]\n");
    return 2;
  }

  std::vector<Cable> cables;
  std::string error;
  int rate = -1;
  if (!read_sweep(dir + "/sweep.txt", rate, cables, error)) {
    std::fprintf(stderr, "FAIL: %s\n", error.c_str());
    return 1;
  }

  // CABLES
  const auto start = std::chrono::steady_clock::now();
  std::vector<Result> results;
  std::ofstream rows(rows_path);
  const char* columns =
      "# name gauge length_m loss_nyq_dB opt_phase t_s_ui model_c_m1 c_m1 drift snr_dB error_rate lag pga shift g"
      " atten_half_dB index index_low index_high walked inverted settled\n";
  rows << columns;
  std::printf("%s", columns);
  for (size_t n = 0; n < cables.size(); ++n) {
    Result r = run_cable(cables[n], dir, rate, seed + n, false, trace, error);
    if (error.empty() && !r.settled) r = run_cable(cables[n], dir, rate, seed + n, true, trace, error);
    if (!error.empty()) {
      std::fprintf(stderr, "FAIL: %s\n", error.c_str());
      return 1;
    }
    char line[512];
    std::snprintf(line, sizeof(line),
                  "%s %s %d %.2f %d %.6f %.5f %.5f %+.5f %.2f %.2e %d %d %d %lld %d %d %d %d %d %d %d\n",
                  r.cable.name.c_str(), r.cable.gauge.c_str(), r.cable.length, r.cable.loss_nyquist,
                  r.cable.phase, r.cable.t_s, r.cable.model_cm1, r.cm1, r.drift, r.snr_db, r.error_rate, r.lag,
                  r.pga, r.shift, static_cast<long long>(r.g), r.atten, r.index, r.index_low, r.index_high,
                  r.walked ? 1 : 0, r.inverted ? 1 : 0, r.settled ? 1 : 0);
    rows << line;
    std::printf("%s", line);
    std::fflush(stdout);
    results.push_back(r);
  }
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

  // TABLE
  // An index takes the mean beta = -c[-1] of the settled cables that land in it. An index
  // that no settled cable reaches takes the entry of the nearest one that does, the lower
  // on a tie.
  constexpr int kEntries = 16;
  std::vector<std::vector<const Result*>> members(kEntries);
  for (const Result& r : results)
    if (r.settled) members[r.index].push_back(&r);
  std::vector<int> source(kEntries, -1);
  for (int i = 0; i < kEntries; ++i) {
    for (int distance = 0; distance < kEntries && source[i] < 0; ++distance) {
      if (i - distance >= 0 && !members[i - distance].empty()) source[i] = i - distance;
      else if (i + distance < kEntries && !members[i + distance].empty()) source[i] = i + distance;
    }
  }
  if (source[0] < 0) {
    std::fprintf(stderr, "FAIL: no cable settled\n");
    return 1;
  }

  static const char* const kRateNames[8] = {"4", "3", "2.4", "2", "1.5", "1", "0.75", "0.5"};
  std::ofstream table(table_path);
  if (rate == 0) {
    table << "# Generated by dv/model/beta_table.cpp (make beta-table), do not edit.\n";
    table << "# Beta reset values by attenuation index: beta = -c[-1] settled by the bit-exact equalizer at the\n";
    table << "# tracking phase, 4 MBd, background noise and NEXT from one disturber.\n";
  } else {
    table << "# Generated by dv/model/beta_table.cpp (make beta-table BETA_RATE=" << rate << "), do not edit.\n";
    table << "# Beta by attenuation index for software to write at " << kRateNames[rate] << " MBd (rate step " << rate
          << "): beta = -c[-1]\n";
    table << "# settled by the bit-exact equalizer at the tracking phase, background noise and NEXT from one "
             "disturber.\n";
  }
  table << "# An entry whose source_index differs from its index was measured on no cable and copies the nearest\n";
  table << "# measured one.\n";
  table << "# index source_index beta Q2.14 hex cables\n";
  for (int i = 0; i < kEntries; ++i) {
    double sum = 0.0;
    std::string names;
    for (const Result* r : members[source[i]]) {
      sum -= r->cm1;
      names += (names.empty() ? "" : ",") + r->cable.name;
    }
    const double beta = sum / static_cast<double>(members[source[i]].size());
    const long value = std::lround(beta * (1 << kCoefFrac));
    const long clamped = std::min(32767L, std::max(-32768L, value));
    char line[1024];
    std::snprintf(line, sizeof(line), "%d %d %.5f %ld 0x%04lx %s\n", i, source[i], beta, clamped,
                  static_cast<unsigned long>(clamped) & 0xffff, names.c_str());
    table << line;
    std::printf("table: %s", line);
  }

  int unsettled = 0;
  for (const Result& r : results) unsettled += r.settled ? 0 : 1;
  std::printf("%zu cables, %d not settled, %.0f s\n", results.size(), unsettled, seconds);
  return 0;
}
