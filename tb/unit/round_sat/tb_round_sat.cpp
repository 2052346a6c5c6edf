// Unit test of kudu_round_sat: every parameter set of the datapath against exact
// integer round-half-up and saturation, directed corners, random and exhaustive.
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkudu_tb_round_sat.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

constexpr long kWatchdogEvals = 5000000;  // the whole test needs about 0.41 million
constexpr int kRandomPerSet = 40000;

struct Instance {
  const char* name;
  int in_w, shift, out_w;
  std::function<uint64_t(Vkudu_tb_round_sat&)> out;
  std::function<bool(Vkudu_tb_round_sat&)> sat;
};

__int128 sign_extend(__int128 raw, int width) {
  const __int128 one = 1;
  const __int128 mask = (one << width) - 1;
  __int128 value = raw & mask;
  if (value & (one << (width - 1))) value -= (one << width);
  return value;
}

// The specification's round(x, s) = (x + 2^(s-1)) >> s on the exact integer,
// then a clamp to the out_w-bit two's complement range.
void reference(__int128 value, int shift, int out_w, int64_t* out, bool* sat) {
  const __int128 one = 1;
  __int128 rounded = value;
  if (shift > 0) rounded = (value + (one << (shift - 1))) >> shift;
  const __int128 max_val = (one << (out_w - 1)) - 1;
  const __int128 min_val = -(one << (out_w - 1));
  *sat = rounded > max_val || rounded < min_val;
  if (rounded > max_val) rounded = max_val;
  if (rounded < min_val) rounded = min_val;
  *out = static_cast<int64_t>(rounded);
}

class Harness {
 public:
  Harness(VerilatedContext* ctx, kudu_unit::Checker& checker)
      : dut_(new Vkudu_tb_round_sat(ctx)), checker_(checker), watchdog_(checker, kWatchdogEvals) {}

  // One evaluation of the combinational unit: the watchdog counts evaluations.
  void apply(__int128 raw) {
    watchdog_.tick();
    const unsigned __int128 bits = static_cast<unsigned __int128>(raw);
    for (int word = 0; word < 3; ++word) dut_->in_i[word] = static_cast<uint32_t>(bits >> (32 * word));
    dut_->in_i[2] &= 0x3f;  // 70 bits
    dut_->eval();
  }

  void check_all(__int128 raw, const std::vector<Instance>& sets) {
    apply(raw);
    for (const Instance& set : sets) {
      const __int128 value = sign_extend(raw, set.in_w);
      int64_t want = 0;
      bool want_sat = false;
      reference(value, set.shift, set.out_w, &want, &want_sat);
      const int64_t got = static_cast<int64_t>(sign_extend(set.out(*dut_), set.out_w));
      const bool got_sat = set.sat(*dut_);
      checker_.expect(got == want && got_sat == want_sat, "%s in=%lld: expected out=%lld sat=%d, got out=%lld sat=%d",
                      set.name, static_cast<long long>(value), static_cast<long long>(want), want_sat,
                      static_cast<long long>(got), got_sat);
      if (want_sat) ++saturations_;
    }
  }

  long saturations_ = 0;

 private:
  std::unique_ptr<Vkudu_tb_round_sat> dut_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
};

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h).
  kudu_cov::arm(ctx.get());
  kudu_unit::Checker checker("unit_round_sat", 10);
  Harness harness(ctx.get(), checker);

  using D = Vkudu_tb_round_sat;
  const std::vector<Instance> sets = {
      {"cal 37/15/18", 37, 15, 18, [](D& d) { return d.cal_out_o; }, [](D& d) { return d.cal_sat_o != 0; }},
      {"wide 20/0/18", 20, 0, 18, [](D& d) { return d.wide_out_o; }, [](D& d) { return d.wide_sat_o != 0; }},
      {"err 19/0/18", 19, 0, 18, [](D& d) { return d.err_out_o; }, [](D& d) { return d.err_sat_o != 0; }},
      {"gain 37/9/28", 37, 9, 28, [](D& d) { return d.gain_out_o; }, [](D& d) { return d.gain_sat_o != 0; }},
      {"ff 29/0/18", 29, 0, 18, [](D& d) { return d.ff_out_o; }, [](D& d) { return d.ff_sat_o != 0; }},
      {"ofs 23/0/18", 23, 0, 18, [](D& d) { return d.ofs_out_o; }, [](D& d) { return d.ofs_sat_o != 0; }},
      {"state 70/34/32", 70, 34, 32, [](D& d) { return d.state_out_o; }, [](D& d) { return d.state_sat_o != 0; }},
      {"emu 32/13/18", 32, 13, 18, [](D& d) { return d.emu_out_o; }, [](D& d) { return d.emu_sat_o != 0; }},
      {"ext 16/4/18", 16, 4, 18, [](D& d) { return d.ext_out_o; }, [](D& d) { return d.ext_sat_o != 0; }},
      {"tiny 12/3/4", 12, 3, 4, [](D& d) { return d.tiny_out_o; }, [](D& d) { return d.tiny_sat_o != 0; }},
  };

  const __int128 one = 1;
  std::mt19937_64 rng(0x5eed0001);
  auto random_bits = [&]() {
    return static_cast<__int128>((static_cast<unsigned __int128>(rng()) << 64) | rng());
  };

  // Every input of the small set, which covers each rounding tie and both clamps.
  for (int raw = 0; raw < 4096; ++raw) harness.check_all(raw, sets);

  // Directed: around each set's rounding ties, its clamp thresholds and its input extremes.
  for (const Instance& set : sets) {
    const __int128 lsb = one << set.shift;
    const __int128 half = set.shift > 0 ? (one << (set.shift - 1)) : 0;
    const __int128 top = (one << (set.out_w - 1));  // first value above the range, in output LSB
    const __int128 in_max = (one << (set.in_w - 1)) - 1;
    const __int128 in_min = -(one << (set.in_w - 1));
    std::vector<__int128> anchors = {0, lsb, -lsb, half, -half, in_max, in_min, in_max - half,
                                     in_min + half};
    for (__int128 level : {top, -top, top - 1, -top - 1, top + 1, -top + 1}) {
      anchors.push_back(level * lsb);
      anchors.push_back(level * lsb - half);
      anchors.push_back(level * lsb + half);
    }
    for (__int128 anchor : anchors) {
      for (int delta = -3; delta <= 3; ++delta) {
        const __int128 value = anchor + delta;
        if (value > in_max || value < in_min) continue;
        harness.check_all(value, sets);
      }
    }
  }

  // Random: full-width bits, and values spread over each set's interesting magnitudes.
  for (int iter = 0; iter < kRandomPerSet * static_cast<int>(sets.size()); ++iter) {
    const Instance& set = sets[iter % sets.size()];
    __int128 raw = random_bits();
    if (iter % 3 != 0) {
      // Magnitude up to a random number of bits so small and near-threshold values occur.
      const int bits = 1 + static_cast<int>(rng() % set.in_w);
      raw = sign_extend(raw, bits);
    }
    harness.check_all(raw, sets);
  }

  std::printf("MEASURED round_sat_checks=%ld saturating_cases=%ld\n", checker.checks(), harness.saturations_);
  checker.expect(checker.checks() > 100000, "at least 100000 checks (%ld)", checker.checks());
  checker.expect(harness.saturations_ > 1000, "at least 1000 saturating cases (%ld)", harness.saturations_);
  return checker.finish("over " + std::to_string(sets.size()) + " parameter sets");
}
