// Unit test of kudu_ctrl_path against kudu::controller(), driven as the block
// drives it (tick every 128 cycles, the ADC capture adc_delay cycles after the
// tick, detector output 2 cycles after the capture, table pop at the tick):
// random and directed coefficients and every saturation point, fb_en/ff_en off,
// drive_en off, force_zero (also held over a driving DAC load), role
// pass-through, every capture delay 0 to 14, reset in operation.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkudu_ctrl_path.h"
#include "kudu_model.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

constexpr int kDataW = 18;
constexpr int64_t kFs = int64_t{1} << (kDataW - 1);  // full scale, 2^17
constexpr uint32_t kMask = (1u << kDataW) - 1;
constexpr int kSampleDiv = 128;            // smallest legal SAMPLE_DIV: the tightest schedule
constexpr int kDetDelay = 2;               // capture to detector output (IF mux register + detector)
constexpr int kTargetLatency = 32;         // the specification's bound on strobe to DAC
constexpr int kDelayMax = 14;              // largest ADC capture delay
constexpr long kWatchdogCycles = 2500000;  // the test needs about 1.3 million
// The DAC-load cycle (pre_update) of the specification's schedule (section 6.3),
// counted from the capture: where the directed force_zero windows are placed.
constexpr int kSpecLoadFromCapture = 17;

// sample_role_t packed: active[25] first[24] last[23] slope[22:21] next_slope[20:19]
// drive_en[18] capture[17] beam[16] index[15:0]
constexpr uint32_t kRoleActive = 1u << 25, kRoleFirst = 1u << 24, kRoleLast = 1u << 23;
constexpr int kRoleSlopeShift = 21, kRoleNextSlopeShift = 19;
constexpr uint32_t kRoleDriveEn = 1u << 18, kRoleCapture = 1u << 17, kRoleBeam = 1u << 16;
constexpr uint32_t kRoleMask = (1u << 26) - 1;
uint32_t role_word(bool active, bool first, bool last, int slope, int next_slope, bool drive_en, bool capture,
                   bool beam, int index) {
  return (active ? kRoleActive : 0) | (first ? kRoleFirst : 0) | (last ? kRoleLast : 0) |
         (static_cast<uint32_t>(slope & 3) << kRoleSlopeShift) |
         (static_cast<uint32_t>(next_slope & 3) << kRoleNextSlopeShift) | (drive_en ? kRoleDriveEn : 0) |
         (capture ? kRoleCapture : 0) | (beam ? kRoleBeam : 0) | (static_cast<uint32_t>(index) & 0xffff);
}

int64_t sx(uint32_t raw) { return kudu::sign_extend(raw, kDataW); }
uint32_t bits(int64_t value) { return static_cast<uint32_t>(value) & kMask; }

// What one sample presents to the controller.
struct SampleStim {
  bool start_pulse = false;  // the active set (and the ADC delay) changes at this sample's tick
  kudu::Descriptor active;   // C, D, u0, fb_en, ff_en in effect for this sample
  int delay = 0;             // ADC capture delay of the pulse, taken with start_pulse
  bool pop = false;
  kudu::TableEntry entry;
  kudu::Cplx iq;
  uint32_t role = 0;         // role for this sample (from the cycle after its tick)
  bool random_role = false;  // role_i random every cycle: only the DAC-load cycle may count
  int abort_offset = -1;     // cycle offset of an abort seen by the sequencer, -1 none
  int force_from = -1;       // force_zero_i held high over these offsets, the role kept
  int force_to = -1;
  int reset_offset = -1;     // cycle offset of rst_ni falling, -1 none
  int reset_cycles = 0;
};

struct Pending {
  long tick_cycle;
  int delay;
  kudu::CtrlResult result;
  bool popped;
};

