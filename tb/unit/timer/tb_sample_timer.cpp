// Unit test of kudu_sample_timer at SAMPLE_DIV 128 and 500: first tick exactly
// SAMPLE_DIV edges after reset release, exact period, pre-tick one cycle before
// each tick, IF phase 0 at the first tick then +1 mod 4, the ADC capture strobe
// adc_delay cycles after each tick (0 to 15, 15 acting as 14), resets in operation.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>

#include "Vkudu_tb_sample_timer.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

constexpr long kWatchdogCycles = 4000000;  // the test needs about 1.3 million
constexpr int kDelayMax = 14;              // the specification's largest delay; 15 acts as 14

// Where a new delay first shows on adc_delay_i, relative to the tick it is for:
// in a quiet cycle of the sample before (no capture in flight), in the pre-tick
// cycle, or in the tick cycle itself (a register loaded at the pre-tick edge).
enum class Change { Quiet, PreTick, TickCycle };

// Expected behaviour of one timer, counted in rising edges since reset release:
// edge n (n >= 1) leaves tick_o high when n is a multiple of SAMPLE_DIV, and
// pre_tick_o high when n + 1 is; the m-th tick (m from 0) has IF phase m mod 4;
// capture_o is high exactly min(delay, 14) edges after each tick, delay being
// the value shown for that tick.
struct TimerRef {
  const char* name;
  long div;
  const CData* tick;
  const CData* pre_tick;
  const CData* phase;
  const CData* capture;
  CData* delay_in;
  long ticks = 0, pre_ticks = 0, captures = 0;
  long last_tick_edge = -1, min_period = 1L << 40, max_period = 0, first_tick_edge = -1;
  long capture_due = -1;  // edge of the capture owed by the last tick
  int delay_now = 0;      // value on adc_delay_i
  int delay_next = 0;     // value for the coming tick
  Change change = Change::Quiet;
  long delays_seen[16] = {};
  long changes_by_kind[3] = {};
};

class Harness {
 public:
  Harness(VerilatedContext* ctx, kudu_unit::Checker& checker)
      : dut_(new Vkudu_tb_sample_timer(ctx)), checker_(checker), watchdog_(checker, kWatchdogCycles) {
    Vkudu_tb_sample_timer* d = dut_.get();
    timers_[0] = TimerRef{"div128", 128, &d->fast_tick_o, &d->fast_pre_tick_o, &d->fast_if_phase_o,
                          &d->fast_capture_o, &d->fast_adc_delay_i};
    timers_[1] = TimerRef{"div500", 500, &d->slow_tick_o, &d->slow_pre_tick_o, &d->slow_if_phase_o,
                          &d->slow_capture_o, &d->slow_adc_delay_i};
    d->clk_i = 0;
    d->rst_ni = 1;
    d->fast_adc_delay_i = 0;
    d->slow_adc_delay_i = 0;
    d->eval();
  }

  void expect(bool ok, const TimerRef& timer, const char* what) {
    checker_.expect(ok, "%s edge %ld after release: %s (tick %u pre_tick %u phase %u capture %u, delay %d)",
                    timer.name, edge_, what, *timer.tick, *timer.pre_tick, *timer.phase, *timer.capture,
                    timer.delay_now);
  }

  void assert_reset() {
    kudu_unit::assert_reset(dut_.get());
    for (int idx = 0; idx < 2; ++idx) {
      TimerRef& timer = timers_[idx];
      expect(!*timer.tick && !*timer.pre_tick && !*timer.capture, timer,
             "no tick, pre-tick or capture at once in reset");
      timer.last_tick_edge = -1;
      timer.capture_due = -1;
      tick_count_[idx] = 0;
    }
    in_reset_ = true;
  }
  void release_reset() {
    kudu_unit::release_reset(dut_.get());
    in_reset_ = false;
    edge_ = 0;
    for (TimerRef& timer : timers_)
      expect(!*timer.tick && !*timer.pre_tick && !*timer.capture, timer,
             "no tick, pre-tick or capture before the first edge");
  }

  // The delay for the coming ticks, and where it first shows.
  void plan_delay(int idx, int delay, Change change) {
    TimerRef& timer = timers_[idx];
    timer.delay_next = delay;
    timer.change = change;
    ++timer.changes_by_kind[static_cast<int>(change)];
  }

