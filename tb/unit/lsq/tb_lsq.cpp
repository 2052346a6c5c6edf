// Unit test of kudu_lsq against the bit-true model kudu_lsq::Model, cycle by
// cycle (done_o, record_o, active_o): random pulse streams at every range and
// lag, full-scale full-length ranges, over 4,095 rows, windows, aborts, index
// gaps, overruns, a swap with a sample in the boundary cycle, disabled pulses,
// short resets from random state and in operation, reset in operation; every
// output at its reset value at every moment of every reset, with every input
// random while rst_ni is low.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <string>
#include <vector>

#include "Vkudu_lsq.h"
#include "kudu_lsq_model.h"
#include "unit_bench.h"
#include "verilated.h"

#ifndef LSQ_ORDER
#define LSQ_ORDER 2
#endif

namespace {

using kudu_lsq::Cfg;
using kudu_lsq::Record;
using kudu_lsq::Sample;

constexpr int kOrder = LSQ_ORDER;
constexpr int64_t kMax = (int64_t{1} << 17) - 1;
constexpr int64_t kMin = -(int64_t{1} << 17);
constexpr long kWatchdogCycles = 12000000;
// The reset-value checks each short-reset shape makes, by moment: at the fall,
// after each edge in reset, after the release.
const std::map<kudu_unit::ShortReset, size_t> kMomentsPerShape = {{kudu_unit::ShortReset::kBeforeEdge, 3},
                                                                  {kudu_unit::ShortReset::kWithEdge, 2},
                                                                  {kudu_unit::ShortReset::kOneEdge, 3},
                                                                  {kudu_unit::ShortReset::kNoEdge, 2}};

// What the stimulus does in one cycle.
struct Event {
  bool has_sample = false;
  Sample sample;
  bool boundary = false;
  bool busy_set = false;  // busy_i changes to busy_level in this cycle
  bool busy_level = false;
  bool reset = false;     // rst_ni low across this cycle's edge (the kOneEdge shape)
  // A short reset at this cycle's edge, or before it (kNoEdge).
  std::optional<kudu_unit::ShortReset> short_reset;
  bool shadow_set = false;
  Cfg shadow;             // cfg_i from this cycle on (until the next shadow_set)
};

std::string rec_text(const Record& rec) {
  char text[256];
  std::snprintf(text, sizeof text,
                "rows %d first %d flags ab%d rl%d se%d ov%d bc%d echo %d/%d/%d zz_p0 %lld zv_s %lld zz_u %lld",
                rec.rows, rec.first_index, rec.aborted, rec.row_limit, rec.seq_err, rec.overrun, rec.base_clip,
                rec.range_sel, rec.u_lag, rec.base_shift, static_cast<long long>(rec.zz_p[0]),
                static_cast<long long>(rec.zv_s), static_cast<long long>(rec.zz_u));
  return text;
}

std::string i128(__int128 value) {
  if (value == 0) return "0";
  const bool neg = value < 0;
  unsigned __int128 mag = neg ? static_cast<unsigned __int128>(-value) : static_cast<unsigned __int128>(value);
  std::string text;
  while (mag > 0) {
    text.insert(text.begin(), static_cast<char>('0' + static_cast<int>(mag % 10)));
    mag /= 10;
  }
  return neg ? "-" + text : text;
}

// The sums that differ, named, with both values.
std::string rec_diff(const Record& got, const Record& want) {
  std::string text;
  auto one = [&](const std::string& name, __int128 a, __int128 b) {
    if (a != b) text += " " + name + " rtl " + i128(a) + " model " + i128(b) + ";";
  };
  for (int j = 0; j <= kudu_lsq::kMaxOrder; ++j) {
    one("zz_p[" + std::to_string(j) + "]", got.zz_p[j], want.zz_p[j]);
    one("zz_q[" + std::to_string(j) + "]", got.zz_q[j], want.zz_q[j]);
    one("zz_r[" + std::to_string(j) + "]", got.zz_r[j], want.zz_r[j]);
    one("zv_x[" + std::to_string(j) + "]", got.zv_x[j], want.zv_x[j]);
  }
  for (int m = 0; m < kudu_lsq::kNumPairs; ++m) one("zz_pp[" + std::to_string(m) + "]", got.zz_pp[m], want.zz_pp[m]);
  one("zz_u", got.zz_u, want.zz_u);
  one("zv_s", got.zv_s, want.zv_s);
  one("zv_g", got.zv_g, want.zv_g);
  one("zv_h", got.zv_h, want.zv_h);
  return text;
}

class Harness {
 public:
  Harness(VerilatedContext* ctx, kudu_unit::Checker& checker, uint64_t seed)
      : dut_(new Vkudu_lsq(ctx)),
        checker_(checker),
        watchdog_(checker, kWatchdogCycles),
        rng_(seed),
        reset_noise_(seed ^ 0x5eed5eedULL),
        model_(kOrder) {
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    dut_->boundary_i = 0;
    dut_->busy_i = 0;
    dut_->mon_valid_i = 0;
    dut_->eval();
  }
  ~Harness() { dut_->final(); }

