// Unit test of kudu_monitor (specification 6.8, 6.9, 10): the per-sample monitor
// stream and the pulse statistics, driven with the updates of kudu::Model pulses
// (expected stream and figures from the model) and with directed corners: the
// squares at (-2^17, -2^17) and the other extremes, the 2^32 - 1 clamp, the
// saturating count, sticky flags, samples that do not count, the clear at the
// rise of busy_i, idle_o and reset in operation.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkudu_monitor.h"
#include "kudu_model.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

constexpr int kDataW = 18;
constexpr int64_t kFs = int64_t{1} << (kDataW - 1);
constexpr uint32_t kMask = (1u << kDataW) - 1;
constexpr int kSampleDiv = 128;            // updates one sample period apart
constexpr int kCtrlBase = 18;              // tick to DAC update at ADC delay 0
constexpr int kEmuLatency = 41;            // the emulator's v_valid_o after the update
constexpr int kEmuLatencyMax = 64;         // the specification's bound
constexpr int kIdleSlack = 8;              // idle_o may trail pending work by the squares' pipeline
constexpr uint32_t kCountMax = 0xFFFF;     // emu_sat_count saturates here
constexpr long kWatchdogCycles = 16000000;  // the test needs about 10 million
constexpr int kSlopeNone = 0, kSlopeFill = 1, kSlopeFlat = 2;

// sample_role_t packed: active[25] first[24] last[23] slope[22:21] next_slope[20:19]
// drive_en[18] capture[17] beam[16] index[15:0]
struct Role {
  bool active = false, first = false, last = false;
  int slope = kSlopeNone, next_slope = kSlopeNone;
  bool drive_en = false, capture = false, beam = false;
  int index = 0;
  uint32_t word() const {
    return (active ? 1u << 25 : 0) | (first ? 1u << 24 : 0) | (last ? 1u << 23 : 0) |
           (static_cast<uint32_t>(slope & 3) << 21) | (static_cast<uint32_t>(next_slope & 3) << 19) |
           (drive_en ? 1u << 18 : 0) | (capture ? 1u << 17 : 0) | (beam ? 1u << 16 : 0) |
           (static_cast<uint32_t>(index) & 0xFFFF);
  }
  int mon_phase() const { return slope == kSlopeFill ? 1 : (slope == kSlopeFlat ? 2 : 3); }
};

// The figures of 6.8 and the shown fields of 6.9, as the specification defines them.
struct Figures {
  uint32_t peak_drive = 0, peak_field = 0;
  uint32_t count = 0;
  bool state_sat = false, out_sat = false;
  bool operator==(const Figures& other) const {
    return peak_drive == other.peak_drive && peak_field == other.peak_field && count == other.count &&
           state_sat == other.state_sat && out_sat == other.out_sat;
  }
};
struct Shown {
  kudu::Cplx u, v;
  int index = 0, phase = 0;
  bool first = false, last = false;
};

// One DAC update and the emulator result that follows it.
struct Update {
  long cycle = 0;
  Role role;
  kudu::Cplx u, y;
  long emu_cycle = 0;
  bool state_sat = false, out_sat = false;
  bool from_model = false;
  kudu::TickOut model_out;  // what the model shows for this sample
  Figures model_figures;    // the model's figures after this sample
};

struct Coverage {
  long updates = 0, counted = 0, not_counted = 0, valids = 0, valids_expected = 0, clears = 0, resets = 0;
  long idle_checks = 0;
  long clamp_hits = 0, state_flags = 0, out_flags = 0, saturated_count = 0, model_samples = 0, aborted = 0;
  long phase_seen[4] = {};
  long firsts = 0, lasts = 0;
};

int64_t sx(uint32_t raw) { return kudu::sign_extend(raw, kDataW); }
uint32_t bits(int64_t value) { return static_cast<uint32_t>(value) & kMask; }

class Harness {
 public:
  Harness(VerilatedContext* ctx, kudu_unit::Checker& checker, uint64_t seed)
      : dut_(new Vkudu_monitor(ctx)), checker_(checker), watchdog_(checker, kWatchdogCycles), rng_(seed) {
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    drive_quiet();
    dut_->eval();
  }

  long uniform(long lo, long hi) { return std::uniform_int_distribution<long>(lo, hi)(rng_); }
  bool chance(double prob) { return std::uniform_real_distribution<double>(0, 1)(rng_) < prob; }

