// Bit-exact models of the transmitter, the receive front end and the AGC.
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "gdf_tlm_types.h"

namespace gdf_tlm {

// Root raised cosine of the package (SHAPE_COEF), peak 255.
constexpr std::array<int, 16> kShapeCoef = {9, -6, -29, -36, 0, 83, 185, 255,
                                            255, 185, 83, 0, -36, -29, -6, 9};
constexpr uint32_t kScrTaps = 0x508092;  // SCR_TAPS, bit 0 is delay 1
constexpr int kScrGuardRun = 24;
constexpr uint32_t kPatWords[3] = {0x52E6, 0x269E, 0xA6A3};  // pattern_e order
constexpr uint32_t kMarkerWord = 0x20699FB5;
constexpr int kDataSwitchGap = 8;

enum TxSource { kTxSilent = 0, kTxIdle, kTxPattern, kTxData };
enum Pattern { kPatNotReady = 0, kPatReady, kPatEchoConv, kPatMarker };

// Level of grid index i with b bits a symbol.
inline int grid_level(int i, int bits) { return (2 * i + 1 - (1 << bits)) * (1 << (5 - bits)); }

// SCRAMBLER WITH THE LOCK-UP GUARD
// The receive side runs the same guard on the received bits.
class Scrambler {
 public:
  void reset() { history_ = run_ = last_ = 0; }
  int scramble(int d);
  int descramble(int s);

 private:
  int feedback() const;
  void push(int s);
  uint32_t history_ = 0;  // bit 0 is the previous scrambled bit
  int run_ = 0;
  int last_ = 0;
};

// RECEIVE DEMAPPER AND DESCRAMBLER OF THE STREAM UNIT
// One call a decision: the descrambled bits, bit 0 first in time, as
// o_rx_bits shows them two clocks after the decision.
class StreamRxModel {
 public:
  void reset() { descrambler_.reset(); }
  int decision(int level, bool data_flag, int constellation, bool rx_invert);

 private:
  Scrambler descrambler_;
};

// TRANSMITTER
struct TxStrobe {
  int dac = 0;           // o_dac_data taken at this strobe
  bool sat_dac = false;  // the clamp acted on the next word, o_sat_dac four clocks after the strobe
  bool mapped = false;   // a symbol was mapped after this strobe (phase 2)
  int level = 0;
  int idx = 0;
  bool pop = false;  // o_txd_pop one clock after the strobe
  bool data_active = false;
};

// One call a DAC strobe. mode, cfg and the transmit FIFO head are the values
// one clock after the strobe, where the unit takes them.
class TxModel {
 public:
  TxModel() { reset(); }
  void reset();
  TxStrobe strobe(const Mode& mode, const Cfg& cfg, bool txd_valid, int txd_data);
  bool data_active() const { return switched_; }
  // o_tx_open for the mode of this cycle, before a symbol is mapped in it.
  bool open(const Mode& mode) const;
  // The word the next strobe takes, already computed after the previous one.
  int next_word() const { return next_word_; }

 private:
  int map_symbol(const Mode& mode, const Cfg& cfg, bool txd_valid, int txd_data, bool& pop);
  int map_bits(const std::vector<int>& bits);

  uint64_t strobes_ = 0;
  uint64_t symbols_ = 0;
  std::array<int, 4> levels_{};  // a[k-1] .. a[k-4] of the filter
  int next_word_ = 0;
  Scrambler scrambler_;
  int position_ = 0;
  int last_src_ = -1, last_pattern_ = -1;
  bool sequence_ = false;  // marker and gap running
  int sequence_count_ = 0;
  bool switched_ = false;
  int data_const_ = kPam2;
  int pending_level_ = 0;  // newest mapped level, shifted in before the phase-0 word
  bool symbol_active_ = false;  // the last mapped symbol was sent switched
};

// RECEIVE FRONT END
struct RxfeOut {
  bool valid = false;  // selected sample, an o_rx_valid follows
  int64_t sample = 0;
  int idx = 0;
  int adc_power = 0;
  bool sat_undo = false, sat_dc = false, sat_mf = false;
};

// One call an ADC strobe, with i_pga_code and the configuration of the strobe cycle.
class RxfeModel {
 public:
  RxfeModel() { reset(); }
  void reset();
  RxfeOut sample(int adc, int pga_code, const Cfg& cfg);
  static void undo_entry(int code, int64_t& mantissa, int& exponent);

 private:
  uint64_t count_ = 0;
  int64_t last_selected_ = -1;
  std::deque<int> codes_;  // codes of the last seven strobes, oldest first
  int64_t dc_ = 0;         // A
  uint64_t power_ = 0;     // S
  std::array<int64_t, 16> window_{};
  int outputs_ = 0;
  int adc_power_ = 0;
};

// AGC
constexpr int kAttenGOffset = 1082;  // 1/16 dB, lossless connection at unity transmit gain

// Request to the equalizer to move g by 2^-9 of itself each decision
struct GainSteer {
  bool active = false;
  bool up = false;
};

struct AgcTick {
  bool decision = false;  // a new code waits for the next symbol strobe
  int pending_code = 0;
  int atten = 0;
  int beta_index = 0;
};

class AgcModel {
 public:
  AgcModel() { reset(); }
  void reset();
  static int log2_16(uint64_t v);
  static int log2_64(uint64_t v);
  static uint64_t average(uint64_t value, int64_t square, int shift, bool load, uint64_t other);

  // i_rx_valid, with the inputs and outputs as they stand in its cycle
  AgcTick tick(const Mode& mode, const Cfg& cfg, int adc_power, int g);
  // i_sym_strobe: returns true when o_pga_code changes at the end of the cycle
  bool sym_strobe();
  // i_res_valid, with g as it stands in its cycle; returns true when o_norm_shift takes a new
  // value seven clocks later. The gain steering of this residual reaches the next one. A request
  // passes only with i_burst_active high in the same cycle.
  bool residual(int64_t r, const Mode& mode, const Cfg& cfg, int g, bool burst_active = true);

  int pga_code() const { return code_; }
  int norm_shift() const { return shift_; }
  int pending_shift() const { return next_shift_; }
  int atten() const { return atten_; }
  int beta_index() const { return index_; }
  uint64_t residual_power() const { return rp_; }
  uint64_t level_power() const { return level_; }
  GainSteer steer() const { return steer_; }
  bool level_armed() const { return armed_; }
  int level_reference() const { return level_ref_; }
  // The shift as it stands once any latch in flight has landed.
  void land_shift() { shift_ = next_shift_; }

 private:
  int code_ = 0;
  bool pending_ = false;
  int pending_code_ = 0;
  int counter_ = 0;
  int overload_counter_ = 0;  // idle ticks with the ADC overloaded
  bool from_g_ = false;  // source of the last estimate
  int atten_ = 0;
  int index_ = 0;
  uint64_t rp_ = 0;
  int shift_ = 4;
  int next_shift_ = 4;

  // gain steering
  uint64_t coarse_ = 0;  // residual power averages for the coarse and fine watch
  uint64_t level_ = 0;
  int settle_count_ = 0;
  bool armed_ = false;
  int level_ref_ = 0;
  int coarse_timer_ = 0;  // residuals left in which a watch may steer
  int fine_timer_ = 0;
  GainSteer steer_;
};

}  // namespace gdf_tlm
