// Unit test of kudu_interlock against kudu_il::Interlock, cycle for cycle: short resets
// and a one-edge reset from random initial state, each cause, limits at and one below,
// run lengths N-1 and N, clears while the condition holds and after it has gone,
// restarts, close spacing, a settings swap at the boundary, reset in operation, the
// saturation of the run counters, the quiet timer and the trip count, seeded random traffic.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkudu_interlock_tb.h"
#include "kudu_interlock_model.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

using kudu_il::Cfg;
using kudu_il::Inputs;
using kudu_il::Outputs;

constexpr uint32_t kMask18 = (1u << 18) - 1;
constexpr long kWatchdogCycles = 3000000;
// The saturation block idles through the whole 24-bit quiet timer once.
constexpr long kSaturationWatchdogCycles = (1L << 24) + 2000000;
constexpr uint32_t kRunMax = (1u << kudu_il::kCountW) - 1;
constexpr uint32_t kQuietMax = (1u << kudu_il::kQuietW) - 1;
constexpr uint32_t kTripCountMax = (1u << kudu_il::kTripCountW) - 1;

int32_t sign18(uint32_t raw) {
  raw &= kMask18;
  return (raw & (1u << 17)) ? static_cast<int32_t>(raw) - (1 << 18) : static_cast<int32_t>(raw);
}

class Bench {
 public:
  Bench(VerilatedContext* ctx, kudu_unit::Checker& checker, uint64_t seed, long watchdog_cycles = kWatchdogCycles)
      : dut_(new Vkudu_interlock_tb(ctx)), checker_(checker), watchdog_(checker, watchdog_cycles), scramble_(seed) {
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    drive(Inputs{});
    dut_->eval();
  }

  // Reset held for a few cycles, with the outputs checked in reset; the model restarts.
  void reset(int cycles = 3) {
    kudu_unit::reset_cycles(dut_.get(), cycles, [&](int) {
      model_.reset();
      compare("in reset");
    });
    model_.reset();
    have_last_valid_ = false;
  }

  // Asynchronous reset in the middle of whatever runs: rst_ni falls between edges.
  void reset_now() { reset(2); }

  // A short reset of one of the shapes of kudu_unit::short_reset. Valid,
  // boundary and clear are low from the call on; the outputs follow the model's
  // reset at once. The one-edge shape is as reset(1): its edge does not tick
  // the watchdog, and both its checks in reset are worded "in reset".
  void short_reset(kudu_unit::ShortReset shape) {
    using kudu_unit::ResetCheck;
    drive(base());
    kudu_unit::short_reset(
        dut_.get(), shape,
        [&]() {
          if (shape != kudu_unit::ShortReset::kOneEdge) watchdog_.tick();
        },
        [&](ResetCheck check, const char* when) {
          if (check == ResetCheck::kOneEdgeFall || check == ResetCheck::kOneEdgeInReset) when = "in reset";
          if (check == ResetCheck::kNoEdgeFall) when = "at once in a reset pulse between edges";
          model_.reset();
          compare(when);
        });
    have_last_valid_ = false;
  }

  // One clock cycle with these pins; the model steps with the same pins.
  void cycle(const Inputs& in) {
    watchdog_.tick();
    drive(in);
    kudu_unit::clock_cycle(dut_.get(), [&]() {
      // The monitor data are read only with mon_valid_i: anything may show between.
      if (scramble_data_) {
        dut_->mon_u_i_i = static_cast<uint32_t>(scramble_()) & kMask18;
        dut_->mon_u_q_i = static_cast<uint32_t>(scramble_()) & kMask18;
        dut_->mon_v_i_i = static_cast<uint32_t>(scramble_()) & kMask18;
        dut_->mon_v_q_i = static_cast<uint32_t>(scramble_()) & kMask18;
        dut_->mon_index_i = static_cast<uint32_t>(scramble_()) & 0xffff;
        dut_->mon_phase_i = scramble_() & 3;
        dut_->mon_first_i = scramble_() & 1;
      }
    });
    const bool was_tripped = model_.outputs().trip;
    model_.step(in);
    ++now_;
    if (in.mon_valid) {
      valid_cycle_[in.index & 0xffff] = now_ - 1;
      last_valid_cycle_ = now_ - 1;
      have_last_valid_ = true;
    }
    const kudu_il::CompareTrace& trace = model_.last_compare();
    if (trace.latch) ++latches_;
    if (trace.latch && !was_tripped) {
      // The trip output must rise now (visible in cycle now_) for the sample of that index.
      const long latency = now_ - valid_cycle_[trace.index & 0xffff];
      max_latency_ = std::max(max_latency_, latency);
      min_latency_ = std::min(min_latency_, latency);
      ++trips_seen_;
      checker_.expect(dut_->trip_o != 0, "trip_o high %ld cycles after the offending sample's valid", latency);
    }
    compare("cycle");
  }

  // Idle cycles (no sample), with clear and boundary low unless given.
  void idle(int cycles, bool clear = false) {
    for (int cycle_count = 0; cycle_count < cycles; ++cycle_count) {
      Inputs in = base();
      in.clear = clear;
      cycle(in);
    }
  }

  // One monitor sample, then gap - 1 idle cycles.
  void sample(int32_t v_i, int32_t v_q, int32_t u_i, int32_t u_q, int phase, int gap, bool clear = false) {
    Inputs in = base();
    in.mon_valid = true;
    in.v_i = v_i;
    in.v_q = v_q;
    in.u_i = u_i;
    in.u_q = u_q;
    in.phase = phase;
    in.index = next_index_;
    in.first = next_index_ == 0;
    in.clear = clear;
    next_index_ = (next_index_ + 1) & 0xffff;
    cycle(in);
    idle(gap - 1, clear);
  }

  // A boundary strobe: the shadow set becomes active and every run restarts; the
  // next sample starts a new pulse (index 0, first).
  void boundary() {
    Inputs in = base();
    in.boundary = true;
    cycle(in);
    next_index_ = 0;
  }

  void set_cfg(const Cfg& cfg) { shadow_ = cfg; }
  const Cfg& shadow() const { return shadow_; }
  void set_index(uint32_t index) { next_index_ = index & 0xffff; }
  uint32_t next_index() const { return next_index_; }
  void set_scramble(bool on) { scramble_data_ = on; }

