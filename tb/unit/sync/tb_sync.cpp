// Unit test of kudu_sync: reset value while in reset (asynchronously) and for
// the first edge after release, then the input delayed by exactly two edges.
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vkudu_tb_sync.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

constexpr int kStages = 2;                // two-flop synchronizer
constexpr long kWatchdogCycles = 400000;  // the test needs about 0.2 million
constexpr uint32_t kLowReset = 0x0, kHighReset = 0x1, kBusReset = 0xA5;

struct Inputs {
  uint32_t low, high, bus;
};

class Harness {
 public:
  Harness(VerilatedContext* ctx, kudu_unit::Checker& checker)
      : dut_(new Vkudu_tb_sync(ctx)), checker_(checker), watchdog_(checker, kWatchdogCycles) {
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    dut_->eval();
  }

  void expect(bool ok, const char* what) {
    checker_.expect(ok, "%s (low=%u high=%u bus=0x%02x)", what, dut_->low_q_o, dut_->high_q_o, dut_->bus_q_o);
  }

  void check_reset_value(const char* what) {
    expect(dut_->low_q_o == kLowReset && dut_->high_q_o == kHighReset && dut_->bus_q_o == kBusReset, what);
  }

  // Asynchronous assert with the clock low and away from an edge: the outputs
  // take the reset value at once.
  void assert_reset() {
    kudu_unit::assert_reset(dut_.get());
    check_reset_value("reset value right after rst_ni falls, before any edge");
    history_.clear();
    ++resets_;
  }

  void release_reset() {
    kudu_unit::release_reset(dut_.get());
    edges_since_release_ = 0;
  }

  void cycle(Inputs in) {
    watchdog_.tick();
    dut_->low_d_i = in.low & 1;
    dut_->high_d_i = in.high & 1;
    dut_->bus_d_i = in.bus & 0xff;
    kudu_unit::clock_cycle(dut_.get(), [&]() {
      // Inputs change right after the edge, as an asynchronous source may.
      dut_->low_d_i = ~in.low & 1;
      dut_->bus_d_i = ~in.bus & 0xff;
    });
    if (!dut_->rst_ni) {
      check_reset_value("reset value held during reset");
      return;
    }
    ++edges_since_release_;
    history_.push_back(in);
    if (history_.size() > kStages) history_.pop_front();
    if (edges_since_release_ < kStages) {
      check_reset_value("reset value until the second edge after release");
    } else {
      const Inputs& want = history_.front();
      expect(dut_->low_q_o == (want.low & 1), "low: input of two edges ago");
      expect(dut_->high_q_o == (want.high & 1), "high: input of two edges ago");
      expect(dut_->bus_q_o == (want.bus & 0xff), "bus: input of two edges ago");
      ++delayed_checks_;
    }
  }

  long delayed_checks_ = 0;
  int resets_ = 0;

 private:
  std::unique_ptr<Vkudu_tb_sync> dut_;
  std::deque<Inputs> history_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
  int edges_since_release_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h).
  kudu_cov::arm(ctx.get());
  kudu_unit::Checker checker("unit_sync", 10);
  Harness harness(ctx.get(), checker);
  std::mt19937 rng(0x5eed0003);
  auto random_inputs = [&]() { return Inputs{rng() & 1, rng() & 1, rng() & 0xff}; };

  harness.assert_reset();
  for (int iter = 0; iter < 5; ++iter) harness.cycle(random_inputs());
  harness.release_reset();

  // Directed: an isolated pulse on each input, so the delay is seen as one edge-exact shift.
  for (int iter = 0; iter < 6; ++iter) harness.cycle({0, 1, 0xA5});
  harness.cycle({1, 0, 0x5A});
  for (int iter = 0; iter < 6; ++iter) harness.cycle({0, 1, 0xA5});

  // Random inputs with a reset asserted in the middle of operation every few thousand cycles,
  // some one cycle long.
  for (int block = 0; block < 40; ++block) {
    const int run = 1000 + static_cast<int>(rng() % 5000);
    for (int iter = 0; iter < run; ++iter) harness.cycle(random_inputs());
    harness.assert_reset();
    const int hold = 1 + static_cast<int>(rng() % 4);
    for (int iter = 0; iter < hold; ++iter) harness.cycle(random_inputs());
    harness.release_reset();
  }
  for (int iter = 0; iter < 1000; ++iter) harness.cycle(random_inputs());

  checker.expect(harness.delayed_checks_ > 10000, "more than 10000 delayed-value cycles (%ld)",
                 harness.delayed_checks_);
  return checker.finish(std::to_string(harness.delayed_checks_) + " delayed-value cycles, " +
                        std::to_string(harness.resets_) + " resets");
}
