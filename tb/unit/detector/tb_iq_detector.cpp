// Unit test of kudu_iq_detector against kudu::Detector: every IF phase, full
// scale including -2^17 (saturating negation), random data and valid spacing,
// history across gaps, latency 1, reset in operation.
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>

#include "Vkudu_iq_detector.h"
#include "kudu_model.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

constexpr int kDataW = 18;
constexpr int64_t kFullScale = int64_t{1} << (kDataW - 1);
constexpr uint32_t kMask = (1u << kDataW) - 1;
constexpr long kWatchdogCycles = 1500000;  // the test needs about 0.7 million

class Harness {
 public:
  Harness(VerilatedContext* ctx, kudu_unit::Checker& checker)
      : dut_(new Vkudu_iq_detector(ctx)), model_(kudu::Config{}), checker_(checker),
        watchdog_(checker, kWatchdogCycles) {
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    dut_->valid_i = 0;
    dut_->eval();
  }

  void expect(bool ok, const char* what) {
    checker_.expect(ok, "%s (x_n=%lld x_n-1=%lld phase=%d: expected I=%lld Q=%lld, got valid=%u I=%lld Q=%lld)", what,
                    static_cast<long long>(pending_x_), static_cast<long long>(pending_prev_), pending_phase_,
                    static_cast<long long>(want_.re), static_cast<long long>(want_.im), dut_->valid_o,
                    static_cast<long long>(kudu::sign_extend(dut_->i_o, kDataW)),
                    static_cast<long long>(kudu::sign_extend(dut_->q_o, kDataW)));
  }

  void assert_reset() {
    kudu_unit::assert_reset(dut_.get());
    expect(!dut_->valid_o, "valid_o low at once in reset");
    model_.reset();
    prev_x_ = 0;
  }
  void release_reset() { kudu_unit::release_reset(dut_.get()); }

  // One cycle; when valid, x and phase are one IF sample.
  void cycle(bool valid, int64_t x, int phase) {
    watchdog_.tick();
    dut_->valid_i = valid;
    dut_->x_i = static_cast<uint32_t>(x) & kMask;
    dut_->phase_i = phase & 3;
    kudu_unit::clock_cycle(dut_.get(), [&]() {
      // Data inputs are don't-care outside valid: scramble them after the edge.
      dut_->x_i = static_cast<uint32_t>(scramble_()) & kMask;
      dut_->phase_i = scramble_() & 3;
    });
    const bool in_reset = !dut_->rst_ni;
    if (valid && !in_reset) {
      want_ = model_.step(x, phase);
      pending_x_ = x;
      pending_prev_ = prev_x_;
      pending_phase_ = phase;
      prev_x_ = x;
    }
    const bool want_valid = valid && !in_reset;
    expect((dut_->valid_o != 0) == want_valid,
           want_valid ? "valid_o one cycle after valid_i" : "no valid_o without valid_i");
    if (want_valid && dut_->valid_o) {
      const kudu::Cplx got{kudu::sign_extend(dut_->i_o, kDataW), kudu::sign_extend(dut_->q_o, kDataW)};
      expect(got == want_, "(I, Q) equal to kudu::Detector");
      ++samples_;
      ++phase_seen_[phase & 3];
    }
  }

  long samples_ = 0;
  long phase_seen_[4] = {0, 0, 0, 0};

 private:
  std::unique_ptr<Vkudu_iq_detector> dut_;
  kudu::Detector model_;
  std::mt19937 scramble_{0x5eed0077};
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
  int64_t prev_x_ = 0, pending_x_ = 0, pending_prev_ = 0;
  int pending_phase_ = 0;
  kudu::Cplx want_;
};

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h).
  kudu_cov::arm(ctx.get());
  kudu_unit::Checker checker("unit_detector");
  Harness harness(ctx.get(), checker);
  std::mt19937 rng(0x5eed0007);
  const int64_t corners[] = {-kFullScale, -kFullScale + 1, kFullScale - 1, 0, 1, -1, kFullScale / 2};

  harness.assert_reset();
  // In reset valid_i stays low, as the sample timer's tick does in the block.
  for (int iter = 0; iter < 3; ++iter) harness.cycle(false, 5, 0);
  harness.release_reset();

  // Directed: the first sample after reset pairs with x_(n-1) = 0; then every
  // corner pair at every phase, back to back and with gaps.
  int phase = 0;
  for (int64_t prev : corners) {
    for (int64_t x : corners) {
      for (int p = 0; p < 4; ++p) {
        harness.cycle(true, prev, (p + 3) & 3);
        harness.cycle(false, 0, 0);
        harness.cycle(true, x, p);
      }
    }
  }

  // Random: IF samples on a regular tick with the phase counting n mod 4, as in
  // the block, and in spells with random spacing and random phases.
  int resets = 0;
  for (int block = 0; block < 200; ++block) {
    const bool regular = block % 2 == 0;
    for (int sample = 0; sample < 400; ++sample) {
      int64_t x = static_cast<int64_t>(rng() % (2 * kFullScale)) - kFullScale;
      if (rng() % 16 == 0) x = corners[rng() % 7];
      const int use_phase = regular ? phase : static_cast<int>(rng() & 3);
      harness.cycle(true, x, use_phase);
      phase = (phase + 1) & 3;
      const int gap = regular ? 3 : static_cast<int>(rng() % 4);
      for (int idle = 0; idle < gap; ++idle) harness.cycle(false, 0, 0);
    }
    if (block % 25 == 12) {
      // Reset in the middle of operation, right after a valid sample.
      harness.cycle(true, kFullScale - 7, phase);
      harness.assert_reset();
      harness.cycle(false, 1234, 1);
      harness.release_reset();
      phase = 0;
      ++resets;
    }
  }

  std::printf("MEASURED detector_samples=%ld phase_counts=%ld/%ld/%ld/%ld\n", harness.samples_,
              harness.phase_seen_[0], harness.phase_seen_[1], harness.phase_seen_[2], harness.phase_seen_[3]);
  checker.expect(resets > 0, "a reset in operation");
  for (int p = 0; p < 4; ++p)
    checker.expect(harness.phase_seen_[p] > 1000, "more than 1000 samples at IF phase %d (%ld)", p,
                   harness.phase_seen_[p]);
  return checker.finish(std::to_string(harness.samples_) + " samples, " + std::to_string(resets) + " resets");
}