  const Outputs model_out() const { return model_.outputs(); }
  const kudu_il::Interlock& model() const { return model_; }
  long now() const { return now_; }
  long max_latency() const { return max_latency_; }
  long min_latency() const { return trips_seen_ ? min_latency_ : 0; }
  long trips_seen() const { return trips_seen_; }
  // Trips latched by the model, re-trips in a release cycle included.
  long latches() const { return latches_; }
  // The outputs as the block shows them now (count and gone, for the saturation checks).
  uint32_t dut_count() const { return dut_->trip_count_o; }
  bool dut_gone() const { return dut_->gone_o != 0; }
  bool dut_trip() const { return dut_->trip_o != 0; }
  bool last_valid_within(int cycles) const { return have_last_valid_ && now_ - last_valid_cycle_ <= cycles; }

 private:
  Inputs base() const {
    Inputs in;
    in.cfg = shadow_;
    return in;
  }

  // The packed form of a set, packed again only when the set changes: the
  // long saturation runs would spend most of their time packing otherwise.
  struct PackedCfg {
    bool valid = false;
    Cfg cfg;
    uint32_t words[kudu_il::kCfgWords] = {};
    const uint32_t* of(const Cfg& wanted) {
      if (!valid || cfg != wanted) {
        kudu_il::pack_cfg(wanted, words);
        cfg = wanted;
        valid = true;
      }
      return words;
    }
  };

  void drive(const Inputs& in) {
    const uint32_t* words = packed_shadow_.of(in.cfg);
    for (int word = 0; word < kudu_il::kCfgWords; ++word) dut_->cfg_i[word] = words[word];
    dut_->boundary_i = in.boundary;
    dut_->mon_valid_i = in.mon_valid;
    dut_->mon_u_i_i = static_cast<uint32_t>(in.u_i) & kMask18;
    dut_->mon_u_q_i = static_cast<uint32_t>(in.u_q) & kMask18;
    dut_->mon_v_i_i = static_cast<uint32_t>(in.v_i) & kMask18;
    dut_->mon_v_q_i = static_cast<uint32_t>(in.v_q) & kMask18;
    dut_->mon_index_i = in.index & 0xffff;
    dut_->mon_phase_i = in.phase & 3;
    dut_->mon_first_i = in.first;
    dut_->clear_i = in.clear;
  }

  // The active set is compared as its 240 packed bits, the same test as field
  // by field.
  bool active_matches(const Cfg& want) {
    const uint32_t* want_words = packed_active_.of(want);
    for (int word = 0; word < kudu_il::kCfgWords; ++word) {
      const int bits = std::min(32, kudu_il::kCfgBits - 32 * word);
      const uint32_t mask = bits >= 32 ? ~0u : ((1u << bits) - 1);
      if (((dut_->cfg_active_o[word] ^ want_words[word]) & mask) != 0) return false;
    }
    return true;
  }

  void compare(const char* where) {
    const Outputs want = model_.outputs();
    const bool active_same = active_matches(want.active);
    const bool same = (dut_->trip_o != 0) == want.trip && static_cast<int>(dut_->trip_cause_o) == want.cause &&
                      dut_->trip_index_o == want.index && dut_->trip_count_o == want.count &&
                      (dut_->gone_o != 0) == want.gone && active_same;
    checker_.expect(same,
                    "%s: outputs differ from the model (trip %u/%d cause %u/%d index %u/%u count %u/%u gone %u/%d "
                    "active %s; quiet %u)",
                    where, dut_->trip_o, want.trip, dut_->trip_cause_o, want.cause, dut_->trip_index_o, want.index,
                    dut_->trip_count_o, want.count, dut_->gone_o, want.gone,
                    active_same ? "equal" : "differs", model_.quiet());
  }

  std::unique_ptr<Vkudu_interlock_tb> dut_;
  kudu_il::Interlock model_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
  std::mt19937_64 scramble_;
  bool scramble_data_ = true;
  Cfg shadow_;
  PackedCfg packed_shadow_;
  PackedCfg packed_active_;
  uint32_t next_index_ = 0;
  long now_ = 0;
  long valid_cycle_[65536] = {};
  long last_valid_cycle_ = 0;
  bool have_last_valid_ = false;
  long max_latency_ = 0;
  long min_latency_ = 1L << 40;
  long trips_seen_ = 0;
  long latches_ = 0;
};

// A configuration with every cause off and long runs: each scenario turns on its own.
Cfg quiet_cfg() {
  Cfg cfg;
  cfg.field_lim_sq = (uint64_t{1} << 36) - 1;
  cfg.drive_lim_sq = (uint64_t{1} << 36) - 1;
  cfg.fall_drive_sq = (uint64_t{1} << 36) - 1;
  cfg.field_count = 1;
  cfg.drive_count = 1;
  cfg.decay_count = 1;
  cfg.fall_count = 1;
  cfg.clear_quiet = 40;
  return cfg;
}

constexpr int kGap = 12;  // cycles between samples in the directed cases

// Starts a scenario: its configuration is loaded through a boundary, with no trip held.
void begin(Bench& bench, kudu_unit::Checker& checker, const char* name, const Cfg& cfg) {
  checker.set_context(name);
  bench.reset();
  bench.set_cfg(cfg);
  bench.idle(2);
  bench.boundary();
  bench.idle(3);
  checker.expect(bench.model_out().active == cfg, "configuration active after the boundary");
  checker.expect(!bench.model_out().trip, "no trip at the start");
}

// The first thing the model ever sees: from its random power-up state (+verilator+rand+reset+2),
// rst_ni low across exactly one clock edge, then idle clocks with no monitor sample. No
// assertion may fire (the reset is legal at any width), the outputs follow the model, and
// a normal field trip afterwards still matches it.
void case_one_edge_reset(Bench& bench, kudu_unit::Checker& checker, VerilatedContext* ctx) {
  checker.set_context("one-edge reset from random state");
  const uint64_t errors_before = ctx->errorCount();
  bench.reset(1);
  bench.idle(40);
  checker.expect(ctx->errorCount() == errors_before,
                 "%llu RTL assertion failures after a reset across one clock edge (messages above)",
                 static_cast<unsigned long long>(ctx->errorCount() - errors_before));
  checker.expect(!bench.model_out().trip && bench.model_out().count == 0, "no trip and no count after the reset");
  // A normal trip after it: field above the limit for the run length, against the model.
  checker.set_context("trip after the one-edge reset");
  const uint64_t errors_after_reset = ctx->errorCount();
  const int32_t amp = 75000;
  Cfg cfg = quiet_cfg();
  cfg.field_en = true;
  cfg.field_lim_sq = static_cast<uint64_t>(amp) * amp;
  cfg.field_count = 2;
  bench.set_cfg(cfg);
  bench.boundary();
  bench.idle(3);
  bench.sample(amp, 0, 0, 0, 1, kGap);
  checker.expect(!bench.model_out().trip, "one sample at the limit does not trip a run of 2");
  bench.sample(0, amp, 0, 0, 1, kGap);
  checker.expect(bench.model_out().trip && bench.model_out().cause == kudu_il::kCauseField &&
                     bench.model_out().index == 1 && bench.model_out().count == 1,
                 "the second sample at the limit trips with cause field, index 1, count 1");
  checker.expect(ctx->errorCount() == errors_after_reset, "%llu RTL assertion failures during the trip",
                 static_cast<unsigned long long>(ctx->errorCount() - errors_after_reset));
}

