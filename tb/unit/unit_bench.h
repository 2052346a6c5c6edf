// Scaffolding shared by the unit benches: check counting with a capped failure
// print, the cycle watchdog, the closing RESULT line, the clock edge, reset and
// the short reset shapes.
#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>

#include "coverage_write.h"

namespace kudu_unit {

// Counts checks and failures of one run. The first failures are printed with
// the caller's detail; the rest are only counted, so a broken unit does not
// flood the log. With a per-kind cap, each format string prints at most that
// many times, so one fault does not hide the others.
class Checker {
 public:
  explicit Checker(std::string run, long max_prints = 12) : run_(std::move(run)), max_prints_(max_prints) {}

  const std::string& run() const { return run_; }
  long checks() const { return checks_; }
  long fails() const { return fails_; }
  bool ok() const { return fails_ == 0 && checks_ > 0; }
  // Whether the failure just counted was printed (for a caller's extra detail lines).
  bool last_printed() const { return last_printed_; }

  // One check. On failure, prints "FAIL cycle N [context]: <detail>" for the first few.
  bool expect(bool pass, const char* fmt, ...) __attribute__((format(printf, 3, 4))) {
    ++checks_;
    last_printed_ = false;
    if (pass) return true;
    ++fails_;
    if (fails_ > max_prints_) return false;
    if (kind_cap_ > 0 && ++kinds_[fmt] > kind_cap_) return false;
    last_printed_ = true;
    std::printf("FAIL");
    if (cycle_ >= 0) std::printf(" cycle %ld", cycle_);
    if (!context_.empty()) std::printf(" [%s]", context_.c_str());
    std::printf(": ");
    va_list args;
    va_start(args, fmt);
    std::vprintf(fmt, args);
    va_end(args);
    std::printf("\n");
    return false;
  }

  // The cycle printed with failures (-1: none).
  void set_cycle(long cycle) { cycle_ = cycle; }
  // A label printed with failures, such as the case or scenario name.
  void set_context(std::string context) { context_ = std::move(context); }
  // At most this many prints per format string (0: no per-kind cap).
  void set_kind_cap(int cap) { kind_cap_ = cap; }

