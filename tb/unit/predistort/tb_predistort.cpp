// Unit test of kudu_predistort against kudu_pd::Predistort, cycle for cycle:
// first and last entries, exact grid points, interpolation, clamp, a swap during
// a pulse landing at the next boundary, bypass and identity, saturation and its
// count, zero follow, short resets at power-up and in operation, reset in
// operation, random tables and inputs; latency.
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkudu_predistort_tb.h"
#include "kudu_predistort_model.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

using kudu_pd::CycleIn;
using kudu_pd::CycleOut;
using kudu_pd::Pair;

constexpr int kDataW = 18;
constexpr int kDepth = 256;
constexpr int64_t kFullScale = int64_t{1} << (kDataW - 1);
constexpr int64_t kMax = kFullScale - 1;
constexpr int64_t kMin = -kFullScale;
constexpr int64_t kOne = int64_t{1} << (kDataW - 3);  // 1.0 in Q3.(N-3)
constexpr int kGridShift = 13;                          // u = (a, b) * 2^13 sits on entry a^2 + b^2
constexpr uint32_t kMask = (1u << kDataW) - 1;
constexpr int kLatencyLimit = 12;
constexpr long kWatchdogCycles = 2500000;
constexpr int kPulseSpacing = 20;  // cycles between samples in the pulse scenarios

using Table = std::vector<Pair>;

class Harness {
 public:
  Harness(VerilatedContext* ctx, kudu_unit::Checker& checker, uint64_t seed)
      : dut_(new Vkudu_predistort_tb(ctx)), model_(kudu_pd::Params{kDataW, kDepth}), checker_(checker),
        watchdog_(checker, kWatchdogCycles), rng_(seed) {
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    idle_inputs();
    dut_->eval();
  }

  kudu_pd::Predistort& model() { return model_; }
  std::mt19937_64& rng() { return rng_; }
  const Pair& pins() const { return pins_; }
  uint64_t cycle_count() const { return cycle_; }
  int latency_min() const { return lat_min_; }
  int latency_max() const { return lat_max_; }
  long delivered() const { return delivered_; }
  long sat_seen() const { return sat_seen_; }
  long compared_values() const { return compared_values_; }
  // Every delivered sample in order, as the model decided it.
  const std::vector<kudu_pd::SampleTrace>& delivered_log() const { return log_; }

  // One clock cycle with these inputs; every output is compared with the model.
  void cycle(CycleIn in) {
    watchdog_.tick();
    pins_ = in.in;
    dut_->cfg_i = in.cfg_bypass ? 1 : 0;
    dut_->boundary_i = in.boundary;
    dut_->tab_wr_valid_i = in.wr_valid;
    dut_->tab_wr_addr_i = static_cast<uint32_t>(in.wr_addr) & (kDepth - 1);
    dut_->tab_wr_data_i = kudu_pd::pack_entry(in.wr_data, kDataW);
    dut_->tab_commit_i = in.commit;
    dut_->in_valid_i = in.in_valid;
    dut_->in_i_i = static_cast<uint32_t>(in.in.re) & kMask;
    dut_->in_q_i = static_cast<uint32_t>(in.in.im) & kMask;
    if (in.in_valid) in_cycles_.push_back(cycle_);
    model_.step(in);
    kudu_unit::clock_cycle(dut_.get());
    ++cycle_;
    compare();
  }

  // A cycle with no strobe, no write: the pins hold their value, as the DAC does.
  void idle(int cycles = 1) {
    for (int i = 0; i < cycles; ++i) cycle(base_in());
  }

  CycleIn base_in() const {
    CycleIn in;
    in.cfg_bypass = cfg_bypass_;
    in.in = pins_;
    return in;
  }
  void set_cfg_bypass(bool bypass) { cfg_bypass_ = bypass; }

  // One sample strobe with drive u (and the pins hold u afterwards).
  void sample(const Pair& u, bool boundary = false) {
    CycleIn in = base_in();
    in.in_valid = true;
    in.in = u;
    in.boundary = boundary;
    cycle(in);
  }

  void boundary() {
    CycleIn in = base_in();
    in.boundary = true;
    cycle(in);
  }

  void commit() {
    CycleIn in = base_in();
    in.commit = true;
    cycle(in);
  }