// Short resets, first in the run, from the random power-up state
// (+verilator+rand+reset+2). Each shape of kudu_unit::short_reset runs at
// power-up on a block of its own, so each starts from random state, and then in
// operation on that block: a field trip's offending sample at every stage of
// the trip pipeline and after the trip has latched; a decay ratio check in
// flight; a clear releasing a trip whose condition has gone; the cycle after a
// settings swap at a boundary. After each reset no RTL assertion may fire, no
// trip, cause, index or count shows, and a field trip afterwards matches the
// model cycle by cycle. The blocks stay alive to the end of the run, so their
// coverage is written with the rest.
void case_short_resets(kudu_unit::Checker& checker, VerilatedContext* ctx,
                       std::vector<std::unique_ptr<Bench>>& blocks) {
  using Shape = kudu_unit::ShortReset;
  const Shape shapes[] = {Shape::kBeforeEdge, Shape::kWithEdge, Shape::kOneEdge, Shape::kNoEdge};
  const int32_t amp = 75000;
  Cfg field = quiet_cfg();
  field.field_en = true;
  field.field_lim_sq = static_cast<uint64_t>(amp) * amp;
  field.field_count = 2;
  Cfg decay = quiet_cfg();
  decay.decay_en = true;
  decay.decay_ratio = 200000;
  decay.decay_count = 1;
  decay.ratio_min_sq = 100;
  for (int index = 0; index < 4; ++index) {
    const Shape shape = shapes[index];
    Bench& block = *blocks[index];
    const std::string shape_name = kudu_unit::shape_name(shape);
    const uint64_t shape_errors_before = ctx->errorCount();
    int resets = 0;
    // After a reset: nothing latched or counted; then a field trip from a new
    // set, against the model; then no assertion may have fired since the reset
    // began.
    auto resume_and_check = [&](uint64_t errors_before, const std::string& where) {
      ++resets;
      checker.expect(!block.model_out().trip && block.model_out().count == 0,
                     "no trip and no count after the %s %s", shape_name.c_str(), where.c_str());
      block.set_cfg(field);
      block.idle(2);
      block.boundary();
      block.idle(3);
      block.sample(amp, 0, 0, 0, 1, kGap);
      block.sample(0, -amp, 0, 0, 1, kGap);
      checker.expect(block.model_out().trip && block.model_out().cause == kudu_il::kCauseField &&
                         block.model_out().index == 1 && block.model_out().count == 1,
                     "a field trip after the %s %s: cause field, index 1, count 1", shape_name.c_str(),
                     where.c_str());
      const uint64_t fired = ctx->errorCount() - errors_before;
      checker.expect(fired == 0, "%llu RTL assertion failures after a %s %s (messages above)",
                     static_cast<unsigned long long>(fired), shape_name.c_str(), where.c_str());
    };

    checker.set_context("power-up, " + shape_name);
    uint64_t errors_before = ctx->errorCount();
    block.short_reset(shape);
    block.idle(40);
    resume_and_check(errors_before, "at power-up");

    // A field trip in the making and latched: the reset comes this many cycles
    // after the valid of the sample that completes the run.
    for (int offset = 0; offset <= kudu_il::kTripLatency + 2; ++offset) {
      const std::string where = std::to_string(offset) + " cycles after a field trip's sample";
      checker.set_context(shape_name + ", " + where);
      block.set_cfg(field);
      block.boundary();
      block.idle(3);
      block.sample(amp, 0, 1000, 0, 1, kGap);
      block.sample(-amp, 0, 1000, 0, 1, 1);
      block.idle(offset);
      errors_before = ctx->errorCount();
      block.short_reset(shape);
      resume_and_check(errors_before, where);
    }
    // A decay collapse with its ratio check in flight (samples 3 cycles apart).
    for (int offset = 0; offset <= kudu_il::kTripLatency; ++offset) {
      const std::string where = std::to_string(offset) + " cycles after a decay ratio hit";
      checker.set_context(shape_name + ", " + where);
      block.set_cfg(decay);
      block.boundary();
      block.idle(3);
      block.sample(100000, 0, 0, 0, 2, 3);
      block.sample(10000, 0, 0, 0, 3, 1);
      block.idle(offset);
      errors_before = ctx->errorCount();
      block.short_reset(shape);
      resume_and_check(errors_before, where);
    }
    // A clear releasing a trip whose condition has gone: the reset comes in the
    // cycle after the release, with the clear still high.
    {
      const std::string where = "during a clear";
      checker.set_context(shape_name + ", " + where);
      block.idle(static_cast<int>(field.clear_quiet) + 2);
      checker.expect(block.model_out().trip && block.model_out().gone, "the trip's condition has gone");
      block.idle(1, true);
      checker.expect(!block.model_out().trip, "the clear released the trip");
      errors_before = ctx->errorCount();
      block.short_reset(shape);
      resume_and_check(errors_before, where);
    }
    // The cycle after a settings swap, with a trip latched from before.
    {
      const std::string where = "in the cycle after a boundary";
      checker.set_context(shape_name + ", " + where);
      block.set_cfg(decay);
      block.boundary();
      errors_before = ctx->errorCount();
      block.short_reset(shape);
      resume_and_check(errors_before, where);
    }
    std::printf("short resets, %s: %d resets, %llu RTL assertion failures\n", shape_name.c_str(), resets,
                static_cast<unsigned long long>(ctx->errorCount() - shape_errors_before));
  }
}

