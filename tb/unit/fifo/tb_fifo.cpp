// Unit test of kudu_fifo (depth 16, widths 36 and 72) against a C++ queue:
// random push/pop in fill, drain and balanced spells, flush, full/empty/count,
// reset in the middle of traffic; last, push while full and pop while empty ignored.
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>

#include "Vkudu_tb_fifo.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

using u128 = unsigned __int128;
constexpr size_t kDepth = 16;
constexpr long kWatchdogCycles = 600000;  // the test needs about 0.3 million
constexpr int kRandomCycles = 300000;

struct Ops {
  bool flush = false, push = false, pop = false;
  u128 data = 0;
};

// One FIFO instance's ports, so both widths share the same checker.
struct Port {
  const char* name;
  int width;
  CData* flush;
  CData* push;
  CData* pop;
  CData* full;
  CData* empty;
  CData* count;
  std::function<void(u128)> set_data;
  std::function<u128()> get_data;
  std::deque<u128> queue;
  long pushes = 0, pops = 0, flushes = 0, ignored = 0, full_seen = 0, empty_seen = 0;
};

u128 width_mask(int width) { return width >= 128 ? ~u128{0} : ((u128{1} << width) - 1); }

class Harness {
 public:
  Harness(VerilatedContext* ctx, kudu_unit::Checker& checker)
      : dut_(new Vkudu_tb_fifo(ctx)), checker_(checker), watchdog_(checker, kWatchdogCycles) {
    Vkudu_tb_fifo* d = dut_.get();
    ports_[0] = Port{"fifo36", 36, &d->narrow_flush_i, &d->narrow_push_i, &d->narrow_pop_i,
                     &d->narrow_full_o, &d->narrow_empty_o, &d->narrow_count_o,
                     [d](u128 v) { d->narrow_data_i = static_cast<uint64_t>(v) & 0xfffffffffull; },
                     [d]() { return u128{d->narrow_data_o}; }, {}};
    ports_[1] = Port{"fifo72", 72, &d->wide_flush_i, &d->wide_push_i, &d->wide_pop_i,
                     &d->wide_full_o, &d->wide_empty_o, &d->wide_count_o,
                     [d](u128 v) {
                       d->wide_data_i[0] = static_cast<uint32_t>(v);
                       d->wide_data_i[1] = static_cast<uint32_t>(v >> 32);
                       d->wide_data_i[2] = static_cast<uint32_t>(v >> 64) & 0xff;
                     },
                     [d]() {
                       return u128{d->wide_data_o[0]} | (u128{d->wide_data_o[1]} << 32) |
                              (u128{d->wide_data_o[2] & 0xffu} << 64);
                     },
                     {}};
    d->clk_i = 0;
    d->rst_ni = 1;
    d->eval();
  }

  void expect(bool ok, const Port& port, const char* what) {
    checker_.expect(ok, "%s: %s (queue %zu, count_o %u, full %u, empty %u)", port.name, what, port.queue.size(),
                    *port.count, *port.full, *port.empty);
  }

  void check_state(Port& port) {
    const size_t size = port.queue.size();
    expect(*port.count == size, port, "count_o equals the number of entries");
    expect((*port.full != 0) == (size == kDepth), port, "full_o exactly at 16 entries");
    expect((*port.empty != 0) == (size == 0), port, "empty_o exactly at 0 entries");
    if (size > 0) expect(port.get_data() == port.queue.front(), port, "data_o shows the head");
    if (size == kDepth) ++port.full_seen;
    if (size == 0) ++port.empty_seen;
  }

  void assert_reset() {
    kudu_unit::assert_reset(dut_.get());
    for (Port& port : ports_) {
      port.queue.clear();
      check_state(port);  // asynchronous: empty before any edge
    }
  }
  void release_reset() { kudu_unit::release_reset(dut_.get()); }

  void cycle(const Ops ops[2]) {
    watchdog_.tick();
    for (int idx = 0; idx < 2; ++idx) {
      Port& port = ports_[idx];
      *port.flush = ops[idx].flush;
      *port.push = ops[idx].push;
      *port.pop = ops[idx].pop;
      port.set_data(ops[idx].data & width_mask(port.width));
    }
    kudu_unit::clock_cycle(dut_.get());
    for (int idx = 0; idx < 2; ++idx) {
      Port& port = ports_[idx];
      if (!dut_->rst_ni) {
        check_state(port);
        continue;
      }
      const Ops& op = ops[idx];
      if (op.flush) {
        port.queue.clear();
        ++port.flushes;
      } else {
        const bool was_full = port.queue.size() == kDepth;
        const bool was_empty = port.queue.empty();
        if (op.pop && !was_empty) {
          port.queue.pop_front();
          ++port.pops;
        } else if (op.pop) {
          ++port.ignored;
        }
        if (op.push && !was_full) {
          port.queue.push_back(op.data & width_mask(port.width));
          ++port.pushes;
        } else if (op.push) {
          ++port.ignored;
        }
      }
      check_state(port);
    }
  }