  int64_t uniform(int64_t lo, int64_t hi) { return std::uniform_int_distribution<int64_t>(lo, hi)(rng_); }
  bool chance(double prob) { return std::bernoulli_distribution(prob)(rng_); }

  // --- stimulus building ----------------------------------------------------
  Event& at(long cycle) { return plan_[cycle]; }
  long cursor = 20;  // next free cycle of the plan

  Cfg random_cfg() {
    Cfg cfg;
    cfg.enable = chance(0.92);
    cfg.range_sel = static_cast<int>(uniform(0, 3));
    cfg.u_lag = static_cast<int>(uniform(0, 1));
    cfg.base_shift = static_cast<int>(uniform(0, 15));
    cfg.win_start = static_cast<uint32_t>(uniform(0, 40));
    cfg.win_len = static_cast<uint32_t>(chance(0.1) ? 0 : uniform(1, 40));
    return cfg;
  }

  // A boundary (busy_i rising, shadow set there) at the cursor.
  void boundary(const Cfg& cfg, bool busy_rise = true) {
    Event& event = at(cursor);
    event.boundary = true;
    event.shadow_set = true;
    event.shadow = cfg;
    if (busy_rise) {
      event.busy_set = true;
      event.busy_level = true;
    }
  }

  // Samples of one pulse from the cursor on: phases by the given lengths, then
  // busy_i falls. Random values unless full scale is asked for.
  struct PulseShape {
    int fill = 10, flat = 10, decay = 10;
    int spacing_lo = 128, spacing_hi = 200;
    bool full_neg = false;      // every component -2^17
    bool full_random = false;   // components at +-full scale
    bool decay_u_zero = true;   // kudu_llrf drives zero in decay
    int first_index = 0;
    double gap_prob = 0.0;      // an index skipped
    double overrun_prob = 0.0;  // a sample inside the datapath's busy time
    double mid_first_prob = 0.0;
    bool last_mark = true;
    int busy_tail = 40;         // cycles from the last sample to busy_i's fall; < 0: no fall
  };