  // Writes a whole table into the shadow bank, one entry per cycle, then commits.
  void write_table(const Table& table, bool with_commit = true) {
    for (int j = 0; j < kDepth; ++j) {
      CycleIn in = base_in();
      in.wr_valid = true;
      in.wr_addr = j;
      in.wr_data = table[j];
      cycle(in);
    }
    if (with_commit) commit();
  }

  // Lets every sample in flight come out.
  void drain() { idle(kLatencyLimit + 2); }

  void reset_in_operation(int cycles) {
    kudu_unit::assert_reset(dut_.get());
    checker_.expect(!dut_->out_valid_o && dut_->out_i_o == 0 && dut_->out_q_o == 0 && !dut_->sat_o &&
                        !dut_->sat_sticky_o && dut_->sat_count_o == 0 && !dut_->active_bank_o &&
                        !dut_->swap_pending_o && !dut_->table_valid_o,
                    "outputs at their reset values at once when rst_ni falls");
    for (int i = 0; i < cycles; ++i) {
      watchdog_.tick();
      kudu_unit::clock_cycle(dut_.get());
      ++cycle_;
    }
    model_.reset();
    in_cycles_.clear();
    kudu_unit::release_reset(dut_.get());
    compare();
  }

  // A short reset of one of the shapes of kudu_unit::short_reset. Strobe,
  // boundary, write and commit are low from the call on, the pins hold; every
  // output must be at its reset value at once and after the release.
  void short_reset(kudu_unit::ShortReset shape) {
    dut_->in_valid_i = 0;
    dut_->boundary_i = 0;
    dut_->tab_wr_valid_i = 0;
    dut_->tab_commit_i = 0;
    kudu_unit::short_reset(
        dut_.get(), shape,
        [&]() {
          watchdog_.tick();
          ++cycle_;
        },
        [&](kudu_unit::ResetCheck, const char* when) {
          expect_reset_state(("outputs at their reset values " + std::string(when)).c_str());
        });
    model_.reset();
    in_cycles_.clear();
    compare();
  }

  // The reset values: output zero and not valid, no saturation (section 5.5),
  // sticky flag and count zero, bank A active, no swap pending, no table valid
  // (section 7).
  void expect_reset_state(const char* what) {
    checker_.expect(!dut_->out_valid_o && dut_->out_i_o == 0 && dut_->out_q_o == 0 && !dut_->sat_o &&
                        !dut_->sat_sticky_o && dut_->sat_count_o == 0 && !dut_->active_bank_o &&
                        !dut_->swap_pending_o && !dut_->table_valid_o,
                    "%s", what);
  }

  void power_up() {
    kudu_unit::reset_cycles(dut_.get(), 4);
    model_.reset();
    compare();
  }

  // The delivered value of the latest output strobe as the model decided it.
  const kudu_pd::SampleTrace& last() const { return model_.last_delivered(); }

  void expect(bool ok, const char* what) { checker_.expect(ok, "%s", what); }

 private:
  void idle_inputs() {
    dut_->cfg_i = 0;
    dut_->boundary_i = 0;
    dut_->tab_wr_valid_i = 0;
    dut_->tab_wr_addr_i = 0;
    dut_->tab_wr_data_i = 0;
    dut_->tab_commit_i = 0;
    dut_->in_valid_i = 0;
    dut_->in_i_i = 0;
    dut_->in_q_i = 0;
  }