struct Coverage {
  long samples = 0, y_sat = 0, e_sat = 0, w_sat = 0, u_sat = 0, sat_counted = 0, sat_masked = 0;
  long fb_off = 0, ff_off = 0, drive_off = 0, forced = 0, random_role = 0, resets = 0;
  long gain_over_200 = 0, cal_over_2 = 0;
  long forced_at_load = 0;  // DAC loads of a drive_en role with force_zero_i high
  long updates_by_delay[kDelayMax + 1] = {};
};

bool at_rail(int64_t value) { return value == kFs - 1 || value == -kFs; }

class Harness {
 public:
  Harness(VerilatedContext* ctx, kudu_unit::Checker& checker)
      : dut_(new Vkudu_ctrl_path(ctx)), cfg_(), checker_(checker), watchdog_(checker, kWatchdogCycles) {
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    dut_->eval();
    std::fill(latency_by_delay_, latency_by_delay_ + kDelayMax + 1, -1);
  }

  bool expect(bool ok, const char* what) { return checker_.expect(ok, "%s", what); }

  // Reset from power-up: random state, then a clean start.
  void power_up() {
    drive_quiet();
    kudu_unit::reset_cycles(dut_.get(), 4);
    for (int iter = 0; iter < 4; ++iter) watchdog_.tick();
    cycle_ += 4;
    expected_dac_ = {0, 0};
    next_tick_ = cycle_ + kSampleDiv;
  }

  void run_sample(const SampleStim& stim) {
    // Idle up to this sample's tick, then 128 cycles of the sample.
    while (cycle_ < next_tick_) one_cycle(nullptr, -1);
    const long tick = cycle_;
    next_tick_ = tick + kSampleDiv;
    if (stim.start_pulse) {
      active_ = stim.active;
      delay_ = std::min(stim.delay, kDelayMax);
      force_zero_ = false;  // a new pulse starts: the sequencer releases the DAC
      aborted_ = false;
    }
    kudu::TableEntry used;
    if (stim.pop) used = stim.entry;
    pending_.push_back({tick, delay_, kudu::controller(cfg_, active_, used, stim.iq), stim.pop});
    account(pending_.back().result, stim);
    for (int offset = 0; offset < kSampleDiv; ++offset) {
      if (offset == stim.reset_offset) {
        do_reset(stim.reset_cycles);
        return;  // the timer restarts; the next tick is kSampleDiv cycles after release
      }
      one_cycle(&stim, offset);
    }
  }

  int latency_for(int delay) const { return latency_by_delay_[delay]; }
  int worst_latency() const {
    int worst = -1;
    for (int delay = 0; delay <= kDelayMax; ++delay) worst = std::max(worst, latency_by_delay_[delay]);
    return worst;
  }
  int delay() const { return delay_; }
  long updates_ = 0;
  Coverage cov_;

 private:
  void account(const kudu::CtrlResult& res, const SampleStim& stim) {
    ++cov_.samples;
    if (at_rail(res.y.re) || at_rail(res.y.im)) ++cov_.y_sat;
    if (active_.fb_en && (at_rail(res.e.re) || at_rail(res.e.im))) ++cov_.e_sat;
    if (at_rail(res.w.re) || at_rail(res.w.im)) ++cov_.w_sat;
    if (at_rail(res.u.re) || at_rail(res.u.im)) ++cov_.u_sat;
    if (!active_.fb_en) ++cov_.fb_off;
    if (!active_.ff_en) ++cov_.ff_off;
    if (stim.random_role) ++cov_.random_role;
    if (std::llabs(stim.entry.gain.re) > 200 * 512 || std::llabs(stim.entry.gain.im) > 200 * 512)
      ++cov_.gain_over_200;
    if (std::llabs(active_.c.re) > 2 * 32768 || std::llabs(active_.d.im) > 2 * 32768) ++cov_.cal_over_2;
  }

  void clock() {
    watchdog_.tick();
    kudu_unit::clock_cycle(dut_.get());
    ++cycle_;
  }

  void drive_quiet() {
    dut_->tick_i = 0;
    dut_->capture_i = 0;
    dut_->det_valid_i = 0;
    dut_->tab_pop_i = 0;
    dut_->force_zero_i = 0;
    dut_->role_i = 0;
  }

