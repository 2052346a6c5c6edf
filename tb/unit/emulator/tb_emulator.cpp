// Unit test of kudu_emulator against kudu::Emulator bit for bit: the TESLA set and
// random sets over fill, flattop and decay, beam window, state clear at a pulse's
// first sample, pulses back to back, state saturation, reset in operation; update
// time; decay envelopes (TESLA, and a host-programmed exact-exponential decay).
// With +trace=<file> it also writes the RTL's output trace for the double-precision
// check (TESLA and random sets only). STATE_W is a build parameter (TB_STATE_W, with
// the same -GSTATE_W); the envelope checks hold at the default 32 only.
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
#include "verilated.h"
#include "coverage_write.h"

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
constexpr int kSampleDiv = 128;            // upd_i every 128 cycles
constexpr int kTargetUpdate = 64;          // the specification's emulator update bound
constexpr long kWatchdogCycles = 20000000;  // the test needs about 9 million
constexpr int64_t kTeslaWHalfT = 23423913;  // 2π·217 Hz·1 µs in E format (LSB 2^-34)
constexpr double kTeslaHalfBw = 2 * M_PI * 217.0 * 1e-6;  // physical omega_half*T, 217 Hz at 1 us
constexpr double kLsbPerState = 1.0 / (1 << (kStateW - 2 - kDataW + 1));  // output LSB per state LSB

int64_t sx(uint32_t raw) { return kudu::sign_extend(raw, kDataW); }
uint32_t bits(int64_t value) { return static_cast<uint32_t>(value) & kMask; }

// One pulse of the emulator's input stream.
struct PulseSpec {
  std::string name;
  kudu::Descriptor desc;       // w_half_t, f, detune_start, slopes, lengths, ub, ub window
  kudu::Cplx u_fill, u_flat;   // drive levels (DATA_W units)
  int drive_noise = 0;         // uniform ± noise on the drive per sample
  int between = 0;             // samples with u = 0 after decay, before the next pulse
  int reset_at = -1;           // sample index at which rst_ni falls (-1: none)
  bool to_trace = false;       // goes to the double-precision trace
  bool decay_check = false;    // check the decay envelope
  double exp_rate = 0;         // > 0: check the decay against |v_0|·exp(-exp_rate·k)
};

struct Stats {
  long samples = 0, pulses = 0, firsts = 0, beam_samples = 0, state_sat = 0, out_sat = 0, resets = 0;
  int max_update = 0, min_update = 1 << 30;
  double decay_vs_exp_lsb = 0, decay_vs_geometric_lsb = 0, model_decay_vs_exp_lsb = 0;
  long decay_points = 0;
  // Decay of the host-rule pulse against the physical exponential.
  double host_rule_vs_exp_lsb = 0, model_host_rule_vs_exp_lsb = 0;
  double host_rule_v0_lsb = 0, host_rule_last_lsb = 0;
  long host_rule_points = 0;
};

