// Bit-exact model of the stream unit.
#include "gdf_tlm_stream.h"

namespace gdf_tlm {

namespace {

constexpr size_t kTxDepth = 16;
constexpr size_t kRxDepth = 32;
constexpr size_t kLineSlots = 64;
constexpr int kBitsLatency = 2;
constexpr int kLineLatency = 3;

}  // namespace

void StreamModel::hard_reset() {
  out_ = StreamOut();
  soft_reset();
}

void StreamModel::soft_reset() {
  cycle_ = 0;
  tx_fifo_.clear();
  drain_ = flush_ = false;
  demap_.reset();
  pending_.clear();
  bits_due_.clear();
  line_.clear();
  rx_fifo_.clear();
  first_pending_ = true;
  first_carry_ = false;
}

StreamLevels StreamModel::levels(const StreamIn& in) const {
  StreamLevels l;
  l.tx_tready = in.rst_n && in.dp_rst_n && in.tx_open && tx_fifo_.size() < kTxDepth && !drain_ && !flush_;
  l.txd_valid = in.rst_n && in.dp_rst_n && !tx_fifo_.empty() && !flush_;
  l.txd_data = tx_fifo_.empty() ? 0 : tx_fifo_.front();
  l.tx_drained = drain_ && tx_fifo_.empty();
  return l;
}

StreamOut StreamModel::clock(const StreamIn& in) {
  events_ = StreamEvents();
  if (!in.rst_n) {
    hard_reset();
    return out_;
  }
  if (!in.dp_rst_n) {
    soft_reset();
    out_.rx_bits_valid = false;
    return out_;
  }
  const int64_t c = cycle_++;
  const StreamLevels l = levels(in);
  StreamOut& out = out_;
  StreamEvents& events = events_;
  out.rx_bits_valid = false;

  // TRANSMIT FIFO
  const bool drain_was = drain_, flush_was = flush_;
  bool popped = in.txd_pop && l.txd_valid;
  if (in.txd_pop && !l.txd_valid && in.tx_open) events.tx_underrun = true;
  if (flush_was && !in.txd_pop && !tx_fifo_.empty()) {
    tx_fifo_.pop_front();
    events.tx_flush_drop = true;
  }
  if (popped) tx_fifo_.pop_front();
  if (in.tx_tvalid && l.tx_tready) tx_fifo_.push_back(in.tx_tdata & 0x1f);

  // DRAIN AND FLUSH, from the state at the start of the cycle
  const bool left = !tx_fifo_.empty();
  if (flush_was) flush_ = left;
  if (drain_was && !in.data_mode) {
    drain_ = false;
    flush_ = left;
  }
  if (in.const_apply && !drain_was && !flush_was) {
    if (in.data_mode) {
      drain_ = true;
    } else {
      flush_ = left;
    }
  }

  // RECEIVE BITS
  if (in.dec_valid) {
    Slot slot;
    slot.beat = in.dec_data_const;
    slot.bits = demap_.decision(in.dec_level, in.dec_data_const, in.data_const, in.mode.rx_invert);
    StreamOut bits;
    bits.rx_bits_valid = true;
    bits.rx_bits = slot.bits;
    bits.rx_bits_idx = in.dec_idx & 0xff;
    bits_due_.push_back({c + kBitsLatency, bits});
    pending_.push_back({c + kLineLatency, slot});
  }
  if (!bits_due_.empty() && bits_due_.front().first == c + 1) {
    out.rx_bits_valid = true;
    out.rx_bits = bits_due_.front().second.rx_bits;
    out.rx_bits_idx = bits_due_.front().second.rx_bits_idx;
    bits_due_.pop_front();
  }

  // OUTPUT REGISTER takes the FIFO head as the beat leaves or when empty
  bool taken = out.rx_tvalid && in.rx_tready;
  bool fifo_full = rx_fifo_.size() >= kRxDepth;
  if ((!out.rx_tvalid || taken)) {
    if (!rx_fifo_.empty()) {
      out.rx_tvalid = true;
      out.rx_tdata = rx_fifo_.front().bits;
      out.rx_tuser = rx_fifo_.front().user;
      rx_fifo_.pop_front();
    } else {
      out.rx_tvalid = false;
    }
  }

  // DELAY LINE, written three cycles after the decision
  if (!pending_.empty() && pending_.front().first == c) {
    Slot slot = pending_.front().second;
    pending_.pop_front();
    // A closed decision marks every beat still in the line.
    const bool mark = in.suspect || !slot.beat;
    slot.suspect = mark;
    if (!slot.beat) {
      first_pending_ = true;
    } else if (first_pending_) {
      slot.first = true;
      first_pending_ = false;
    }
    for (Slot& older : line_) older.suspect = older.suspect || mark;
    line_.push_back(slot);
    if (line_.size() > kLineSlots) {
      Slot leaving = line_.front();
      line_.pop_front();
      if (leaving.beat) {
        bool first = leaving.first || first_carry_;
        if (fifo_full) {
          events.rx_overflow = true;
          first_carry_ = first;
        } else {
          rx_fifo_.push_back({leaving.bits, (leaving.suspect ? 1 : 0) | (first ? 2 : 0)});
          first_carry_ = false;
        }
      }
    }
  }
  return out;
}

}  // namespace gdf_tlm