  void compare() {
    const CycleOut& want = model_.out();
    const bool valid = dut_->out_valid_o != 0;
    const Pair got{kudu_pd::sign_extend(dut_->out_i_o, kDataW), kudu_pd::sign_extend(dut_->out_q_o, kDataW)};
    checker_.expect(valid == want.out_valid, "out_valid_o %d, model %d", valid, want.out_valid);
    if (want.defined) {
      ++compared_values_;
      checker_.expect(got == want.out, "out (%lld, %lld), model (%lld, %lld) [sample in (%lld, %lld) bank %d bypass %d]",
                      static_cast<long long>(got.re), static_cast<long long>(got.im),
                      static_cast<long long>(want.out.re), static_cast<long long>(want.out.im),
                      static_cast<long long>(model_.last_delivered().in.re),
                      static_cast<long long>(model_.last_delivered().in.im), model_.last_delivered().bank,
                      model_.last_delivered().bypass);
      checker_.expect((dut_->sat_o != 0) == want.sat, "sat_o %d, model %d", dut_->sat_o, want.sat);
    }
    checker_.expect((dut_->sat_sticky_o != 0) == want.sat_sticky, "sat_sticky_o %d, model %d", dut_->sat_sticky_o,
                    want.sat_sticky);
    checker_.expect(dut_->sat_count_o == want.sat_count, "sat_count_o %u, model %u", dut_->sat_count_o,
                    want.sat_count);
    checker_.expect(dut_->active_bank_o == want.active_bank, "active_bank_o %d, model %d", dut_->active_bank_o,
                    want.active_bank);
    checker_.expect((dut_->swap_pending_o != 0) == want.swap_pending, "swap_pending_o %d, model %d",
                    dut_->swap_pending_o, want.swap_pending);
    checker_.expect((dut_->table_valid_o != 0) == want.table_valid, "table_valid_o %d, model %d",
                    dut_->table_valid_o, want.table_valid);
    if (want.out_valid) log_.push_back(model_.last_delivered());
    if (valid) {
      ++delivered_;
      if (dut_->sat_o) ++sat_seen_;
      if (!in_cycles_.empty()) {
        // The output strobe shows in the cycle after the last step.
        const int latency = static_cast<int>(cycle_ - in_cycles_.front());
        in_cycles_.pop_front();
        lat_min_ = std::min(lat_min_, latency);
        lat_max_ = std::max(lat_max_, latency);
      } else {
        checker_.expect(false, "out_valid_o without an input strobe in flight");
      }
    }
  }

  std::unique_ptr<Vkudu_predistort_tb> dut_;
  kudu_pd::Predistort model_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  Pair pins_;
  bool cfg_bypass_ = false;
  std::deque<uint64_t> in_cycles_;
  int lat_min_ = 1 << 30;
  int lat_max_ = -1;
  long delivered_ = 0;
  long sat_seen_ = 0;
  long compared_values_ = 0;
  std::vector<kudu_pd::SampleTrace> log_;
};

int64_t clamp_q(int64_t value, int width) {
  const int64_t hi = (int64_t{1} << (width - 1)) - 1;
  const int64_t lo = -(int64_t{1} << (width - 1));
  return std::max(lo, std::min(hi, value));
}

// A smooth table of gain g0 + g1 * x and phase p1 * x over x = j / DEPTH.
Table smooth_table(double g0, double g1, double p1) {
  Table table(kDepth);
  for (int j = 0; j < kDepth; ++j) {
    const double x = static_cast<double>(j) / kDepth;
    const double gain = g0 + g1 * x;
    const double phase = p1 * x;
    table[j].re = clamp_q(static_cast<int64_t>(std::llround(gain * std::cos(phase) * kOne)), kDataW);
    table[j].im = clamp_q(static_cast<int64_t>(std::llround(gain * std::sin(phase) * kOne)), kDataW);
  }
  return table;
}

Table random_table(std::mt19937_64& rng) {
  Table table(kDepth);
  std::uniform_int_distribution<int64_t> any(kMin, kMax);
  for (Pair& entry : table) {
    const int kind = static_cast<int>(rng() % 8);
    if (kind == 0) {
      entry = {kMax, kMin};
    } else if (kind == 1) {
      entry = {kMin, kMax};
    } else {
      entry = {any(rng), any(rng)};
    }
  }
  return table;
}

Table constant_table(const Pair& value) { return Table(kDepth, value); }

Pair random_drive(std::mt19937_64& rng) {
  std::uniform_int_distribution<int64_t> any(kMin, kMax);
  const int kind = static_cast<int>(rng() % 10);
  switch (kind) {
    case 0: {  // an exact grid point
      const int64_t a = static_cast<int64_t>(rng() % 16) * ((rng() & 1) ? 1 : -1);
      const int64_t b = static_cast<int64_t>(rng() % 16) * ((rng() & 1) ? 1 : -1);
      return {clamp_q(a << kGridShift, kDataW), clamp_q(b << kGridShift, kDataW)};
    }
    case 1:  // full-scale corners
      return {(rng() & 1) ? kMax : kMin, (rng() & 1) ? kMax : kMin};
    case 2: {  // small drive, first segment
      std::uniform_int_distribution<int64_t> small(-(1 << 12), 1 << 12);
      return {small(rng), small(rng)};
    }
    default:
      return {any(rng), any(rng)};
  }
}

