// Unit test of kudu_emulator against kudu::Emulator bit for bit, (A, B) of either pole form
// from the model: TESLA, random, saturating and back-to-back pulses with beam and state clear,
// reset in operation, outputs in reset and held between updates, update time, decay envelopes.
// +trace=<file> writes the RTL trace for the double-precision check; +decay_exp, +decay_first
// run the MAX_SAMPLES decays of both forms. STATE_W: -GSTATE_W with TB_STATE_W; envelopes need 32.
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkudu_emulator.h"
#include "kudu_model.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

#ifndef TB_STATE_W
#define TB_STATE_W 32
#endif

constexpr int kDataW = 18, kStateW = TB_STATE_W;
static_assert(kStateW >= kDataW + 2 && kStateW <= 32, "STATE_W outside the specification's range");
// The decay envelopes rest on the guard bits of the default STATE_W (specification
// section 6.4): with fewer the decay stalls above one output LSB, so at other widths
// the test checks the RTL against the model bit for bit and reports the envelopes only.
constexpr bool kEnvelopeChecks = kStateW == 32;
constexpr int64_t kFs = int64_t{1} << (kDataW - 1);
constexpr uint32_t kMask = (1u << kDataW) - 1;
constexpr int kSampleDiv = 128;             // upd_i every 128 cycles, the smallest SAMPLE_DIV
constexpr int kTargetUpdate = 64;           // the specification's emulator update bound
constexpr long kWatchdogCycles = 20000000;  // the longest run needs about 9 million
constexpr int64_t kTeslaWHalfT = 23423913;  // 2π·217 Hz·1 µs in E format (LSB 2^-34)
constexpr int64_t kDetune300Hz = 32383290;  // 2π·300 Hz·1 µs in E format
constexpr int64_t kEMax = 2147483647;       // E-format range ends
constexpr int64_t kEMin = -2147483648LL;
constexpr int kMaxSamples = 4096;           // MAX_SAMPLES: the length of the decay runs
constexpr double kLsbPerState = 1.0 / (1 << (kStateW - 2 - kDataW + 1));  // output LSB per state LSB
constexpr double kEScale = 17179869184.0;   // 2^34

int64_t sx(uint32_t raw) { return kudu::sign_extend(raw, kDataW); }
uint32_t bits(int64_t value) { return static_cast<uint32_t>(value) & kMask; }
double mag(const kudu::Cplx& value) { return std::hypot(static_cast<double>(value.re), static_cast<double>(value.im)); }
double arg(const kudu::Cplx& value) { return std::atan2(static_cast<double>(value.im), static_cast<double>(value.re)); }
double wrap_angle(double angle) {
  while (angle > M_PI) angle -= 2 * M_PI;
  while (angle <= -M_PI) angle += 2 * M_PI;
  return angle;
}

// One pulse of the emulator's input stream.
struct PulseSpec {
  std::string name;
  kudu::Descriptor desc;       // pole_exact, w_half_t, f, detune_start, slopes, lengths, ub window
  kudu::Cplx u_fill, u_flat;   // drive levels (DATA_W units)
  int drive_noise = 0;         // uniform ± noise on the drive per sample
  int between = 0;             // samples with u = 0 after decay, before the next pulse
  int reset_at = -1;           // sample index at which rst_ni falls (-1: none)
  bool to_trace = false;       // goes to the double-precision trace
  bool decay_check = false;    // check the first-order decay envelope |E|^k
};

// What the unit shows outside v_valid_o: the last update's output, IF sample and
// flags (6.4, 6.6), or zero output and IF sample from a reset to the first update.
struct HeldOutputs {
  kudu::Cplx v;
  int64_t if_sample = 0;
  bool state_sat = false, out_sat = false;
};