class Harness {
 public:
  Harness(VerilatedContext* ctx, FILE* trace) : dut_(new Vkudu_emulator(ctx)), model_(cfg()), trace_(trace) {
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

  void expect(bool ok, const char* what) {
    ++checks_;
    if (!ok && ++fails_ <= 15) std::printf("FAIL cycle %ld (%s, sample %ld): %s\n", cycle_, pulse_name_.c_str(), index_, what);
  }

  void reset(int hold) {
    dut_->rst_ni = 0;
    dut_->upd_i = 0;
    dut_->eval();
    for (int iter = 0; iter < hold; ++iter) {
      clock();
      expect(!dut_->v_valid_o, "no v_valid_o in reset");
    }
    dut_->rst_ni = 1;
    dut_->eval();
    model_.reset();
    detuning_.reset();
    want_if_ = 0;
    expect(dut_->if_o == 0 && !dut_->v_valid_o && !dut_->busy_o, "after reset: if_o zero, idle");
    ++stats_.resets;
  }

  void run_pulse(const PulseSpec& spec, std::mt19937_64& rng) {
    const kudu::Descriptor& d = spec.desc;
    pulse_name_ = spec.name;
    ++stats_.pulses;
    const int n_tab = static_cast<int>(d.n_tab()), n_all = static_cast<int>(d.n_all());
    if (trace_ && spec.to_trace) {
      std::fprintf(trace_, "pulse %s\n", spec.name.c_str());
      std::fprintf(trace_, "param data_w %d\nparam state_w %d\nparam w_half_t %lld\nparam f_re %lld\nparam f_im %lld\n",
                   kDataW, kStateW, (long long)d.w_half_t, (long long)d.f.re, (long long)d.f.im);
      std::fprintf(trace_, "param detune_start %lld\nparam fill_slope %lld\nparam flat_slope %lld\n",
                   (long long)d.detune_start, (long long)d.fill_slope, (long long)d.flat_slope);
      std::fprintf(trace_, "param fill_len %u\nparam flat_len %u\nparam decay_len %u\n", d.fill_len, d.flat_len,
                   d.decay_len);
    }
    // The active set is loaded before the first sample: parameters on the pins from here.
    params_ = d;
    double decay_v0 = 0, decay_pole = 0, exp_v0 = 0;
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
      if (k == spec.reset_at) {
        sample(first, drive, beam, detuning_.dw(), 10 + k % 30);
        return;
      }
      if (spec.exp_rate > 0 && k == n_tab) {
        // |v_0| at full state precision, before the first decay update.
        const kudu::Cplx s = model_.state();
        exp_v0 = std::hypot(static_cast<double>(s.re), static_cast<double>(s.im)) * kLsbPerState;
        stats_.host_rule_v0_lsb = exp_v0;
      }
      if (spec.decay_check && k == n_tab) {
        // |v_0| at full state precision, and the pole of the decay (u = 0, detuning held).
        const kudu::Cplx s = model_.state();
        decay_v0 = std::hypot(static_cast<double>(s.re), static_cast<double>(s.im)) * kLsbPerState;
        const double a = d.w_half_t * std::ldexp(1.0, -34), dwt = detuning_.dw() * std::ldexp(1.0, -34);
        decay_pole = std::hypot(1.0 - a, dwt);
      }
      const kudu::Cplx got = sample(first, drive, beam, detuning_.dw(), -1);
      if (trace_ && spec.to_trace && in_pulse)
        std::fprintf(trace_, "s %d %lld %lld %lld %lld %lld %lld\n", k, (long long)drive.re, (long long)drive.im,
                     (long long)beam.re, (long long)beam.im, (long long)got.re, (long long)got.im);
      if (spec.decay_check && k >= n_tab && k < n_all) {
        const int j = k - n_tab + 1;  // decay updates so far
        const double a = d.w_half_t * std::ldexp(1.0, -34);
        const double mag = std::hypot(static_cast<double>(got.re), static_cast<double>(got.im));
        const kudu::Cplx mo = model_.out();
        const double model_mag = std::hypot(static_cast<double>(mo.re), static_cast<double>(mo.im));
        const double exp_env = decay_v0 * std::exp(-a * j);
        const double geo_env = decay_v0 * std::pow(decay_pole, j);
        stats_.decay_vs_exp_lsb = std::max(stats_.decay_vs_exp_lsb, std::fabs(mag - exp_env));
        stats_.model_decay_vs_exp_lsb = std::max(stats_.model_decay_vs_exp_lsb, std::fabs(model_mag - exp_env));
        stats_.decay_vs_geometric_lsb = std::max(stats_.decay_vs_geometric_lsb, std::fabs(mag - geo_env));
        ++stats_.decay_points;
      }
      if (spec.exp_rate > 0 && k >= n_tab && k < n_all) {
        // The expected envelope is the continuous decay of the specification's
        // physical omega_half*T, not anything derived from the programmed word.
        const int j = k - n_tab + 1;
        const double want = exp_v0 * std::exp(-spec.exp_rate * j);
        const double mag = std::hypot(static_cast<double>(got.re), static_cast<double>(got.im));
        const kudu::Cplx mo = model_.out();
        const double model_mag = std::hypot(static_cast<double>(mo.re), static_cast<double>(mo.im));
        stats_.host_rule_vs_exp_lsb = std::max(stats_.host_rule_vs_exp_lsb, std::fabs(mag - want));
        stats_.model_host_rule_vs_exp_lsb =
            std::max(stats_.model_host_rule_vs_exp_lsb, std::fabs(model_mag - want));
        stats_.host_rule_last_lsb = mag;
        ++stats_.host_rule_points;
      }
    }
  }

  long checks_ = 0, fails_ = 0;
  Stats stats_;

 private:
  void clock() {
    dut_->contextp()->timeInc(1);
    dut_->clk_i = 1;
    dut_->eval();
    dut_->contextp()->timeInc(1);
    dut_->clk_i = 0;
    dut_->eval();
    if (++cycle_ > kWatchdogCycles) {
      std::printf("RESULT FAIL unit_emulator: watchdog after %ld cycles\n", cycle_);
      std::exit(1);
    }
  }