  void do_reset(int hold) {
    drive_quiet();
    kudu_unit::reset_cycles(dut_.get(), hold, [&](int edge) {
      if (edge == 0) {
        expect(dut_->dac_i_o == 0 && dut_->dac_q_o == 0, "DAC zero at once in reset");
      } else {
        watchdog_.tick();
        ++cycle_;
        expect(dut_->dac_i_o == 0 && dut_->dac_q_o == 0 && !dut_->dac_update_o && !dut_->pre_update_o,
               "DAC zero and no update in reset");
      }
    });
    pending_.clear();  // the sample in flight is dropped
    expected_dac_ = {0, 0};
    force_zero_ = false;
    aborted_ = false;
    role_now_ = 0;
    pre_update_seen_ = false;
    ++cov_.resets;
    next_tick_ = cycle_ + kSampleDiv;
  }

  // One clock cycle: drive inputs, check outputs of this cycle, clock.
  void one_cycle(const SampleStim* stim, int offset) {
    std::uniform_int_distribution<uint32_t> any(0, kMask);
    // The timer runs between pulses too: a tick and its capture every sample.
    const bool tick_now = offset == 0;
    dut_->tick_i = tick_now;
    dut_->capture_i = stim && offset == delay_;
    // The table entry is valid only at the tick; junk at the capture and elsewhere.
    const bool pop_now = tick_now && stim->pop;
    dut_->tab_pop_i = pop_now;
    dut_->tab_sp_re_i = pop_now ? bits(stim->entry.sp.re) : any(rng_);
    dut_->tab_sp_im_i = pop_now ? bits(stim->entry.sp.im) : any(rng_);
    dut_->tab_gain_re_i = pop_now ? bits(stim->entry.gain.re) : any(rng_);
    dut_->tab_gain_im_i = pop_now ? bits(stim->entry.gain.im) : any(rng_);
    dut_->tab_ff_re_i = pop_now ? bits(stim->entry.ff.re) : any(rng_);
    dut_->tab_ff_im_i = pop_now ? bits(stim->entry.ff.im) : any(rng_);
    const bool det_now = stim && offset == delay_ + kDetDelay;
    dut_->det_valid_i = det_now;
    dut_->det_i_i = det_now ? bits(stim->iq.re) : any(rng_);
    dut_->det_q_i = det_now ? bits(stim->iq.im) : any(rng_);
    dut_->fb_en_i = active_.fb_en;
    dut_->ff_en_i = active_.ff_en;
    dut_->c_re_i = bits(active_.c.re);
    dut_->c_im_i = bits(active_.c.im);
    dut_->d_re_i = bits(active_.d.re);
    dut_->d_im_i = bits(active_.d.im);
    dut_->u0_re_i = bits(active_.u0.re);
    dut_->u0_im_i = bits(active_.u0.im);
    // Sample role: registered by the sequencer at the tick edge; an abort clears it
    // the cycle after, and force_zero follows one cycle later, held to the next pulse.
    if (stim && offset == 1) role_now_ = stim->role;
    if (stim && stim->abort_offset >= 0 && offset == stim->abort_offset + 1) {
      aborted_ = true;
      ++cov_.forced;
    }
    if (stim && stim->abort_offset >= 0 && offset == stim->abort_offset + 2) force_zero_ = true;
    uint32_t role = aborted_ ? 0 : role_now_;
    if (stim && stim->random_role && !aborted_) role = rng_() & kRoleMask;
    dut_->role_i = role;
    // force_zero_i is a level: it wins over whatever the role says (spec 6.3, 10).
    const bool force_held = stim && offset >= stim->force_from && offset <= stim->force_to;
    const bool force_now = force_zero_ || force_held;
    dut_->force_zero_i = force_now;
    dut_->eval();

    // --- outputs of this cycle ---
    const bool update = dut_->dac_update_o;
    if (update) {
      ++updates_;
      if (pending_.empty()) {
        expect(false, "dac_update_o without a sample in flight");
      } else {
        const Pending sample = pending_.front();
        pending_.pop_front();
        const long latency = cycle_ - sample.tick_cycle;
        const int want_latency = kudu::ctrl_latency(sample.delay);
        if (latency_by_delay_[sample.delay] < 0) latency_by_delay_[sample.delay] = static_cast<int>(latency);
        ++cov_.updates_by_delay[sample.delay];
        checker_.expect(latency == want_latency,
                        "strobe to dac_update_o is %ld cycles at ADC delay %d, expected 18 + delay = %d", latency,
                        sample.delay, want_latency);
        expect(pre_update_seen_ && pre_cycle_ == cycle_ - 1, "pre_update_o the cycle before dac_update_o");
        const bool drive_en = (load_role_ & kRoleDriveEn) != 0;
        expect((dut_->upd_role_o & kRoleMask) == load_role_, "upd_role_o is role_i of the DAC-load cycle");
        const kudu::Cplx y{sx(dut_->y_i_o), sx(dut_->y_q_o)};
        expect(y == sample.result.y, "y equals kudu::controller() y");
        expect((dut_->sat_o != 0) == (sample.result.sat && drive_en), "sat_o is saturated and drive_en");
        if (sample.result.sat && drive_en) ++cov_.sat_counted;
        if (sample.result.sat && !drive_en) ++cov_.sat_masked;
        if (!drive_en) ++cov_.drive_off;
        if (!load_force_zero_) expected_dac_ = drive_en ? sample.result.u : kudu::Cplx{};
        if (load_force_zero_ && drive_en) {
          // A driving sample loaded under force_zero: the DAC must not show it.
          ++cov_.forced_at_load;
          expect(dut_->dac_i_o == 0 && dut_->dac_q_o == 0,
                 "force_zero_i high in a drive_en DAC-load cycle keeps the DAC at zero");
        }
        if (y != sample.result.y || (dut_->sat_o != 0) != (sample.result.sat && drive_en)) report(sample);
        last_sample_ = sample;
      }
    } else if (!pending_.empty() && cycle_ - pending_.front().tick_cycle > kSampleDiv) {
      expect(false, "no dac_update_o within a sample period");
      pending_.pop_front();
    }
    if (last_force_zero_) expected_dac_ = {0, 0};
    const kudu::Cplx dac{sx(dut_->dac_i_o), sx(dut_->dac_q_o)};
    if (!expect(dac == expected_dac_, "DAC outputs") && checker_.last_printed()) {
      std::printf("     expected DAC %lld%+lldi got %lld%+lldi (update %d, force_zero last cycle %d)\n",
                  static_cast<long long>(expected_dac_.re), static_cast<long long>(expected_dac_.im),
                  static_cast<long long>(dac.re), static_cast<long long>(dac.im), update, last_force_zero_);
      if (update) report(last_sample_);
    }
    pre_update_seen_ = dut_->pre_update_o;
    if (pre_update_seen_) {
      pre_cycle_ = cycle_;
      load_role_ = role;
      load_force_zero_ = force_now;
    }
    last_force_zero_ = force_now;
    clock();
  }

