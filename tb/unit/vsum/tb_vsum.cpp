// Unit test of kudu_vsum against the bit-true model kudu_vsum::Model, cycle by
// cycle: random coefficients, offsets and inputs, channel enables, saturation
// corners, the sticky flag and counter, mid-stream swaps at the boundary,
// short resets at power-up and in operation, reset in operation, close
// strobes; measures strobe to output.
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkudu_vsum.h"
#include "kudu_vsum_model.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

using kudu_vsum::kNumCh;
using kudu_vsum::Sample;
using kudu_vsum::Set;

constexpr int kDataW = 18;
constexpr int64_t kMax = (int64_t{1} << (kDataW - 1)) - 1;
constexpr int64_t kMin = -(int64_t{1} << (kDataW - 1));
constexpr int64_t kCoefMax = (int64_t{1} << (kudu_vsum::kCoefW - 1)) - 1;
constexpr int64_t kCoefMin = -(int64_t{1} << (kudu_vsum::kCoefW - 1));
constexpr int64_t kOne = int64_t{1} << kudu_vsum::kCoefFrac;  // coefficient 1.0
constexpr int kLatencyLimit = 14;
constexpr long kWatchdogCycles = 3000000;

struct Pending {
  long due = 0;      // cycle the outputs show it
  long strobe = 0;   // its strobe cycle
  Sample sample;
};

class Harness {
 public:
  Harness(VerilatedContext* ctx, kudu_unit::Checker& checker, uint64_t seed)
      : dut_(new Vkudu_vsum(ctx)), checker_(checker), watchdog_(checker, kWatchdogCycles), rng_(seed) {
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    dut_->strobe_i = 0;
    dut_->boundary_i = 0;
    dut_->sat_clear_i = 0;
    dut_->eval();
  }
  ~Harness() { dut_->final(); }

  // --- stimulus helpers ---------------------------------------------------
  int64_t uniform(int64_t lo, int64_t hi) { return std::uniform_int_distribution<int64_t>(lo, hi)(rng_); }
  bool chance(double prob) { return std::bernoulli_distribution(prob)(rng_); }

  Set random_set(uint32_t ch_en) {
    Set set;
    set.ch_en = ch_en & 0xFFu;
    set.offset_re = uniform(kMin, kMax);
    set.offset_im = uniform(kMin, kMax);
    for (int c = 0; c < kNumCh; ++c) {
      set.coef[c].re = uniform(kCoefMin, kCoefMax);
      set.coef[c].im = uniform(kCoefMin, kCoefMax);
    }
    return set;
  }
  // Coefficients of about 1/8 in magnitude at random phases: the realistic range.
  Set calibration_set(uint32_t ch_en) {
    Set set;
    set.ch_en = ch_en & 0xFFu;
    set.offset_re = uniform(-2000, 2000);
    set.offset_im = uniform(-2000, 2000);
    for (int c = 0; c < kNumCh; ++c) {
      set.coef[c].re = uniform(-kOne / 6, kOne / 6);
      set.coef[c].im = uniform(-kOne / 6, kOne / 6);
    }
    return set;
  }

  // --- one clock cycle ----------------------------------------------------
  // Inputs of this cycle; ch_data and cfg are random noise outside their strobes.
  struct In {
    bool strobe = false;
    bool boundary = false;
    bool clear = false;
    int64_t x[kNumCh] = {};
  };

