// Bit-exact model of the echo canceller, one receive pass at a time.
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <vector>

#include "gdf_tlm_types.h"

namespace gdf_tlm {

struct EcPass {
  int64_t residual = 0;
  bool sat_coef = false;
  bool sat_resid = false;
  bool sat_err_clip = false;
  bool sat_step = false;
  bool overrun = false;
  int realign_count = 0;
  // Extra facts for tests, not seen at the ports
  bool clear = false;
  bool adapting = false;
  bool updated = false;
  bool leak = false;
  bool boosted = false;
  int settle = 0;  // shift added by data-mode settling
  int compensation = 0;  // master steps added to the coefficients
  bool learned = false;  // the step taps took this pass's increments
  int64_t estimate = 0;
};

constexpr int kEcCoefLow = 12;      // EC_COEF_LOW, coefficient bits below the product's LSB
constexpr int kEcStepBits = 32;
constexpr int kEcStepFrac = 12;     // EC_STEP_FRAC
constexpr int kEcSnapStepLow = 8;   // EC_SNAP_STEP_LOW
constexpr int kEcStepRxDelay = 13;  // EC_STEP_RX_DELAY
constexpr int kEcStepPassDelay = 2;  // EC_STEP_PASS_DELAY
constexpr int kEcHeldSteps = 3;      // net steps one compensation carries
constexpr int kEcLearnTaps = 16;     // EC_LEARN_TAPS, logical taps whose step taps learn
constexpr int kEcLearnHoldUnit = 8;  // EC_LEARN_HOLD_UNIT, step_learn_hold counts 2^8 passes
constexpr int kEcHoldMax = 65535;    // the hold count saturates here

// Calls come in cycle order, and within one cycle in the order
// step_done, realign, dfe_error, residual_out, receive, transmit, which is
// how the unit orders events that share a cycle. cycle is the clock count.
class EcModel {
 public:
  EcModel() { reset(); }
  void reset();

  void transmit(int level);
  void realign(bool later);
  // later is i_step_dir, the direction of the acknowledged step.
  void step_done(int64_t cycle, const Mode& mode, const CfgEc& cfg, bool later);
  // freeze is i_freeze in the cycle the error is formed.
  void dfe_error(int64_t cycle, int idx, int64_t e, bool large, int g_exp, int norm_shift,
                 const CfgEc& cfg, bool freeze);
  // The residual of pass k left the unit, which forms its own error.
  void residual_out(uint64_t pass, bool freeze);
  EcPass receive(int64_t cycle, int64_t sample, const Mode& mode, const CfgEc& cfg, bool freeze,
                 bool snap_hold);

  uint64_t passes() const { return passes_; }
  // Coefficient in the product's LSB (its upper bits), and with its low bits
  int64_t coef(int tap) const;
  int64_t coef_fine(int tap) const { return coef_[tap]; }
  int64_t step_tap(int tap) const { return step_[tap]; }
  // Word of the snapshot read port at an address.
  uint32_t snap_word(int address) const;
  int realign_count() const { return realign_; }
  bool paired() const { return paired_; }
  int64_t pairing_offset() const { return offset_; }
  uint64_t transmitted() const { return history_.size(); }
  // Set when a pass paired tap 0 more than one symbol ahead of the newest
  // transmit symbol written, which the unit does not allow.
  bool read_ahead() const { return read_ahead_; }

 private:
  struct PassRecord {
    bool paired = false;
    uint64_t pairing = 0;  // pairing generation the pass ran under
    int64_t offset = 0;
    int realign = 0;
    int64_t newest = -1;  // t0, the newest transmit symbol written before the pass
    bool enable = false;
    int64_t residual = 0;
    bool own_ready = false;
    int64_t own_error = 0;
    bool own_clipped = false;
    bool own_frozen = false;
    bool learn = false;  // inside a learning window
    int learn_dir = 0;
  };
  struct DfeError {
    int64_t cycle = 0;
    uint64_t after_pass = 0;  // passes done when it arrived
    int64_t error = 0;
    bool clipped = false;
    bool large = false;
    bool frozen = false;
  };

  // Level of transmit symbol t as a pass with newest symbol t0 sees it.
  int level(int64_t t, int64_t t0);
  static void clip(int64_t v, int64_t bound, int64_t& error, bool& clipped);

  std::vector<int> history_;
  std::array<int64_t, kEcTaps> coef_{};
  std::array<int64_t, kEcTaps> step_{};
  std::vector<PassRecord> records_;
  std::map<int, DfeError> dfe_errors_;
  uint64_t passes_ = 0;
  bool paired_ = false;
  uint64_t pairing_ = 0;
  uint64_t pairing_pass_ = 0;
  int64_t offset_ = 0;
  int realign_ = 0;
  bool pending_ = false;
  bool pending_later_ = false;
  int leak_count_ = 0;
  int step_leak_count_ = 0;
  int settle_ = 0;
  int64_t settle_count_ = 0;
  int boost_ = 0;
  struct StepDue {
    int64_t cycle;  // first i_rx_valid cycle whose symbol was sampled after the step
    int dir;
  };
  std::vector<StepDue> steps_due_;
  std::array<int, kEcStepPassDelay> step_passes_{};  // net steps of the last passes, newest first
  int held_steps_ = 0;
  int window_ = 0;
  int window_dir_ = 0;
  int hold_ = 0;          // adapting passes at the same gear and error source, saturating
  int hold_gear_ = 0;     // gear and error source of the previous pass
  bool hold_dfe_ = false;
  bool learned_ = false;  // a pass has learned since the last clear
  bool read_ahead_ = false;
};

}  // namespace gdf_tlm
