// Bit-exact model of the decision feedback equalizer.
#include "gdf_tlm_dfe.h"

#include <algorithm>

namespace gdf_tlm {
namespace {

constexpr int64_t kCoefLow = -(int64_t{1} << 23);
constexpr int64_t kCoefHigh = (int64_t{1} << 23) - 1;
constexpr int64_t kGainHigh = (int64_t{1} << 24) - 1;
constexpr int64_t kFbfLow = -(int64_t{1} << 27);
constexpr int64_t kFbfHigh = (int64_t{1} << 27) - 1;

// An LMS step rounded half away from zero, so that -v steps exactly as far as v
int64_t round_step(int64_t value, int shift) {
  if (shift == 0) return value;
  const int64_t magnitude = ((value < 0 ? -value : value) + (int64_t{1} << (shift - 1))) >> shift;
  return value < 0 ? -magnitude : magnitude;
}

// Leakage truncated toward zero, so that a tap decays alike at either sign
int64_t leak_of(int64_t value, int shift) {
  const int64_t magnitude = (value < 0 ? -value : value) >> shift;
  return value < 0 ? -magnitude : magnitude;
}

}  // namespace

int64_t DfeModel::bound(int64_t value, int64_t low, int64_t high, bool& hit) {
  bool acted = false;
  const int64_t out = clamp(value, low, high, acted);
  if (acted) ++clamp_hits_;
  hit = hit || (acted && !unbounded_);
  return unbounded_ ? value : out;
}

int64_t DfeModel::bound_signed(int64_t value, int bits, bool& hit) {
  const int64_t limit = int64_t{1} << (bits - 1);
  return bound(value, -limit, limit - 1, hit);
}

void DfeModel::reset(int g_init) {
  c_.fill(0);
  b_.fill(0);
  g_ = int64_t{g_init} << 8;
  window_.assign(kFfeTaps, 0);
  idx_window_.assign(kFfeTaps, 0);
  decisions_.assign(kFbfTaps + 1, 0);
  pulses_.clear();
  residuals_ = 0;
  prev_decided_ = false;
  prev_err_ = 0;
  prev_large_ = false;
  prev_outside_ = false;
  prev_u_ = 0;
  leak_count_ = 0;
  settle_shift_ = 0;
  settle_count_ = 0;
  armed_ = false;
  arm_idx_ = 0;
  data_flag_ = false;
  forced_ = false;
  clamp_hits_ = 0;
  pending_ = false;
  decision_ = DfeDecision();
  switch_const_ = kPam2;
}

void DfeModel::slice_switch(int64_t cycle, int idx, int data_const) {
  pulses_.push_back({cycle, idx & 0xff, data_const});
}

uint32_t DfeModel::snap_word(int address) const {
  if (address >= 0 && address < kFfeTaps - 1)
    return static_cast<uint32_t>(static_cast<int32_t>(c_visible(kFfeTaps - 1 - address)));
  if (address >= kFfeTaps - 1 && address < kFfeTaps - 1 + kFbfTaps)
    return static_cast<uint32_t>(static_cast<int32_t>(b_visible(address - (kFfeTaps - 1) + 1)));
  if (address == kFfeTaps - 1 + kFbfTaps) return static_cast<uint32_t>(g_visible());
  return 0;
}

DfeDecision DfeModel::take() {
  if (pending_) slice();
  return decision_;
}

DfeModel::Start DfeModel::residual(int64_t cycle, int64_t r, int idx, int norm_shift,
                                   const Mode& mode, const Cfg& cfg, bool freeze, bool snap_hold,
                                   bool g_release, int g_steer) {
  if (pending_) slice();
  DfeDecision out;
  Start start;

  // NORMALIZE
  int64_t x = bound_signed(asr(r * (int64_t{1} << norm_shift) + 8, 4), 16, out.sat_x);
  window_.pop_front();
  window_.push_back(x);
  idx_window_.pop_front();
  idx_window_.push_back(idx & 0xff);
  ++residuals_;
  const bool decide = residuals_ >= kFfeTaps;

  // LEAK COUNTER
  const bool quiet = mode.phase == kPhaseQuiet;
  const int interval = cfg.dfe.leak_interval;
  if (quiet) {
    leak_count_ = 0;
  } else if (interval != 0 && leak_count_ + 1 >= interval) {
    out.leak = true;
    leak_count_ = 0;
  } else {
    leak_count_ = interval == 0 ? 0 : leak_count_ + 1;
  }

  // UPDATE OR CLEAR
  if (quiet) {
    c_.fill(0);
    b_.fill(0);
    g_ = int64_t{cfg.dfe.g_init} << 8;
    settle_shift_ = 0;
    settle_count_ = 0;
  } else {
    const bool allowed =
        prev_decided_ && !freeze && !snap_hold && !(mode.burst_arm && prev_large_);

    // SETTLING
    const bool settling = allowed && mode.phase == kPhase4 && mode.dfe_gear == 3;
    const int settle = settling ? settle_shift_ : 0;
    if (settling) {
      if (settle_shift_ < cfg.dfe.settle_max &&
          ++settle_count_ >= (cfg.dfe.settle_time << (kDfeSettleUnit + settle_shift_))) {
        ++settle_shift_;
        settle_count_ = 0;
      }
    } else if (allowed) {
      settle_shift_ = 0;
      settle_count_ = 0;
    }
    out.settle_shift = settle;

    // The FFE and FBF hold while g is steered, so they do not follow decisions taken at a wrong gain.
    out.ffe_update = allowed && g_steer == 0 && mode.ffe_adapt;
    out.fbf_update = allowed && g_steer == 0 && mode.fbf_adapt;
    // Gear 2 acquires g by the release's relative step, with g held at or above half its start.
    // It is enabled only as a release is, so a clipped impulse sample beyond the grid moves no g.
    const bool acquire = mode.dfe_gear == 2 && !g_release && g_steer == 0;
    const bool relative = g_release || acquire;
    const bool released = prev_decided_ && !snap_hold && relative && !prev_outside_;
    const bool steered = prev_decided_ && !snap_hold && g_steer != 0;
    out.g_update = ((allowed && !acquire) || released || steered) && mode.g_adapt;
    const int s = sign(prev_err_);
    const int gear = mode.dfe_gear;
    const int leak_shift = cfg.dfe.leak_shift;

    if (out.ffe_update) {
      for (int i = 1; i < kFfeTaps; ++i) {
        // c[-1] keeps the gear's step, because the timing loop reads it
        const int mu = i == 1 ? cfg.dfe.ffe_mu_shift[gear] : std::min(cfg.dfe.ffe_mu_shift[gear] + settle, 31);
        int64_t step = round_step(window_[i - 1], mu);  // x[n - 1 + i]
        int64_t leak = out.leak ? leak_of(c_[i], leak_shift) : 0;
        bool hit = false;
        c_[i] = bound(c_[i] + s * step - leak, kCoefLow, kCoefHigh, hit);
        out.sat_ffe = out.sat_ffe || hit;
      }
    }
    if (out.g_update) {
      const int64_t relative_step = prev_u_ < 0 ? -(g_ >> kGainRelativeShift) : g_ >> kGainRelativeShift;
      int64_t step = round_step(prev_u_, cfg.dfe.g_mu_shift[gear]);
      int direction = s;
      if (g_steer != 0) {
        step = g_ >> kGainRelativeShift;
        direction = g_steer;
      } else if (relative) {
        step = relative_step;
      } else if (gear == 3) {
        // Gear 3 scales the released step down, so g returns from a steer or release at any input scale
        step = round_step(relative_step, cfg.dfe.g_mu_shift[gear]);
      }
      int64_t leak = out.leak ? leak_of(g_, leak_shift) : 0;
      g_ = bound(g_ + direction * step - leak, 0, kGainHigh, out.sat_g);
      if (acquire) g_ = std::max(g_, int64_t{cfg.dfe.g_init} << kGainFloorShift);
    }
    if (out.fbf_update) {
      const int mu = std::min(cfg.dfe.fbf_mu_shift[gear] + settle, 31);
      for (int j = 1; j <= kFbfTaps; ++j) {
        int64_t step = round_step(int64_t{decisions_[j]} * (int64_t{1} << kFbfStepShift), mu);  // a[n - 1 - j]
        int64_t leak = out.leak ? leak_of(b_[j], leak_shift) : 0;
        bool hit = false;
        b_[j] = bound(b_[j] - s * step - leak, kFbfLow, kFbfHigh, hit);
        out.sat_fbf = out.sat_fbf || hit;
      }
    }
  }

  start.sat_x = out.sat_x;
  if (!decide) {
    prev_decided_ = false;
    return start;
  }

  // FFE AND GAIN
  int64_t acc = window_[0] * (int64_t{1} << 14) + (int64_t{1} << 13);
  for (int i = 1; i < kFfeTaps; ++i) acc += c_visible(i) * window_[i];
  int64_t u = bound_signed(asr(acc, 14), 16, out.sat_u);
  int64_t gain = g_visible();
  int64_t gu = asr(gain * u + 2048, 12);

  // FBF, newest decision last, rounded into z LSB
  int64_t feedback = int64_t{1} << (kFbfFrac - 1);
  for (int j = 1; j <= kFbfTaps; ++j) feedback += b_visible(j) * decisions_[j - 1];
  feedback = asr(feedback, kFbfFrac);
  int64_t z = bound_signed(gu - feedback, 16, out.sat_z);

  out.valid = true;
  out.idx = idx_window_[0];
  out.z = z;
  out.x_cursor = window_[0];
  out.cm1 = c_visible(1);
  out.g = gain;
  out.g_exp = 0;
  for (int bit = 15; bit >= 0; --bit) {
    if ((gain >> bit) & 1) {
      out.g_exp = bit;
      break;
    }
  }
  out.u = u;
  prev_u_ = u;

  decision_ = out;
  decision_cycle_ = cycle + kDfeDecLatency;
  pending_phase_ok_ = mode.phase == kPhase3b || mode.phase == kPhase4;
  pending_err_large_ = cfg.dfe.err_large;
  pending_ = true;
  start.decides = true;
  return start;
}

void DfeModel::slice() {
  DfeDecision& out = decision_;
  pending_ = false;

  // SLICER SWITCH
  while (!pulses_.empty() && pulses_.front().cycle <= decision_cycle_ - 2) {
    armed_ = true;
    arm_idx_ = pulses_.front().idx;
    switch_const_ = pulses_.front().data_const;
    pulses_.pop_front();
  }
  if (!pending_phase_ok_) {
    armed_ = false;
    data_flag_ = false;
  } else if (armed_ && ((out.idx - arm_idx_) & 0xff) < 128) {
    data_flag_ = true;
    armed_ = false;
  }

  // SLICER
  int constellation = data_flag_ ? std::min(switch_const_, static_cast<int>(kPam32)) : kPam2;
  const int size = 2 << constellation;
  const int h = 14 - constellation;
  int64_t q = asr(out.z, h);
  const bool outside = q < -size / 2 || q > size / 2 - 1;
  if (q < -size / 2) q = -size / 2;
  if (q > size / 2 - 1) q = size / 2 - 1;
  int level = static_cast<int>((2 * q + 1) * (int64_t{1} << (h - 10)));
  out.slicer_level = level;
  if (forced_) {
    level = forced_level_;
    forced_ = false;
  }
  int64_t e = bound_signed(int64_t{level} * 512 - out.z, 16, out.sat_err);
  int64_t magnitude = e < 0 ? -e : e;

  out.level = level;
  out.data_const = data_flag_;
  out.constellation = constellation;
  out.err = e;
  out.err_large = magnitude > (pending_err_large_ >> constellation);

  decisions_.pop_back();
  decisions_.push_front(level);
  prev_decided_ = true;
  prev_err_ = e;
  prev_large_ = out.err_large;
  prev_outside_ = outside;
}

}  // namespace gdf_tlm