  void report(const Pending& sample) {
    if (reports_++ >= 5) return;
    const kudu::CtrlResult& r = sample.result;
    std::printf("     model: C=%lld%+lldi D=%lld%+lldi u0=%lld%+lldi fb=%d ff=%d -> y=%lld%+lldi e=%lld%+lldi "
                "w=%lld%+lldi u=%lld%+lldi sat=%d\n",
                (long long)active_.c.re, (long long)active_.c.im, (long long)active_.d.re, (long long)active_.d.im,
                (long long)active_.u0.re, (long long)active_.u0.im, active_.fb_en, active_.ff_en, (long long)r.y.re,
                (long long)r.y.im, (long long)r.e.re, (long long)r.e.im, (long long)r.w.re, (long long)r.w.im,
                (long long)r.u.re, (long long)r.u.im, r.sat);
    std::printf("     got:   y=%lld%+lldi dac=%lld%+lldi sat_o=%d\n", (long long)sx(dut_->y_i_o),
                (long long)sx(dut_->y_q_o), (long long)sx(dut_->dac_i_o), (long long)sx(dut_->dac_q_o), dut_->sat_o);
  }

  std::unique_ptr<Vkudu_ctrl_path> dut_;
  kudu::Config cfg_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
  kudu::Descriptor active_;
  std::deque<Pending> pending_;
  Pending last_sample_{};
  std::mt19937 rng_{0x5eed0088};
  long cycle_ = 0, next_tick_ = 0, pre_cycle_ = -10;
  int reports_ = 0;
  int delay_ = 0;
  int latency_by_delay_[kDelayMax + 1];
  uint32_t role_now_ = 0, load_role_ = 0;
  bool force_zero_ = false, aborted_ = false, pre_update_seen_ = false, load_force_zero_ = false;
  bool last_force_zero_ = false;
  kudu::Cplx expected_dac_;
};

