// Unit test of kudu_detuning against kudu::Detuning: fill/flattop/decay pulses
// and samples between pulses, start load, random slopes from the 0.01 Hz/ms step
// to the full 32-bit range, saturation at both 48-bit limits, the look-ahead
// candidates dw_fill_o / dw_flat_o (dw after one more fill or flattop step from
// the present accumulator), reset in operation.
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>

#include "Vkudu_detuning.h"
#include "kudu_model.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

constexpr int kSampleDiv = 128;            // one sample strobe every 128 cycles
constexpr int kUseDelay = 20;              // cycles after sample_i when the emulator and pole unit read
constexpr long kWatchdogCycles = 4000000;  // the test needs about 1.9 million
constexpr int64_t kAccMax = (int64_t{1} << 47) - 1;
constexpr int kSlopeNone = 0, kSlopeFill = 1, kSlopeFlat = 2;  // slope_sel_e

struct Coverage {
  long samples = 0, firsts = 0, fill = 0, flat = 0, held = 0, sat_high = 0, sat_low = 0, resets = 0;
  long cand_sat_high = 0, cand_sat_low = 0, cand_checks = 0;
};

class Harness {
 public:
  Harness(VerilatedContext* ctx, kudu_unit::Checker& checker)
      : dut_(new Vkudu_detuning(ctx)), checker_(checker), watchdog_(checker, kWatchdogCycles) {
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    dut_->sample_i = 0;
    dut_->eval();
  }

  // The candidates from the model: dw after one more step of each slope from the present acc.
  int64_t candidate(int slope) const {
    kudu::Detuning ahead = model_;
    ahead.step(slope, desc_);
    return ahead.dw();
  }

  void expect(bool ok, const char* what) {
    checker_.expect(ok,
                    "%s (expected dw=%lld fill=%lld flat=%lld, got %lld %lld %lld; start=%lld fill=%lld flat=%lld)",
                    what, static_cast<long long>(model_.dw()), static_cast<long long>(candidate(kSlopeFill)),
                    static_cast<long long>(candidate(kSlopeFlat)),
                    static_cast<long long>(static_cast<int32_t>(dut_->dw_o)),
                    static_cast<long long>(static_cast<int32_t>(dut_->dw_fill_o)),
                    static_cast<long long>(static_cast<int32_t>(dut_->dw_flat_o)),
                    static_cast<long long>(desc_.detune_start), static_cast<long long>(desc_.fill_slope),
                    static_cast<long long>(desc_.flat_slope));
  }

  void reset(int hold) {
    dut_->sample_i = 0;
    kudu_unit::reset_cycles(dut_.get(), hold, [&](int edge) {
      if (edge > 0) watchdog_.tick();
    });
    model_.reset();
    clock();
    expect(static_cast<int32_t>(dut_->dw_o) == 0, "dw_o zero after reset (acc = 0)");
    ++cov_.resets;
  }

  // The active set changes between pulses, before the first sample (as at the pre-tick).
  void load(const kudu::Descriptor& desc) {
    desc_ = desc;
    dut_->start_i = static_cast<uint32_t>(desc.detune_start);
    dut_->fill_slope_i = static_cast<uint32_t>(desc.fill_slope);
    dut_->flat_slope_i = static_cast<uint32_t>(desc.flat_slope);
  }

