// Bit-exact models of the timing error detector and the timing loop.
#pragma once

#include <cstdint>
#include <deque>

#include "gdf_tlm_types.h"

namespace gdf_tlm {

enum TedSelect { kTedMmX = 0, kTedMmZ, kTedEq };

struct TedOut {
  int64_t te = 0;
  bool sat = false;
  int64_t beta_eff = 0;  // register value after this decision
  bool beta_settled = false;
};

// One call a decision, with the inputs of its i_dec_valid cycle; o_te_valid
// follows four clocks later.
class TedModel {
 public:
  TedModel() { reset(); }
  void reset();
  TedOut decision(int level, int64_t x, int64_t z, int64_t cm1, int beta_index, const Mode& mode,
                  const Cfg& cfg);
  int64_t beta_eff() const { return beta_; }
  bool beta_settled() const { return settled_; }

 private:
  int64_t prev_x_ = 0, prev_z_ = 0;
  int prev_a_ = 0;
  int64_t beta_ = 0;
  bool was_eq_ = false;
  bool settled_ = false;
};

// Inputs of one clock of the timing loop.
struct TloopIn {
  bool te_valid = false;
  int64_t te = 0;
  bool freeze = false;
  bool rx_valid = false;
  bool phase_ack = false;
};

// Outputs in the cycle after the clock, as the unit's registers show them.
struct TloopOut {
  bool phase_req = false;
  bool phase_dir = false;
  bool step_done = false;
  bool realign = false;
  bool realign_dir = false;
  bool dither_done = false;
  int phase_count = 0;  // signed 16
  int64_t freq = 0;     // F[31:8], signed 24
  bool sat_int = false, sat_out = false;
};

// Cycle-driven: one call a clock, with the mode and configuration of that cycle.
class TloopModel {
 public:
  TloopModel() { reset(); }
  void reset();
  TloopOut clock(const TloopIn& in, const Mode& mode, const Cfg& cfg);

  int64_t integrator() const { return integrator_; }
  uint64_t phase() const { return phase_; }
  int count() const { return count_; }

 private:
  int64_t cycle_ = 0;
  int64_t integrator_ = 0;  // F
  uint64_t phase_ = 0;      // P, 41 bits
  int count_ = 0;           // A, 16 bits
  int realign_ref_ = 0;     // R
  bool req_ = false;
  bool dir_ = false;
  bool realign_dir_ = false;
  bool rx_since_ = false;  // an i_rx_valid since the last raise or reset
  int updates_since_ = 0;
  int dither_count_ = 0;  // n, dither steps raised
  int dither_wait_ = 0;   // w, receive symbols since the last ack
  std::deque<int64_t> compares_;  // compare cycles of updates in flight
  std::deque<std::pair<int64_t, int>> sat_pulses_;
};

}  // namespace gdf_tlm
