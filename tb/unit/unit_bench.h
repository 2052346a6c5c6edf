// Scaffolding shared by the unit benches: check counting with a capped failure
// print, the cycle watchdog, the closing RESULT line and the clock edge.
#pragma once

#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "coverage_write.h"

namespace kudu_unit {

// Counts checks and failures of one run. The first failures are printed with
// the caller's detail; the rest are only counted, so a broken unit does not
// flood the log.
class Checker {
 public:
  explicit Checker(std::string run, long max_prints = 12) : run_(std::move(run)), max_prints_(max_prints) {}

  const std::string& run() const { return run_; }
  long checks() const { return checks_; }
  long fails() const { return fails_; }
  bool ok() const { return fails_ == 0 && checks_ > 0; }

  // One check. On failure, prints "FAIL [cycle N]: <detail>" for the first few.
  bool expect(bool pass, const char* fmt, ...) __attribute__((format(printf, 3, 4))) {
    ++checks_;
    if (pass) return true;
    if (++fails_ <= max_prints_) {
      std::printf("FAIL");
      if (cycle_ >= 0) std::printf(" cycle %ld", cycle_);
      std::printf(": ");
      va_list args;
      va_start(args, fmt);
      std::vprintf(fmt, args);
      va_end(args);
      std::printf("\n");
    }
    return false;
  }

  // The cycle printed with failures (-1: none).
  void set_cycle(long cycle) { cycle_ = cycle; }

  // Ends the run at once: "RESULT FAIL <run>: <why>", coverage written, exit 1.
  [[noreturn]] void fail_now(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    std::printf("RESULT FAIL %s: ", run_.c_str());
    va_list args;
    va_start(args, fmt);
    std::vprintf(fmt, args);
    va_end(args);
    std::printf("\n");
    std::fflush(stdout);
    kudu_cov::write();
    std::exit(1);
  }

  // The closing line, "RESULT PASS|FAIL <run>: <checks> checks, <fails> failures[, summary]",
  // and the exit code. A run that checked nothing fails.
  int finish(const std::string& summary = std::string()) {
    std::printf("RESULT %s %s: %ld checks, %ld failures%s%s\n", ok() ? "PASS" : "FAIL", run_.c_str(), checks_,
                fails_, summary.empty() ? "" : ", ", summary.c_str());
    if (checks_ == 0) std::printf("FAIL: no check was made\n");
    std::fflush(stdout);
    kudu_cov::write();
    return ok() ? 0 : 1;
  }

 private:
  std::string run_;
  long max_prints_;
  long checks_ = 0;
  long fails_ = 0;
  long cycle_ = -1;
};

// Cycle watchdog: a bench that runs past its budget fails as a hang.
class Watchdog {
 public:
  Watchdog(Checker& checker, long limit) : checker_(checker), limit_(limit) {}
  long cycles() const { return cycles_; }
  // Counts one cycle; past the limit the run fails.
  void tick() {
    if (++cycles_ > limit_) checker_.fail_now("watchdog after %ld cycles", cycles_);
    checker_.set_cycle(cycles_);
  }

 private:
  Checker& checker_;
  long limit_;
  long cycles_ = 0;
};

// One clock period of a Verilated model with port clk_i: inputs are set by the
// caller before the call; the model is evaluated at the rising and the falling
// edge, 10 time units per period.
template <typename Dut>
void clock_cycle(Dut* dut) {
  dut->eval();
  dut->contextp()->timeInc(5);
  dut->clk_i = 1;
  dut->eval();
  dut->contextp()->timeInc(5);
  dut->clk_i = 0;
  dut->eval();
}

// Asynchronous reset: rst_ni low at once, held for the given cycles, released
// after a falling edge.
template <typename Dut>
void reset_cycles(Dut* dut, int cycles) {
  dut->rst_ni = 0;
  dut->eval();
  for (int cycle = 0; cycle < cycles; ++cycle) clock_cycle(dut);
  dut->rst_ni = 1;
  dut->eval();
}

}  // namespace kudu_unit
