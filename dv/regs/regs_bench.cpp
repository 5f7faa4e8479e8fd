#include "regs_bench.h"

#include <cstdio>
#include <cstdlib>

namespace regsbench {

namespace {

// Clocks a symbol at each rate step
constexpr int kClocksPerSymbol[8] = {24, 32, 40, 48, 64, 96, 128, 192};

constexpr int kAckDelay = 3;
constexpr int kMaxWaits = 16;

}  // namespace

Bench::Bench(int argc, char** argv, uint64_t max_cycles, uint32_t seed, int address_width)
    : context_(new VerilatedContext), random_(seed), max_cycles_(max_cycles), address_width_(address_width) {
  context_->commandArgs(argc, argv);
  top_.reset(new Vgdf_top(context_.get(), "top"));
  Vgdf_top& t = *top_;
  t.i_clk = 0;
  t.i_rst_n = 0;
  t.i_psel = 0;
  t.i_penable = 0;
  t.i_pwrite = 0;
  t.i_paddr = 0;
  t.i_pwdata = 0;
  t.i_pstrb = 0;
  t.i_pprot = 0;
  t.i_tx_tvalid = 0;
  t.i_tx_tdata = 0;
  t.i_rx_tready = 1;
  t.i_adc_valid = 0;
  t.i_adc_data = 0;
  t.i_dac_strobe = 0;
  t.i_phase_ack = 0;
  t.eval();
}

Bench::~Bench() { top_->final(); }

// CLOCK
void Bench::step() {
  settle();
  edge();
}

void Bench::settle() {
  Vgdf_top& t = *top_;
  drive_front_end();
  t.i_clk = 0;
  t.eval();
  watch();

  // Values the design presents in this cycle, taken at the coming edge
  if (t.i_rst_n && t.i_adc_valid) {
    if (on_adc_strobe) on_adc_strobe(adc_strobes_, t.o_pga_code, adc_sample_);
    ++adc_strobes_;
  }
  if (t.i_dac_strobe) {
    ++dac_strobes_;
    const int word = static_cast<int16_t>(static_cast<uint16_t>(t.o_dac_data << 2)) >> 2;
    if (on_dac_word) on_dac_word(word);
  }
  if (t.i_phase_ack) phase_steps_ += t.o_phase_dir ? 1 : -1;
}

void Bench::edge() {
  Vgdf_top& t = *top_;
  t.i_clk = 1;
  t.eval();
  context_->timeInc(1);
  ++cycle_;
  if (max_cycles_ && cycle_ >= max_cycles_) {
    std::printf("FAIL: watchdog, +max_cycles=%llu reached\n", static_cast<unsigned long long>(max_cycles_));
    std::exit(1);
  }
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

void Bench::run_symbols(uint64_t symbols) {
  const uint64_t stop = adc_strobes_ + 4 * symbols;
  while (adc_strobes_ < stop) step();
}

void Bench::drive_front_end() {
  Vgdf_top& t = *top_;
  const int quarter = kClocksPerSymbol[t.o_afe_rate & 7] / 4;

  // ADC and DAC strobes a quarter symbol apart, the DAC's half way between the ADC's
  strobe_timer_ = (strobe_timer_ + 1) % quarter;
  t.i_adc_valid = strobe_timer_ == 0;
  t.i_dac_strobe = strobe_timer_ == quarter / 2;
  if (t.i_adc_valid) {
    adc_sample_ = adc_source ? adc_source(adc_strobes_) : 0;
    t.i_adc_data = static_cast<uint16_t>(adc_sample_) & 0xFFF;
  }

  // One step acknowledged a few cycles after each request
  t.i_phase_ack = 0;
  if (t.o_phase_req && t.i_rst_n) {
    if (++ack_timer_ == kAckDelay) {
      t.i_phase_ack = 1;
      ack_timer_ = 0;
    }
  } else {
    ack_timer_ = 0;
  }
}

// Rules of the ports that hold in every cycle. No far end is present, so
// neither stream direction ever opens.
void Bench::watch() {
  Vgdf_top& t = *top_;
  if (cycle_ == 0) return;  // the reset is synchronous, so it holds from the first edge
  auto broken = [&](const char* rule) {
    if (violations.size() < 20) violations.push_back(std::string(rule) + " at cycle " + std::to_string(cycle_));
  };
  if (!t.i_rst_n && t.o_pready) broken("o_pready high in reset");
  if (!t.i_rst_n && t.o_phase_req) broken("o_phase_req high in reset");
  if (t.o_tx_tready) broken("o_tx_tready high with the transmit direction closed");
  if (t.o_rx_tvalid) broken("o_rx_tvalid high with the receive direction closed");
  if (t.o_link_up) broken("o_link_up high without a far end");
}

// RESETS
Transfer Bench::hard_reset(int cycles, uint32_t address) {
  Vgdf_top& t = *top_;
  t.i_rst_n = 0;
  t.i_psel = 1;
  t.i_penable = 0;
  t.i_pwrite = 0;
  t.i_paddr = 0;
  step();
  t.i_penable = 1;
  for (int i = 0; i < cycles - 2; ++i) step();
  t.i_penable = 0;
  t.i_paddr = address & (address_space() - 1);
  t.i_pwrite = 0;
  t.i_pstrb = 0;
  step();

  adc_strobes_ = 0;
  dac_strobes_ = 0;
  phase_steps_ = 0;
  t.i_rst_n = 1;
  Transfer result;
  result.setup_cycle = cycle_ - 1;
  t.i_penable = 1;
  access(&result);
  t.i_psel = 0;
  t.i_penable = 0;
  return result;
}

// APB
// Access phase until o_pready, read in the cycle before the edge that ends it
void Bench::access(Transfer* result) {
  Vgdf_top& t = *top_;
  for (;;) {
    settle();
    if (t.o_pready || result->waits > kMaxWaits) break;
    ++result->waits;
    edge();
  }
  result->data = t.o_prdata;
  result->error = t.o_pslverr;
  edge();
}

Transfer Bench::read(uint32_t address, int idle) { return transfer(false, address, 0, 0, idle); }

Transfer Bench::write(uint32_t address, uint32_t data, uint8_t strobes, int idle) {
  return transfer(true, address, data, strobes, idle);
}

Transfer Bench::transfer(bool write, uint32_t address, uint32_t data, uint8_t strobes, int idle) {
  Vgdf_top& t = *top_;
  t.i_psel = 0;
  t.i_penable = 0;
  for (int i = 0; i < idle; ++i) step();

  Transfer result;
  result.setup_cycle = cycle_;
  t.i_psel = 1;
  t.i_penable = 0;
  t.i_pwrite = write;
  t.i_paddr = address & (address_space() - 1);
  t.i_pwdata = write ? data : random_();
  t.i_pstrb = write ? strobes : 0;
  t.i_pprot = random_() & 7;
  step();

  t.i_penable = 1;
  access(&result);
  t.i_psel = 0;
  t.i_penable = 0;
  return result;
}

}  // namespace regsbench