// Field limit: exactly at the limit hits, one below does not; runs of N-1 and N.
void case_field(Bench& bench, kudu_unit::Checker& checker) {
  const int32_t amp = 90000;
  const uint64_t limit = static_cast<uint64_t>(amp) * amp;
  Cfg cfg = quiet_cfg();
  cfg.field_en = true;
  cfg.field_lim_sq = limit + 1;  // one above |v|^2: never hits
  cfg.field_count = 3;
  begin(bench, checker, "field below limit", cfg);
  for (int count = 0; count < 10; ++count) bench.sample(amp, 0, 100, 0, 2, kGap);
  checker.expect(!bench.model_out().trip, "|v|^2 = limit - 1 never trips");

  cfg.field_lim_sq = limit;  // |v|^2 exactly at the limit hits
  begin(bench, checker, "field run N-1", cfg);
  bench.sample(amp, 0, 100, 0, 1, kGap);
  bench.sample(0, amp, 100, 0, 1, kGap);
  bench.sample(amp - 1, 0, 100, 0, 2, kGap);  // breaks the run
  bench.sample(amp, 0, 100, 0, 2, kGap);
  bench.sample(-amp, 0, 100, 0, 2, kGap);
  checker.expect(!bench.model_out().trip, "runs of N-1 = 2 at the limit do not trip");
  checker.set_context("field run N");
  bench.sample(0, -amp, 100, 0, 2, kGap);
  checker.expect(bench.model_out().trip && bench.model_out().cause == kudu_il::kCauseField,
                 "a run of N = 3 at the limit trips with cause field");
  checker.expect(bench.model_out().index == 5, "trip index is the sample that completed the run (5), got %u",
                 bench.model_out().index);

  // Clear while the field stays above the limit (one sample per 12 cycles, quiet 40): held.
  checker.set_context("field clear while held");
  for (int count = 0; count < 8; ++count) bench.sample(amp, 0, 100, 0, 2, kGap, true);
  checker.expect(bench.model_out().trip && !bench.model_out().gone, "a clear while the condition holds does nothing");
  // The condition goes: samples below the limit. A clear before the quiet time does nothing.
  checker.set_context("field clear before gone");
  bench.sample(amp - 1, 0, 100, 0, 2, kGap);
  bench.sample(amp - 1, 0, 100, 0, 2, kGap, true);
  checker.expect(bench.model_out().trip, "a clear before the quiet time has passed does nothing");
  checker.set_context("field clear after gone");
  bench.sample(amp - 1, 0, 100, 0, 2, kGap);
  bench.sample(amp - 1, 0, 100, 0, 2, kGap);
  checker.expect(bench.model_out().gone, "gone after the quiet time without a hit");
  bench.idle(1, true);
  checker.expect(!bench.model_out().trip && bench.model_out().cause == kudu_il::kCauseNone,
                 "a clear after the condition has gone releases");
  checker.expect(bench.model_out().count == 1, "one trip counted");
}

// Drive limit on |u|^2, and a clear held high that releases at the first gone cycle.
void case_drive(Bench& bench, kudu_unit::Checker& checker) {
  const int32_t u_re = 60000;
  const int32_t u_im = -45000;
  const uint64_t level = static_cast<uint64_t>(u_re) * u_re + static_cast<uint64_t>(u_im) * u_im;
  Cfg cfg = quiet_cfg();
  cfg.drive_en = true;
  cfg.drive_lim_sq = level + 1;
  cfg.drive_count = 4;
  cfg.clear_quiet = 25;
  begin(bench, checker, "drive below limit", cfg);
  for (int count = 0; count < 8; ++count) bench.sample(1000, 0, u_re, u_im, 1, kGap);
  checker.expect(!bench.model_out().trip, "|u|^2 = limit - 1 never trips");
  cfg.drive_lim_sq = level;
  begin(bench, checker, "drive run N-1", cfg);
  for (int count = 0; count < 3; ++count) bench.sample(1000, 0, u_re, u_im, 1, kGap);
  bench.sample(1000, 0, u_re - 1, u_im, 1, kGap);
  checker.expect(!bench.model_out().trip, "a run of N-1 = 3 does not trip");
  checker.set_context("drive run N");
  for (int count = 0; count < 4; ++count) bench.sample(1000, 0, -u_re, u_im, 2, kGap);
  checker.expect(bench.model_out().trip && bench.model_out().cause == kudu_il::kCauseDrive,
                 "a run of N = 4 trips with cause drive");
  checker.set_context("drive clear held high");
  for (int count = 0; count < 6; ++count) bench.idle(kGap, true);
  checker.expect(!bench.model_out().trip, "clear held high releases once gone");
  checker.set_context("drive re-trip");
  for (int count = 0; count < 4; ++count) bench.sample(1000, 0, u_re, -u_im, 2, kGap);
  checker.expect(bench.model_out().trip && bench.model_out().count == 2, "trips again and counts 2");
}

// Decay quench: the ratio exactly at the threshold does not hit, one LSB above does;
// the floor ratio_min_sq at and one above the previous |v|^2.
void case_decay(Bench& bench, kudu_unit::Checker& checker) {
  // |v_(k-1)|^2 = 2^26 (8192^2), |v_k|^2 = 8000^2 = 250000 * 2^26 / 2^18.
  Cfg cfg = quiet_cfg();
  cfg.decay_en = true;
  cfg.decay_ratio = 250000;
  cfg.decay_count = 1;
  cfg.ratio_min_sq = uint64_t{1} << 26;
  begin(bench, checker, "decay ratio at threshold", cfg);
  bench.sample(8192, 0, 0, 0, 2, kGap);  // last flattop sample
  bench.sample(8000, 0, 0, 0, 3, kGap);  // first decay sample: ratio exactly R
  checker.expect(!bench.model_out().trip, "a ratio exactly at the threshold does not hit");
  cfg.decay_ratio = 250001;
  begin(bench, checker, "decay ratio below threshold", cfg);
  bench.sample(8192, 0, 0, 0, 2, kGap);
  bench.sample(0, 8000, 0, 0, 3, kGap);
  checker.expect(bench.model_out().trip && bench.model_out().cause == kudu_il::kCauseDecay,
                 "a ratio one step below the threshold trips with cause decay");
  cfg.ratio_min_sq = (uint64_t{1} << 26) + 1;
  begin(bench, checker, "decay floor", cfg);
  bench.sample(8192, 0, 0, 0, 2, kGap);
  bench.sample(8000, 0, 0, 0, 3, kGap);
  checker.expect(!bench.model_out().trip, "no ratio check below the floor");

  // Runs of M-1 and M with a fast collapse (each sample 0.9 of the previous amplitude).
  cfg = quiet_cfg();
  cfg.decay_en = true;
  cfg.decay_ratio = 235930;  // 0.9 of 2^18: ratios of 0.81 hit
  cfg.decay_count = 5;
  cfg.ratio_min_sq = 400 * 400;
  begin(bench, checker, "decay run M-1", cfg);
  double amp = 100000;
  bench.sample(static_cast<int32_t>(amp), 0, 50000, 0, 2, kGap);
  for (int count = 0; count < 4; ++count) {
    amp *= 0.9;
    bench.sample(static_cast<int32_t>(amp), 0, 0, 0, 3, kGap);
  }
  bench.sample(static_cast<int32_t>(amp), 0, 0, 0, 3, kGap);  // ratio 1 breaks the run
  checker.expect(!bench.model_out().trip, "a decay run of M-1 = 4 does not trip");
  checker.set_context("decay run M");
  for (int count = 0; count < 5; ++count) {
    amp *= 0.9;
    bench.sample(static_cast<int32_t>(amp), 0, 0, 0, 3, kGap);
  }
  checker.expect(bench.model_out().trip && bench.model_out().cause == kudu_il::kCauseDecay,
                 "a decay run of M = 5 trips");
  // Not in decay: the same collapse in flattop is not a decay hit.
  checker.set_context("decay only in decay");
  begin(bench, checker, "decay only in decay", cfg);
  amp = 100000;
  for (int count = 0; count < 10; ++count) {
    bench.sample(static_cast<int32_t>(amp), 0, 0, 0, 2, kGap);
    amp *= 0.9;
  }
  checker.expect(!bench.model_out().trip, "no decay hit outside decay");
}

