// Packing of the configuration and mode structs.
#include "gdf_tlm_types.h"

namespace gdf_tlm {

namespace {

uint64_t bits_of(int value) { return static_cast<uint64_t>(static_cast<int64_t>(value)); }

void set(Packed& packed, const std::string& path, int value, int width) {
  packed.set(path, bits_of(value) & ((uint64_t{1} << width) - 1));
}

}  // namespace

Bits pack(const Package& package, const Cfg& cfg) {
  Packed p(package, "cfg_t");
  auto field = [&](const std::string& path, int value) {
    for (const Field& f : package.fields("cfg_t"))
      if (f.path == path) return set(p, path, value, f.width);
    p.set(path, 0);  // throws for a name the package lacks
  };

  // COMMON, TRANSMITTER, FRONT END, AGC
  field("common.master", cfg.common.master);
  field("common.rate", cfg.common.rate);
  field("common.data_const", cfg.common.data_const);
  field("tx.gain", cfg.tx.gain);
  field("rxfe.sample_phase", cfg.rxfe.sample_phase);
  field("rxfe.dc_shift", cfg.rxfe.dc_shift);
  field("rxfe.power_shift", cfg.rxfe.power_shift);
  field("agc.power_target", cfg.agc.power_target);
  field("agc.hysteresis", cfg.agc.hysteresis);
  field("agc.interval", cfg.agc.interval);
  field("agc.norm_target", cfg.agc.norm_target);
  field("agc.index_hysteresis", cfg.agc.index_hysteresis);
  field("agc.level_enable", cfg.agc.level_enable);
  field("agc.level_shift", cfg.agc.level_shift);
  field("agc.level_window", cfg.agc.level_window);
  field("agc.level_coarse", cfg.agc.level_coarse);
  field("agc.level_settle", cfg.agc.level_settle);

  // ECHO CANCELLER
  for (int gear = 0; gear < 4; ++gear)
    field("ec.mu_shift_" + std::to_string(gear), cfg.ec.mu_shift[gear]);
  field("ec.leak_shift", cfg.ec.leak_shift);
  field("ec.leak_interval", cfg.ec.leak_interval);
  field("ec.err_clip", cfg.ec.err_clip);
  field("ec.step_boost_count", cfg.ec.step_boost_count);
  field("ec.step_boost_gear", cfg.ec.step_boost_gear);
  field("ec.step_learn_window", cfg.ec.step_learn_window);
  field("ec.step_learn_shift", cfg.ec.step_learn_shift);
  field("ec.step_learn_hold", cfg.ec.step_learn_hold);
  field("ec.step_leak_shift", cfg.ec.step_leak_shift);
  field("ec.step_leak_interval", cfg.ec.step_leak_interval);
  field("ec.settle_max", cfg.ec.settle_max);
  field("ec.settle_time", cfg.ec.settle_time);

  // EQUALIZER
  for (int gear = 0; gear < 4; ++gear) {
    field("dfe.ffe_mu_shift_" + std::to_string(gear), cfg.dfe.ffe_mu_shift[gear]);
    field("dfe.fbf_mu_shift_" + std::to_string(gear), cfg.dfe.fbf_mu_shift[gear]);
    field("dfe.g_mu_shift_" + std::to_string(gear), cfg.dfe.g_mu_shift[gear]);
  }
  field("dfe.leak_shift", cfg.dfe.leak_shift);
  field("dfe.leak_interval", cfg.dfe.leak_interval);
  field("dfe.settle_max", cfg.dfe.settle_max);
  field("dfe.settle_time", cfg.dfe.settle_time);
  field("dfe.g_init", cfg.dfe.g_init);
  field("dfe.err_large", cfg.dfe.err_large);

  // TIMING
  field("ted.mm_negate", cfg.ted.mm_negate);
  field("ted.mm_shift", cfg.ted.mm_shift);
  field("ted.eq_negate", cfg.ted.eq_negate);
  field("ted.eq_shift", cfg.ted.eq_shift);
  field("ted.beta_slew", cfg.ted.beta_slew);
  std::vector<uint32_t> table(8, 0u);
  for (int i = 0; i < 16; ++i)
    table[i / 2] |= (static_cast<uint32_t>(cfg.ted.beta_table[i]) & 0xffffu) << (16 * (i % 2));
  p.set_wide("ted.beta_table", table);
  for (int gear = 0; gear < 4; ++gear) {
    field("tloop.kp_shift_" + std::to_string(gear), cfg.tloop.kp_shift[gear]);
    field("tloop.ki_shift_" + std::to_string(gear), cfg.tloop.ki_shift[gear]);
  }
  field("tloop.dead_band", cfg.tloop.dead_band);
  field("tloop.min_step_interval", cfg.tloop.min_step_interval);
  field("tloop.freq_limit", cfg.tloop.freq_limit);
  field("tloop.dither_steps", cfg.tloop.dither_steps);
  field("tloop.dither_interval", cfg.tloop.dither_interval);

  // SEQUENCER
  field("seq.quiet_time", cfg.seq.quiet_time);
  field("seq.p1_time", cfg.seq.p1_time);
  field("seq.p1_limit", cfg.seq.p1_limit);
  field("seq.p2_limit", cfg.seq.p2_limit);
  field("seq.p3a_time", cfg.seq.p3a_time);
  field("seq.p3b_limit", cfg.seq.p3b_limit);
  field("seq.agc_time", cfg.seq.agc_time);
  field("seq.gear_time_1", cfg.seq.gear_time_1);
  field("seq.gear_time_2", cfg.seq.gear_time_2);
  field("seq.gear_time_3", cfg.seq.gear_time_3);
  field("seq.handover_time", cfg.seq.handover_time);
  field("seq.ready_count", cfg.seq.ready_count);
  field("seq.margin_time", cfg.seq.margin_time);
  field("seq.track_mm_z", cfg.seq.track_mm_z);
  field("seq.settle_time", cfg.seq.settle_time);
  field("seq.freq_window", cfg.seq.freq_window);
  field("seq.freq_band", cfg.seq.freq_band);
  field("seq.handover_limit", cfg.seq.handover_limit);
  field("seq.master_loop_gear", cfg.seq.master_loop_gear);

  // MONITOR
  field("mon.mse_shift", cfg.mon.mse_shift);
  field("mon.margin_mse", cfg.mon.margin_mse);
  field("mon.echo_ratio", cfg.mon.echo_ratio);
  field("mon.los_level", cfg.mon.los_level);
  field("mon.los_time", cfg.mon.los_time);
  field("mon.burst_window", cfg.mon.burst_window);
  field("mon.burst_count", cfg.mon.burst_count);
  field("mon.burst_limit", cfg.mon.burst_limit);
  field("mon.power_shift", cfg.mon.power_shift);
  field("mon.entry_guard", cfg.mon.entry_guard);
  return p.bits();
}

Bits pack(const Package& package, const Mode& mode) {
  Packed p(package, "mode_t");
  auto field = [&](const std::string& path, int value) {
    for (const Field& f : package.fields("mode_t"))
      if (f.path == path) return set(p, path, value, f.width);
    p.set(path, 0);
  };
  field("phase", mode.phase);
  field("master", mode.master);
  field("loop_timed", mode.loop_timed);
  field("tx_src", mode.tx_src);
  field("tx_pattern", mode.tx_pattern);
  field("rx_invert", mode.rx_invert);
  field("ec_enable", mode.ec_enable);
  field("ec_adapt", mode.ec_adapt);
  field("ec_err_dfe", mode.ec_err_dfe);
  field("ec_gear", mode.ec_gear);
  field("ec_step_en", mode.ec_step_en);
  field("ffe_adapt", mode.ffe_adapt);
  field("fbf_adapt", mode.fbf_adapt);
  field("g_adapt", mode.g_adapt);
  field("dfe_gear", mode.dfe_gear);
  field("burst_arm", mode.burst_arm);
  field("agc_acquire", mode.agc_acquire);
  field("agc_track", mode.agc_track);
  field("atten_from_g", mode.atten_from_g);
  field("norm_latch", mode.norm_latch);
  field("ted_sel", mode.ted_sel);
  field("tloop_enable", mode.tloop_enable);
  field("tloop_flywheel", mode.tloop_flywheel);
  field("tloop_int_freeze", mode.tloop_int_freeze);
  field("tloop_dither", mode.tloop_dither);
  field("tloop_gear", mode.tloop_gear);
  return p.bits();
}

Cfg unpack_cfg(const Package& package, const Bits& bits) {
  const std::vector<Field>& fields = package.fields("cfg_t");
  auto get = [&](const std::string& path) -> int {
    for (const Field& f : fields)
      if (f.path == path) return static_cast<int>(bits.get(f.offset, f.width));
    throw std::runtime_error("no field " + path + " in cfg_t");
  };
  Cfg cfg;
  // COMMON, TRANSMITTER, FRONT END, AGC
  cfg.common.master = get("common.master");
  cfg.common.rate = get("common.rate");
  cfg.common.data_const = get("common.data_const");
  cfg.tx.gain = get("tx.gain");
  cfg.rxfe.sample_phase = get("rxfe.sample_phase");
  cfg.rxfe.dc_shift = get("rxfe.dc_shift");
  cfg.rxfe.power_shift = get("rxfe.power_shift");
  cfg.agc.power_target = get("agc.power_target");
  cfg.agc.hysteresis = get("agc.hysteresis");
  cfg.agc.interval = get("agc.interval");
  cfg.agc.norm_target = get("agc.norm_target");
  cfg.agc.index_hysteresis = get("agc.index_hysteresis");
  cfg.agc.level_enable = get("agc.level_enable");
  cfg.agc.level_shift = get("agc.level_shift");
  cfg.agc.level_window = get("agc.level_window");
  cfg.agc.level_coarse = get("agc.level_coarse");
  cfg.agc.level_settle = get("agc.level_settle");
  // ECHO CANCELLER
  for (int gear = 0; gear < 4; ++gear)
    cfg.ec.mu_shift[gear] = get("ec.mu_shift_" + std::to_string(gear));
  cfg.ec.leak_shift = get("ec.leak_shift");
  cfg.ec.leak_interval = get("ec.leak_interval");
  cfg.ec.err_clip = get("ec.err_clip");
  cfg.ec.step_boost_count = get("ec.step_boost_count");
  cfg.ec.step_boost_gear = get("ec.step_boost_gear");
  cfg.ec.step_learn_window = get("ec.step_learn_window");
  cfg.ec.step_learn_shift = get("ec.step_learn_shift");
  cfg.ec.step_learn_hold = get("ec.step_learn_hold");
  cfg.ec.step_leak_shift = get("ec.step_leak_shift");
  cfg.ec.step_leak_interval = get("ec.step_leak_interval");
  cfg.ec.settle_max = get("ec.settle_max");
  cfg.ec.settle_time = get("ec.settle_time");
  // EQUALIZER
  for (int gear = 0; gear < 4; ++gear) {
    cfg.dfe.ffe_mu_shift[gear] = get("dfe.ffe_mu_shift_" + std::to_string(gear));
    cfg.dfe.fbf_mu_shift[gear] = get("dfe.fbf_mu_shift_" + std::to_string(gear));
    cfg.dfe.g_mu_shift[gear] = get("dfe.g_mu_shift_" + std::to_string(gear));
  }
  cfg.dfe.leak_shift = get("dfe.leak_shift");
  cfg.dfe.leak_interval = get("dfe.leak_interval");
  cfg.dfe.settle_max = get("dfe.settle_max");
  cfg.dfe.settle_time = get("dfe.settle_time");
  cfg.dfe.g_init = get("dfe.g_init");
  cfg.dfe.err_large = get("dfe.err_large");
  // TIMING
  cfg.ted.mm_negate = get("ted.mm_negate");
  cfg.ted.mm_shift = get("ted.mm_shift");
  cfg.ted.eq_negate = get("ted.eq_negate");
  cfg.ted.eq_shift = get("ted.eq_shift");
  cfg.ted.beta_slew = get("ted.beta_slew");
  for (int gear = 0; gear < 4; ++gear) {
    cfg.tloop.kp_shift[gear] = get("tloop.kp_shift_" + std::to_string(gear));
    cfg.tloop.ki_shift[gear] = get("tloop.ki_shift_" + std::to_string(gear));
  }
  cfg.tloop.dead_band = get("tloop.dead_band");
  cfg.tloop.min_step_interval = get("tloop.min_step_interval");
  cfg.tloop.freq_limit = get("tloop.freq_limit");
  cfg.tloop.dither_steps = get("tloop.dither_steps");
  cfg.tloop.dither_interval = get("tloop.dither_interval");
  // SEQUENCER
  cfg.seq.quiet_time = get("seq.quiet_time");
  cfg.seq.p1_time = get("seq.p1_time");
  cfg.seq.p1_limit = get("seq.p1_limit");
  cfg.seq.p2_limit = get("seq.p2_limit");
  cfg.seq.p3a_time = get("seq.p3a_time");
  cfg.seq.p3b_limit = get("seq.p3b_limit");
  cfg.seq.agc_time = get("seq.agc_time");
  cfg.seq.gear_time_1 = get("seq.gear_time_1");
  cfg.seq.gear_time_2 = get("seq.gear_time_2");
  cfg.seq.gear_time_3 = get("seq.gear_time_3");
  cfg.seq.handover_time = get("seq.handover_time");
  cfg.seq.ready_count = get("seq.ready_count");
  cfg.seq.margin_time = get("seq.margin_time");
  cfg.seq.track_mm_z = get("seq.track_mm_z");
  cfg.seq.settle_time = get("seq.settle_time");
  cfg.seq.freq_window = get("seq.freq_window");
  cfg.seq.freq_band = get("seq.freq_band");
  cfg.seq.handover_limit = get("seq.handover_limit");
  cfg.seq.master_loop_gear = get("seq.master_loop_gear");
  // MONITOR
  cfg.mon.mse_shift = get("mon.mse_shift");
  cfg.mon.margin_mse = get("mon.margin_mse");
  cfg.mon.echo_ratio = get("mon.echo_ratio");
  cfg.mon.los_level = get("mon.los_level");
  cfg.mon.los_time = get("mon.los_time");
  cfg.mon.burst_window = get("mon.burst_window");
  cfg.mon.burst_count = get("mon.burst_count");
  cfg.mon.burst_limit = get("mon.burst_limit");
  cfg.mon.power_shift = get("mon.power_shift");
  cfg.mon.entry_guard = get("mon.entry_guard");
  for (const Field& f : fields) {
    if (f.path != "ted.beta_table") continue;
    for (int i = 0; i < 16; ++i)
      cfg.ted.beta_table[i] = static_cast<int16_t>(bits.get(f.offset + 16 * i, 16));
  }
  return cfg;
}

Mode unpack_mode(const Package& package, const Bits& bits) {
  const std::vector<Field>& fields = package.fields("mode_t");
  auto get = [&](const std::string& path) -> int {
    for (const Field& f : fields)
      if (f.path == path) return static_cast<int>(bits.get(f.offset, f.width));
    throw std::runtime_error("no field " + path + " in mode_t");
  };
  Mode mode;
  mode.phase = get("phase");
  mode.master = get("master");
  mode.loop_timed = get("loop_timed");
  mode.tx_src = get("tx_src");
  mode.tx_pattern = get("tx_pattern");
  mode.rx_invert = get("rx_invert");
  mode.ec_enable = get("ec_enable");
  mode.ec_adapt = get("ec_adapt");
  mode.ec_err_dfe = get("ec_err_dfe");
  mode.ec_gear = get("ec_gear");
  mode.ec_step_en = get("ec_step_en");
  mode.ffe_adapt = get("ffe_adapt");
  mode.fbf_adapt = get("fbf_adapt");
  mode.g_adapt = get("g_adapt");
  mode.dfe_gear = get("dfe_gear");
  mode.burst_arm = get("burst_arm");
  mode.agc_acquire = get("agc_acquire");
  mode.agc_track = get("agc_track");
  mode.atten_from_g = get("atten_from_g");
  mode.norm_latch = get("norm_latch");
  mode.ted_sel = get("ted_sel");
  mode.tloop_enable = get("tloop_enable");
  mode.tloop_flywheel = get("tloop_flywheel");
  mode.tloop_int_freeze = get("tloop_int_freeze");
  mode.tloop_dither = get("tloop_dither");
  mode.tloop_gear = get("tloop_gear");
  return mode;
}

}  // namespace gdf_tlm