  // Reset in operation, with the outputs checked at once and in reset.
  void do_reset(int hold) {
    drive_quiet();
    kudu_unit::reset_cycles(dut_.get(), hold, [&](int edge) {
      if (edge > 0) {
        watchdog_.tick();
        ++cycle_;
      }
      checker_.expect(!dut_->mon_valid_o && dut_->idle_o, "in reset: mon_valid_o low, idle_o high (valid %d idle %d)",
                      dut_->mon_valid_o, dut_->idle_o);
      checker_.expect(read_figures() == Figures{} && read_shown_zero(), "in reset: figures and monitor fields zero");
    });
    updates_.clear();
    ref_ = Figures{};
    shown_ = Shown{};
    prev_active_update_ = false;
    prev_update_ = Update{};
    last_work_ = cycle_;
    busy_ = false;
    prev_busy_ = false;
    next_tick_ = cycle_ + kSampleDiv;
    ++cov_.resets;
  }

  // busy_i from the next cycle on.
  void set_busy(bool busy) { busy_ = busy; }

  // Runs cycles up to and including the given cycle count.
  void run_to(long cycle) {
    while (cycle_ < cycle) one_cycle();
  }
  void run(long cycles) { run_to(cycle_ + cycles); }

  // One sample: waits for its tick, schedules the DAC update (18 + delay after
  // the tick) and the emulator result (emu_latency after the update), and runs
  // until both are over. A reset may cut it at reset_offset cycles after the tick.
  void sample(const Update& proto, int delay, int emu_latency, int reset_offset = -1) {
    run_to(next_tick_);
    const long tick = cycle_;
    next_tick_ = tick + kSampleDiv;
    Update update = proto;
    update.cycle = tick + kCtrlBase + delay;
    update.emu_cycle = update.cycle + emu_latency;
    updates_.push_back(update);
    if (reset_offset >= 0) {
      run_to(tick + reset_offset);
      do_reset(1 + static_cast<int>(uniform(0, 3)));
      return;
    }
    run_to(update.emu_cycle + kIdleSlack + 2);
  }
  long next_tick() const { return next_tick_; }
  long cycle() const { return cycle_; }
  const Figures& reference() const { return ref_; }
  const Shown& shown() const { return shown_; }

  Coverage cov_;

 private:
  void drive_quiet() {
    dut_->busy_i = 0;
    dut_->dac_update_i = 0;
    dut_->upd_role_i = 0;
    dut_->u_re_i = dut_->u_im_i = dut_->y_re_i = dut_->y_im_i = 0;
    dut_->emu_valid_i = 0;
    dut_->emu_state_sat_i = 0;
    dut_->emu_out_sat_i = 0;
  }

  Figures read_figures() const {
    Figures got;
    got.peak_drive = dut_->peak_drive_sq_o;
    got.peak_field = dut_->peak_field_sq_o;
    got.count = dut_->emu_sat_count_o;
    got.state_sat = dut_->emu_state_sat_o;
    got.out_sat = dut_->emu_out_sat_o;
    return got;
  }
  bool read_shown_zero() const {
    return dut_->mon_u_re_o == 0 && dut_->mon_u_im_o == 0 && dut_->mon_v_re_o == 0 && dut_->mon_v_im_o == 0 &&
           dut_->mon_index_o == 0 && dut_->mon_phase_o == 0 && !dut_->mon_first_o && !dut_->mon_last_o;
  }

  // Pulse-sample work still owed at this cycle: an active update at an earlier
  // cycle whose emulator result is due now or later.
  bool pending_now() const {
    for (const Update& update : updates_)
      if (update.role.active && update.cycle < cycle_ && update.emu_cycle >= cycle_) return true;
    return false;
  }