// Fall quench: fill/flattop, drive at the level exactly and one below.
void case_fall(Bench& bench, kudu_unit::Checker& checker) {
  Cfg cfg = quiet_cfg();
  cfg.fall_en = true;
  cfg.fall_ratio = 255000;  // about 0.973
  cfg.fall_count = 3;
  cfg.fall_drive_sq = 50000ull * 50000ull;
  cfg.ratio_min_sq = 1000 * 1000;
  begin(bench, checker, "fall drive below level", cfg);
  double amp = 120000;
  for (int count = 0; count < 8; ++count) {
    bench.sample(static_cast<int32_t>(amp), 0, 49999, 0, 2, kGap);
    amp *= 0.95;
  }
  checker.expect(!bench.model_out().trip, "drive one below the level never trips");
  begin(bench, checker, "fall run N-1", cfg);
  amp = 120000;
  bench.sample(static_cast<int32_t>(amp), 0, 50000, 0, 1, kGap);
  for (int count = 0; count < 2; ++count) {
    amp *= 0.95;
    bench.sample(static_cast<int32_t>(amp), 0, 50000, 0, 1, kGap);
  }
  bench.sample(static_cast<int32_t>(amp), 0, 50000, 0, 2, kGap);  // no fall: breaks the run
  checker.expect(!bench.model_out().trip, "a fall run of N-1 = 2 does not trip");
  checker.set_context("fall run N");
  for (int count = 0; count < 3; ++count) {
    amp *= 0.95;
    bench.sample(static_cast<int32_t>(amp), 0, 0, 50000, 2, kGap);
  }
  checker.expect(bench.model_out().trip && bench.model_out().cause == kudu_il::kCauseFall,
                 "a fall run of N = 3 trips with cause fall");
}

// Restarts: mon_first, an index jump and a boundary each restart a run.
void case_restart(Bench& bench, kudu_unit::Checker& checker) {
  const int32_t amp = 70000;
  Cfg cfg = quiet_cfg();
  cfg.field_en = true;
  cfg.field_lim_sq = static_cast<uint64_t>(amp) * amp;
  cfg.field_count = 3;
  begin(bench, checker, "restart on first", cfg);
  bench.sample(amp, 0, 0, 0, 1, kGap);
  bench.sample(amp, 0, 0, 0, 1, kGap);
  bench.set_index(0);  // mon_first: a new pulse
  bench.sample(amp, 0, 0, 0, 1, kGap);
  bench.sample(amp, 0, 0, 0, 1, kGap);
  checker.expect(!bench.model_out().trip, "mon_first restarts the run");
  checker.set_context("restart on index jump");
  bench.set_index(7);
  bench.sample(amp, 0, 0, 0, 1, kGap);
  bench.sample(amp, 0, 0, 0, 1, kGap);
  checker.expect(!bench.model_out().trip, "an index jump restarts the run");
  checker.set_context("restart on boundary");
  bench.boundary();
  bench.set_index(9);  // the boundary alone restarts, whatever the index
  bench.sample(amp, 0, 0, 0, 1, kGap);
  bench.sample(amp, 0, 0, 0, 1, kGap);
  checker.expect(!bench.model_out().trip, "a boundary restarts the run");
  bench.sample(amp, 0, 0, 0, 1, kGap);
  checker.expect(bench.model_out().trip, "three in a row trip");
  // A long gap with consecutive indices is not a restart.
  checker.set_context("long gap no restart");
  begin(bench, checker, "long gap no restart", cfg);
  bench.sample(amp, 0, 0, 0, 1, 600);
  bench.sample(amp, 0, 0, 0, 1, 600);
  bench.sample(amp, 0, 0, 0, 1, kGap);
  checker.expect(bench.model_out().trip, "consecutive indices across a long gap still trip");
}

// Close spacing: samples 1 and 2 cycles apart keep limit checks, lose ratio checks.
void case_spacing(Bench& bench, kudu_unit::Checker& checker) {
  Cfg cfg = quiet_cfg();
  cfg.decay_en = true;
  cfg.field_en = true;
  cfg.field_lim_sq = 120000ull * 120000ull;
  cfg.field_count = 2;
  cfg.decay_ratio = 200000;
  cfg.decay_count = 1;
  cfg.ratio_min_sq = 100;
  begin(bench, checker, "close spacing", cfg);
  bench.sample(100000, 0, 0, 0, 2, 1);
  bench.sample(10000, 0, 0, 0, 3, 2);  // collapse, but only 1 cycle after its predecessor
  bench.sample(1000, 0, 0, 0, 3, 3);   // 2 cycles after
  checker.expect(!bench.model_out().trip, "no ratio check below a spacing of 3");
  bench.sample(100, 0, 0, 0, 3, kGap);  // 3 cycles after: checked
  checker.expect(bench.model_out().trip && bench.model_out().cause == kudu_il::kCauseDecay,
                 "a spacing of 3 checks the ratio");
  begin(bench, checker, "close spacing limits", cfg);
  bench.sample(125000, 0, 0, 0, 2, 1);
  bench.sample(125000, 0, 0, 0, 2, 1);
  bench.idle(kGap);
  checker.expect(bench.model_out().trip && bench.model_out().cause == kudu_il::kCauseField,
                 "back-to-back samples still count for the limits");
}