  // One sample period starting with upd_i; returns the RTL's rounded output.
  kudu::Cplx sample(bool first, const kudu::Cplx& drive, const kudu::Cplx& beam, int64_t dw, int reset_offset) {
    const int phase = phase_;
    phase_ = (phase_ + 1) & 3;
    // Model: the update of this sample, the output and the IF sample for the next tick's phase.
    const kudu::Cplx prev_state = model_.state();
    model_.update(params_, dw, drive, beam, first);
    const kudu::Cplx want = model_.out();
    const int64_t want_if = model_.if_sample((phase + 1) & 3);
    const kudu::Cplx st = model_.state();
    const int64_t state_max = (int64_t{1} << (kStateW - 1)) - 1;
    if (std::llabs(st.re) >= state_max || std::llabs(st.im) >= state_max) ++stats_.state_sat;
    if (std::llabs(want.re) >= kFs - 1 || std::llabs(want.im) >= kFs - 1) ++stats_.out_sat;
    ++stats_.samples;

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
      // Parameters and detuning are stable through the update.
      dut_->w_half_t_i = static_cast<uint32_t>(params_.w_half_t);
      dut_->f_re_i = static_cast<uint32_t>(params_.f.re);
      dut_->f_im_i = static_cast<uint32_t>(params_.f.im);
      dut_->dw_i = static_cast<uint32_t>(dw);
      dut_->eval();
      if (upd) {
        expect(!dut_->busy_o, "idle when upd_i comes");
        expect(sx(dut_->if_o) == want_if_, "if_o held from the last update to the next upd_i");
      }
      if (dut_->v_valid_o) {
        expect(!seen, "one v_valid_o per update");
        if (!seen && offset > 0) {
          seen = true;
          stats_.max_update = std::max(stats_.max_update, offset);
          stats_.min_update = std::min(stats_.min_update, offset);
          got = {sx(dut_->v_re_o), sx(dut_->v_im_o)};
          const bool ok = got == want && sx(dut_->if_o) == want_if;
          expect(got == want, "v_re_o/v_im_o equal kudu::Emulator out()");
          expect(sx(dut_->if_o) == want_if, "if_o is the up-conversion for the next tick's phase");
          if (!ok && fails_ <= 15)
            std::printf("     in: first=%d phase=%d u=%lld%+lldi ub=%lld%+lldi dw=%lld a=%lld F=%lld%+lldi prev_state=%lld%+lldi\n"
                        "     expected v=%lld%+lldi if=%lld, got v=%lld%+lldi if=%lld\n",
                        first, phase, (long long)drive.re, (long long)drive.im, (long long)beam.re, (long long)beam.im,
                        (long long)dw, (long long)params_.w_half_t, (long long)params_.f.re, (long long)params_.f.im,
                        (long long)prev_state.re, (long long)prev_state.im, (long long)want.re, (long long)want.im,
                        (long long)want_if, (long long)got.re, (long long)got.im, (long long)sx(dut_->if_o));
        }
      } else if (seen) {
        expect(!dut_->busy_o, "busy_o low after v_valid_o");
        expect(sx(dut_->if_o) == want_if, "if_o held after the update");
      }
      clock();
    }
    expect(seen, "v_valid_o within the sample period");
    want_if_ = want_if;
    return got;
  }

  std::unique_ptr<Vkudu_emulator> dut_;
  kudu::Emulator model_;
  kudu::Detuning detuning_;
  kudu::Descriptor params_;
  FILE* trace_;
  std::mt19937 rng_{0x5eed0099};
  std::string pulse_name_;
  long cycle_ = 0, index_ = 0;
  int phase_ = 0;
  int64_t want_if_ = 0;
};

// The TESLA set: ω½T = 2π·217 Hz·1 µs, F = 2·ω½T (real), drive 0.8 FS in fill and
// 0.4 FS in flattop so |v| settles near 0.8 FS; broken-line detuning +50 Hz to
// -100 Hz over the fill, to -300 Hz over the flattop; beam in the flattop.
PulseSpec tesla_set() {
  PulseSpec p;
  p.name = "tesla";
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
  p.decay_check = true;
  return p;
}

// A random physical set: ω½T from 0.3 to 20 times TESLA, |F| = g·ω½T with a random
// phase, drive chosen so |v| stays in 0.5..0.9 FS, moderate detuning and slopes.
PulseSpec random_set(std::mt19937_64& rng, int number) {
  auto uniform = [&](double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng); };
  auto ilen = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
  PulseSpec p;
  p.name = "random" + std::to_string(number);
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