  void pulse(const PulseShape& shape) {
    cursor += uniform(130, 300);
    const int n_all = shape.fill + shape.flat + shape.decay;
    int index = shape.first_index;
    long last_cycle = cursor;
    for (int k = 0; k < n_all; ++k) {
      Sample s;
      s.valid = true;
      s.phase = k < shape.fill ? 1 : (k < shape.fill + shape.flat ? 2 : 3);
      s.index = index & 0xFFFF;
      s.first = k == 0;
      s.last = shape.last_mark && k == n_all - 1;
      if (k > 0 && chance(shape.mid_first_prob)) s.first = true;
      if (shape.full_neg) {
        s.v_re = s.v_im = s.u_re = s.u_im = kMin;
      } else if (shape.full_random) {
        s.v_re = chance(0.5) ? kMin : kMax;
        s.v_im = chance(0.5) ? kMin : kMax;
        s.u_re = chance(0.5) ? kMin : kMax;
        s.u_im = chance(0.5) ? kMin : kMax;
      } else {
        s.v_re = uniform(kMin, kMax);
        s.v_im = uniform(kMin, kMax);
        s.u_re = uniform(kMin, kMax);
        s.u_im = uniform(kMin, kMax);
      }
      if (s.phase == 3 && shape.decay_u_zero && !shape.full_neg && !shape.full_random) s.u_re = s.u_im = 0;
      Event& event = at(cursor);
      event.has_sample = true;
      event.sample = s;
      last_cycle = cursor;
      last_sample_cycle = cursor;
      index += (chance(shape.gap_prob) ? 2 : 1);
      if (chance(shape.overrun_prob)) {
        cursor += uniform(1, kudu_lsq::kRowBusy + 2);
      } else {
        cursor += uniform(shape.spacing_lo, shape.spacing_hi);
      }
    }
    if (shape.busy_tail >= 0) {
      Event& fall = at(last_cycle + shape.busy_tail);
      fall.busy_set = true;
      fall.busy_level = false;
      cursor = std::max(cursor, last_cycle + shape.busy_tail + 1);
    }
  }

  // --- running --------------------------------------------------------------
  void run_plan() {
    const long end = plan_.empty() ? cursor : std::max(cursor, plan_.rbegin()->first) + 400;
    last_sample_cycle = -1;
    for (long cyc = 0; cyc < end; ++cyc) {
      auto found = plan_.find(cyc);
      step(found == plan_.end() ? nullptr : &found->second);
    }
    plan_.clear();
    cursor = 20;
  }

  long last_sample_cycle = -1;  // plan cycle of the latest sample placed by pulse()
  long dones = 0, aborted = 0, row_limits = 0, seq_errs = 0, overruns = 0, clips = 0, full_rows = 0;
  long rows_total = 0;
  int ranges_seen = 0;  // bit per range_sel echoed in a record with rows

  // Reset-value checks by moment: how many were made and how many found an
  // output away from its reset value.
  struct ResetTally {
    long checks = 0;
    long wrong = 0;
  };
  std::map<std::string, ResetTally> reset_tally;
  void print_reset_tally(const char* label) const {
    for (const auto& [when, tally] : reset_tally) {
      std::printf("reset values, %s, %s: %ld checked, %ld wrong\n", label, when.c_str(), tally.checks, tally.wrong);
    }
  }

 private:
  void step(const Event* event) {
    watchdog_.tick();
    std::optional<kudu_unit::ShortReset> shape = event ? event->short_reset : std::nullopt;
    if (event && event->reset) shape = kudu_unit::ShortReset::kOneEdge;
    if (shape == kudu_unit::ShortReset::kNoEdge) {
      // Between the last edge and this cycle's: the pulse meets no edge.
      short_reset(*shape);
      model_.reset();
      busy_ = false;
    }
    if (event && event->shadow_set) shadow_ = event->shadow;
    if (event && event->busy_set) busy_ = event->busy_level;
    kudu_lsq::CycleIn in;
    in.shadow = shadow_;
    in.boundary = event && event->boundary;
    in.busy = busy_;
    if (event && event->has_sample) in.mon = event->sample;

    // cfg_i matters only in a boundary cycle: noise elsewhere.
    const uint64_t cfg_bits = in.boundary ? kudu_lsq::pack_cfg(shadow_) : (rng_() & ((uint64_t{1} << 40) - 1));
    dut_->cfg_i = cfg_bits;
    dut_->boundary_i = in.boundary;
    dut_->busy_i = in.busy;
    dut_->mon_valid_i = in.mon.valid;
    // The monitor fields hold noise between valids.
    const Sample& s = in.mon;
    dut_->mon_u_i_i = static_cast<uint32_t>(s.valid ? s.u_re : uniform(kMin, kMax)) & 0x3FFFFu;
    dut_->mon_u_q_i = static_cast<uint32_t>(s.valid ? s.u_im : uniform(kMin, kMax)) & 0x3FFFFu;
    dut_->mon_v_i_i = static_cast<uint32_t>(s.valid ? s.v_re : uniform(kMin, kMax)) & 0x3FFFFu;
    dut_->mon_v_q_i = static_cast<uint32_t>(s.valid ? s.v_im : uniform(kMin, kMax)) & 0x3FFFFu;
    dut_->mon_index_i = static_cast<uint32_t>(s.valid ? s.index : uniform(0, 0xFFFF));
    dut_->mon_phase_i = static_cast<uint32_t>(s.valid ? s.phase : uniform(0, 3));
    dut_->mon_first_i = s.valid ? s.first : chance(0.5);
    dut_->mon_last_i = s.valid ? s.last : chance(0.5);

    if (shape && *shape != kudu_unit::ShortReset::kNoEdge) {
      // At this cycle's edge, in place of its clock period: this cycle's
      // inputs are evaluated first, then the reset shape runs. The next
      // cycle drives every input again before its edge.
      dut_->eval();
      short_reset(*shape);
      model_.reset();
      busy_ = false;
      return;
    }

    const kudu_lsq::CycleOut want = model_.cycle(in);
    dut_->eval();
    compare(want);
    kudu_unit::clock_cycle(dut_.get());
  }