  void cycle(const In& in) {
    watchdog_.tick();
    // Drive: the shadow set only matters in a boundary cycle, the channels only
    // at a strobe; everywhere else they are random.
    uint32_t cfg_words[kudu_vsum::kCfgWords];
    if (in.boundary) {
      kudu_vsum::pack_cfg(shadow_, cfg_words);
    } else {
      for (int word = 0; word < kudu_vsum::kCfgWords; ++word) cfg_words[word] = static_cast<uint32_t>(rng_());
    }
    for (int word = 0; word < kudu_vsum::kCfgWords; ++word) dut_->cfg_i[word] = cfg_words[word];
    uint64_t packed[3] = {0, 0, 0};
    for (int c = 0; c < kNumCh; ++c) {
      const uint64_t raw = in.strobe ? (static_cast<uint64_t>(in.x[c]) & ((1u << kDataW) - 1))
                                     : (rng_() & ((1u << kDataW) - 1));
      for (int bit = 0; bit < kDataW; ++bit) {
        const int pos = c * kDataW + bit;
        if ((raw >> bit) & 1u) packed[pos / 64] |= uint64_t{1} << (pos % 64);
      }
    }
    for (int word = 0; word < 5; ++word) {
      dut_->ch_data_i[word] = static_cast<uint32_t>(packed[(word * 32) / 64] >> ((word * 32) % 64));
    }
    dut_->strobe_i = in.strobe;
    dut_->boundary_i = in.boundary;
    dut_->sat_clear_i = in.clear;

    // The model, in the specification's order: a boundary up to the strobe
    // cycle applies to that strobe; a clear in cycle t leaves only samples
    // appearing from t + 1 on.
    if (in.boundary) model_.boundary(shadow_);
    if (in.strobe) {
      if (last_strobe_ >= 0 && now_ - last_strobe_ < kudu_vsum::kMinStrobeGap && !close_ok_) {
        checker_.fail_now("harness bug: strobes %ld cycles apart", now_ - last_strobe_);
      }
      Pending entry;
      entry.strobe = now_;
      entry.due = now_ + kudu_vsum::kLatency;
      entry.sample = model_.strobe(in.x);
      pending_.push_back(entry);
      strobes_.push_back(now_);
      last_strobe_ = now_;
      note_corners(entry.sample);
    }
    if (in.clear) model_.clear_sat();
    const bool due_next = !pending_.empty() && pending_.front().due == now_ + 1;
    if (due_next) model_.account(pending_.front().sample);

    kudu_unit::clock_cycle(dut_.get());
    ++now_;

    // Observe: latency from what the block shows, independent of the model.
    if (dut_->mon_valid_o && checking_) {
      if (strobes_.empty()) {
        checker_.expect(false, "mon_valid_o without a strobe in flight");
      } else {
        const long latency = now_ - strobes_.front();
        strobes_.pop_front();
        if (latency > latency_max_) latency_max_ = latency;
        if (latency < latency_min_) latency_min_ = latency;
      }
    }
    if (due_next) {
      shown_ = pending_.front().sample;
      pending_.pop_front();
      shown_valid_ = true;
      ++samples_;
    }
    if (checking_) compare(due_next);
  }

  void idle(int cycles) {
    In in;
    for (int cycle_idx = 0; cycle_idx < cycles; ++cycle_idx) cycle(in);
  }

  // A strobe with these samples, then gap - 1 quiet cycles; boundary_at is the
  // cycle offset of a boundary (-1: none; 0: the strobe cycle).
  void sample(const int64_t x[kNumCh], int gap, int boundary_at = -1, int clear_at = -1) {
    for (int offset = 0; offset < gap; ++offset) {
      In in;
      if (offset == 0) {
        in.strobe = true;
        for (int c = 0; c < kNumCh; ++c) in.x[c] = x[c];
      }
      in.boundary = (offset == boundary_at);
      in.clear = (offset == clear_at);
      cycle(in);
    }
  }
  void random_sample(int gap, int boundary_at = -1) {
    int64_t x[kNumCh];
    for (int c = 0; c < kNumCh; ++c) x[c] = uniform(kMin, kMax);
    sample(x, gap, boundary_at);
  }
  int random_gap() { return chance(0.3) ? kudu_vsum::kMinStrobeGap : static_cast<int>(uniform(16, 60)); }

  void boundary_now(const Set& set) {
    shadow_ = set;
    In in;
    in.boundary = true;
    cycle(in);
  }

  // Asynchronous reset in operation: outputs zero at once and through the reset.
  void reset(int cycles) {
    kudu_unit::reset_cycles(dut_.get(), cycles, [&](int edge) {
      if (edge > 0) watchdog_.tick();
      expect_all_zero(edge == 0 ? "outputs zero at once in reset" : "outputs zero in reset");
    });
    forget();
    now_ += cycles;
  }

