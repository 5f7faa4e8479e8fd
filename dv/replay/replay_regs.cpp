// Register file shadow that turns APB writes into the model's configuration and commands.
#include "replay_regs.h"

#include <algorithm>

namespace replay {

namespace {

constexpr uint32_t kConfigRegisters[] = {
    GDF_CFG_COMMON_OFFSET,      GDF_CFG_TX_OFFSET,          GDF_CFG_RXFE_OFFSET,        GDF_CFG_AGC0_OFFSET,
    GDF_CFG_AGC1_OFFSET,        GDF_CFG_EC_MU_OFFSET,       GDF_CFG_EC_LEAK_OFFSET,     GDF_CFG_EC_CLIP_OFFSET,
    GDF_CFG_FFE_MU_OFFSET,      GDF_CFG_FBF_MU_OFFSET,      GDF_CFG_G_MU_OFFSET,        GDF_CFG_DFE_LEAK_OFFSET,
    GDF_CFG_DFE_OFFSET,         GDF_CFG_TED_OFFSET,         GDF_CFG_KP_OFFSET,          GDF_CFG_KI_OFFSET,
    GDF_CFG_TLOOP_OFFSET,       GDF_CFG_QUIET_TIME_OFFSET,  GDF_CFG_P1_TIME_OFFSET,     GDF_CFG_P1_LIMIT_OFFSET,
    GDF_CFG_P2_LIMIT_OFFSET,    GDF_CFG_P3A_TIME_OFFSET,    GDF_CFG_P3B_LIMIT_OFFSET,   GDF_CFG_AGC_TIME_OFFSET,
    GDF_CFG_GEAR_TIME1_OFFSET,  GDF_CFG_GEAR_TIME2_OFFSET,  GDF_CFG_GEAR_TIME3_OFFSET,  GDF_CFG_HANDOVER_TIME_OFFSET,
    GDF_CFG_READY_COUNT_OFFSET, GDF_CFG_MARGIN_TIME_OFFSET, GDF_CFG_MON0_OFFSET,        GDF_CFG_MON1_OFFSET,
    GDF_CFG_LOS_OFFSET,         GDF_CFG_BURST_LIMIT_OFFSET, GDF_CFG_SEQ_OFFSET,         GDF_CFG_EC_STEP_OFFSET,
    GDF_CFG_EC_STEP_WINDOW_OFFSET, GDF_CFG_DITHER_OFFSET,   GDF_CFG_SETTLE_TIME_OFFSET,
    GDF_CFG_FREQ_HOLD_OFFSET,   GDF_CFG_HANDOVER_LIMIT_OFFSET,
    GDF_CFG_AGC2_OFFSET,
};

constexpr uint32_t kConfigResets[] = {
    GDF_CFG_COMMON_RESET,      GDF_CFG_TX_RESET,          GDF_CFG_RXFE_RESET,        GDF_CFG_AGC0_RESET,
    GDF_CFG_AGC1_RESET,        GDF_CFG_EC_MU_RESET,       GDF_CFG_EC_LEAK_RESET,     GDF_CFG_EC_CLIP_RESET,
    GDF_CFG_FFE_MU_RESET,      GDF_CFG_FBF_MU_RESET,      GDF_CFG_G_MU_RESET,        GDF_CFG_DFE_LEAK_RESET,
    GDF_CFG_DFE_RESET,         GDF_CFG_TED_RESET,         GDF_CFG_KP_RESET,          GDF_CFG_KI_RESET,
    GDF_CFG_TLOOP_RESET,       GDF_CFG_QUIET_TIME_RESET,  GDF_CFG_P1_TIME_RESET,     GDF_CFG_P1_LIMIT_RESET,
    GDF_CFG_P2_LIMIT_RESET,    GDF_CFG_P3A_TIME_RESET,    GDF_CFG_P3B_LIMIT_RESET,   GDF_CFG_AGC_TIME_RESET,
    GDF_CFG_GEAR_TIME1_RESET,  GDF_CFG_GEAR_TIME2_RESET,  GDF_CFG_GEAR_TIME3_RESET,  GDF_CFG_HANDOVER_TIME_RESET,
    GDF_CFG_READY_COUNT_RESET, GDF_CFG_MARGIN_TIME_RESET, GDF_CFG_MON0_RESET,        GDF_CFG_MON1_RESET,
    GDF_CFG_LOS_RESET,         GDF_CFG_BURST_LIMIT_RESET, GDF_CFG_SEQ_RESET,         GDF_CFG_EC_STEP_RESET,
    GDF_CFG_EC_STEP_WINDOW_RESET, GDF_CFG_DITHER_RESET,   GDF_CFG_SETTLE_TIME_RESET,
    GDF_CFG_FREQ_HOLD_RESET,    GDF_CFG_HANDOVER_LIMIT_RESET,
    GDF_CFG_AGC2_RESET,
};

static_assert(sizeof(kConfigRegisters) == sizeof(kConfigResets), "one reset value a register");

constexpr int kMaxConst = 4;

constexpr uint32_t kBetaResets[GDF_CFG_BETA_COUNT] = {
    GDF_CFG_BETA_RESET_0,  GDF_CFG_BETA_RESET_1,  GDF_CFG_BETA_RESET_2,  GDF_CFG_BETA_RESET_3,
    GDF_CFG_BETA_RESET_4,  GDF_CFG_BETA_RESET_5,  GDF_CFG_BETA_RESET_6,  GDF_CFG_BETA_RESET_7,
    GDF_CFG_BETA_RESET_8,  GDF_CFG_BETA_RESET_9,  GDF_CFG_BETA_RESET_10, GDF_CFG_BETA_RESET_11,
    GDF_CFG_BETA_RESET_12, GDF_CFG_BETA_RESET_13, GDF_CFG_BETA_RESET_14, GDF_CFG_BETA_RESET_15,
};

}  // namespace

void RegShadow::reset() {
  words_.clear();
  for (size_t i = 0; i < sizeof(kConfigRegisters) / sizeof(kConfigRegisters[0]); ++i)
    words_[kConfigRegisters[i]] = kConfigResets[i];
  for (uint32_t n = 0; n < GDF_CFG_BETA_COUNT; ++n) words_[GDF_CFG_BETA_OFFSET(n)] = kBetaResets[n];
  const uint32_t common = words_[GDF_CFG_COMMON_OFFSET];
  active_rate_ = static_cast<int>((common & GDF_CFG_COMMON_RATE_MASK) >> GDF_CFG_COMMON_RATE_SHIFT);
  active_const_ = static_cast<int>((common & GDF_CFG_COMMON_DATA_CONST_MASK) >> GDF_CFG_COMMON_DATA_CONST_SHIFT);
  decode();
}

Commands RegShadow::write(uint32_t addr, uint32_t data) {
  Commands commands;
  addr &= 0xffcu;
  if (addr == GDF_CTRL_OFFSET) {
    if (data & GDF_CTRL_SOFT_RESET_MASK) {
      commands.soft_reset = true;
      return commands;
    }
    commands.retrain = (data & GDF_CTRL_RETRAIN_MASK) != 0;
    commands.snap_req = (data & GDF_CTRL_SNAP_REQ_MASK) != 0;
    if (data & GDF_CTRL_APPLY_MASK) {
      const uint32_t common = words_[GDF_CFG_COMMON_OFFSET];
      const int rate = static_cast<int>((common & GDF_CFG_COMMON_RATE_MASK) >> GDF_CFG_COMMON_RATE_SHIFT);
      const int constellation =
          static_cast<int>((common & GDF_CFG_COMMON_DATA_CONST_MASK) >> GDF_CFG_COMMON_DATA_CONST_SHIFT);
      commands.apply = true;
      commands.const_apply = constellation != active_const_;
      active_rate_ = rate;
      active_const_ = constellation;
      decode();
    }
    return commands;
  }
  auto word = words_.find(addr);
  if (word == words_.end()) return commands;
  if (addr == GDF_CFG_COMMON_OFFSET) {
    uint32_t constellation = (data & GDF_CFG_COMMON_DATA_CONST_MASK) >> GDF_CFG_COMMON_DATA_CONST_SHIFT;
    constellation = std::min<uint32_t>(constellation, kMaxConst);
    data = (data & ~GDF_CFG_COMMON_DATA_CONST_MASK) | (constellation << GDF_CFG_COMMON_DATA_CONST_SHIFT);
  }
  word->second = data;
  decode();
  return commands;
}

#define FIELD(reg, field) \
  static_cast<int>((words_.at(GDF_##reg##_OFFSET) & GDF_##reg##_##field##_MASK) >> GDF_##reg##_##field##_SHIFT)

void RegShadow::decode() {
  gdf_tlm::Cfg& c = cfg_;

  // COMMON, with the active rate and constellation
  c.common.master = FIELD(CFG_COMMON, MASTER);
  c.common.rate = active_rate_;
  c.common.data_const = active_const_;

  // FRONT END
  c.tx.gain = FIELD(CFG_TX, GAIN);
  c.rxfe.sample_phase = FIELD(CFG_RXFE, SAMPLE_PHASE);
  c.rxfe.dc_shift = FIELD(CFG_RXFE, DC_SHIFT);
  c.rxfe.power_shift = FIELD(CFG_RXFE, POWER_SHIFT);
  c.agc.power_target = FIELD(CFG_AGC0, POWER_TARGET);
  c.agc.hysteresis = FIELD(CFG_AGC0, HYSTERESIS);
  c.agc.interval = FIELD(CFG_AGC0, INTERVAL);
  c.agc.norm_target = FIELD(CFG_AGC1, NORM_TARGET);
  c.agc.index_hysteresis = FIELD(CFG_AGC1, INDEX_HYSTERESIS);
  c.agc.level_enable = FIELD(CFG_AGC2, LEVEL_ENABLE);
  c.agc.level_shift = FIELD(CFG_AGC2, LEVEL_SHIFT);
  c.agc.level_window = FIELD(CFG_AGC2, LEVEL_WINDOW);
  c.agc.level_coarse = FIELD(CFG_AGC2, LEVEL_COARSE);
  c.agc.level_settle = FIELD(CFG_AGC2, LEVEL_SETTLE);

  // ECHO CANCELLER
  c.ec.mu_shift = {FIELD(CFG_EC_MU, MU_SHIFT_0), FIELD(CFG_EC_MU, MU_SHIFT_1), FIELD(CFG_EC_MU, MU_SHIFT_2),
                   FIELD(CFG_EC_MU, MU_SHIFT_3)};
  c.ec.leak_shift = FIELD(CFG_EC_LEAK, LEAK_SHIFT);
  c.ec.leak_interval = FIELD(CFG_EC_LEAK, LEAK_INTERVAL);
  c.ec.step_boost_count = FIELD(CFG_EC_LEAK, BOOST_COUNT);
  c.ec.step_boost_gear = FIELD(CFG_EC_LEAK, BOOST_GEAR);
  c.ec.step_learn_shift = FIELD(CFG_EC_STEP, LEARN_SHIFT);
  c.ec.step_learn_hold = FIELD(CFG_EC_STEP, HOLD);
  c.ec.step_leak_shift = FIELD(CFG_EC_STEP, LEAK_SHIFT);
  c.ec.step_leak_interval = FIELD(CFG_EC_STEP, LEAK_INTERVAL);
  c.ec.step_learn_window = FIELD(CFG_EC_STEP_WINDOW, VALUE);
  c.ec.err_clip = FIELD(CFG_EC_CLIP, ERR_CLIP);
  c.ec.settle_max = FIELD(CFG_EC_CLIP, SETTLE_MAX);
  c.ec.settle_time = FIELD(CFG_EC_CLIP, SETTLE_TIME);

  // EQUALIZER
  c.dfe.ffe_mu_shift = {FIELD(CFG_FFE_MU, MU_SHIFT_0), FIELD(CFG_FFE_MU, MU_SHIFT_1), FIELD(CFG_FFE_MU, MU_SHIFT_2),
                        FIELD(CFG_FFE_MU, MU_SHIFT_3)};
  c.dfe.fbf_mu_shift = {FIELD(CFG_FBF_MU, MU_SHIFT_0), FIELD(CFG_FBF_MU, MU_SHIFT_1), FIELD(CFG_FBF_MU, MU_SHIFT_2),
                        FIELD(CFG_FBF_MU, MU_SHIFT_3)};
  c.dfe.g_mu_shift = {FIELD(CFG_G_MU, MU_SHIFT_0), FIELD(CFG_G_MU, MU_SHIFT_1), FIELD(CFG_G_MU, MU_SHIFT_2),
                      FIELD(CFG_G_MU, MU_SHIFT_3)};
  c.dfe.leak_shift = FIELD(CFG_DFE_LEAK, LEAK_SHIFT);
  c.dfe.leak_interval = FIELD(CFG_DFE_LEAK, LEAK_INTERVAL);
  c.dfe.settle_max = FIELD(CFG_DFE_LEAK, SETTLE_MAX);
  c.dfe.settle_time = FIELD(CFG_DFE_LEAK, SETTLE_TIME);
  c.dfe.g_init = FIELD(CFG_DFE, G_INIT);
  c.dfe.err_large = FIELD(CFG_DFE, ERR_LARGE);

  // TIMING
  c.ted.mm_negate = FIELD(CFG_TED, MM_NEGATE);
  c.ted.mm_shift = FIELD(CFG_TED, MM_SHIFT);
  c.ted.eq_negate = FIELD(CFG_TED, EQ_NEGATE);
  c.ted.eq_shift = FIELD(CFG_TED, EQ_SHIFT);
  c.ted.beta_slew = FIELD(CFG_TED, BETA_SLEW);
  for (uint32_t n = 0; n < GDF_CFG_BETA_COUNT; ++n)
    c.ted.beta_table[n] = static_cast<int16_t>(words_.at(GDF_CFG_BETA_OFFSET(n)) & GDF_CFG_BETA_VALUE_MASK);
  c.tloop.kp_shift = {FIELD(CFG_KP, SHIFT_0), FIELD(CFG_KP, SHIFT_1), FIELD(CFG_KP, SHIFT_2), FIELD(CFG_KP, SHIFT_3)};
  c.tloop.ki_shift = {FIELD(CFG_KI, SHIFT_0), FIELD(CFG_KI, SHIFT_1), FIELD(CFG_KI, SHIFT_2), FIELD(CFG_KI, SHIFT_3)};
  c.tloop.dead_band = FIELD(CFG_TLOOP, DEAD_BAND);
  c.tloop.min_step_interval = FIELD(CFG_TLOOP, MIN_STEP_INTERVAL);
  c.tloop.freq_limit = FIELD(CFG_TLOOP, FREQ_LIMIT);
  c.tloop.dither_steps = FIELD(CFG_DITHER, STEPS);
  c.tloop.dither_interval = FIELD(CFG_DITHER, INTERVAL);

  // SEQUENCER
  c.seq.quiet_time = FIELD(CFG_QUIET_TIME, VALUE);
  c.seq.p1_time = FIELD(CFG_P1_TIME, VALUE);
  c.seq.p1_limit = FIELD(CFG_P1_LIMIT, VALUE);
  c.seq.p2_limit = FIELD(CFG_P2_LIMIT, VALUE);
  c.seq.p3a_time = FIELD(CFG_P3A_TIME, VALUE);
  c.seq.p3b_limit = FIELD(CFG_P3B_LIMIT, VALUE);
  c.seq.agc_time = FIELD(CFG_AGC_TIME, VALUE);
  c.seq.gear_time_1 = FIELD(CFG_GEAR_TIME1, VALUE);
  c.seq.gear_time_2 = FIELD(CFG_GEAR_TIME2, VALUE);
  c.seq.gear_time_3 = FIELD(CFG_GEAR_TIME3, VALUE);
  c.seq.handover_time = FIELD(CFG_HANDOVER_TIME, VALUE);
  c.seq.ready_count = FIELD(CFG_READY_COUNT, VALUE);
  c.seq.margin_time = FIELD(CFG_MARGIN_TIME, VALUE);
  c.seq.track_mm_z = FIELD(CFG_SEQ, TRACK_MM_Z);
  c.seq.master_loop_gear = FIELD(CFG_SEQ, MASTER_LOOP_GEAR);
  c.seq.settle_time = FIELD(CFG_SETTLE_TIME, VALUE);
  c.seq.freq_window = FIELD(CFG_FREQ_HOLD, WINDOW);
  c.seq.freq_band = FIELD(CFG_FREQ_HOLD, BAND);
  c.seq.handover_limit = FIELD(CFG_HANDOVER_LIMIT, VALUE);

  // MONITOR
  c.mon.mse_shift = FIELD(CFG_MON0, MSE_SHIFT);
  c.mon.power_shift = FIELD(CFG_MON0, POWER_SHIFT);
  c.mon.entry_guard = FIELD(CFG_MON0, ENTRY_GUARD);
  c.mon.burst_window = FIELD(CFG_MON0, BURST_WINDOW);
  c.mon.burst_count = FIELD(CFG_MON0, BURST_COUNT);
  c.mon.margin_mse = FIELD(CFG_MON1, MARGIN_MSE);
  c.mon.echo_ratio = FIELD(CFG_MON1, ECHO_RATIO);
  c.mon.los_level = FIELD(CFG_LOS, LEVEL);
  c.mon.los_time = FIELD(CFG_LOS, TIME);
  c.mon.burst_limit = FIELD(CFG_BURST_LIMIT, VALUE);
}

#undef FIELD

}  // namespace replay