// A settings swap: a new shadow set during a pulse lands at the next boundary only.
void case_swap(Bench& bench, kudu_unit::Checker& checker) {
  const int32_t amp = 80000;
  Cfg cfg = quiet_cfg();
  cfg.field_en = true;
  cfg.field_lim_sq = static_cast<uint64_t>(amp + 10) * (amp + 10);
  cfg.field_count = 2;
  begin(bench, checker, "swap mid pulse", cfg);
  bench.sample(amp, 0, 0, 0, 1, kGap);
  Cfg lower = cfg;
  lower.field_lim_sq = static_cast<uint64_t>(amp) * amp;
  bench.set_cfg(lower);  // written mid-pulse
  for (int count = 0; count < 6; ++count) bench.sample(amp, 0, 0, 0, 2, kGap);
  checker.expect(!bench.model_out().trip, "the new limit does not apply before the boundary");
  checker.expect(bench.model_out().active == cfg, "the active set is still the old one");
  checker.set_context("swap at boundary");
  bench.boundary();
  bench.idle(2);
  checker.expect(bench.model_out().active == lower, "the boundary makes the new set active");
  bench.sample(amp, 0, 0, 0, 1, kGap);
  bench.sample(amp, 0, 0, 0, 1, kGap);
  checker.expect(bench.model_out().trip, "the new limit applies after the boundary");
  // The trip survives a boundary and a swap.
  checker.set_context("trip survives boundary");
  bench.set_cfg(cfg);
  bench.boundary();
  bench.idle(5);
  checker.expect(bench.model_out().trip, "a latched trip survives a boundary");
}

// Reset in operation: mid-run and while tripped; the set reloads once after reset.
void case_reset(Bench& bench, kudu_unit::Checker& checker) {
  const int32_t amp = 70000;
  Cfg cfg = quiet_cfg();
  cfg.field_en = true;
  cfg.field_lim_sq = static_cast<uint64_t>(amp) * amp;
  cfg.field_count = 2;
  begin(bench, checker, "reset mid run", cfg);
  bench.sample(amp, 0, 0, 0, 1, 2);  // reset 2 cycles after a valid: sample in flight
  bench.reset_now();
  checker.expect(!bench.model_out().trip, "reset clears");
  bench.idle(2);
  checker.expect(bench.model_out().active == cfg, "the active set reloads in the first cycle after reset");
  bench.set_index(1);
  bench.sample(amp, 0, 0, 0, 1, kGap);
  checker.expect(!bench.model_out().trip, "the run restarted with the reset");
  bench.sample(amp, 0, 0, 0, 1, kGap);
  checker.expect(bench.model_out().trip, "two in a row after reset trip");
  checker.set_context("reset while tripped");
  bench.reset_now();
  checker.expect(!bench.model_out().trip && bench.model_out().count == 0, "reset clears the trip and its count");
}

// The samples of one cause for the run-counter cases. Field and drive hit at a
// fixed level and one LSB below it breaks the run. Decay and fall hit at every
// sample whose |v| is one LSB below the previous one (a ratio near 1 - 2^-16
// against a threshold of 1 - 2^-18), and a repeated |v| (ratio 1) breaks theirs.
class RunStimulus {
 public:
  static constexpr int32_t kField = 70000;      // field limit, as an amplitude
  static constexpr int32_t kDrive = 60000;      // drive limit
  static constexpr int32_t kFallDrive = 50000;  // drive level of the fall cause
  static constexpr int32_t kTop = 131071;       // start of the ratio causes' walk down

  RunStimulus(Bench& bench, int cause) : bench_(bench), cause_(cause) {}

  // The cause on with the largest run length, 255. With a holder, a second cause
  // (drive for field, field for the others) is on with a run of 1, hit only by holder().
  Cfg cfg(bool with_holder) const {
    Cfg cfg = quiet_cfg();
    cfg.ratio_min_sq = 0;
    switch (cause_) {
      case kudu_il::kCauseField:
        cfg.field_en = true;
        cfg.field_lim_sq = square(kField);
        cfg.field_count = kRunMax;
        cfg.drive_en = with_holder;
        cfg.drive_lim_sq = square(kDrive);
        break;
      case kudu_il::kCauseDrive:
        cfg.drive_en = true;
        cfg.drive_lim_sq = square(kDrive);
        cfg.drive_count = kRunMax;
        cfg.field_en = with_holder;
        cfg.field_lim_sq = square(kField);
        break;
      case kudu_il::kCauseDecay:
        cfg.decay_en = true;
        cfg.decay_ratio = (1u << kudu_il::kRatioW) - 1;
        cfg.decay_count = kRunMax;
        cfg.field_en = with_holder;
        cfg.field_lim_sq = square(kTop);
        break;
      default:
        cfg.fall_en = true;
        cfg.fall_ratio = (1u << kudu_il::kRatioW) - 1;
        cfg.fall_drive_sq = square(kFallDrive);
        cfg.fall_count = kRunMax;
        cfg.field_en = with_holder;
        cfg.field_lim_sq = square(kTop);
        break;
    }
    return cfg;
  }

  int holder_cause() const { return cause_ == kudu_il::kCauseField ? kudu_il::kCauseDrive : kudu_il::kCauseField; }

  // A sample that hits the holder cause with a run of 1, so the block trips on it
  // while the cause under test starts its run (field, drive) or its ratio walk.
  void holder() {
    amp_ = kTop;
    if (cause_ == kudu_il::kCauseField || cause_ == kudu_il::kCauseDrive) {
      send(kField, kDrive, 2);
    } else {
      send(kTop, cause_ == kudu_il::kCauseFall ? kFallDrive : 0, phase());
    }
  }

  // A sample that does not hit: the first of a run for the ratio causes (no
  // predecessor), or one that breaks a run.
  void miss() {
    switch (cause_) {
      case kudu_il::kCauseField:
        send(kField - 1, 0, 2);
        break;
      case kudu_il::kCauseDrive:
        send(1000, kDrive - 1, 2);
        break;
      default:
        send(amp_, cause_ == kudu_il::kCauseFall ? kFallDrive : 0, phase());
        break;
    }
  }

  void hit() {
    switch (cause_) {
      case kudu_il::kCauseField:
        send(kField, 0, 2);
        break;
      case kudu_il::kCauseDrive:
        send(1000, kDrive, 2);
        break;
      default:
        --amp_;
        send(amp_, cause_ == kudu_il::kCauseFall ? kFallDrive : 0, phase());
        break;
    }
  }

  // The index of the sample sent last.
  uint32_t last_index() const { return last_index_; }

 private:
  static uint64_t square(int32_t amp) { return static_cast<uint64_t>(amp) * static_cast<uint64_t>(amp); }
  int phase() const { return cause_ == kudu_il::kCauseDecay ? 3 : 2; }
  void send(int32_t v_i, int32_t u_i, int phase) {
    last_index_ = bench_.next_index();
    bench_.sample(v_i, 0, u_i, 0, phase, kGap);
  }

  Bench& bench_;
  int cause_;
  int32_t amp_ = kTop;
  uint32_t last_index_ = 0;
};

const char* cause_name(int cause) {
  switch (cause) {
    case kudu_il::kCauseField:
      return "field";
    case kudu_il::kCauseDrive:
      return "drive";
    case kudu_il::kCauseDecay:
      return "decay";
    default:
      return "fall";
  }
}