struct Stats {
  long samples = 0, pulses = 0, exact_pulses = 0, firsts = 0, beam_samples = 0, resets = 0;
  long state_sat = 0, out_sat = 0, neg_only_out_sat = 0;
  int max_update = 0, min_update = 1 << 30;
  double decay_vs_geometric_lsb = 0, decay_vs_exp_lsb = 0;
  long decay_points = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* ctx, kudu_unit::Checker& checker, FILE* trace)
      : dut_(new Vkudu_emulator(ctx)), checker_(checker), watchdog_(checker, kWatchdogCycles), model_(cfg()),
        trace_(trace) {
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    dut_->upd_i = 0;
    dut_->eval();
  }
  static kudu::Config cfg() {
    kudu::Config c;
    c.data_w = kDataW;
    c.state_w = kStateW;
    return c;
  }

  // The reset abandons any update in flight; clock() checks the outputs at once when
  // rst_ni falls and in every cycle in reset, and here they are checked again right
  // after the release, before any edge.
  void reset(int hold) {
    dut_->upd_i = 0;
    dut_->rst_ni = 0;
    dut_->eval();
    in_flight_valid_ = false;
    updated_since_reset_ = false;
    for (int iter = 0; iter < hold; ++iter) {
      clock();
      checker_.expect(!dut_->v_valid_o, "no v_valid_o in reset");
    }
    dut_->rst_ni = 1;
    dut_->eval();
    model_.reset();
    detuning_.reset();
    held_ = kudu::PoleCoef{};
    want_if_ = 0;
    expected_held_ = HeldOutputs{};
    checker_.expect(dut_->if_o == 0 && !dut_->v_valid_o && !dut_->busy_o, "after reset: if_o zero, idle");
    checker_.expect(dut_->v_re_o == 0 && dut_->v_im_o == 0, "%s: after reset: v_re_o, v_im_o zero, got %lld%+lldi",
                    where().c_str(), (long long)sx(dut_->v_re_o), (long long)sx(dut_->v_im_o));
    ++stats_.resets;
  }

  // A pulse and the gap after it. Pulse samples take the coefficients of the set's
  // form; gap samples run with u = 0 and the held detuning and (A, B) (6.7).
  void run_pulse(const PulseSpec& spec, std::mt19937_64& rng) {
    const kudu::Descriptor& d = spec.desc;
    pulse_name_ = spec.name;
    ++stats_.pulses;
    if (d.pole_exact) ++stats_.exact_pulses;
    const int n_tab = static_cast<int>(d.n_tab()), n_all = static_cast<int>(d.n_all());
    if (trace_ && spec.to_trace) {
      std::fprintf(trace_, "pulse %s\n", spec.name.c_str());
      std::fprintf(trace_, "param data_w %d\nparam state_w %d\nparam pole_exact %d\nparam w_half_t %lld\n", kDataW,
                   kStateW, d.pole_exact ? 1 : 0, (long long)d.w_half_t);
      std::fprintf(trace_, "param f_re %lld\nparam f_im %lld\n", (long long)d.f.re, (long long)d.f.im);
      std::fprintf(trace_, "param detune_start %lld\nparam fill_slope %lld\nparam flat_slope %lld\n",
                   (long long)d.detune_start, (long long)d.fill_slope, (long long)d.flat_slope);
      std::fprintf(trace_, "param fill_len %u\nparam flat_len %u\nparam decay_len %u\n", d.fill_len, d.flat_len,
                   d.decay_len);
    }
    double decay_v0 = 0, decay_pole = 0;
    for (int k = 0; k < n_all + spec.between; ++k) {
      index_ = k;
      const bool in_pulse = k < n_all;
      const bool first = k == 0;
      kudu::Cplx drive;
      if (k < n_tab) {
        drive = k < static_cast<int>(d.fill_len) ? spec.u_fill : spec.u_flat;
        if (spec.drive_noise) {
          std::uniform_int_distribution<int64_t> noise(-spec.drive_noise, spec.drive_noise);
          drive.re = kudu::saturate(drive.re + noise(rng), kDataW);
          drive.im = kudu::saturate(drive.im + noise(rng), kDataW);
        }
      }
      const bool beam_on = in_pulse && k >= static_cast<int>(d.ub_start) && k < static_cast<int>(d.ub_start + d.ub_len);
      const kudu::Cplx beam = beam_on ? d.ub : kudu::Cplx{};
      if (beam_on) ++stats_.beam_samples;
      // Detuning as the generator makes it: start at the first sample, the slope of
      // the sample's phase after it, held in decay and between pulses.
      if (first) {
        detuning_.first(d);
        ++stats_.firsts;
      } else if (in_pulse) {
        detuning_.step(k < static_cast<int>(d.fill_len) ? 1 : (k < n_tab ? 2 : 0), d);
      }
      kudu::PoleCoef coef{d.w_half_t, detuning_.dw()};
      if (d.pole_exact) coef = in_pulse ? kudu::pole(d.w_half_t, detuning_.dw()) : held_;
      held_ = coef;
      if (k == spec.reset_at) {
        sample(first, drive, beam, coef, d.f, 10 + k % 30);
        return;
      }
      if (spec.decay_check && k == n_tab) {
        // |v_0| at full state precision, and the first-order pole of the decay.
        decay_v0 = mag(model_.state()) * kLsbPerState;
        decay_pole = std::hypot(1.0 - d.w_half_t / kEScale, detuning_.dw() / kEScale);
      }
      const kudu::Cplx got = sample(first, drive, beam, coef, d.f, -1);
      if (trace_ && spec.to_trace && in_pulse)
        std::fprintf(trace_, "s %d %lld %lld %lld %lld %lld %lld\n", k, (long long)drive.re, (long long)drive.im,
                     (long long)beam.re, (long long)beam.im, (long long)got.re, (long long)got.im);
      if (spec.decay_check && k >= n_tab && k < n_all) {
        const int j = k - n_tab + 1;  // decay updates so far
        const double a = d.w_half_t / kEScale;
        stats_.decay_vs_geometric_lsb = std::max(stats_.decay_vs_geometric_lsb, std::fabs(mag(got) - decay_v0 * std::pow(decay_pole, j)));
        stats_.decay_vs_exp_lsb = std::max(stats_.decay_vs_exp_lsb, std::fabs(mag(got) - decay_v0 * std::exp(-a * j)));
        ++stats_.decay_points;
      }
    }
  }

  // One sample period starting with upd_i; checks the RTL against the model bit for
  // bit and returns the RTL's rounded output.
  kudu::Cplx sample(bool first, const kudu::Cplx& drive, const kudu::Cplx& beam, const kudu::PoleCoef& coef,
                    const kudu::Cplx& f, int reset_offset) {
    const int phase = phase_;
    phase_ = (phase_ + 1) & 3;
    const kudu::Cplx prev_state = model_.state();
    model_.update_ab(coef, f, drive, beam, first, phase);
    const kudu::Cplx want = model_.out();
    const int64_t want_if = model_.if_sample((phase + 1) & 3);
    const bool want_state_sat = model_.state_sat(), want_out_sat = model_.out_sat();
    if (want_state_sat) ++stats_.state_sat;
    if (want_out_sat) ++stats_.out_sat;
    // Output clip from the IF negation alone: the rounding itself stayed in range.
    const int shift = kStateW - 2 - kDataW + 1;
    const bool round_clip = static_cast<int64_t>(kudu::round_half_up(model_.state().re, shift)) != want.re ||
                            static_cast<int64_t>(kudu::round_half_up(model_.state().im, shift)) != want.im;
    if (want_out_sat && !round_clip) ++stats_.neg_only_out_sat;
    ++stats_.samples;
    // What the outputs hold from this update's v_valid_o on, for clock()'s checks.
    in_flight_ = HeldOutputs{want, want_if, want_state_sat, want_out_sat};
    in_flight_valid_ = true;

    kudu::Cplx got;
    bool seen = false;
    std::uniform_int_distribution<uint32_t> junk(0, kMask);
    for (int offset = 0; offset < kSampleDiv; ++offset) {
      if (offset == reset_offset) {
        reset(1 + offset % 3);
        return got;
      }
      const bool upd = offset == 0;
      dut_->upd_i = upd;
      // Sample inputs are taken with upd_i: junk on them in every other cycle.
      dut_->first_i = upd ? first : (junk(rng_) & 1);
      dut_->if_phase_i = upd ? phase : (junk(rng_) & 3);
      dut_->drive_re_i = upd ? bits(drive.re) : junk(rng_);
      dut_->drive_im_i = upd ? bits(drive.im) : junk(rng_);
      dut_->beam_re_i = upd ? bits(beam.re) : junk(rng_);
      dut_->beam_im_i = upd ? bits(beam.im) : junk(rng_);
      // Coefficients are stable from upd_i through the update; junk once it is over.
      const bool in_update = upd || (!seen && offset > 0);
      dut_->coef_a_i = in_update ? static_cast<uint32_t>(coef.a) : static_cast<uint32_t>(rng_());
      dut_->coef_b_i = in_update ? static_cast<uint32_t>(coef.b) : static_cast<uint32_t>(rng_());
      dut_->f_re_i = in_update ? static_cast<uint32_t>(f.re) : static_cast<uint32_t>(rng_());
      dut_->f_im_i = in_update ? static_cast<uint32_t>(f.im) : static_cast<uint32_t>(rng_());
      dut_->eval();
      if (upd) {
        checker_.expect(!dut_->busy_o, "%s sample %ld: idle when upd_i comes", pulse_name_.c_str(), index_);
        checker_.expect(sx(dut_->if_o) == want_if_, "%s sample %ld: if_o held from the last update to upd_i",
                        pulse_name_.c_str(), index_);
      }
      if (dut_->v_valid_o) {
        checker_.expect(!seen, "%s sample %ld: one v_valid_o per update", pulse_name_.c_str(), index_);
        if (!seen && offset > 0) {
          seen = true;
          stats_.max_update = std::max(stats_.max_update, offset);
          stats_.min_update = std::min(stats_.min_update, offset);
          got = {sx(dut_->v_re_o), sx(dut_->v_im_o)};
          const bool ok = got == want && sx(dut_->if_o) == want_if && bool(dut_->state_sat_o) == want_state_sat &&
                          bool(dut_->out_sat_o) == want_out_sat;
          checker_.expect(ok,
                          "%s sample %ld: first=%d phase=%d u=%lld%+lldi ub=%lld%+lldi A=%lld B=%lld F=%lld%+lldi "
                          "prev_state=%lld%+lldi: want v=%lld%+lldi if=%lld sat=%d/%d, got v=%lld%+lldi if=%lld sat=%d/%d",
                          pulse_name_.c_str(), index_, first, phase, (long long)drive.re, (long long)drive.im,
                          (long long)beam.re, (long long)beam.im, (long long)coef.a, (long long)coef.b,
                          (long long)f.re, (long long)f.im, (long long)prev_state.re, (long long)prev_state.im,
                          (long long)want.re, (long long)want.im, (long long)want_if, want_state_sat, want_out_sat,
                          (long long)got.re, (long long)got.im, (long long)sx(dut_->if_o), int(dut_->state_sat_o),
                          int(dut_->out_sat_o));
        }
      } else if (seen) {
        checker_.expect(!dut_->busy_o, "%s sample %ld: busy_o low after v_valid_o", pulse_name_.c_str(), index_);
        checker_.expect(sx(dut_->if_o) == want_if, "%s sample %ld: if_o held after the update", pulse_name_.c_str(),
                        index_);
      }
      clock();
    }
    checker_.expect(seen, "%s sample %ld: v_valid_o within the sample period", pulse_name_.c_str(), index_);
    want_if_ = want_if;
    return got;
  }

  const kudu::Emulator& model() const { return model_; }
  Stats stats_;

 private:
  // One clock period, with the per-cycle output checks made before its rising edge,
  // on the values the cycle shows with its inputs applied.
  void clock() {
    check_outputs();
    kudu_unit::clock_cycle(dut_.get());
    watchdog_.tick();
  }

  // Outputs in reset (section 3: emu_v_i_o, emu_v_q_o and emu_if_o zero, emu_v_valid_o
  // low; 6.4: zero state, no update, both flags low) and between updates (6.4, 6.6: v_re_o, v_im_o,
  // if_o and both flags change only with v_valid_o). Expected values are the model's
  // at the last update or the reset's; the values in the v_valid_o cycle itself are
  // sample()'s check.
  void check_outputs() {
    const kudu::Cplx got{sx(dut_->v_re_o), sx(dut_->v_im_o)};
    const int64_t got_if = sx(dut_->if_o);
    const std::string at = where();
    if (!dut_->rst_ni) {
      checker_.expect(got == kudu::Cplx{} && got_if == 0 && !dut_->v_valid_o && !dut_->busy_o &&
                          !dut_->state_sat_o && !dut_->out_sat_o,
                      "%s: in reset, want v and if zero, v_valid_o, busy_o and both flags low; got v=%lld%+lldi "
                      "if=%lld v_valid_o=%d busy_o=%d sat=%d/%d",
                      at.c_str(), (long long)got.re, (long long)got.im, (long long)got_if, int(dut_->v_valid_o),
                      int(dut_->busy_o), int(dut_->state_sat_o), int(dut_->out_sat_o));
      return;
    }
    if (dut_->v_valid_o) {
      checker_.expect(in_flight_valid_, "%s: v_valid_o with no update in flight", at.c_str());
      if (in_flight_valid_) expected_held_ = in_flight_;
      in_flight_valid_ = false;
      updated_since_reset_ = true;
      return;
    }
    const HeldOutputs& want = expected_held_;
    checker_.expect(got == want.v && got_if == want.if_sample && bool(dut_->state_sat_o) == want.state_sat &&
                        bool(dut_->out_sat_o) == want.out_sat,
                    "%s: outputs held %s, want v=%lld%+lldi if=%lld sat=%d/%d, got v=%lld%+lldi if=%lld sat=%d/%d",
                    at.c_str(), updated_since_reset_ ? "between updates" : "from the reset to the first update",
                    (long long)want.v.re, (long long)want.v.im, (long long)want.if_sample, want.state_sat,
                    want.out_sat, (long long)got.re, (long long)got.im, (long long)got_if, int(dut_->state_sat_o),
                    int(dut_->out_sat_o));
  }

  std::string where() const {
    return pulse_name_.empty() ? std::string("before the first pulse")
                               : pulse_name_ + " sample " + std::to_string(index_);
  }

  std::unique_ptr<Vkudu_emulator> dut_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
  kudu::Emulator model_;
  kudu::Detuning detuning_;
  kudu::PoleCoef held_;
  FILE* trace_;
  std::mt19937 rng_{0x5eed0099};
  std::string pulse_name_;
  long index_ = 0;
  int phase_ = 0;
  int64_t want_if_ = 0;
  HeldOutputs expected_held_;  // outside v_valid_o
  HeldOutputs in_flight_;      // the model's result of the update in flight
  bool in_flight_valid_ = false;
  bool updated_since_reset_ = false;
};

