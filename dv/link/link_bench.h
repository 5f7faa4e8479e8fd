// Two ends of the link joined by the loop model, each on its own crystal.
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgdf_top.h"
#include "gdf_tlm_front.h"
#include "link_channel.h"
#include "verilated.h"

namespace linkbench {

// FRONT END CONSTANTS
constexpr double kClockHz = 96.0e6;
constexpr int kClocksPerSymbol[8] = {24, 32, 40, 48, 64, 96, 128, 192};
constexpr int kStepsPerUi = 128;
constexpr int kPgaLatency = 8;        // ADC samples, as the package states
constexpr double kPgaStepDb = 0.75;
constexpr double kDacVolts = 1.0 / 8192.0;
constexpr double kAdcLsbPerVolt = 2048.0;
constexpr double kDacDelay = 3.0 / kClockHz;  // strobe to analog output, covers the capture cycle
constexpr int kPhaseDirLater = 1;     // o_phase_dir value that moves strobes later
constexpr uint64_t kSilentStrobes = 8;  // zero DAC words in a row, which no transmitting end gives, before a rate change

// APB MASTER
struct ApbOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  std::function<void(uint32_t, bool)> done;
};

class ApbMaster {
 public:
  void push(const ApbOp& op) { queue_.push_back(op); }
  bool idle() const { return queue_.empty() && state_ == State::kIdle; }
  void drop();
  void sample(const Vgdf_top& top);
  void drive(Vgdf_top& top);

 private:
  enum class State { kIdle, kSetup, kAccess };
  std::deque<ApbOp> queue_;
  State state_ = State::kIdle;
};

// SCOREBOARD
// One direction: beats that enter one end's transmit port and leave the far end's receive port.
// Idle beats (all ones) may be inserted wherever the transmitter ran dry.
class Scoreboard {
 public:
  std::string name;
  uint32_t mask = 0x3;
  bool failed = false;
  std::string failure;
  std::string first_error;  // the first wrong beat, which fails the test at its end
  std::string first_unsent;  // the first unmarked beat from the silent line under strict_silence

  bool tolerate_drops = false;    // realign after a beat dropped for overflow
  bool tolerate_suspect = true;   // leave beats marked suspect unchecked and realign after them
  bool strict_silence = false;    // count unmarked beats decoded from the silent line as beats never sent

  void sent(uint8_t data) {
    expected_.push_back(data & mask);
    ++accepted_;
  }
  void received(uint8_t data, uint8_t user, uint64_t cycle);
  void sender_reset();
  void sender_closed() { sender_closed_ = true; }
  void receiver_closed();
  void close_check();

  uint64_t matched() const { return matched_; }
  uint64_t idles() const { return idles_; }
  uint64_t sessions() const { return sessions_; }
  uint64_t skipped() const { return skipped_; }
  uint64_t dropped() const { return dropped_; }
  uint64_t unchecked() const { return unchecked_; }
  uint64_t errors() const { return errors_; }
  uint64_t error_gaps() const { return error_gaps_; }
  uint64_t suspect_gaps() const { return suspect_gaps_; }
  uint64_t drop_gaps() const { return drop_gaps_; }
  uint64_t suspect() const { return suspect_; }
  uint64_t pending() const { return expected_.size(); }
  uint64_t lost_at_reset() const { return lost_at_reset_; }
  uint64_t silent() const { return silent_; }
  uint64_t opening_skip() const { return opening_skip_; }
  uint64_t unsent() const { return unsent_; }
  uint64_t first_unsent_cycle() const { return first_unsent_cycle_; }
  uint64_t last_unsent_cycle() const { return last_unsent_cycle_; }
  bool aligned() const { return aligned_; }

  // Beats the end of a session can lose besides those the sender accepted after the receiving end
  // closed: the sender's FIFO (16), the symbols in the transmitter, the line and the equalizer
  // (up to about 80), and at a reset of the receiving end its delay line (64), receive FIFO (32)
  // and output register.
  static constexpr size_t kInFlight = 192;