  // A short reset of one of the shapes of kudu_unit::short_reset. Strobe,
  // boundary and clear are low from the call on; the outputs must be zero at
  // once and stay zero until a sample comes out.
  void short_reset(kudu_unit::ShortReset shape) {
    dut_->strobe_i = 0;
    dut_->boundary_i = 0;
    dut_->sat_clear_i = 0;
    kudu_unit::short_reset(
        dut_.get(), shape,
        [&]() {
          watchdog_.tick();
          ++now_;
        },
        [&](kudu_unit::ResetCheck, const char* when) {
          expect_all_zero(("outputs zero " + std::string(when)).c_str());
        });
    forget();
  }

  // The model side of a reset: phase, history, active set, flag and count
  // zero; samples in flight are dropped, and the next strobe may come at once.
  void forget() {
    model_.reset();
    pending_.clear();
    strobes_.clear();
    shown_ = Sample{};
    shown_valid_ = false;
    last_strobe_ = -1;
  }

  // --- checks -------------------------------------------------------------
  void expect_all_zero(const char* what) {
    bool zero = dut_->if_o == 0 && !dut_->if_valid_o && !dut_->mon_valid_o && dut_->mon_phase_o == 0 &&
                dut_->mon_sum_i_o == 0 && dut_->mon_sum_q_o == 0 && !dut_->mon_sat_o && !dut_->sat_o &&
                dut_->sat_count_o == 0;
    for (int word = 0; word < 5; ++word) zero = zero && dut_->mon_ch_i_o[word] == 0 && dut_->mon_ch_q_o[word] == 0;
    for (int word = 0; word < kudu_vsum::kCfgWords; ++word) zero = zero && dut_->active_o[word] == 0;
    checker_.expect(zero, "%s", what);
  }

  static int64_t lane(const uint32_t* words, int c) {
    uint64_t raw = 0;
    for (int bit = 0; bit < kDataW; ++bit) {
      const int pos = c * kDataW + bit;
      if ((words[pos / 32] >> (pos % 32)) & 1u) raw |= uint64_t{1} << bit;
    }
    return kudu_vsum::sign_extend(raw, kDataW);
  }

  void compare(bool due) {
    checker_.expect((dut_->if_valid_o != 0) == due, "if_valid_o %u, expected %d", dut_->if_valid_o, due);
    checker_.expect((dut_->mon_valid_o != 0) == due, "mon_valid_o %u, expected %d", dut_->mon_valid_o, due);
    const Sample& want = shown_;
    const int64_t got_if = kudu_vsum::sign_extend(dut_->if_o, kDataW);
    const int64_t got_si = kudu_vsum::sign_extend(dut_->mon_sum_i_o, kDataW);
    const int64_t got_sq = kudu_vsum::sign_extend(dut_->mon_sum_q_o, kDataW);
    const int64_t want_if = shown_valid_ ? want.if_out : 0;
    const int64_t want_si = shown_valid_ ? want.sum_i : 0;
    const int64_t want_sq = shown_valid_ ? want.sum_q : 0;
    const int want_phase = shown_valid_ ? want.phase : 0;
    checker_.expect(got_if == want_if && got_si == want_si && got_sq == want_sq &&
                        static_cast<int>(dut_->mon_phase_o) == want_phase,
                    "%s: if_o %lld sum (%lld, %lld) phase %u; expected %lld (%lld, %lld) phase %d",
                    due ? "new sample" : "held sample", static_cast<long long>(got_if),
                    static_cast<long long>(got_si), static_cast<long long>(got_sq), dut_->mon_phase_o,
                    static_cast<long long>(want_if), static_cast<long long>(want_si),
                    static_cast<long long>(want_sq), want_phase);
    bool channels_ok = true;
    int bad = -1;
    for (int c = 0; c < kNumCh; ++c) {
      const int64_t want_i = shown_valid_ ? want.ch_i[c] : 0;
      const int64_t want_q = shown_valid_ ? want.ch_q[c] : 0;
      if (lane(dut_->mon_ch_i_o.data(), c) != want_i || lane(dut_->mon_ch_q_o.data(), c) != want_q) {
        channels_ok = false;
        if (bad < 0) bad = c;
      }
    }
    checker_.expect(channels_ok, "channel %d monitor I/Q (%lld, %lld), expected (%lld, %lld)", bad,
                    bad < 0 ? 0LL : static_cast<long long>(lane(dut_->mon_ch_i_o.data(), bad)),
                    bad < 0 ? 0LL : static_cast<long long>(lane(dut_->mon_ch_q_o.data(), bad)),
                    bad < 0 || !shown_valid_ ? 0LL : static_cast<long long>(want.ch_i[bad]),
                    bad < 0 || !shown_valid_ ? 0LL : static_cast<long long>(want.ch_q[bad]));
    checker_.expect((dut_->mon_sat_o != 0) == (shown_valid_ && want.sat), "mon_sat_o %u, expected %d",
                    dut_->mon_sat_o, shown_valid_ && want.sat);
    checker_.expect((dut_->sat_o != 0) == model_.sat() && static_cast<int>(dut_->sat_count_o) == model_.sat_count(),
                    "sat_o %u count %u, expected %d %d", dut_->sat_o, dut_->sat_count_o, model_.sat(),
                    model_.sat_count());
    uint32_t words[kudu_vsum::kCfgWords];
    for (int word = 0; word < kudu_vsum::kCfgWords; ++word) words[word] = dut_->active_o[word];
    // Bits above the struct's 364 must be zero in the port's last word.
    const uint32_t top_mask = ~((1u << (kudu_vsum::kCfgBits % 32)) - 1);
    checker_.expect(kudu_vsum::unpack_cfg(words) == model_.active() &&
                        (words[kudu_vsum::kCfgWords - 1] & top_mask) == 0,
                    "active_o differs from the model's active set");
  }