// ---------------------------------------------------------------------------
// Stimulus
// ---------------------------------------------------------------------------
class Stimulus {
 public:
  explicit Stimulus(uint32_t seed) : rng_(seed) {}

  int64_t uniform(int64_t lo, int64_t hi) { return std::uniform_int_distribution<int64_t>(lo, hi)(rng_); }
  int64_t data() { return uniform(-kFs, kFs - 1); }
  kudu::Cplx cplx(int64_t lo, int64_t hi) { return {uniform(lo, hi), uniform(lo, hi)}; }
  bool chance(int percent) { return uniform(0, 99) < percent; }

  // Coefficients of one pulse: C and D to magnitude 2 and beyond, u0 small or full scale.
  kudu::Descriptor coefficients() {
    kudu::Descriptor d;
    const int kind = static_cast<int>(uniform(0, 3));
    const int64_t cal = kind == 0 ? kFs - 1 : (int64_t{2} << 15);  // Q3.15: 2.0 is 2^16
    d.c = cplx(-cal, cal);
    d.d = cplx(-cal, cal);
    if (kind == 1) d.c = {uniform(16384, 65536), uniform(-8192, 8192)};  // near-unit calibration
    d.u0 = chance(70) ? cplx(-4096, 4096) : cplx(-kFs, kFs - 1);
    d.fb_en = chance(80);
    d.ff_en = chance(75);
    return d;
  }

  // One table sample: GAIN up to ±250 (Q9.9: 250 is 128000) or the full range;
  // the set-point near the calibrated field so the loop error spans small to large.
  kudu::TableEntry entry(const kudu::Descriptor& active, const kudu::Cplx& iq) {
    kudu::TableEntry e;
    const int gain_kind = static_cast<int>(uniform(0, 3));
    if (gain_kind == 0) e.gain = cplx(-128000, 128000);
    if (gain_kind == 1) e.gain = cplx(-kFs, kFs - 1);
    if (gain_kind == 2) e.gain = cplx(-4096, 4096);
    if (gain_kind == 3) e.gain = {chance(50) ? 128000 : -128000, 0};
    const kudu::Cplx y = kudu::controller(kudu::Config{}, active, kudu::TableEntry{}, iq).y;
    const int64_t spread = chance(50) ? 600 : (chance(50) ? 8000 : 2 * kFs);
    e.sp = {y.re + uniform(-spread, spread), y.im + uniform(-spread, spread)};
    e.sp = {kudu::saturate(e.sp.re, kDataW), kudu::saturate(e.sp.im, kDataW)};
    e.ff = chance(60) ? cplx(-kFs / 2, kFs / 2) : cplx(-kFs, kFs - 1);
    return e;
  }

  std::mt19937_64 rng_;
};