 private:
  static constexpr size_t kAlignBeats = 24;
  static constexpr size_t kMaxSkip = 512;  // after a wrong beat, to go on checking
  std::deque<uint8_t> expected_;
  uint64_t accepted_ = 0;
  size_t before_reset_ = 0;      // leading expected beats accepted before the sender's last reset
  bool sender_reset_ = true;     // the next opening starts at the first beat after the reset
  bool receiver_closed_ = false;
  bool sender_closed_ = false;   // the sender's transmit direction closed in this session
  bool in_silence_ = false;      // beats decoded from the silent line after that closing
  uint64_t silent_ = 0;
  uint64_t unsent_ = 0;            // unmarked beats from the silent line, counted under strict_silence
  uint64_t first_unsent_cycle_ = 0;
  uint64_t last_unsent_cycle_ = 0;
  uint64_t closed_at_ = 0;       // accepted count when the receiving end closed
  size_t limit_ = 0;             // skip allowed by the alignment in progress
  uint64_t lost_at_reset_ = 0;
  uint64_t opening_skip_ = 0;
  uint64_t suspect_run_ = 0;
  std::deque<std::pair<uint8_t, uint8_t>> recent_;  // last received beats, for the failure message
  std::vector<std::pair<uint8_t, uint8_t>> buffer_;
  bool in_session_ = false;
  bool aligned_ = false;
  uint64_t ones_run_ = 0;
  uint64_t matched_ = 0;
  uint64_t idles_ = 0;
  uint64_t sessions_ = 0;
  uint64_t skipped_ = 0;
  uint64_t dropped_ = 0;
  uint64_t drop_gaps_ = 0;
  bool after_drop_ = false;
  bool session_start_ = false;
  bool in_suspect_ = false;
  uint64_t unchecked_ = 0;
  uint64_t unchecked_at_align_ = 0;
  uint64_t errors_ = 0;
  uint64_t error_gaps_ = 0;
  uint64_t suspect_gaps_ = 0;
  uint64_t suspect_ = 0;
  uint64_t cycle_ = 0;

  void open();
  void start_alignment(bool session, size_t limit);
  void consume(size_t beats);
  void settle_ones();
  bool try_align();
  void count_silent(uint8_t data, uint8_t user);
  bool check(uint8_t data, uint8_t user);
  void fail(const std::string& message);
  void error(const std::string& message, uint64_t beats);
};

// MEASUREMENTS
// Echo return loss enhancement and sampling phase of one end over a window that the test opens.
struct Measure {
  double echo_square = 0.0;      // echo component at the canceller input
  double residual_square = 0.0;  // echo component minus the canceller's estimate
  uint64_t echo_samples = 0;
  double phase_sum = 0.0;  // sampling phase minus the model's optimum, 1/128 UI
  double phase_square = 0.0;
  uint64_t phase_samples = 0;
  void clear() { *this = Measure(); }
  double erle_db() const;
  double phase_mean() const { return phase_samples ? phase_sum / static_cast<double>(phase_samples) : 0.0; }
  double phase_rms_jitter() const;
};

// ONE END
struct EndSettings {
  std::string name;
  double ppm = 0.0;
  double first_edge = 0.0;  // s
  uint64_t seed = 1;
  int ack_min = 4;
  int ack_max = 12;
  double tx_valid_prob = 0.7;  // chance a cycle offers a new beat after a gap
  double rx_ready_prob = 0.8;
};

struct EndStats {
  uint64_t adc_samples = 0;
  uint64_t dac_samples = 0;
  uint64_t adc_clipped = 0;
  uint64_t steps_later = 0;
  uint64_t steps_earlier = 0;
  uint64_t tx_beats = 0;
  uint64_t rx_beats = 0;
  uint64_t first_beats = 0;
  uint64_t link_up_rises = 0;
  uint64_t link_up_falls = 0;
  int64_t link_up_cycle = -1;
  double dac_square = 0.0;  // sums since the last trace
  double adc_square = 0.0;
  uint64_t dac_window = 0;
  uint64_t adc_window = 0;
  uint64_t front_samples = 0;   // receive samples of the design checked against the front end model
  uint64_t front_mismatch = 0;  // of which differed
  std::string first_mismatch;
};

class End {
 public:
  End(VerilatedContext* context, const EndSettings& settings);

  std::unique_ptr<Vgdf_top> top;
  EndSettings settings;
  EndStats stats;
  ApbMaster apb;
  Noise noise;
  DacHistory dac;
  DacHistory dac_before;  // samples sent at the rate before the last change
  int rate_before = -1;

  // clock
  double period = 0.0;
  uint64_t cycle = 0;
  double next_edge() const { return settings.first_edge + static_cast<double>(cycle) * period; }
  double now() const { return settings.first_edge + static_cast<double>(cycle - 1) * period; }

  // rate and rotator
  int rate = 0;
  int64_t phase = 0;  // acknowledged steps, 1/128 UI
  double ui() const { return kClocksPerSymbol[rate] * period; }
  double adc_time(int64_t n) const;
  double dac_time(int64_t n) const;

  // reset
  int hard_reset_cycles = 0;
  uint64_t last_reset_cycle = 0;
  std::function<void()> on_last_reset_cycle;  // runs once, before the bus is driven in that cycle
  uint64_t soft_reset_until = 0;               // a soft reset may withdraw a phase request up to this cycle
  uint64_t on_cycle_after = 0;                 // at_cycle runs once at the first edge past this cycle
  std::function<void()> at_cycle;
  bool in_reset() const { return hard_reset_cycles > 0; }

  // stream drivers
  bool rx_stall = false;

  // rotator
  bool ack_hold = false;  // no acknowledge while set, then one in the next cycle