  void one_cycle() {
    // ----- inputs of this cycle -----
    dut_->busy_i = busy_;
    const Update* now_update = nullptr;
    const Update* now_emu = nullptr;
    for (const Update& update : updates_) {
      if (update.cycle == cycle_) now_update = &update;
      if (update.emu_cycle == cycle_) now_emu = &update;
    }
    dut_->dac_update_i = now_update != nullptr;
    if (now_update) {
      dut_->upd_role_i = now_update->role.word();
      dut_->u_re_i = bits(now_update->u.re);
      dut_->u_im_i = bits(now_update->u.im);
      dut_->y_re_i = bits(now_update->y.re);
      dut_->y_im_i = bits(now_update->y.im);
    } else {
      // Role and data are valid only with the update: junk otherwise.
      dut_->upd_role_i = static_cast<uint32_t>(rng_()) & ((1u << 26) - 1);
      dut_->u_re_i = static_cast<uint32_t>(rng_()) & kMask;
      dut_->u_im_i = static_cast<uint32_t>(rng_()) & kMask;
      dut_->y_re_i = static_cast<uint32_t>(rng_()) & kMask;
      dut_->y_im_i = static_cast<uint32_t>(rng_()) & kMask;
    }
    dut_->emu_valid_i = now_emu != nullptr;
    dut_->emu_state_sat_i = now_emu ? now_emu->state_sat : (rng_() & 1);
    dut_->emu_out_sat_i = now_emu ? now_emu->out_sat : (rng_() & 1);
    dut_->eval();

    // ----- outputs of this cycle, from the inputs of earlier cycles -----
    check_outputs(now_update != nullptr && now_update->role.active);

    // ----- the reference takes this cycle's inputs, shown from the next cycle -----
    const bool busy_rise = busy_ && !prev_busy_;
    if (busy_rise) {
      ref_ = Figures{};  // the statistics clear when busy rises
      last_work_ = cycle_;
      ++cov_.clears;
    }
    prev_busy_ = busy_;
    prev_active_update_ = now_update && now_update->role.active;
    if (now_update) {
      ++cov_.updates;
      prev_update_ = *now_update;
      if (now_update->role.active) {
        const uint32_t drive = kudu::peak_square(now_update->u), field = kudu::peak_square(now_update->y);
        ref_.peak_drive = std::max(ref_.peak_drive, drive);
        ref_.peak_field = std::max(ref_.peak_field, field);
        if (drive == 0xFFFFFFFFu || field == 0xFFFFFFFFu) ++cov_.clamp_hits;
        shown_.u = now_update->u;
        shown_.v = now_update->y;
        shown_.index = now_update->role.index;
        shown_.phase = now_update->role.mon_phase();
        shown_.first = now_update->role.first;
        shown_.last = now_update->role.last;
        last_work_ = cycle_;
        ++cov_.counted;
        ++cov_.phase_seen[shown_.phase];
        if (shown_.first) ++cov_.firsts;
        if (shown_.last) ++cov_.lasts;
        if (now_update->from_model) {
          const kudu::TickOut& out = now_update->model_out;
          checker_.expect(out.mon_valid && shown_.u == out.mon_u && shown_.v == out.mon_v &&
                              shown_.index == out.mon_index && shown_.phase == out.mon_phase &&
                              shown_.first == out.mon_first && shown_.last == out.mon_last,
                          "the specification's monitor fields of sample %d agree with kudu::Model", shown_.index);
        }
      } else {
        ++cov_.not_counted;
        if (now_update->from_model)
          checker_.expect(!now_update->model_out.mon_valid, "kudu::Model shows no monitor sample either");
      }
    }
    if (now_emu && now_emu->role.active) {
      if ((now_emu->state_sat || now_emu->out_sat) && ref_.count < kCountMax) ++ref_.count;
      if (ref_.count == kCountMax) ++cov_.saturated_count;
      ref_.state_sat = ref_.state_sat || now_emu->state_sat;
      ref_.out_sat = ref_.out_sat || now_emu->out_sat;
      if (now_emu->state_sat) ++cov_.state_flags;
      if (now_emu->out_sat) ++cov_.out_flags;
      last_work_ = cycle_;
      if (now_emu->from_model)
        checker_.expect(ref_ == now_emu->model_figures,
                        "the specification's figures after sample %d agree with kudu::Model (peaks %u %u count %u, "
                        "model %u %u %u)",
                        now_emu->role.index, ref_.peak_drive, ref_.peak_field, ref_.count,
                        now_emu->model_figures.peak_drive, now_emu->model_figures.peak_field,
                        now_emu->model_figures.count);
    }
    // Events in the past are of no further use.
    while (!updates_.empty() && updates_.front().emu_cycle < cycle_ && updates_.front().cycle < cycle_)
      updates_.pop_front();

    watchdog_.tick();
    kudu_unit::clock_cycle(dut_.get());
    ++cycle_;
  }

