// Cycle-driven composition of the unit models into the datapath of one end.
#include "gdf_tlm_instance.h"

namespace gdf_tlm {

namespace {

constexpr int kRxfeSymStrobe = 1;   // o_sym_strobe after the selected ADC strobe
constexpr int kRxfeLatency = 13;    // o_rx_valid after the selected ADC strobe
constexpr int kRxfePowerLatency = 5;
constexpr int kTxSymLatency = 4;    // o_sym_valid after the phase-2 strobe
constexpr int kTedLatency = 4;
constexpr int kTedBetaLatency = 2;
constexpr int kAgcShiftLatency = 7;
constexpr int kAgcIndexLatency = 6;

template <typename Queue>
bool due(const Queue& queue, uint64_t cycle) {
  return !queue.empty() && queue.front().cycle == cycle;
}

}  // namespace

void InstanceModel::reset() {
  tx_.reset();
  rxfe_.reset();
  agc_.reset();
  ec_.reset();
  dfe_.reset(0);
  ted_.reset();
  tloop_.reset();
  strobe_pending_ = false;
  tx_symbols_.clear();
  rx_symbols_.clear();
  sym_strobes_.clear();
  adc_power_.clear();
  residuals_.clear();
  residual_passes_.clear();
  decisions_.clear();
  errors_.clear();
  shifts_.clear();
  beta_indexes_.clear();
  beta_settled_due_.clear();
  beta_settled_ = false;
  freq_late_ = 0;
  adc_power_now_ = 0;
  norm_shift_ = 4;
  beta_index_ = 0;
  g_now_ = 0;
  g_exp_now_ = 0;
  loop_ = TloopOut();
  passes_ = 0;
  seq_.reset();
  mon_.reset();
  seq_out_ = SeqOut();
  mon_out_ = MonOut();
  stream_out_ = StreamOut();
  mon_out_.snr = MonModel::snr_of(0xffff, kPam2);
  tx_active_ = false;
  overruns_.clear();
  snap_data_.clear();
}

InstanceOut InstanceModel::clock(const InstanceIn& in) {
  InstanceOut out;
  const uint64_t c = cycle_++;
  if (in.reset) {
    // The stream's output register runs on the hard reset only.
    StreamIn stream_in;
    stream_in.rst_n = !in.hard_reset;
    stream_in.dp_rst_n = false;
    StreamOut kept = stream_.clock(stream_in);
    reset();
    stream_out_ = kept;
    dfe_.reset(in.cfg.dfe.g_init);
    return out;
  }
  const Cfg& cfg = in.cfg;
  const Mode& mode = closed_loop_ ? seq_out_.mode : in.mode;
  const bool freeze = closed_loop_ ? mon_out_.burst_active : in.freeze;
  const bool g_release = closed_loop_ ? mon_out_.g_release : in.g_release;
  const bool snap_hold = closed_loop_ ? mon_out_.snap_hold : in.snap_hold;
  const bool slice_switch = closed_loop_ ? seq_out_.slice_switch : in.slice_switch;
  const int slice_switch_idx = closed_loop_ ? seq_out_.slice_switch_idx : in.slice_switch_idx;
  out.mode = mode;
  out.data_mode = seq_out_.data_mode;
  out.slice_switch = slice_switch;
  out.monitor = mon_out_;

  // PORT VALUES OF THIS CYCLE
  if (due(adc_power_, c)) {
    adc_power_now_ = adc_power_.front().value;
    adc_power_.pop_front();
  }
  if (due(shifts_, c)) {
    norm_shift_ = shifts_.front().value;
    shifts_.pop_front();
  }
  if (due(beta_indexes_, c)) {
    beta_index_ = beta_indexes_.front().value;
    beta_indexes_.pop_front();
  }
  if (due(beta_settled_due_, c)) {
    beta_settled_ = beta_settled_due_.front().value;
    beta_settled_due_.pop_front();
  }
  out.beta_settled = beta_settled_;
  out.pga_code = agc_.pga_code();
  out.norm_shift = norm_shift_;
  out.beta_index = beta_index_;

  // STREAM PORTS OF THIS CYCLE
  StreamIn stream_in;
  stream_in.mode = mode;
  stream_in.data_mode = seq_out_.data_mode;
  stream_in.tx_open = tx_.open(mode);
  stream_in.const_apply = in.const_apply;
  stream_in.tx_tvalid = in.tx_tvalid;
  stream_in.tx_tdata = in.tx_tdata;
  stream_in.rx_tready = in.rx_tready;
  stream_in.suspect = mon_out_.suspect;
  StreamLevels fifo = stream_.levels(stream_in);
  out.tx_tready = fifo.tx_tready;
  const bool txd_valid = closed_loop_ ? fifo.txd_valid : in.txd_valid;
  const int txd_data = closed_loop_ ? fifo.txd_data : in.txd_data;

  // TRANSMITTER: a strobe last cycle is mapped with this cycle's mode and FIFO head
  if (strobe_pending_) {
    strobe_pending_ = false;
    TxStrobe s = tx_.strobe(mode, cfg, txd_valid, txd_data);
    out.txd_pop = s.pop;
    if (s.mapped) tx_symbols_.push_back({c - 1 + kTxSymLatency, s});
  }
  if (in.dac_strobe) {
    strobe_pending_ = true;
    out.dac_taken = true;
    out.dac = tx_.next_word();
  }

  // TIMING LOOP OUTPUTS OF THIS CYCLE
  out.phase_req = loop_.phase_req;
  out.phase_dir = loop_.phase_dir;
  out.step_done = loop_.step_done;
  out.realign = loop_.realign;
  out.realign_dir = loop_.realign_dir;
  out.dither_done = loop_.dither_done;
  out.phase_count = loop_.phase_count;
  const int64_t freq_now = freq_late_;
  freq_late_ = loop_.freq;

  // ECHO CANCELLER, in its order within a cycle
  bool rx_now = due(rx_symbols_, c);
  bool dec_now = !decisions_.empty() && decisions_.front() == c;
  bool res_now = due(residuals_, c);
  if (out.step_done) ec_.step_done(static_cast<int64_t>(c), mode, cfg.ec, out.phase_dir);
  if (out.realign) ec_.realign(out.realign_dir);
  DfeDecision decision;
  if (dec_now) {
    decisions_.pop_front();
    decision = dfe_.take();
    out.dec_valid = true;
    out.decision = decision;
    g_now_ = decision.g;
    g_exp_now_ = decision.g_exp;
    ec_.dfe_error(static_cast<int64_t>(c), decision.idx, decision.err, decision.err_large, decision.g_exp,
                  norm_shift_, cfg.ec, freeze);
  }
  if (res_now) {
    out.res_valid = true;
    out.residual = residuals_.front().value;
    ec_.residual_out(residual_passes_.front(), freeze);
  }
  RxfeOut rx;
  if (rx_now) {
    rx = rx_symbols_.front().value;
    rx_symbols_.pop_front();
    out.rx_valid = true;
    out.rx_sample = rx.sample;
    EcPass pass = ec_.receive(static_cast<int64_t>(c), rx.sample, mode, cfg.ec, freeze, snap_hold);
    if (pass.overrun) overruns_.push_back(c + 1);
    residuals_.push_back({c + kEcResLatency, pass.residual});
    residual_passes_.push_back(passes_++);
  }
  if (due(tx_symbols_, c)) {
    out.tx_sym = true;
    out.tx_level = tx_symbols_.front().value.level;
    tx_active_ = tx_symbols_.front().value.data_active;
    ec_.transmit(out.tx_level);
    tx_symbols_.pop_front();
  }

  // EQUALIZER
  if (slice_switch) dfe_.slice_switch(static_cast<int64_t>(c), slice_switch_idx, cfg.common.data_const);
  if (res_now) {
    int idx = static_cast<int>(residual_passes_.front() & 0xff);
    const int64_t residual = equalizer_input ? equalizer_input(residuals_.front().value) : residuals_.front().value;
    const GainSteer steer = agc_.steer();
    DfeModel::Start start = dfe_.residual(static_cast<int64_t>(c), residual, idx, norm_shift_, mode, cfg, freeze,
                                          snap_hold, g_release, steer.active ? (steer.up ? 1 : -1) : 0);
    if (start.decides) decisions_.push_back(c + kDfeDecLatency);
    residuals_.pop_front();
    residual_passes_.pop_front();
  }

  // TIMING ERROR DETECTOR AND LOOP
  if (dec_now) {
    TedOut te = ted_.decision(decision.level, decision.x_cursor, decision.z, decision.cm1, beta_index_, mode, cfg);
    errors_.push_back({c + kTedLatency, te});
    beta_settled_due_.push_back({c + kTedBetaLatency, te.beta_settled});
  }
  TloopIn loop_in;
  loop_in.rx_valid = rx_now;
  loop_in.freeze = freeze;
  loop_in.phase_ack = in.phase_ack;
  if (due(errors_, c)) {
    loop_in.te_valid = true;
    loop_in.te = errors_.front().value.te;
    out.te_valid = true;
    out.te = loop_in.te;
    errors_.pop_front();
  }
  loop_ = tloop_.clock(loop_in, timing_mode ? timing_mode(mode) : mode, cfg);

  // AGC
  if (rx_now) {
    AgcTick tick = agc_.tick(mode, cfg, adc_power_now_, static_cast<int>(g_now_));
    beta_indexes_.push_back({c + kAgcIndexLatency, tick.beta_index});
    if (mode.phase == kPhaseQuiet) shifts_.push_back({c + 2, 4});
  }
  if (!sym_strobes_.empty() && sym_strobes_.front() == c) {
    sym_strobes_.pop_front();
    agc_.sym_strobe();
  }
  if (res_now && agc_.residual(out.residual, mode, cfg, static_cast<int>(g_now_), freeze)) {
    shifts_.push_back({c + kAgcShiftLatency, agc_.pending_shift()});
    agc_.land_shift();
  }

  // SEQUENCER, MONITOR AND RECEIVE BITS
  if (closed_loop_) {
    stream_in.txd_pop = out.txd_pop;
    stream_in.dec_valid = dec_now;
    stream_in.dec_level = decision.level;
    stream_in.dec_idx = decision.idx;
    stream_in.dec_data_const = decision.data_const;
    stream_in.data_const = decision.constellation;
    const StreamOut bits = stream_out_;
    MonIn mon_in;
    mon_in.rx_valid = rx_now;
    mon_in.rx_sample = out.rx_sample;
    mon_in.res_valid = res_now;
    mon_in.residual = out.residual;
    mon_in.adc_valid = in.adc_valid;
    mon_in.adc_data = in.adc_data;
    mon_in.dec_valid = dec_now;
    mon_in.err = decision.err;
    mon_in.x_cursor = decision.x_cursor;
    mon_in.err_large = decision.err_large;
    mon_in.dec_data_const = decision.data_const;
    mon_in.g_exp = decision.g_exp;
    mon_in.norm_shift = norm_shift_;
    SeqIn seq_in;
    seq_in.rx_valid = rx_now;
    seq_in.rx_idx = rx.idx;
    seq_in.bits_valid = bits.rx_bits_valid;
    seq_in.bits = sequencer_bits && bits.rx_bits_valid ? sequencer_bits(bits.rx_bits) : bits.rx_bits;
    seq_in.bits_idx = bits.rx_bits_idx;
    seq_in.echo_conv = mon_out_.echo_conv;
    seq_in.margin_ok = mon_out_.margin_ok;
    seq_in.margin_entry = mon_out_.margin_entry;
    seq_in.los = mon_out_.los;
    seq_in.burst_limit = mon_out_.burst_limit;
    seq_in.realign_overrun = !overruns_.empty() && overruns_.front() == c;
    if (seq_in.realign_overrun) overruns_.pop_front();
    seq_in.tx_data_active = tx_active_;
    seq_in.tx_drained = fifo.tx_drained;
    seq_in.beta_settled = out.beta_settled;
    seq_in.dither_done = out.dither_done;
    seq_in.freq = freq_now;
    seq_in.retrain_cmd = in.retrain_cmd;
    seq_in.apply = in.apply;
    seq_in.const_apply = in.const_apply;
    mon_in.dec_idx = decision.idx;
    mon_in.snap_req = in.snap_req;
    mon_in.snap_raddr = in.snap_raddr;
    if (mon_out_.snap_rd) {
      // Coefficients do not move under the hold, so the words can be taken now.
      int address = mon_out_.snap_addr;
      uint32_t ec_word = ec_.snap_word(address);
      snap_data_.push_back({c + kSnapReadLatency, {ec_word, dfe_.snap_word(address)}});
    }
    if (due(snap_data_, c)) {
      mon_in.ec_snap_data = snap_data_.front().value.first;
      mon_in.dfe_snap_data = snap_data_.front().value.second;
      snap_data_.pop_front();
    }
    mon_out_ = mon_.clock(mon_in, mode, cfg);
    seq_out_ = seq_.clock(seq_in, cfg);
    stream_out_ = stream_.clock(stream_in);
    out.stream = stream_out_;
  }

  // FRONT END
  if (in.adc_valid) {
    RxfeOut o = rxfe_.sample(in.adc_data, out.pga_code, cfg);
    if (o.valid) {
      sym_strobes_.push_back(c + kRxfeSymStrobe);
      rx_symbols_.push_back({c + kRxfeLatency, o});
      adc_power_.push_back({c + kRxfePowerLatency, o.adc_power});
    }
  }
  return out;
}

}  // namespace gdf_tlm
