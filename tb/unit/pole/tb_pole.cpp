// Unit test of kudu_pole (with the detuning generator that feeds it) against the
// bit-true model: pole(a, d) of every exact-form pulse sample, the first-order
// passthrough (a, d), the hold of (A, B) for updates that are not pulse samples,
// look-ahead across fill, flattop, decay, aborts, a cut after the active-set load,
// late starts and gaps between pulses, corner and random (a, d) pairs, reset in
// operation, decisions SAMPLE_DIV = 128 apart at every controller latency, and a
// deadline check: (A, B) right from the cycle after each decision and stable
// through the 64 cycles of the update.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkudu_tb_pole.h"
#include "kudu_model.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

constexpr int kSampleDiv = 128;             // the smallest SAMPLE_DIV: decisions 128 cycles apart
constexpr int kSlowDiv = 500;               // the default SAMPLE_DIV, for a few pulses
constexpr int kUpdateCycles = 64;           // the emulator's update ends within 64 cycles of the DAC update
constexpr int kLatencyMin = 18;             // L_CTRL = 18 + adc_delay, adc_delay 0 ... 14
constexpr int kLatencyMax = 32;
constexpr long kWatchdogCycles = 8000000;   // the test needs about 3 million
constexpr int64_t kTeslaWHalfT = 23423913;  // 2π·217 Hz·1 µs in E format
constexpr int64_t kDetune300Hz = 32383290;  // 2π·300 Hz·1 µs in E format
constexpr int64_t kEMax = 2147483647;
constexpr int64_t kEMin = -2147483648LL;
constexpr int kSlopeNone = 0, kSlopeFill = 1, kSlopeFlat = 2;  // slope_sel_e

// The sample role as the sequencer registers it (the fields the pole unit and the
// detuning generator take).
struct Role {
  bool active = false, first = false;
  int slope = kSlopeNone, next_slope = kSlopeNone;
};

// The active set's fields that reach the two units.
struct ActiveSet {
  bool exact = false;
  int64_t w_half_t = 0, start = 0, fill_slope = 0, flat_slope = 0;
};

struct PulsePlan {
  std::string kind;
  ActiveSet set;
  int fill = 0, flat = 0, decay = 0;
  int latency = kLatencyMin;  // load to sample 0's decision: L_CTRL
  int div = kSampleDiv;
  int abort_sample = -1;      // the abort is seen in this sample ...
  int abort_offset = 0;       // ... this many cycles after its tick (role clear one later)
  bool cut_after_load = false;  // abort between the load and sample 0's decision
  bool late_start = false;      // never loaded: the pulse does not run
  int reset_sample = -1;        // rst_ni falls in this sample ...
  int reset_offset = 0;         // ... at this offset
  int gap = 1;                  // idle samples after the pulse
  int n_all() const { return fill + flat + decay; }
  int slope_of(int index) const {
    if (index < fill) return kSlopeFill;
    if (index < fill + flat) return kSlopeFlat;
    return kSlopeNone;
  }
};

struct Coverage {
  long decisions = 0, exact_checked = 0, exact_held = 0, first_order = 0, first_dont_care = 0;
  long corner_pairs = 0, random_pairs = 0, aborts = 0, cuts_after_load = 0, late_starts = 0, resets = 0;
  long fill_to_flat = 0, flat_to_decay = 0, fill_to_decay = 0, lookahead_missed = 0, saturated_acc = 0;
  long window_cycles = 0, slow_div_decisions = 0;
  int first_ready_max = 0;      // cycles from sample 0's decision to pole(a, d_0) on the outputs
  bool first_ready_seen = false;
};

class Bench {
 public:
  Bench(VerilatedContext* ctx, kudu_unit::Checker& checker)
      : dut_(new Vkudu_tb_pole(ctx)), checker_(checker), watchdog_(checker, kWatchdogCycles) {
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    drive_idle();
    dut_->eval();
  }

  void reset(int hold) {
    drive_idle();
    set_ = ActiveSet{};
    role_ = Role{};
    apply_set();
    kudu_unit::reset_cycles(dut_.get(), hold);
    for (int cycle = 0; cycle < hold; ++cycle) watchdog_.tick();
    model_detuning_.reset();
    held_ = kudu::PoleCoef{};
    window_left_ = 0;
    ++cov_.resets;
  }