  // One sample period; a reset may cut it at reset_offset.
  void sample(bool first, int slope, int reset_offset = -1) {
    dut_->first_i = first;
    dut_->slope_i = slope;
    if (first) {
      model_.first(desc_);
      ++cov_.firsts;
    } else {
      model_.step(slope, desc_);
      if (slope == kSlopeFill) ++cov_.fill;
      if (slope == kSlopeFlat) ++cov_.flat;
      if (slope == kSlopeNone) ++cov_.held;
    }
    if (model_.acc() == kAccMax && slope != kSlopeNone && !first) ++cov_.sat_high;
    if (model_.acc() == -kAccMax - 1 && slope != kSlopeNone && !first) ++cov_.sat_low;
    for (int cand : {kSlopeFill, kSlopeFlat}) {
      kudu::Detuning ahead = model_;
      ahead.step(cand, desc_);
      if (ahead.acc() == kAccMax && model_.acc() != kAccMax) ++cov_.cand_sat_high;
      if (ahead.acc() == -kAccMax - 1 && model_.acc() != -kAccMax - 1) ++cov_.cand_sat_low;
    }
    ++cov_.samples;
    for (int offset = 0; offset < kSampleDiv; ++offset) {
      if (offset == reset_offset) {
        reset(1 + offset % 3);
        return;
      }
      dut_->sample_i = offset == 0;
      dut_->eval();
      if (offset >= kUseDelay) {
        expect(static_cast<int32_t>(dut_->dw_o) == model_.dw(),
               offset == kUseDelay ? "dw_o equals kudu::Detuning at use time" : "dw_o held until the next sample");
        const bool fill_ok = static_cast<int32_t>(dut_->dw_fill_o) == candidate(kSlopeFill);
        const bool flat_ok = static_cast<int32_t>(dut_->dw_flat_o) == candidate(kSlopeFlat);
        expect(fill_ok, offset == kUseDelay ? "dw_fill_o is dw after a fill step from the present acc"
                                            : "dw_fill_o held until the next sample");
        expect(flat_ok, offset == kUseDelay ? "dw_flat_o is dw after a flattop step from the present acc"
                                            : "dw_flat_o held until the next sample");
        ++cov_.cand_checks;
      }
      clock();
    }
  }

  Coverage cov_;

 private:
  void clock() {
    watchdog_.tick();
    kudu_unit::clock_cycle(dut_.get());
  }

