// Bit-exact model of the stream unit: transmit FIFO, receive demapper,
// suspect delay line, receive FIFO and output register.
#pragma once

#include <cstdint>
#include <deque>

#include "gdf_tlm_front.h"
#include "gdf_tlm_types.h"

namespace gdf_tlm {

struct StreamIn {
  bool rst_n = true;     // hard reset, low active
  bool dp_rst_n = true;  // datapath reset, low active
  Mode mode;
  bool data_mode = false;
  bool tx_open = false;  // gdf_tx switched to data
  bool const_apply = false;
  bool tx_tvalid = false;
  int tx_tdata = 0;
  bool rx_tready = false;
  bool txd_pop = false;
  bool dec_valid = false;
  int dec_level = 0;
  int dec_idx = 0;
  bool dec_data_const = false;
  int data_const = 0;
  bool suspect = false;
};

// Levels that follow the state and this cycle's inputs.
struct StreamLevels {
  bool tx_tready = false;
  bool txd_valid = false;
  int txd_data = 0;
  bool tx_drained = false;
};

// Registered outputs, as they stand in the cycle after the clock.
struct StreamOut {
  bool rx_tvalid = false;
  int rx_tdata = 0;
  int rx_tuser = 0;  // bit 0 suspect, bit 1 first
  bool rx_bits_valid = false;
  int rx_bits = 0;
  int rx_bits_idx = 0;
};

// Event pulses, which follow this cycle's inputs.
struct StreamEvents {
  bool tx_underrun = false, rx_overflow = false, tx_flush_drop = false;
};

class StreamModel {
 public:
  StreamModel() { hard_reset(); }
  void hard_reset();
  StreamLevels levels(const StreamIn& in) const;
  StreamOut clock(const StreamIn& in);
  // Events of the cycle of the last clock call.
  const StreamEvents& events() const { return events_; }

 private:
  struct Slot {
    bool beat = false;  // decision of an open receive direction
    int bits = 0;
    bool suspect = false;
    bool first = false;
  };
  struct Beat {
    int bits;
    int user;
  };
  void soft_reset();

  int64_t cycle_ = 0;
  std::deque<int> tx_fifo_;
  bool drain_ = false, flush_ = false;
  StreamRxModel demap_;
  std::deque<std::pair<int64_t, Slot>> pending_;  // decisions on their way to the delay line
  std::deque<std::pair<int64_t, StreamOut>> bits_due_;
  std::deque<Slot> line_;  // oldest first
  std::deque<Beat> rx_fifo_;
  bool first_pending_ = true;
  bool first_carry_ = false;
  StreamOut out_;
  StreamEvents events_;
};

}  // namespace gdf_tlm
