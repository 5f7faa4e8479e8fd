// Bit-exact models of the timing error detector and the timing loop.
#include "gdf_tlm_timing.h"

#include <algorithm>

namespace gdf_tlm {

// TIMING ERROR DETECTOR
void TedModel::reset() {
  prev_x_ = prev_z_ = 0;
  prev_a_ = 0;
  beta_ = 0;
  was_eq_ = false;
  settled_ = false;
}

TedOut TedModel::decision(int level, int64_t x, int64_t z, int64_t cm1, int beta_index,
                          const Mode& mode, const Cfg& cfg) {
  TedOut out;
  bool hit = false;
  if (mode.ted_sel == kTedEq) {
    int64_t b = beta_;
    if (!was_eq_) b = sat_signed(-cm1, 16, hit);
    int64_t q = cm1 + b;
    int64_t r = cfg.ted.eq_negate ? -q : q;
    out.te = sat_signed(asr(r, cfg.ted.eq_shift), 16, hit);

    // Ramp toward the table entry
    int64_t target = static_cast<int16_t>(cfg.ted.beta_table[beta_index & 15] & 0xffff);
    int64_t d = target - b;
    int64_t slew = cfg.ted.beta_slew;
    if (slew == 0 || (d <= slew && d >= -slew)) {
      beta_ = target;
    } else {
      beta_ = d > 0 ? b + slew : b - slew;
    }
    settled_ = beta_ == target;
    was_eq_ = true;
  } else {
    int64_t y = mode.ted_sel == kTedMmZ ? z : x;
    int64_t prev_y = mode.ted_sel == kTedMmZ ? prev_z_ : prev_x_;
    int64_t p = prev_y * level - y * prev_a_;
    int64_t r = cfg.ted.mm_negate ? -p : p;
    out.te = sat_signed(asr(r, cfg.ted.mm_shift), 16, hit);
    was_eq_ = false;
    settled_ = false;
  }
  prev_x_ = x;
  prev_z_ = z;
  prev_a_ = level;
  out.sat = hit;
  out.beta_eff = beta_;
  out.beta_settled = settled_;
  return out;
}

// TIMING LOOP
namespace {

int64_t sign_extend_22(int64_t value) {
  value &= (int64_t{1} << 22) - 1;
  return value >= (int64_t{1} << 21) ? value - (int64_t{1} << 22) : value;
}

}  // namespace

void TloopModel::reset() {
  cycle_ = 0;
  integrator_ = 0;
  phase_ = 0;
  count_ = 0;
  realign_ref_ = 0;
  req_ = false;
  dir_ = false;
  realign_dir_ = false;
  rx_since_ = false;
  updates_since_ = 0;
  dither_count_ = 0;
  dither_wait_ = 0xffff;
  compares_.clear();
  sat_pulses_.clear();
}

TloopOut TloopModel::clock(const TloopIn& in, const Mode& mode, const Cfg& cfg) {
  TloopOut out;
  const int64_t c = cycle_;
  const bool req_now = req_;
  const bool full_duplex = mode.master && (mode.phase == kPhase3a || mode.phase == kPhase3b ||
                                           mode.phase == kPhase4);

  // DITHER, on the state at the start of the cycle
  const bool dither = mode.tloop_dither != 0;
  const int dither_steps = cfg.tloop.dither_steps + (cfg.tloop.dither_steps & 1);
  const bool dither_raise = dither && dither_count_ < dither_steps &&
                            dither_wait_ >= cfg.tloop.dither_interval && !req_now && rx_since_;
  out.dither_done = dither && dither_count_ >= dither_steps && !req_now &&
                    dither_wait_ >= cfg.tloop.dither_interval;
  if (dither_raise) {
    const bool up = (dither_count_ & 1) == 0;
    req_ = true;
    dir_ = up;
    rx_since_ = false;
    updates_since_ = 0;
    phase_ = (phase_ + (up ? uint64_t{1} << 25 : (uint64_t{1} << 41) - (uint64_t{1} << 25))) &
             ((uint64_t{1} << 41) - 1);
    ++dither_count_;
  }

  // COMPARE, with A as it stood before this cycle's ack
  bool raised = dither_raise;
  if (!compares_.empty() && compares_.front() == c) {
    compares_.pop_front();
    int64_t dead_band = full_duplex ? cfg.tloop.dead_band : 0;
    int steps = static_cast<int>(((phase_ >> 25) - static_cast<uint64_t>(count_)) & 0xffff);
    int64_t e = sign_extend_22((static_cast<int64_t>(steps) << 6) | static_cast<int64_t>((phase_ >> 19) & 63));
    int ask = e >= 64 + dead_band ? 1 : (e < -dead_band ? -1 : 0);
    bool interval_ok = !full_duplex || updates_since_ >= 128 * cfg.tloop.min_step_interval;
    if (ask != 0 && !req_now && rx_since_ && interval_ok && !dither) {
      raised = true;
      req_ = true;
      dir_ = ask > 0;
      rx_since_ = false;
      updates_since_ = 0;
    }
  }
  if (in.rx_valid && !raised) rx_since_ = true;

  // ACK
  if (!dither) {
    dither_count_ = 0;
    dither_wait_ = 0xffff;
  } else if (in.phase_ack && req_now) {
    dither_wait_ = 0;
  } else if (in.rx_valid) {
    dither_wait_ = std::min(dither_wait_ + 1, 0xffff);
  }
  if (in.phase_ack && req_now) {
    count_ = (count_ + (dir_ ? 1 : -1)) & 0xffff;
    req_ = false;
    out.step_done = true;
    int diff = static_cast<int16_t>((count_ - realign_ref_) & 0xffff);
    // R moves at every UI, and only a master pulses for it.
    if (diff >= 128 || diff <= -128) {
      realign_ref_ = (realign_ref_ + (diff > 0 ? 128 : -128)) & 0xffff;
      if (mode.master) {
        out.realign = true;
        realign_dir_ = diff > 0;
      }
    }
  }
  if (mode.phase == kPhaseQuiet) realign_ref_ = count_;

  // UPDATE
  if (in.te_valid && mode.tloop_enable && !dither) {
    const int gear = mode.tloop_gear;
    int64_t scaled = in.te * 65536;
    int64_t p = asr(scaled, cfg.tloop.kp_shift[gear]);
    int64_t i = asr(scaled, cfg.tloop.ki_shift[gear]);
    bool sat_out = false, sat_int = false;
    int64_t v = mode.tloop_flywheel ? asr(integrator_, 8)
                                    : sat_signed(p + asr(integrator_, 8), 32, sat_out);
    bool hold = in.freeze || mode.tloop_int_freeze || mode.tloop_flywheel;
    if (!hold) {
      // The integrator stops at +-freq_limit, in 2^-24 UI a symbol.
      const int64_t bound = static_cast<int64_t>(cfg.tloop.freq_limit) << 16;
      const int64_t sum = integrator_ + i;
      sat_int = sum > bound || sum < -bound;
      integrator_ = std::max(-bound, std::min(bound, sum));
    }
    phase_ = (phase_ + static_cast<uint64_t>(v)) & ((uint64_t{1} << 41) - 1);
    updates_since_ = std::min(updates_since_ + 1, 32767);
    compares_.push_back(c + 4);
    if (sat_out || sat_int) sat_pulses_.push_back({c + 2, (sat_int ? 1 : 0) | (sat_out ? 2 : 0)});
  }

  // OUTPUTS OF THE NEXT CYCLE
  if (!sat_pulses_.empty() && sat_pulses_.front().first == c + 1) {
    out.sat_int = sat_pulses_.front().second & 1;
    out.sat_out = (sat_pulses_.front().second & 2) != 0;
    sat_pulses_.pop_front();
  }
  out.phase_req = req_;
  out.phase_dir = dir_;
  out.realign_dir = realign_dir_;
  out.phase_count = static_cast<int16_t>(count_);
  out.freq = asr(integrator_, 8);
  ++cycle_;
  return out;
}

}  // namespace gdf_tlm