  // One pulse and the idle samples after it, cycle by cycle.
  void run(const PulsePlan& plan, bool corner) {
    plan_ = &plan;
    corner_ = corner;
    // The sample before the pulse carries the active-set load at its pre-tick.
    sample_period(Role{}, -1, prev_latency_, plan.div, !plan.late_start, plan, -1);
    prev_latency_ = plan.late_start ? prev_latency_ : plan.latency;
    bool aborted = plan.cut_after_load || plan.late_start;
    if (plan.cut_after_load) ++cov_.cuts_after_load;
    if (plan.late_start) ++cov_.late_starts;
    for (int k = 0; k < plan.n_all(); ++k) {
      Role role;
      if (!aborted) {
        role.active = true;
        role.first = k == 0;
        role.slope = plan.slope_of(k);
        role.next_slope = k + 1 < plan.n_all() ? plan.slope_of(k + 1) : kSlopeNone;
      }
      const int clear_at = plan.cut_after_load && k == 0 ? 1 : (k == plan.abort_sample ? plan.abort_offset + 1 : -1);
      const int reset_at = k == plan.reset_sample ? plan.reset_offset : -1;
      if (!sample_period(role, clear_at, prev_latency_, plan.div, false, plan, reset_at)) return;
      if (k == plan.abort_sample) {
        aborted = true;
        ++cov_.aborts;
      }
    }
    for (int idle = 0; idle < plan.gap; ++idle) {
      if (!sample_period(Role{}, -1, prev_latency_, plan.div, false, plan, -1)) return;
    }
  }

  const Coverage& coverage() const { return cov_; }

 private:
  void drive_idle() {
    dut_->load_i = 0;
    dut_->sample_i = 0;
    dut_->active_i = 0;
    dut_->first_i = 0;
    dut_->slope_i = kSlopeNone;
    dut_->next_slope_i = kSlopeNone;
  }

  void apply_set() {
    dut_->exact_i = set_.exact;
    dut_->w_half_t_i = static_cast<uint32_t>(set_.w_half_t);
    dut_->start_i = static_cast<uint32_t>(set_.start);
    dut_->fill_slope_i = static_cast<uint32_t>(set_.fill_slope);
    dut_->flat_slope_i = static_cast<uint32_t>(set_.flat_slope);
  }

  void apply_role(const Role& role) {
    dut_->active_i = role.active;
    dut_->first_i = role.first;
    dut_->slope_i = role.slope;
    dut_->next_slope_i = role.next_slope;
  }

  static int64_t s32(uint32_t raw) { return static_cast<int64_t>(static_cast<int32_t>(raw)); }

  // One sample period of div cycles from its tick. The role takes effect after the
  // tick edge and clears at clear_at (an abort); the decision comes at offset
  // latency - 1; with load the last cycle (the pre-tick) loads the plan's set, whose
  // fields show from the next cycle, as the active set does in kudu_llrf. Returns
  // false when a reset cut the pulse.
  bool sample_period(Role role, int clear_at, int latency, int div, bool load, const PulsePlan& plan, int reset_at) {
    const int decision = latency - 1;
    Role current = role_;
    for (int offset = 0; offset < div; ++offset) {
      if (offset == reset_at) {
        reset(2 + offset % 3);
        prev_latency_ = kLatencyMin;
        return false;
      }
      if (offset == 1) current = role;
      if (clear_at >= 0 && offset >= clear_at) current = Role{};
      role_ = current;
      apply_role(current);
      dut_->sample_i = offset == decision;
      dut_->load_i = load && offset == div - 1;
      if (offset == decision) decide(current, div);
      dut_->eval();
      check_window();
      clock();
      if (load && offset == div - 1) {
        set_ = plan.set;
        apply_set();
      }
    }
    return true;
  }