// Sets that drive the state into saturation (|v| beyond 2 in Q2.30) and the output to its rails.
PulseSpec saturating_set(int number) {
  PulseSpec p;
  p.name = "saturate" + std::to_string(number);
  p.desc.w_half_t = number == 2 ? 0 : kTeslaWHalfT / 4;
  const int64_t big = (int64_t{1} << 31) - 1;  // F just below 2^-3
  p.desc.f = number == 0 ? kudu::Cplx{big, 0} : (number == 1 ? kudu::Cplx{-big, -big} : kudu::Cplx{0, big});
  p.desc.detune_start = number == 1 ? 30000000 : 0;
  p.desc.fill_len = 60;
  p.desc.flat_len = 60;
  p.desc.decay_len = 200;
  p.u_fill = {kFs - 1, number == 1 ? -kFs : kFs - 1};
  p.u_flat = {-kFs, -kFs};
  p.between = 2;
  return p;
}

// The host programs w_half_t so that Eq. (3)'s pole 1 - w_half_t equals
// exp(-omega_half*T) of the TESLA cavity (217 Hz, T = 1 us): with zero detuning
// the recursion then decays as the continuous exponential, not only to first
// order. F = 2·w_half_t, drive 0.8 FS for ln 2 / (omega_half*T) = 508 samples
// fills to 0.8 FS, 0.4 FS holds it there, then a decay of 5000 samples takes
// the field down by a factor of about 900.
PulseSpec host_rule_decay_set() {
  PulseSpec p;
  p.name = "host_rule_decay";
  p.desc.w_half_t = std::llround(std::ldexp(1.0, 34) * -std::expm1(-kTeslaHalfBw));
  p.desc.f = {2 * p.desc.w_half_t, 0};
  p.desc.detune_start = 0;
  p.desc.fill_slope = 0;
  p.desc.flat_slope = 0;
  p.desc.fill_len = 508;
  p.desc.flat_len = 200;
  p.desc.decay_len = 5000;
  p.desc.ub_start = 0;
  p.desc.ub_len = 0;
  p.u_fill = {104858, 0};
  p.u_flat = {52429, 0};
  p.between = 2;
  p.exp_rate = kTeslaHalfBw;
  return p;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  const char* trace_arg = ctx->commandArgsPlusMatch("trace=");
  // +decay_exp: also require the TESLA decay within 1 LSB of |v_0|·exp(-w_half·kT).
  // Eq. (3)'s pole (1 - w_half·T) + i·dw·T meets that only to first order, so this
  // criterion is kept as its own run; the default run checks the exact discrete
  // envelope |v_0|·|E|^k within 1 LSB.
  const char* exp_arg = ctx->commandArgsPlusMatch("decay_exp");
  const bool require_exp = exp_arg && std::strlen(exp_arg) > 0;
  std::string trace_path;
  if (trace_arg && std::strlen(trace_arg) > 7) trace_path = trace_arg + 7;  // after "+trace="
  FILE* trace = nullptr;
  if (!trace_path.empty()) {
    trace = std::fopen(trace_path.c_str(), "w");
    if (!trace) {
      std::printf("RESULT FAIL unit_emulator_dp: cannot write %s\n", trace_path.c_str());
      return 1;
    }
    std::fprintf(trace, "# kudu_emulator RTL output, DATA_W %d, STATE_W %d: TESLA set and random sets\n", kDataW, kStateW);
  }
  const std::string width_run = "unit_emulator_w" + std::to_string(kStateW);
  if (!kEnvelopeChecks && (trace || require_exp)) {
    std::printf("RESULT FAIL %s: +trace and +decay_exp need STATE_W = 32\n", width_run.c_str());
    return 1;
  }
  const char* run_name = trace ? "unit_emulator_dp"
                               : (require_exp ? "unit_emulator_decay_exp"
                                              : (kEnvelopeChecks ? "unit_emulator" : width_run.c_str()));

  Harness harness(ctx.get(), trace);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h).
  kudu_cov::arm(ctx.get());
  std::mt19937_64 rng(0x5eed000a);
  harness.reset(3);

  std::vector<PulseSpec> pulses;
  pulses.push_back(tesla_set());
  for (int number = 0; number < 22; ++number) pulses.push_back(random_set(rng, number));
  if (!trace) {
    // Bit-true mode only: saturation, a pulse repeated back to back, resets in operation.
    for (int number = 0; number < 3; ++number) pulses.push_back(saturating_set(number));
    PulseSpec again = tesla_set();
    again.name = "tesla_again";
    again.between = 0;
    again.decay_check = false;
    pulses.push_back(again);
    PulseSpec cut = random_set(rng, 100);
    cut.name = "reset_mid_flattop";
    cut.reset_at = static_cast<int>(cut.desc.fill_len + cut.desc.flat_len / 2);
    pulses.push_back(cut);
    pulses.push_back(random_set(rng, 101));
    PulseSpec cut_fill = saturating_set(0);
    cut_fill.name = "reset_in_saturation";
    cut_fill.reset_at = 100;
    pulses.push_back(cut_fill);
    pulses.push_back(tesla_set());
    pulses.back().name = "tesla_after_reset";
    pulses.back().decay_check = false;
    // Last, so every pulse before it sees the same inputs as without it.
    pulses.push_back(host_rule_decay_set());
  }
  for (PulseSpec& spec : pulses) {
    if (trace) spec.between = 0;  // back to back, as the trace format has no gap samples
    harness.run_pulse(spec, rng);
  }
  if (trace) std::fclose(trace);

  const Stats& st = harness.stats_;
  std::printf("MEASURED emu_update_cycles=%d (target <= %d)\n", st.max_update, kTargetUpdate);
  std::printf("MEASURED emu_samples=%ld pulses=%ld firsts=%ld beam_samples=%ld state_sat_samples=%ld out_sat_samples=%ld resets=%ld update_min=%d\n",
              st.samples, st.pulses, st.firsts, st.beam_samples, st.state_sat, st.out_sat, st.resets, st.min_update);
  const char* envelope_target = kEnvelopeChecks ? "(target <= 1)" : "(not checked at this STATE_W)";
  std::printf("MEASURED tesla_decay_vs_exp_lsb=%.3f model_decay_vs_exp_lsb=%.3f tesla_decay_vs_geometric_lsb=%.3f points=%ld %s\n",
              st.decay_vs_exp_lsb, st.model_decay_vs_exp_lsb, st.decay_vs_geometric_lsb, st.decay_points,
              envelope_target);
  if (!trace) {
    std::printf("MEASURED host_rule_decay_vs_exp_lsb=%.3f %s model=%.3f w_half_t=%lld v0=%.1f last=%.1f points=%ld\n",
                st.host_rule_vs_exp_lsb, envelope_target, st.model_host_rule_vs_exp_lsb,
                (long long)host_rule_decay_set().desc.w_half_t, st.host_rule_v0_lsb, st.host_rule_last_lsb,
                st.host_rule_points);
  }
  // The host-rule decay must start near 0.8 FS and really decay, or the check
  // would be vacuous.
  const bool host_rule_real = st.host_rule_points == 5000 && st.host_rule_v0_lsb > 0.75 * kFs &&
                              st.host_rule_v0_lsb < 0.85 * kFs && st.host_rule_last_lsb < 0.01 * st.host_rule_v0_lsb;
  const bool host_rule_ok = trace || (host_rule_real && (!kEnvelopeChecks || st.host_rule_vs_exp_lsb <= 1.0));
  const bool covered = st.pulses >= 21 && st.beam_samples > 100 && (trace || (st.state_sat > 10 && st.resets >= 3));
  const bool update_ok = st.max_update > 0 && st.max_update <= kTargetUpdate;
  // The envelope check belongs to the bit-true run; the trace run leaves the
  // comparison with double precision to the dp check.
  const bool exp_ok = !require_exp || st.decay_vs_exp_lsb <= 1.0;
  const bool decay_ok =
      trace || (st.decay_points > 100 && (!kEnvelopeChecks || (exp_ok && st.decay_vs_geometric_lsb <= 1.0)));
  const bool pass = harness.fails_ == 0 && covered && update_ok && decay_ok && host_rule_ok;
  std::printf("RESULT %s %s: %ld checks, %ld samples in %ld pulses, update %d cycles, %ld failures%s%s%s%s\n",
              pass ? "PASS" : "FAIL", run_name, harness.checks_, st.samples, st.pulses, st.max_update, harness.fails_,
              covered ? "" : ", coverage goals missed", update_ok ? "" : ", update time above target",
              decay_ok ? "" : ", decay envelope beyond 1 LSB",
              host_rule_ok ? "" : ", host-rule decay beyond 1 LSB of exp(-w_half*kT)");
  kudu_cov::write();
  return pass ? 0 : 1;
}
