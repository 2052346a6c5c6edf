// Unit test of kudu_sample_timer at SAMPLE_DIV 128 and 500: first tick exactly
// SAMPLE_DIV edges after reset release, exact period, pre-tick one cycle before
// each tick, IF phase 0 at the first tick then +1 mod 4, resets in operation.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>

#include "Vkudu_tb_sample_timer.h"
#include "verilated.h"
#include "coverage_write.h"

namespace {

constexpr long kWatchdogCycles = 3000000;  // the test needs about 1.2 million

// Expected behaviour of one timer, counted in rising edges since reset release:
// edge n (n >= 1) leaves tick_o high when n is a multiple of SAMPLE_DIV, and
// pre_tick_o high when n + 1 is; the m-th tick (m from 0) has IF phase m mod 4.
struct TimerRef {
  const char* name;
  long div;
  const CData* tick;
  const CData* pre_tick;
  const CData* phase;
  long ticks = 0, pre_ticks = 0;
  long last_tick_edge = -1, min_period = 1L << 40, max_period = 0, first_tick_edge = -1;
};

class Harness {
 public:
  explicit Harness(VerilatedContext* ctx) : dut_(new Vkudu_tb_sample_timer(ctx)) {
    Vkudu_tb_sample_timer* d = dut_.get();
    timers_[0] = TimerRef{"div128", 128, &d->fast_tick_o, &d->fast_pre_tick_o, &d->fast_if_phase_o};
    timers_[1] = TimerRef{"div500", 500, &d->slow_tick_o, &d->slow_pre_tick_o, &d->slow_if_phase_o};
    d->clk_i = 0;
    d->rst_ni = 1;
    d->eval();
  }

  void expect(bool ok, const TimerRef& timer, const char* what) {
    ++checks_;
    if (!ok && ++fails_ <= 12)
      std::printf("FAIL %s edge %ld after release: %s (tick %u pre_tick %u phase %u)\n", timer.name,
                  edge_, what, *timer.tick, *timer.pre_tick, *timer.phase);
  }

  void assert_reset() {
    dut_->rst_ni = 0;
    dut_->eval();
    for (TimerRef& timer : timers_) {
      expect(!*timer.tick && !*timer.pre_tick, timer, "no tick or pre-tick at once in reset");
      timer.last_tick_edge = -1;
      tick_count_[&timer - timers_] = 0;
    }
    in_reset_ = true;
  }
  void release_reset() {
    dut_->rst_ni = 1;
    dut_->eval();
    in_reset_ = false;
    edge_ = 0;
    for (TimerRef& timer : timers_)
      expect(!*timer.tick && !*timer.pre_tick, timer, "no tick or pre-tick before the first edge");
  }

  void cycle() {
    if (++cycles_ > kWatchdogCycles) {
      std::printf("RESULT FAIL unit_timer: watchdog after %ld cycles\n", cycles_);
      std::exit(1);
    }
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    if (in_reset_) {
      for (TimerRef& timer : timers_) expect(!*timer.tick && !*timer.pre_tick, timer, "quiet in reset");
      return;
    }
    ++edge_;
    for (int idx = 0; idx < 2; ++idx) {
      TimerRef& timer = timers_[idx];
      const bool want_tick = edge_ % timer.div == 0;
      const bool want_pre = (edge_ + 1) % timer.div == 0;
      expect((*timer.tick != 0) == want_tick, timer, want_tick ? "tick expected" : "no tick expected");
      expect((*timer.pre_tick != 0) == want_pre, timer,
             want_pre ? "pre-tick expected" : "no pre-tick expected");
      if (*timer.tick) {
        expect(*timer.phase == (tick_count_[idx] & 3), timer, "IF phase of this tick");
        if (tick_count_[idx] == 0 && timer.first_tick_edge < 0) timer.first_tick_edge = edge_;
        if (timer.last_tick_edge >= 0) {
          const long period = edge_ - timer.last_tick_edge;
          if (period < timer.min_period) timer.min_period = period;
          if (period > timer.max_period) timer.max_period = period;
        }
        timer.last_tick_edge = edge_;
        ++tick_count_[idx];
        ++timer.ticks;
      }
      if (*timer.pre_tick) ++timer.pre_ticks;
    }
  }

  TimerRef timers_[2];
  long checks_ = 0, fails_ = 0;

 private:
  std::unique_ptr<Vkudu_tb_sample_timer> dut_;
  long cycles_ = 0, edge_ = 0;
  long tick_count_[2] = {0, 0};
  bool in_reset_ = false;
};

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h).
  kudu_cov::arm(ctx.get());
  Harness harness(ctx.get());
  std::mt19937 rng(0x5eed0006);

  harness.assert_reset();
  for (int iter = 0; iter < 3; ++iter) harness.cycle();
  harness.release_reset();
  // 400 ticks of the slow timer: the IF phase wraps a hundred times.
  for (int iter = 0; iter < 200000; ++iter) harness.cycle();

  // Resets in the middle of operation, at random points of the sample period
  // (including the tick and pre-tick cycles), one to five cycles long.
  for (int block = 0; block < 30; ++block) {
    harness.assert_reset();
    const int hold = 1 + static_cast<int>(rng() % 5);
    for (int iter = 0; iter < hold; ++iter) harness.cycle();
    harness.release_reset();
    const int run = block % 10 == 0 ? 499 : 2000 + static_cast<int>(rng() % 40000);
    for (int iter = 0; iter < run; ++iter) harness.cycle();
  }
  harness.assert_reset();
  harness.cycle();
  harness.release_reset();
  for (int iter = 0; iter < 5000; ++iter) harness.cycle();

  bool covered = true;
  for (const TimerRef& timer : harness.timers_) {
    std::printf("MEASURED %s first_tick_edge=%ld period_min=%ld period_max=%ld ticks=%ld pre_ticks=%ld\n",
                timer.name, timer.first_tick_edge, timer.min_period, timer.max_period, timer.ticks,
                timer.pre_ticks);
    covered = covered && timer.ticks > 300 && timer.min_period == timer.div && timer.max_period == timer.div;
  }
  const bool pass = harness.fails_ == 0 && covered;
  std::printf("RESULT %s unit_timer: %ld checks at SAMPLE_DIV 128 and 500, 31 resets, %ld failures\n",
              pass ? "PASS" : "FAIL", harness.checks_, harness.fails_);
  kudu_cov::write();
  return pass ? 0 : 1;
}