  // The model at a decision: the detuning step of the role, then (A, B) by the form.
  void decide(const Role& role, int div) {
    ++cov_.decisions;
    if (div != kSampleDiv) ++cov_.slow_div_decisions;
    if (role.active && role.first) {
      model_detuning_.first(descriptor());
    } else if (role.active) {
      model_detuning_.step(role.slope, descriptor());
    }
    const int64_t dw = model_detuning_.dw();
    if (std::llabs(model_detuning_.acc()) >= (int64_t{1} << 47) - 1) ++cov_.saturated_acc;
    kudu::PoleCoef want{set_.w_half_t, dw};
    dont_care_ = false;
    if (set_.exact) {
      if (role.active) {
        want = kudu::pole(set_.w_half_t, dw);
        dont_care_ = role.first;  // sample 0 starts from v = 0: pole(a, d_0) may come by the next update
        if (dont_care_) {
          ++cov_.first_dont_care;
          first_ready_pending_ = true;
        } else {
          ++cov_.exact_checked;
          if (corner_) ++cov_.corner_pairs;
          else ++cov_.random_pairs;
        }
      } else {
        want = held_;
        ++cov_.exact_held;
      }
    } else {
      ++cov_.first_order;
    }
    // Look-ahead coverage: the role's next slope against this one.
    if (role.active && role.slope == kSlopeFill && role.next_slope == kSlopeFlat) ++cov_.fill_to_flat;
    if (role.active && role.slope == kSlopeFlat && role.next_slope == kSlopeNone) ++cov_.flat_to_decay;
    if (role.active && role.slope == kSlopeFill && role.next_slope == kSlopeNone) ++cov_.fill_to_decay;
    if (!role.active && last_role_.active && last_role_.next_slope != kSlopeNone) ++cov_.lookahead_missed;
    last_role_ = role;
    held_ = want;
    want_ = want;
    want_dw_ = dw;
    // From the cycle after the decision through the update; a deferred sample 0 is
    // only watched, up to the next decision, for when pole(a, d_0) shows.
    window_left_ = dont_care_ ? div - 1 : kUpdateCycles + 1;
    window_pos_ = 0;
    decision_pending_ = true;
  }

  kudu::Descriptor descriptor() const {
    kudu::Descriptor desc;
    desc.pole_exact = set_.exact;
    desc.w_half_t = set_.w_half_t;
    desc.detune_start = set_.start;
    desc.fill_slope = set_.fill_slope;
    desc.flat_slope = set_.flat_slope;
    return desc;
  }

  // Cycles after a decision: (A, B) right and stable from the first through the update.
  void check_window() {
    if (decision_pending_) {  // the decision cycle itself
      decision_pending_ = false;
      return;
    }
    if (window_left_ <= 0) return;
    --window_left_;
    ++window_pos_;
    const kudu::PoleCoef got{s32(dut_->coef_a_o), s32(dut_->coef_b_o)};
    if (window_pos_ == 1) {
      checker_.expect(s32(dut_->dw_o) == want_dw_, "%s: detuning after the decision %lld, model %lld",
                      plan_->kind.c_str(), static_cast<long long>(s32(dut_->dw_o)),
                      static_cast<long long>(want_dw_));
    }
    if (dont_care_) {
      if (first_ready_pending_ && got == want_) {
        first_ready_pending_ = false;
        cov_.first_ready_max = std::max(cov_.first_ready_max, window_pos_);
        cov_.first_ready_seen = true;
      }
      return;
    }
    ++cov_.window_cycles;
    checker_.expect(got == want_,
                    "%s: cycle %d after the decision: A=%lld B=%lld, model A=%lld B=%lld (exact=%d a=%lld dw=%lld)",
                    plan_->kind.c_str(), window_pos_, static_cast<long long>(got.a), static_cast<long long>(got.b),
                    static_cast<long long>(want_.a), static_cast<long long>(want_.b), set_.exact,
                    static_cast<long long>(set_.w_half_t), static_cast<long long>(want_dw_));
  }

  void clock() {
    kudu_unit::clock_cycle(dut_.get());
    watchdog_.tick();
  }

  std::unique_ptr<Vkudu_tb_pole> dut_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
  kudu::Detuning model_detuning_;
  kudu::PoleCoef held_, want_;
  int64_t want_dw_ = 0;
  bool dont_care_ = false, decision_pending_ = false, first_ready_pending_ = false, corner_ = false;
  int window_left_ = 0, window_pos_ = 0;
  int prev_latency_ = kLatencyMin;
  ActiveSet set_;
  Role role_, last_role_;
  const PulsePlan* plan_ = nullptr;
  Coverage cov_;
};

PulsePlan corner_pulse(int64_t a, int64_t d, int latency) {
  PulsePlan plan;
  plan.kind = "corner a=" + std::to_string(a) + " d=" + std::to_string(d);
  plan.set.exact = true;
  plan.set.w_half_t = a;
  plan.set.start = d;
  plan.fill = 1;
  plan.flat = 1;
  plan.decay = 1;
  plan.latency = latency;
  return plan;
}

