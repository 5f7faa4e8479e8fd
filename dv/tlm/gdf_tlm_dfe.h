// Bit-exact model of the decision feedback equalizer, one residual at a time.
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "gdf_tlm_types.h"

namespace gdf_tlm {

constexpr int kFbfFrac = 4;       // visible b bits below one z LSB
constexpr int kFbfStored = 8;     // stored b bits below the visible b
constexpr int kFbfStepShift = 12;  // the FBF step is formed from a * 2^12

struct DfeDecision {
  bool valid = false;  // false for the first 23 residuals after reset
  int level = 0;
  int idx = 0;
  bool data_const = false;
  int constellation = 0;  // const_e code sliced on
  int64_t z = 0, err = 0;
  bool err_large = false;
  int64_t x_cursor = 0, cm1 = 0, g = 0;
  int g_exp = 0;
  bool sat_u = false, sat_z = false, sat_err = false;
  bool sat_ffe = false, sat_fbf = false, sat_g = false;
  // Extra facts for tests, not seen at the ports
  bool sat_x = false;
  int64_t u = 0;
  bool leak = false;
  bool ffe_update = false, fbf_update = false, g_update = false;
  int settle_shift = 0;
  int slicer_level = 0;  // the slicer's own level when a forced one replaced it
};

// Calls come in cycle order; cycle is the clock count. A slicer switch pulse
// reaches decisions two or more cycles after it, so a pass is sliced only
// when its decision is taken, at its o_dec_valid cycle or at the next residual.
class DfeModel {
 public:
  DfeModel() { reset(0); }
  void reset(int g_init);

  // data_const is cfg.common.data_const in the pulse's cycle.
  void slice_switch(int64_t cycle, int idx, int data_const);
  // Returns the pass's o_sat_x and whether it makes a decision.
  struct Start {
    bool sat_x = false;
    bool decides = false;
  };
  Start residual(int64_t cycle, int64_t r, int idx, int norm_shift, const Mode& mode, const Cfg& cfg,
                 bool freeze, bool snap_hold, bool g_release = false, int g_steer = 0);
  // The decision of the last pass that made one, sliced with every pulse up
  // to two cycles before its o_dec_valid.
  DfeDecision take();

  // Visible coefficients: c[-i] for i = 1..23, b[j] for j = 1..96, and g.
  int64_t c_visible(int i) const { return asr(c_[i], 8); }
  int64_t b_visible(int j) const { return asr(b_[j], kFbfStored); }
  int64_t g_visible() const { return g_ >> 8; }
  // Word of the unit-local snapshot address, as the read port returns it.
  uint32_t snap_word(int address) const;
  bool data_flag() const { return data_flag_; }
  int settle_shift() const { return settle_shift_; }
  uint64_t residuals() const { return residuals_; }

  // Bisection hooks of the channel runs, never used by the link
  // The next decision takes this level in place of the slicer's.
  void force_level(int level) {
    forced_ = true;
    forced_level_ = level;
  }
  // Drops every clamp of the datapath and the coefficients.
  void set_unbounded(bool on) { unbounded_ = on; }
  uint64_t clamp_hits() const { return clamp_hits_; }

 private:
  struct Pulse {
    int64_t cycle;
    int idx;
    int data_const;
  };

  std::array<int64_t, kFfeTaps> c_{};      // stored Q2.22, index i for c[-i], 0 unused
  std::array<int64_t, kFbfTaps + 1> b_{};  // stored, index j for b[j], 0 unused
  int64_t g_ = 0;
  std::deque<int64_t> window_;     // x[n] .. x[n + 23], oldest first
  std::deque<int> idx_window_;     // receive indices of the same residuals
  std::deque<int> decisions_;      // a[n-1], a[n-2], ... newest first
  std::deque<Pulse> pulses_;
  void slice();
  bool pending_ = false;  // a pass waits for its slicer
  DfeDecision decision_;
  int64_t decision_cycle_ = 0;
  bool pending_phase_ok_ = false;
  int switch_const_ = 0;  // constellation latched by the last pulse
  int pending_err_large_ = 0;
  uint64_t residuals_ = 0;
  bool prev_decided_ = false;
  int64_t prev_err_ = 0;
  bool prev_large_ = false;
  bool prev_outside_ = false;  // z of the last decision beyond the outer decision boundary
  static constexpr int kGainRelativeShift = 9;  // a released g steps by 2^-9 of itself
  static constexpr int kGainFloorShift = 7;     // g_init / 2 in stored LSB is g_init << 7
  int64_t prev_u_ = 0;
  int leak_count_ = 0;
  int settle_shift_ = 0;  // added to the gear 3 shifts in data mode
  int settle_count_ = 0;
  bool armed_ = false;
  int arm_idx_ = 0;
  bool data_flag_ = false;
  bool forced_ = false;
  int forced_level_ = 0;
  bool unbounded_ = false;
  uint64_t clamp_hits_ = 0;
  int64_t bound(int64_t value, int64_t low, int64_t high, bool& hit);
  int64_t bound_signed(int64_t value, int bits, bool& hit);
};

}  // namespace gdf_tlm
