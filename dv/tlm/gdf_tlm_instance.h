// Cycle-driven composition of the unit models into the datapath of one end.
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "gdf_tlm_dfe.h"
#include "gdf_tlm_ec.h"
#include "gdf_tlm_front.h"
#include "gdf_tlm_mon.h"
#include "gdf_tlm_seq.h"
#include "gdf_tlm_stream.h"
#include "gdf_tlm_timing.h"
#include "gdf_tlm_types.h"

namespace gdf_tlm {

// Inputs of one clock of one end. With the loop open the mode vector, the
// burst freeze, the snapshot hold, the slicer switch and the transmit FIFO
// head come from the recording of the end being replayed. With it closed the
// sequencer, monitor and stream models drive them, and the recording gives
// the register commands and the stream ports instead.
struct InstanceIn {
  bool reset = false;  // datapath reset, hard or soft
  bool adc_valid = false;
  int adc_data = 0;
  bool dac_strobe = false;
  bool phase_ack = false;
  bool txd_valid = false;  // head of the transmit FIFO
  int txd_data = 0;
  Mode mode;
  Cfg cfg;
  bool freeze = false;
  bool g_release = false;
  bool snap_hold = false;
  bool slice_switch = false;
  int slice_switch_idx = 0;
  // Closed loop only
  bool retrain_cmd = false, apply = false, const_apply = false, snap_req = false;
  int snap_raddr = 0;
  bool tx_tvalid = false;
  int tx_tdata = 0;
  bool rx_tready = false;
  bool hard_reset = false;  // with reset, a hard one; otherwise a soft one
};

// Events of one clock, each in the cycle the unit's port shows it.
struct InstanceOut {
  // Front end
  bool dac_taken = false;  // a DAC strobe in this cycle took dac
  int dac = 0;
  int pga_code = 0;
  bool txd_pop = false;
  bool phase_req = false;
  bool phase_dir = false;
  // Symbols
  bool tx_sym = false;
  int tx_level = 0;
  bool rx_valid = false;
  int64_t rx_sample = 0;
  bool res_valid = false;
  int64_t residual = 0;
  bool dec_valid = false;
  DfeDecision decision;
  bool te_valid = false;
  int64_t te = 0;
  bool step_done = false;
  bool realign = false;
  bool realign_dir = false;
  bool dither_done = false;
  bool beta_settled = false;
  int phase_count = 0;
  int norm_shift = 4;
  int beta_index = 0;
  // Closed loop only
  Mode mode;
  bool data_mode = false;
  bool slice_switch = false;
  MonOut monitor;
  bool tx_tready = false;  // before the edge
  StreamOut stream;        // receive port and bits after the edge
};

class InstanceModel {
 public:
  explicit InstanceModel(bool closed_loop = false) : closed_loop_(closed_loop) { reset(); }
  void reset();
  // One clock: the outputs are those of the cycle of in.
  InstanceOut clock(const InstanceIn& in);

  const EcModel& ec() const { return ec_; }
  const MonModel& monitor() const { return mon_; }
  const DfeModel& dfe() const { return dfe_; }
  const TloopModel& tloop() const { return tloop_; }
  const AgcModel& agc() const { return agc_; }
  const MonModel& mon() const { return mon_; }
  const SeqModel& seq() const { return seq_; }
  const SeqOut& seq_out() const { return seq_out_; }  // registered sequencer outputs after the last clock
  uint64_t cycle() const { return cycle_; }

  // Model only, never set in a bit-exact run: the equalizer takes this function of the residual
  // instead of the residual, so a harness can stand in an ideal canceller.
  std::function<int64_t(int64_t)> equalizer_input;
  // Model only: the sequencer takes this function of each decoded bits word instead of the word.
  std::function<int(int)> sequencer_bits;
  // Model only: the timing loop takes this function of the mode vector instead of the mode vector.
  std::function<Mode(const Mode&)> timing_mode;

 private:
  template <typename T>
  struct Due {
    uint64_t cycle;
    T value;
  };

  TxModel tx_;
  RxfeModel rxfe_;
  AgcModel agc_;
  EcModel ec_;
  DfeModel dfe_;
  TedModel ted_;
  TloopModel tloop_;
  SeqModel seq_;
  MonModel mon_;
  StreamModel stream_;
  bool closed_loop_;
  SeqOut seq_out_;  // sequencer outputs of this cycle
  MonOut mon_out_;  // monitor outputs of this cycle
  StreamOut stream_out_;  // stream outputs of this cycle
  bool tx_active_ = false;
  std::deque<uint64_t> overruns_;
  std::deque<Due<std::pair<uint32_t, uint32_t>>> snap_data_;  // unit read ports, three cycles on

  uint64_t cycle_ = 0;
  bool strobe_pending_ = false;  // a DAC strobe last cycle, mapped with this cycle's mode
  std::deque<Due<TxStrobe>> tx_symbols_;
  std::deque<Due<RxfeOut>> rx_symbols_;
  std::deque<uint64_t> sym_strobes_;
  std::deque<Due<int>> adc_power_;
  std::deque<Due<int64_t>> residuals_;
  std::deque<uint64_t> residual_passes_;
  std::deque<uint64_t> decisions_;
  std::deque<Due<TedOut>> errors_;
  std::deque<Due<int>> shifts_;
  std::deque<Due<int>> beta_indexes_;
  std::deque<Due<bool>> beta_settled_due_;
  bool beta_settled_ = false;  // gdf_ted's o_beta_settled in this cycle
  int64_t freq_late_ = 0;      // gdf_tloop's o_freq, which trails the model's estimate by a cycle
  int adc_power_now_ = 0;
  int norm_shift_ = 4;
  int beta_index_ = 0;
  int64_t g_now_ = 0;
  int g_exp_now_ = 0;
  TloopOut loop_;  // timing loop outputs of this cycle
  uint64_t passes_ = 0;
};

}  // namespace gdf_tlm