  // measurements
  Measure measure;
  gdf_tlm::Cfg front_cfg;  // receive front end fields of the configuration
  double far_gain = 1.0;   // scales the far-end signal at this end's input
  bool line_cut = false;   // this end's transmit signal never reaches the far end

 private:
  friend class Bench;
  std::mt19937_64 random_;
  int64_t adc_index_ = 0;
  double rx_base_ = 0.0;
  int64_t dac_index_ = 0;
  double tx_base_ = 0.0;
  bool loop_timed_ = false;
  double last_dac_ = -1.0;
  bool dac_now_ = false;
  double dac_instant_ = 0.0;
  struct PgaChange {
    int code;
    int remaining;
    uint64_t cycle;
  };
  std::deque<PgaChange> pga_pending_;
  int pga_seen_ = 0;
  int pga_applied_ = 0;

  bool req_pending_ = false;
  int req_dir_ = 0;
  int ack_countdown_ = 0;
  bool ack_now_ = false;
  uint64_t last_req_start_ = 0;
  bool have_req_start_ = false;

  bool tx_has_beat_ = false;
  uint8_t tx_beat_ = 0;
  bool rx_offer_open_ = false;  // beat offered last cycle and not taken
  uint8_t rx_offer_data_ = 0;
  uint8_t rx_offer_user_ = 0;

  bool link_up_ = false;
  int afe_rate_ = -1;
  // front end model in lockstep: the whole ADC word and its echo part
  gdf_tlm::RxfeModel total_front_;
  gdf_tlm::RxfeModel echo_front_;
  bool adc_now_ = false;
  int adc_total_word_ = 0;
  int adc_echo_word_ = 0;
  double adc_instant_ = 0.0;
  std::deque<std::pair<int64_t, int64_t>> model_samples_;  // model output and its echo part
  std::deque<std::pair<int64_t, int64_t>> ec_inputs_;      // canceller input and its echo part
  uint64_t dac_strobes_ = 0;  // since the datapath reset
  double frame_start_ = 0.0;  // analog start of the last symbol's first DAC word
  bool have_frame_ = false;
  void restart_front();

  bool rst_cycle_ = true;  // i_rst_n low in the cycle that ends at the next edge
  bool rst_prev_ = false;  // and in the cycle before it
  uint64_t dac_zero_run_ = 0;  // consecutive zero DAC words
  int min_symbol_spacing() const;
  void rebase_rx(double at);
  void rebase_tx(double at);
};

// BENCH
struct BenchSettings {
  std::string channel_dir;  // response and noise files of the loop model
  std::string loop = "loop1";
  bool crossed = false;
  bool white_noise = true;
  bool xtalk_noise = true;
  bool impulse_noise = false;
  bool impulse_schedule = true;  // bursts at the model's times, or only where a test starts one
  uint64_t seed = 1;
  uint64_t max_cycles = 0;  // watchdog on the master's cycles, 0 for none
  int argc = 0;             // simulator arguments, read before the models are built
  char** argv = nullptr;
};

class Bench {
 public:
  Bench(const BenchSettings& settings, const EndSettings& master, const EndSettings& slave);
  ~Bench();

  VerilatedContext context;
  BenchSettings settings;
  std::unique_ptr<End> ends[2];
  Scoreboard board[2];  // board[i]: from end i to the other end

  // time
  void step();
  bool run_cycles(int end, uint64_t cycles);
  bool run_until(const std::function<bool()>& done, int end, uint64_t max_cycles, const std::string& what);

  // register access, blocking
  uint32_t read(int end, uint32_t addr, bool* slverr = nullptr);
  void write(int end, uint32_t addr, uint32_t data, bool* slverr = nullptr);
  void read_async(int end, uint32_t addr, std::function<void(uint32_t, bool)> done);

  // noise
  uint64_t impulse_length(int end) const { return burst_length_[end]; }

  // resets
  void hard_reset(int end, int cycles);
  void soft_reset(int end);

  // checks
  bool failed() const { return !failure_.empty(); }
  const std::string& failure() const { return failure_; }
  void fail(const std::string& message);
  uint64_t symbols(int end) const;
  uint64_t total_cycles() const { return ends[0]->cycle + ends[1]->cycle; }
  bool link_up(int end) const { return ends[end]->link_up_; }
  void log(const std::string& message) const;

  // per-cycle hook for tests
  std::function<void(int end)> on_edge;

  // measurement window and the model's optimum phase as a fraction of a UI, negative if unknown
  bool measuring = false;
  double optimum_fraction = -1.0;

 private:
  Pulse far_[8];
  Pulse echo_[8];
  uint64_t burst_length_[2] = {0, 0};
  void setup_noise(End& end, int index);
  std::string failure_;
  const Pulse& far_pulse(int rate);
  const Pulse& echo_pulse(int rate);
  void edge(int index);
  void before_edge(End& end, int index);
  void after_edge(End& end, int index);
  void observe(End& end, int index);
  double received(int index, double t, double& echo);
};

}  // namespace linkbench
