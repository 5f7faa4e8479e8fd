// Bit-exact models of the transmitter, the receive front end and the AGC.
#include "gdf_tlm_front.h"

#include <algorithm>
#include <cmath>

namespace gdf_tlm {

namespace {

int bits_of(int constellation) { return std::min(constellation, static_cast<int>(kPam32)) + 1; }

bool switch_phase(int phase) { return phase == kPhase3a || phase == kPhase3b || phase == kPhase4; }

bool switch_source(const Mode& mode) {
  return mode.tx_src == kTxData || (mode.tx_src == kTxPattern && mode.tx_pattern == kPatMarker);
}

}  // namespace

// SCRAMBLER
int Scrambler::feedback() const { return __builtin_parity(history_ & kScrTaps); }

void Scrambler::push(int s) {
  bool guard = run_ == kScrGuardRun;
  run_ = (guard || s != last_) ? 1 : run_ + 1;
  last_ = s;
  history_ = ((history_ << 1) | static_cast<uint32_t>(s)) & 0x7fffff;
}

int Scrambler::scramble(int d) {
  int guard = run_ == kScrGuardRun;
  int s = d ^ guard ^ feedback();
  push(s);
  return s;
}

int Scrambler::descramble(int s) {
  int guard = run_ == kScrGuardRun;
  int d = s ^ guard ^ feedback();
  push(s);
  return d;
}

// RECEIVE DEMAPPER
int StreamRxModel::decision(int level, bool data_flag, int constellation, bool rx_invert) {
  const int b = data_flag ? bits_of(constellation) : 1;
  const int l = rx_invert ? -level : level;
  const int index = static_cast<int>(asr(l + 32 - (1 << (5 - b)), 6 - b)) & ((1 << b) - 1);
  const int gray = index ^ (index >> 1);
  int bits = 0;
  for (int n = 0; n < b; ++n) bits |= descrambler_.descramble((gray >> n) & 1) << n;
  return bits;
}

// TRANSMITTER
void TxModel::reset() {
  strobes_ = 0;
  symbols_ = 0;
  levels_.fill(0);
  next_word_ = 0;
  scrambler_.reset();
  position_ = 0;
  last_src_ = -1;
  last_pattern_ = -1;
  sequence_ = false;
  sequence_count_ = 0;
  switched_ = false;
  data_const_ = kPam2;
}

int TxModel::map_bits(const std::vector<int>& bits) {
  int b = static_cast<int>(bits.size());
  int word = 0;
  for (int n = 0; n < b; ++n) word |= scrambler_.scramble(bits[n]) << n;

  // Gray decode, w = i xor (i >> 1)
  int index = 0;
  for (int n = b - 1; n >= 0; --n) {
    int upper = n == b - 1 ? 0 : (index >> (n + 1)) & 1;
    index |= (upper ^ ((word >> n) & 1)) << n;
  }
  return grid_level(index, b);
}

int TxModel::map_symbol(const Mode& mode, const Cfg& cfg, bool txd_valid, int txd_data, bool& pop) {
  const int src = mode.tx_src;
  const int pattern = mode.tx_pattern;
  pop = false;

  // A switch sequence ends at the first symbol outside it
  if ((sequence_ || switched_) && !(switch_phase(mode.phase) && switch_source(mode))) {
    sequence_ = false;
    switched_ = false;
  }

  int level = 0;
  symbol_active_ = switched_;
  if (switched_) {
    pop = true;
    int b = bits_of(data_const_);
    std::vector<int> bits(b, 1);  // all ones on underrun
    if (txd_valid)
      for (int n = 0; n < b; ++n) bits[n] = (txd_data >> n) & 1;
    level = map_bits(bits);
  } else if (sequence_ || (src == kTxPattern && pattern == kPatMarker && switch_phase(mode.phase))) {
    if (!sequence_) {
      sequence_ = true;
      sequence_count_ = 0;
    }
    int c = sequence_count_;
    int bit = c < 32 ? static_cast<int>((kMarkerWord >> (31 - c)) & 1) : 1;
    if (c == 31 + kDataSwitchGap) data_const_ = cfg.common.data_const;
    level = map_bits({bit});
    if (++sequence_count_ == 32 + kDataSwitchGap) {
      sequence_ = false;
      switched_ = true;
    }
  } else if (src == kTxSilent) {
    level = 0;
  } else if (src == kTxIdle || src == kTxData || (src == kTxPattern && pattern == kPatMarker)) {
    level = map_bits({1});
  } else if (src == kTxPattern) {
    int bit;
    if (src != last_src_ || pattern != last_pattern_) {
      bit = (kPatWords[pattern] >> 15) & 1;
      position_ = 1;
    } else {
      bit = (kPatWords[pattern] >> (15 - position_)) & 1;
      position_ = (position_ + 1) % 16;
    }
    level = map_bits({bit});
  }
  last_src_ = src;
  last_pattern_ = pattern;
  return level;
}

bool TxModel::open(const Mode& mode) const {
  return switched_ && switch_phase(mode.phase) && switch_source(mode);
}

TxStrobe TxModel::strobe(const Mode& mode, const Cfg& cfg, bool txd_valid, int txd_data) {
  TxStrobe out;
  out.dac = next_word_;
  const int phase = static_cast<int>(strobes_ % 4);

  // MAP AFTER A PHASE-2 STROBE
  if (phase == 2) {
    bool pop = false;
    int level = map_symbol(mode, cfg, txd_valid, txd_data, pop);
    out.mapped = true;
    out.level = level;
    out.idx = static_cast<int>(symbols_ & 0xff);
    out.pop = pop;
    out.data_active = symbol_active_;
    ++symbols_;
    pending_level_ = level;
  }

  // WORD OF THE NEXT STROBE
  const int next_phase = (phase + 1) % 4;
  if (next_phase == 0 && symbols_ > 0) {
    for (int i = 3; i > 0; --i) levels_[i] = levels_[i - 1];
    levels_[0] = pending_level_;
  }
  int64_t sum = 0;
  for (int i = 0; i < 4; ++i) sum += int64_t{kShapeCoef[next_phase + 4 * i]} * levels_[i];
  int64_t word = asr(sum * cfg.tx.gain + 64, 7);
  out.sat_dac = false;
  next_word_ = static_cast<int>(clamp(word, -8192, 8191, out.sat_dac));
  ++strobes_;
  return out;
}

// RECEIVE FRONT END
void RxfeModel::undo_entry(int code, int64_t& mantissa, int& exponent) {
  double undo = std::pow(10.0, -0.75 * code / 20.0);
  exponent = 0;
  while (undo * std::pow(2.0, exponent) < 0.5) ++exponent;
  mantissa = static_cast<int64_t>(std::floor(undo * std::pow(2.0, 15 + exponent) + 0.5));
}

void RxfeModel::reset() {
  count_ = 0;
  last_selected_ = -1;
  codes_.clear();
  dc_ = 0;
  power_ = 0;
  window_.fill(0);
  outputs_ = 0;
  adc_power_ = 0;
}

RxfeOut RxfeModel::sample(int adc, int pga_code, const Cfg& cfg) {
  RxfeOut out;
  const int64_t j = static_cast<int64_t>(count_);

  // UNDO WITH THE CODE IN FORCE
  int code = codes_.size() == 7 ? codes_.front() : 0;
  codes_.push_back(pga_code);
  if (codes_.size() > 7) codes_.pop_front();
  int64_t mantissa;
  int exponent;
  undo_entry(code, mantissa, exponent);
  int64_t x = clamp(asr(int64_t{adc} * mantissa + (int64_t{1} << (6 + exponent)), 7 + exponent),
                    -(int64_t{1} << 19), (int64_t{1} << 19) - 1, out.sat_undo);

  // DC REMOVAL
  const int k = cfg.rxfe.dc_shift;
  int64_t d = asr(dc_, 12);
  int64_t y = clamp(x - d, -(int64_t{1} << 19), (int64_t{1} << 19) - 1, out.sat_dc);
  int64_t inc = k <= 12 ? y * (int64_t{1} << (12 - k)) : asr(y + (int64_t{1} << (k - 13)), k - 12);
  dc_ += inc;
  for (int i = 15; i > 0; --i) window_[i] = window_[i - 1];
  window_[0] = y;

  // ADC POWER
  int64_t target = int64_t{adc} * adc * 512;
  power_ = static_cast<uint64_t>(static_cast<int64_t>(power_) +
                                 asr(target - static_cast<int64_t>(power_), cfg.rxfe.power_shift));

  // MATCHED FILTER AT THE SELECTED PHASE
  bool selected = (j % 4) == cfg.rxfe.sample_phase && (last_selected_ < 0 || j - last_selected_ >= 4);
  if (selected) {
    last_selected_ = j;
    int64_t acc = 0;
    for (int i = 0; i < 16; ++i) acc += int64_t{kShapeCoef[i]} * window_[i];
    out.valid = true;
    out.sample = clamp(asr(acc + 512, 10), -(int64_t{1} << 19), (int64_t{1} << 19) - 1, out.sat_mf);
    out.idx = outputs_ & 0xff;
    ++outputs_;
    adc_power_ = static_cast<int>(power_ >> 16);
  }
  out.adc_power = adc_power_;
  ++count_;
  return out;
}

// AGC
int AgcModel::log2_16(uint64_t v) {
  static const int table[16] = {0, 1, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 15};
  if (v == 0) return 0;
  int e = 63 - __builtin_clzll(v);
  int m = e >= 4 ? static_cast<int>((v >> (e - 4)) & 15) : static_cast<int>((v << (4 - e)) & 15);
  return 16 * e + table[m];
}

// One step of a level average with time constant 2^shift, or a load of another average.
uint64_t AgcModel::average(uint64_t value, int64_t square, int shift, bool load, uint64_t other) {
  if (load) return other;
  const int64_t v = static_cast<int64_t>(value);
  const int64_t half = shift > 0 ? int64_t{1} << (shift - 1) : 0;
  return static_cast<uint64_t>(v + asr(square - v + half, shift));
}

int AgcModel::log2_64(uint64_t v) {
  static const int table[64] = {0,  1,  3,  4,  6,  7,  8, 10, 11, 12, 13, 15, 16, 17, 18, 19,
                                21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 34, 35, 35, 36,
                                37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47, 47, 48, 49, 50, 51,
                                52, 52, 53, 54, 55, 56, 56, 57, 58, 59, 60, 60, 61, 62, 63, 63};
  if (v == 0) return 0;
  int e = 63 - __builtin_clzll(v);
  int m = e >= 6 ? static_cast<int>((v >> (e - 6)) & 63) : static_cast<int>((v << (6 - e)) & 63);
  return 64 * e + table[m];
}

void AgcModel::reset() {
  code_ = 0;
  pending_ = false;
  pending_code_ = 0;
  counter_ = 0;
  overload_counter_ = 0;
  from_g_ = false;
  atten_ = 0;
  index_ = 0;
  rp_ = 0;
  shift_ = 4;
  next_shift_ = 4;
  coarse_ = 0;
  level_ = 0;
  settle_count_ = 0;
  armed_ = false;
  level_ref_ = 0;
  coarse_timer_ = 0;
  fine_timer_ = 0;
  steer_ = GainSteer();
}

AgcTick AgcModel::tick(const Mode& mode, const Cfg& cfg, int adc_power, int g) {
  AgcTick out;
  const int c = code_;
  const int lp = log2_16(static_cast<uint64_t>(adc_power));
  const int d = log2_16(static_cast<uint64_t>(cfg.agc.power_target)) - lp;

  // PGA DECISION
  const int window = 4 * cfg.agc.hysteresis + 2;
  const int interval = std::max(cfg.agc.interval, 1);
  const bool idle = !mode.agc_acquire && !mode.agc_track;
  // An idle AGC still lowers the code on overload, so that a code climbed on noise alone
  // cannot clip the far end down to the loss-of-signal threshold for good. It waits four
  // intervals, which leaves the usual path (the flag clears, the stage acquires) untouched.
  bool idle_decide = false;
  if (idle && d < -window) {
    idle_decide = overload_counter_ + 1 >= 4 * interval;
    overload_counter_ = idle_decide ? 0 : overload_counter_ + 1;
  } else {
    overload_counter_ = 0;
  }
  if (idle && !idle_decide) {
    counter_ = 0;
  } else if (idle_decide || counter_ + 1 >= interval) {
    counter_ = 0;
    int code = c;
    if (mode.agc_acquire || idle) {
      code = c + static_cast<int>(asr(d + 2, 2));
    } else if (d > window) {
      code = c + 1;
    } else if (d < -window) {
      code = c - 1;
    }
    pending_ = true;
    pending_code_ = std::min(std::max(code, 0), 63);
    out.decision = true;
  } else {
    ++counter_;
  }
  out.pending_code = pending_code_;

  // ATTENUATION
  const bool from_g = mode.atten_from_g != 0;
  const bool alone = !from_g && mode.tx_src == kTxSilent;
  // Steering moves g on purpose, so the estimate holds while it may act.
  const bool steering = cfg.agc.level_enable != 0 && mode.phase == kPhase4;
  if ((from_g || alone) && !steering) {
    int64_t estimate;
    if (from_g) {
      estimate = 6 * (int64_t{log2_16(static_cast<uint64_t>(g))} + 16 * int64_t{shift_}) - kAttenGOffset;
    } else {
      estimate = 672 - 3 * int64_t{lp} + 12 * int64_t{c};
    }
    atten_ = static_cast<int>(std::min<int64_t>(std::max<int64_t>(asr(estimate + 4, 3), 0), 255));

    // BETA INDEX
    const int q = 2 * cfg.agc.index_hysteresis;
    const bool reload = from_g != from_g_;
    from_g_ = from_g;
    if (reload || atten_ < 8 * index_ - q || atten_ >= 8 * index_ + 8 + q) index_ = std::min(atten_ / 8, 15);
  }

  if (mode.phase == kPhaseQuiet) shift_ = next_shift_ = 4;
  out.atten = atten_;
  out.beta_index = index_;
  return out;
}

bool AgcModel::sym_strobe() {
  if (!pending_) return false;
  pending_ = false;
  bool changed = pending_code_ != code_;
  code_ = pending_code_;
  return changed;
}

bool AgcModel::residual(int64_t r, const Mode& mode, const Cfg& cfg, int g, bool burst_active) {
  int64_t q = asr(r, 4);
  int64_t rp = static_cast<int64_t>(rp_);
  rp_ = static_cast<uint64_t>(rp + asr(q * q - rp + 128, 8));

  // LEVEL AVERAGES
  // Both start from RP at the entry to phase 4. The fine one follows the coarse one while
  // the coarse watch is active, so it does not lag a step that the coarse watch has taken.
  const bool watching = cfg.agc.level_enable != 0 && mode.phase == kPhase4;
  const int fine_shift = cfg.agc.level_shift;
  const int coarse_shift = std::max(fine_shift - 5, 0);
  const bool follow = !watching || coarse_timer_ != 0;
  // A square above four times the coarse average is taken as that, so an impulse moves
  // the averages far less than its energy would.
  const uint64_t limit = coarse_ << 2;
  const int64_t square = static_cast<int64_t>(std::min(static_cast<uint64_t>(q * q), limit));
  coarse_ = average(coarse_, square, coarse_shift, !watching, rp_);
  level_ = average(level_, square, fine_shift, follow, coarse_);

  // GAIN STEERING
  const int lg = 2 * log2_64(static_cast<uint64_t>(g));
  const int coarse_error = lg + log2_64(coarse_) - level_ref_;
  const int fine_error = lg + log2_64(level_) - level_ref_;
  if (!watching) {
    settle_count_ = 0;
    armed_ = false;
    coarse_timer_ = 0;
    fine_timer_ = 0;
  } else if (!armed_) {
    if (settle_count_ + 1 >= cfg.agc.level_settle * 1024) {
      armed_ = true;
      level_ref_ = lg + log2_64(level_);
      settle_count_ = 0;
    } else {
      ++settle_count_;
    }
  } else {
    // Either watch starts a coarse period, which hands over to a fine one at its end.
    const bool coarse_trigger = std::abs(coarse_error) > cfg.agc.level_coarse;
    const bool fine_trigger = coarse_timer_ == 0 && fine_timer_ == 0 && std::abs(fine_error) > cfg.agc.level_window;
    if (coarse_trigger || fine_trigger) {
      coarse_timer_ = 4 << coarse_shift;
      fine_timer_ = 0;
    } else if (coarse_timer_ != 0) {
      --coarse_timer_;
      if (coarse_timer_ == 0) fine_timer_ = 4 << fine_shift;
    } else if (fine_timer_ != 0) {
      --fine_timer_;
    }
  }
  steer_ = GainSteer();
  const bool in_range = std::abs(coarse_error) <= 4 * cfg.agc.level_coarse;
  if (armed_ && coarse_timer_ != 0) {
    steer_.active = in_range && std::abs(coarse_error) > cfg.agc.level_coarse >> 4;
    steer_.up = steer_.active && coarse_error < 0;
  } else if (armed_ && fine_timer_ != 0) {
    steer_.active = in_range && std::abs(fine_error) > cfg.agc.level_window >> 4;
    steer_.up = steer_.active && fine_error < 0;
  }
  // Outside a burst the decisions tell the gain better than the level.
  if (!burst_active) steer_ = GainSteer();

  if (!mode.norm_latch) return false;
  int lr = log2_16(rp_);
  int ln = log2_16(static_cast<uint64_t>(cfg.agc.norm_target));
  next_shift_ = static_cast<int>(std::min<int64_t>(std::max<int64_t>(asr(ln + 240 - lr, 5), 0), 15));
  return true;
}

}  // namespace gdf_tlm