  void note_corners(const Sample& sample) {
    bool clip_re = false, clip_im = false;
    kudu_vsum::sat_to(kudu_vsum::round_half_up(sample.s_re, kudu_vsum::kCoefFrac), kDataW, &clip_re);
    kudu_vsum::sat_to(kudu_vsum::round_half_up(sample.s_im, kudu_vsum::kCoefFrac), kDataW, &clip_im);
    if (clip_re && !clip_im) ++sat_i_only_;
    if (clip_im && !clip_re) ++sat_q_only_;
    if (clip_re && clip_im) ++sat_both_;
    if (sample.sum_i == kMin || sample.sum_q == kMin) ++neg_full_;
    if (sample.sum_i == kMax || sample.sum_q == kMax) ++pos_full_;
  }

  Vkudu_vsum* dut() { return dut_.get(); }
  kudu_vsum::Model& model() { return model_; }
  Set& shadow() { return shadow_; }
  long now() const { return now_; }
  long samples() const { return samples_; }
  long latency_max() const { return latency_max_; }
  long latency_min() const { return latency_min_; }
  void set_close_ok(bool ok) { close_ok_ = ok; }
  void set_checking(bool on) { checking_ = on; }

  long sat_i_only_ = 0, sat_q_only_ = 0, sat_both_ = 0, neg_full_ = 0, pos_full_ = 0;

 private:
  std::unique_ptr<Vkudu_vsum> dut_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
  std::mt19937_64 rng_;
  kudu_vsum::Model model_{kDataW};
  Set shadow_{};
  std::deque<Pending> pending_;
  std::deque<long> strobes_;
  Sample shown_{};
  bool shown_valid_ = false;
  long now_ = 0;
  long last_strobe_ = -1;
  long samples_ = 0;
  long latency_max_ = -1, latency_min_ = 1 << 30;
  bool close_ok_ = false;
  bool checking_ = true;
};