  void cycle() {
    watchdog_.tick();
    for (TimerRef& timer : timers_) *timer.delay_in = static_cast<CData>(timer.delay_now);
    kudu_unit::clock_cycle(dut_.get());
    if (in_reset_) {
      for (TimerRef& timer : timers_)
        expect(!*timer.tick && !*timer.pre_tick && !*timer.capture, timer, "quiet in reset");
      return;
    }
    ++edge_;
    for (int idx = 0; idx < 2; ++idx) {
      TimerRef& timer = timers_[idx];
      const bool want_tick = edge_ % timer.div == 0;
      const bool want_pre = (edge_ + 1) % timer.div == 0;
      expect((*timer.tick != 0) == want_tick, timer, want_tick ? "tick expected" : "no tick expected");
      expect((*timer.pre_tick != 0) == want_pre, timer, want_pre ? "pre-tick expected" : "no pre-tick expected");
      // The delay input as the sequencer's register would show it: a new value
      // first in a quiet cycle, the pre-tick cycle or the tick cycle. A value set
      // here is driven from the next cycle on, so a change decided after the edge
      // that starts cycle c first shows in cycle c + 1.
      const long in_sample = edge_ % timer.div;
      if (timer.delay_next != timer.delay_now) {
        const bool quiet = in_sample > kDelayMax + 1 && in_sample < timer.div - 2;
        const bool before_pre = (edge_ + 2) % timer.div == 0;
        if ((timer.change == Change::Quiet && quiet) || (timer.change == Change::PreTick && before_pre) ||
            (timer.change == Change::TickCycle && want_pre))
          timer.delay_now = timer.delay_next;
      }
      if (want_tick) {
        // The capture of this tick comes after the delay shown for it.
        timer.capture_due = edge_ + std::min(timer.delay_now, kDelayMax);
        ++timer.delays_seen[timer.delay_now & 15];
      }
      const bool want_capture = timer.capture_due == edge_;
      expect((*timer.capture != 0) == want_capture, timer,
             want_capture ? "capture_o min(adc_delay, 14) cycles after the tick"
                          : "no capture_o outside the capture cycle");
      if (*timer.capture) ++timer.captures;
      if (*timer.tick) {
        expect(*timer.phase == (tick_count_[idx] & 3), timer, "IF phase of this tick");
        if (tick_count_[idx] == 0 && timer.first_tick_edge < 0) timer.first_tick_edge = edge_;
        if (timer.last_tick_edge >= 0) {
          const long period = edge_ - timer.last_tick_edge;
          timer.min_period = std::min(timer.min_period, period);
          timer.max_period = std::max(timer.max_period, period);
        }
        timer.last_tick_edge = edge_;
        ++tick_count_[idx];
        ++timer.ticks;
      }
      if (*timer.pre_tick) ++timer.pre_ticks;
    }
  }

  TimerRef timers_[2];

 private:
  std::unique_ptr<Vkudu_tb_sample_timer> dut_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
  long edge_ = 0;
  long tick_count_[2] = {0, 0};
  bool in_reset_ = false;
};

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  // An RTL assertion counts as a failure but does not stop the run.
  ctx->fatalOnError(false);
  ctx->errorLimit(1000000);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h).
  kudu_cov::arm(ctx.get());
  kudu_unit::Checker checker("unit_timer");
  Harness harness(ctx.get(), checker);
  std::mt19937 rng(0x5eed0006);

  harness.assert_reset();
  for (int iter = 0; iter < 3; ++iter) harness.cycle();
  harness.release_reset();
  // 400 ticks of the slow timer at delay 0: the IF phase wraps a hundred times.
  for (int iter = 0; iter < 200000; ++iter) harness.cycle();

  // Every delay 0 .. 15 on both timers, then random delays, each new value shown
  // in a quiet cycle, in the pre-tick cycle of the tick it is for, or in that
  // tick's own cycle, as the sequencer's register loaded at the active-set load
  // (the pre-tick) shows it.
  auto run_delays = [&](int samples_each, bool random_values) {
    for (int step = 0; step < 16; ++step) {
      for (int idx = 0; idx < 2; ++idx) {
        const int delay = random_values ? static_cast<int>(rng() % 16) : step;
        const Change kinds[] = {Change::Quiet, Change::PreTick, Change::TickCycle};
        harness.plan_delay(idx, delay, kinds[rng() % 3]);
      }
      for (int iter = 0; iter < samples_each * 500; ++iter) harness.cycle();
    }
  };
  run_delays(3, false);
  run_delays(2, true);
  // Changes between zero and non-zero delays, shown in the tick cycle: the
  // capture of that tick must come once, at the new delay.
  for (int round = 0; round < 8; ++round) {
    for (int idx = 0; idx < 2; ++idx) harness.plan_delay(idx, round % 2 ? 0 : 1 + round, Change::TickCycle);
    for (int iter = 0; iter < 3 * 500; ++iter) harness.cycle();
  }

  // Resets in the middle of operation, at random points of the sample period
  // (including the tick, pre-tick and capture cycles), one to five cycles long;
  // the delay after reset is whatever the input shows.
  for (int block = 0; block < 30; ++block) {
    harness.assert_reset();
    const int hold = 1 + static_cast<int>(rng() % 5);
    for (int iter = 0; iter < hold; ++iter) harness.cycle();
    harness.release_reset();
    for (int idx = 0; idx < 2; ++idx)
      harness.plan_delay(idx, static_cast<int>(rng() % 16), rng() % 2 ? Change::Quiet : Change::PreTick);
    const int run = block % 10 == 0 ? 499 : 2000 + static_cast<int>(rng() % 40000);
    for (int iter = 0; iter < run; ++iter) harness.cycle();
  }
  harness.assert_reset();
  harness.cycle();
  harness.release_reset();
  for (int iter = 0; iter < 5000; ++iter) harness.cycle();

  for (const TimerRef& timer : harness.timers_) {
    std::printf("MEASURED %s first_tick_edge=%ld period_min=%ld period_max=%ld ticks=%ld pre_ticks=%ld "
                "captures=%ld changes_quiet=%ld changes_pre_tick=%ld changes_tick=%ld\n",
                timer.name, timer.first_tick_edge, timer.min_period, timer.max_period, timer.ticks, timer.pre_ticks,
                timer.captures, timer.changes_by_kind[0], timer.changes_by_kind[1], timer.changes_by_kind[2]);
    checker.expect(timer.ticks > 300 && timer.min_period == timer.div && timer.max_period == timer.div,
                   "%s: more than 300 ticks, every period exactly %ld", timer.name, timer.div);
    for (int delay = 0; delay < 16; ++delay)
      checker.expect(timer.delays_seen[delay] > 0, "%s: delay %d exercised", timer.name, delay);
  }
  checker.expect_no_rtl_errors(ctx.get());
  return checker.finish("SAMPLE_DIV 128 and 500, delays 0 to 15, 31 resets");
}
