// Bit-exact model of the monitor's averages, flags and burst detector.
#pragma once

#include <cstdint>
#include <array>
#include <deque>

#include "gdf_tlm_types.h"

namespace gdf_tlm {

struct MonIn {
  bool rx_valid = false;
  int64_t rx_sample = 0;
  bool res_valid = false;
  int64_t residual = 0;
  bool adc_valid = false;
  int64_t adc_data = 0;  // signed ADC word
  bool dec_valid = false;
  int64_t err = 0;
  int64_t x_cursor = 0;  // equalizer input at the cursor of the decision
  bool err_large = false;
  bool dec_data_const = false;
  int g_exp = 0;
  int norm_shift = 4;
  int dec_idx = 0;
  // Snapshot
  bool snap_req = false;
  uint32_t ec_snap_data = 0, dfe_snap_data = 0;
  int snap_raddr = 0;
};

// Outputs as the unit's registers show them in the cycle after the clock.
struct MonOut {
  int mse = 0xffff;
  int snr = 0;
  int input_power = 0, resid_power = 0;
  bool margin_ok = false, echo_conv = false, los = false, los_below = true, suspect = true;
  bool margin_entry = false;  // MSE below the entry threshold
  bool burst_active = false, burst_start = false, burst_limit = false;
  bool g_release = false;
  bool gain_watch = false;  // decisions show a consistent gain error
  bool silent = false;
  bool overload = false;  // a full-scale ADC word within the last OVERLOAD_HOLD decisions
  bool sat_mon = false;
  // Snapshot
  bool snap_busy = false, snap_hold = false, snap_rd = false, snap_done = false;
  int snap_addr = 0, snap_idx = 0;
  uint32_t snap_rdata = 0;
};

// Cycle-driven: one call a clock, with the mode and configuration of that cycle.
class MonModel {
 public:
  MonModel() { reset(); }
  // The snapshot RAM keeps its words through a reset.
  void reset();
  MonOut clock(const MonIn& in, const Mode& mode, const Cfg& cfg);
  static int snr_of(int mse, int constellation);
  // MSE below which the margin flag is set, for the active data constellation
  static int margin_threshold(const Cfg& cfg);
  // Silence detector averages as the compare sees them
  uint64_t fast_power() const { return fast_seen_; }
  uint64_t reference_power() const { return ref_seen_; }
  bool armed() const { return armed_; }
  int gain_sign() const { return gain_sign_; }
  // SILENT_LOS_TIME, a parameter of the unit
  void set_silent_los_time(int residuals) { silent_los_time_ = residuals; }
  static int entry_threshold(const Cfg& cfg);
  // A snapshot word was written since the model started; the RAM starts unknown.
  bool word_known(int address) const { return known_[address & 1023]; }

 private:
  template <typename T>
  struct Due {
    int64_t cycle;
    T value;
  };
  static uint64_t average(uint64_t a, int64_t v, int shift);

  int64_t cycle_ = 0;
  uint64_t mse_ = 0, p_in_ = 0, p_res_ = 0, p_err_ = 0;  // internal averages
  uint64_t mse_seen_ = 0, p_in_seen_ = 0, p_res_seen_ = 0, p_err_seen_ = 0;
  std::deque<Due<uint64_t>> mse_due_, p_in_due_, p_res_due_, p_err_due_;
  std::deque<Due<int64_t>> err_sample_due_;  // registered P_err sample
  std::deque<Due<int>> snr_due_;
  std::deque<Due<bool>> sat_due_;    // MSE at or above 2^24
  std::deque<Due<bool>> clamp_due_;  // clamp of the P_err sample
  std::deque<Due<uint64_t>> echo_due_;  // threshold T, compared when due
  std::deque<int64_t> below_due_;
  uint64_t fast_ = 0, ref_ = 0, fast_seen_ = 0, ref_seen_ = 0;  // silence detector
  std::deque<Due<std::pair<uint64_t, uint64_t>>> silence_due_;
  bool armed_ = false;
  bool los_level_ = false, silent_los_ = false;  // the two causes of o_los
  int silent_count_ = 0;  // residual updates with o_silent set
  int silent_los_time_ = 8192;
  int overload_ = 0;  // decisions left in the overload hold
  std::deque<Due<int>> burst_count_due_;  // count of marks, -1 when burst_arm was low
  MonOut out_;
  uint64_t history_ = 0;
  int below_count_ = 0;
  int duration_ = 0;
  bool burst_release_ = false;  // the burst's share of o_g_release
  int gain_sign_ = 0;           // average of sign(e) sign(a), 1/4096 units
  // Snapshot
  std::array<uint32_t, 1024> ram_{};
  uint32_t rdata_{};  // RAM word registered once more before the port
  std::array<bool, 1024> known_{};
  int rx_after_hold_ = 0;
  int64_t read_start_ = -1;  // cycle of the read of word 0
  std::deque<Due<int>> captures_;  // words whose read data is taken in that cycle
  std::deque<Due<std::pair<int, uint32_t>>> writes_;
};

}  // namespace gdf_tlm