// Section 5.1 at N = 18, DEPTH = 256, written out by hand: j = s[33:26],
// f = s[25:9], clamp when s[35:34] != 0 or j = 255.
void check_position_corners(kudu_unit::Checker& checker) {
  const kudu_pd::Params params{kDataW, kDepth};
  struct Case {
    Pair u;
    int index;
    uint32_t frac;
    bool clamped;
  };
  const uint64_t max_sq = static_cast<uint64_t>(kMax) * kMax;
  const std::vector<Case> cases = {
      {{0, 0}, 0, 0, false},
      {{10, 5}, 0, 0, false},                                     // s = 125 < 2^9
      {{1 << 12, 1 << 12}, 0, 1u << 16, false},                   // s = 2^25: half-way to entry 1
      {{1 << 13, 0}, 1, 0, false},                                // entry 1 exactly
      {{3 << 13, 4 << 13}, 25, 0, false},                         // 9 + 16
      {{15 << 13, 5 << 13}, 250, 0, false},                       // 225 + 25
      {{kMax, 0}, 255, 0, true},                                  // s = (2^17 - 1)^2: j_raw = 255
      {{kMin, 0}, 255, 0, true},                                  // s = 2^34: |u|^2 = 1
      {{kMin, kMin}, 255, 0, true},                               // s = 2^35
      {{kMax, kMax}, 255, 0, true},
  };
  for (size_t i = 0; i < cases.size(); ++i) {
    const Case& c = cases[i];
    const kudu_pd::Position pos = kudu_pd::position(kudu_pd::square_sum(c.u), params);
    checker.expect(pos.index == c.index && pos.frac == c.frac && pos.clamped == c.clamped,
                   "model position of u=(%lld, %lld): j=%d f=%u clamp=%d, by hand j=%d f=%u clamp=%d",
                   static_cast<long long>(c.u.re), static_cast<long long>(c.u.im), pos.index, pos.frac, pos.clamped,
                   c.index, c.frac, c.clamped);
  }
  // The largest s below the clamp: j = 254 with the top fraction.
  const uint64_t below = 255ull * (1ull << 26) - 1;
  const kudu_pd::Position top = kudu_pd::position(below, params);
  checker.expect(top.index == 254 && top.frac == ((1u << 17) - 1) && !top.clamped,
                 "model position just below the clamp: j=%d f=%u", top.index, top.frac);
  checker.expect(kudu_pd::position(max_sq, params).clamped, "full scale clamps");
}