// Run counters at their limit, each cause: runs of 254 and 255 at the largest
// run length, 255; then, with the block tripped by another cause, a run that
// goes on past 255 hits. The counter saturates at 255 (specification 6.3), so
// after a clear the very next hit fires again; a counter that wrapped to zero
// at the 256th hit would need 254 more.
void case_run_saturation(Bench& bench, kudu_unit::Checker& checker) {
  const int causes[] = {kudu_il::kCauseField, kudu_il::kCauseDrive, kudu_il::kCauseDecay, kudu_il::kCauseFall};
  for (int cause : causes) {
    const std::string name = cause_name(cause);
    const long fails_before = checker.fails();
    RunStimulus stim(bench, cause);
    begin(bench, checker, (name + " run of 254 at run length 255").c_str(), stim.cfg(false));
    stim.miss();
    for (uint32_t count = 0; count + 1 < kRunMax; ++count) stim.hit();
    checker.expect(bench.model().run(cause) == kRunMax - 1, "%s: the run stands at 254", name.c_str());
    stim.miss();
    checker.expect(!bench.model_out().trip, "%s: a run of 254 does not trip at run length 255", name.c_str());
    checker.set_context(name + " run of 255 at run length 255");
    for (uint32_t count = 0; count < kRunMax; ++count) stim.hit();
    checker.expect(bench.model_out().trip && bench.model_out().cause == cause &&
                       bench.model_out().index == stim.last_index() && bench.model_out().count == 1,
                   "%s: a run of 255 trips at its last sample, index %u", name.c_str(), stim.last_index());

    begin(bench, checker, (name + " run past 255 while tripped").c_str(), stim.cfg(true));
    stim.holder();
    checker.expect(bench.model_out().trip && bench.model_out().cause == stim.holder_cause(),
                   "%s: the holder cause trips first", name.c_str());
    const int past = 300;
    for (int count = 0; count < past; ++count) stim.hit();
    checker.expect(bench.model().run(cause) == kRunMax, "%s: the run counter holds at 255 after %d more hits",
                   name.c_str(), past);
    checker.expect(bench.model_out().trip && bench.model_out().cause == stim.holder_cause() &&
                       bench.model_out().gone,
                   "%s: still held by the holder cause, whose condition has gone", name.c_str());
    checker.set_context(name + " hit after a clear, run saturated");
    bench.idle(2, true);
    checker.expect(!bench.model_out().trip && !bench.dut_trip(), "%s: the clear releases", name.c_str());
    stim.hit();
    checker.expect(bench.model_out().trip && bench.model_out().cause == cause &&
                       bench.model_out().index == stim.last_index() && bench.model_out().count == 2,
                   "%s: the first hit after the clear trips at once, index %u", name.c_str(), stim.last_index());
    std::printf("saturation, %s run counter: %ld failures\n", name.c_str(), checker.fails() - fails_before);
  }
}

// The quiet timer at its maximum: tripped, no further hit, clear_quiet = 2^24 - 1.
// Gone rises when the timer reaches 2^24 - 1 and holds there, because the timer
// saturates (specification 5 and 8); one that wrapped would drop gone again.
void case_quiet_saturation(Bench& bench, kudu_unit::Checker& checker) {
  const long fails_before = checker.fails();
  Cfg cfg = quiet_cfg();
  cfg.field_en = true;
  cfg.field_lim_sq = static_cast<uint64_t>(RunStimulus::kField) * RunStimulus::kField;
  cfg.field_count = 1;
  cfg.clear_quiet = kQuietMax;
  begin(bench, checker, "quiet timer to its maximum", cfg);
  bench.sample(RunStimulus::kField, 0, 0, 0, 2, kGap);
  checker.expect(bench.model_out().trip, "the field sample trips");
  bench.idle(static_cast<int>(kQuietMax - 1 - bench.model().quiet()));
  checker.expect(bench.model().quiet() == kQuietMax - 1 && !bench.model_out().gone && !bench.dut_gone(),
                 "not gone with the timer at 2^24 - 2");
  bench.idle(1);
  checker.expect(bench.model().quiet() == kQuietMax && bench.model_out().gone && bench.dut_gone(),
                 "gone with the timer at 2^24 - 1");
  checker.set_context("quiet timer held at its maximum");
  const int held = 5000;
  bench.idle(held);
  checker.expect(bench.model().quiet() == kQuietMax && bench.model_out().gone && bench.dut_gone(),
                 "gone still %d cycles after the timer reached its maximum", held);
  bench.idle(1, true);
  checker.expect(!bench.model_out().trip && !bench.dut_trip(), "a clear releases");
  std::printf("saturation, quiet timer: %ld failures\n", checker.fails() - fails_before);
}

// The trip count at its maximum: with clear_i held high and clear_quiet 1,
// samples two cycles apart that hit field and drive in turn each release the
// trip latched on the other cause and re-trip at once, one trip per sample, the
// cheapest trip and clear the specification allows (section 8). The count holds
// at 65535 while trips go on latching (specification 3 and 5).
void case_trip_count_saturation(Bench& bench, kudu_unit::Checker& checker) {
  const long fails_before = checker.fails();
  const long latches_before = bench.latches();
  Cfg cfg = quiet_cfg();
  cfg.field_en = true;
  cfg.field_lim_sq = static_cast<uint64_t>(RunStimulus::kField) * RunStimulus::kField;
  cfg.field_count = 1;
  cfg.drive_en = true;
  cfg.drive_lim_sq = static_cast<uint64_t>(RunStimulus::kDrive) * RunStimulus::kDrive;
  cfg.drive_count = 1;
  cfg.clear_quiet = 1;
  begin(bench, checker, "trip count to its maximum", cfg);
  bool field_turn = true;
  auto next_sample = [&]() {
    if (field_turn) {
      bench.sample(RunStimulus::kField, 0, 0, 0, 2, 2, true);
    } else {
      bench.sample(1000, 0, RunStimulus::kDrive, 0, 2, 2, true);
    }
    field_turn = !field_turn;
  };
  while (bench.model_out().count < kTripCountMax - 1) next_sample();
  checker.expect(bench.dut_count() == kTripCountMax - 1, "trip_count_o %u at 65534 trips", bench.dut_count());
  while (bench.model_out().count < kTripCountMax) next_sample();
  checker.expect(bench.dut_count() == kTripCountMax, "trip_count_o %u at 65535 trips", bench.dut_count());
  checker.set_context("trip count held at its maximum");
  const long latches_at_max = bench.latches();
  const int more = 400;
  for (int count = 0; count < more; ++count) next_sample();
  bench.idle(kGap);
  checker.expect(bench.latches() - latches_at_max >= more - 1, "%ld more trips latched after the maximum",
                 bench.latches() - latches_at_max);
  checker.expect(bench.model_out().count == kTripCountMax && bench.dut_count() == kTripCountMax,
                 "trip_count_o %u holds at 65535 after more trips", bench.dut_count());
  std::printf("saturation, trip count: %ld failures over %ld trips\n", checker.fails() - fails_before,
              bench.latches() - latches_before);
}