// The TESLA set: ω½T = 2π·217 Hz·1 µs, F = 2·ω½T (real), drive 0.8 FS in fill and
// 0.4 FS in flattop so |v| settles near 0.8 FS; broken-line detuning +50 Hz to
// -100 Hz over the fill, to -300 Hz over the flattop; beam in the flattop.
PulseSpec tesla_set(bool exact) {
  PulseSpec p;
  p.name = exact ? "tesla_exact" : "tesla";
  p.desc.pole_exact = exact;
  p.desc.w_half_t = kTeslaWHalfT;
  p.desc.f = {2 * kTeslaWHalfT, 0};
  p.desc.detune_start = 5396000;
  p.desc.fill_slope = -132550000;
  p.desc.flat_slope = -110450000;
  p.desc.fill_len = 500;
  p.desc.flat_len = 800;
  p.desc.decay_len = 700;
  p.desc.ub = {13107, -2621};
  p.desc.ub_start = 700;
  p.desc.ub_len = 400;
  p.u_fill = {104858, 0};
  p.u_flat = {52429, 0};
  p.between = 3;
  p.to_trace = true;
  p.decay_check = !exact;
  return p;
}

// A random physical set: ω½T from 0.3 to 20 times TESLA, |F| = g·ω½T with a random
// phase, drive chosen so |v| stays in 0.5..0.9 FS, moderate detuning and slopes.
PulseSpec random_set(std::mt19937_64& rng, int number, bool exact) {
  auto uniform = [&](double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng); };
  auto ilen = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
  PulseSpec p;
  p.name = "random" + std::to_string(number) + (exact ? "x" : "");
  p.desc.pole_exact = exact;
  const double a = kTeslaWHalfT * std::exp(uniform(std::log(0.3), std::log(20.0)));
  const double gain = uniform(1.0, 2.5), f_phase = uniform(-M_PI, M_PI);
  p.desc.w_half_t = static_cast<int64_t>(a);
  p.desc.f = {static_cast<int64_t>(a * gain * std::cos(f_phase)), static_cast<int64_t>(a * gain * std::sin(f_phase))};
  const double d_max = a * 1.5;  // detuning up to 1.5 half-bandwidths
  p.desc.detune_start = static_cast<int64_t>(uniform(-d_max, d_max));
  p.desc.fill_len = ilen(40, 400);
  p.desc.flat_len = ilen(40, 600);
  p.desc.decay_len = ilen(40, 400);
  // Slopes move the detuning by up to d_max over a phase: E-format per sample times 2^12.
  p.desc.fill_slope = static_cast<int64_t>(uniform(-d_max, d_max) / p.desc.fill_len * 4096.0);
  p.desc.flat_slope = static_cast<int64_t>(uniform(-d_max, d_max) / p.desc.flat_len * 4096.0);
  const double target = uniform(0.5, 0.9), u_phase = uniform(-M_PI, M_PI);
  const double u_mag = target / gain * kFs;
  p.u_fill = {static_cast<int64_t>(u_mag * std::cos(u_phase)), static_cast<int64_t>(u_mag * std::sin(u_phase))};
  const double flat_scale = uniform(0.5, 1.0);
  p.u_flat = {static_cast<int64_t>(p.u_fill.re * flat_scale), static_cast<int64_t>(p.u_fill.im * flat_scale)};
  p.drive_noise = ilen(0, 1) ? 2000 : 0;
  const int n_all = static_cast<int>(p.desc.n_all());
  p.desc.ub_start = ilen(0, n_all - 1);
  p.desc.ub_len = ilen(0, 200);
  p.desc.ub = {ilen(-13000, 13000), ilen(-13000, 13000)};
  p.between = ilen(0, 3);
  p.to_trace = true;
  return p;
}