  // arriving: a pulse sample's DAC update in this very cycle (idle_o may already
  // be low for it, but need not be).
  void check_outputs(bool arriving) {
    // The stream: mon_valid_o the cycle after an update whose role is active;
    // the fields of that update with it, held between valids.
    if (prev_active_update_) ++cov_.valids_expected;
    checker_.expect(dut_->mon_valid_o == prev_active_update_,
                    "mon_valid_o %d, expected %d (the cycle after a pulse sample's DAC update)", dut_->mon_valid_o,
                    prev_active_update_);
    if (dut_->mon_valid_o) ++cov_.valids;
    const kudu::Cplx got_u{sx(dut_->mon_u_re_o), sx(dut_->mon_u_im_o)};
    const kudu::Cplx got_v{sx(dut_->mon_v_re_o), sx(dut_->mon_v_im_o)};
    checker_.expect(got_u == shown_.u && got_v == shown_.v && dut_->mon_index_o == shown_.index &&
                        dut_->mon_phase_o == shown_.phase && dut_->mon_first_o == shown_.first &&
                        dut_->mon_last_o == shown_.last,
                    "monitor fields u %lld%+lldi v %lld%+lldi index %u phase %u first %d last %d, expected %lld%+lldi "
                    "%lld%+lldi %d %d %d %d (%s)",
                    (long long)got_u.re, (long long)got_u.im, (long long)got_v.re, (long long)got_v.im,
                    dut_->mon_index_o, dut_->mon_phase_o, dut_->mon_first_o, dut_->mon_last_o,
                    (long long)shown_.u.re, (long long)shown_.u.im, (long long)shown_.v.re, (long long)shown_.v.im,
                    shown_.index, shown_.phase, shown_.first, shown_.last,
                    dut_->mon_valid_o ? "with mon_valid_o" : "held between valids");

    // The figures can never run ahead of the updates and results already given.
    const Figures got = read_figures();
    checker_.expect(got.peak_drive <= ref_.peak_drive && got.peak_field <= ref_.peak_field &&
                        got.count <= ref_.count && (!got.state_sat || ref_.state_sat) && (!got.out_sat || ref_.out_sat),
                    "figures ahead of the samples given: peaks %u %u count %u flags %d %d, at most %u %u %u %d %d",
                    got.peak_drive, got.peak_field, got.count, got.state_sat, got.out_sat, ref_.peak_drive,
                    ref_.peak_field, ref_.count, ref_.state_sat, ref_.out_sat);
    // idle_o: nothing of a pulse sample pending, and then the figures are whole.
    const bool pending = pending_now();
    if (dut_->idle_o) {
      ++cov_.idle_checks;
      checker_.expect(!pending, "idle_o high while a pulse sample's emulator result is still due");
      checker_.expect(got == ref_,
                      "figures with idle_o: peak_drive_sq %u peak_field_sq %u emu_sat_count %u state %d out %d, "
                      "expected %u %u %u %d %d",
                      got.peak_drive, got.peak_field, got.count, got.state_sat, got.out_sat, ref_.peak_drive,
                      ref_.peak_field, ref_.count, ref_.state_sat, ref_.out_sat);
    } else if (!pending && !arriving && cycle_ - last_work_ > kIdleSlack) {
      checker_.expect(false, "idle_o low %ld cycles after the last pulse-sample work", cycle_ - last_work_);
    }
  }

  std::unique_ptr<Vkudu_monitor> dut_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
  std::mt19937_64 rng_;
  std::deque<Update> updates_;
  Figures ref_;
  Shown shown_;
  Update prev_update_;
  bool prev_active_update_ = false;
  bool busy_ = false, prev_busy_ = false;
  long cycle_ = 0, next_tick_ = kSampleDiv, last_work_ = 0;
};

// ---------------------------------------------------------------------------
// Pulses of the bit-true model
// ---------------------------------------------------------------------------
class ModelPulses {
 public:
  ModelPulses(Harness& harness, kudu_unit::Checker& checker) : harness_(harness), checker_(checker) {}

