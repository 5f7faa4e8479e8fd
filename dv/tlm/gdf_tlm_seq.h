// Bit-exact model of the activation sequencer.
#pragma once

#include <array>
#include <cstdint>

#include "gdf_tlm_types.h"

namespace gdf_tlm {

struct SeqIn {
  bool rx_valid = false;
  int rx_idx = 0;
  bool bits_valid = false;
  int bits = 0;
  int bits_idx = 0;
  bool echo_conv = false, margin_ok = false, margin_entry = false, los = false;
  bool burst_limit = false, realign_overrun = false;
  bool tx_data_active = false, tx_drained = false;
  bool beta_settled = false, dither_done = false;
  int64_t freq = 0;  // loop frequency estimate, signed 24
  bool retrain_cmd = false, apply = false, const_apply = false;
};

// Outputs as the unit's registers show them in the cycle after the clock.
struct SeqOut {
  Mode mode;
  bool slice_switch = false;
  int slice_switch_idx = 0;
  bool data_mode = false;
  int cause = 8;  // CAUSE_RESET
  bool retrain_evt = false;
  bool data_up_evt = false;
};

// Cycle-driven: one call a clock, with the configuration of that cycle.
class SeqModel {
 public:
  SeqModel() { reset(); }
  void reset();
  SeqOut clock(const SeqIn& in, const Cfg& cfg);
  int phase() const { return phase_; }
  bool far_ready() const { return far_ready_; }
  int ready_count() const { return ready_count_; }
  bool far_marker_seen() const { return marker_seen_; }

  enum Stage { kWait = 0, kAcquire, kLatch, kAdapt };
  enum Cause { kCauseNone = 0, kCauseSoftware, kCauseApply, kCauseTimeout, kCauseLos, kCauseMargin,
               kCauseBurst, kCauseRealign, kCauseReset, kCauseMissedMarker };

 private:
  struct Sample {  // inputs and timer compares of the tick's i_rx_valid cycle
    SeqIn in;
    bool retrain_cmd = false, overrun = false, burst_limit = false;
    bool apply = false;        // retrains at this tick
    bool drain_apply = false;  // constellation apply made in data mode
    int c = 0, s = 0;
    int bits_idx = 0;  // index of the newest decoded bits
    int gear_c = 0, gear_s = 0;
    bool quiet_done = false, p1_done = false, p1_limit = false, p2_limit = false, p3a_done = false,
         p3b_limit = false, agc_done_s = false, agc_done_c = false, handover_s = false,
         handover_limit_s = false, steady = false;
    bool settle_done = false, dither_limit = false, dither_lead_done = false;
    bool quiet_hold_limit = false;  // c past quiet_time + p2_limit
    bool wait_limit = false;  // s past quiet_time
    bool ready_count_done = false;
    bool margin_count_done = false;
    bool margin_aged = false;
    bool words_absent = false;  // absence count at the limit
  };

  void tick(const Sample& sample, const Cfg& cfg);
  void enter(int phase);
  void retrain(int cause);
  void clear_patterns();
  void bit(int b, int idx);
  bool word_present() const;
  void set_mode(const Sample& sample, const Cfg& cfg, bool entered_phase, bool entered_stage);
  bool receive_alone() const;

  SeqOut out_;
  Mode mode_;
  bool tick_pending_ = false;
  Sample sample_;
  bool held_retrain_ = false, held_apply_ = false, held_drain_apply_ = false, held_overrun_ = false,
       held_burst_limit_ = false;
  int64_t cycle_ = 0;
  int64_t switch_pulse_at_ = -1;
  int newest_bits_idx_ = 0;

  int phase_ = 0;
  bool master_ = false;
  int c_ = 0, s_ = 0;
  int stage_ = kWait;
  bool margin_seen_ = false;
  int margin_age_ = 0;  // ticks in ADAPT since margin was first seen
  int settle_count_ = 0;  // q, ticks in ADAPT on the settled final beta
  bool settled_ = false;  // the ADAPT stage has settled
  bool handed_ = false;   // the ADAPT stage has handed over
  int64_t freq_low_ = 0, freq_high_ = 0;  // band of the frequency estimate in ADAPT
  int steady_count_ = 0;  // ticks the estimate has stayed in its band
  bool dither_ = false;   // master 3A, dither stage
  // Session state
  bool echo_seen_ = false;  // slave phase 2: echo converged, return detection armed
  bool rx_invert_ = false;
  bool invert_pending_ = false;
  bool own_marker_ = false;
  bool tx_data_ = false;
  bool far_ready_ = false;
  int ready_count_ = 0;
  bool switch_armed_ = false;  // a switch index was given in this session
  int switch_idx_ = 0;
  bool rx_switched_ = false;
  int margin_low_ = 0;
  bool draining_ = false;
  int drain_ticks_ = 0;
  // Pattern detectors
  uint32_t window_ = 0;
  std::array<int, 6> runs_{};  // three words, then their complements
  std::array<bool, 3> seen_{};
  bool seen_complement_ = false;
  bool marker_seen_ = false;
  bool marker_found_session_ = false;
  // Far-end words in 3B
  bool words_since_tick_ = false;  // a word present after a bit since the last tick
  bool words_at_tick_ = false;     // a word present in the last tick's cycle
  int absent_count_ = 0;
  int ready_run_ = 0;  // ticks in a row with the ready word sent
};

}  // namespace gdf_tlm