// Directed samples hitting each saturation point of section 6.3 in both directions.
std::vector<std::pair<kudu::Descriptor, std::pair<kudu::TableEntry, kudu::Cplx>>> corner_cases() {
  std::vector<std::pair<kudu::Descriptor, std::pair<kudu::TableEntry, kudu::Cplx>>> cases;
  const int64_t max = kFs - 1, min = -kFs;
  auto add = [&](kudu::Cplx c, kudu::Cplx d, kudu::Cplx u0, bool fb, bool ff, kudu::Cplx sp, kudu::Cplx gain,
                 kudu::Cplx ffv, kudu::Cplx iq) {
    kudu::Descriptor desc;
    desc.c = c, desc.d = d, desc.u0 = u0, desc.fb_en = fb, desc.ff_en = ff;
    cases.push_back({desc, {kudu::TableEntry{sp, gain, ffv}, iq}});
  };
  const kudu::Cplx unit{32768, 0}, zero{0, 0};
  // y: C·x beyond full scale, both signs, both components; includes -2^17 · -2^17.
  add({max, 0}, unit, zero, false, false, zero, zero, zero, {max, max});
  add({min, 0}, unit, zero, false, false, zero, zero, zero, {min, min});
  add({min, 0}, unit, zero, false, false, zero, zero, zero, {max, min});
  add({0, max}, unit, zero, false, false, zero, zero, zero, {max, max});
  add({min, min}, unit, zero, false, false, zero, zero, zero, {min, min});
  // e: SP - y beyond full scale.
  add(unit, unit, zero, true, false, {min, max}, {512, 0}, zero, {max / 4 * 4, min});
  add(unit, unit, zero, true, false, {max, min}, {512, 0}, zero, {min, max});
  // w: GAIN ±250 with a large error, and g + FF beyond full scale.
  add(unit, unit, zero, true, false, {max / 2, 0}, {128000, 0}, zero, {0, 0});
  add(unit, unit, zero, true, false, {max / 2, 0}, {-128000, 0}, zero, {0, 0});
  add(unit, unit, zero, true, false, {0, max / 2}, {0, 128000}, zero, {0, 0});
  add(unit, unit, zero, true, false, {min, min}, {max, max}, zero, {max, max});
  add(unit, unit, zero, true, true, {1000, -1000}, {512, 0}, {max, min}, {0, 0});
  add(unit, unit, zero, false, true, zero, zero, {max, min}, {0, 0});
  // u': D·w + u0 beyond full scale.
  add(unit, {max, 0}, zero, false, true, zero, zero, {max, min}, {0, 0});
  add(unit, {min, min}, zero, false, true, zero, zero, {min, min}, {0, 0});
  add(unit, unit, {max, min}, false, true, zero, zero, {max / 2, min / 2}, {0, 0});
  add(unit, unit, {min, max}, false, true, zero, zero, {min, max}, {0, 0});
  // Error just above 1/250 of full scale at GAIN 250: w at full scale, drive at the rail.
  add(unit, unit, zero, true, false, {600, 0}, {128000, 0}, zero, {0, 0});
  add(unit, unit, zero, true, false, {-600, 0}, {128000, 0}, zero, {0, 0});
  // Small values: no saturation, exact rounding.
  add({32767, -3}, {16385, 7}, {3, -3}, true, true, {1001, -999}, {515, -3}, {17, -17}, {1234, -4321});
  return cases;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h).
  kudu_cov::arm(ctx.get());
  kudu_unit::Checker checker("unit_ctrl", 15);
  Harness harness(ctx.get(), checker);
  Stimulus stim_gen(0x5eed0008);
  harness.power_up();
  const int corner_delays[] = {0, 7, kDelayMax};

  int index_in_pulse = 0;
  // Directed corners: each as its own one-sample pulse with drive_en, then repeated
  // with drive_en off; the capture delay cycles through 0, 7 and 14.
  int corner_count = 0;
  for (int pass = 0; pass < 2; ++pass) {
    for (const auto& corner : corner_cases()) {
      SampleStim s;
      s.start_pulse = true;
      s.active = corner.first;
      s.delay = corner_delays[corner_count++ % 3];
      s.pop = true;
      s.entry = corner.second.first;
      s.iq = corner.second.second;
      s.role = role_word(true, true, true, 1, 0, pass == 0, true, false, 0);
      harness.run_sample(s);
    }
  }

  // Every capture delay 0 .. 14 on a short driving pulse: the schedule starts at
  // the capture, the entry is the one taken at the tick, strobe to DAC is 18 + delay.
  for (int delay = 0; delay <= kDelayMax; ++delay) {
    const kudu::Descriptor active = stim_gen.coefficients();
    for (int sample = 0; sample < 4; ++sample) {
      SampleStim s;
      s.start_pulse = sample == 0;
      s.active = active;
      s.delay = delay;
      s.pop = true;
      s.iq = {stim_gen.data(), stim_gen.data()};
      s.entry = stim_gen.entry(active, s.iq);
      s.role = role_word(true, sample == 0, sample == 3, 1, sample == 3 ? 0 : 1, true, true, false, sample);
      harness.run_sample(s);
    }
  }

  // force_zero_i held over the DAC-load cycle of a driving sample, the role left
  // as it is: the DAC stays zero through that update and until the next one.
  // Each corner is a three-sample pulse (drive, forced, drive), so the DAC has a
  // value to lose when force_zero rises and shows the next sample again after.
  int force_cases = 0;
  for (const auto& corner : corner_cases()) {
    const int delay = corner_delays[force_cases % 3];
    const int load = delay + kSpecLoadFromCapture;
    const int force_windows[][2] = {{1, kSampleDiv - 1}, {load - 2, load + 2}, {load, load}, {load - 1, load + 1}};
    const auto& window = force_windows[force_cases % 4];
    for (int sample = 0; sample < 3; ++sample) {
      SampleStim s;
      s.start_pulse = sample == 0;
      s.active = corner.first;
      s.delay = delay;
      s.pop = true;
      s.entry = corner.second.first;
      s.iq = corner.second.second;
      s.role = role_word(true, sample == 0, sample == 2, 1, sample == 2 ? 0 : 1, true, true, false, sample);
      if (sample == 1) {
        s.force_from = window[0];
        s.force_to = window[1];
      }
      harness.run_sample(s);
    }
    ++force_cases;
  }

  // Random pulses: table samples then decay samples, idle samples between pulses;
  // a random capture delay per pulse; some with role_i random every cycle, some
  // aborted (force_zero), a few with a reset.
  const int kPulses = 400;
  for (int pulse = 0; pulse < kPulses; ++pulse) {
    const kudu::Descriptor active = stim_gen.coefficients();
    const int delay = static_cast<int>(stim_gen.uniform(0, kDelayMax));
    const int n_tab = static_cast<int>(stim_gen.uniform(1, 16));
    const int n_decay = static_cast<int>(stim_gen.uniform(0, 4));
    const bool random_role = stim_gen.chance(15);
    const int abort_at = stim_gen.chance(12) ? static_cast<int>(stim_gen.uniform(0, n_tab + n_decay - 1)) : -1;
    const int reset_at = pulse % 50 == 25 ? static_cast<int>(stim_gen.uniform(0, n_tab + n_decay - 1)) : -1;
    for (index_in_pulse = 0; index_in_pulse < n_tab + n_decay; ++index_in_pulse) {
      SampleStim s;
      s.start_pulse = index_in_pulse == 0;
      s.active = active;
      s.delay = delay;
      s.iq = stim_gen.chance(10) ? kudu::Cplx{stim_gen.chance(50) ? -kFs : kFs - 1, stim_gen.data()}
                                 : kudu::Cplx{stim_gen.data(), stim_gen.data()};
      const bool table = index_in_pulse < n_tab;
      const bool aborted_before = abort_at >= 0 && index_in_pulse > abort_at;
      s.pop = table && !aborted_before;
      if (s.pop) s.entry = stim_gen.entry(active, s.iq);
      const bool drive = table && !aborted_before && stim_gen.chance(92);
      const int slope = table ? 1 + (index_in_pulse > n_tab / 2) : 0;
      const bool last = index_in_pulse == n_tab + n_decay - 1;
      const int next_slope = index_in_pulse + 1 < n_tab ? 1 + (index_in_pulse + 1 > n_tab / 2) : 0;
      s.role = aborted_before ? 0
                              : role_word(true, index_in_pulse == 0, last, slope, last ? 0 : next_slope, drive,
                                          stim_gen.chance(50), stim_gen.chance(30), index_in_pulse);
      // Random per-cycle roles only where a table entry was popped, so every
      // drive_en the controller may take has its entry.
      s.random_role = random_role && s.pop;
      if (index_in_pulse == abort_at) s.abort_offset = static_cast<int>(stim_gen.uniform(0, 60));
      if (index_in_pulse == reset_at) {
        s.reset_offset = static_cast<int>(stim_gen.uniform(1, 60));
        s.reset_cycles = static_cast<int>(stim_gen.uniform(1, 5));
      }
      harness.run_sample(s);
      if (s.reset_offset >= 0) break;
    }
    // Idle samples between pulses: no pop, role zero, the last delay kept.
    const int idle = static_cast<int>(stim_gen.uniform(0, 2));
    for (int iter = 0; iter < idle; ++iter) {
      SampleStim s;
      s.active = active;
      s.iq = {stim_gen.data(), stim_gen.data()};
      harness.run_sample(s);
    }
  }
  SampleStim last;
  harness.run_sample(last);

  const Coverage& cov = harness.cov_;
  const int worst = harness.worst_latency();
  std::printf("MEASURED strobe_to_dac_cycles=%d (worst over delays 0 to 14, target <= %d)\n", worst, kTargetLatency);
  std::printf("MEASURED strobe_to_dac_cycles_delay0=%d strobe_to_dac_cycles_delay7=%d strobe_to_dac_cycles_delay14=%d\n",
              harness.latency_for(0), harness.latency_for(7), harness.latency_for(kDelayMax));
  std::printf("MEASURED ctrl_samples=%ld y_sat=%ld e_sat=%ld w_sat=%ld u_sat=%ld sat_counted=%ld sat_masked=%ld "
              "fb_off=%ld ff_off=%ld drive_off=%ld aborts=%ld random_role=%ld resets=%ld gain_over_200=%ld "
              "forced_drive_loads=%ld\n",
              cov.samples, cov.y_sat, cov.e_sat, cov.w_sat, cov.u_sat, cov.sat_counted, cov.sat_masked, cov.fb_off,
              cov.ff_off, cov.drive_off, cov.forced, cov.random_role, cov.resets, cov.gain_over_200,
              cov.forced_at_load);
  checker.expect(cov.y_sat > 5 && cov.e_sat > 5 && cov.w_sat > 50 && cov.u_sat > 50 && cov.sat_counted > 50 &&
                     cov.sat_masked > 5 && cov.fb_off > 50 && cov.ff_off > 50 && cov.forced > 10 &&
                     cov.random_role > 50 && cov.resets >= 5 && harness.updates_ > 3000 &&
                     cov.forced_at_load >= force_cases,
                 "coverage goals of the saturation points, enables, aborts, random roles, resets");
  for (int delay = 0; delay <= kDelayMax; ++delay)
    checker.expect(cov.updates_by_delay[delay] > 0, "ADC delay %d exercised", delay);
  checker.expect(worst >= 0 && worst <= kTargetLatency, "strobe to DAC at most %d cycles (%d)", kTargetLatency, worst);
  return checker.finish(std::to_string(harness.updates_) + " DAC updates, strobe to DAC 18 + delay, worst " +
                        std::to_string(worst) + " cycles");
}