  // RTL assertion failures counted by the context (run with fatalOnError off) fail the run.
  void expect_no_rtl_errors(VerilatedContext* context) {
    const long errors = static_cast<long>(context->errorCount());
    expect(errors == 0, "%ld RTL assertion failures", errors);
  }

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
  int kind_cap_ = 0;
  bool last_printed_ = false;
  std::string context_;
  std::map<const char*, int> kinds_;
};

// Cycle watchdog: a bench that runs past its budget fails as a hang.
class Watchdog {
 public:
  Watchdog(Checker& checker, long limit) : checker_(checker), limit_(limit) {}
  long cycles() const { return cycles_; }
  long limit() const { return limit_; }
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

// The same period with the caller's action between the rising and the falling
// edge, for inputs that change right after the edge (an asynchronous source,
// data that is don't-care outside its strobe).
template <typename Dut, typename AfterRise>
void clock_cycle(Dut* dut, AfterRise&& after_rise) {
  dut->eval();
  dut->contextp()->timeInc(5);
  dut->clk_i = 1;
  dut->eval();
  after_rise();
  dut->contextp()->timeInc(5);
  dut->clk_i = 0;
  dut->eval();
}

// rst_ni low at once, away from a clock edge (the reset is asynchronous).
template <typename Dut>
void assert_reset(Dut* dut) {
  dut->rst_ni = 0;
  dut->eval();
}

// rst_ni high, away from a clock edge (after a falling edge).
template <typename Dut>
void release_reset(Dut* dut) {
  dut->rst_ni = 1;
  dut->eval();
}

// Asynchronous reset: rst_ni low at once, held for the given cycles, released
// after a falling edge.
template <typename Dut>
void reset_cycles(Dut* dut, int cycles) {
  assert_reset(dut);
  for (int cycle = 0; cycle < cycles; ++cycle) clock_cycle(dut);
  release_reset(dut);
}

// The same with the caller's check in reset: each(0) right after rst_ni falls,
// before any edge, then each(n) after the n-th edge in reset.
template <typename Dut, typename Each>
void reset_cycles(Dut* dut, int cycles, Each&& each) {
  assert_reset(dut);
  each(0);
  for (int cycle = 0; cycle < cycles; ++cycle) {
    clock_cycle(dut);
    each(cycle + 1);
  }
  release_reset(dut);
}

// The reset has no minimum width. The short shapes the benches drive: rst_ni
// falls in the instant of a rising edge, either evaluated just before the edge
// in that time step (released with the clock still high) or in one evaluation
// with it (released after the falling edge); rst_ni low across exactly one
// rising edge; a pulse between two edges that meets none.
enum class ShortReset { kBeforeEdge, kWithEdge, kOneEdge, kNoEdge };

inline const char* shape_name(ShortReset shape) {
  switch (shape) {
    case ShortReset::kBeforeEdge:
      return "reset falling at an edge, evaluated before it";
    case ShortReset::kWithEdge:
      return "reset falling at an edge, evaluated with it";
    case ShortReset::kOneEdge:
      return "reset across one edge";
    default:
      return "reset pulse meeting no edge";
  }
}

// The checks a short reset makes, each named by the shape and the moment.
enum class ResetCheck {
  kBeforeEdgeFall,     // kBeforeEdge: rst_ni low, evaluated before the edge
  kBeforeEdgeInReset,  // kBeforeEdge: after the edge, rst_ni still low
  kWithEdgeFall,       // kWithEdge: after the edge rst_ni fell at
  kOneEdgeFall,        // kOneEdge: rst_ni low, before its edge
  kOneEdgeInReset,     // kOneEdge: after its edge, rst_ni still low
  kNoEdgeFall,         // kNoEdge: rst_ni low
  kReleased,           // every shape: after the release
};

// The usual wording of each check's moment, for the bench's failure message.
inline const char* reset_check_when(ResetCheck check) {
  switch (check) {
    case ResetCheck::kBeforeEdgeFall:
      return "at once when rst_ni falls at the edge";
    case ResetCheck::kBeforeEdgeInReset:
      return "after the edge in reset";
    case ResetCheck::kWithEdgeFall:
      return "after the edge rst_ni fell at";
    case ResetCheck::kOneEdgeFall:
      return "at once in reset";
    case ResetCheck::kOneEdgeInReset:
      return "after the edge in reset";
    case ResetCheck::kNoEdgeFall:
      return "at once in a pulse between edges";
    default:
      return "after the release";
  }
}

// One short reset of the given shape, starting right after a falling edge with
// the caller's inputs already set (the caller quiets whatever must not act).
// on_edge() runs once for each rising edge the shape makes, before the checks
// that follow it: at the start of the period for kBeforeEdge and kWithEdge,
// right after the edge for kOneEdge, never for kNoEdge (a watchdog tick, a
// cycle count). expect(check, when) makes the caller's reset-state check, with
// when the usual wording of its moment; the last is always kReleased. The
// model side of the reset is the caller's, after the return.
template <typename Dut, typename OnEdge, typename Expect>
void short_reset(Dut* dut, ShortReset shape, OnEdge&& on_edge, Expect&& expect) {
  VerilatedContext* ctx = dut->contextp();
  auto check = [&](ResetCheck point) { expect(point, reset_check_when(point)); };
  switch (shape) {
    case ShortReset::kBeforeEdge:
      on_edge();
      ctx->timeInc(5);
      dut->rst_ni = 0;
      dut->eval();
      check(ResetCheck::kBeforeEdgeFall);
      dut->clk_i = 1;
      dut->eval();
      check(ResetCheck::kBeforeEdgeInReset);
      ctx->timeInc(2);
      dut->rst_ni = 1;
      dut->eval();
      ctx->timeInc(3);
      dut->clk_i = 0;
      dut->eval();
      break;
    case ShortReset::kWithEdge:
      on_edge();
      ctx->timeInc(5);
      dut->rst_ni = 0;
      dut->clk_i = 1;
      dut->eval();
      check(ResetCheck::kWithEdgeFall);
      ctx->timeInc(5);
      dut->clk_i = 0;
      dut->eval();
      dut->rst_ni = 1;
      dut->eval();
      break;
    case ShortReset::kOneEdge:
      reset_cycles(dut, 1, [&](int edge) {
        if (edge > 0) on_edge();
        check(edge == 0 ? ResetCheck::kOneEdgeFall : ResetCheck::kOneEdgeInReset);
      });
      break;
    case ShortReset::kNoEdge:
      assert_reset(dut);
      check(ResetCheck::kNoEdgeFall);
      ctx->timeInc(1);
      release_reset(dut);
      break;
  }
  check(ResetCheck::kReleased);
}

// The value of a numeric plusarg such as +seed=31, or the fallback.
inline uint64_t plusarg_u64(VerilatedContext* context, const char* name, uint64_t fallback) {
  const std::string prefix = std::string(name) + "=";
  const char* match = context->commandArgsPlusMatch(prefix.c_str());
  if (!match || !*match) return fallback;
  const std::string text(match);
  const size_t equals = text.find('=');
  if (equals == std::string::npos) return fallback;
  return std::strtoull(text.c_str() + equals + 1, nullptr, 0);
}

// Whether a flag plusarg such as +stall16 is given.
inline bool plusarg_flag(VerilatedContext* context, const char* name) {
  const char* match = context->commandArgsPlusMatch(name);
  return match && *match;
}

}  // namespace kudu_unit
