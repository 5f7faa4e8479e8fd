// Bit-exact model of the monitor's averages, flags and burst detector.
#include "gdf_tlm_mon.h"

#include <algorithm>
#include <cmath>

namespace gdf_tlm {

namespace {

constexpr int kVisible = 9;      // new average visible after its valid
constexpr int kSnrDelay = 4;     // o_snr behind o_mse
constexpr int kEchoDelay = 19;   // echo flag after the new P_in is visible
constexpr int kBurstDelay = 3;   // burst state after the decision
constexpr int kGainShift = 6;    // GAIN_WATCH_SHIFT
constexpr int kGainOne = 4096;   // sign(e) sign(a) = 1
constexpr int kGainOn = 2048;
constexpr int kGainOff = 512;
constexpr int kMseReleaseShift = 5;  // MSE_RELEASE_SHIFT
constexpr int kSilentFastShift = 4;   // SILENT_FAST_SHIFT
constexpr int kSilentRefShift = 10;   // SILENT_REF_SHIFT
constexpr int kSilentRatioShift = 4;  // SILENT_RATIO_SHIFT
constexpr int kOverloadHold = 40;  // OVERLOAD_HOLD
constexpr int64_t kAdcMax = 2047, kAdcMin = -2048;
constexpr uint64_t kMseReset = (uint64_t{1} << 24) - 1;
constexpr int kSnrTab[32] = {0,   34,  67,  100, 131, 161, 191, 220, 248, 276, 302,
                             328, 354, 379, 403, 427, 451, 474, 496, 518, 540, 561,
                             582, 602, 622, 642, 661, 680, 699, 717, 735, 753};
constexpr int kSnrK[5] = {13871, 14120, 14174, 14187, 14190};
constexpr int kSnapWords = 600;
constexpr int kSnapEcWords = 240;
constexpr int kSnapStepBase = 360;  // EC step taps s[0..239], read at canceller addresses 240 up
constexpr int kSnapRamWords = 1024;

// Snapshot word w on the units' read port, and whether the equalizer answers it
int snap_address(int word) {
  if (word >= kSnapStepBase) return word - kSnapStepBase + kSnapEcWords;
  return word < kSnapEcWords ? word : word - kSnapEcWords;
}

bool snap_from_dfe(int word) { return word >= kSnapEcWords && word < kSnapStepBase; }

}  // namespace

uint64_t MonModel::average(uint64_t a, int64_t v, int shift) {
  int64_t difference = v * v - static_cast<int64_t>(a);
  return static_cast<uint64_t>(static_cast<int64_t>(a) + asr(difference, shift));
}

int MonModel::margin_threshold(const Cfg& cfg) {
  const int margin = cfg.mon.margin_mse;
  switch (cfg.common.data_const) {
    case kPam2:
      return std::min(margin * 4, 65535);
    case kPam4:
      return margin;
    case kPam8:
      return margin >> 2;
    case kPam16:
      return margin >> 4;
    default:
      return margin >> 6;
  }
}

int MonModel::entry_threshold(const Cfg& cfg) {
  const int margin = margin_threshold(cfg);
  if (cfg.common.data_const <= kPam4) return margin;
  switch (cfg.mon.entry_guard) {
    case 0:
      return margin;
    case 1:
      return margin - (margin >> 2);
    case 2:
      return margin - (margin >> 2) - (margin >> 3);
    default:
      return (margin >> 1) + (margin >> 4);
  }
}

int MonModel::snr_of(int mse, int constellation) {
  if (mse == 0) return 255;
  int p = 31 - __builtin_clz(static_cast<unsigned>(mse));
  int m = p >= 5 ? (mse >> (p - 5)) & 31 : (mse << (5 - p)) & 31;
  int l = 771 * p + kSnrTab[m];
  int f = kSnrK[constellation] - l;
  return static_cast<int>(asr(f + 32, 6));
}

void MonModel::reset() {
  cycle_ = 0;
  mse_ = mse_seen_ = kMseReset;
  p_in_ = p_res_ = p_err_ = p_in_seen_ = p_res_seen_ = p_err_seen_ = 0;
  mse_due_.clear();
  p_in_due_.clear();
  p_res_due_.clear();
  p_err_due_.clear();
  err_sample_due_.clear();
  clamp_due_.clear();
  snr_due_.clear();
  sat_due_.clear();
  echo_due_.clear();
  below_due_.clear();
  fast_ = ref_ = fast_seen_ = ref_seen_ = 0;
  silence_due_.clear();
  armed_ = false;
  los_level_ = silent_los_ = false;
  silent_count_ = 0;
  overload_ = 0;
  burst_count_due_.clear();
  out_ = MonOut();
  out_.snr = snr_of(0xffff, kPam2);
  history_ = 0;
  below_count_ = 0;
  duration_ = 0;
  burst_release_ = false;
  gain_sign_ = 0;
  rx_after_hold_ = 0;
  read_start_ = -1;
  rdata_ = 0;
  captures_.clear();
  writes_.clear();
}

MonOut MonModel::clock(const MonIn& in, const Mode& mode, const Cfg& cfg) {
  const int64_t c = cycle_++;
  MonOut& out = out_;
  const bool margin_was_ok = out.margin_ok;
  const bool armed_now = armed_;
  const bool silent_now = out.silent;
  const bool hold_reference = armed_now && (out.burst_active || out.los_below);
  out.burst_start = false;
  out.sat_mon = false;

  // SAMPLES OF THIS CYCLE
  if (in.dec_valid) {
    // A released g moves faster than the MSE average would forget it.
    int mse_shift = out.g_release ? std::min(cfg.mon.mse_shift, kMseReleaseShift) : cfg.mon.mse_shift;
    mse_ = average(mse_, in.err, mse_shift);
    mse_due_.push_back({c + kVisible, mse_});
    sat_due_.push_back({c + kVisible, mse_ >= (uint64_t{1} << 24)});
    int window = std::min(cfg.mon.burst_window, kBurstWindowMax);
    if (mode.burst_arm) {
      history_ = (history_ << 1) | (in.err_large ? 1u : 0u);
    } else {
      history_ = 0;
    }
    uint64_t mask = window >= 64 ? ~uint64_t{0} : ((uint64_t{1} << window) - 1);
    int count = mode.burst_arm ? __builtin_popcountll(history_ & mask) : -1;
    burst_count_due_.push_back({c + kBurstDelay - 1, count});

    // Gain watch
    if (mode.phase == kPhase4 && in.dec_data_const) {
      int sign_e = in.err > 0 ? 1 : in.err < 0 ? -1 : 0;
      int product = in.x_cursor < 0 ? -sign_e : sign_e;
      gain_sign_ += static_cast<int>(asr(product * kGainOne - gain_sign_, kGainShift));
      int distance = std::abs(gain_sign_);
      if (distance >= kGainOn) out.gain_watch = true;
      if (distance < kGainOff) out.gain_watch = false;
    } else {
      gain_sign_ = 0;
      out.gain_watch = false;
    }
  }
  if (in.dec_valid) {
    // Canceller error referred to the line, registered for the next cycle
    int k = 12 - in.g_exp - in.norm_shift;
    int64_t v = k >= 0 ? -in.err * (int64_t{1} << k) : asr(-in.err, -k);
    bool hit = false;
    v = sat_signed(v, 16, hit);
    err_sample_due_.push_back({c + 1, v});
    clamp_due_.push_back({c + 1, hit});
  }
  if (!err_sample_due_.empty() && err_sample_due_.front().cycle == c) {
    p_err_ = average(p_err_, err_sample_due_.front().value, cfg.mon.power_shift);
    p_err_due_.push_back({c + kVisible, p_err_});
    err_sample_due_.pop_front();
  }
  if (in.rx_valid) {
    p_in_ = average(p_in_, asr(in.rx_sample, 4), cfg.mon.power_shift);
    p_in_due_.push_back({c + kVisible, p_in_});
    uint64_t threshold = 0;
    for (int i = 0; i < 16; ++i)
      if ((cfg.mon.echo_ratio >> i) & 1) threshold += p_in_ >> (16 - i);
    echo_due_.push_back({c + kVisible + kEchoDelay - 1, threshold});
  }
  if (in.res_valid) {
    p_res_ = average(p_res_, asr(in.residual, 4), cfg.mon.power_shift);
    p_res_due_.push_back({c + kVisible, p_res_});
    below_due_.push_back(c + kVisible);
    const int64_t v = asr(in.residual, 4);
    const uint64_t square = static_cast<uint64_t>(v * v);
    const uint64_t limited = hold_reference ? ref_ : armed_now ? std::min(square, ref_ << 2) : square;
    fast_ = average(fast_, v, kSilentFastShift);
    ref_ = static_cast<uint64_t>(static_cast<int64_t>(ref_) +
                                 asr(static_cast<int64_t>(limited) - static_cast<int64_t>(ref_), kSilentRefShift));
    silence_due_.push_back({c + kVisible, {fast_, ref_}});
  }
  if (in.dec_valid) armed_ = in.dec_data_const;

  // REGISTERS OF THE NEXT CYCLE
  const int64_t next = c + 1;
  if (!mse_due_.empty() && mse_due_.front().cycle == next) {
    mse_seen_ = mse_due_.front().value;
    mse_due_.pop_front();
  }
  if (!sat_due_.empty() && sat_due_.front().cycle == next) {
    out.sat_mon = sat_due_.front().value;
    sat_due_.pop_front();
  }
  if (!clamp_due_.empty() && clamp_due_.front().cycle == next) {
    out.sat_mon = out.sat_mon || clamp_due_.front().value;
    clamp_due_.pop_front();
  }
  if (!p_err_due_.empty() && p_err_due_.front().cycle == next) {
    p_err_seen_ = p_err_due_.front().value;
    p_err_due_.pop_front();
  }
  if (!p_in_due_.empty() && p_in_due_.front().cycle == next) {
    p_in_seen_ = p_in_due_.front().value;
    p_in_due_.pop_front();
  }
  if (!p_res_due_.empty() && p_res_due_.front().cycle == next) {
    p_res_seen_ = p_res_due_.front().value;
    p_res_due_.pop_front();
  }

  if (!silence_due_.empty() && silence_due_.front().cycle == next) {
    fast_seen_ = silence_due_.front().value.first;
    ref_seen_ = silence_due_.front().value.second;
    silence_due_.pop_front();
  }

  // Flags one cycle behind the averages they read
  out.margin_ok = out.mse < margin_threshold(cfg);
  out.margin_entry = out.mse < entry_threshold(cfg);
  if (!below_due_.empty() && below_due_.front() == c) {
    below_due_.pop_front();
    out.silent = out.silent || fast_seen_ < (ref_seen_ >> kSilentRatioShift);
    out.los_below = p_res_seen_ < static_cast<uint64_t>(cfg.mon.los_level) * 16;
    below_count_ = out.los_below ? std::min(below_count_ + 1, 65535) : 0;
    los_level_ = out.los_below && below_count_ >= cfg.mon.los_time;
    if (silent_now) {
      silent_count_ = std::min(silent_count_ + 1, silent_los_time_);
      silent_los_ = silent_count_ >= silent_los_time_;
    }
  }
  if (!echo_due_.empty() && echo_due_.front().cycle == c) {
    out.echo_conv = (mode.ec_err_dfe ? p_err_seen_ : p_res_seen_) < echo_due_.front().value;
    echo_due_.pop_front();
  }
  snr_due_.push_back({c + kSnrDelay, snr_of(out.mse, mode.phase == kPhase4 ? std::min(cfg.common.data_const, 4) : kPam2)});
  if (snr_due_.front().cycle == next) {
    out.snr = snr_due_.front().value;
    snr_due_.pop_front();
  }

  // Burst state from the count of the decision two cycles back
  if (!burst_count_due_.empty() && burst_count_due_.front().cycle == c) {
    int count = burst_count_due_.front().value;
    burst_count_due_.pop_front();
    if (count < 0) {
      out.burst_active = false;
      burst_release_ = false;
      duration_ = 0;
    } else if (!out.burst_active) {
      if (cfg.mon.burst_count > 0 && count >= cfg.mon.burst_count) {
        out.burst_active = true;
        out.burst_start = true;
        duration_ = 0;
      } else if (margin_was_ok) {
        burst_release_ = false;
      }
    } else if (count == 0) {
      out.burst_active = false;
      if (margin_was_ok) burst_release_ = false;
    } else {
      const bool allowed = mode.phase != kPhase4 || cfg.common.data_const <= kPam4;
      if (duration_ >= (cfg.mon.burst_limit >> 3) && allowed) burst_release_ = true;
      duration_ = std::min(duration_ + 1, (1 << 20) - 1);
    }
  }
  out.g_release = burst_release_ || out.gain_watch;
  out.burst_limit = out.burst_active && duration_ >= cfg.mon.burst_limit;

  // SNAPSHOT, from the values visible in this cycle to those of the next
  const bool busy_now = out.snap_busy;
  const bool hold_now = out.snap_hold;
  out.snap_done = false;
  out.snap_rdata = rdata_;
  rdata_ = busy_now ? 0u : ram_[in.snap_raddr & (kSnapRamWords - 1)];
  if (!captures_.empty() && captures_.front().cycle == c) {
    int word = captures_.front().value;
    captures_.pop_front();
    writes_.push_back({c + 1, {word, snap_from_dfe(word) ? in.dfe_snap_data : in.ec_snap_data}});
  }
  if (!writes_.empty() && writes_.front().cycle == c) {
    int word = writes_.front().value.first;
    ram_[word] = writes_.front().value.second;
    known_[word] = true;
    writes_.pop_front();
    if (word == kSnapWords - 1) {
      out.snap_busy = out.snap_hold = false;
      out.snap_done = true;
      read_start_ = -1;
    }
  }
  out.snap_rd = false;
  if (read_start_ >= 0 && c + 1 >= read_start_ && c + 1 < read_start_ + kSnapWords) {
    int word = static_cast<int>(c + 1 - read_start_);
    out.snap_rd = true;
    out.snap_addr = snap_address(word);
    captures_.push_back({c + 1 + kSnapReadLatency, word});
  }
  if (hold_now && read_start_ < 0 && in.rx_valid && ++rx_after_hold_ == 2) {
    read_start_ = c + 1;
    out.snap_rd = true;
    out.snap_addr = 0;
    captures_.push_back({c + 1 + kSnapReadLatency, 0});
  }
  if (busy_now && !hold_now && in.dec_valid) {
    out.snap_hold = true;
    out.snap_idx = in.dec_idx & 0xff;
    rx_after_hold_ = 0;
  }
  if (in.snap_req && !busy_now) out.snap_busy = true;

  out.mse = static_cast<int>(std::min<uint64_t>(mse_seen_ >> 8, 65535));
  out.input_power = static_cast<int>(p_in_seen_ >> 16);
  out.resid_power = static_cast<int>(p_res_seen_ >> 16);
  out.silent = out.silent && armed_now;
  if (!silent_now) {
    silent_count_ = 0;
    silent_los_ = false;
  }
  out.los = los_level_ || silent_los_;

  // ADC OVERLOAD
  if (in.adc_valid && (in.adc_data == kAdcMax || in.adc_data == kAdcMin))
    overload_ = kOverloadHold;
  else if (in.dec_valid && overload_ > 0)
    --overload_;
  out.overload = overload_ != 0;

  out.suspect = out.los_below || out.burst_active || !out.margin_ok || out.silent || out.overload;
  return out;
}

}  // namespace gdf_tlm