// Constant detuning (both slopes zero), the double-precision check's lfilter case:
// TESLA at 0 and +-300 Hz, and the exact form at both ends of the detuning range,
// where |F| = 0.05 keeps the rotating transient below full scale.
PulseSpec constant_set(bool exact, int64_t detune, const char* name) {
  PulseSpec p;
  p.name = name;
  p.desc.pole_exact = exact;
  p.desc.w_half_t = kTeslaWHalfT;
  const bool range_end = detune == kEMax || detune == kEMin;
  p.desc.f = range_end ? kudu::Cplx{820627795, 253849925} : kudu::Cplx{kTeslaWHalfT, 0};
  p.desc.detune_start = detune;
  p.desc.fill_len = 400;
  p.desc.flat_len = 300;
  p.desc.decay_len = 500;
  p.desc.ub = {6000, -4000};
  p.desc.ub_start = 300;
  p.desc.ub_len = 200;
  p.u_fill = range_end ? kudu::Cplx{91750, 0} : kudu::Cplx{65536, 0};
  p.u_flat = range_end ? kudu::Cplx{45875, -20000} : kudu::Cplx{32768, 10000};
  p.between = 2;
  p.to_trace = true;
  return p;
}

// Sets that drive the state into saturation (|v| beyond 2 in Q2.30) and the output
// to its rails, in both forms (3 and 4 exact, 4 at the low end of the detuning range).
PulseSpec saturating_set(int number) {
  PulseSpec p;
  p.name = "saturate" + std::to_string(number);
  p.desc.pole_exact = number >= 3;
  p.desc.w_half_t = number == 2 ? 0 : kTeslaWHalfT / 4;
  const int64_t big = (int64_t{1} << 31) - 1;  // F just below 2^-3
  p.desc.f = number == 0 ? kudu::Cplx{big, 0}
                         : (number == 1 || number == 4 ? kudu::Cplx{-big, -big} : kudu::Cplx{0, big});
  p.desc.detune_start = number == 1 ? 30000000 : (number == 4 ? kEMin : 0);
  p.desc.fill_len = 60;
  p.desc.flat_len = 60;
  p.desc.decay_len = 200;
  p.u_fill = {kFs - 1, number == 1 ? -kFs : kFs - 1};
  p.u_flat = {-kFs, -kFs};
  p.between = 2;
  return p;
}