  // A reset of one of the shapes of kudu_unit::short_reset, inside a cycle of
  // the plan: step() has ticked the watchdog for it already. Every output must
  // hold its reset value at every check of the shape: when rst_ni falls, after
  // each edge while it is low, and after the release. The reset is
  // asynchronous and every output comes from a flop reset to zero, so no input
  // is taken while rst_ni is low (specification 3 and 4.1): every input,
  // strobes and levels included, takes new random values at the fall and after
  // each check in reset, and the outputs and the run after the release must
  // show none of them.
  void short_reset(kudu_unit::ShortReset shape) {
    using kudu_unit::ResetCheck;
    drive_reset_noise();
    kudu_unit::short_reset(
        dut_.get(), shape, []() {},
        [&](ResetCheck check, const char* when) {
          if (check == ResetCheck::kBeforeEdgeInReset) when = "after the edge rst_ni fell at";
          if (check == ResetCheck::kNoEdgeFall) when = "at once in a reset pulse between edges";
          if (check == ResetCheck::kReleased && shape == kudu_unit::ShortReset::kNoEdge) {
            when = "after a reset pulse between edges";
          }
          check_reset_outputs(when);
          if (check != ResetCheck::kReleased) drive_reset_noise();
        });
  }

  // Every input at random, as the pins may be while rst_ni is low.
  void drive_reset_noise() {
    auto bits = [&](int width) { return reset_noise_() & ((uint64_t{1} << width) - 1); };
    dut_->cfg_i = bits(40);
    dut_->boundary_i = static_cast<uint8_t>(bits(1));
    dut_->busy_i = static_cast<uint8_t>(bits(1));
    dut_->mon_valid_i = static_cast<uint8_t>(bits(1));
    dut_->mon_u_i_i = static_cast<uint32_t>(bits(18));
    dut_->mon_u_q_i = static_cast<uint32_t>(bits(18));
    dut_->mon_v_i_i = static_cast<uint32_t>(bits(18));
    dut_->mon_v_q_i = static_cast<uint32_t>(bits(18));
    dut_->mon_index_i = static_cast<uint32_t>(bits(16));
    dut_->mon_phase_i = static_cast<uint8_t>(bits(2));
    dut_->mon_first_i = static_cast<uint8_t>(bits(1));
    dut_->mon_last_i = static_cast<uint8_t>(bits(1));
  }

  // The reset values of specification 3 and 4.1: done_o low, record_o and
  // active_o all zero.
  void check_reset_outputs(const char* when) {
    bool record_zero = true;
    for (int word = 0; word < kudu_lsq::kRecordWords; ++word) record_zero = record_zero && dut_->record_o[word] == 0;
    const bool done_zero = dut_->done_o == 0;
    const bool active_zero = dut_->active_o == 0;
    checker_.expect(done_zero, "done_o high, not its reset value, %s", when);
    checker_.expect(active_zero, "active_o 0x%010llx, not its reset value 0, %s",
                    static_cast<unsigned long long>(dut_->active_o), when);
    checker_.expect(record_zero, "record_o not all zero, its reset value, %s", when);
    ResetTally& tally = reset_tally[when];
    ++tally.checks;
    if (!(done_zero && active_zero && record_zero)) ++tally.wrong;
  }