int64_t random_i32(std::mt19937_64& rng) { return static_cast<int64_t>(static_cast<int32_t>(rng())); }

PulsePlan random_pulse(std::mt19937_64& rng, int number) {
  auto pick = [&](int lo, int hi) { return static_cast<int>(lo + rng() % static_cast<uint64_t>(hi - lo + 1)); };
  PulsePlan plan;
  plan.kind = "random" + std::to_string(number);
  plan.set.exact = pick(0, 9) < 7;
  plan.set.w_half_t = pick(0, 9) == 0 ? kTeslaWHalfT : static_cast<int64_t>(rng() % (uint64_t{1} << 31));
  plan.set.start = random_i32(rng);
  // Slopes: full range, small (a few hundred Hz over the pulse) or none.
  auto slope = [&]() {
    switch (pick(0, 3)) {
      case 0: return random_i32(rng);
      case 1: return static_cast<int64_t>(pick(-200000000, 200000000));
      case 2: return int64_t{0};
      default: return static_cast<int64_t>(pick(-5000, 5000));
    }
  };
  plan.set.fill_slope = slope();
  plan.set.flat_slope = slope();
  plan.fill = pick(0, 3) == 0 ? 0 : pick(1, 30);
  plan.flat = pick(0, 3) == 0 ? 0 : pick(1, 30);
  plan.decay = pick(0, 3) == 0 ? 0 : pick(1, 20);
  if (plan.n_all() == 0) plan.decay = 1;
  plan.latency = pick(kLatencyMin, kLatencyMax);
  plan.gap = pick(0, 3);
  const int fate = pick(0, 19);
  if (fate < 4) {
    plan.abort_sample = pick(0, plan.n_all() - 1);
    plan.abort_offset = pick(0, kSampleDiv - 2);
  } else if (fate == 4) {
    plan.cut_after_load = true;
  } else if (fate == 5) {
    plan.late_start = true;
  }
  return plan;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  kudu_unit::Checker checker("unit_pole");
  Bench bench(ctx.get(), checker);
  kudu_cov::arm(ctx.get());
  std::mt19937_64 rng(0x901e0001);
  bench.reset(3);

  // Corners of a (including below the meant range) and d at every controller latency.
  const int64_t a_corners[] = {0, 1, 2, 1000, kTeslaWHalfT, int64_t{1} << 30, kEMax - 1, kEMax, -1, kEMin};
  const int64_t d_corners[] = {kEMin, kEMin + 1, -(int64_t{1} << 30), -kDetune300Hz, -1, 0, 1,
                               kDetune300Hz, int64_t{1} << 30, kEMax - 1, kEMax};
  int latency = kLatencyMin;
  for (int64_t a : a_corners) {
    for (int64_t d : d_corners) {
      bench.run(corner_pulse(a, d, latency), true);
      latency = latency == kLatencyMax ? kLatencyMin : latency + 1;
    }
  }

  // Directed look-ahead and hold cases.
  std::vector<PulsePlan> directed;
  {
    PulsePlan plan;
    plan.kind = "tesla broken line";
    plan.set = {true, kTeslaWHalfT, 5396000, -132550000, -110450000};
    plan.fill = 12;
    plan.flat = 10;
    plan.decay = 6;
    plan.gap = 3;
    directed.push_back(plan);
    plan.kind = "first-order passthrough";
    plan.set.exact = false;
    directed.push_back(plan);
    plan.kind = "exact cut after load after first-order";
    plan.set = {true, 3 * kTeslaWHalfT, kDetune300Hz, 1000000, -1000000};
    plan.cut_after_load = true;
    directed.push_back(plan);
    plan.cut_after_load = false;
    plan.kind = "fill straight to decay";
    plan.flat = 0;
    directed.push_back(plan);
    plan.kind = "flattop only";
    plan.fill = 0;
    plan.flat = 9;
    plan.decay = 0;
    directed.push_back(plan);
    plan.kind = "single sample";
    plan.fill = 1;
    plan.flat = 0;
    plan.decay = 0;
    directed.push_back(plan);
    plan.kind = "decay only";
    plan.fill = 0;
    plan.decay = 7;
    directed.push_back(plan);
    plan.kind = "accumulator at both limits";
    plan.set = {true, kTeslaWHalfT, kEMax, kEMax, kEMin};
    plan.fill = 6;
    plan.flat = 6;
    plan.decay = 3;
    directed.push_back(plan);
    plan.set = {true, kTeslaWHalfT, kEMin, kEMin, kEMax};
    directed.push_back(plan);
    plan.kind = "abort seen in the decision cycle";
    plan.set = {true, kTeslaWHalfT, 0, 40000000, -30000000};
    plan.latency = 25;
    plan.abort_sample = 5;
    plan.abort_offset = 24;  // decision at offset 24: sample 5 runs, 6 on held
    directed.push_back(plan);
    plan.kind = "abort seen just before the decision";
    plan.abort_offset = 23;  // the role clears in the decision cycle: sample 5 held
    directed.push_back(plan);
    plan.kind = "abort seen while the look-ahead runs";
    plan.abort_offset = 30;
    directed.push_back(plan);
    plan.abort_sample = -1;
    plan.kind = "late start";
    plan.late_start = true;
    directed.push_back(plan);
    plan.late_start = false;
    plan.kind = "reset while the look-ahead runs";
    plan.reset_sample = 4;
    plan.reset_offset = 30;
    directed.push_back(plan);
    plan.reset_sample = -1;
    plan.kind = "after reset, exact";
    directed.push_back(plan);
    plan.kind = "reset at a decision";
    plan.reset_sample = 2;
    plan.reset_offset = 24;
    directed.push_back(plan);
    plan.reset_sample = -1;
    plan.kind = "SAMPLE_DIV 500";
    plan.div = kSlowDiv;
    plan.latency = kLatencyMax;
    directed.push_back(plan);
    plan.set.exact = false;
    plan.kind = "SAMPLE_DIV 500 first-order";
    directed.push_back(plan);
  }
  for (const PulsePlan& plan : directed) bench.run(plan, false);

  // Random pulses: both forms, random (a, d) and slopes, aborts, cuts, late starts,
  // every latency, and a few resets in operation.
  for (int number = 0; number < 400; ++number) {
    PulsePlan plan = random_pulse(rng, number);
    if (number % 97 == 50) {
      plan.reset_sample = static_cast<int>(rng() % static_cast<uint64_t>(plan.n_all()));
      plan.reset_offset = static_cast<int>(rng() % kSampleDiv);
      plan.abort_sample = -1;
      plan.cut_after_load = plan.late_start = false;
    }
    bench.run(plan, false);
  }

  const Coverage& cov = bench.coverage();
  std::printf("MEASURED pole_decisions=%ld exact_checked=%ld exact_held=%ld first_order=%ld first_sample_deferred=%ld "
              "window_cycles=%ld\n",
              cov.decisions, cov.exact_checked, cov.exact_held, cov.first_order, cov.first_dont_care, cov.window_cycles);
  std::printf("MEASURED pole_pairs corner=%ld random=%ld aborts=%ld cuts_after_load=%ld late_starts=%ld resets=%ld "
              "saturated_acc=%ld slow_div_decisions=%ld\n",
              cov.corner_pairs, cov.random_pairs, cov.aborts, cov.cuts_after_load, cov.late_starts, cov.resets,
              cov.saturated_acc, cov.slow_div_decisions);
  std::printf("MEASURED pole_lookahead fill_to_flat=%ld flat_to_decay=%ld fill_to_decay=%ld missed_by_abort=%ld\n",
              cov.fill_to_flat, cov.flat_to_decay, cov.fill_to_decay, cov.lookahead_missed);
  std::printf("MEASURED pole_first_sample_ready_cycles=%d (after sample 0's decision, -1: never shown; due by sample 1's "
              "update)\n",
              cov.first_ready_seen ? cov.first_ready_max : -1);
  checker.expect(cov.corner_pairs >= 200 && cov.random_pairs >= 3000 && cov.exact_held >= 300 &&
                     cov.first_order >= 1000 && cov.aborts >= 40 && cov.cuts_after_load >= 10 &&
                     cov.late_starts >= 10 && cov.resets >= 5 && cov.fill_to_flat >= 50 &&
                     cov.flat_to_decay >= 50 && cov.fill_to_decay >= 5 && cov.lookahead_missed >= 10 &&
                     cov.saturated_acc > 0 && cov.slow_div_decisions > 0,
                 "coverage goals of the pole bench");
  return checker.finish(std::to_string(cov.decisions) + " decisions, " + std::to_string(cov.exact_checked) +
                        " exact updates checked");
}