  kudu::Descriptor random_desc() {
    kudu::Descriptor desc;
    auto data = [&]() { return static_cast<int64_t>(harness_.uniform(-kFs, kFs - 1)); };
    desc.tag = static_cast<uint32_t>(harness_.uniform(0, 0x7FFFFFFF));
    do {
      desc.fill_len = harness_.chance(0.2) ? 0 : static_cast<uint32_t>(harness_.uniform(1, 12));
      desc.flat_len = harness_.chance(0.2) ? 0 : static_cast<uint32_t>(harness_.uniform(1, 12));
      desc.decay_len = harness_.chance(0.2) ? 0 : static_cast<uint32_t>(harness_.uniform(1, 8));
    } while (desc.n_all() == 0);
    desc.fb_en = harness_.chance(0.7);
    desc.ff_en = harness_.chance(0.8);
    desc.cap_en = harness_.chance(0.5);
    desc.det_emu = harness_.chance(0.6);
    desc.emu_ext = harness_.chance(0.3);
    desc.pole_exact = harness_.chance(0.5);
    desc.c = {harness_.uniform(-65536, 65536), harness_.uniform(-65536, 65536)};
    desc.d = {harness_.uniform(-65536, 65536), harness_.uniform(-65536, 65536)};
    desc.u0 = harness_.chance(0.5) ? kudu::Cplx{data(), data()} : kudu::Cplx{0, 0};
    // F from the TESLA size to full scale, so that some pulses drive the emulator
    // into state and output saturation.
    const long f_kind = harness_.uniform(0, 2);
    const int64_t f_span = f_kind == 0 ? 2000000 : (f_kind == 1 ? 300000000 : 0x7FFFFFFF);
    desc.f = {harness_.uniform(-f_span, f_span), harness_.uniform(-f_span, f_span)};
    desc.w_half_t = harness_.uniform(0, 400000000);
    desc.detune_start = harness_.uniform(-100000000, 100000000);
    desc.fill_slope = harness_.uniform(-100000000, 100000000);
    desc.flat_slope = harness_.uniform(-100000000, 100000000);
    desc.ub = {data(), data()};
    desc.ub_start = static_cast<uint32_t>(harness_.uniform(0, 10));
    desc.ub_len = static_cast<uint32_t>(harness_.uniform(0, 10));
    return desc;
  }

  // Idle samples between pulses: the emulator keeps updating, nothing counts.
  void idle_samples(int count) {
    for (int iter = 0; iter < count; ++iter) model_sample();
  }

  // One pulse: busy_i rises (clearing the figures) before the first sample, the
  // samples run (maybe cut by an abort), busy_i falls once everything is over.
  void pulse() {
    const kudu::Descriptor desc = random_desc();
    std::vector<kudu::TableEntry> tables(desc.n_tab());
    for (kudu::TableEntry& entry : tables) {
      auto data = [&]() { return static_cast<int64_t>(harness_.uniform(-kFs, kFs - 1)); };
      entry.sp = {data(), data()};
      entry.gain = {harness_.uniform(-128000, 128000), harness_.uniform(-128000, 128000)};
      entry.ff = {data(), data()};
    }
    delay_ = static_cast<int>(harness_.uniform(0, 14));
    // The trigger falls between ticks, after the last sample's work, with busy_i
    // low for a few cycles since the last pulse.
    harness_.run_to(std::max(harness_.cycle() + 2, harness_.next_tick() - static_cast<long>(harness_.uniform(2, 20))));
    harness_.set_busy(true);
    model_.arm_pulse(desc, tables, static_cast<int>(harness_.uniform(1, 3)));
    const int abort_at = harness_.chance(0.2) ? static_cast<int>(harness_.uniform(0, desc.n_all() - 1)) : -1;
    if (abort_at == 0 && harness_.chance(0.5)) model_.abort_from(0, true);
    int index = 0;
    while (model_.pulse_running()) {
      if (abort_at > 0 && index == abort_at) {
        model_.abort_from(abort_at);
        ++harness_.cov_.aborted;
      }
      index += model_sample() ? 1 : 0;
    }
    harness_.run(static_cast<long>(harness_.uniform(1, 30)));
    harness_.set_busy(false);
    harness_.run(static_cast<long>(harness_.uniform(2, 5)));
    ++pulses_;
  }

  int pulses_ = 0;

