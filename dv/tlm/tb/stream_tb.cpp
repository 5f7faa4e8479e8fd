// Lockstep check of gdf_stream against the stream model.
#include <cstdio>
#include <memory>
#include <random>
#include <string>

#include "Vgdf_stream.h"
#include "gdf_tlm_check.h"
#include "gdf_tlm_stream.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using namespace gdf_tlm;

int main(int argc, char** argv) {
  std::string package_file = "rtl/pkg/gdf_pkg.sv", value;
  uint64_t seed = 1, max_cycles = 0;
  for (int i = 1; i < argc; ++i) {
    if (plusarg(argv[i], "package", value)) package_file = value;
    if (plusarg(argv[i], "seed", value)) seed = std::stoull(value);
    if (plusarg(argv[i], "max_cycles", value)) max_cycles = std::stoull(value);
  }
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Checks checks;
  try {
    Package package(package_file);
    auto dut = std::make_unique<Vgdf_stream>(&context);
    StreamModel model;
    std::mt19937_64 rng(seed);
    auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };
    Mode mode;
    StreamOut expected;
    Scrambler scrambler;
    bool started = false, data_mode = false, data_flag = false, tx_open = false;
    int spacing = 24, slot = 0, idx = 0, data_const = 0, ready_percent = 90;
    uint64_t beats_out = 0, drops = 0, overflows = 0, underruns = 0, beats_in = 0;

    for (uint64_t cycle = 0; cycle < 400000; ++cycle) {
      if (max_cycles && cycle >= max_cycles) {
        std::printf("FAIL: watchdog\n");
        return 1;
      }
      std::string at = "cycle " + std::to_string(cycle);

      // REGISTERED OUTPUTS
      if (started) {
        checks.equal(dut->o_rx_tvalid, expected.rx_tvalid, "receive valid, " + at);
        if (expected.rx_tvalid) {
          checks.equal(dut->o_rx_tdata, expected.rx_tdata, "receive data, " + at);
          checks.equal(dut->o_rx_tuser, expected.rx_tuser, "receive user, " + at);
        }
        checks.equal(dut->o_rx_bits_valid, expected.rx_bits_valid, "bits valid, " + at);
        if (expected.rx_bits_valid) {
          checks.equal(dut->o_rx_bits, expected.rx_bits, "bits, " + at);
          checks.equal(dut->o_rx_bits_idx, expected.rx_bits_idx, "bits index, " + at);
        }
        if (checks.failed > 0) break;
      }

      // STIMULUS
      StreamIn in;
      in.rst_n = !(cycle < 3 || pick(0, 150000) == 0);
      in.dp_rst_n = in.rst_n && pick(0, 60000) != 0;
      if (pick(0, 4000) == 0) {
        data_mode = pick(0, 3) != 0;
        tx_open = pick(0, 3) != 0;
        data_flag = pick(0, 1);
        data_const = pick(0, 7);
        mode.rx_invert = pick(0, 5) == 0;
        spacing = pick(24, 48);
        ready_percent = pick(0, 2) == 0 ? pick(0, 30) : 95;
      }
      in.mode = mode;
      in.data_mode = data_mode;
      in.tx_open = tx_open;
      in.const_apply = pick(0, 1500) == 0;
      in.tx_tvalid = pick(0, 3) != 0;
      in.tx_tdata = pick(0, 255);
      in.rx_tready = pick(0, 99) < ready_percent;
      in.txd_pop = slot == 5 && tx_open && pick(0, 4) != 0;
      in.suspect = pick(0, 20) == 0;
      if (slot == 0) {
        int constellation = data_flag ? std::min(data_const, 4) : kPam2;
        int b = constellation + 1;
        int index = 0;
        for (int n = 0; n < b; ++n) index |= scrambler.scramble(pick(0, 1)) << n;
        in.dec_valid = true;
        in.dec_level = grid_level(index, b);
        in.dec_idx = idx++ & 0xff;
        in.dec_data_const = data_flag;
        in.data_const = data_const;
      }
      slot = (slot + 1) % spacing;

      // LEVELS, before the edge
      StreamLevels l = model.levels(in);
      drive(dut->i_mode, pack(package, mode));
      dut->i_rst_n = in.rst_n;
      dut->i_dp_rst_n = in.dp_rst_n;
      dut->i_data_mode = in.data_mode;
      dut->i_const_apply = in.const_apply;
      dut->i_tx_tvalid = in.tx_tvalid;
      dut->i_tx_tdata = in.tx_tdata;
      dut->i_rx_tready = in.rx_tready;
      dut->i_txd_pop = in.txd_pop;
      dut->i_tx_open = in.tx_open;
      dut->i_dec_valid = in.dec_valid;
      dut->i_dec_level = static_cast<uint8_t>(in.dec_level) & 0x3f;
      dut->i_dec_idx = in.dec_idx;
      dut->i_dec_data_const = in.dec_data_const;
      dut->i_data_const = in.data_const;
      dut->i_suspect = in.suspect;
      dut->i_clk = 0;
      dut->eval();
      if (started) {
        checks.equal(dut->o_tx_tready, l.tx_tready, "transmit ready, " + at);
        checks.equal(dut->o_txd_valid, l.txd_valid, "FIFO head valid, " + at);
        if (l.txd_valid) checks.equal(dut->o_txd_data, l.txd_data, "FIFO head, " + at);
        checks.equal(dut->o_tx_drained, l.tx_drained, "drained, " + at);
      }
      beats_in += in.tx_tvalid && l.tx_tready;
      bool offered = expected.rx_tvalid && in.rx_tready;
      expected = model.clock(in);
      if (!in.rst_n) expected = StreamOut();
      const StreamEvents& e = model.events();
      if (started) {
        checks.equal(dut->o_tx_underrun_evt, e.tx_underrun, "underrun, " + at);
        checks.equal(dut->o_rx_overflow_evt, e.rx_overflow, "overflow, " + at);
        checks.equal(dut->o_tx_flush_drop_evt, e.tx_flush_drop, "flush drop, " + at);
      }
      beats_out += offered;
      drops += e.tx_flush_drop;
      overflows += e.rx_overflow;
      underruns += e.tx_underrun;
      dut->i_clk = 1;
      dut->eval();
      context.timeInc(1);
      started = started || !in.rst_n;
    }
    dut->final();
#if VM_COVERAGE
    context.coveragep()->write();
#endif
    std::printf("result: %llu beats in, %llu beats out, %llu flush drops, %llu overflows, %llu underruns\n",
                (unsigned long long)beats_in, (unsigned long long)beats_out, (unsigned long long)drops,
                (unsigned long long)overflows, (unsigned long long)underruns);
    checks.expect(drops > 0 && overflows > 0 && underruns > 0, "flush, overflow and underrun happened");
  } catch (const std::exception& error) {
    std::printf("FAIL: %s\n", error.what());
    return 1;
  }
  if (checks.failed || checks.count == 0) {
    std::printf("FAIL: %d of %d checks failed\n", checks.failed, checks.count);
    return 1;
  }
  std::printf("PASS: %d checks\n", checks.count);
  return 0;
}
