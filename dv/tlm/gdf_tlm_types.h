// Configuration, mode and number helpers shared by the unit models.
#pragma once

#include <array>
#include <cstdint>
#include <string>

#include "gdf_tlm_pkg.h"

namespace gdf_tlm {

// PACKAGE CONSTANTS
constexpr int kEcTaps = 240;
constexpr int kEcRealignRange = 4;
constexpr int kEcOwnErrDelay = 2;
constexpr int kEcDfeErrDelay = 26;
constexpr int kEcPairMargin = 0;  // EC_PAIR_MARGIN
constexpr int kEcResLatency = 33;
constexpr int kFfeTaps = 24;
constexpr int kFbfTaps = 96;
constexpr int kDfeDecLatency = 21;
constexpr int kDfeSettleUnit = 8;  // settle_time counts 2^8 passes
constexpr int kSnapReadLatency = 3;
constexpr int kBurstWindowMax = 64;  // BURST_WINDOW_MAX

enum Phase { kPhaseQuiet = 0, kPhase1, kPhase2, kPhase3a, kPhase3b, kPhase4 };
enum Constellation { kPam2 = 0, kPam4, kPam8, kPam16, kPam32 };

// NUMBERS
// Arithmetic shift right, rounding toward minus infinity, for any shift.
inline int64_t asr(int64_t value, int shift) {
  if (shift >= 63) return value < 0 ? -1 : 0;
  return value >= 0 ? value >> shift : -((-value + (int64_t{1} << shift) - 1) >> shift);
}

inline int64_t clamp(int64_t value, int64_t low, int64_t high, bool& hit) {
  if (value < low) {
    hit = true;
    return low;
  }
  if (value > high) {
    hit = true;
    return high;
  }
  return value;
}

inline int64_t sat_signed(int64_t value, int bits, bool& hit) {
  return clamp(value, -(int64_t{1} << (bits - 1)), (int64_t{1} << (bits - 1)) - 1, hit);
}

inline int sign(int64_t value) { return (value > 0) - (value < 0); }

// CONFIGURATION
// Field names follow cfg_t and mode_t of the package. Unit models read only
// their own fields; the rest is carried so that one struct drives every port.
struct CfgCommon {
  int master = 0, rate = 0, data_const = kPam2;
};
struct CfgTx {
  int gain = 0;
};
struct CfgRxfe {
  int sample_phase = 0, dc_shift = 0, power_shift = 0;
};
struct CfgAgc {
  int power_target = 0, hysteresis = 0, interval = 0, norm_target = 0, index_hysteresis = 0;
  int level_enable = 0, level_shift = 0, level_window = 0, level_coarse = 0, level_settle = 0;
};
struct CfgEc {
  std::array<int, 4> mu_shift{};
  int leak_shift = 0, leak_interval = 0, err_clip = 0, step_boost_count = 0, step_boost_gear = 0;
  int step_learn_window = 0, step_learn_shift = 0, step_leak_shift = 0, step_leak_interval = 0;
  int step_learn_hold = 0;
  int settle_max = 0, settle_time = 0;
};
struct CfgDfe {
  std::array<int, 4> ffe_mu_shift{}, fbf_mu_shift{}, g_mu_shift{};
  int leak_shift = 0, leak_interval = 0, g_init = 0, err_large = 0;
  int settle_max = 0, settle_time = 0;
};
struct CfgTed {
  int mm_negate = 0, mm_shift = 0, eq_negate = 0, eq_shift = 0, beta_slew = 0;
  std::array<int, 16> beta_table{};  // entry i in bits 16 i + 15 .. 16 i, two's complement
};
struct CfgTloop {
  std::array<int, 4> kp_shift{}, ki_shift{};
  int dead_band = 0, min_step_interval = 0, dither_steps = 0, dither_interval = 0, freq_limit = 0;
};
struct CfgSeq {
  int quiet_time = 0, p1_time = 0, p1_limit = 0, p2_limit = 0, p3a_time = 0, p3b_limit = 0;
  int agc_time = 0, gear_time_1 = 0, gear_time_2 = 0, gear_time_3 = 0, handover_time = 0;
  int ready_count = 0, margin_time = 0, track_mm_z = 0, settle_time = 0;
  int freq_window = 0, freq_band = 0, handover_limit = 0;
  int master_loop_gear = 0;
};
struct CfgMon {
  int mse_shift = 0, margin_mse = 0, echo_ratio = 0, los_level = 0, los_time = 0;
  int burst_window = 0, burst_count = 0, burst_limit = 0, power_shift = 0;
  int entry_guard = 0;
};
struct Cfg {
  CfgCommon common;
  CfgTx tx;
  CfgRxfe rxfe;
  CfgAgc agc;
  CfgEc ec;
  CfgDfe dfe;
  CfgTed ted;
  CfgTloop tloop;
  CfgSeq seq;
  CfgMon mon;
};

struct Mode {
  int phase = kPhaseQuiet;
  int master = 0, loop_timed = 0, tx_src = 0, tx_pattern = 0, rx_invert = 0;
  int ec_enable = 0, ec_adapt = 0, ec_err_dfe = 0, ec_gear = 0, ec_step_en = 0;
  int ffe_adapt = 0, fbf_adapt = 0, g_adapt = 0, dfe_gear = 0, burst_arm = 0;
  int agc_acquire = 0, agc_track = 0, atten_from_g = 0, norm_latch = 0, ted_sel = 0;
  int tloop_enable = 0, tloop_flywheel = 0, tloop_int_freeze = 0, tloop_dither = 0, tloop_gear = 0;
};

// Packs into the layout that the package text gives; throws on a field that
// is missing on either side.
Bits pack(const Package& package, const Cfg& cfg);
Bits pack(const Package& package, const Mode& mode);

// The reverse, for a struct read from a port or an internal net.
Cfg unpack_cfg(const Package& package, const Bits& bits);
Mode unpack_mode(const Package& package, const Bits& bits);

}  // namespace gdf_tlm