  // Random operations for one port: never a push while full or a pop while empty
  // (checked apart at the end), and flush never with push, which nothing defines.
  Ops random_ops(int idx, std::mt19937_64& rng, int push_pct, int pop_pct) {
    const Port& port = ports_[idx];
    Ops op;
    op.data = (u128{rng()} << 64) | rng();
    op.push = static_cast<int>(rng() % 100) < push_pct;
    op.pop = static_cast<int>(rng() % 100) < pop_pct;
    const bool full = port.queue.size() == kDepth, empty = port.queue.empty();
    if (full) op.push = false;
    if (empty) op.pop = false;
    if (rng() % 400 == 0) op.flush = true, op.push = false;
    return op;
  }

  Port ports_[2];

 private:
  std::unique_ptr<Vkudu_tb_fifo> dut_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
};

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h).
  kudu_cov::arm(ctx.get());
  kudu_unit::Checker checker("unit_fifo");
  Harness harness(ctx.get(), checker);
  std::mt19937_64 rng(0x5eed0004);
  Ops ops[2];

  harness.assert_reset();
  for (int iter = 0; iter < 3; ++iter) harness.cycle(ops);
  harness.release_reset();

  // Directed: fill to full with a counting pattern, then drain.
  for (int iter = 0; iter < 16; ++iter) {
    for (Ops& op : ops) op = Ops{false, true, false, (u128{0xA5A5} << 64) | u128(iter * 0x01010101u)};
    harness.cycle(ops);
  }
  for (int iter = 0; iter < 16; ++iter) {
    for (Ops& op : ops) op = Ops{false, false, true, 0};
    harness.cycle(ops);
  }
  // Directed: simultaneous push and pop at one entry keeps the count; flush of a half-full FIFO.
  for (Ops& op : ops) op = Ops{false, true, false, 7};
  harness.cycle(ops);
  for (int iter = 0; iter < 20; ++iter) {
    for (Ops& op : ops) op = Ops{false, true, true, u128(100 + iter)};
    harness.cycle(ops);
  }
  for (int iter = 0; iter < 8; ++iter) {
    for (Ops& op : ops) op = Ops{false, true, false, u128(200 + iter)};
    harness.cycle(ops);
  }
  for (Ops& op : ops) op = Ops{true, false, false, 0};
  harness.cycle(ops);
  for (Ops& op : ops) op = Ops{};
  harness.cycle(ops);

  // Random traffic in spells that favour filling, draining or balance; a reset
  // in the middle of operation every so often.
  const int spell_push[3] = {85, 20, 55}, spell_pop[3] = {20, 85, 55};
  int resets = 0;
  for (int cycle = 0; cycle < kRandomCycles;) {
    const int kind = static_cast<int>(rng() % 3);
    const int length = 20 + static_cast<int>(rng() % 200);
    for (int iter = 0; iter < length; ++iter, ++cycle) {
      for (int idx = 0; idx < 2; ++idx) ops[idx] = harness.random_ops(idx, rng, spell_push[kind], spell_pop[kind]);
      harness.cycle(ops);
    }
    if (rng() % 60 == 0) {
      harness.assert_reset();
      ++resets;
      for (int iter = 0; iter < 1 + static_cast<int>(rng() % 3); ++iter) {
        for (int idx = 0; idx < 2; ++idx) ops[idx] = harness.random_ops(idx, rng, 50, 50);
        harness.cycle(ops);
      }
      harness.release_reset();
    }
  }

  std::printf("traffic: %ld checks, %ld failures; now push while full and pop while empty\n", checker.checks(),
              checker.fails());

  // Edge cases of the FIFO's documented contract ("push while full and pop while
  // empty are ignored"): a push on 16 entries and a pop on none change nothing.
  // Both are illegal uses that the FIFO's own assertions report, so assertions
  // are off for this misuse phase only; the model checks still run.
  Verilated::assertOn(false);
  for (Ops& op : ops) op = Ops{true, false, false, 0};
  harness.cycle(ops);
  for (int iter = 0; iter < 16; ++iter) {
    for (Ops& op : ops) op = Ops{false, true, false, u128(300 + iter)};
    harness.cycle(ops);
  }
  for (int iter = 0; iter < 2; ++iter) {
    for (Ops& op : ops) op = Ops{false, true, false, u128(0xdead)};
    harness.cycle(ops);
  }
  for (int iter = 0; iter < 18; ++iter) {
    for (Ops& op : ops) op = Ops{false, false, true, 0};
    harness.cycle(ops);
  }
  Verilated::assertOn(true);

  checker.expect(resets > 0, "a reset in operation");
  for (const Port& port : harness.ports_) {
    std::printf("MEASURED %s pushes=%ld pops=%ld flushes=%ld ignored=%ld full_cycles=%ld empty_cycles=%ld\n",
                port.name, port.pushes, port.pops, port.flushes, port.ignored, port.full_seen, port.empty_seen);
    checker.expect(port.pushes > 10000 && port.flushes > 10 && port.ignored == 4 && port.full_seen > 100 &&
                       port.empty_seen > 100,
                   "%s coverage goals: pushes > 10000, flushes > 10, 4 ignored, > 100 full and empty cycles",
                   port.name);
  }
  return checker.finish(std::to_string(resets) + " resets in operation");
}