 private:
  // One model tick through the monitor. Returns whether it was a pulse sample.
  bool model_sample() {
    kudu::TickIn in;
    in.adc = harness_.uniform(-kFs, kFs - 1);
    in.ext = {harness_.uniform(-kFs, kFs - 1), harness_.uniform(-kFs, kFs - 1)};
    const kudu::TickOut out = model_.tick(in);
    Update update;
    update.from_model = true;
    update.model_out = out;
    const bool in_pulse = out.index >= 0;
    update.role.active = in_pulse && !out.aborted;
    if (update.role.active) {
      const int n_all = static_cast<int>(model_.active().n_all());
      update.role.first = out.index == 0;
      update.role.last = out.index == n_all - 1;
      update.role.slope = out.role == kudu::Role::Fill ? kSlopeFill
                          : out.role == kudu::Role::Flattop ? kSlopeFlat
                                                            : kSlopeNone;
      update.role.drive_en = out.drive_en;
      update.role.capture = out.capture;
    }
    update.role.index = in_pulse ? out.index : static_cast<int>(harness_.uniform(0, 0xFFFF));
    update.u = out.dac;
    update.y = out.ctrl.y;
    update.state_sat = out.emu_state_sat;
    update.out_sat = out.emu_out_sat;
    update.model_figures.peak_drive = model_.peak_drive_sq();
    update.model_figures.peak_field = model_.peak_field_sq();
    update.model_figures.count = static_cast<uint32_t>(model_.emu_sat_count());
    update.model_figures.state_sat = model_.emu_state_sat();
    update.model_figures.out_sat = model_.emu_out_sat();
    if (update.role.active) ++harness_.cov_.model_samples;
    const int latency = harness_.chance(0.7) ? kEmuLatency : static_cast<int>(harness_.uniform(1, kEmuLatencyMax));
    harness_.sample(update, delay_, latency);
    return in_pulse;
  }

  Harness& harness_;
  kudu_unit::Checker& checker_;
  kudu::Model model_{kudu::Config{}};
  int delay_ = 0;
};