// Seeded random traffic: random sets, samples, spacing, phases, clears, boundaries
// (never within a sample's four cycles) and resets; every cycle against the model.
void case_random(Bench& bench, kudu_unit::Checker& checker, uint64_t seed, long cycles) {
  std::mt19937_64 rng(seed);
  auto pick = [&](uint64_t span) { return span ? rng() % span : 0; };
  auto random_cfg = [&]() {
    Cfg cfg;
    cfg.field_en = pick(4) != 0;
    cfg.drive_en = pick(4) != 0;
    cfg.decay_en = pick(4) != 0;
    cfg.fall_en = pick(4) != 0;
    const uint64_t full = uint64_t{1} << 34;
    cfg.field_lim_sq = full / 4 + pick(full);
    cfg.drive_lim_sq = full / 4 + pick(full);
    cfg.fall_drive_sq = pick(full / 2);
    cfg.ratio_min_sq = pick(4) == 0 ? 0 : pick(uint64_t{1} << 24);
    cfg.decay_ratio = 150000 + static_cast<uint32_t>(pick(110000));
    cfg.fall_ratio = 150000 + static_cast<uint32_t>(pick(110000));
    cfg.field_count = static_cast<uint32_t>(pick(5));
    cfg.drive_count = static_cast<uint32_t>(pick(5));
    cfg.decay_count = static_cast<uint32_t>(pick(4));
    cfg.fall_count = static_cast<uint32_t>(pick(4));
    cfg.clear_quiet = static_cast<uint32_t>(pick(60));
    if (pick(20) == 0) {
      cfg.field_count = 255;
      cfg.clear_quiet = (1u << 24) - 1;
    }
    return cfg;
  };
  checker.set_context("random");
  bench.reset();
  bench.set_cfg(random_cfg());
  double amp = 60000;
  int phase = 1;
  int left_in_phase = 10;
  const long start = bench.now();
  while (bench.now() - start < cycles) {
    const int action = static_cast<int>(pick(100));
    if (action < 55) {
      // A sample: amplitude walks, sometimes collapses, sometimes jumps to the corners.
      const double step = (phase == 3) ? 0.9 + 0.11 * (pick(1000) / 1000.0) : 0.9 + 0.2 * (pick(1000) / 1000.0);
      amp = std::min(131071.0, std::max(0.0, amp * step + (pick(3) == 0 ? static_cast<double>(pick(4000)) : 0)));
      int32_t v_i = static_cast<int32_t>(amp);
      int32_t v_q = static_cast<int32_t>(pick(2) ? amp / 2 : -amp / 3);
      int32_t u_i = static_cast<int32_t>(pick(1u << 18)) - (1 << 17);
      int32_t u_q = static_cast<int32_t>(pick(1u << 18)) - (1 << 17);
      if (pick(30) == 0) v_i = v_q = -(1 << 17);
      if (pick(30) == 0) u_i = u_q = -(1 << 17);
      if (phase == 3) u_i = u_q = 0;
      const int gap = pick(6) == 0 ? 1 + static_cast<int>(pick(3)) : 3 + static_cast<int>(pick(30));
      if (pick(40) == 0) bench.set_index(static_cast<uint32_t>(pick(65536)));
      bench.sample(v_i, v_q, u_i, u_q, pick(50) == 0 ? 0 : phase, gap, pick(8) == 0);
      if (--left_in_phase <= 0) {
        phase = phase == 3 ? 1 : phase + 1;
        left_in_phase = 3 + static_cast<int>(pick(12));
        if (phase == 1) bench.set_index(0);
      }
    } else if (action < 80) {
      bench.idle(1 + static_cast<int>(pick(40)), pick(3) == 0);
    } else if (action < 90) {
      bench.set_cfg(random_cfg());
    } else if (action < 98) {
      // A boundary, never within the four cycles of a sample.
      if (!bench.last_valid_within(3)) {
        bench.boundary();
        phase = 1;
        left_in_phase = 3 + static_cast<int>(pick(12));
        amp = 30000 + static_cast<double>(pick(100000));
      }
    } else if (pick(10) == 0) {
      bench.reset_now();
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  kudu_cov::arm(ctx.get());
  kudu_unit::Checker checker("unit_interlock");
  checker.set_kind_cap(4);
  const uint64_t seed = kudu_unit::plusarg_u64(ctx.get(), "seed", 43);
  Bench bench(ctx.get(), checker, seed);
  // The short-reset blocks, one per shape: Verilator adds models only at time zero.
  std::vector<std::unique_ptr<Bench>> short_reset_blocks;
  for (uint64_t index = 0; index < 4; ++index) {
    short_reset_blocks.push_back(std::make_unique<Bench>(ctx.get(), checker, seed + 1000 + index));
  }

  // The saturation cases' block, with a watchdog sized for the whole quiet timer.
  Bench saturation_bench(ctx.get(), checker, seed + 2000, kSaturationWatchdogCycles);

  // First: they need the blocks' power-up state (the main block's is untouched).
  case_short_resets(checker, ctx.get(), short_reset_blocks);
  case_one_edge_reset(bench, checker, ctx.get());
  case_field(bench, checker);
  case_drive(bench, checker);
  case_decay(bench, checker);
  case_fall(bench, checker);
  case_restart(bench, checker);
  case_spacing(bench, checker);
  case_swap(bench, checker);
  case_reset(bench, checker);
  case_random(bench, checker, seed, 1500000);
  case_run_saturation(saturation_bench, checker);
  case_trip_count_saturation(saturation_bench, checker);
  case_quiet_saturation(saturation_bench, checker);

  checker.set_context("end");
  checker.expect(bench.trips_seen() > 50, "random traffic tripped often enough (%ld trips)", bench.trips_seen());
  checker.expect_no_rtl_errors(ctx.get());
  checker.expect(bench.max_latency() <= kudu_il::kTripLatency, "latency %ld within %d cycles", bench.max_latency(),
                 kudu_il::kTripLatency);
  std::printf("MEASURED interlock_latency_cycles=%ld (min %ld over %ld trips; target <= %d)\n", bench.max_latency(),
              bench.min_latency(), bench.trips_seen(), kudu_il::kTripLatency);
  return checker.finish();
}