// Short resets, first in the run, from the random power-up state
// (+verilator+rand+reset+2). Each shape of kudu_unit::short_reset runs at
// power-up on a block of its own, so each starts from random state, and then
// in operation on that block: a sample in flight at every stage from its
// strobe to its output, a set swapped in at that strobe, the saturation flag
// and count set. After each reset no RTL assertion may fire, the outputs are
// zero (the reset state of the specification), and the traffic that follows
// (a strobe in the first cycle after the release, a new set, random samples)
// matches the model cycle by cycle. The blocks stay alive to the end of the
// run, so their coverage is written with the rest.
void case_short_resets(VerilatedContext* ctx, kudu_unit::Checker& checker, uint64_t seed,
                       std::vector<std::unique_ptr<Harness>>& blocks) {
  using Shape = kudu_unit::ShortReset;
  const Shape shapes[] = {Shape::kBeforeEdge, Shape::kWithEdge, Shape::kOneEdge, Shape::kNoEdge};
  constexpr int kShapes = 4;
  // Verilator adds models only at time zero: all blocks first.
  for (int index = 0; index < kShapes; ++index) {
    blocks.push_back(std::make_unique<Harness>(ctx, checker, seed + 1000 + static_cast<uint64_t>(index)));
  }
  for (int index = 0; index < kShapes; ++index) {
    const Shape shape = shapes[index];
    Harness& block = *blocks[index];
    const std::string shape_name = kudu_unit::shape_name(shape);
    // The traffic after a reset, against the model; then no assertion may have
    // fired since the reset began.
    auto resume_and_check = [&](uint64_t errors_before, const std::string& where) {
      block.random_sample(block.random_gap());
      block.boundary_now(block.random_set(0xFF));
      for (int count = 0; count < 6; ++count) block.random_sample(block.random_gap());
      block.idle(kudu_vsum::kLatency + 2);
      const uint64_t fired = ctx->errorCount() - errors_before;
      checker.expect(fired == 0, "%llu RTL assertion failures after a %s %s (messages above)",
                     static_cast<unsigned long long>(fired), shape_name.c_str(), where.c_str());
    };

    const uint64_t shape_errors_before = ctx->errorCount();
    checker.set_context("power-up, " + shape_name);
    uint64_t errors_before = ctx->errorCount();
    block.short_reset(shape);
    resume_and_check(errors_before, "at power-up");

    Set big = block.random_set(0xFF);
    for (int c = 0; c < kNumCh; ++c) big.coef[c] = {kCoefMax, kCoefMax};
    int64_t full[kNumCh];
    for (int c = 0; c < kNumCh; ++c) full[c] = kMax;
    for (int offset = 0; offset <= kudu_vsum::kLatency; ++offset) {
      const std::string where = std::to_string(offset) + " cycles after a strobe";
      checker.set_context(shape_name + ", " + where);
      block.boundary_now(big);
      block.sample(full, kudu_vsum::kMinStrobeGap);  // saturates: flag and count set
      block.random_sample(block.random_gap());
      block.shadow() = block.random_set(0xFF);
      Harness::In in;
      in.strobe = true;
      in.boundary = true;  // the new set applies to this strobe
      for (int c = 0; c < kNumCh; ++c) in.x[c] = block.uniform(kMin, kMax);
      block.cycle(in);
      block.idle(offset);
      errors_before = ctx->errorCount();
      block.short_reset(shape);
      resume_and_check(errors_before, where);
    }
    std::printf("short resets, %s: %d resets, %llu RTL assertion failures\n", shape_name.c_str(),
                kudu_vsum::kLatency + 2, static_cast<unsigned long long>(ctx->errorCount() - shape_errors_before));
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);  // an RTL assertion fails the run but does not stop it
  kudu_cov::arm(ctx.get());
  kudu_unit::Checker checker("unit_vsum");
  checker.set_kind_cap(4);
  const uint64_t seed = kudu_unit::plusarg_u64(ctx.get(), "seed", 41);
  Harness bench(ctx.get(), checker, seed);

  // First: it needs the blocks' power-up state.
  std::vector<std::unique_ptr<Harness>> short_reset_blocks;
  case_short_resets(ctx.get(), checker, seed, short_reset_blocks);

  // Out of reset from random initial state.
  bench.reset(4);
  bench.idle(5);

  // 1. Random coefficients, offsets and inputs, all channels on.
  checker.set_context("random");
  bench.boundary_now(bench.random_set(0xFF));
  bench.idle(3);
  for (int count = 0; count < 400; ++count) bench.random_sample(bench.random_gap());
  // Realistic calibration range: small coefficients, no saturation expected.
  bench.boundary_now(bench.calibration_set(0xFF));
  for (int count = 0; count < 200; ++count) bench.random_sample(bench.random_gap());

  // 2. Channel enables: each channel alone, none, and random masks.
  checker.set_context("enables");
  for (int c = 0; c <= kNumCh; ++c) {
    const uint32_t mask = (c == kNumCh) ? 0u : (1u << c);
    bench.boundary_now(bench.random_set(mask));
    for (int count = 0; count < 12; ++count) bench.random_sample(bench.random_gap());
  }
  for (int round = 0; round < 20; ++round) {
    bench.boundary_now(bench.random_set(static_cast<uint32_t>(bench.uniform(0, 255))));
    for (int count = 0; count < 10; ++count) bench.random_sample(bench.random_gap());
  }

  // 3. Mid-stream swaps: the shadow set is noise except in the boundary cycle;
  // boundaries in the strobe cycle, one cycle after it, and in the gap.
  checker.set_context("swap");
  for (int round = 0; round < 150; ++round) {
    bench.shadow() = bench.random_set(static_cast<uint32_t>(bench.uniform(0, 255)));
    const int kind = round % 3;
    const int gap = bench.random_gap();
    const int at = kind == 0 ? 0 : (kind == 1 ? 1 : static_cast<int>(bench.uniform(2, gap - 1)));
    bench.random_sample(gap, at);
    bench.random_sample(bench.random_gap());
  }

  // 4. Saturation corners.
  checker.set_context("saturation");
  {
    int64_t x[kNumCh];
    // Full scale, both signs, with the largest coefficients: I, Q or both clip.
    Set big = bench.random_set(0xFF);
    for (int c = 0; c < kNumCh; ++c) big.coef[c] = {kCoefMax, kCoefMax};
    bench.boundary_now(big);
    for (int count = 0; count < 8; ++count) {
      for (int c = 0; c < kNumCh; ++c) x[c] = kMax;
      bench.sample(x, 16);
    }
    for (int count = 0; count < 8; ++count) {
      for (int c = 0; c < kNumCh; ++c) x[c] = kMin;  // negation of -2^17 saturates in the detector
      bench.sample(x, 16);
    }
    // I only (K = a - i a) and Q only (K = a + i a) with equal detected I and Q.
    Set i_only{};
    i_only.ch_en = 0x01;
    i_only.coef[0] = {kCoefMax, -kCoefMax};
    Set q_only{};
    q_only.ch_en = 0x01;
    q_only.coef[0] = {kCoefMax, kCoefMax};
    for (const Set& set : {i_only, q_only}) {
      bench.boundary_now(set);
      for (int count = 0; count < 8; ++count) {
        for (int c = 0; c < kNumCh; ++c) x[c] = (count & 1) ? kMax : kMin;
        bench.sample(x, 16);
      }
    }
    // Exactly at full scale: one channel with K = 1, offset B; x + B = 2^17 - 1
    // fits, 2^17 clips; and -2^17 fits, -2^17 - 1 clips. Phase 0 and 2 take
    // I = +-x_n, so constant inputs give both signs.
    for (int64_t edge : {int64_t{0}, int64_t{1}}) {
      Set unit{};
      unit.ch_en = 0x04;
      unit.coef[2] = {kOne, 0};
      unit.offset_re = 1 << 16;
      unit.offset_im = -(1 << 16);
      bench.boundary_now(unit);
      for (int count = 0; count < 8; ++count) {
        for (int c = 0; c < kNumCh; ++c) x[c] = (1 << 16) - 1 + edge;
        bench.sample(x, 16);
      }
    }
    // Rounding half up on K = 0.5: odd inputs land on a half.
    Set half{};
    half.ch_en = 0x80;
    half.coef[7] = {kOne / 2, -kOne / 2};
    bench.boundary_now(half);
    for (int count = 0; count < 16; ++count) {
      for (int c = 0; c < kNumCh; ++c) x[c] = 2 * bench.uniform(-1000, 1000) + 1;
      bench.sample(x, 16);
    }
    // Sticky flag and counter: clear in a sample's cycle 11 (the sample still
    // counts) and in its cycle 12 (it does not), then run the counter to its stop.
    bench.boundary_now(big);
    for (int c = 0; c < kNumCh; ++c) x[c] = kMax;
    bench.sample(x, 16, -1, kudu_vsum::kLatency - 1);
    bench.sample(x, 16, -1, kudu_vsum::kLatency);
    bench.sample(x, 16, -1, 3);
    const long before = bench.samples();
    for (long count = 0; count < 65540; ++count) bench.sample(x, 16);
    checker.expect(bench.dut()->sat_count_o == 65535 && bench.model().sat_count() == 65535 &&
                       bench.samples() - before >= 65535,
                   "saturation counter stops at 65535: %u", bench.dut()->sat_count_o);
    bench.sample(x, 16, -1, 7);
  }

  // 5. Reset in operation with samples in flight, then the phase restarts at 0.
  checker.set_context("reset");
  bench.boundary_now(bench.random_set(0xFF));
  for (int count = 0; count < 5; ++count) bench.random_sample(bench.random_gap());
  {
    Harness::In in;
    in.strobe = true;
    for (int c = 0; c < kNumCh; ++c) in.x[c] = bench.uniform(kMin, kMax);
    bench.cycle(in);
    bench.idle(5);
  }
  bench.reset(3);
  bench.idle(20);
  bench.boundary_now(bench.random_set(0xFF));
  for (int count = 0; count < 40; ++count) bench.random_sample(bench.random_gap());
  bench.idle(30);

  const long clean_errors = static_cast<long>(ctx->errorCount());
  checker.expect(clean_errors == 0, "%ld RTL assertion failures in the clean sections", clean_errors);

  // 6. Bad input: strobes 5 cycles apart are an input error the block flags
  // with an assertion; outputs are not checked until a reset.
  checker.set_context("close strobes");
  bench.set_checking(false);
  bench.set_close_ok(true);
  for (int count = 0; count < 4; ++count) bench.random_sample(5);
  bench.idle(20);
  const long bad_errors = static_cast<long>(ctx->errorCount()) - clean_errors;
  checker.expect(bad_errors > 0, "close strobes flagged by an RTL assertion (%ld failures)", bad_errors);
  bench.set_close_ok(false);
  bench.reset(3);
  bench.set_checking(true);
  bench.boundary_now(bench.random_set(0xFF));
  for (int count = 0; count < 20; ++count) bench.random_sample(bench.random_gap());
  bench.idle(20);
  checker.set_context("");

  // Coverage of the corners the run meant to reach.
  checker.expect(bench.sat_i_only_ > 0 && bench.sat_q_only_ > 0 && bench.sat_both_ > 0,
                 "saturation corners: I only %ld, Q only %ld, both %ld", bench.sat_i_only_, bench.sat_q_only_,
                 bench.sat_both_);
  checker.expect(bench.neg_full_ > 0 && bench.pos_full_ > 0, "full scale both signs: %ld, %ld", bench.neg_full_,
                 bench.pos_full_);
  checker.expect(bench.latency_max() >= 0 && bench.latency_max() == bench.latency_min(),
                 "fixed latency: %ld to %ld", bench.latency_min(), bench.latency_max());
  checker.expect(bench.latency_max() == kudu_vsum::kLatency && bench.latency_max() <= kLatencyLimit,
                 "strobe to output %ld cycles (specified %d, limit %d)", bench.latency_max(), kudu_vsum::kLatency,
                 kLatencyLimit);
  std::printf("MEASURED strobe_to_if_cycles=%ld\n", bench.latency_max());
  std::printf("MEASURED vsum_samples_checked=%ld\n", bench.samples());
  char summary[160];
  std::snprintf(summary, sizeof summary, "%ld samples, latency %ld cycles, sat corners I %ld Q %ld both %ld",
                bench.samples(), bench.latency_max(), bench.sat_i_only_, bench.sat_q_only_, bench.sat_both_);
  return checker.finish(summary);
}
