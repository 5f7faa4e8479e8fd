#include "link_bench.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <sstream>

#include "Vgdf_top___024root.h"
#include "gdf_regs.h"

namespace linkbench {

// APB MASTER
void ApbMaster::sample(const Vgdf_top& top) {
  if (state_ != State::kAccess) return;
  if (!top.o_pready) return;
  ApbOp op = queue_.front();
  queue_.pop_front();
  state_ = State::kIdle;
  if (op.done) op.done(top.o_prdata, top.o_pslverr != 0);
}

// A bus master that is reset with the block abandons its transfers, and their callbacks never run.
void ApbMaster::drop() {
  queue_.clear();
  state_ = State::kIdle;
}

void ApbMaster::drive(Vgdf_top& top) {
  if (state_ == State::kSetup) {
    state_ = State::kAccess;
  } else if (state_ == State::kIdle && !queue_.empty()) {
    state_ = State::kSetup;
  }
  if (state_ == State::kIdle) {
    top.i_psel = 0;
    top.i_penable = 0;
    top.i_pwrite = 0;
    return;
  }
  const ApbOp& op = queue_.front();
  top.i_psel = 1;
  top.i_penable = state_ == State::kAccess;
  top.i_pwrite = op.write;
  top.i_paddr = op.addr & 0x1fff;
  top.i_pwdata = op.data;
  top.i_pstrb = op.write ? 0xf : 0x0;
  top.i_pprot = 0;
}

// SCOREBOARD
void Scoreboard::fail(const std::string& message) {
  if (failed) return;
  failed = true;
  std::ostringstream text;
  text << name << ": " << message << " at cycle " << cycle_;
  failure = text.str();
}

void Scoreboard::received(uint8_t data, uint8_t user, uint64_t cycle) {
  cycle_ = cycle;
  if (failed) return;
  if (user & 0x2) {
    ++sessions_;
    open();
  } else if (!in_session_) {
    fail("receive beat before the first beat of a session");
    return;
  }
  if (user & 0x1) ++suspect_;
  if (in_silence_) {
    count_silent(data, user);
    return;
  }
  recent_.push_back({data, user});
  if (recent_.size() > 16) recent_.pop_front();
  if (data & ~mask) {
    fail("unused upper bits of o_rx_tdata are not zero");
    return;
  }
  if (tolerate_suspect && (user & 0x1)) {
    if (!in_suspect_) {
      if (aligned_) settle_ones();
      ++suspect_gaps_;
      suspect_run_ = 0;
    }
    in_suspect_ = true;
    ++suspect_run_;
    ++unchecked_;
    return;
  }
  if (in_suspect_) {
    in_suspect_ = false;
    // each suspect beat stood for one sent symbol, data or idle
    if (aligned_) {
      start_alignment(false, suspect_run_);
    } else {
      bool session = session_start_;
      start_alignment(false, limit_ + suspect_run_ + buffer_.size());
      session_start_ = session;
    }
  }
  if (!aligned_) {
    buffer_.push_back({static_cast<uint8_t>(data & mask), user});
    try_align();
    return;
  }
  check(static_cast<uint8_t>(data & mask), user);
}

// A new receive opening. Beats accepted before the sender's last reset never arrive in it. After
// that reset the opening starts at the first beat accepted since, otherwise it may skip the beats a
// closing loses.
void Scoreboard::open() {
  size_t limit = 0;
  if (before_reset_ > 0) {
    lost_at_reset_ += before_reset_;
    expected_.erase(expected_.begin(), expected_.begin() + static_cast<long>(before_reset_));
    before_reset_ = 0;
  }
  if (!sender_reset_) limit = kInFlight + (receiver_closed_ ? static_cast<size_t>(accepted_ - closed_at_) : 0);
  // A suspect run that the closing cut short was never matched, and each of its beats stood for one sent symbol.
  if (!sender_reset_ && in_suspect_) limit += static_cast<size_t>(suspect_run_);
  sender_reset_ = false;
  receiver_closed_ = false;
  sender_closed_ = false;
  in_silence_ = false;
  in_suspect_ = false;
  start_alignment(true, limit);
}

void Scoreboard::sender_reset() {
  before_reset_ = expected_.size();
  sender_reset_ = true;
  sender_closed_ = true;
}

void Scoreboard::receiver_closed() {
  if (receiver_closed_) return;
  receiver_closed_ = true;
  closed_at_ = accepted_;
}

void Scoreboard::start_alignment(bool session, size_t limit) {
  if (session) in_session_ = true;
  session_start_ = session;
  limit_ = limit;
  aligned_ = false;
  buffer_.clear();
  ones_run_ = 0;
}

// All-ones beats received before a gap or a suspect run were the sent all-ones beats there, and
// any beyond them were idle.
void Scoreboard::settle_ones() {
  size_t need = 0;
  while (need < expected_.size() && expected_[need] == mask) ++need;
  size_t taken = std::min<size_t>(ones_run_, need);
  consume(taken);
  matched_ += taken;
  idles_ += ones_run_ - taken;
  ones_run_ = 0;
}

void Scoreboard::consume(size_t beats) {
  expected_.erase(expected_.begin(), expected_.begin() + static_cast<long>(beats));
  before_reset_ = before_reset_ > beats ? before_reset_ - beats : 0;
}

// Finds the smallest count of leading expected beats, up to the limit of this alignment, after
// which the buffered beats match with idle beats allowed in between. Leading received beats that
// match nothing are dropped and counted as wrong.
bool Scoreboard::try_align() {
  std::vector<size_t> data_at;
  for (size_t b = 0; b < buffer_.size(); ++b)
    if (buffer_[b].first != mask) data_at.push_back(b);
  if (data_at.size() < kAlignBeats) return false;

  size_t limit = std::min(expected_.size(), limit_);
  for (size_t drop = 0; drop + kAlignBeats <= data_at.size(); ++drop) {
    size_t first = drop == 0 ? 0 : data_at[drop - 1] + 1;
    for (size_t skip = 0; skip <= limit; ++skip) {
      size_t pos = skip;
      uint64_t ones = 0;
      bool good = true;
      for (size_t b = first; b < buffer_.size(); ++b) {
        uint8_t value = buffer_[b].first;
        if (value == mask) {
          ++ones;
          continue;
        }
        uint64_t need = 0;
        while (pos < expected_.size() && expected_[pos] == mask) {
          ++need;
          ++pos;
        }
        if (pos >= expected_.size() || expected_[pos] != value || ones < need) {
          good = false;
          break;
        }
        ++pos;
        ones = 0;
      }
      if (!good) continue;
      if (drop > 0) {
        std::ostringstream text;
        text << drop << " received beats matched nothing before alignment:" << std::hex;
        for (size_t k = 0; k < drop; ++k)
          text << " " << unsigned(buffer_[data_at[k]].first) << ((buffer_[data_at[k]].second & 1) ? "s" : "");
        text << "; aligned at";
        for (size_t b = first; b < buffer_.size() && b < first + 8; ++b) text << " " << unsigned(buffer_[b].first);
        error(text.str(), drop);
      }
      consume(skip);
      if (after_drop_)
        dropped_ += skip;
      else
        skipped_ += skip;
      if (session_start_) opening_skip_ += skip;
      after_drop_ = false;
      session_start_ = false;
      unchecked_at_align_ = unchecked_;
      aligned_ = true;
      std::vector<std::pair<uint8_t, uint8_t>> pending(buffer_.begin() + static_cast<long>(first), buffer_.end());
      buffer_.clear();
      ones_run_ = 0;
      for (auto& beat : pending) check(beat.first, beat.second);
      return true;
    }
  }
  if (sender_closed_ && data_at.size() >= kAlignBeats) {
    in_silence_ = true;
    for (auto& beat : buffer_) count_silent(beat.first, beat.second);
    buffer_.clear();
    return false;
  }
  if (data_at.size() > 4 * kAlignBeats) {
    std::ostringstream text;
    text << "no alignment of the receive stream with the sent beats within a skip of " << limit << "; received"
         << std::hex;
    for (size_t b = data_at.front(); b < buffer_.size(); ++b)
      text << " " << unsigned(buffer_[b].first) << ((buffer_[b].second & 1) ? "s" : "");
    text << "; sent";
    for (size_t k = 0; k < expected_.size() && k < 2 * data_at.size(); ++k) text << " " << unsigned(expected_[k]);
    fail(text.str());
  }
  return false;
}

// Once the line is silent every beat is decoded from it, so an unmarked one was never sent, idle
// values included.
void Scoreboard::count_silent(uint8_t data, uint8_t user) {
  ++silent_;
  if (!strict_silence || (user & 0x1)) return;
  if (unsent_ == 0) {
    first_unsent_cycle_ = cycle_;
    std::ostringstream text;
    text << "unmarked beat 0x" << std::hex << unsigned(data & mask) << std::dec
         << " decoded from the silent line at cycle " << cycle_;
    first_unsent = text.str();
  }
  ++unsent_;
  last_unsent_cycle_ = cycle_;
}

// At the end of a strict test, beats still waiting for an alignment after the sender closed are
// matched against what the sender has left, and any that match nothing count as never sent.
void Scoreboard::close_check() {
  if (!strict_silence || !sender_closed_ || aligned_ || in_silence_ || buffer_.empty()) return;
  size_t limit = std::min(expected_.size(), limit_);
  for (size_t skip = 0; skip <= limit; ++skip) {
    size_t pos = skip;
    bool good = true;
    for (auto& beat : buffer_) {
      if (beat.first == mask) continue;
      while (pos < expected_.size() && expected_[pos] == mask) ++pos;
      if (pos >= expected_.size() || expected_[pos] != beat.first) {
        good = false;
        break;
      }
      ++pos;
    }
    if (good) return;
  }
  for (auto& beat : buffer_) count_silent(beat.first, beat.second);
  buffer_.clear();
}

void Scoreboard::error(const std::string& message, uint64_t beats) {
  if (errors_ == 0) first_error = message + " at cycle " + std::to_string(cycle_);
  errors_ += beats;
}

bool Scoreboard::check(uint8_t data, uint8_t user) {
  if (data == mask) {
    ++ones_run_;
    return true;
  }
  size_t need = 0;
  while (need < expected_.size() && expected_[need] == mask) ++need;
  bool good = need < expected_.size() && expected_[need] == data && ones_run_ >= need;
  // After the sender's transmit direction closed, the first beat that does not match starts the
  // beats decoded from the silent line, which the receiving end gives until it closes too.
  if (!good && sender_closed_) {
    in_silence_ = true;
    count_silent(data, user);
    return true;
  }
  if (!good && tolerate_drops) {
    settle_ones();
    ++drop_gaps_;
    start_alignment(false, expected_.size());
    after_drop_ = true;
    buffer_.push_back({data, user});
    return true;
  }
  if (need >= expected_.size()) {
    fail("data beat received with nothing sent");
    return false;
  }
  // A wrong beat is counted, and the stream realigns on the beats after it.
  if (!good) {
    std::ostringstream text;
    text << "beat " << matched_ << " after alignment: expected 0x" << std::hex << unsigned(expected_[need])
         << " got 0x" << unsigned(data) << std::dec << " (idle beats " << ones_run_ << ", sent all-ones " << need
         << ")" << ((user & 1) ? ", marked suspect" : "") << "; last received" << std::hex;
    for (auto& beat : recent_) text << " " << unsigned(beat.first) << ((beat.second & 1) ? "s" : "");
    text << "; next sent";
    for (size_t k = 0; k < expected_.size() && k < 16; ++k) text << " " << unsigned(expected_[k]);
    error(text.str(), 1);
    ++error_gaps_;
    start_alignment(false, kMaxSkip);
    buffer_.push_back({data, user});
    return false;
  }
  consume(need + 1);
  matched_ += need + 1;
  idles_ += ones_run_ - need;
  ones_run_ = 0;
  return true;
}

// MEASUREMENTS
double Measure::erle_db() const {
  if (echo_samples == 0 || echo_square <= 0.0) return 0.0;
  if (residual_square <= 0.0) return 999.0;
  return 10.0 * std::log10(echo_square / residual_square);
}

double Measure::phase_rms_jitter() const {
  if (phase_samples == 0) return 0.0;
  double mean = phase_mean();
  double variance = phase_square / static_cast<double>(phase_samples) - mean * mean;
  return std::sqrt(std::max(0.0, variance));
}

// ONE END
End::End(VerilatedContext* context, const EndSettings& end_settings)
    : top(new Vgdf_top{context, end_settings.name.c_str()}), settings(end_settings) {
  period = 1.0 / (kClockHz * (1.0 + settings.ppm * 1e-6));
  random_.seed(settings.seed);
  rx_base_ = settings.first_edge + ui() / 4.0;
  tx_base_ = settings.first_edge + ui() / 8.0;
  uint32_t rxfe = GDF_CFG_RXFE_RESET;
  front_cfg.rxfe.sample_phase = static_cast<int>((rxfe & GDF_CFG_RXFE_SAMPLE_PHASE_MASK) >> GDF_CFG_RXFE_SAMPLE_PHASE_SHIFT);
  front_cfg.rxfe.dc_shift = static_cast<int>((rxfe & GDF_CFG_RXFE_DC_SHIFT_MASK) >> GDF_CFG_RXFE_DC_SHIFT_SHIFT);
  front_cfg.rxfe.power_shift = static_cast<int>((rxfe & GDF_CFG_RXFE_POWER_SHIFT_MASK) >> GDF_CFG_RXFE_POWER_SHIFT_SHIFT);
}

void End::restart_front() {
  total_front_.reset();
  echo_front_.reset();
  model_samples_.clear();
  ec_inputs_.clear();
  dac_strobes_ = 0;
  have_frame_ = false;
}

double End::adc_time(int64_t n) const {
  return rx_base_ + static_cast<double>(32 * n + phase) * ui() / kStepsPerUi;
}

double End::dac_time(int64_t n) const {
  if (loop_timed_) return rx_base_ + static_cast<double>(32 * n + phase) * ui() / kStepsPerUi;
  return tx_base_ + static_cast<double>(32 * n) * ui() / kStepsPerUi;
}

int End::min_symbol_spacing() const {
  double n = kClocksPerSymbol[rate];
  return static_cast<int>(std::ceil(n * (1.0 - 1e-4) - n / kStepsPerUi - 1.0));
}

// A new grid starts one strobe period after the given time, so no strobe is added.
void End::rebase_rx(double at) {
  double target = at + ui() / 4.0;
  rx_base_ = target - static_cast<double>(32 * adc_index_ + phase) * ui() / kStepsPerUi;
}

void End::rebase_tx(double at) {
  double earliest = std::max(at, last_dac_ + ui() / 4.0 * (1.0 - 1.0 / 32.0));
  if (loop_timed_) {
    double steps = (earliest - rx_base_) * kStepsPerUi / ui() - static_cast<double>(phase);
    dac_index_ = static_cast<int64_t>(std::ceil(steps / 32.0));
  } else {
    tx_base_ = earliest - static_cast<double>(32 * dac_index_) * ui() / kStepsPerUi;
  }
}

// BENCH
Bench::Bench(const BenchSettings& bench_settings, const EndSettings& master, const EndSettings& slave)
    : settings(bench_settings) {
  context.fatalOnError(false);
  if (settings.argc > 0) context.commandArgs(settings.argc, settings.argv);
  ends[0].reset(new End(&context, master));
  ends[1].reset(new End(&context, slave));
  board[0].name = master.name + " to " + slave.name;
  board[1].name = slave.name + " to " + master.name;
  for (int i = 0; i < 2; ++i) {
    End& end = *ends[i];
    Vgdf_top& top = *end.top;
    top.i_clk = 0;
    top.i_rst_n = 0;
    top.i_psel = 0;
    top.i_penable = 0;
    top.i_pwrite = 0;
    top.i_paddr = 0;
    top.i_pwdata = 0;
    top.i_pstrb = 0;
    top.i_pprot = 0;
    top.i_tx_tvalid = 0;
    top.i_tx_tdata = 0;
    top.i_rx_tready = 0;
    top.i_adc_valid = 0;
    top.i_adc_data = 0;
    top.i_dac_strobe = 0;
    top.i_phase_ack = 0;
    end.hard_reset_cycles = 16;
    top.eval();
  }
  std::string error;
  if (!load_response(settings.channel_dir, settings.loop, 0, false, far_[0], error) ||
      !load_response(settings.channel_dir, settings.loop, 0, true, echo_[0], error))
    fail("loop model: " + error);
  for (int i = 0; i < 2; ++i) setup_noise(*ends[i], i);
}

void Bench::setup_noise(End& end, int index) {
  NoiseSettings noise;
  std::string error;
  if ((settings.white_noise || settings.xtalk_noise || settings.impulse_noise) &&
      !load_noise(settings.channel_dir, end.rate, settings.white_noise, settings.xtalk_noise, settings.impulse_noise,
                  noise, error))
    fail("noise model: " + error);
  burst_length_[index] = noise.burst_length;
  if (!settings.impulse_schedule) noise.burst_starts.clear();
  end.noise.setup(noise, settings.seed * 7919 + static_cast<uint64_t>(index) * 104729 +
                             static_cast<uint64_t>(end.rate));
}

Bench::~Bench() {
  for (auto& end : ends) end->top->final();
}

const Pulse& Bench::far_pulse(int rate) {
  if (!far_[rate].loaded()) {
    std::string error;
    if (!load_response(settings.channel_dir, settings.loop, rate, false, far_[rate], error))
      fail("loop model: " + error);
  }
  return far_[rate];
}

const Pulse& Bench::echo_pulse(int rate) {
  if (!echo_[rate].loaded()) {
    std::string error;
    if (!load_response(settings.channel_dir, settings.loop, rate, true, echo_[rate], error))
      fail("loop model: " + error);
  }
  return echo_[rate];
}

void Bench::fail(const std::string& message) {
  if (!failure_.empty()) return;
  std::ostringstream text;
  text << message << " (" << ends[0]->settings.name << " cycle " << ends[0]->cycle << ", "
       << ends[1]->settings.name << " cycle " << ends[1]->cycle << ")";
  failure_ = text.str();
}

void Bench::log(const std::string& message) const {
  std::printf("[%10llu] %s\n", static_cast<unsigned long long>(symbols(0)), message.c_str());
  std::fflush(stdout);
}

uint64_t Bench::symbols(int end) const { return ends[end]->cycle / kClocksPerSymbol[ends[end]->rate]; }

// Received voltage at one end's ADC instant: far end through the loop, own echo through the hybrid.
double Bench::received(int index, double t, double& echo) {
  End& own = *ends[index];
  End& far = *ends[1 - index];
  double sign = settings.crossed ? -own.far_gain : own.far_gain;
  echo = own.dac.convolve(echo_pulse(own.rate), t, 1.0);
  if (own.rate_before >= 0) echo += own.dac_before.convolve(echo_pulse(own.rate_before), t, 1.0);
  double signal = 0.0;
  if (!far.line_cut) {
    signal = far.dac.convolve(far_pulse(far.rate), t, sign);
    if (far.rate_before >= 0) signal += far.dac_before.convolve(far_pulse(far.rate_before), t, sign);
  }
  return signal + echo + own.noise.next();
}

void Bench::step() {
  if (settings.max_cycles > 0 && ends[0]->cycle >= settings.max_cycles) {
    fail("watchdog: +max_cycles=" + std::to_string(settings.max_cycles) + " reached");
    return;
  }
  int index = ends[0]->next_edge() <= ends[1]->next_edge() ? 0 : 1;
  edge(index);
}

void Bench::edge(int index) {
  End& end = *ends[index];
  Vgdf_top& top = *end.top;
  double t = end.next_edge();
  context.time(static_cast<uint64_t>(t * 1e12));

  before_edge(end, index);
  top.i_clk = 1;
  top.eval();
  ++end.cycle;
  after_edge(end, index);
  top.i_clk = 0;
  top.eval();

  if (context.gotError()) fail(end.settings.name + ": assertion failed in the design");
  if (end.at_cycle && end.cycle > end.on_cycle_after) {
    auto action = std::move(end.at_cycle);
    end.at_cycle = nullptr;
    action();
  }
  if (on_edge) on_edge(index);
}

// Outputs settled for the cycle that ends at this edge. The outputs that a hard reset holds low
// are low from its first cycle, and nothing transfers at an edge that samples it low.
void Bench::before_edge(End& end, int index) {
  Vgdf_top& top = *end.top;
  if (end.cycle == 0) return;
  bool transfers = !end.rst_cycle_;
  bool held = end.rst_cycle_;
  const std::string& who = end.settings.name;

  // DAC word taken in its strobe cycle
  if (end.dac_now_) {
    int word = static_cast<int>(top.o_dac_data & 0x3fff);
    if (word & 0x2000) word -= 0x4000;
    end.dac.push(end.dac_instant_ + kDacDelay, word * kDacVolts);
    end.last_dac_ = end.dac_instant_;
    end.dac_zero_run_ = word == 0 ? end.dac_zero_run_ + 1 : 0;
    ++end.stats.dac_samples;
    end.stats.dac_square += static_cast<double>(word) * word;
    ++end.stats.dac_window;
  }
  observe(end, index);

  // rotator handshake: a step once requested always completes, even across a reset
  if (end.ack_now_) {
    end.phase += end.req_dir_ == kPhaseDirLater ? 1 : -1;
    if (end.req_dir_ == kPhaseDirLater)
      ++end.stats.steps_later;
    else
      ++end.stats.steps_earlier;
    end.req_pending_ = false;
  } else if (end.req_pending_) {
    bool soft = end.cycle <= end.soft_reset_until;
    if (transfers && !end.rst_prev_ && !soft && !top.o_phase_req)
      fail(who + ": o_phase_req dropped before i_phase_ack");
    if (transfers && top.o_phase_req && top.o_phase_dir != end.req_dir_)
      fail(who + ": o_phase_dir changed while the request was held");
  } else if (top.o_phase_req && transfers) {
    uint64_t spacing = end.cycle - end.last_req_start_;
    if (end.have_req_start_ && spacing < static_cast<uint64_t>(end.min_symbol_spacing()))
      fail(who + ": two phase step requests " + std::to_string(spacing) + " cycles apart, more than one a symbol");
    end.have_req_start_ = true;
    end.last_req_start_ = end.cycle;
    end.req_pending_ = true;
    end.req_dir_ = top.o_phase_dir;
    std::uniform_int_distribution<int> latency(end.settings.ack_min, end.settings.ack_max);
    end.ack_countdown_ = latency(end.random_);
  }
  if (held && top.o_phase_req) fail(who + ": o_phase_req high during hard reset");

  // register bus
  if (held && top.o_pready) fail(who + ": o_pready high during hard reset");
  if (transfers) end.apb.sample(top);

  // transmit stream
  if (held && top.o_tx_tready) fail(who + ": o_tx_tready high during hard reset");
  if (transfers && top.i_tx_tvalid && top.o_tx_tready) {
    board[index].sent(top.i_tx_tdata);
    end.tx_has_beat_ = false;
    ++end.stats.tx_beats;
  }

  // receive stream
  if (held && top.o_rx_tvalid) fail(who + ": o_rx_tvalid high during hard reset");
  if (!transfers) {
    end.rx_offer_open_ = false;
  } else if (top.o_rx_tvalid) {
    if (end.rx_offer_open_ && (top.o_rx_tdata != end.rx_offer_data_ || top.o_rx_tuser != end.rx_offer_user_))
      fail(who + ": offered receive beat changed before it was taken");
    if (top.i_rx_tready) {
      board[1 - index].received(top.o_rx_tdata, top.o_rx_tuser, end.cycle);
      if (board[1 - index].failed) fail(board[1 - index].failure);
      ++end.stats.rx_beats;
      if (top.o_rx_tuser & 0x2) ++end.stats.first_beats;
      end.rx_offer_open_ = false;
    } else {
      end.rx_offer_open_ = true;
      end.rx_offer_data_ = top.o_rx_tdata;
      end.rx_offer_user_ = top.o_rx_tuser;
    }
  } else if (end.rx_offer_open_) {
    fail(who + ": offered receive beat withdrawn before it was taken");
  }
}

// Inputs for the cycle that starts at this edge.
void Bench::after_edge(End& end, int index) {
  Vgdf_top& top = *end.top;
  double t = end.now();

  // reset
  end.rst_prev_ = end.rst_cycle_;
  end.rst_cycle_ = end.hard_reset_cycles > 0;
  if (end.hard_reset_cycles > 0) {
    --end.hard_reset_cycles;
    top.i_rst_n = 0;
    end.last_reset_cycle = end.cycle;
    if (end.hard_reset_cycles == 0 && end.on_last_reset_cycle) {
      auto hook = std::move(end.on_last_reset_cycle);
      end.on_last_reset_cycle = nullptr;
      hook();
    }
  } else {
    top.i_rst_n = 1;
  }

  // link state
  bool up = top.o_link_up && !end.rst_prev_;
  if (up != end.link_up_) {
    end.link_up_ = up;
    if (up) {
      ++end.stats.link_up_rises;
      if (end.stats.link_up_cycle < 0) end.stats.link_up_cycle = static_cast<int64_t>(end.cycle);
    } else {
      ++end.stats.link_up_falls;
      board[1 - index].receiver_closed();
      board[index].sender_closed();
    }
  }

  // front end rate, taken while silent, and the DAC clock source
  int rate = top.o_afe_rate & 7;
  if (end.afe_rate_ < 0) {
    end.afe_rate_ = rate;
    end.rate = rate;
    end.rebase_rx(t);
    end.rebase_tx(t);
  } else if (rate != end.afe_rate_) {
    if (end.dac_zero_run_ < kSilentStrobes)
      fail(end.settings.name + ": o_afe_rate changed after only " + std::to_string(end.dac_zero_run_) +
           " zero DAC words, so the block was not silent");
    // The line still rings with the samples sent before, each through the response of its own rate
    end.dac_before = std::move(end.dac);
    end.dac.clear();
    end.rate_before = end.rate;
    end.afe_rate_ = rate;
    end.rate = rate;
    end.rebase_rx(t);
    end.rebase_tx(t);
    setup_noise(end, index);
    log(end.settings.name + ": front end rate step " + std::to_string(rate));
  }
  bool loop_timed = top.o_tx_loop_timed;
  if (loop_timed != end.loop_timed_) {
    end.loop_timed_ = loop_timed;
    end.rebase_tx(t);
  }

  // PGA code, counted in ADC samples after the cycle in which it changed
  int code = top.o_pga_code & 0x3f;
  if (code != end.pga_seen_) {
    end.pga_seen_ = code;
    end.pga_pending_.push_back({code, kPgaLatency, end.cycle});
  }

  // ADC strobe
  top.i_adc_valid = 0;
  end.adc_now_ = false;
  double sample_time = end.adc_time(end.adc_index_);
  if (sample_time <= t) {
    for (auto& change : end.pga_pending_)
      if (change.cycle < end.cycle) --change.remaining;
    while (!end.pga_pending_.empty() && end.pga_pending_.front().remaining <= 0) {
      end.pga_applied_ = end.pga_pending_.front().code;
      end.pga_pending_.pop_front();
    }
    double echo = 0.0;
    double volts = received(index, sample_time, echo);
    double gain = std::pow(10.0, kPgaStepDb * end.pga_applied_ / 20.0);
    double value = std::nearbyint(volts * gain * kAdcLsbPerVolt);
    if (value > 2047.0 || value < -2048.0) ++end.stats.adc_clipped;
    value = std::min(2047.0, std::max(-2048.0, value));
    double echo_value = std::min(2047.0, std::max(-2048.0, std::nearbyint(echo * gain * kAdcLsbPerVolt)));
    top.i_adc_valid = 1;
    top.i_adc_data = static_cast<uint16_t>(static_cast<int>(value) & 0xfff);
    end.adc_now_ = true;
    end.adc_total_word_ = static_cast<int>(value);
    end.adc_echo_word_ = static_cast<int>(echo_value);
    end.adc_instant_ = sample_time;
    end.stats.adc_square += value * value;
    ++end.stats.adc_window;
    ++end.adc_index_;
    ++end.stats.adc_samples;
  }

  // DAC strobe
  end.dac_now_ = false;
  top.i_dac_strobe = 0;
  double strobe_time = end.dac_time(end.dac_index_);
  if (strobe_time <= t) {
    end.dac_now_ = true;
    end.dac_instant_ = strobe_time;
    top.i_dac_strobe = 1;
    ++end.dac_index_;
  }

  // phase acknowledge
  end.ack_now_ = false;
  top.i_phase_ack = 0;
  if (end.req_pending_ && --end.ack_countdown_ <= 0 && !end.ack_hold) {
    end.ack_now_ = true;
    top.i_phase_ack = 1;
  }

  // register bus
  end.apb.drive(top);

  // transmit source with random gaps and payload
  std::uniform_real_distribution<double> coin(0.0, 1.0);
  if (!end.tx_has_beat_ && coin(end.random_) < end.settings.tx_valid_prob) {
    end.tx_has_beat_ = true;
    end.tx_beat_ = static_cast<uint8_t>(end.random_() & 0xff);
  }
  top.i_tx_tvalid = end.tx_has_beat_;
  top.i_tx_tdata = end.tx_beat_;

  // receive sink with random backpressure
  top.i_rx_tready = !end.rx_stall && coin(end.random_) < end.settings.rx_ready_prob;

  // drop DAC history the longest response no longer reaches
  if ((end.cycle & 0x3ff) == 0) {
    double reach = std::max(far_pulse(end.rate).span(), echo_pulse(end.rate).span());
    end.dac.prune(t - reach - 4.0 * end.ui());
    if (end.rate_before >= 0) {
      reach = std::max(far_pulse(end.rate_before).span(), echo_pulse(end.rate_before).span());
      end.dac_before.prune(t - reach - 4.0 * kClocksPerSymbol[end.rate_before] * end.period);
      if (end.dac_before.empty()) end.rate_before = -1;
    }
  }
}

// Front end model and measurements, on the values of the cycle that ends at this edge. The model
// runs on the whole ADC word, to check that it is in step with the design, and on its echo part.
// The canceller's estimate is its input minus its residual, and residuals leave in input order.
void Bench::observe(End& end, int index) {
  const Vgdf_top___024root& net = *end.top->rootp;
  if (!net.gdf_top__DOT__dp_rst_n) {
    end.restart_front();
    board[index].sender_reset();
    board[1 - index].receiver_closed();
    return;
  }
  const End& far = *ends[1 - index];

  // far-end symbol frame, h[0] of every symbol on a DAC strobe of phase 0
  if (end.dac_now_) {
    if ((end.dac_strobes_ & 3) == 0) {
      end.frame_start_ = end.dac_instant_ + kDacDelay;
      end.have_frame_ = true;
    }
    ++end.dac_strobes_;
  }

  // model samples and the sampling phase against the model's optimum
  if (end.adc_now_) {
    int code = end.top->o_pga_code & 0x3f;
    gdf_tlm::RxfeOut total = end.total_front_.sample(end.adc_total_word_, code, end.front_cfg);
    gdf_tlm::RxfeOut echo = end.echo_front_.sample(end.adc_echo_word_, code, end.front_cfg);
    if (total.valid) {
      end.model_samples_.push_back({total.sample, echo.sample});
      if (measuring && end.link_up_ && far.have_frame_ && optimum_fraction >= 0.0) {
        double position = (end.adc_instant_ - far.frame_start_) / far.ui();
        double error = (position - std::floor(position) - optimum_fraction) * kStepsPerUi;
        error -= kStepsPerUi * std::floor(error / kStepsPerUi + 0.5);
        end.measure.phase_sum += error;
        end.measure.phase_square += error * error;
        ++end.measure.phase_samples;
      }
    }
  }

  // the design's canceller input against the model
  if (net.gdf_top__DOT__rx_valid) {
    int64_t sample = static_cast<int64_t>(static_cast<int32_t>(net.gdf_top__DOT__rx_sample << 12) >> 12);
    int64_t echo = 0;
    ++end.stats.front_samples;
    if (end.model_samples_.empty()) {
      ++end.stats.front_mismatch;
      if (end.stats.first_mismatch.empty()) end.stats.first_mismatch = "a design sample without a model sample";
    } else {
      auto expected = end.model_samples_.front();
      end.model_samples_.pop_front();
      echo = expected.second;
      if (expected.first != sample) {
        ++end.stats.front_mismatch;
        if (end.stats.first_mismatch.empty())
          end.stats.first_mismatch = "design " + std::to_string(sample) + ", model " + std::to_string(expected.first) +
                                     " at cycle " + std::to_string(end.cycle);
      }
    }
    end.ec_inputs_.push_back({sample, echo});
  }
  if (net.gdf_top__DOT__res_valid && !end.ec_inputs_.empty()) {
    int64_t residual = static_cast<int64_t>(static_cast<int32_t>(net.gdf_top__DOT__residual << 12) >> 12);
    auto input = end.ec_inputs_.front();
    end.ec_inputs_.pop_front();
    if (measuring && end.link_up_) {
      double echo = static_cast<double>(input.second);
      double left = echo - static_cast<double>(input.first - residual);
      end.measure.echo_square += echo * echo;
      end.measure.residual_square += left * left;
      ++end.measure.echo_samples;
    }
  }
}

bool Bench::run_cycles(int end, uint64_t cycles) {
  uint64_t stop = ends[end]->cycle + cycles;
  while (ends[end]->cycle < stop && !failed()) step();
  return !failed();
}

bool Bench::run_until(const std::function<bool()>& done, int end, uint64_t max_cycles, const std::string& what) {
  uint64_t stop = ends[end]->cycle + max_cycles;
  while (!done()) {
    if (failed()) return false;
    if (ends[end]->cycle >= stop) {
      fail("watchdog: " + what + " not reached within " + std::to_string(max_cycles) + " cycles");
      return false;
    }
    step();
  }
  return !failed();
}

uint32_t Bench::read(int end, uint32_t addr, bool* slverr) {
  bool complete = false;
  uint32_t value = 0;
  ApbOp op;
  op.addr = addr;
  op.done = [&](uint32_t data, bool error) {
    value = data;
    complete = true;
    if (slverr) *slverr = error;
  };
  ends[end]->apb.push(op);
  run_until([&] { return complete; }, end, 10000, "APB read");
  return value;
}

void Bench::write(int end, uint32_t addr, uint32_t data, bool* slverr) {
  bool complete = false;
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.done = [&](uint32_t, bool error) {
    complete = true;
    if (slverr) *slverr = error;
  };
  ends[end]->apb.push(op);
  run_until([&] { return complete; }, end, 10000, "APB write");
}

void Bench::read_async(int end, uint32_t addr, std::function<void(uint32_t, bool)> done) {
  ApbOp op;
  op.addr = addr;
  op.done = std::move(done);
  ends[end]->apb.push(op);
}

void Bench::hard_reset(int end, int cycles) { ends[end]->hard_reset_cycles = cycles; }

// The datapath reset starts in the cycle in which o_pready completes the write and lasts four
// cycles. It withdraws a phase request, and the transmit port accepts nothing in it.
void Bench::soft_reset(int end) {
  End& target = *ends[end];
  bool complete = false;
  ApbOp op;
  op.write = true;
  op.addr = GDF_CTRL_OFFSET;
  op.data = GDF_CTRL_SOFT_RESET_MASK;
  op.done = [&](uint32_t, bool) {
    complete = true;
    if (target.top->o_tx_tready) fail(target.settings.name + ": o_tx_tready high in the first cycle of a soft reset");
    if (target.top->o_phase_req) fail(target.settings.name + ": o_phase_req high in the first cycle of a soft reset");
  };
  target.soft_reset_until = ~0ull;
  target.apb.push(op);
  run_until([&] { return complete; }, end, 10000, "soft reset write");
  target.soft_reset_until = target.cycle + 8;
}

}  // namespace linkbench