  void compare(const kudu_lsq::CycleOut& want) {
    uint32_t words[kudu_lsq::kRecordWords];
    for (int word = 0; word < kudu_lsq::kRecordWords; ++word) words[word] = dut_->record_o[word];
    const Record got = kudu_lsq::unpack_record(words);
    uint32_t want_words[kudu_lsq::kRecordWords];
    kudu_lsq::pack_record(want.record, want_words);
    bool same_bits = true;
    for (int word = 0; word < kudu_lsq::kRecordWords; ++word) same_bits = same_bits && words[word] == want_words[word];
    checker_.expect((dut_->done_o != 0) == want.done, "done_o %d, model %d", dut_->done_o, want.done ? 1 : 0);
    if (!checker_.expect(same_bits, "record_o differs from the model")) {
      if (checker_.last_printed()) {
        std::printf("  rtl   %s\n  model %s\n  sums:%s\n", rec_text(got).c_str(), rec_text(want.record).c_str(),
                    rec_diff(got, want.record).c_str());
      }
    }
    const Cfg active = kudu_lsq::unpack_cfg(dut_->active_o);
    checker_.expect(active == want.active, "active_o differs from the model");
    if (want.done) {
      ++dones;
      const Record& rec = want.record;
      aborted += rec.aborted;
      row_limits += rec.row_limit;
      seq_errs += rec.seq_err;
      overruns += rec.overrun;
      clips += rec.base_clip;
      full_rows += rec.rows == kudu_lsq::kMaxRows;
      rows_total += rec.rows;
      if (rec.rows > 0) ranges_seen |= 1 << rec.range_sel;
    }
  }

