// Unit test of kudu_cmul: exact complex products (a_r·b_r − a_i·b_i,
// a_r·b_i + a_i·b_r) at latency 3, the valid pipeline, corners and reset.
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vkudu_tb_cmul.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

constexpr int kLatency = 3;               // the specification's kudu_cmul latency
constexpr long kWatchdogCycles = 800000;  // the test needs about 0.4 million
constexpr int kRandomCycles = 300000;

struct Beat {
  bool valid = false;
  uint32_t a_re = 0, a_im = 0, b_re = 0, b_im = 0;
};

int64_t sign_extend(uint64_t raw, int width) {
  const uint64_t mask = (1ull << width) - 1;
  uint64_t value = raw & mask;
  if (value & (1ull << (width - 1))) value |= ~mask;
  return static_cast<int64_t>(value);
}

class Harness {
 public:
  Harness(VerilatedContext* ctx, kudu_unit::Checker& checker)
      : dut_(new Vkudu_tb_cmul(ctx)), checker_(checker), watchdog_(checker, kWatchdogCycles) {
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    dut_->eval();
  }

  void expect(bool ok, const char* what, const Beat& beat) {
    checker_.expect(ok, "%s (a=%lld%+lldi b=%lld%+lldi)", what, static_cast<long long>(sign_extend(beat.a_re, 18)),
                    static_cast<long long>(sign_extend(beat.a_im, 18)),
                    static_cast<long long>(sign_extend(beat.b_re, 18)),
                    static_cast<long long>(sign_extend(beat.b_im, 18)));
  }

  void assert_reset() {
    kudu_unit::assert_reset(dut_.get());
    expect(!dut_->sq_valid_o && !dut_->odd_valid_o, "valid_o low at once in reset", Beat{});
    history_.clear();
  }
  void release_reset() { kudu_unit::release_reset(dut_.get()); }

  void cycle(const Beat& beat) {
    watchdog_.tick();
    dut_->valid_i = beat.valid;
    dut_->a_re_i = beat.a_re & 0x3ffff;
    dut_->a_im_i = beat.a_im & 0x3ffff;
    dut_->b_re_i = beat.b_re & 0x7ffff;
    dut_->b_im_i = beat.b_im & 0x7ffff;
    kudu_unit::clock_cycle(dut_.get());
    if (!dut_->rst_ni) {
      expect(!dut_->sq_valid_o && !dut_->odd_valid_o, "valid_o low in reset", beat);
      return;
    }
    history_.push_back(beat);
    if (history_.size() > kLatency) history_.pop_front();
    // After reset the pipeline holds no valid beat until kLatency edges have passed.
    const Beat want = history_.size() == kLatency ? history_.front() : Beat{};
    expect(dut_->sq_valid_o == want.valid, "18x18 valid_o is valid_i three edges earlier", want);
    expect(dut_->odd_valid_o == want.valid, "17x19 valid_o is valid_i three edges earlier", want);
    if (want.valid) {
      check_product(want, 18, 18, dut_->sq_re_o, dut_->sq_im_o, "18x18");
      check_product(want, 17, 19, dut_->odd_re_o, dut_->odd_im_o, "17x19");
      ++products_;
    }
  }

  long products_ = 0;

 private:
  void check_product(const Beat& beat, int a_w, int b_w, uint64_t got_re, uint64_t got_im, const char* name) {
    const int64_t ar = sign_extend(beat.a_re, a_w), ai = sign_extend(beat.a_im, a_w);
    const int64_t br = sign_extend(beat.b_re, b_w), bi = sign_extend(beat.b_im, b_w);
    const int64_t want_re = ar * br - ai * bi;
    const int64_t want_im = ar * bi + ai * br;
    const int out_w = a_w + b_w + 1;
    const int64_t re = sign_extend(got_re, out_w), im = sign_extend(got_im, out_w);
    checker_.expect(re == want_re && im == want_im, "%s (%lld%+lldi)(%lld%+lldi): expected %lld%+lldi, got %lld%+lldi",
                    name, static_cast<long long>(ar), static_cast<long long>(ai), static_cast<long long>(br),
                    static_cast<long long>(bi), static_cast<long long>(want_re), static_cast<long long>(want_im),
                    static_cast<long long>(re), static_cast<long long>(im));
  }

  std::unique_ptr<Vkudu_tb_cmul> dut_;
  std::deque<Beat> history_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
};

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h).
  kudu_cov::arm(ctx.get());
  kudu_unit::Checker checker("unit_cmul", 10);
  Harness harness(ctx.get(), checker);
  std::mt19937 rng(0x5eed0005);
  auto random_beat = [&](int valid_pct) {
    return Beat{static_cast<int>(rng() % 100) < valid_pct, rng(), rng(), rng(), rng()};
  };

  harness.assert_reset();
  for (int iter = 0; iter < 4; ++iter) harness.cycle(random_beat(100));
  harness.release_reset();

  // Corners: full-scale operands of both signs, -2^17·-2^17 in both products.
  const uint32_t corners[] = {0x20000, 0x1ffff, 0x20001, 0x3ffff, 0, 1, 0x10000, 0x40000, 0x3ffff};
  for (uint32_t ar : corners)
    for (uint32_t ai : corners)
      for (uint32_t br : corners)
        for (uint32_t bi : corners) harness.cycle(Beat{true, ar, ai, br, bi});

  // Random operands: back-to-back valid, sparse valid, and resets in operation.
  int resets = 0;
  for (int cycle = 0; cycle < kRandomCycles; cycle += 1000) {
    const int valid_pct = (cycle / 1000) % 3 == 0 ? 100 : 30;
    for (int iter = 0; iter < 1000; ++iter) harness.cycle(random_beat(valid_pct));
    if (rng() % 20 == 0) {
      harness.assert_reset();
      ++resets;
      harness.cycle(random_beat(100));
      harness.release_reset();
    }
  }
  for (int iter = 0; iter < 5; ++iter) harness.cycle(Beat{});

  std::printf("MEASURED cmul_products=%ld\n", harness.products_);
  checker.expect(harness.products_ > 100000, "more than 100000 products checked (%ld)", harness.products_);
  checker.expect(resets > 0, "a reset in operation");
  return checker.finish(std::to_string(harness.products_) + " products at latency " + std::to_string(kLatency) + ", " +
                        std::to_string(resets) + " resets");
}
