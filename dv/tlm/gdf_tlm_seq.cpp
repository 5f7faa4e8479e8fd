// Bit-exact model of the activation sequencer.
#include "gdf_tlm_seq.h"

#include <algorithm>

#include "gdf_tlm_front.h"

namespace gdf_tlm {

namespace {

constexpr int kCountMax = (1 << 20) - 1;
constexpr int kDrainTicks = 64;
constexpr int kPresentRun = 32;
constexpr int kOpenLimit = 512;  // SEQ_OPEN_LIMIT
constexpr int kAbsentMax = 1023;
constexpr int kReadyHold = 64;  // SEQ_READY_HOLD
constexpr int kReadyRunMax = 127;
constexpr int kLearnHoldUnit = 8;  // EC_LEARN_HOLD_UNIT

int sched(int n, const CfgSeq& seq) {
  if (n >= seq.gear_time_3) return 3;
  if (n >= seq.gear_time_2) return 2;
  if (n >= seq.gear_time_1) return 1;
  return 0;
}

bool rotation_of(uint32_t value, uint32_t word) {
  for (int r = 0; r < 16; ++r) {
    uint32_t rotated = ((word << r) | (word >> (16 - r))) & 0xffff;
    if (value == rotated) return true;
  }
  return false;
}

}  // namespace

void SeqModel::reset() {
  out_ = SeqOut();
  mode_ = Mode();
  tick_pending_ = false;
  held_retrain_ = held_apply_ = held_drain_apply_ = held_overrun_ = held_burst_limit_ = false;
  cycle_ = 0;
  switch_pulse_at_ = -1;
  newest_bits_idx_ = 0;
  phase_ = kPhaseQuiet;
  master_ = false;
  c_ = s_ = 0;
  stage_ = kWait;
  margin_seen_ = false;
  margin_age_ = 0;
  settle_count_ = 0;
  settled_ = false;
  handed_ = false;
  freq_low_ = freq_high_ = 0;
  steady_count_ = 0;
  dither_ = false;
  echo_seen_ = rx_invert_ = invert_pending_ = own_marker_ = tx_data_ = far_ready_ = false;
  ready_count_ = 0;
  switch_armed_ = rx_switched_ = false;
  switch_idx_ = 0;
  margin_low_ = 0;
  draining_ = false;
  drain_ticks_ = 0;
  clear_patterns();
  marker_found_session_ = false;
  absent_count_ = 0;
  ready_run_ = 0;
}

void SeqModel::clear_patterns() {
  window_ = 0;
  runs_.fill(0);
  seen_.fill(false);
  seen_complement_ = false;
  marker_seen_ = false;
  words_since_tick_ = words_at_tick_ = false;
}

bool SeqModel::word_present() const {
  for (int run : runs_)
    if (run >= kPresentRun) return true;
  return false;
}

bool SeqModel::receive_alone() const {
  return (!master_ && (phase_ == kPhaseQuiet || phase_ == kPhase1)) || (master_ && phase_ == kPhase2);
}

// PATTERN DETECTION ON THE DESCRAMBLED 2-PAM BIT
void SeqModel::bit(int b, int idx) {
  window_ = (window_ << 1) | static_cast<uint32_t>(b & 1);
  const uint32_t low = window_ & 0xffff;
  bool complement = false;
  for (int k = 0; k < 3; ++k) {
    for (int polarity = 0; polarity < 2; ++polarity) {
      uint32_t word = polarity ? (~kPatWords[k] & 0xffff) : kPatWords[k];
      int& run = runs_[k + 3 * polarity];
      run = rotation_of(low, word) ? std::min(run + 1, 255) : 0;
      if (run >= kPresentRun) {
        seen_[k] = true;
        words_since_tick_ = true;
        complement = complement || polarity;
      }
    }
  }
  bool marker = window_ == kMarkerWord || window_ == ~kMarkerWord;
  if (marker) {
    marker_seen_ = true;
    complement = complement || window_ != kMarkerWord;
    if (phase_ == kPhase3b && !marker_found_session_) {
      marker_found_session_ = true;
      switch_pulse_at_ = cycle_ - 1 + 3;  // cycle_ already counts the clock of this bit
      switch_idx_ = (idx + 1 + kDataSwitchGap) & 0xff;
      switch_armed_ = true;
    }
  }
  bool counts = phase_ == kPhase3b || (phase_ == kPhase2 && (master_ || echo_seen_));
  if (complement && counts) invert_pending_ = true;
}

void SeqModel::enter(int phase) {
  phase_ = phase;
  c_ = 0;
  dither_ = false;
  clear_patterns();
  if (phase == kPhase4) margin_low_ = 0;
}

void SeqModel::retrain(int cause) {
  out_.cause = cause;
  out_.retrain_evt = true;
  enter(kPhaseQuiet);
  stage_ = kWait;
  s_ = 0;
  margin_seen_ = false;
  margin_age_ = 0;
  settle_count_ = 0;
  settled_ = false;
  handed_ = false;
  echo_seen_ = rx_invert_ = invert_pending_ = own_marker_ = tx_data_ = far_ready_ = false;
  ready_count_ = 0;
  switch_armed_ = rx_switched_ = false;
  marker_found_session_ = false;
  draining_ = false;
  drain_ticks_ = 0;
}

// ONE TICK
void SeqModel::tick(const Sample& t, const Cfg& cfg) {
  const SeqIn& in = t.in;
  const int phase = phase_;
  bool entered_phase = false;
  bool entered_stage = false;

  if (invert_pending_) rx_invert_ = true;

  // A far-end word at the detector's output since the last tick, this tick's cycle included
  const bool words = words_since_tick_ || words_at_tick_;
  words_since_tick_ = false;
  words_at_tick_ = word_present();

  // RETRAIN CAUSES, the first that applies wins
  int cause = kCauseNone;
  bool start_drain = false;
  if (t.retrain_cmd) {
    cause = kCauseSoftware;
  } else if (t.apply || (t.drain_apply && phase != kPhase4)) {
    cause = kCauseApply;
  } else if (draining_ && (in.tx_drained || drain_ticks_ >= kDrainTicks)) {
    cause = kCauseApply;
  } else if (t.overrun && phase != kPhaseQuiet) {
    cause = kCauseRealign;
  } else if (t.burst_limit && mode_.burst_arm) {
    cause = kCauseBurst;
  } else if (in.los && (phase == kPhase3a || phase == kPhase3b || phase == kPhase4)) {
    cause = kCauseLos;
  } else if (in.los && master_ && phase == kPhase2 && stage_ == kWait && t.wait_limit) {
    // The slave sends from the master's silence on, so a master that hears nothing for a quiet
    // time has lost it, and starts again rather than waiting out p2_limit.
    cause = kCauseLos;
  } else if (phase == kPhase4 && !in.margin_ok && t.margin_count_done) {
    cause = kCauseMargin;
  } else if (phase == kPhase3b && !marker_found_session_ && t.words_absent) {
    cause = kCauseMissedMarker;
  } else if ((phase == kPhase1 && !master_ && t.p1_limit) || (phase == kPhase2 && t.p2_limit) ||
             (phase == kPhase3a && dither_ && t.dither_limit) || (phase == kPhase3b && t.p3b_limit)) {
    cause = kCauseTimeout;
  }
  if (t.drain_apply && phase == kPhase4 && !draining_ && cause == kCauseNone) start_drain = true;

  if (cause != kCauseNone) {
    absent_count_ = 0;
    retrain(cause);
    master_ = cfg.common.master;
    set_mode(t, cfg, true, true);
    return;
  }
  if (draining_) ++drain_ticks_;
  if (start_drain) {
    draining_ = true;
    drain_ticks_ = 0;
  }
  if (phase == kPhase4) margin_low_ = in.margin_ok ? 0 : margin_low_ + 1;

  // RECEIVE-ALONE STAGES
  const int old_stage = stage_;
  const bool beta_settled = in.beta_settled || cfg.seq.track_mm_z;
  // The handover waits for the frequency estimate to hold still, or for its limit.
  const bool handover_due = handed_ || (t.handover_s && (t.steady || t.handover_limit_s));
  const bool settle_now = old_stage == kAdapt && handover_due && beta_settled && t.settle_done;
  const bool settled = settled_ || settle_now;
  if (receive_alone()) {
    // A margin flag counts only once it has been up for a loss-of-signal time, so a flag that rose
    // on the silent line before loss of signal does not end phase 1.
    const bool margin_counts = margin_seen_ && t.margin_aged;
    bool lose = in.los && (stage_ != kAdapt || master_ || !margin_counts || !settled);
    switch (stage_) {
      case kWait:
        if (!in.los) stage_ = kAcquire;
        break;
      case kAcquire:
        if (in.los) {
          stage_ = kWait;
        } else if (t.agc_done_s && phase != kPhaseQuiet) {
          stage_ = kLatch;
        }
        break;
      case kLatch:
        stage_ = in.los ? kWait : kAdapt;
        break;
      default:
        if (lose) stage_ = kWait;
        break;
    }
    const bool stays = stage_ == kAdapt && old_stage == kAdapt;
    margin_age_ = stays && margin_seen_ ? std::min(margin_age_ + 1, 0xffff) : 0;
    if (stays && in.margin_ok) margin_seen_ = true;
    settle_count_ = stays && handover_due && beta_settled ? std::min(settle_count_ + 1, kCountMax) : 0;
    settled_ = stays && settled;
    handed_ = stays && handover_due;
    const int64_t low = std::min(freq_low_, in.freq), high = std::max(freq_high_, in.freq);
    // An estimate held at its bound is never steady.
    const int64_t bound = static_cast<int64_t>(cfg.tloop.freq_limit) << 8;
    const bool pinned = in.freq >= bound || in.freq <= -bound;
    if (stays && high - low <= cfg.seq.freq_band && !pinned) {
      freq_low_ = low;
      freq_high_ = high;
      steady_count_ = std::min(steady_count_ + 1, 0xffff);
    } else {
      freq_low_ = freq_high_ = in.freq;
      steady_count_ = 0;
    }
    if (stage_ != kAdapt) margin_seen_ = false;
  }
  entered_stage = stage_ != old_stage;

  // PHASES
  switch (phase) {
    case kPhaseQuiet:
      // A master waits until the slave has stopped sending, so that its phase 1 finds the slave
      // listening.
      if (t.quiet_done && (!master_ || in.los || t.quiet_hold_limit)) {
        enter(kPhase1);
        entered_phase = true;
        if (!master_ && stage_ == kAcquire) entered_stage = true;  // s restarts
      }
      break;
    case kPhase1:
      if (master_ && t.p1_done) {
        enter(kPhase2);
        entered_phase = true;
        stage_ = kWait;
        entered_stage = true;
        margin_seen_ = false;
      } else if (!master_ && old_stage == kAdapt && stage_ == kAdapt && margin_seen_ && t.margin_aged && settled &&
                 in.los) {
        enter(kPhase2);
        entered_phase = true;
      }
      break;
    case kPhase2:
      if (master_) {
        if (old_stage == kAdapt && settled && in.margin_ok && seen_[kPatEchoConv]) {
          enter(kPhase3a);
          entered_phase = true;
        }
      } else if (!echo_seen_) {
        if (in.echo_conv) {
          echo_seen_ = true;
          clear_patterns();
        }
      } else if (seen_[kPatNotReady] || seen_[kPatReady]) {
        enter(kPhase3a);
        entered_phase = true;
      }
      break;
    case kPhase3a:
      if (master_ && !dither_) {
        if (t.p3a_done) {
          dither_ = true;
          entered_stage = true;  // s counts the dither stage
        }
      } else if (master_ ? in.dither_done : t.p3a_done) {
        enter(kPhase3b);
        entered_phase = true;
      }
      break;
    case kPhase3b: {
      // Phase 4 reads the margin flag, and the marker the entry flag.
      bool ready = in.echo_conv && in.margin_ok;
      bool ready_entry = in.echo_conv && in.margin_entry;
      if (rx_switched_ && in.tx_data_active && ready) {
        enter(kPhase4);
        entered_phase = true;
        out_.data_up_evt = true;
        break;
      }
      if (!far_ready_ && (seen_[kPatReady] || marker_seen_)) {
        far_ready_ = true;
        ready_count_ = 0;
      } else if (far_ready_) {
        ready_count_ = std::min(ready_count_ + 1, 0xffff);
      }
      if (ready_entry && (marker_seen_ || (far_ready_ && t.ready_count_done))) own_marker_ = true;
      if (own_marker_ && in.tx_data_active) tx_data_ = true;
      if (switch_armed_ && !rx_switched_ && ((t.bits_idx - switch_idx_) & 0xff) < 128) rx_switched_ = true;
      break;
    }
    default:
      break;
  }
  if (phase_ == kPhaseQuiet) master_ = cfg.common.master;

  // COUNTS
  const bool absent = phase_ == kPhase3b && !entered_phase && !words && !marker_found_session_;
  absent_count_ = absent ? std::min(absent_count_ + 1, kAbsentMax) : 0;
  // A slave's phase 1 counts from the master's signal, so p1_limit never cuts a phase 1 of the
  // master that started late.
  if (entered_phase || (phase_ == kPhase1 && !master_ && stage_ == kWait)) {
    c_ = 0;
  } else {
    c_ = std::min(c_ + 1, kCountMax);
  }
  if (entered_stage) {
    s_ = 0;
  } else {
    s_ = std::min(s_ + 1, kCountMax);
  }
  set_mode(t, cfg, entered_phase, entered_stage);
}

// MODE VECTOR
void SeqModel::set_mode(const Sample& t, const Cfg& cfg, bool entered_phase, bool entered_stage) {
  const CfgSeq& seq = cfg.seq;
  Mode m;
  const int p = phase_;
  const bool full_duplex = p == kPhase3a || p == kPhase3b || p == kPhase4;
  const int gear_c = entered_phase ? 0 : t.gear_c;
  const int gear_s = entered_stage ? 0 : t.gear_s;
  m.phase = p;
  m.master = master_;
  m.loop_timed = !master_;
  m.rx_invert = rx_invert_;

  // Transmit source
  if (p == kPhase1 && master_) {
    m.tx_src = kTxIdle;
  } else if (p == kPhase2 && !master_) {
    m.tx_src = kTxPattern;
    m.tx_pattern = echo_seen_ ? kPatEchoConv : kPatNotReady;
  } else if (p == kPhase3a) {
    m.tx_src = kTxPattern;
    m.tx_pattern = kPatNotReady;
  } else if (p == kPhase3b && !tx_data_) {
    m.tx_src = kTxPattern;
    // A ready word is held for kReadyHold ticks once sent.
    const bool ready_word = (t.in.echo_conv && t.in.margin_entry) || (ready_run_ > 0 && ready_run_ < kReadyHold);
    m.tx_pattern = own_marker_ ? kPatMarker : (ready_word ? kPatReady : kPatNotReady);
  } else if (p == kPhase3b || p == kPhase4) {
    m.tx_src = kTxData;  // the pattern field reads 0 with the data source
  }

  // Echo canceller
  m.ec_enable = master_ ? p >= kPhase1 : p >= kPhase2;
  m.ec_adapt = master_ ? (p == kPhase1 || full_duplex) : (p == kPhase2 || full_duplex);
  // A master's dither stage adapts on the equalizer's error, so the step taps learn without
  // the slave's signal in their increments.
  const bool dither_stage = master_ && p == kPhase3a && dither_;
  m.ec_err_dfe = master_ ? (p == kPhase3b || p == kPhase4 || dither_stage) : full_duplex;
  const bool own_residual =
      (master_ && (p == kPhase1 || (p == kPhase3a && !dither_))) || (!master_ && p == kPhase2);
  m.ec_gear = own_residual ? sched(gear_c, seq) : (m.ec_adapt && m.ec_err_dfe ? 3 : 0);

  // Receive-alone stages
  const bool stages = receive_alone();
  const bool adapt_stage = stages && stage_ == kAdapt;
  if (stages) {
    m.agc_acquire = stage_ == kAcquire;
    m.norm_latch = stage_ == kLatch;
    m.agc_track = adapt_stage;
  }

  // Equalizer, detector and loop
  const bool eq_full_duplex = master_ ? (p == kPhase3b || p == kPhase4) : full_duplex;
  m.ffe_adapt = m.fbf_adapt = m.g_adapt = adapt_stage || eq_full_duplex || dither_stage;
  if (adapt_stage) {
    m.dfe_gear = m.tloop_gear = sched(gear_s, seq);
  } else if ((p == kPhase2 && !master_) || full_duplex) {
    m.dfe_gear = m.tloop_gear = 3;
  }
  m.burst_arm = eq_full_duplex;
  if (p == kPhase1 && master_) {
    bool acquiring = entered_phase || !t.agc_done_c;
    m.agc_acquire = acquiring;
    m.agc_track = !acquiring;
  }
  if ((p == kPhase2 && !master_) || full_duplex) m.agc_track = 1;
  const bool slave_p2 = p == kPhase2 && !master_;
  m.atten_from_g = (adapt_stage && sched(gear_s, seq) >= 2) || slave_p2 || full_duplex;
  const bool handed_over = adapt_stage && !entered_stage && handed_;
  m.ted_sel = handed_over || slave_p2 || full_duplex ? (seq.track_mm_z ? 1 : 2) : 0;
  m.ec_step_en = master_ && ((p == kPhase3a && dither_) || p == kPhase3b || p == kPhase4);
  // The steps wait for the canceller's learning hold, and never start on the tick that starts
  // the stage.
  m.tloop_dither = master_ && p == kPhase3a && dither_ && !entered_stage && t.dither_lead_done;
  // A master's loop waits for its programmed gear of the stage (3 acts as 2) and stays off in
  // phase 3A.
  const bool master_stage_loop = !master_ || (m.tloop_gear >= std::min(seq.master_loop_gear, 2));
  m.tloop_enable = (adapt_stage && master_stage_loop) || (p == kPhase2 && !master_) ||
                   (p == kPhase3a && !master_) || p == kPhase3b || p == kPhase4;
  m.tloop_flywheel = p == kPhase2 && !master_;
  // The integrator holds the estimate from the handover to the end of the stage, and a
  // master's integrator never runs.
  m.tloop_int_freeze = master_ || handed_over;
  const bool ready_sent = p == kPhase3b && m.tx_src == kTxPattern && m.tx_pattern == kPatReady;
  ready_run_ = ready_sent ? std::min(ready_run_ + 1, kReadyRunMax) : 0;
  mode_ = m;
  out_.mode = m;
  out_.data_mode = p == kPhase4;
}

// ONE CLOCK
SeqOut SeqModel::clock(const SeqIn& in, const Cfg& cfg) {
  const int64_t c = cycle_++;
  const bool data_mode = out_.data_mode;  // o_data_mode in this cycle
  out_.retrain_evt = false;
  out_.data_up_evt = false;
  out_.slice_switch = false;

  // Tick of the previous cycle's i_rx_valid
  if (tick_pending_) {
    tick_pending_ = false;
    tick(sample_, cfg);
  }

  // Pulses wait for a tick
  held_retrain_ = held_retrain_ || in.retrain_cmd;
  // A constellation apply drains only when o_data_mode is high in its own cycle, the sample that the
  // stream takes. The rate apply that comes with it in that cycle drains with it.
  held_apply_ = held_apply_ || (in.apply && !in.const_apply) || (in.const_apply && !data_mode);
  held_drain_apply_ = held_drain_apply_ || (in.const_apply && data_mode);
  held_overrun_ = held_overrun_ || in.realign_overrun;
  held_burst_limit_ = held_burst_limit_ || in.burst_limit;

  if (in.bits_valid) {
    bit(in.bits & 1, in.bits_idx);
    newest_bits_idx_ = in.bits_idx & 0xff;
  }

  if (in.rx_valid) {
    const CfgSeq& seq = cfg.seq;
    Sample& t = sample_;
    t.in = in;
    t.retrain_cmd = held_retrain_;
    t.apply = held_apply_;
    t.drain_apply = held_drain_apply_;
    t.overrun = held_overrun_;
    t.burst_limit = held_burst_limit_;
    held_retrain_ = held_apply_ = held_drain_apply_ = held_overrun_ = held_burst_limit_ = false;
    t.bits_idx = newest_bits_idx_;
    t.c = c_;
    t.s = s_;
    t.gear_c = c_;
    t.gear_s = s_;
    t.quiet_done = c_ >= seq.quiet_time;
    t.p1_done = c_ >= seq.p1_time;
    t.p1_limit = c_ >= seq.p1_limit;
    t.p2_limit = c_ >= seq.p2_limit;
    t.p3a_done = c_ >= seq.p3a_time;
    t.p3b_limit = c_ >= seq.p3b_limit;
    t.agc_done_s = s_ >= seq.agc_time;
    t.agc_done_c = c_ >= seq.agc_time;
    t.handover_s = s_ >= seq.handover_time;
    t.handover_limit_s = s_ >= seq.handover_limit;
    t.steady = steady_count_ >= seq.freq_window;
    t.settle_done = settle_count_ >= seq.settle_time;
    t.dither_limit = s_ >= seq.p3b_limit;
    t.quiet_hold_limit = c_ == kCountMax || c_ >= static_cast<int>(seq.quiet_time) + static_cast<int>(seq.p2_limit);
    t.wait_limit = s_ >= seq.quiet_time;
    t.dither_lead_done = s_ >= (cfg.ec.step_learn_hold << kLearnHoldUnit);
    t.ready_count_done = ready_count_ >= seq.ready_count;
    t.margin_count_done = margin_low_ >= seq.margin_time;
    t.margin_aged = margin_age_ >= cfg.mon.los_time;
    t.words_absent = absent_count_ >= kOpenLimit;
    tick_pending_ = true;
  }

  if (switch_pulse_at_ == c + 1) {
    out_.slice_switch = true;
    out_.slice_switch_idx = switch_idx_;
  }
  return out_;
}

}  // namespace gdf_tlm
