// Far-end scrambler regenerated from the decisions, for the equalizer driver's training runs.
#pragma once

#include <cstdint>

namespace gdf_tlm {

// The far end's scrambler run on its own predictions, loaded from the decisions and checked against
// them in windows of 256.
class ReferenceModel {
 public:
  static constexpr int kWindow = 256;
  static constexpr int kLockMost = 64;
  static constexpr int kGuardRun = 24;

  void reset() { *this = ReferenceModel(); }
  bool locked() const { return locked_; }
  bool inverted() const { return inverted_; }
  int64_t loads() const { return loads_; }
  int64_t unlocks() const { return unlocks_; }

  // Level expected for the next symbol, +-16
  int predict() const {
    const int bit = (word_ >> 15) & 1;
    const int scrambled = bit ^ (run_ == kGuardRun) ^ taps(history_);
    return (scrambled ^ inverted_) ? 16 : -16;
  }

  // Called with every 2-PAM decision once the stage loads; enabled opens loading.
  void decided(int level, bool enabled) {
    const int received = level > 0;

    // GENERATOR
    if (loaded_) {
      const int expected = predict() > 0;
      if (expected != received) ++disagree_;
      advance(word_, history_, run_, previous_);
    }

    // DESCRAMBLER ON THE DECISIONS
    const int guard = decided_run_ == kGuardRun;
    const int bit = received ^ guard ^ taps(decided_history_);
    decided_run_ = (guard || received != decided_previous_) ? 1 : decided_run_ + 1;
    decided_previous_ = received;
    decided_history_ = ((decided_history_ << 1) | static_cast<uint32_t>(received)) & 0x7fffff;
    descrambled_ = ((descrambled_ << 1) | static_cast<uint32_t>(bit)) & 0xffff;

    // WINDOW
    if (++count_ < kWindow) return;
    count_ = 0;
    if (loaded_ && !locked_ && disagree_ <= kLockMost) locked_ = true;
    else if (loaded_ && !locked_ && disagree_ >= kWindow - kLockMost) locked_ = inverted_ = true;
    else if (locked_ && disagree_ > kLockMost) {
      locked_ = inverted_ = false;
      ++unlocks_;
    }
    disagree_ = 0;
    if (!locked_ && enabled) {
      history_ = decided_history_;
      run_ = decided_run_;
      previous_ = decided_previous_;
      word_ = descrambled_;
      loaded_ = true;
      ++loads_;
    }
  }

 private:
  static int taps(uint32_t history) {
    int out = 0;
    for (int tap : {2, 5, 8, 16, 21, 23}) out ^= (history >> (tap - 1)) & 1;
    return out;
  }

  void advance(uint32_t& word, uint32_t& history, int& run, int& previous) const {
    const int bit = (word >> 15) & 1;
    const int guard = run == kGuardRun;
    const int scrambled = bit ^ guard ^ taps(history);
    run = (guard || scrambled != previous) ? 1 : run + 1;
    previous = scrambled;
    history = ((history << 1) | static_cast<uint32_t>(scrambled)) & 0x7fffff;
    word = ((word << 1) | static_cast<uint32_t>(bit)) & 0xffff;
  }

  uint32_t history_ = 0, decided_history_ = 0;  // bit 0 is the previous scrambled bit
  uint32_t word_ = 0, descrambled_ = 0;         // bit 0 is the newest input bit
  int run_ = 0, previous_ = 0, decided_run_ = 0, decided_previous_ = 0;
  int count_ = 0, disagree_ = 0;
  bool loaded_ = false, locked_ = false, inverted_ = false;
  int64_t loads_ = 0, unlocks_ = 0;
};

}  // namespace gdf_tlm