  std::unique_ptr<Vkudu_detuning> dut_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
  kudu::Detuning model_;
  kudu::Descriptor desc_;
};

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h).
  kudu_cov::arm(ctx.get());
  kudu_unit::Checker checker("unit_detuning");
  Harness harness(ctx.get(), checker);
  std::mt19937_64 rng(0x5eed0009);
  auto uniform = [&](int64_t lo, int64_t hi) { return std::uniform_int_distribution<int64_t>(lo, hi)(rng); };
  const int64_t kInt32Max = 0x7fffffff, kInt32Min = -kInt32Max - 1;

  harness.reset(3);
  // Samples before any pulse: acc holds at zero.
  kudu::Descriptor idle;
  harness.load(idle);
  for (int iter = 0; iter < 4; ++iter) harness.sample(false, kSlopeNone);

  auto pulse = [&](const kudu::Descriptor& desc, int fill, int flat, int decay, int between, int reset_at = -1) {
    harness.load(desc);
    int index = 0;
    for (int iter = 0; iter < fill; ++iter, ++index) {
      if (index == reset_at) return harness.sample(false, kSlopeFill, 40);
      harness.sample(index == 0, kSlopeFill);
    }
    for (int iter = 0; iter < flat; ++iter, ++index) {
      if (index == reset_at) return harness.sample(false, kSlopeFlat, 40);
      harness.sample(index == 0, kSlopeFlat);
    }
    for (int iter = 0; iter < decay; ++iter, ++index) harness.sample(index == 0, kSlopeNone);
    for (int iter = 0; iter < between; ++iter) harness.sample(false, kSlopeNone);
  };

  // A TESLA-like broken line: +50 Hz start, fill slope down to -100 Hz over 500 µs,
  // flattop slope to -300 Hz over 800 µs, held in decay and after.
  kudu::Descriptor tesla;
  tesla.detune_start = 5396000;
  tesla.fill_slope = -132550000;
  tesla.flat_slope = -110450000;
  pulse(tesla, 500, 800, 300, 10);

  // Saturation at both limits: start at the E-format extremes, slopes pushing outward at full size.
  kudu::Descriptor high;
  high.detune_start = kInt32Max;
  high.fill_slope = kInt32Max;
  high.flat_slope = 1;
  pulse(high, 5, 5, 2, 2);
  kudu::Descriptor low;
  low.detune_start = kInt32Min;
  low.fill_slope = kInt32Min;
  low.flat_slope = -1;
  pulse(low, 5, 5, 2, 2);
  // Out of saturation again: from the limit back inward.
  kudu::Descriptor back;
  back.detune_start = kInt32Max - 3;
  back.fill_slope = kInt32Max;
  back.flat_slope = kInt32Min;
  pulse(back, 3, 6, 1, 1);
  // Candidates that saturate while the accumulator does not: a large slope one
  // step from each limit, held in decay so the candidate stays at the limit.
  kudu::Descriptor edge_high;
  edge_high.detune_start = kInt32Max - 1000;
  edge_high.fill_slope = kInt32Max;
  edge_high.flat_slope = kInt32Max;
  pulse(edge_high, 0, 0, 3, 2);
  kudu::Descriptor edge_low;
  edge_low.detune_start = kInt32Min + 1000;
  edge_low.fill_slope = kInt32Min;
  edge_low.flat_slope = kInt32Min;
  pulse(edge_low, 0, 0, 3, 2);
  // Zero-length phases: a flattop-only pulse and a decay-only pulse (start value held).
  kudu::Descriptor flat_only;
  flat_only.detune_start = -123456789;
  flat_only.flat_slope = 4421;  // 0.01 Hz/ms
  pulse(flat_only, 0, 30, 3, 1);
  pulse(tesla, 0, 0, 5, 1);
  // New slopes loaded between pulses, with no first sample yet: the candidates
  // follow the new slopes from the held accumulator.
  kudu::Descriptor reload = tesla;
  reload.fill_slope = 777777;
  reload.flat_slope = -999999;
  harness.load(reload);
  for (int iter = 0; iter < 3; ++iter) harness.sample(false, kSlopeNone);

  // Random pulses: slope sizes from the finest step to the full range; start values anywhere.
  for (int iter = 0; iter < 300; ++iter) {
    kudu::Descriptor desc;
    const int kind = static_cast<int>(uniform(0, 3));
    const int64_t span = kind == 0 ? 10000 : (kind == 1 ? 200000000 : kInt32Max);
    desc.detune_start = kind == 3 ? (uniform(0, 1) ? kInt32Max - uniform(0, 1 << 20) : kInt32Min + uniform(0, 1 << 20))
                                  : uniform(kInt32Min, kInt32Max);
    desc.fill_slope = uniform(-span, span);
    desc.flat_slope = uniform(-span, span);
    const int fill = static_cast<int>(uniform(0, 20)), flat = static_cast<int>(uniform(0, 30));
    const int decay = static_cast<int>(uniform(fill + flat == 0 ? 1 : 0, 5));
    const int reset_at = iter % 60 == 30 && fill + flat > 0 ? static_cast<int>(uniform(0, fill + flat - 1)) : -1;
    pulse(desc, fill, flat, decay, static_cast<int>(uniform(0, 3)), reset_at);
  }

  const Coverage& cov = harness.cov_;
  std::printf("MEASURED detuning_samples=%ld firsts=%ld fill=%ld flat=%ld held=%ld sat_high=%ld sat_low=%ld "
              "candidate_sat_high=%ld candidate_sat_low=%ld resets=%ld\n",
              cov.samples, cov.firsts, cov.fill, cov.flat, cov.held, cov.sat_high, cov.sat_low, cov.cand_sat_high,
              cov.cand_sat_low, cov.resets);
  checker.expect(cov.firsts > 250 && cov.sat_high > 3 && cov.sat_low > 3 && cov.resets >= 4 && cov.held > 300,
                 "coverage goals: first samples, saturation at both limits, resets, held samples");
  checker.expect(cov.cand_sat_high > 0 && cov.cand_sat_low > 0 && cov.cand_checks > 100000,
                 "coverage goals of the candidates: saturation at both limits, checks");
  return checker.finish(std::to_string(cov.samples) + " samples");
}