// ---------------------------------------------------------------------------
// Directed samples
// ---------------------------------------------------------------------------
Update directed(bool active, int index, int slope, bool first, bool last, kudu::Cplx u, kudu::Cplx y, bool state_sat,
                bool out_sat) {
  Update update;
  update.role.active = active;
  update.role.first = first;
  update.role.last = last;
  update.role.slope = slope;
  update.role.drive_en = active && slope != kSlopeNone;
  update.role.index = index;
  update.u = u;
  update.y = y;
  update.state_sat = state_sat;
  update.out_sat = out_sat;
  return update;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h).
  kudu_cov::arm(ctx.get());
  kudu_unit::Checker checker("unit_monitor", static_cast<long>(kudu_unit::plusarg_u64(ctx.get(), "max_prints", 20)));
  checker.set_kind_cap(static_cast<int>(kudu_unit::plusarg_u64(ctx.get(), "kind_cap", 4)));
  Harness harness(ctx.get(), checker, kudu_unit::plusarg_u64(ctx.get(), "seed", 23));
  harness.do_reset(4);
  harness.run(200);

  const int64_t max = kFs - 1, min = -kFs;
  const kudu::Cplx zero{0, 0};

  // Squares at the corners, one pulse each: (-2^17, -2^17) clamps to 2^32 - 1,
  // (-2^17, 0) is exactly 2^31, full positive scale just below the clamp.
  const kudu::Cplx corners[] = {{min, min}, {max, max}, {min, 0}, {0, min}, {max, min}, {min, max},
                                {1, 0},     {0, -1},    {3, 3},   {0, 0},   {max, 0}, {-1, -1}};
  for (const kudu::Cplx& u : corners) {
    for (const kudu::Cplx& y : {u, kudu::Cplx{u.im, u.re}, zero}) {
      harness.set_busy(true);
      harness.run(5);
      harness.sample(directed(true, 0, kSlopeFill, true, false, u, y, false, false), 0, kEmuLatency);
      harness.sample(directed(true, 1, kSlopeNone, false, true, zero, kudu::Cplx{y.im, y.re}, false, false), 14,
                     kEmuLatency);
      harness.run(10);
      harness.set_busy(false);
      harness.run(20);
    }
  }

  // A long pulse: every phase code, first and last marks, the sticky flags one at
  // a time, peaks that rise and then must not fall, samples that do not count
  // (inactive roles with full-scale values and both flags), emulator results at
  // 1 to 64 cycles.
  harness.set_busy(true);
  harness.run(3);
  for (int index = 0; index < 60; ++index) {
    const int slope = index < 20 ? kSlopeFill : (index < 40 ? kSlopeFlat : kSlopeNone);
    const int64_t level = std::min<int64_t>(max, 1000 * index);
    const kudu::Cplx u = slope == kSlopeNone ? zero : kudu::Cplx{level, -level};
    const kudu::Cplx y{level / 2, level};
    const bool state_sat = index == 25, out_sat = index == 45;
    const int latency = 1 + (index * 7) % kEmuLatencyMax;
    harness.sample(directed(true, index, slope, index == 0, index == 59, u, y, state_sat, out_sat), index % 15,
                   latency);
    if (index % 9 == 4)
      harness.sample(directed(false, 0xFFFF, kSlopeFill, true, true, {min, min}, {min, min}, true, true), 3,
                     kEmuLatency);
  }
  harness.run(10);
  harness.set_busy(false);
  // The figures hold with busy low; samples between pulses do not count.
  for (int iter = 0; iter < 5; ++iter)
    harness.sample(directed(false, iter, kSlopeNone, false, false, {max, max}, {min, min}, true, true), 0,
                   kEmuLatency);

  // The saturating count: more than 2^16 - 1 counted samples in one pulse.
  harness.set_busy(true);
  harness.run(3);
  for (int index = 0; index < 65540; ++index)
    harness.sample(directed(true, index & 0xFFFF, kSlopeFlat, index == 0, false, {index & 0xFF, 0}, {0, index & 0xFF},
                            index % 2 == 0, index % 2 == 1),
                   0, kEmuLatency);
  harness.run(10);
  harness.set_busy(false);
  harness.run(300);

  // Reset in the middle of a pulse, at points of a sample before, at and after its
  // update and emulator result; then a clean pulse.
  for (int variant = 0; variant < 8; ++variant) {
    harness.set_busy(true);
    harness.run(3);
    for (int index = 0; index < 3; ++index)
      harness.sample(directed(true, index, kSlopeFill, index == 0, false, {max, 0}, {0, max}, true, false), 5, 30);
    const int offsets[] = {1, 22, 23, 24, 40, 53, 54, 90};
    harness.sample(directed(true, 3, kSlopeFill, false, false, {min, min}, {min, min}, false, true), 5, 30,
                   offsets[variant]);
    harness.run(50);
    harness.set_busy(true);
    harness.run(3);
    harness.sample(directed(true, 0, kSlopeFlat, true, true, {5, 5}, {7, 7}, false, false), 0, kEmuLatency);
    harness.run(10);
    harness.set_busy(false);
    harness.run(20);
  }

  // Pulses of the bit-true model, with idle samples between them.
  ModelPulses model(harness, checker);
  for (int pulse = 0; pulse < 250; ++pulse) {
    model.idle_samples(static_cast<int>(harness.uniform(0, 3)));
    model.pulse();
  }
  model.idle_samples(3);
  harness.run(200);

  const Coverage& cov = harness.cov_;
  std::printf("MEASURED monitor_updates=%ld counted=%ld not_counted=%ld valids=%ld model_samples=%ld aborted=%ld "
              "clears=%ld resets=%ld clamp_hits=%ld saturated_count_cycles=%ld phases=%ld/%ld/%ld firsts=%ld "
              "lasts=%ld idle_checks=%ld\n",
              cov.updates, cov.counted, cov.not_counted, cov.valids, cov.model_samples, cov.aborted, cov.clears,
              cov.resets, cov.clamp_hits, cov.saturated_count, cov.phase_seen[1], cov.phase_seen[2], cov.phase_seen[3],
              cov.firsts, cov.lasts, cov.idle_checks);
  checker.expect(cov.valids == cov.valids_expected && cov.valids + cov.resets >= cov.counted,
                 "one mon_valid_o per pulse sample (%ld valids, %ld expected, %ld samples)", cov.valids,
                 cov.valids_expected, cov.counted);
  checker.expect(cov.clamp_hits > 0 && cov.saturated_count > 0 && cov.state_flags > 0 && cov.out_flags > 0,
                 "coverage goals: the 2^32 - 1 clamp, the saturated count, both flags");
  checker.expect(cov.model_samples > 2000 && cov.aborted > 10 && cov.resets >= 8 && cov.not_counted > 500,
                 "coverage goals: model samples, aborted pulses, resets, samples that do not count");
  checker.expect(cov.phase_seen[1] > 0 && cov.phase_seen[2] > 0 && cov.phase_seen[3] > 0 && cov.firsts > 200 &&
                     cov.lasts > 100,
                 "coverage goals: every phase code, first and last marks");
  return checker.finish(std::to_string(model.pulses_) + " model pulses, " + std::to_string(cov.counted) +
                        " pulse samples");
}