// The output at exactly -2^17 without a rounding clip: F = 2^31 - 1 and u = -2^17
// for 8 samples put the state at -2^30; with A = B = 0 it holds there, and the IF
// sample's negation clips at every tick whose phase negates I (6.4, 6.6).
PulseSpec negation_set() {
  PulseSpec p;
  p.name = "if_negation";
  p.desc.w_half_t = 0;
  p.desc.f = {kEMax, 0};
  p.desc.fill_len = 8;
  p.desc.flat_len = 0;
  p.desc.decay_len = 16;
  p.u_fill = {-kFs, 0};
  p.between = 1;
  return p;
}

// MAX_SAMPLES decay from near full scale through the RTL with the model's (A, B):
// fill at zero detuning with F = 2^-3 until |v| passes 0.9 FS, then u = 0 with the
// decay's coefficients. Checks the RTL bit for bit (in sample()) and returns the
// worst envelope and phase-step figures against the form's reference.
struct DecayFigures {
  double v0 = 0, worst_env = 0, worst_exp = 0, worst_phase = 0, worst_phase_ratio = 0, gap = 0, end = 0;
  int gap_at = 0, fill = 0;
};

DecayFigures decay_run(Bench& bench, const char* name, bool exact, int64_t dw) {
  const kudu::Cplx f{kEMax, 0};
  const kudu::PoleCoef fill_coef = exact ? kudu::pole(kTeslaWHalfT, 0) : kudu::PoleCoef{kTeslaWHalfT, 0};
  const kudu::PoleCoef decay_coef = exact ? kudu::pole(kTeslaWHalfT, dw) : kudu::PoleCoef{kTeslaWHalfT, dw};
  DecayFigures fig;
  kudu::Cplx out;
  while (mag(out) < 0.9 * kFs && fig.fill < 100) {
    out = bench.sample(fig.fill == 0, {60000, 40000}, {}, fill_coef, f, -1);
    ++fig.fill;
  }
  fig.v0 = mag(bench.model().state()) * kLsbPerState;
  const double a = kTeslaWHalfT / kEScale, d = dw / kEScale;
  const double first_order_pole = std::hypot(1.0 - a, d);
  kudu::Cplx prev = out;
  for (int k = 1; k <= kMaxSamples; ++k) {
    out = bench.sample(false, {}, {}, decay_coef, f, -1);
    const double exp_env = fig.v0 * std::exp(-a * k);
    const double env = exact ? exp_env : fig.v0 * std::pow(first_order_pole, k);
    fig.worst_env = std::max(fig.worst_env, std::fabs(mag(out) - env));
    fig.worst_exp = std::max(fig.worst_exp, std::fabs(mag(out) - exp_env));
    const double gap = exp_env - mag(out);
    if (std::fabs(gap) > std::fabs(fig.gap)) {
      fig.gap = gap;
      fig.gap_at = k;
    }
    // Phase step on the output: 2^-31 (pole) + 2^-30.5/|v_k| (state rounding)
    // + 2^-17.5 (1/|v_k| + 1/|v_(k-1)|) (output rounding), |v| in full-scale units.
    const double err = std::fabs(wrap_angle(wrap_angle(arg(out) - arg(prev)) - d));
    const double state_fs = mag(bench.model().state()) * std::ldexp(1.0, -(kStateW - 2));
    const double bound = std::ldexp(1.0, -31) + std::pow(2.0, -30.5) / state_fs +
                         std::pow(2.0, -17.5) * (kFs / mag(out) + kFs / mag(prev));
    fig.worst_phase = std::max(fig.worst_phase, err);
    fig.worst_phase_ratio = std::max(fig.worst_phase_ratio, err / bound);
    prev = out;
  }
  fig.end = mag(out);
  std::printf("MEASURED %s_decay_%s v0_lsb=%.1f worst_vs_envelope_lsb=%.3f (%s) worst_vs_exp_lsb=%.3f gap_to_exp_lsb=%.3f "
              "at_k=%d worst_phase_step_err_rad=%.3e phase_err_over_bound=%.3f end_lsb=%.1f samples=%d\n",
              exact ? "exact" : "first", name, fig.v0, fig.worst_env, exact ? "exp(-a k)" : "|E|^k", fig.worst_exp,
              fig.gap, fig.gap_at, fig.worst_phase, fig.worst_phase_ratio, fig.end, kMaxSamples);
  return fig;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  const char* trace_arg = ctx->commandArgsPlusMatch("trace=");
  const char* exp_arg = ctx->commandArgsPlusMatch("decay_exp");
  const char* first_arg = ctx->commandArgsPlusMatch("decay_first");
  const bool decay_exp = exp_arg && std::strlen(exp_arg) > 0;
  const bool decay_first = first_arg && std::strlen(first_arg) > 0;
  std::string trace_path;
  if (trace_arg && std::strlen(trace_arg) > 7) trace_path = trace_arg + 7;  // after "+trace="
  const std::string width_run = "unit_emulator_w" + std::to_string(kStateW);
  const std::string run_name = !trace_path.empty() ? "unit_emulator_dp"
                               : decay_exp        ? "unit_emulator_decay_exp"
                               : decay_first      ? "unit_emulator_decay_first"
                               : kEnvelopeChecks  ? "unit_emulator"
                                                  : width_run;
  kudu_unit::Checker checker(run_name);
  checker.set_kind_cap(4);  // a fault seen in every cycle leaves room for the other kinds' prints
  if (!kEnvelopeChecks && (!trace_path.empty() || decay_exp || decay_first))
    checker.fail_now("+trace, +decay_exp and +decay_first need STATE_W = 32");
  FILE* trace = nullptr;
  if (!trace_path.empty()) {
    trace = std::fopen(trace_path.c_str(), "w");
    if (!trace) checker.fail_now("cannot write %s", trace_path.c_str());
    std::fprintf(trace, "# kudu_emulator RTL output, DATA_W %d, STATE_W %d: TESLA and random sets, both pole forms\n",
                 kDataW, kStateW);
  }

  Bench bench(ctx.get(), checker, trace);
  kudu_cov::arm(ctx.get());
  std::mt19937_64 rng(0x5eed000a);
  bench.reset(3);
  const Stats& st = bench.stats_;

  if (decay_exp || decay_first) {
    // The MAX_SAMPLES decays at detuning 0, +-300 Hz and both ends of the range
    // (exact form), or at 0 and +300 Hz (first-order form).
    struct Case {
      const char* name;
      int64_t dw;
    };
    const std::vector<Case> cases = decay_exp ? std::vector<Case>{{"d0", 0},
                                                                   {"p300hz", kDetune300Hz},
                                                                   {"m300hz", -kDetune300Hz},
                                                                   {"dmin", kEMin},
                                                                   {"dmax", kEMax}}
                                              : std::vector<Case>{{"d0", 0}, {"p300hz", kDetune300Hz}};
    double worst_env = 0, worst_ratio = 0;
    for (const Case& test_case : cases) {
      const DecayFigures fig = decay_run(bench, test_case.name, decay_exp, test_case.dw);
      checker.expect(fig.v0 > 0.9 * kFs && fig.v0 < kFs, "%s: the decay starts near full scale (%.1f)", test_case.name,
                     fig.v0);
      checker.expect(fig.worst_env <= 1.0, "%s: |v_k| within 1 LSB of the %s envelope (%.3f)", test_case.name,
                     decay_exp ? "exp(-a k)" : "|E|^k", fig.worst_env);
      checker.expect(fig.end < 0.01 * fig.v0, "%s: the field really decays", test_case.name);
      if (decay_exp) {
        checker.expect(fig.worst_phase_ratio <= 1.0, "%s: phase step within the bound of 6.7 (%.3f of it)",
                       test_case.name, fig.worst_phase_ratio);
      } else if (test_case.dw == 0) {
        // The first-order gap of 6.4 is a property of that form: |v_0|·a/(2e) near k = 1/a.
        const double a = kTeslaWHalfT / kEScale;
        const double analytic = fig.v0 * a / (2.0 * std::exp(1.0));
        std::printf("MEASURED first_order_gap_property analytic_lsb=%.3f measured_lsb=%.3f at_k=%d\n", analytic,
                    fig.gap, fig.gap_at);
        checker.expect(std::fabs(fig.gap - analytic) <= 1.0, "first-order gap %.3f equals |v_0|·a/(2e) = %.3f",
                       fig.gap, analytic);
      }
      worst_env = std::max(worst_env, fig.worst_env);
      worst_ratio = std::max(worst_ratio, fig.worst_phase_ratio);
    }
    if (decay_exp) {
      std::printf("MEASURED emu_exact_decay_worst_vs_exp_lsb=%.3f (target <= 1)\n", worst_env);
      std::printf("MEASURED emu_exact_phase_step_err_over_bound=%.3f (target <= 1)\n", worst_ratio);
    } else {
      std::printf("MEASURED emu_first_decay_worst_vs_abs_e_pow_k_lsb=%.3f (target <= 1)\n", worst_env);
    }
    checker.expect(st.samples > static_cast<long>(cases.size()) * kMaxSamples, "every decay sample ran");
    return checker.finish(std::to_string(st.samples) + " samples, " + std::to_string(cases.size()) + " decays");
  }

  std::vector<PulseSpec> pulses;
  pulses.push_back(tesla_set(false));
  pulses.push_back(tesla_set(true));
  for (int number = 0; number < 22; ++number) pulses.push_back(random_set(rng, number, (number & 1) == 1));
  pulses.push_back(constant_set(false, 0, "const_first_d0"));
  pulses.push_back(constant_set(false, -kDetune300Hz, "const_first_m300hz"));
  pulses.push_back(constant_set(true, kDetune300Hz, "const_exact_p300hz"));
  pulses.push_back(constant_set(true, 0, "const_exact_d0"));
  pulses.push_back(constant_set(true, kEMin, "const_exact_dmin"));
  pulses.push_back(constant_set(true, kEMax, "const_exact_dmax"));
  if (!trace) {
    // Bit-true mode only: saturation, a pulse repeated back to back, resets in operation.
    for (int number = 0; number < 5; ++number) pulses.push_back(saturating_set(number));
    pulses.push_back(negation_set());
    PulseSpec again = tesla_set(true);
    again.name = "tesla_exact_again";
    again.between = 0;
    pulses.push_back(again);
    PulseSpec cut = random_set(rng, 100, true);
    cut.name = "reset_mid_flattop";
    cut.reset_at = static_cast<int>(cut.desc.fill_len + cut.desc.flat_len / 2);
    pulses.push_back(cut);
    pulses.push_back(random_set(rng, 101, false));
    PulseSpec cut_fill = saturating_set(3);
    cut_fill.name = "reset_in_saturation";
    cut_fill.reset_at = 100;
    pulses.push_back(cut_fill);
    pulses.push_back(tesla_set(false));
    pulses.back().name = "tesla_after_reset";
    pulses.back().decay_check = false;
  }
  for (PulseSpec& spec : pulses) {
    if (trace) spec.between = 0;  // back to back, as the trace format has no gap samples
    bench.run_pulse(spec, rng);
  }
  if (trace) std::fclose(trace);

  std::printf("MEASURED emu_update_cycles=%d (target <= %d)\n", st.max_update, kTargetUpdate);
  std::printf("MEASURED emu_samples=%ld pulses=%ld exact_pulses=%ld firsts=%ld beam_samples=%ld state_sat_samples=%ld "
              "out_sat_samples=%ld neg_only_out_sat=%ld resets=%ld update_min=%d\n",
              st.samples, st.pulses, st.exact_pulses, st.firsts, st.beam_samples, st.state_sat, st.out_sat,
              st.neg_only_out_sat, st.resets, st.min_update);
  std::printf("MEASURED tesla_first_decay_vs_abs_e_pow_k_lsb=%.3f gap_to_exp_lsb=%.3f points=%ld %s\n",
              st.decay_vs_geometric_lsb, st.decay_vs_exp_lsb, st.decay_points,
              kEnvelopeChecks ? "(target <= 1 against |E|^k)" : "(not checked at this STATE_W)");
  const bool covered = st.pulses >= 30 && st.exact_pulses >= 16 && st.beam_samples > 100 &&
                       (trace || (st.state_sat > 10 && st.out_sat > 10 && st.neg_only_out_sat >= 3 && st.resets >= 3));
  checker.expect(covered, "coverage goals: pulses, exact pulses, beam, state and output saturation, IF negation clip, resets");
  checker.expect(st.max_update > 0 && st.max_update <= kTargetUpdate, "update ends within %d cycles (%d)", kTargetUpdate,
                 st.max_update);
  if (!trace) {
    checker.expect(st.decay_points > 100, "the TESLA decay ran");
    if (kEnvelopeChecks)
      checker.expect(st.decay_vs_geometric_lsb <= 1.0, "first-order TESLA decay within 1 LSB of |E|^k (%.3f)",
                     st.decay_vs_geometric_lsb);
  }
  return checker.finish(std::to_string(st.samples) + " samples in " + std::to_string(st.pulses) + " pulses, update " +
                        std::to_string(st.max_update) + " cycles");
}