  std::unique_ptr<Vkudu_lsq> dut_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
  std::mt19937_64 rng_;
  std::mt19937_64 reset_noise_;  // the inputs in reset, apart from the plan's stream
  kudu_lsq::Model model_;
  std::map<long, Event> plan_;
  Cfg shadow_;
  bool busy_ = false;
};

// Short resets, first in the run, from the random power-up state
// (+verilator+rand+reset+2). Each shape runs at power-up on a block of its
// own, so each starts from random state, and then in operation on that block,
// at offsets from a pulse's latest sample that span its row in the datapath:
// a record being formed (the pulse open, no last mark), and a close waiting for
// its row, up to and past its done cycle (the last sample marked last). In
// each reset every output holds its reset value at every check of the shape,
// the one-edge shape's after its edge with rst_ni still low included, while
// every input is random; after it no RTL assertion may fire, and the next
// pulse, with its boundary in the first cycle after the release, matches the
// model cycle by cycle to its done. The blocks stay alive to the end of the
// run, so their coverage is written with the rest.
void case_short_resets(VerilatedContext* ctx, kudu_unit::Checker& checker,
                       std::vector<std::unique_ptr<Harness>>& blocks) {
  using kudu_unit::ShortReset;
  struct Shape {
    const char* name;
    ShortReset shape;
  };
  const Shape shapes[] = {{kudu_unit::shape_name(ShortReset::kBeforeEdge), ShortReset::kBeforeEdge},
                          {kudu_unit::shape_name(ShortReset::kWithEdge), ShortReset::kWithEdge},
                          {kudu_unit::shape_name(ShortReset::kOneEdge), ShortReset::kOneEdge},
                          {kudu_unit::shape_name(ShortReset::kNoEdge), ShortReset::kNoEdge}};
  // Offsets from the latest sample: the row's issue, multiply and accumulate
  // stages, its end at RowBusy, and the done of a close at max(c + 3, r +
  // RowBusy + 3) with c = r.
  const long row_end = kudu_lsq::kRowBusy;
  const long done_at = kudu_lsq::kRowBusy + kudu_lsq::kCloseToDone;
  const long offsets[] = {0, 1, 2, 3, 4, 5, 6, 8, 10, 13, 20, 40, 70, row_end - 1, row_end, row_end + 1,
                          done_at - 1, done_at, done_at + 1};
  int index = 0;
  for (const Shape& shape : shapes) {
    Harness& block = *blocks[index++];
    const uint64_t shape_errors_before = ctx->errorCount();
    int resets = 0;
    auto place_reset = [&](long cycle) {
      block.at(cycle).short_reset = shape.shape;
      ++resets;
    };
    // The pulse after a reset: its boundary in the first cycle after the
    // release, a random enabled set, and a close by its last mark.
    auto plan_next_pulse = [&](long reset_cycle) {
      block.cursor = reset_cycle + 1;
      Cfg cfg = block.random_cfg();
      cfg.enable = true;
      block.boundary(cfg);
      Harness::PulseShape next;
      next.fill = 4;
      next.flat = 4;
      next.decay = 4;
      block.pulse(next);
    };
    auto run_and_check = [&](uint64_t errors_before, long dones_before, const std::string& where) {
      block.run_plan();
      checker.expect(block.dones > dones_before, "no record after the %s %s", shape.name, where.c_str());
      const uint64_t fired = ctx->errorCount() - errors_before;
      checker.expect(fired == 0, "%llu RTL assertion failures after a %s %s (messages above)",
                     static_cast<unsigned long long>(fired), shape.name, where.c_str());
    };

    checker.set_context(std::string("power-up, ") + shape.name);
    uint64_t errors_before = ctx->errorCount();
    long dones_before = block.dones;
    place_reset(0);
    plan_next_pulse(0);
    run_and_check(errors_before, dones_before, "at power-up");

    for (int closing = 0; closing < 2; ++closing) {
      for (long offset : offsets) {
        const std::string where = std::to_string(offset) + " cycles after a sample of " +
                                  (closing ? "a pulse closed by its last mark" : "an open pulse");
        checker.set_context(std::string(shape.name) + ", " + where);
        errors_before = ctx->errorCount();
        dones_before = block.dones;
        Cfg cfg = block.random_cfg();
        cfg.enable = true;
        cfg.range_sel = kudu_lsq::kRangeWindow;
        cfg.win_start = 0;
        cfg.win_len = 100;
        block.boundary(cfg);
        Harness::PulseShape pulse;
        pulse.fill = 3;
        pulse.flat = 3;
        pulse.decay = 3;
        pulse.last_mark = closing != 0;
        pulse.busy_tail = -1;
        block.pulse(pulse);
        const long reset_cycle = block.last_sample_cycle + offset;
        place_reset(reset_cycle);
        plan_next_pulse(reset_cycle);
        run_and_check(errors_before, dones_before, where);
      }
    }
    std::printf("short resets, %s: %d resets, %llu RTL assertion failures\n", shape.name, resets,
                static_cast<unsigned long long>(ctx->errorCount() - shape_errors_before));
    block.print_reset_tally(shape.name);
    checker.set_context(shape.name);
    checker.expect(block.reset_tally.size() == kMomentsPerShape.at(shape.shape),
                   "%zu moments of the shape checked", block.reset_tally.size());
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  kudu_cov::arm(ctx.get());
  const uint64_t seed = kudu_unit::plusarg_u64(ctx.get(), "seed", 81);
  kudu_unit::Checker checker("unit_lsq" + std::string(kOrder == 2 ? "" : "_l" + std::to_string(kOrder)));
  checker.set_kind_cap(4);
  Harness h(ctx.get(), checker, seed);
  // The short-reset blocks, one per shape: Verilator adds models only at time zero.
  std::vector<std::unique_ptr<Harness>> short_reset_blocks;
  for (uint64_t index = 0; index < 4; ++index) {
    short_reset_blocks.push_back(std::make_unique<Harness>(ctx.get(), checker, seed + 1000 + index));
  }
  // First: it needs the blocks' power-up state.
  case_short_resets(ctx.get(), checker, short_reset_blocks);

  // Start from reset with random initial state (+verilator+rand+reset+2).
  h.at(0).reset = true;
  h.at(1).reset = true;

  // 1. Random pulses, every range selection and lag, kudu_llrf-like phases.
  checker.set_context("random");
  for (int pulse = 0; pulse < 60; ++pulse) {
    Cfg cfg = h.random_cfg();
    if (pulse < 16) cfg.range_sel = pulse % 4, cfg.u_lag = (pulse / 4) % 2, cfg.enable = true;
    h.boundary(cfg);
    Harness::PulseShape shape;
    shape.fill = static_cast<int>(h.uniform(0, 25));
    shape.flat = static_cast<int>(h.uniform(0, 25));
    shape.decay = static_cast<int>(h.uniform(0, 25));
    if (shape.fill + shape.flat + shape.decay == 0) shape.decay = 1;
    shape.first_index = h.chance(0.1) ? static_cast<int>(h.uniform(65500, 65535)) : 0;
    shape.busy_tail = static_cast<int>(h.uniform(5, 200));
    h.pulse(shape);
  }
  h.run_plan();

  // 2. Full length at full scale: 4,096 samples, 4,095 rows, s = 12, every
  // component -2^17; then +-full scale at random; both lags, decay and window.
  checker.set_context("full scale");
  for (int variant = 0; variant < 4; ++variant) {
    Cfg cfg;
    cfg.enable = true;
    cfg.range_sel = variant < 2 ? kudu_lsq::kRangeDecay : kudu_lsq::kRangeWindow;
    cfg.u_lag = variant % 2;
    cfg.base_shift = 12 + variant % 4;  // 12 .. 15: above 12 acts as 12
    cfg.win_start = 0;
    cfg.win_len = 0xFFFF;
    h.boundary(cfg);
    Harness::PulseShape shape;
    shape.fill = 0;
    shape.flat = 0;
    shape.decay = 4096;
    shape.spacing_lo = shape.spacing_hi = 128;
    shape.full_neg = variant % 2 == 0;
    shape.full_random = variant % 2 == 1;
    shape.decay_u_zero = false;
    h.pulse(shape);
  }
  // More rows than 4,095: row_limit.
  {
    Cfg cfg;
    cfg.enable = true;
    cfg.range_sel = kudu_lsq::kRangeDecay;
    cfg.u_lag = 0;
    cfg.base_shift = 12;
    h.boundary(cfg);
    Harness::PulseShape shape;
    shape.fill = 0;
    shape.flat = 0;
    shape.decay = 4100;
    shape.spacing_lo = shape.spacing_hi = 128;
    shape.full_random = true;
    h.pulse(shape);
  }
  h.run_plan();

  // 3. Windows at the pulse's ends, empty, and past the pulse; base clipping.
  checker.set_context("windows");
  const uint32_t starts[] = {0, 0, 29, 25, 40, 3};
  const uint32_t lens[] = {1, 30, 1, 10, 5, 0};
  for (int w = 0; w < 6; ++w) {
    Cfg cfg;
    cfg.enable = true;
    cfg.range_sel = kudu_lsq::kRangeWindow;
    cfg.u_lag = w % 2;
    cfg.base_shift = w == 3 ? 2 : 5;  // span 4 rows: n clips
    cfg.win_start = starts[w];
    cfg.win_len = lens[w];
    h.boundary(cfg);
    Harness::PulseShape shape;
    shape.fill = 10;
    shape.flat = 10;
    shape.decay = 10;
    h.pulse(shape);
  }
  h.run_plan();

  // 4. Aborts, gaps, overruns, a mid-pulse first mark, no last mark.
  checker.set_context("bad input");
  for (int pulse = 0; pulse < 40; ++pulse) {
    Cfg cfg = h.random_cfg();
    cfg.enable = true;
    h.boundary(cfg);
    Harness::PulseShape shape;
    shape.fill = static_cast<int>(h.uniform(1, 15));
    shape.flat = static_cast<int>(h.uniform(1, 15));
    shape.decay = static_cast<int>(h.uniform(1, 15));
    shape.gap_prob = 0.08;
    shape.overrun_prob = 0.05;
    shape.mid_first_prob = 0.04;
    const int kind = pulse % 4;
    if (kind == 0) {
      shape.last_mark = false;  // aborted: busy_i falls
    } else if (kind == 1) {
      shape.last_mark = false;  // aborted at the next boundary, busy_i tied high
      shape.busy_tail = -1;
    }
    shape.busy_tail = kind == 1 ? -1 : static_cast<int>(h.uniform(1, 150));
    h.pulse(shape);
    if (kind == 1) {
      // busy_i tied high: the next boundary closes the pulse.
      h.cursor += h.uniform(1, 50);
    }
  }
  // A boundary in the same cycle as a sample (swap with the old set), a close
  // by boundary right after a row (done waits for the row), and disabled pulses.
  for (int rep = 0; rep < 6; ++rep) {
    Cfg cfg = h.random_cfg();
    cfg.enable = rep != 5;
    cfg.range_sel = kudu_lsq::kRangeWindow;
    cfg.win_start = 0;
    cfg.win_len = 100;
    h.boundary(cfg);
    Harness::PulseShape shape;
    shape.fill = 5;
    shape.flat = 5;
    shape.decay = 5;
    shape.last_mark = false;
    shape.busy_tail = -1;
    h.pulse(shape);
    // Boundary exactly on the next sample slot, or a few cycles after the last row.
    const long offset = rep % 2 == 0 ? 0 : h.uniform(1, 5);
    Cfg next = h.random_cfg();
    Event& event = h.at(h.cursor + offset);
    event.boundary = true;
    event.shadow_set = true;
    event.shadow = next;
    if (rep % 2 == 0) {
      event.has_sample = true;
      event.sample.valid = true;
      event.sample.first = true;
      event.sample.index = 0;
      event.sample.phase = 1;
      event.sample.v_re = 1000;
    }
    h.cursor += offset + 200;
    Event& fall = h.at(h.cursor);
    fall.busy_set = true;
    fall.busy_level = false;
    h.cursor += 10;
  }
  h.run_plan();

  // 5. Reset in operation: mid-pulse, and while a close waits for its done.
  checker.set_context("reset");
  for (int rep = 0; rep < 6; ++rep) {
    Cfg cfg = h.random_cfg();
    cfg.enable = true;
    h.boundary(cfg);
    Harness::PulseShape shape;
    shape.fill = 8;
    shape.flat = 8;
    shape.decay = 8;
    const long start = h.cursor;
    h.pulse(shape);
    const long when = rep < 3 ? start + h.uniform(300, 2500) : h.cursor - h.uniform(1, 60);
    h.at(when).reset = true;
    if (rep % 2) h.at(when + 1).reset = true;
    h.cursor += 300;
  }
  h.run_plan();

  h.print_reset_tally("in operation");
  checker.set_context("");
  checker.expect(h.reset_tally.size() == 3, "%zu moments of the one-edge reset checked in operation",
                 h.reset_tally.size());
  checker.expect(h.dones >= 100, "only %ld records checked", h.dones);
  checker.expect(h.aborted >= 10, "only %ld aborted records", h.aborted);
  checker.expect(h.row_limits >= 1, "no row_limit record");
  checker.expect(h.full_rows >= 4, "only %ld full-length records", h.full_rows);
  checker.expect(h.seq_errs >= 5, "only %ld seq_err records", h.seq_errs);
  checker.expect(h.overruns >= 5, "only %ld overrun records", h.overruns);
  checker.expect(h.clips >= 2, "only %ld base_clip records", h.clips);
  checker.expect(h.ranges_seen == 0xF, "range selections with rows: mask 0x%x", h.ranges_seen);
  checker.expect_no_rtl_errors(ctx.get());
  char summary[160];
  std::snprintf(summary, sizeof summary, "L=%d, %ld records (%ld aborted, %ld at 4095 rows), %ld rows", kOrder,
                h.dones, h.aborted, h.full_rows, h.rows_total);
  return checker.finish(summary);
}
