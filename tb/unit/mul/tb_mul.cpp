// Unit test of kudu_mul: exact signed products at every operand width used,
// latency 2 with a new operand pair each cycle, corners, random and exhaustive.
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkudu_tb_mul.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

constexpr int kLatency = 2;                // the specification's kudu_mul latency
constexpr long kWatchdogCycles = 2000000;  // the test needs about 0.6 million
constexpr int kRandomCycles = 400000;

struct Instance {
  const char* name;
  int a_w, b_w;
  std::function<uint64_t(Vkudu_tb_mul&)> product;
};

int64_t sign_extend(uint64_t raw, int width) {
  const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
  uint64_t value = raw & mask;
  if (value & (1ull << (width - 1))) value |= ~mask;
  return static_cast<int64_t>(value);
}

struct Operands {
  uint32_t a, b;
};

class Harness {
 public:
  Harness(VerilatedContext* ctx, kudu_unit::Checker& checker, std::vector<Instance> sets)
      : dut_(new Vkudu_tb_mul(ctx)), sets_(std::move(sets)), checker_(checker), watchdog_(checker, kWatchdogCycles) {
    dut_->clk_i = 0;
    dut_->eval();
  }

  // Apply an operand pair before the rising edge, clock, then check the pair
  // applied kLatency edges earlier.
  void cycle(Operands ops) {
    watchdog_.tick();
    dut_->a_i = ops.a & 0x7ffff;
    dut_->b_i = ops.b & 0x7ffff;
    kudu_unit::clock_cycle(dut_.get());
    history_.push_back(ops);
    if (history_.size() > kLatency) history_.pop_front();
    // Before kLatency edges the pipeline holds random initial state: nothing to check.
    if (history_.size() == kLatency) check(history_.front());
  }

 private:
  void check(Operands ops) {
    for (const Instance& set : sets_) {
      const int64_t a = sign_extend(ops.a, set.a_w);
      const int64_t b = sign_extend(ops.b, set.b_w);
      const __int128 want = static_cast<__int128>(a) * b;
      const int64_t got = sign_extend(set.product(*dut_), set.a_w + set.b_w);
      checker_.expect(got == want, "%s a=%lld b=%lld: expected %lld, got %lld", set.name, static_cast<long long>(a),
                      static_cast<long long>(b), static_cast<long long>(want), static_cast<long long>(got));
    }
  }

  std::unique_ptr<Vkudu_tb_mul> dut_;
  std::vector<Instance> sets_;
  std::deque<Operands> history_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
};

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h).
  kudu_cov::arm(ctx.get());
  kudu_unit::Checker checker("unit_mul", 10);
  using D = Vkudu_tb_mul;
  Harness harness(ctx.get(), checker,
                  {
                      {"18x18", 18, 18, [](D& d) { return d.p18x18_o; }},
                      {"18x19", 18, 19, [](D& d) { return d.p18x19_o; }},
                      {"19x18", 19, 18, [](D& d) { return d.p19x18_o; }},
                      {"17x17", 17, 17, [](D& d) { return d.p17x17_o; }},
                      {"19x17", 19, 17, [](D& d) { return d.p19x17_o; }},
                      {"17x19", 17, 19, [](D& d) { return d.p17x19_o; }},
                      {"4x5", 4, 5, [](D& d) { return d.p4x5_o; }},
                  });

  // Every pair of the 4x5 instance, back to back.
  for (uint32_t a = 0; a < 16; ++a)
    for (uint32_t b = 0; b < 32; ++b) harness.cycle({a, b});

  // Corners at every width: zero, one, minus one, the extremes (±2^17 at 18 bits) and neighbours.
  std::vector<uint32_t> corners;
  for (int width : {4, 5, 17, 18, 19}) {
    const int64_t min_val = -(int64_t{1} << (width - 1));
    const int64_t max_val = (int64_t{1} << (width - 1)) - 1;
    for (int64_t value : {int64_t{0}, int64_t{1}, int64_t{-1}, min_val, min_val + 1, max_val, max_val - 1,
                          int64_t{1} << (width / 2), -(int64_t{1} << (width / 2))})
      corners.push_back(static_cast<uint32_t>(value));
  }
  for (uint32_t a : corners)
    for (uint32_t b : corners) harness.cycle({a, b});

  // Random operands, a new pair every cycle.
  std::mt19937 rng(0x5eed0002);
  for (int iter = 0; iter < kRandomCycles; ++iter) {
    harness.cycle({static_cast<uint32_t>(rng()), static_cast<uint32_t>(rng())});
  }

  // Operands held: the product must hold too.
  for (int iter = 0; iter < 8; ++iter) harness.cycle({0x20000u, 0x20000u});

  std::printf("MEASURED mul_checks=%ld\n", checker.checks());
  checker.expect(checker.checks() > 1000000, "more than a million product checks (%ld)", checker.checks());
  return checker.finish("product checks at latency " + std::to_string(kLatency));
}
