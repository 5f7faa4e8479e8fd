// Bit-exact model of the echo canceller.
#include "gdf_tlm_ec.h"

#include <algorithm>
#include <cstdlib>

namespace gdf_tlm {

namespace {

// Leakage rounds toward zero, so that it pulls coefficients of both signs alike.
int64_t toward_zero(int64_t value, int shift) {
  if (shift >= 63) return 0;
  return value < 0 ? -((-value) >> shift) : value >> shift;
}

}  // namespace

constexpr int kCoefBits = 36;
constexpr int kLineBits = 20;

void EcModel::reset() {
  history_.clear();
  coef_.fill(0);
  step_.fill(0);
  records_.clear();
  dfe_errors_.clear();
  passes_ = 0;
  paired_ = false;
  pairing_ = 0;
  pairing_pass_ = 0;
  offset_ = 0;
  realign_ = 0;
  pending_ = false;
  leak_count_ = 0;
  step_leak_count_ = 0;
  settle_ = 0;
  settle_count_ = 0;
  boost_ = 0;
  steps_due_.clear();
  step_passes_.fill(0);
  held_steps_ = 0;
  window_ = 0;
  window_dir_ = 0;
  hold_ = 0;
  hold_gear_ = 0;
  hold_dfe_ = false;
  learned_ = false;
  read_ahead_ = false;
}

void EcModel::transmit(int level) { history_.push_back(level); }

int EcModel::level(int64_t t, int64_t t0) {
  if (t < 0) return 0;
  if (t > t0) {
    // The newest tap may pair one symbol ahead, and that symbol reads as silent.
    if (t > t0 + 1) read_ahead_ = true;
    return 0;
  }
  return history_[t];
}

void EcModel::realign(bool later) {
  pending_ = true;
  pending_later_ = later;
}

void EcModel::step_done(int64_t cycle, const Mode& mode, const CfgEc& cfg, bool later) {
  if (mode.master) boost_ = cfg.step_boost_count;
  steps_due_.push_back({cycle + kEcStepRxDelay, later ? 1 : -1});
}

int64_t EcModel::coef(int tap) const { return asr(coef_[tap], kEcCoefLow); }

uint32_t EcModel::snap_word(int address) const {
  if (address < kEcTaps) return static_cast<uint32_t>(static_cast<int32_t>(coef(address)));
  if (address < 2 * kEcTaps)
    return static_cast<uint32_t>(static_cast<int32_t>(asr(step_[address - kEcTaps], kEcSnapStepLow)));
  return 0;
}

void EcModel::clip(int64_t v, int64_t bound, int64_t& error, bool& clipped) {
  clipped = v > bound || v < -bound;
  error = std::min(std::max(v, -bound), bound);
}

void EcModel::dfe_error(int64_t cycle, int idx, int64_t e, bool large, int g_exp, int norm_shift,
                        const CfgEc& cfg, bool freeze) {
  // SCALE BACK TO THE RESIDUAL
  int64_t d = -e;
  int h = 16 - g_exp - norm_shift;
  int64_t v = h >= 0 ? d * (int64_t{1} << h) : asr(d, -h);

  DfeError entry;
  entry.cycle = cycle;
  entry.after_pass = passes_;
  entry.large = large;
  entry.frozen = freeze;
  clip(v, cfg.err_clip, entry.error, entry.clipped);
  dfe_errors_[idx & 0xff] = entry;
}

void EcModel::residual_out(uint64_t pass, bool freeze) {
  constexpr int64_t kErrorRange = 65535;
  if (pass >= records_.size()) return;
  PassRecord& record = records_[pass];
  clip(record.residual, kErrorRange, record.own_error, record.own_clipped);
  record.own_frozen = freeze;
  record.own_ready = true;
}

EcPass EcModel::receive(int64_t cycle, int64_t sample, const Mode& mode, const CfgEc& cfg,
                        bool freeze, bool snap_hold) {
  EcPass out;
  const uint64_t k = passes_;
  PassRecord record;

  const int64_t newest = static_cast<int64_t>(history_.size()) - 1;

  // BOOST
  out.boosted = boost_ != 0;
  if (boost_ != 0) --boost_;

  // MASTER STEPS
  // A step belongs to the first symbol sampled after it and is compensated two passes later.
  int first_new = 0;
  for (auto due = steps_due_.begin(); due != steps_due_.end();) {
    if (due->cycle <= cycle) {
      first_new += due->dir;
      due = steps_due_.erase(due);
    } else {
      ++due;
    }
  }
  int steps = step_passes_[kEcStepPassDelay - 1] + held_steps_;
  for (int i = kEcStepPassDelay - 1; i > 0; --i) step_passes_[i] = step_passes_[i - 1];
  step_passes_[0] = std::min(std::max(first_new, -kEcHeldSteps), kEcHeldSteps);

  // KIND, PAIRING AND REALIGN
  out.clear = mode.phase == kPhaseQuiet || (!paired_ && history_.empty());
  if (out.clear) {
    coef_.fill(0);
    step_.fill(0);
    paired_ = false;
    realign_ = 0;
    leak_count_ = 0;
    step_leak_count_ = 0;
    settle_ = 0;
    settle_count_ = 0;
    step_passes_.fill(0);
    steps = 0;
    held_steps_ = 0;
    window_ = 0;
    hold_ = 0;
    learned_ = false;
    pending_ = false;
  } else if (!paired_) {
    offset_ = newest - kEcPairMargin - static_cast<int64_t>(k);
    paired_ = true;
    ++pairing_;
    pairing_pass_ = k;
    pending_ = false;
  } else if (pending_) {
    int d = pending_later_ ? 1 : -1;
    pending_ = false;
    if (realign_ + d >= -kEcRealignRange && realign_ + d <= kEcRealignRange) {
      realign_ += d;
      offset_ += d;
      if (d > 0) {
        for (int j = kEcTaps - 1; j > 0; --j) {
          coef_[j] = coef_[j - 1];
          step_[j] = step_[j - 1];
        }
        coef_[0] = 0;
        step_[0] = 0;
      } else {
        for (int j = 0; j < kEcTaps - 1; ++j) {
          coef_[j] = coef_[j + 1];
          step_[j] = step_[j + 1];
        }
        coef_[kEcTaps - 1] = 0;
        step_[kEcTaps - 1] = 0;
      }
    } else {
      out.overrun = true;
    }
  }

  // COMPENSATION AND LEARNING WINDOW
  // The snapshot hold defers the compensation, since no coefficient may change under it.
  steps = std::min(std::max(steps, -kEcHeldSteps), kEcHeldSteps);
  held_steps_ = 0;
  if (!out.clear && mode.ec_step_en && snap_hold) {
    held_steps_ = steps;
  } else if (!out.clear && mode.ec_step_en && steps != 0) {
    // A window opens only once the canceller has settled at its gear and error source, so that
    // it does not learn the canceller's own convergence.
    out.compensation = steps;
    window_ = hold_ >= (cfg.step_learn_hold << kEcLearnHoldUnit) ? cfg.step_learn_window : 0;
    window_dir_ = steps > 0 ? 1 : -1;
  }
  record.learn = window_ != 0;
  record.learn_dir = window_dir_;
  if (window_ != 0) --window_;

  // Until the step taps have learned, a step restarts the settling, because the canceller must
  // follow it alone.
  const bool restart = out.compensation != 0 && !learned_;
  if (restart) {
    settle_ = 0;
    settle_count_ = 0;
  }

  // UPDATE
  out.adapting = !out.clear && mode.ec_enable && mode.ec_adapt && !freeze && !snap_hold;
  if (out.clear || mode.ec_gear != hold_gear_ || (mode.ec_err_dfe != 0) != hold_dfe_) {
    hold_ = 0;
  } else if (out.adapting && hold_ < kEcHoldMax) {
    ++hold_;
  }
  hold_gear_ = mode.ec_gear;
  hold_dfe_ = mode.ec_err_dfe != 0;
  bool step_leak = false;
  if (out.adapting) {
    // A zero interval holds each leak counter where it is.
    if (cfg.leak_interval != 0) {
      if (leak_count_ >= cfg.leak_interval - 1) {
        out.leak = true;
        leak_count_ = 0;
      } else {
        ++leak_count_;
      }
    }
    if (cfg.step_leak_interval != 0) {
      if (step_leak_count_ >= cfg.step_leak_interval - 1) {
        step_leak = true;
        step_leak_count_ = 0;
      } else {
        ++step_leak_count_;
      }
    }

    const int delay = mode.ec_err_dfe ? kEcDfeErrDelay : kEcOwnErrDelay;
    bool have = false;
    int64_t error = 0;
    bool clipped = false;
    uint64_t m = k - delay;
    if (k >= static_cast<uint64_t>(delay) && m >= pairing_pass_ && records_[m].paired &&
        records_[m].pairing == pairing_ && records_[m].enable) {
      if (!mode.ec_err_dfe) {
        have = records_[m].own_ready && !records_[m].own_frozen;
        error = records_[m].own_error;
        clipped = records_[m].own_clipped;
      } else {
        auto found = dfe_errors_.find(static_cast<int>(m & 0xff));
        if (found != dfe_errors_.end() && found->second.after_pass > m &&
            found->second.cycle <= cycle - 2) {
          have = !(found->second.large && mode.burst_arm) && !found->second.frozen;
          error = found->second.error;
          clipped = found->second.clipped;
        }
      }
    }

    // Settling adds to the gear 3 shift on the DFE error in data mode, and any other adapting
    // pass that is not boosted starts it again.
    int gear = mode.ec_gear;
    if (out.boosted) gear = std::min(gear, cfg.step_boost_gear);
    int mu = cfg.mu_shift[gear];
    out.settle = 0;
    if (!out.boosted && !restart) {
      if (mode.ec_err_dfe && mode.ec_gear == 3 && mode.phase == kPhase4) {
        out.settle = settle_;
        mu += settle_;
        if (settle_ < cfg.settle_max && ++settle_count_ >= (int64_t{cfg.settle_time} << (8 + settle_))) {
          ++settle_;
          settle_count_ = 0;
        }
      } else {
        settle_ = 0;
        settle_count_ = 0;
      }
    }
    // The step is exact in the coefficient's low bits up to a shift of kEcCoefLow and rounds half
    // up above it.
    int64_t step = 0;
    if (mu <= kEcCoefLow) {
      step = error * (int64_t{1} << (kEcCoefLow - mu));
    } else if (mu - kEcCoefLow < 17) {
      step = asr(error + (int64_t{1} << (mu - kEcCoefLow - 1)), mu - kEcCoefLow);
    }
    out.updated = have;
    out.sat_err_clip = have && clipped;

    // Step taps learn the increments of updates whose error falls in a window, in the
    // coefficient's LSB, rounded half away from zero by the learning shift.
    const int learn_dir = have && mode.ec_step_en && records_[m].learn ? records_[m].learn_dir : 0;
    out.learned = learn_dir != 0;
    int64_t learn_step = 0;
    const int down = cfg.step_learn_shift - (kEcStepFrac - kEcCoefLow);
    if (down <= 0) {
      learn_step = step * (int64_t{1} << -down);
    } else if (down < 17 + kEcCoefLow) {
      int64_t magnitude = (std::abs(step) + (int64_t{1} << (down - 1))) >> down;
      learn_step = step < 0 ? -magnitude : magnitude;
    }

    for (int j = 0; j < kEcTaps; ++j) {
      int64_t c = coef_[j];
      int64_t s = step_[j];
      int64_t leak = out.leak ? toward_zero(c, cfg.leak_shift) : 0;
      int64_t s_leak = step_leak ? toward_zero(s, cfg.step_leak_shift) : 0;
      int64_t update = 0;
      int64_t learn = 0;
      if (have) {
        const PassRecord& past = records_[m];
        int shifted = ((j - realign_ + past.realign) % kEcTaps + kEcTaps) % kEcTaps;
        int64_t t = static_cast<int64_t>(m) + past.offset - shifted;
        int a = sign(level(t, past.newest));
        update = a * step;
        learn = j < kEcLearnTaps ? a * learn_dir * learn_step : 0;
      }
      int64_t moved = out.compensation * s;
      bool hit = false;
      coef_[j] = sat_signed(c - leak + update + moved, kCoefBits, hit);
      out.sat_coef = out.sat_coef || hit;
      hit = false;
      step_[j] = sat_signed(s - s_leak + learn, kEcStepBits, hit);
      out.sat_step = out.sat_step || hit;
    }
  } else if (out.compensation != 0) {
    for (int j = 0; j < kEcTaps; ++j) {
      int64_t moved = out.compensation * step_[j];
      bool hit = false;
      coef_[j] = sat_signed(coef_[j] + moved, kCoefBits, hit);
      out.sat_coef = out.sat_coef || hit;
    }
  }

  // ESTIMATE AND RESIDUAL
  int64_t sum = 128;
  if (paired_) {
    for (int j = 0; j < kEcTaps; ++j) {
      const int64_t product_coef = asr(coef_[j] + (int64_t{1} << (kEcCoefLow - 1)), kEcCoefLow);
      sum += product_coef * level(static_cast<int64_t>(k) + offset_ - j, newest);
    }
  }
  out.estimate = asr(sum, 8);
  if (mode.ec_enable) {
    out.residual = sat_signed(sample - out.estimate, kLineBits, out.sat_resid);
  } else {
    out.residual = sample;
  }
  out.realign_count = realign_;
  if (out.learned) learned_ = true;

  record.paired = paired_;
  record.pairing = pairing_;
  record.offset = offset_;
  record.realign = realign_;
  record.newest = newest;
  record.enable = mode.ec_enable;
  record.residual = out.residual;
  records_.push_back(record);
  ++passes_;
  return out;
}

}  // namespace gdf_tlm