// Short resets, first in the run, from the random power-up state
// (+verilator+rand+reset+2). Each shape of kudu_unit::short_reset runs at
// power-up on a block of its own, so each starts from random state, and then
// in operation on that block: bank B swapped in (table valid), a second table
// committed with its swap pending, saturated samples counted, and a sample in
// flight at every stage from its strobe to its output. After each reset no
// RTL assertion may fire, every output is at its reset value, and the traffic
// that follows (a pass-through sample, a table written, committed and swapped
// in, corrected samples) matches the model cycle by cycle. The blocks stay
// alive to the end of the run, so their coverage is written with the rest.
void case_short_resets(VerilatedContext* ctx, kudu_unit::Checker& checker,
                       std::vector<std::unique_ptr<Harness>>& blocks) {
  using Shape = kudu_unit::ShortReset;
  const Shape shapes[] = {Shape::kBeforeEdge, Shape::kWithEdge, Shape::kOneEdge, Shape::kNoEdge};
  constexpr int kShapes = 4;
  for (int index = 0; index < kShapes; ++index) {
    const Shape shape = shapes[index];
    Harness& block = *blocks[index];
    auto& rng = block.rng();
    const std::string shape_name = kudu_unit::shape_name(shape);
    const uint64_t shape_errors_before = ctx->errorCount();
    const Table saturating = constant_table({kMax, kMax / 3});
    const Table smooth = smooth_table(0.9, 0.2, -0.3);
    // The traffic after a reset, against the model; then no assertion may have
    // fired since the reset began.
    auto resume_and_check = [&](uint64_t errors_before, const std::string& where) {
      block.set_cfg_bypass(false);
      const Pair u = random_drive(rng);
      block.sample(u);
      block.drain();
      checker.expect(block.last().in == u && block.last().delivered == u && block.last().bypass,
                     "the first sample after the reset passes through (no table valid)");
      block.write_table(smooth);
      block.boundary();
      for (int count = 0; count < 8; ++count) {
        block.sample(random_drive(rng));
        block.idle(static_cast<int>(rng() % kPulseSpacing));
      }
      block.drain();
      checker.expect(block.model().out().table_valid && !block.last().bypass,
                     "a table swapped in after the reset corrects the drive");
      const uint64_t fired = ctx->errorCount() - errors_before;
      checker.expect(fired == 0, "%llu RTL assertion failures after a %s %s (messages above)",
                     static_cast<unsigned long long>(fired), shape_name.c_str(), where.c_str());
    };

    checker.set_context("power-up, " + shape_name);
    uint64_t errors_before = ctx->errorCount();
    block.short_reset(shape);
    resume_and_check(errors_before, "at power-up");

    for (int offset = 0; offset <= kudu_pd::kLatency; ++offset) {
      const std::string where = std::to_string(offset) + " cycles after a strobe";
      checker.set_context(shape_name + ", " + where);
      block.write_table(saturating);
      block.boundary();
      for (int count = 0; count < 3; ++count) block.sample({(count & 1) ? kMax : kMin, 90000});
      block.write_table(smooth);  // committed: its swap is pending
      block.expect(block.model().out().swap_pending && block.model().out().sat_count > 0,
                   "before the reset a swap is pending and saturated samples are counted");
      block.sample(random_drive(rng));
      block.idle(offset);
      errors_before = ctx->errorCount();
      block.short_reset(shape);
      resume_and_check(errors_before, where);
    }
    std::printf("short resets, %s: %d resets, %llu RTL assertion failures\n", shape_name.c_str(),
                kudu_pd::kLatency + 2, static_cast<unsigned long long>(ctx->errorCount() - shape_errors_before));
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  kudu_cov::arm(ctx.get());
  kudu_unit::Checker checker("unit_predistort");
  checker.set_kind_cap(4);
  const uint64_t seed = kudu_unit::plusarg_u64(ctx.get(), "+seed", 0x9d15u);
  Harness h(ctx.get(), checker, seed);
  auto& rng = h.rng();
  // The short-reset blocks, one per shape: Verilator adds models only at time zero.
  std::vector<std::unique_ptr<Harness>> short_reset_blocks;
  for (uint64_t index = 0; index < 4; ++index) {
    short_reset_blocks.push_back(std::make_unique<Harness>(ctx.get(), checker, seed + 1000 + index));
  }

  check_position_corners(checker);
  // First: it needs the blocks' power-up state.
  case_short_resets(ctx.get(), checker, short_reset_blocks);
  h.power_up();

  // --- After reset: no table yet, so every sample passes through bit for bit.
  checker.set_context("no table after reset");
  h.set_cfg_bypass(false);
  for (int i = 0; i < 40; ++i) {
    const Pair u = random_drive(rng);
    h.sample(u);
    h.idle(kPulseSpacing);
    checker.expect(h.last().in == u && h.last().delivered == u && h.last().bypass,
                   "before the first swap a sample is passed through");
  }
  h.drain();

  // --- First table: a smooth correction with distinct first and last entries.
  checker.set_context("first and last entries");
  Table table_a = smooth_table(0.7, 0.25, -0.6);
  table_a[0] = {kOne + 1234, -4321};
  table_a[kDepth - 1] = {3 * kOne + 77, kOne / 3};
  h.write_table(table_a);
  h.expect(h.model().out().swap_pending, "commit leaves a swap pending");
  h.boundary();
  h.expect(h.model().out().table_valid && h.model().out().active_bank == 1, "the swap makes bank 1 active");
  const std::vector<Pair> first_last = {
      {10, 5},  {-23, 0},  {1, -1},  {1 << 12, 1 << 12}, {-(1 << 12), 3 << 10}, {kMax, 0}, {kMin, 0}, {kMin, kMin},
      {kMax, kMax}, {0, kMax}, {kMin, kMax}, {120000, 60000},
  };
  for (const Pair& u : first_last) {
    h.sample(u);
    h.idle(kPulseSpacing);
    const kudu_pd::Position pos = kudu_pd::position(kudu_pd::square_sum(u), kudu_pd::Params{kDataW, kDepth});
    if (pos.clamped) {
      // The last entry, not interpolated: u' = sat(round(P_255 * u, 15)), computed here.
      bool sat = false;
      const Pair want = kudu_pd::correct(table_a[kDepth - 1], u, kDataW, &sat);
      checker.expect(h.last().delivered == want, "a clamped drive uses the last entry as it is");
    } else if (pos.index == 0 && pos.frac == 0) {
      bool sat = false;
      const Pair want = kudu_pd::correct(table_a[0], u, kDataW, &sat);
      checker.expect(h.last().delivered == want, "a drive on entry 0 uses the first entry as it is");
    }
  }

  // --- Exact grid points: u = (a, b) * 2^13 sits on entry a^2 + b^2 with f = 0.
  checker.set_context("exact grid points");
  for (int a = 0; a < 16; ++a) {
    for (int b = 0; b < 16; b += 3) {
      const int j = a * a + b * b;
      if (j >= kDepth - 1) continue;
      const Pair u{clamp_q(static_cast<int64_t>((a & 1) ? a : -a) << kGridShift, kDataW),
                   clamp_q(static_cast<int64_t>(b) << kGridShift, kDataW)};
      h.sample(u);
      h.idle(kPulseSpacing);
      bool sat = false;
      const Pair want = kudu_pd::correct(table_a[j], u, kDataW, &sat);
      checker.expect(h.last().delivered == want, "on a grid point P is the entry itself");
    }
  }

  // --- Interpolation: a table linear in j makes P exact (up to the rounding of
  // f * delta) at any point; random points of a random table against the model.
  checker.set_context("interpolation");
  Table linear(kDepth);
  for (int j = 0; j < kDepth; ++j) linear[j] = {kOne / 2 + 64 * j, -32 * j};
  h.write_table(linear);
  h.boundary();
  for (int i = 0; i < 200; ++i) {
    std::uniform_int_distribution<int64_t> any(-115000, 115000);
    const Pair u{any(rng), any(rng) / 2};
    h.sample(u);
    h.idle(kPulseSpacing);
    const kudu_pd::Position pos = kudu_pd::position(kudu_pd::square_sum(u), kudu_pd::Params{kDataW, kDepth});
    if (!pos.clamped) {
      // Between neighbours j and j+1 of a linear table P = P_j + f * 64 / 2^17 (rounded).
      const int64_t step_re = (pos.frac * 64ll + (1ll << 16)) >> 17;
      const int64_t step_im = (static_cast<int64_t>(pos.frac) * -32ll + (1ll << 16)) >> 17;
      const Pair corr{linear[pos.index].re + step_re, linear[pos.index].im + step_im};
      bool sat = false;
      const Pair want = kudu_pd::correct(corr, u, kDataW, &sat);
      checker.expect(h.last().delivered == want, "linear table: interpolated between the two neighbours");
    }
  }
  h.drain();

  // --- A swap during a pulse lands at the next boundary: the pulse runs on the
  // old table to its end, even though the new one is written and committed.
  checker.set_context("swap during a pulse");
  const Table table_b = smooth_table(1.2, -0.3, 0.4);
  const Table table_c = random_table(rng);
  h.write_table(table_b);
  h.boundary();  // pulse 1 runs on B
  const int bank_b = h.model().out().active_bank;
  int written = 0;
  for (int s = 0; s < 60; ++s) {
    h.sample(random_drive(rng));
    checker.expect(h.model().out().active_bank == bank_b, "the active bank holds during the pulse");
    for (int gap = 0; gap < kPulseSpacing; ++gap) {
      CycleIn in = h.base_in();
      if (written < kDepth) {
        in.wr_valid = true;
        in.wr_addr = written;
        in.wr_data = table_c[written];
        ++written;
      } else if (written == kDepth) {
        in.commit = true;  // mid-pulse commit
        ++written;
      }
      h.cycle(in);
    }
    if (s > 2) checker.expect(h.last().bank == bank_b, "every sample of the pulse reads the old bank");
    if (written > kDepth) checker.expect(h.model().out().swap_pending, "the commit waits for the boundary");
  }
  h.drain();
  // The boundary between the pulses, with samples straddling the read cycle:
  // a strobe 3 cycles before the boundary reads at it (old), 2 before reads after it (new).
  {
    const Pair u1 = {90000, -30000};
    const Pair u2 = {-70000, 50000};
    h.sample(u1);            // cycle B-3
    h.sample(u2);            // cycle B-2
    h.idle();                // cycle B-1
    h.boundary();            // cycle B
    h.drain();
    bool sat = false;
    checker.expect(h.model().out().active_bank != bank_b, "the boundary swapped the banks");
    // The two strobes came out in order; re-run the old and new table by hand.
    const Pair want_old = kudu_pd::predistort(kudu_pd::Bank{table_b, std::vector<bool>(kDepth, true)}, u1,
                                              kudu_pd::Params{kDataW, kDepth}, &sat, nullptr);
    const Pair want_new = kudu_pd::predistort(kudu_pd::Bank{table_c, std::vector<bool>(kDepth, true)}, u2,
                                              kudu_pd::Params{kDataW, kDepth}, &sat, nullptr);
    const auto& log = h.delivered_log();
    checker.expect(log.size() >= 2 && log[log.size() - 2].in == u1 && log[log.size() - 2].delivered == want_old,
                   "a strobe three cycles before the boundary reads the old table");
    checker.expect(log.back().in == u2 && log.back().delivered == want_new,
                   "a strobe two cycles before the boundary reads the new table");
  }
  for (int s = 0; s < 30; ++s) {
    const Pair u = random_drive(rng);
    h.sample(u);
    h.idle(kPulseSpacing);
    bool sat = false;
    const Pair want = kudu_pd::predistort(kudu_pd::Bank{table_c, std::vector<bool>(kDepth, true)}, u,
                                          kudu_pd::Params{kDataW, kDepth}, &sat, nullptr);
    checker.expect(h.last().delivered == want, "after the boundary the pulse runs on the new table");
  }

  // --- Writes at the boundary: a write in B-1 lands in the bank made active at
  // B, a write in B lands in the new shadow.
  checker.set_context("writes at the boundary");
  {
    Table table_d = table_c;
    h.write_table(table_d, false);
    CycleIn in = h.base_in();
    in.wr_valid = true;
    in.wr_addr = 40;
    in.wr_data = {kOne * 2, 0};
    in.commit = true;
    h.cycle(in);  // B-1
    in = h.base_in();
    in.wr_valid = true;
    in.wr_addr = 41;
    in.wr_data = {-kOne, 0};
    in.boundary = true;
    h.cycle(in);  // B
    h.idle(2);
    // Entry 40 is on the grid at u = (6, 2) * 2^13; entry 41 at (5, 4) * 2^13.
    h.sample({6 << kGridShift, 2 << kGridShift});
    h.idle(kPulseSpacing);
    bool sat = false;
    checker.expect(h.last().delivered == kudu_pd::correct({kOne * 2, 0}, {6 << kGridShift, 2 << kGridShift}, kDataW, &sat),
                   "the write in the cycle before the boundary is in the new active bank");
    h.sample({5 << kGridShift, 4 << kGridShift});
    h.idle(kPulseSpacing);
    checker.expect(h.last().delivered == kudu_pd::correct(table_d[41], {5 << kGridShift, 4 << kGridShift}, kDataW, &sat),
                   "the write in the boundary cycle is not in the new active bank");
  }

  // --- Bypass is bit-exact identity, and so is a table of 1.0.
  checker.set_context("bypass");
  h.set_cfg_bypass(true);
  h.boundary();
  const std::vector<Pair> extremes = {{kMin, kMin}, {kMax, kMax}, {kMin, kMax}, {kMax, kMin}, {0, 1}, {-1, 0}};
  for (int i = 0; i < 120; ++i) {
    const Pair u = (i < static_cast<int>(extremes.size())) ? extremes[i] : random_drive(rng);
    h.sample(u);
    h.idle(kPulseSpacing);
    checker.expect(h.last().delivered == u && !h.last().sat, "bypass: u' = u bit for bit, no saturation");
  }
  h.set_cfg_bypass(false);
  h.write_table(constant_table({kOne, 0}));
  h.boundary();
  for (int i = 0; i < 120; ++i) {
    const Pair u = (i < static_cast<int>(extremes.size())) ? extremes[i] : random_drive(rng);
    h.sample(u);
    h.idle(kPulseSpacing);
    checker.expect(h.last().delivered == u, "identity table: u' = u bit for bit");
  }

  // --- Saturation: flag, sticky flag and count; the count stops at 2^16 - 1 and
  // a boundary clears it, keeping the sample loaded in its cycle.
  checker.set_context("saturation");
  h.write_table(constant_table({kMax, kMax / 3}));
  h.boundary();
  checker.expect(h.model().out().sat_count == 0 && !h.model().out().sat_sticky, "a boundary clears the count");
  long expect_count = 0;
  for (int i = 0; i < 200; ++i) {
    const Pair u = (i % 3 == 0) ? Pair{1000, -2000} : random_drive(rng);
    h.sample(u);
    h.idle(kPulseSpacing);
    if (h.last().sat) ++expect_count;
    checker.expect(static_cast<long>(h.model().out().sat_count) == expect_count, "count of saturated samples");
  }
  checker.expect(expect_count > 50, "the saturation scenario saturates");
  // One strobe per cycle (the pipeline takes one sample per cycle) up to the stop.
  for (long i = 0; i < 66000; ++i) h.sample({(i & 1) ? kMax : kMin, 90000});
  h.drain();
  checker.expect(h.model().out().sat_count == kudu_pd::kCountMax, "the count stops at 2^16 - 1");
  // A boundary in the load cycle of a saturating sample: count 1 from the next cycle.
  h.sample({kMax, kMax});
  h.idle(kudu_pd::kLatency - 2);
  h.boundary();  // the sample's load cycle
  checker.expect(h.model().out().sat_count == 1 && h.model().out().sat_sticky,
                 "a sample loaded in the boundary cycle counts in the new period");
  h.drain();

  // --- Zero follow: the DAC pins go to zero without a strobe (an abort).
  checker.set_context("zero follow");
  h.write_table(table_a);
  h.boundary();
  h.write_table(table_a);  // both banks hold table A
  h.boundary();
  for (int i = 0; i < 30; ++i) {
    h.sample(random_drive(rng));
    const int when = static_cast<int>(rng() % 16);
    h.idle(when);
    CycleIn in = h.base_in();
    in.in = {0, 0};
    h.cycle(in);
    h.idle(kPulseSpacing);
    checker.expect(h.model().out().out == Pair{} && !h.model().out().sat, "zero follow clears the output");
  }
  // Pins toggling to zero every other cycle between strobes.
  for (int i = 0; i < 200; ++i) {
    CycleIn in = h.base_in();
    in.in_valid = (rng() % 4) == 0;
    in.in = (rng() % 3 == 0) ? Pair{} : random_drive(rng);
    h.cycle(in);
  }
  h.drain();

  // --- Random: tables, drives, strobe spacing, writes, commits, boundaries,
  // bypass, and one reset in operation.
  checker.set_context("random");
  for (int round = 0; round < 6; ++round) {
    const Table table = random_table(rng);
    int next_write = 0;
    for (int c = 0; c < 6000; ++c) {
      CycleIn in = h.base_in();
      in.in_valid = (rng() % 5) == 0;
      if (in.in_valid) in.in = random_drive(rng);
      if (next_write < kDepth && (rng() % 2) == 0) {
        in.wr_valid = true;
        in.wr_addr = next_write;
        in.wr_data = table[next_write];
        ++next_write;
      } else if (next_write == kDepth && (rng() % 8) == 0) {
        in.commit = true;
        ++next_write;
      }
      if ((rng() % 700) == 0) {
        in.boundary = true;
        in.cfg_bypass = (rng() % 4) == 0;
        h.set_cfg_bypass(in.cfg_bypass);
      }
      h.cycle(in);
      if (round == 3 && c == 3000) {
        h.reset_in_operation(3);
        // After reset the banks hold what they held; only entries written since
        // count, so rewrite this round's table from the start.
        next_write = 0;
      }
    }
    h.drain();
  }

  checker.expect_no_rtl_errors(ctx.get());
  const bool latency_ok = h.latency_max() >= 0 && h.latency_min() == h.latency_max() &&
                          h.latency_max() == kudu_pd::kLatency && h.latency_max() <= kLatencyLimit;
  checker.expect(latency_ok, "latency fixed at %d (<= %d): measured %d to %d", kudu_pd::kLatency, kLatencyLimit,
                 h.latency_min(), h.latency_max());
  std::printf("MEASURED latency_cycles=%d (target <= %d)\n", h.latency_max(), kLatencyLimit);
  std::printf("MEASURED predistort_samples=%ld saturated=%ld values_compared=%ld cycles=%llu\n", h.delivered(),
              h.sat_seen(), h.compared_values(), static_cast<unsigned long long>(h.cycle_count()));
  return checker.finish();
}
