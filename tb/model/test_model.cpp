// Self-checks of the bit-true model against the specification: TESLA decay,
// guard-bit stall, controller saturation, saturation corners, detector inverse,
// descriptor coding and validation, the pulse phasing of Model::tick, the exact
// pole's accuracy and decay, the first-order gap, emulator saturation flags,
// abort timing, and the pole form, statistics and monitor of Model::tick.
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "kudu_model.h"

using kudu::Cplx;

namespace {

constexpr int kDataW = 18;
constexpr int64_t kMax18 = 131071;   // 2^17 - 1
constexpr int64_t kMin18 = -131072;  // -2^17
constexpr int64_t kOneQ3 = 32768;    // 1.0 in Q3.15 (C, D)
constexpr int64_t kOneQ9 = 512;      // 1.0 in Q9.9 (GAIN)
constexpr int64_t kTeslaWHalfT = 23423913;  // 2*pi*217 Hz*1 us in E format
constexpr double kEScale = 17179869184.0;   // 2^34
constexpr long kStepBudget = 2000000;       // watchdog over all emulator and model steps

int g_checks = 0;
int g_failures = 0;
long g_steps = 0;

void check(bool condition, const std::string& what) {
  ++g_checks;
  if (!condition) {
    ++g_failures;
    if (g_failures <= 40) std::printf("FAIL: %s\n", what.c_str());
  }
}

std::string str(const Cplx& value) {
  return "(" + std::to_string(value.re) + ", " + std::to_string(value.im) + ")";
}

void check_eq(const Cplx& got, const Cplx& want, const std::string& what) {
  check(got == want, what + ": got " + str(got) + " want " + str(want));
}

void check_eq(int64_t got, int64_t want, const std::string& what) {
  check(got == want, what + ": got " + std::to_string(got) + " want " + std::to_string(want));
}

// Watchdog: every emulator update and model tick counts; a runaway loop fails the run.
bool watchdog() {
  if (++g_steps > kStepBudget) {
    std::printf("FAIL: watchdog, more than %ld steps\n", kStepBudget);
    std::printf("RESULT FAIL model_selfcheck: watchdog\n");
    std::exit(1);
  }
  return true;
}

double magnitude(const Cplx& value) { return std::hypot(static_cast<double>(value.re), static_cast<double>(value.im)); }

kudu::Descriptor tesla_desc(double f_scale, double f_phase) {
  kudu::Descriptor desc;
  desc.w_half_t = kTeslaWHalfT;
  const double w_half_t = static_cast<double>(kTeslaWHalfT) / kEScale;
  desc.f.re = std::llround(f_scale * w_half_t * std::cos(f_phase) * kEScale);
  desc.f.im = std::llround(f_scale * w_half_t * std::sin(f_phase) * kEScale);
  return desc;
}

// Fills the emulator with constant drive for fill_len samples, zero detuning.
void fill(kudu::Emulator& emu, const kudu::Descriptor& desc, const Cplx& drive, int fill_len) {
  for (int k = 0; k < fill_len && watchdog(); ++k) emu.update(desc, 0, drive, Cplx{}, k == 0);
}

// ---------------------------------------------------------------------------
// (1) TESLA decay follows |v_0|·exp(-w_half k T)
// ---------------------------------------------------------------------------
// Eq. (3) with E = 1 - w_half T decays as (1 - w_half T)^k, which is Eq. (9)'s
// (*Superconducting cavity driving with FPGA controller*, section 3)
// exp(-w_half k T) only to first order: the two differ by |v_0|·w_half T/(2e) at
// most (about 0.68e-4 |v_0| here). The 1-LSB check therefore runs against the exact
// decay of Eq. (3) at full amplitude and against exp(-w_half k T) itself at an
// amplitude where that first-order gap is about a quarter LSB; the full-amplitude
// gap to exp() is measured and held to its analytic bound.
void test_decay() {
  const kudu::Config cfg{kDataW, 32};
  const double w_half_t = static_cast<double>(kTeslaWHalfT) / kEScale;
  const double state_per_lsb = 8192.0;  // 2^(SF - N + 1) at STATE_W = 32
  struct Case {
    const char* name;
    int64_t drive;
    bool check_exp;
  };
  const Case cases[] = {{"full", 96000, false}, {"low", 1000, true}};
  for (const Case& test_case : cases) {
    kudu::Emulator emu(cfg);
    emu.reset();
    const kudu::Descriptor desc = tesla_desc(1.0, 0.7);
    fill(emu, desc, Cplx{test_case.drive, -test_case.drive / 3}, 4000);
    const int decay_len = 12000;
    double v0 = 0.0;
    double worst_discrete = 0.0;
    double worst_exp = 0.0;
    double last_mag = 0.0;
    for (int k = 0; k < decay_len && watchdog(); ++k) {
      emu.update(desc, 0, Cplx{}, Cplx{}, false);
      if (k == 0) v0 = magnitude(emu.state()) / state_per_lsb;
      const double mag = magnitude(emu.out());
      worst_discrete = std::fmax(worst_discrete, std::fabs(mag - v0 * std::pow(1.0 - w_half_t, k)));
      worst_exp = std::fmax(worst_exp, std::fabs(mag - v0 * std::exp(-w_half_t * k)));
      last_mag = mag;
    }
    const double gap_bound = v0 * w_half_t / (2.0 * std::exp(1.0));
    std::printf("MEASURED decay_%s v0_lsb=%.1f worst_vs_eq3_lsb=%.3f worst_vs_exp_lsb=%.3f "
                "first_order_gap_bound_lsb=%.3f end_lsb=%.3f\n",
                test_case.name, v0, worst_discrete, worst_exp, gap_bound, last_mag);
    check(v0 > 100.0, std::string("decay ") + test_case.name + ": filled state is not trivially small");
    check(worst_discrete <= 1.0, std::string("decay ") + test_case.name + ": within 1 LSB of Eq. (3)");
    check(worst_exp <= gap_bound + 1.0,
          std::string("decay ") + test_case.name + ": exp() gap within its first-order bound + 1 LSB");
    if (test_case.check_exp) {
      check(worst_exp <= 1.0, std::string("decay ") + test_case.name + ": within 1 LSB of exp(-w k T)");
    }
    check(last_mag <= 1.0, std::string("decay ") + test_case.name + ": decays below 1 LSB");
  }
}

// ---------------------------------------------------------------------------
// (2) decay_stall: state LSB equal to the output LSB stalls at 0.5/w_half T
// ---------------------------------------------------------------------------
double stall_level(int state_w) {
  const kudu::Config cfg{kDataW, state_w};
  kudu::Emulator emu(cfg);
  emu.reset();
  const kudu::Descriptor desc = tesla_desc(1.0, 0.0);  // real F, real drive: v stays on the I axis
  fill(emu, desc, Cplx{90000, 0}, 4000);
  Cplx previous = emu.state();
  int unchanged = 0;
  const int settle = 3000;
  for (int k = 0; k < 60000 && unchanged < settle && watchdog(); ++k) {
    emu.update(desc, 0, Cplx{}, Cplx{}, false);
    unchanged = emu.state() == previous ? unchanged + 1 : 0;
    previous = emu.state();
  }
  check(unchanged >= settle, "decay_stall state_w=" + std::to_string(state_w) + ": settles");
  return magnitude(emu.out());
}

void test_decay_stall() {
  const double w_half_t = static_cast<double>(kTeslaWHalfT) / kEScale;
  const double expected = 0.5 / w_half_t;
  const double level19 = stall_level(19);
  const double level32 = stall_level(32);
  std::printf("MEASURED decay_stall_lsb state_w=19 %.1f\n", level19);
  std::printf("MEASURED decay_stall_lsb state_w=32 %.1f\n", level32);
  check(std::fabs(level19 - expected) <= 0.02 * expected,
        "decay_stall: 19-bit state stalls near 0.5/w_half T = " + std::to_string(expected));
  check(level32 <= 1.0, "decay_stall: 32-bit state decays below 1 LSB");
}

// ---------------------------------------------------------------------------
// (3) Controller saturation at GAIN = +-250 and |GAIN| = 250
// ---------------------------------------------------------------------------
int64_t clamp18(int64_t value) { return value > kMax18 ? kMax18 : (value < kMin18 ? kMin18 : value); }

int sign(int64_t value) { return (value > 0) - (value < 0); }

void test_gain_saturation() {
  const kudu::Config cfg{kDataW, 32};
  kudu::Descriptor desc;
  desc.fb_en = true;
  desc.c = Cplx{kOneQ3, 0};
  struct Case {
    const char* name;
    Cplx gain;
    int64_t d_re;
  };
  // 250 at 1/512 is 128000; 250·exp(i·pi/3) is (125, 216.506) = (64000, 110851).
  const Case cases[] = {{"gain+250", {128000, 0}, kOneQ3},
                        {"gain-250", {-128000, 0}, kOneQ3},
                        {"gain+250,D=-1", {128000, 0}, -kOneQ3},
                        {"gain250@60deg", {64000, 110851}, kOneQ3}};
  for (const Case& test_case : cases) {
    desc.d = Cplx{test_case.d_re, 0};
    int wraps = 0;
    int clipped = 0;
    int sat_missing = 0;
    int wrong_value = 0;
    for (int64_t sp = kMin18; sp <= kMax18; sp += 37) {
      kudu::TableEntry entry;
      entry.sp = Cplx{sp, 0};
      entry.gain = test_case.gain;
      // The detector reads zero, so the error is the set-point itself.
      const kudu::CtrlResult result = kudu::controller(cfg, desc, entry, Cplx{0, 0});
      // Spec: g = round(GAIN·e, 9); w = sat(g); u = sat(round(D·w, 15)) with D = +-1.
      const int64_t g_re = (test_case.gain.re * sp + 256) >> 9;
      const int64_t g_im = (test_case.gain.im * sp + 256) >> 9;
      const int64_t w_re = clamp18(g_re);
      const int64_t w_im = clamp18(g_im);
      const int64_t u_re = clamp18(test_case.d_re > 0 ? w_re : -w_re);
      const int64_t u_im = clamp18(test_case.d_re > 0 ? w_im : -w_im);
      if (result.u != Cplx{u_re, u_im}) ++wrong_value;
      // Never wraps: the drive has the sign of D·GAIN·e in each component.
      const int want_sign_re = sign(g_re) * sign(test_case.d_re);
      const int want_sign_im = sign(g_im) * sign(test_case.d_re);
      if (sign(result.u.re) != want_sign_re || sign(result.u.im) != want_sign_im) ++wraps;
      const bool beyond = g_re > kMax18 || g_re < kMin18 || g_im > kMax18 || g_im < kMin18;
      if (beyond) {
        ++clipped;
        // Full scale is |u| >= 2^17 - 1: D = -1 maps w = 2^17 - 1 onto -(2^17 - 1).
        const bool full_re = g_re > kMax18 || g_re < kMin18 ? (result.u.re >= kMax18 || result.u.re <= -kMax18) : true;
        const bool full_im = g_im > kMax18 || g_im < kMin18 ? (result.u.im >= kMax18 || result.u.im <= -kMax18) : true;
        if (!full_re || !full_im || !result.sat) ++sat_missing;
      }
      // Above 1/250 of full scale the real-GAIN cases must clip.
      if (test_case.gain.im == 0 && (sp > 600 || sp < -600) && !beyond) ++sat_missing;
    }
    std::printf("MEASURED gain_saturation %s clipped_points=%d wraps=%d\n", test_case.name, clipped, wraps);
    check(clipped > 1000, std::string(test_case.name) + ": the sweep reaches saturation");
    check(wraps == 0, std::string(test_case.name) + ": drive never wraps");
    check(sat_missing == 0, std::string(test_case.name) + ": clipped drive at full scale with sat flag");
    check(wrong_value == 0, std::string(test_case.name) + ": drive equals the spec's integer result");
  }
  // Full-scale error of both signs at GAIN = 250: exact full-scale drive.
  desc.d = Cplx{kOneQ3, 0};
  kudu::TableEntry entry;
  entry.gain = Cplx{128000, 0};
  entry.sp = Cplx{kMax18, kMin18};
  kudu::CtrlResult result = kudu::controller(cfg, desc, entry, Cplx{0, 0});
  check_eq(result.u, Cplx{kMax18, kMin18}, "gain 250 at +-full-scale error");
  check(result.sat, "gain 250 at full-scale error sets sat");
}

// ---------------------------------------------------------------------------
// (4) Saturation corners, each against hand-computed integers
// ---------------------------------------------------------------------------
void test_corners() {
  const kudu::Config cfg{kDataW, 32};
  kudu::Descriptor desc;
  kudu::TableEntry none;

  // y: C = -4, x = -1: (-131072)(-131072) = 2^34, round by 15 -> 2^19 -> 131071.
  desc.c = Cplx{kMin18, 0};
  kudu::CtrlResult result = kudu::controller(cfg, desc, none, Cplx{kMin18, 0});
  check_eq(result.y, Cplx{kMax18, 0}, "y clips high");
  check(result.sat, "y clip sets sat");
  // y: C = -4, x = 131071: -17179738112 -> -524284 -> -131072.
  result = kudu::controller(cfg, desc, none, Cplx{kMax18, 0});
  check_eq(result.y, Cplx{kMin18, 0}, "y clips low");
  // y in range at C = 1: no saturation, exact copy.
  desc.c = Cplx{kOneQ3, 0};
  result = kudu::controller(cfg, desc, none, Cplx{kMin18, kMax18});
  check_eq(result.y, Cplx{kMin18, kMax18}, "y at C = 1 passes full scale");
  check(!result.sat, "y at C = 1 does not saturate");
  // Round half up: C = 2^-15, x = (16384, -16384): 16384/32768 = 0.5 -> 1; -0.5 -> 0.
  desc.c = Cplx{1, 0};
  result = kudu::controller(cfg, desc, none, Cplx{16384, -16384});
  check_eq(result.y, Cplx{1, 0}, "y rounds half up");
  // Complex product: C = (0, 1.0), x = (1000, 2000): y = (-2000, 1000).
  desc.c = Cplx{0, kOneQ3};
  result = kudu::controller(cfg, desc, none, Cplx{1000, 2000});
  check_eq(result.y, Cplx{-2000, 1000}, "y complex product");

  // e: SP = (-131072, 131071), y = (1, -1): SP - y = (-131073, 131072) clips.
  desc.c = Cplx{kOneQ3, 0};
  desc.fb_en = true;
  kudu::TableEntry entry;
  entry.sp = Cplx{kMin18, kMax18};
  result = kudu::controller(cfg, desc, entry, Cplx{1, -1});
  check_eq(result.e, Cplx{kMin18, kMax18}, "e clips");
  check_eq(result.u, Cplx{0, 0}, "e clip with GAIN 0 gives u = 0");
  check(result.sat, "e clip sets sat");
  // e is zero with feedback off whatever the set-point.
  desc.fb_en = false;
  result = kudu::controller(cfg, desc, entry, Cplx{1, -1});
  check_eq(result.e, Cplx{0, 0}, "e zero with fb_en clear");
  check(!result.sat, "no sat with fb_en clear and y in range");

  // w: GAIN = 1, e = (98304, -98304), FF = same: g + FF = (196608, -196608) clips.
  desc.fb_en = true;
  desc.ff_en = true;
  desc.d = Cplx{kOneQ3, 0};
  entry.sp = Cplx{98304, -98304};
  entry.gain = Cplx{kOneQ9, 0};
  entry.ff = Cplx{98304, -98304};
  result = kudu::controller(cfg, desc, entry, Cplx{0, 0});
  check_eq(result.w, Cplx{kMax18, kMin18}, "w clips");
  check_eq(result.u, Cplx{kMax18, kMin18}, "u follows clipped w");
  check(result.sat, "w clip sets sat");
  // FF ignored when ff_en is clear: w = g = (98304, -98304).
  desc.ff_en = false;
  result = kudu::controller(cfg, desc, entry, Cplx{0, 0});
  check_eq(result.w, Cplx{98304, -98304}, "FF ignored with ff_en clear");
  check(!result.sat, "no sat without FF");

  // u': w = FF = (98304, -98304), u0 = (65536, -65536): (163840, -163840) clips.
  desc.fb_en = false;
  desc.ff_en = true;
  desc.u0 = Cplx{65536, -65536};
  result = kudu::controller(cfg, desc, entry, Cplx{0, 0});
  check_eq(result.w, Cplx{98304, -98304}, "w = FF with fb_en clear");
  check_eq(result.u, Cplx{kMax18, kMin18}, "u' clips");
  check(result.sat, "u' clip sets sat");
  // u' from D: D = -4, w = (131071, 0): z = -524284 -> -131072.
  desc.u0 = Cplx{0, 0};
  desc.d = Cplx{kMin18, 0};
  entry.ff = Cplx{kMax18, 0};
  result = kudu::controller(cfg, desc, entry, Cplx{0, 0});
  check_eq(result.u, Cplx{kMin18, 0}, "u' clips from D·w");
  // D = -1, w = -131072: z = 131072 -> 131071.
  desc.d = Cplx{-kOneQ3, 0};
  entry.ff = Cplx{kMin18, 0};
  result = kudu::controller(cfg, desc, entry, Cplx{0, 0});
  check_eq(result.u, Cplx{kMax18, 0}, "u' clips from -(-1)");

  // Detector negation of -2^17.
  kudu::Detector det(cfg);
  det.reset();
  det.step(5, 1);
  check_eq(det.step(kMin18, 2), Cplx{kMax18, -5}, "detector p=2 negates -2^17 to 2^17-1");
  check_eq(det.step(7, 3), Cplx{kMax18, 7}, "detector p=3 negates previous -2^17");
  det.reset();
  check_eq(det.step(kMin18, 1), Cplx{0, kMax18}, "detector p=1 negates -2^17, history reset");
  check_eq(kudu::neg_sat(kMin18, kDataW), kMax18, "neg_sat(-2^17)");
  check_eq(kudu::neg_sat(kMax18, kDataW), -kMax18, "neg_sat(2^17-1)");

  // Up-conversion negation of -2^17.
  const Cplx low{kMin18, kMin18};
  check_eq(kudu::upconvert(low, 0, kDataW), kMin18, "upconvert p=0");
  check_eq(kudu::upconvert(low, 1, kDataW), kMax18, "upconvert p=1 negation saturates");
  check_eq(kudu::upconvert(low, 2, kDataW), kMax18, "upconvert p=2 negation saturates");
  check_eq(kudu::upconvert(low, 3, kDataW), kMin18, "upconvert p=3");

  // Emulator state: F = 2^31-1, a = d = 0, u = 131071. Each update adds
  // round((2^31-1)·131071·2^13, 34) = round(134216703.9375) = 134216704.
  kudu::Emulator emu(cfg);
  kudu::Descriptor emu_desc;
  emu_desc.f = Cplx{2147483647, 0};
  emu.reset();
  for (int k = 0; k < 16; ++k) emu.update(emu_desc, 0, Cplx{kMax18, 0}, Cplx{}, k == 0);
  check_eq(emu.state(), Cplx{2147467264, 0}, "emulator state after 16 full-scale steps");
  check_eq(emu.out(), Cplx{kMax18, 0}, "emulator output clips: round(2147467264, 13) = 262142");
  emu.update(emu_desc, 0, Cplx{kMax18, 0}, Cplx{}, false);
  check_eq(emu.state(), Cplx{2147483647, 0}, "emulator state clips at 2^31-1");
  emu.update(emu_desc, 0, Cplx{kMax18, 0}, Cplx{}, false);
  check_eq(emu.state(), Cplx{2147483647, 0}, "emulator state stays clipped");
  // Negative: u = -131072 adds round(-(2^31-1)/16) = round(-134217727.9375) = -134217728;
  // 16 steps reach -2^31 exactly, the 17th clips there. F im = 2^31-1 puts the same on Q.
  emu_desc.f = Cplx{2147483647, 2147483647};
  emu.reset();
  for (int k = 0; k < 16; ++k) emu.update(emu_desc, 0, Cplx{kMin18, 0}, Cplx{}, k == 0);
  check_eq(emu.state(), Cplx{-2147483648LL, -2147483648LL}, "emulator state reaches -2^31");
  emu.update(emu_desc, 0, Cplx{kMin18, 0}, Cplx{}, false);
  check_eq(emu.state(), Cplx{-2147483648LL, -2147483648LL}, "emulator state clips at -2^31");
  check_eq(emu.out(), Cplx{kMin18, kMin18}, "emulator output at -2^31 is -2^17");
  // Beam subtracts: u = ub gives no excitation at all.
  emu.update(emu_desc, 0, Cplx{1000, -2000}, Cplx{1000, -2000}, true);
  check_eq(emu.state(), Cplx{0, 0}, "emulator u = ub from cleared state stays zero");

  // Detuning accumulator: start 2^31-1 -> acc 140737488289792; a slope of 2^31-1
  // adds 34359738352 and clips at 2^47-1; dw = floor((2^47-1)/2^16) = 2^31-1.
  kudu::Detuning det_gen;
  kudu::Descriptor detune_desc;
  detune_desc.detune_start = 2147483647;
  detune_desc.fill_slope = 2147483647;
  detune_desc.flat_slope = -2147483648LL;
  det_gen.first(detune_desc);
  check_eq(det_gen.acc(), 140737488289792LL, "detuning acc at first sample");
  det_gen.step(1, detune_desc);
  check_eq(det_gen.acc(), 140737488355327LL, "detuning acc clips at 2^47-1");
  check_eq(det_gen.dw(), 2147483647, "dw at clipped acc");
  // Floor: start -1 -> acc -65536; a flattop step of -2^31 adds -2^35.
  detune_desc.detune_start = -1;
  det_gen.first(detune_desc);
  det_gen.step(2, detune_desc);
  check_eq(det_gen.acc(), -65536LL - 34359738368LL, "detuning flattop step");
  check_eq(det_gen.dw(), -524289, "dw floors: (-65536 - 2^35)/2^16");
  detune_desc.fill_slope = 1;  // +16 in acc: dw = floor((-65536+16)/65536) = -1
  det_gen.first(detune_desc);
  det_gen.step(1, detune_desc);
  check_eq(det_gen.dw(), -1, "dw truncates toward minus infinity");
  det_gen.step(0, detune_desc);
  check_eq(det_gen.acc(), -65520, "no step for a decay sample");

  // Each of the eight saturation points alone raises the sample's flag.
  {
    kudu::Descriptor one;
    one.c = Cplx{kOneQ3, 0};
    one.d = Cplx{kOneQ3, 0};
    one.fb_en = true;
    one.ff_en = true;
    kudu::TableEntry quiet;
    quiet.gain = Cplx{kOneQ9, 0};
    struct Single {
      const char* name;
      Cplx coef_c, iq, sp, ff, u0;
    };
    const Single singles[] = {
        {"y re", {kMin18, 0}, {kMin18, 0}, {0, 0}, {kMax18, 0}, {0, 0}},
        {"y im", {0, kMin18}, {kMin18, 0}, {0, 0}, {0, kMax18}, {0, 0}},
        {"e re", {kOneQ3, 0}, {10, 0}, {kMin18, 0}, {131062, 0}, {0, 0}},
        {"e im", {kOneQ3, 0}, {0, -10}, {0, kMax18}, {0, -131062}, {0, 0}},
        {"w re", {kOneQ3, 0}, {0, 0}, {100000, 0}, {100000, 0}, {-200000 + 131072, 0}},
        {"w im", {kOneQ3, 0}, {0, 0}, {0, -100000}, {0, -100000}, {0, 0}},
        {"u re", {kOneQ3, 0}, {0, 0}, {0, 0}, {100000, 0}, {100000, 0}},
        {"u im", {kOneQ3, 0}, {0, 0}, {0, 0}, {0, -100000}, {0, -100000}},
    };
    for (const Single& corner : singles) {
      one.c = corner.coef_c;
      one.u0 = corner.u0;
      quiet.sp = corner.sp;
      quiet.ff = corner.ff;
      const kudu::CtrlResult single = kudu::controller(cfg, one, quiet, corner.iq);
      check(single.sat, std::string("saturation of ") + corner.name + " alone sets the flag");
    }
    one.c = Cplx{kOneQ3, 0};
    one.u0 = Cplx{0, 0};
    quiet.sp = Cplx{1000, -1000};
    quiet.ff = Cplx{-500, 700};
    const kudu::CtrlResult calm = kudu::controller(cfg, one, quiet, Cplx{200, 300});
    check_eq(calm.u, Cplx{300, -600}, "in-range path: u = (SP - y) + FF");
    check(!calm.sat, "in-range path raises no flag");
  }

  // round_half_up and saturate primitives.
  check_eq(static_cast<int64_t>(kudu::round_half_up(-3, 1)), -1, "round(-1.5) = -1");
  check_eq(static_cast<int64_t>(kudu::round_half_up(3, 1)), 2, "round(1.5) = 2");
  check_eq(static_cast<int64_t>(kudu::round_half_up(-5, 2)), -1, "round(-1.25) = -1");
  check_eq(static_cast<int64_t>(kudu::round_half_up(7, 0)), 7, "shift 0 is identity");
  bool clipped = false;
  check_eq(kudu::saturate(131072, 18, &clipped), kMax18, "saturate high");
  check(clipped, "saturate reports the clamp");
  clipped = false;
  check_eq(kudu::saturate(-131072, 18, &clipped), kMin18, "saturate at min passes");
  check(!clipped, "saturate in range does not report");
  check_eq(kudu::sign_extend(0x3FFFF, 18), -1, "sign_extend all ones");
  check_eq(kudu::sign_extend(0xFFFC0000ULL | 0x1FFFF, 18), kMax18, "sign_extend ignores upper bits");
}

// ---------------------------------------------------------------------------
// (5) Up-conversion over four phases, then detection, gives the phasor back
// ---------------------------------------------------------------------------
void test_detector_inverse() {
  const kudu::Config cfg{kDataW, 32};
  std::mt19937_64 rng(0x1234);
  std::vector<Cplx> phasors = {{kMax18, kMax18}, {kMax18, -kMax18}, {0, 0}, {1, -1}, {-kMax18, 5}};
  for (int i = 0; i < 200; ++i) {
    phasors.push_back(Cplx{static_cast<int64_t>(rng() % 262143) - kMax18,
                           static_cast<int64_t>(rng() % 262143) - kMax18});
  }
  int mismatches = 0;
  for (const Cplx& phasor : phasors) {
    kudu::Detector det(cfg);
    det.reset();
    const int start_phase = static_cast<int>(rng() & 3);
    for (int n = 0; n < 12; ++n) {
      const int phase = (start_phase + n) & 3;
      const Cplx iq = det.step(kudu::upconvert(phasor, phase, kDataW), phase);
      if (n >= 1 && iq != phasor) ++mismatches;  // needs one earlier sample of the same phasor
    }
  }
  check(mismatches == 0, "detector inverts up-conversion at every phase (" +
                             std::to_string(mismatches) + " mismatches)");
  // The one value that cannot come back: a -2^17 component negated on the way.
  kudu::Detector det(cfg);
  det.reset();
  const Cplx edge{kMin18, 0};
  det.step(kudu::upconvert(edge, 1, kDataW), 1);
  check_eq(det.step(kudu::upconvert(edge, 2, kDataW), 2), Cplx{-kMax18, 0},
           "-2^17 comes back as -(2^17-1) through two saturating negations");
}

// ---------------------------------------------------------------------------
// (6) Descriptor coding and validation
// ---------------------------------------------------------------------------
bool same(const kudu::Descriptor& lhs, const kudu::Descriptor& rhs) {
  return lhs.tag == rhs.tag && lhs.fb_en == rhs.fb_en && lhs.ff_en == rhs.ff_en && lhs.cap_en == rhs.cap_en &&
         lhs.det_emu == rhs.det_emu && lhs.emu_ext == rhs.emu_ext && lhs.pole_exact == rhs.pole_exact &&
         lhs.fill_len == rhs.fill_len &&
         lhs.flat_len == rhs.flat_len && lhs.decay_len == rhs.decay_len && lhs.sp_base == rhs.sp_base &&
         lhs.gain_base == rhs.gain_base && lhs.ff_base == rhs.ff_base && lhs.ucap_base == rhs.ucap_base &&
         lhs.vcap_base == rhs.vcap_base && lhs.status_base == rhs.status_base && lhs.c == rhs.c &&
         lhs.d == rhs.d && lhs.u0 == rhs.u0 && lhs.f == rhs.f && lhs.w_half_t == rhs.w_half_t &&
         lhs.detune_start == rhs.detune_start && lhs.fill_slope == rhs.fill_slope &&
         lhs.flat_slope == rhs.flat_slope && lhs.ub == rhs.ub && lhs.ub_start == rhs.ub_start &&
         lhs.ub_len == rhs.ub_len;
}

kudu::Descriptor random_desc(std::mt19937_64& rng) {
  auto data = [&rng]() { return static_cast<int64_t>(rng() % 262144) - 131072; };
  auto i32 = [&rng]() { return static_cast<int64_t>(static_cast<int32_t>(rng())); };
  kudu::Descriptor desc;
  desc.tag = static_cast<uint32_t>(rng());
  desc.fb_en = rng() & 1;
  desc.ff_en = rng() & 1;
  desc.cap_en = rng() & 1;
  desc.det_emu = rng() & 1;
  desc.emu_ext = rng() & 1;
  desc.pole_exact = rng() & 1;
  desc.fill_len = rng() & 0xFFFF;
  desc.flat_len = rng() & 0xFFFF;
  desc.decay_len = rng() & 0xFFFF;
  desc.sp_base = static_cast<uint32_t>(rng());
  desc.gain_base = static_cast<uint32_t>(rng());
  desc.ff_base = static_cast<uint32_t>(rng());
  desc.ucap_base = static_cast<uint32_t>(rng());
  desc.vcap_base = static_cast<uint32_t>(rng());
  desc.status_base = static_cast<uint32_t>(rng());
  desc.c = Cplx{data(), data()};
  desc.d = Cplx{data(), data()};
  desc.u0 = Cplx{data(), data()};
  desc.f = Cplx{i32(), i32()};
  desc.w_half_t = i32();
  desc.detune_start = i32();
  desc.fill_slope = i32();
  desc.flat_slope = i32();
  desc.ub = Cplx{data(), data()};
  desc.ub_start = rng() & 0xFFFF;
  desc.ub_len = rng() & 0xFFFF;
  return desc;
}

void test_descriptor() {
  const kudu::Config cfg{kDataW, 32};
  std::mt19937_64 rng(0xdec0de);
  int round_trip_bad = 0;
  int layout_bad = 0;
  for (int i = 0; i < 500; ++i) {
    const kudu::Descriptor desc = random_desc(rng);
    uint64_t words[16];
    kudu::encode_descriptor(desc, words);
    if (!same(kudu::decode_descriptor(words, cfg), desc)) ++round_trip_bad;
    // Layout of section 5.1, spot checks on the raw words.
    if ((words[0] & 0xFFFFFFFFULL) != desc.tag || words[15] != desc.tag) ++layout_bad;
    if (((words[0] >> 32) & 0x3F) != (static_cast<uint64_t>(desc.fb_en) | (desc.ff_en << 1) |
                                      (desc.cap_en << 2) | (desc.det_emu << 3) | (desc.emu_ext << 4) |
                                      (desc.pole_exact << 5))) {
      ++layout_bad;
    }
    if ((words[0] >> 38) != 0 || words[13] != 0 || words[14] != 0) ++layout_bad;
    if ((words[1] & 0xFFFF) != desc.fill_len || ((words[1] >> 16) & 0xFFFF) != desc.flat_len ||
        ((words[1] >> 32) & 0xFFFF) != desc.decay_len || (words[1] >> 48) != 0) {
      ++layout_bad;
    }
    if ((words[4] >> 32) != desc.status_base || (words[2] >> 32) != desc.gain_base) ++layout_bad;
    // Data-width fields are written sign-extended to their 32-bit lanes.
    if (static_cast<int32_t>(words[5] & 0xFFFFFFFFULL) != desc.c.re ||
        static_cast<int32_t>(words[5] >> 32) != desc.c.im) {
      ++layout_bad;
    }
    if (static_cast<int32_t>(words[9] >> 32) != desc.detune_start ||
        static_cast<int32_t>(words[10] & 0xFFFFFFFFULL) != desc.fill_slope) {
      ++layout_bad;
    }
    if ((words[12] & 0xFFFF) != desc.ub_start || ((words[12] >> 16) & 0xFFFF) != desc.ub_len) ++layout_bad;
    // Upper lane bits of data-width fields and reserved bits are ignored on read.
    words[5] ^= 0xABC00000ABC00000ULL;
    words[11] ^= 0x55500000AAA00000ULL;
    words[0] = (words[0] & 0x0000003FFFFFFFFFULL) | 0xFFFFFFC000000000ULL;
    words[13] = ~0ULL;
    words[12] |= 0xFFFFFFFF00000000ULL;
    if (!same(kudu::decode_descriptor(words, cfg), desc)) ++round_trip_bad;
  }
  check(round_trip_bad == 0, "descriptor encode/decode round trip (" +
                                 std::to_string(round_trip_bad) + " bad)");
  check(layout_bad == 0, "descriptor word layout (" + std::to_string(layout_bad) + " bad)");
  check_eq(kudu::unpack_cplx(kudu::pack_cplx(Cplx{kMin18, -1}), kDataW), Cplx{kMin18, -1},
           "pack/unpack complex");
  check(kudu::pack_cplx(Cplx{-1, 2}) == 0x00000002FFFFFFFFULL, "pack sign-extends to lanes");

  // Validation cases of section 8.4.
  const int max_samples = 4096;
  kudu::Descriptor good;
  good.fill_len = 100;
  good.flat_len = 200;
  good.decay_len = 300;
  good.fb_en = true;
  good.ff_en = true;
  good.cap_en = true;
  good.sp_base = 0x1000;
  good.gain_base = 0x2000;
  good.ff_base = 0x3000;
  good.ucap_base = 0x4000;
  good.vcap_base = 0x8000;
  good.status_base = 0xC000;
  auto result = [&](const kudu::Descriptor& desc, int aw) {
    return kudu::validate_descriptor(desc, max_samples, aw);
  };
  auto expect = [&](const kudu::Descriptor& desc, int aw, bool len_err, bool align_err,
                    bool status_ok, const std::string& what) {
    const kudu::FetchResult fetch = result(desc, aw);
    check(fetch.len_err == len_err && fetch.align_err == align_err && fetch.status_ok == status_ok &&
              !fetch.bus_err && !fetch.torn && fetch.ok() == (!len_err && !align_err),
          "validate " + what);
  };
  expect(good, 32, false, false, true, "good descriptor");
  kudu::Descriptor trial = good;
  trial.fill_len = trial.flat_len = trial.decay_len = 0;
  expect(trial, 32, true, false, true, "len 0");
  trial = good;
  trial.decay_len = max_samples - trial.n_tab();
  expect(trial, 32, false, false, true, "len = MAX_SAMPLES");
  trial.decay_len += 1;
  expect(trial, 32, true, false, true, "len = MAX_SAMPLES + 1");
  trial = good;
  trial.fill_len = trial.flat_len = 0;
  trial.decay_len = 4096;
  expect(trial, 32, false, false, true, "decay only");
  struct BaseCase {
    uint32_t kudu::Descriptor::*field;
    const char* name;
    bool kudu::Descriptor::*enable;
  };
  const BaseCase bases[] = {{&kudu::Descriptor::sp_base, "sp", &kudu::Descriptor::fb_en},
                            {&kudu::Descriptor::gain_base, "gain", &kudu::Descriptor::fb_en},
                            {&kudu::Descriptor::ff_base, "ff", &kudu::Descriptor::ff_en},
                            {&kudu::Descriptor::ucap_base, "ucap", &kudu::Descriptor::cap_en},
                            {&kudu::Descriptor::vcap_base, "vcap", &kudu::Descriptor::cap_en}};
  for (const BaseCase& base_case : bases) {
    trial = good;
    trial.*base_case.field += 4;
    expect(trial, 32, false, true, true, std::string(base_case.name) + " misaligned");
    trial.*base_case.enable = false;
    expect(trial, 32, false, false, true, std::string(base_case.name) + " misaligned but unused");
    // Buffer end at 2^16 with AXI_AW = 16: last byte 0xFFFF is legal, 8 more is not.
    trial = good;
    trial.sp_base = 0x0000;
    trial.gain_base = 0x1000;
    trial.ff_base = 0x2000;
    trial.ucap_base = 0x3000;
    trial.vcap_base = 0x5000;
    trial.status_base = 0x8000;
    expect(trial, 16, false, false, true, "all buffers inside 2^16");
    const uint32_t words = base_case.enable == &kudu::Descriptor::cap_en ? trial.n_all() : trial.n_tab();
    trial.*base_case.field = 0x10000 - 8 * words;
    expect(trial, 16, false, false, true, std::string(base_case.name) + " buffer ends at 2^AXI_AW");
    trial.*base_case.field += 8;
    expect(trial, 16, false, true, true, std::string(base_case.name) + " buffer beyond 2^AXI_AW");
    trial.*base_case.enable = false;
    expect(trial, 16, false, false, true, std::string(base_case.name) + " beyond but unused");
  }
  // The capture buffers hold n_all words, the tables n_tab words.
  trial = good;
  trial.ucap_base = 0xFFFFFFFFu - 8 * trial.n_all() + 1;
  expect(trial, 32, false, false, true, "ucap ends at 2^32");
  trial.ucap_base = 0xFFFFFFFFu - 8 * trial.n_tab() + 1;
  expect(trial, 32, false, true, true, "ucap sized by n_tab runs beyond 2^32");
  // Status base: 32-byte alignment and the 32-byte record inside the address space.
  trial = good;
  trial.status_base = 0xC008;
  expect(trial, 32, false, true, false, "status 8-aligned only");
  trial.status_base = 0xC010;
  expect(trial, 32, false, true, false, "status 16-aligned only");
  trial.status_base = 0xFFFFFFE0u;
  expect(trial, 32, false, false, true, "status record ends at 2^32");
  trial.status_base = 0xFFFFFFF0u;
  expect(trial, 32, false, true, false, "16-aligned status record at the top of 2^32");
  trial.status_base = 0xFFE0;
  expect(trial, 16, false, false, true, "status record ends at 2^16");
  trial.status_base = 0xFFF0;
  expect(trial, 16, false, true, false, "status record beyond 2^16 by 16 bytes");
  trial.status_base = 0x10000;
  expect(trial, 16, false, true, false, "status beyond 2^16");
  // Both errors together.
  trial = good;
  trial.decay_len = 5000;
  trial.sp_base = 0x1001;
  expect(trial, 32, true, true, true, "len_err and align_err together");
  trial.status_base = 0x4;
  expect(trial, 32, true, true, false, "len_err, align_err and bad status");
}

// ---------------------------------------------------------------------------
// (7) Model::tick pulse phasing
// ---------------------------------------------------------------------------
struct Harness {
  kudu::Model model{kudu::Config{kDataW, 32}};
  std::mt19937_64 rng{0x7e57};
  kudu::TickOut last;
  kudu::TickOut tick(const kudu::TickIn& in) {
    watchdog();
    last = model.tick(in);
    return last;
  }
  kudu::TickIn random_in() {
    kudu::TickIn in;
    in.adc = static_cast<int64_t>(rng() % 262144) - 131072;
    in.ext = Cplx{static_cast<int64_t>(rng() % 20001) - 10000, static_cast<int64_t>(rng() % 20001) - 10000};
    return in;
  }
};

// First-sample field from the spec: the state starts from zero, so
// v_0 = round((F·(u - ub))·2^(SF-N+1), 34), then the output rounding.
Cplx first_sample_v(const Cplx& f_coef, const Cplx& drive, const Cplx& beam) {
  const __int128 er = drive.re - beam.re;
  const __int128 ei = drive.im - beam.im;
  const __int128 scale = static_cast<__int128>(1) << 13;  // SF - N + 1 at STATE_W = 32
  const __int128 half34 = static_cast<__int128>(1) << 33;
  const __int128 sr = ((f_coef.re * er - f_coef.im * ei) * scale + half34) >> 34;
  const __int128 si = ((f_coef.re * ei + f_coef.im * er) * scale + half34) >> 34;
  return Cplx{static_cast<int64_t>((sr + 4096) >> 13), static_cast<int64_t>((si + 4096) >> 13)};
}

kudu::Descriptor base_pulse(uint32_t tag) {
  kudu::Descriptor desc;
  desc.tag = tag;
  desc.ff_en = true;
  desc.cap_en = true;
  desc.c = Cplx{kOneQ3, 0};
  desc.d = Cplx{kOneQ3, 0};
  desc.u0 = Cplx{100, -50};
  desc.w_half_t = kTeslaWHalfT;
  desc.f = Cplx{60000000, -25000000};
  desc.fill_len = 5;
  desc.flat_len = 7;
  desc.decay_len = 6;
  desc.detune_start = 1000;
  desc.fill_slope = 13288;   // acc +212608 per fill sample
  desc.flat_slope = -8192;   // acc -131072 per flattop sample: dw -2
  desc.ub = Cplx{300, 200};
  desc.ub_start = 3;
  desc.ub_len = 6;
  return desc;
}

std::vector<kudu::TableEntry> ff_tables(const kudu::Descriptor& desc, int64_t scale) {
  std::vector<kudu::TableEntry> tables(desc.n_tab());
  for (uint32_t k = 0; k < desc.n_tab(); ++k) {
    tables[k].ff = Cplx{scale * (static_cast<int64_t>(k) + 1), -scale * static_cast<int64_t>(k)};
    tables[k].sp = Cplx{77777, -77777};  // unused with fb_en clear
    tables[k].gain = Cplx{128000, 0};
  }
  return tables;
}

struct PulseLog {
  int fill = 0, flat = 0, decay = 0, idle_after = 0, captured = 0;
  int drive_outside = 0, drive_wrong = 0, capture_wrong = 0, beam_wrong = 0, dw_wrong = 0;
  int emu_drive_wrong = 0, if_wrong = 0, phase_wrong = 0, x_wrong = 0;
  Cplx first_v;
  bool first_seen = false;
};

// Runs one pulse from arm to ticks_after idle ticks past its end and checks every
// tick against the spec's sample rules.
PulseLog run_pulse(Harness& harness, const kudu::Descriptor& desc, const std::vector<kudu::TableEntry>& tables,
                   int ticks_until_first, int ticks_after, int abort_at = -1, int abort_call_tick = -1) {
  PulseLog log;
  harness.model.arm_pulse(desc, tables, ticks_until_first);
  check(harness.model.pulse_running(), "pulse running once armed");
  int64_t acc = 0;
  bool have_acc = false;
  const int total = ticks_until_first + static_cast<int>(desc.n_all()) + ticks_after;
  int expected_phase = (harness.last.phase + 1) & 3;
  int64_t prev_if = harness.last.emu_if_next;
  int64_t held_dw = harness.last.dw;
  for (int t = 1; t <= total; ++t) {
    if (t == abort_call_tick) harness.model.abort_from(abort_at);
    const kudu::TickIn in = harness.random_in();
    const kudu::TickOut out = harness.tick(in);
    if (out.phase != expected_phase) ++log.phase_wrong;
    expected_phase = (expected_phase + 1) & 3;
    const int sample = t - ticks_until_first;  // nominal sample index
    const bool in_pulse = sample >= 0 && sample < static_cast<int>(desc.n_all());
    const bool aborted = in_pulse && abort_at >= 0 && sample >= abort_at;
    const bool cut_before_load = abort_at == 0;
    // IF mux: the new det_emu from sample 0 on (unless cut before the load).
    const bool det_emu = harness.model.active().det_emu;
    if (out.x != (det_emu ? prev_if : in.adc)) ++log.x_wrong;
    if (out.emu_if_next != kudu::upconvert(out.emu_v, (out.phase + 1) & 3, kDataW)) ++log.if_wrong;
    prev_if = out.emu_if_next;
    if (!in_pulse) {
      if (out.role != kudu::Role::Idle || out.index != -1) ++log.phase_wrong;
      if (sample >= 0) ++log.idle_after;
      if (out.dac != Cplx{} || out.capture || out.drive_en || out.emu_drive != Cplx{} || out.emu_beam != Cplx{}) {
        ++log.drive_outside;
      }
      if (out.dw != held_dw) ++log.dw_wrong;
      continue;
    }
    if (out.index != sample || out.aborted != aborted) ++log.phase_wrong;
    const bool fill = sample < static_cast<int>(desc.fill_len);
    const bool flat = !fill && sample < static_cast<int>(desc.n_tab());
    const kudu::Role want_role = fill ? kudu::Role::Fill : (flat ? kudu::Role::Flattop : kudu::Role::Decay);
    if (out.role != want_role) ++log.phase_wrong;
    if (out.role == kudu::Role::Fill) ++log.fill;
    if (out.role == kudu::Role::Flattop) ++log.flat;
    if (out.role == kudu::Role::Decay) ++log.decay;
    const bool drive_en = (fill || flat) && !aborted;
    if (out.drive_en != drive_en) ++log.drive_wrong;
    if (drive_en) {
      // fb_en clear, C = D = 1: u' = sat(FF_k + u0).
      const Cplx ff = desc.ff_en ? tables[sample].ff : Cplx{};
      Cplx want{clamp18(ff.re + desc.u0.re), clamp18(ff.im + desc.u0.im)};
      if (!desc.fb_en && out.dac != want) ++log.drive_wrong;
      const Cplx emu_want = desc.emu_ext ? in.ext : out.dac;
      if (out.emu_drive != emu_want) ++log.emu_drive_wrong;
    } else if (out.dac != Cplx{} || out.emu_drive != Cplx{}) {
      ++log.drive_outside;
    }
    const bool capture = !aborted && desc.cap_en;
    if (out.capture != capture) ++log.capture_wrong;
    if (capture) {
      ++log.captured;
      if (out.cap_u != out.dac || out.cap_v != out.ctrl.y) ++log.capture_wrong;
      if (desc.c == Cplx{kOneQ3, 0} && out.cap_v != out.iq) ++log.capture_wrong;  // y = x at C = 1
    }
    const bool beam = !aborted && sample >= static_cast<int>(desc.ub_start) &&
                      sample < static_cast<int>(desc.ub_start + desc.ub_len);
    if (out.emu_beam != (beam ? desc.ub : Cplx{})) ++log.beam_wrong;
    // Detuning of 6.5: start at sample 0, then a step by the sample's own phase.
    if (!aborted) {
      if (sample == 0) {
        acc = desc.detune_start * 65536;
        have_acc = true;
      } else if (have_acc) {
        acc += 16 * (fill ? desc.fill_slope : (flat ? desc.flat_slope : 0));
      }
      if (have_acc && out.dw != (acc >> 16)) ++log.dw_wrong;
    } else if (out.dw != held_dw) {
      ++log.dw_wrong;
    }
    held_dw = out.dw;
    if (sample == 0 && !cut_before_load) {
      log.first_seen = true;
      log.first_v = out.emu_v;
      const Cplx want_v = first_sample_v(desc.f, out.emu_drive, out.emu_beam);
      check_eq(out.emu_v, want_v, "emulator v_0 = F·(u_0 - ub_0) rounded, tag " + std::to_string(desc.tag));
    }
  }
  return log;
}

void check_log(const PulseLog& log, const kudu::Descriptor& desc, int abort_at, const std::string& name) {
  const int n_fill = static_cast<int>(desc.fill_len);
  const int n_flat = static_cast<int>(desc.flat_len);
  const int n_decay = static_cast<int>(desc.decay_len);
  check(log.fill == n_fill && log.flat == n_flat && log.decay == n_decay,
        name + ": fill/flattop/decay counts " + std::to_string(log.fill) + "/" +
            std::to_string(log.flat) + "/" + std::to_string(log.decay));
  const int n_active = abort_at < 0 ? n_fill + n_flat + n_decay : abort_at;
  check(log.captured == (desc.cap_en ? n_active : 0), name + ": captured samples");
  check(log.phase_wrong == 0, name + ": IF phase, role and index of every tick");
  check(log.x_wrong == 0, name + ": IF mux follows the active det_emu");
  check(log.if_wrong == 0, name + ": emu_if_next is the up-conversion for the next phase");
  check(log.drive_outside == 0, name + ": drive zero outside fill/flattop and after abort");
  check(log.drive_wrong == 0, name + ": drive value and drive_en");
  check(log.emu_drive_wrong == 0, name + ": emulator drive source");
  check(log.capture_wrong == 0, name + ": capture flags and words");
  check(log.beam_wrong == 0, name + ": beam window");
  check(log.dw_wrong == 0, name + ": detuning broken line and hold");
}

void test_model_tick() {
  Harness harness;
  harness.model.reset();
  // After reset: phase 0 first, idle, all zero.
  for (int t = 0; t < 6; ++t) {
    const kudu::TickIn in = harness.random_in();
    const kudu::TickOut out = harness.tick(in);
    check(out.phase == (t & 3), "IF phase counts from 0 after reset");
    check(out.role == kudu::Role::Idle && out.index == -1 && out.dac == Cplx{} && !out.capture,
          "idle after reset");
    check(out.x == in.adc && out.emu_v == Cplx{} && out.emu_if_next == 0, "reset: ADC in, emulator zero");
  }
  check(!harness.model.pulse_running(), "nothing running after reset");

  // Pulse 1 (tag 1): ADC detector, FF drive, leaves the emulator charged.
  kudu::Descriptor p1 = base_pulse(1);
  p1.decay_len = 2;
  const auto t1 = ff_tables(p1, 9000);
  check_log(run_pulse(harness, p1, t1, 3, 4), p1, -1, "pulse1");
  check(harness.model.active().tag == 1, "pulse1 active after its first sample");
  check(harness.last.emu_v != Cplx{}, "emulator charged after pulse1");
  check_eq(harness.model.sat_count(), 0, "pulse1 sat_count");

  // Pulse 2 (tag 2): switches to the emulator detector input; the active set must
  // change exactly at the first sample; the emulator state is cleared there.
  kudu::Descriptor p2 = base_pulse(2);
  p2.det_emu = true;
  p2.fill_len = 9;
  p2.flat_len = 11;
  p2.decay_len = 13;
  p2.ub_start = 0;
  p2.ub_len = 4;
  const auto t2 = ff_tables(p2, 5000);
  harness.model.arm_pulse(p2, t2, 2);
  kudu::TickIn in = harness.random_in();
  kudu::TickOut out = harness.tick(in);
  check(harness.model.active().tag == 1 && out.x == in.adc && out.role == kudu::Role::Idle,
        "tick before pulse2's first sample still runs on pulse1's set");
  const int64_t if_for_first = out.emu_if_next;
  in = harness.random_in();
  out = harness.tick(in);
  check(harness.model.active().tag == 2 && out.index == 0, "pulse2 active at its first sample");
  check_eq(out.x, if_for_first, "det_emu switches at the first sample");
  check_eq(out.emu_v, first_sample_v(p2.f, out.emu_drive, out.emu_beam), "pulse2 v_0 from cleared state");
  check(out.emu_beam == p2.ub, "beam at sample 0 with ub_start 0");
  // Let pulse2 run out and check a few rules on the remainder.
  int after = 0;
  while ((harness.model.pulse_running() || after < 3) && watchdog()) {
    out = harness.tick(harness.random_in());
    if (!harness.model.pulse_running() && out.index < 0) ++after;
  }
  check(harness.model.active().det_emu, "det_emu holds between pulses on the last active set");

  // Pulse 3 (tag 3): back to the ADC, external drive into the emulator, full check.
  kudu::Descriptor p3 = base_pulse(3);
  p3.emu_ext = true;
  p3.fill_len = 6;
  p3.flat_len = 0;  // a zero-length phase is passed over
  p3.decay_len = 5;
  const auto t3 = ff_tables(p3, 3000);
  const PulseLog l3 = run_pulse(harness, p3, t3, 1, 3);
  check_log(l3, p3, -1, "pulse3 ext drive, no flattop");
  check(l3.first_seen, "pulse3 first sample seen");

  // Pulse 4 (tag 4): no capture, fill of zero length.
  kudu::Descriptor p4 = base_pulse(4);
  p4.cap_en = false;
  p4.fill_len = 0;
  p4.flat_len = 4;
  p4.decay_len = 3;
  check_log(run_pulse(harness, p4, ff_tables(p4, 1000), 5, 2), p4, -1, "pulse4 no capture, no fill");

  // Pulse 5 (tag 5): abort from sample 7, announced while sample 4 runs.
  kudu::Descriptor p5 = base_pulse(5);
  p5.fill_len = 10;
  p5.flat_len = 10;
  p5.decay_len = 10;
  p5.ub_start = 2;
  p5.ub_len = 20;
  const PulseLog l5 = run_pulse(harness, p5, ff_tables(p5, 2000), 2, 2, 7, 2 + 4 + 1);
  check_log(l5, p5, 7, "pulse5 abort from 7");

  // Pulse 6 (tag 6): late start, aborted before sample 0: the active set never loads,
  // so det_emu and the emulator keep pulse 5's settings.
  kudu::Descriptor p6 = base_pulse(6);
  p6.det_emu = true;
  const PulseLog l6 = run_pulse(harness, p6, ff_tables(p6, 2000), 3, 1, 0, 1);
  check(harness.model.active().tag == 5, "late start leaves the active set unloaded");
  check(!l6.first_seen && l6.captured == 0, "late start: no sample runs");
  check(l6.drive_outside == 0 && l6.x_wrong == 0 && l6.capture_wrong == 0, "late start: all off");

  // Pulse 7 (tag 7): GAIN 250 feedback on a zero ADC: every fill/flattop sample
  // saturates (e = SP = 0.5 FS, w clips), decay samples do not count.
  kudu::Descriptor p7 = base_pulse(7);
  p7.fb_en = true;
  p7.ff_en = false;
  p7.u0 = Cplx{0, 0};
  p7.fill_len = 8;
  p7.flat_len = 9;
  p7.decay_len = 4;
  std::vector<kudu::TableEntry> t7(p7.n_tab());
  for (auto& entry : t7) {
    entry.sp = Cplx{65536, -65536};
    entry.gain = Cplx{128000, 0};
  }
  harness.model.arm_pulse(p7, t7, 1);
  int counted = 0;
  for (uint32_t k = 0; k < p7.n_all(); ++k) {
    kudu::TickIn zero_in;
    out = harness.tick(zero_in);
    if (out.sat_counted) ++counted;
    if (out.drive_en) check_eq(out.dac, Cplx{kMax18, kMin18}, "GAIN 250 drive clips to full scale");
  }
  check_eq(harness.model.sat_count(), static_cast<int64_t>(p7.n_tab()), "sat_count counts fill+flattop");
  check_eq(counted, static_cast<int64_t>(p7.n_tab()), "sat_counted per sample");

  // Pulse 8: the same with an abort from sample 5: only 5 samples count.
  p7.tag = 8;
  harness.model.arm_pulse(p7, t7, 2);
  harness.model.abort_from(5);
  for (uint32_t k = 0; k < p7.n_all() + 1; ++k) harness.tick(kudu::TickIn{});
  check_eq(harness.model.sat_count(), 5, "sat_count stops at the abort");

  // Pulse 10: y clips on every sample (C = -4, ADC at -2^17), and the tables are
  // left empty (read as zero); only fill and flattop samples count.
  kudu::Descriptor p10 = base_pulse(10);
  p10.c = Cplx{kMin18, 0};
  p10.ff_en = false;
  p10.fill_len = 3;
  p10.flat_len = 2;
  p10.decay_len = 6;
  harness.model.arm_pulse(p10, {}, 1);
  int counted10 = 0;
  int decay_sat = 0;
  kudu::TickIn full_in;
  full_in.adc = kMin18;
  for (uint32_t k = 0; k < p10.n_all(); ++k) {
    out = harness.tick(full_in);
    if (out.sat_counted) ++counted10;
    if (out.role == kudu::Role::Decay && out.ctrl.sat) ++decay_sat;
    if (out.drive_en) check_eq(out.dac, p10.u0, "empty tables: drive is u0");
  }
  check_eq(decay_sat, 6, "y clips in decay too");
  check_eq(counted10, 5, "decay saturation is not counted");
  check_eq(harness.model.sat_count(), 5, "sat_count of pulse 10");

  // Arming while a pulse runs is an error; reset in mid-pulse returns to idle.
  kudu::Descriptor p9 = base_pulse(9);
  harness.model.arm_pulse(p9, ff_tables(p9, 100), 1);
  harness.tick(harness.random_in());
  bool threw = false;
  try {
    harness.model.arm_pulse(p9, ff_tables(p9, 100), 1);
  } catch (const std::logic_error&) {
    threw = true;
  }
  check(threw, "arm_pulse during a running pulse is refused");
  harness.model.reset();
  check(!harness.model.pulse_running(), "reset mid-pulse: nothing running");
  out = harness.tick(harness.random_in());
  check(out.phase == 0 && out.role == kudu::Role::Idle && out.dac == Cplx{} && out.emu_v == Cplx{} &&
            harness.model.active().tag == 0,
        "reset mid-pulse: idle, phase 0, emulator and active set cleared");
}

// ---------------------------------------------------------------------------
// (8) Exact pole of 6.7: constants, 40-bit range, accuracy on corners and random pairs
// ---------------------------------------------------------------------------
constexpr int64_t kEMax = 2147483647;      // 2^31 - 1
constexpr int64_t kEMin = -2147483648LL;   // -2^31
constexpr int64_t kDetune300Hz = 32383290;  // 2π·300 Hz·1 µs in E format
constexpr int kMaxSamples = 4096;           // MAX_SAMPLES

struct PoleWorst {
  long double mag = 0, phase = 0;
  int64_t mag_a = 0, mag_d = 0, phase_a = 0, phase_d = 0;
  long pairs = 0;
};

// |E| against exp(-a) and arg E against d, both in long double from the exact integers.
void pole_error(int64_t a, int64_t d, PoleWorst& worst) {
  const kudu::PoleCoef coef = kudu::pole(a, d);
  const long double lsb = ldexpl(1.0L, -34);
  const long double re = 1.0L - static_cast<long double>(coef.a) * lsb;
  const long double im = static_cast<long double>(coef.b) * lsb;
  const long double mag_err = fabsl(hypotl(re, im) - expl(-static_cast<long double>(a) * lsb));
  const long double phase_err = fabsl(atan2l(im, re) - static_cast<long double>(d) * lsb);
  if (mag_err > worst.mag) {
    worst.mag = mag_err;
    worst.mag_a = a;
    worst.mag_d = d;
  }
  if (phase_err > worst.phase) {
    worst.phase = phase_err;
    worst.phase_a = a;
    worst.phase_d = d;
  }
  ++worst.pairs;
}

void test_pole_accuracy() {
  const kudu::PoleTables& tables = kudu::pole_tables();
  // Shift sequence 3, 4, 4, 5, ..., 13, 13, 14, ..., 36.
  std::vector<int> want_shifts;
  for (int shift = 3; shift <= 36; ++shift) {
    want_shifts.push_back(shift);
    if (shift == 4 || shift == 13) want_shifts.push_back(shift);
  }
  bool shifts_ok = want_shifts.size() == 36;
  for (int s = 0; s < 36 && shifts_ok; ++s) shifts_ok = tables.hyp_shift[s] == want_shifts[s];
  check(shifts_ok, "pole: hyperbolic shift sequence 3, 4, 4, 5 ... 13, 13, 14 ... 36");
  // The constants against long-double evaluations of their formulas (the model's own
  // tables come from double precision): each within 0.5 LSB of 2^-38.
  const long double scale = ldexpl(1.0L, 38);
  long double worst_const = 0;
  long double gain_hyp = 1, gain_circ = 1;
  for (int s = 0; s < 36; ++s) {
    const long double exact = atanhl(ldexpl(1.0L, -tables.hyp_shift[s])) * scale;
    worst_const = std::fmax(worst_const, fabsl(exact - static_cast<long double>(tables.atanh[s])));
    gain_hyp *= sqrtl(1.0L - ldexpl(1.0L, -2 * tables.hyp_shift[s]));
  }
  for (int s = 0; s < 34; ++s) {
    const long double exact = atanl(ldexpl(1.0L, -(3 + s))) * scale;
    worst_const = std::fmax(worst_const, fabsl(exact - static_cast<long double>(tables.atan[s])));
    gain_circ *= sqrtl(1.0L + ldexpl(1.0L, -2 * (3 + s)));
  }
  const long double x0_exact = scale / (gain_hyp * gain_circ);
  worst_const = std::fmax(worst_const, fabsl(x0_exact - static_cast<long double>(tables.x0)));
  std::printf("MEASURED pole_constants worst_vs_long_double_lsb38=%.4f x0=0x%llx\n",
              static_cast<double>(worst_const), static_cast<unsigned long long>(tables.x0));
  check(worst_const < 0.5, "pole constants are the rounded formulas (within 0.5 LSB)");

  // Hand corner: a = d = 0 gives E = 1 within a few LSB of 2^-34.
  const kudu::PoleCoef unit = kudu::pole(0, 0);
  check(std::llabs(unit.a) <= 2 && std::llabs(unit.b) <= 2,
        "pole(0, 0) is 1 within 2 LSB: A=" + std::to_string(unit.a) + " B=" + std::to_string(unit.b));
  // First-order passthrough is not the pole unit's: pole() always evaluates the exact form.
  const kudu::PoleCoef tesla = kudu::pole(kTeslaWHalfT, 0);
  const double one_minus_exp = -std::expm1(-static_cast<double>(kTeslaWHalfT) / kEScale) * kEScale;
  check(std::fabs(static_cast<double>(tesla.a) - one_minus_exp) <= 2.0,
        "pole(TESLA, 0).A = 2^34 (1 - exp(-a)) within 2 LSB: A=" + std::to_string(tesla.a));

  PoleWorst worst;
  kudu::pole_take_peak();
  const int64_t a_corners[] = {0, 1, 2, 1000, kTeslaWHalfT, int64_t{1} << 30, kEMax - 1, kEMax};
  const int64_t d_corners[] = {kEMin, kEMin + 1, -(int64_t{1} << 30), -kDetune300Hz, -1, 0, 1,
                               kDetune300Hz, int64_t{1} << 30, kEMax - 1, kEMax};
  for (int64_t a : a_corners) {
    for (int64_t d : d_corners) pole_error(a, d, worst);
  }
  const long corners = worst.pairs;
  std::mt19937_64 rng(0x901e);
  for (int i = 0; i < 3000; ++i) {
    const int64_t a = static_cast<int64_t>(rng() % (static_cast<uint64_t>(1) << 31));
    const int64_t d = static_cast<int64_t>(static_cast<int32_t>(rng()));
    pole_error(a, d, worst);
  }
  const int64_t peak = kudu::pole_take_peak();
  const long double bound = ldexpl(1.0L, -31);
  const long double measured_claim = ldexpl(1.0L, -33);
  std::printf("MEASURED pole_accuracy pairs=%ld corners=%ld mag_err=%.3Le (2^%.2f, a=%lld d=%lld) "
              "phase_err=%.3Le rad (2^%.2f, a=%lld d=%lld) bound=2^-31\n",
              worst.pairs, corners, worst.mag, static_cast<double>(log2l(worst.mag)),
              static_cast<long long>(worst.mag_a), static_cast<long long>(worst.mag_d), worst.phase,
              static_cast<double>(log2l(worst.phase)), static_cast<long long>(worst.phase_a),
              static_cast<long long>(worst.phase_d));
  std::printf("MEASURED pole_datapath_peak=%lld (2^%.3f, limit 2^39 for 40 bits)\n", static_cast<long long>(peak),
              std::log2(static_cast<double>(peak)));
  check(worst.pairs == corners + 3000 && corners == 88, "pole_accuracy: 3,000 random and 88 corner pairs");
  check(worst.mag < bound, "pole_accuracy: ||E| - exp(-a)| below 2^-31");
  check(worst.phase < bound, "pole_accuracy: |arg E - d| below 2^-31");
  // The specification reports both below 2^-33 on its draw; this draw is printed
  // against that figure, the binding bound being 2^-31.
  std::printf("MEASURED pole_accuracy_below_2^-33 mag=%s phase=%s\n", worst.mag < measured_claim ? "yes" : "no",
              worst.phase < measured_claim ? "yes" : "no");
  check(worst.mag < 2 * measured_claim && worst.phase < 2 * measured_claim,
        "pole_accuracy: both errors below 2^-32 (twice the specification's reported figure)");
  check(peak < (int64_t{1} << 39), "pole iterations stay inside 40-bit two's complement");
}

// ---------------------------------------------------------------------------
// (9) Exact-form decay: MAX_SAMPLES from near full scale, |v_k| against
//     |v_0|·exp(-a k) and the phase step against d (6.7)
// ---------------------------------------------------------------------------
double wrap_angle(double angle) {
  while (angle > M_PI) angle -= 2 * M_PI;
  while (angle <= -M_PI) angle += 2 * M_PI;
  return angle;
}

void test_exact_decay() {
  const kudu::Config cfg{kDataW, 32};
  const double state_per_lsb = 8192.0;           // 2^(SF - N + 1) at STATE_W = 32
  const double full_scale = 131072.0;            // 2^17
  const double state_scale = 1073741824.0;       // 2^30
  const double a_rad = static_cast<double>(kTeslaWHalfT) / kEScale;
  struct Case {
    const char* name;
    int64_t d;
  };
  const Case cases[] = {{"d0", 0},
                        {"p300hz", kDetune300Hz},
                        {"m300hz", -kDetune300Hz},
                        {"dmin", kEMin},
                        {"dmax", kEMax}};
  double all_mag = 0, all_ratio = 0;
  for (const Case& test_case : cases) {
    kudu::Emulator emu(cfg);
    emu.reset();
    // Fill at zero detuning with F = 2^-3 until |v| passes 0.9 of full scale.
    const kudu::PoleCoef fill_coef = kudu::pole(kTeslaWHalfT, 0);
    const Cplx f_fill{kEMax, 0};
    const Cplx drive{60000, 40000};
    int fill_steps = 0;
    while (magnitude(emu.out()) < 0.9 * full_scale && fill_steps < 100 && watchdog()) {
      emu.update_ab(fill_coef, f_fill, drive, Cplx{}, fill_steps == 0, fill_steps & 3);
      ++fill_steps;
    }
    const double v0 = magnitude(emu.state()) / state_per_lsb;
    const kudu::PoleCoef coef = kudu::pole(kTeslaWHalfT, test_case.d);
    const double d_rad = static_cast<double>(test_case.d) / kEScale;
    Cplx prev_out = emu.out();
    Cplx prev_state = emu.state();
    double worst_mag = 0, worst_phase = 0, worst_ratio = 0, worst_state_ratio = 0, end_mag = 0;
    int sat = 0;
    for (int k = 1; k <= kMaxSamples && watchdog(); ++k) {
      emu.update_ab(coef, f_fill, Cplx{}, Cplx{}, false, k & 3);
      if (emu.state_sat() || emu.out_sat()) ++sat;
      const Cplx out = emu.out();
      const Cplx state = emu.state();
      const double mag = magnitude(out);
      worst_mag = std::fmax(worst_mag, std::fabs(mag - v0 * std::exp(-a_rad * k)));
      // Output phase step: 2^-31 + 2^-30.5/|v_k| (state rounding) + 2^-17.5 (1/|v_k| + 1/|v_(k-1)|)
      // (output rounding), magnitudes in full-scale units.
      const double step = wrap_angle(std::atan2(static_cast<double>(out.im), static_cast<double>(out.re)) -
                                     std::atan2(static_cast<double>(prev_out.im), static_cast<double>(prev_out.re)));
      const double err = std::fabs(wrap_angle(step - d_rad));
      const double mag_fs = mag / full_scale;
      const double prev_fs = magnitude(prev_out) / full_scale;
      const double state_fs = magnitude(state) / state_scale;
      const double bound = std::ldexp(1.0, -31) + std::pow(2.0, -30.5) / state_fs +
                           std::pow(2.0, -17.5) * (1.0 / mag_fs + 1.0 / prev_fs);
      worst_phase = std::fmax(worst_phase, err);
      worst_ratio = std::fmax(worst_ratio, err / bound);
      // State phase step: 2^-31 + 2^-30.5/|v_k|.
      const double state_step =
          wrap_angle(std::atan2(static_cast<double>(state.im), static_cast<double>(state.re)) -
                     std::atan2(static_cast<double>(prev_state.im), static_cast<double>(prev_state.re)));
      const double state_bound = std::ldexp(1.0, -31) + std::pow(2.0, -30.5) / state_fs;
      worst_state_ratio = std::fmax(worst_state_ratio, std::fabs(wrap_angle(state_step - d_rad)) / state_bound);
      prev_out = out;
      prev_state = state;
      end_mag = mag;
    }
    std::printf("MEASURED exact_decay_%s d=%lld v0_lsb=%.1f worst_vs_exp_lsb=%.3f worst_phase_step_err_rad=%.3e "
                "phase_err_over_bound=%.3f state_phase_err_over_bound=%.3f end_lsb=%.1f samples=%d\n",
                test_case.name, static_cast<long long>(test_case.d), v0, worst_mag, worst_phase, worst_ratio,
                worst_state_ratio, end_mag, kMaxSamples);
    const std::string name = std::string("exact decay ") + test_case.name;
    check(v0 > 0.9 * full_scale && v0 < full_scale, name + ": starts near full scale");
    check(sat == 0, name + ": no saturation in the decay");
    check(worst_mag <= 1.0, name + ": |v_k| within 1 LSB of |v_0|·exp(-a k)");
    check(worst_ratio <= 1.0, name + ": output phase step within the bound of 6.7");
    check(worst_state_ratio <= 1.0, name + ": state phase step within 2^-31 + 2^-30.5/|v_k|");
    check(end_mag < 0.01 * v0, name + ": the field really decays");
    all_mag = std::fmax(all_mag, worst_mag);
    all_ratio = std::fmax(all_ratio, worst_ratio);
  }
  std::printf("MEASURED exact_decay_worst_vs_exp_lsb=%.3f phase_err_over_bound=%.3f (targets <= 1)\n", all_mag,
              all_ratio);
}

// ---------------------------------------------------------------------------
// (10) First-order gap of 6.4: (1 - a)^k against exp(-a k), and |E|^k with detuning
// ---------------------------------------------------------------------------
void test_first_order_gap() {
  const kudu::Config cfg{kDataW, 32};
  const double a_rad = static_cast<double>(kTeslaWHalfT) / kEScale;
  const double state_per_lsb = 8192.0;
  // Detuning raises |E| = ((1 - a)^2 + d^2)^(1/2) above 1 - a: the decay slows by
  // about d^2/2 per sample against (1 - a)^k, so it meets exp(-a k) at |d| = a and
  // overshoots it beyond; the gap passes the zero-detuning one at |d| = sqrt(2)·a.
  double gap_d0 = 0;
  for (const int64_t d : {int64_t{0}, kDetune300Hz, 2 * kDetune300Hz}) {
    kudu::Emulator emu(cfg);
    emu.reset();
    // 0.77 of full scale, the level the specification quotes.
    const kudu::Descriptor desc = tesla_desc(1.0, 0.0);
    int steps = 0;
    while (magnitude(emu.out()) < 0.77 * 131072.0 && steps < 20000 && watchdog()) {
      emu.update(desc, 0, Cplx{110000, 0}, Cplx{}, steps == 0);
      ++steps;
    }
    const double v0 = magnitude(emu.state()) / state_per_lsb;
    const double d_rad = static_cast<double>(d) / kEScale;
    const double pole_mag = std::hypot(1.0 - a_rad, d_rad);
    double worst_geo = 0, gap = 0;
    int gap_at = 0;
    for (int k = 1; k <= 3 * kMaxSamples && watchdog(); ++k) {
      emu.update(desc, d, Cplx{}, Cplx{}, false);
      const double mag = magnitude(emu.out());
      worst_geo = std::fmax(worst_geo, std::fabs(mag - v0 * std::pow(pole_mag, k)));
      const double this_gap = v0 * std::exp(-a_rad * k) - mag;
      if (std::fabs(this_gap) > std::fabs(gap)) {
        gap = this_gap;
        gap_at = k;
      }
    }
    const double analytic = v0 * a_rad / (2.0 * std::exp(1.0));
    std::printf("MEASURED first_order_gap d=%lld v0_lsb=%.1f gap_to_exp_lsb=%.3f at_k=%d analytic_d0_lsb=%.3f "
                "worst_vs_abs_e_pow_k_lsb=%.3f\n",
                static_cast<long long>(d), v0, gap, gap_at, analytic, worst_geo);
    const std::string name = "first-order gap d=" + std::to_string(d);
    check(worst_geo <= 1.0, name + ": decay follows |E|^k within 1 LSB");
    if (d == 0) {
      gap_d0 = gap;
      // The property of 6.4: the gap is there and is |v_0|·a/(2e) near k = 1/a.
      check(std::fabs(gap - analytic) <= 1.0, name + ": gap equals |v_0|·a/(2e) within 1 LSB");
      check(std::abs(gap_at - static_cast<int>(1.0 / a_rad)) < 60, name + ": gap peaks near k = 1/a");
      check(gap > 20.0, name + ": gap of about 25 LSB at 0.77 of full scale");
    } else if (d == kDetune300Hz) {
      check(gap < -10.0, name + ": |d| > a: the first-order decay is slower than exp(-a k)");
    } else {
      check(-gap > gap_d0, name + ": |d| > sqrt(2)·a: the gap exceeds the zero-detuning one");
    }
  }
}

// ---------------------------------------------------------------------------
// (11) Emulator saturation flags (6.4) and the squared magnitude of 6.8
// ---------------------------------------------------------------------------
void test_emulator_flags() {
  const kudu::Config cfg{kDataW, 32};
  kudu::Emulator emu(cfg);
  const Cplx f_big{kEMax, 0};
  // The full-scale steps of test_corners: the output clips first, the state on step 17.
  emu.reset();
  for (int k = 0; k < 16; ++k) {
    emu.update_ab(kudu::PoleCoef{}, f_big, Cplx{kMax18, 0}, Cplx{}, k == 0, 0);
    if (k == 7) check(!emu.state_sat() && !emu.out_sat(), "flags clear while in range");
  }
  check(!emu.state_sat() && emu.out_sat(), "state 2147467264: output clips, state does not");
  emu.update_ab(kudu::PoleCoef{}, f_big, Cplx{kMax18, 0}, Cplx{}, false, 0);
  check(emu.state_sat() && emu.out_sat(), "state clips at 2^31-1: both flags");
  // State -2^30 exactly gives v_out = -2^17 without a clip; only the IF negation of
  // the next phase can clip: phase 1 negates Q, phase 2 negates I.
  const Cplx f_both{kEMax, kEMax};
  for (int if_phase = 0; if_phase < 4; ++if_phase) {
    emu.reset();
    for (int k = 0; k < 8; ++k) emu.update_ab(kudu::PoleCoef{}, f_big, Cplx{kMin18, 0}, Cplx{}, k == 0, if_phase);
    check_eq(emu.state(), Cplx{-1073741824LL, 0}, "state at -2^30 after 8 steps");
    check_eq(emu.out(), Cplx{kMin18, 0}, "v_out = -2^17 unclipped");
    check(!emu.state_sat(), "no state clip at -2^30");
    const bool next_negates_i = ((if_phase + 1) & 3) == 2;
    check(emu.out_sat() == next_negates_i,
          "out_sat from the IF negation of vI = -2^17 at if_phase " + std::to_string(if_phase));
    emu.reset();
    for (int k = 0; k < 8; ++k) emu.update_ab(kudu::PoleCoef{}, f_both, Cplx{kMin18, 0}, Cplx{}, k == 0, if_phase);
    check_eq(emu.out(), Cplx{kMin18, kMin18}, "v_out = (-2^17, -2^17) unclipped");
    const bool negates = ((if_phase + 1) & 3) == 1 || ((if_phase + 1) & 3) == 2;
    check(emu.out_sat() == negates, "out_sat from the IF negation at if_phase " + std::to_string(if_phase));
    emu.update_ab(kudu::PoleCoef{}, f_both, Cplx{kMin18, 0}, Cplx{}, true, -1);
    check(!emu.out_sat(), "without a phase only the output rounding counts");
  }
  // update() is update_ab() with (w_half_t, dw).
  kudu::Emulator one(cfg), two(cfg);
  one.reset();
  two.reset();
  kudu::Descriptor desc = tesla_desc(1.5, 0.3);
  std::mt19937_64 rng(0xab);
  bool same_path = true;
  for (int k = 0; k < 300; ++k) {
    const int64_t dw = static_cast<int64_t>(rng() % 2000001) - 1000000;
    const Cplx drive{static_cast<int64_t>(rng() % 200001) - 100000, static_cast<int64_t>(rng() % 200001) - 100000};
    one.update(desc, dw, drive, Cplx{}, k == 0);
    two.update_ab(kudu::PoleCoef{desc.w_half_t, dw}, desc.f, drive, Cplx{}, k == 0);
    same_path = same_path && one.state() == two.state();
  }
  check(same_path, "update(desc, dw) equals update_ab({w_half_t, dw}, F)");

  // Peak squares: floor((I^2 + Q^2) / 8), clamped to 2^32 - 1.
  check_eq(kudu::peak_square(Cplx{kMin18, kMin18}), 4294967295LL, "peak of (-2^17, -2^17) clamps to 2^32-1");
  check_eq(kudu::peak_square(Cplx{kMax18, kMax18}), 4294901760LL, "peak of (2^17-1, 2^17-1)");
  check_eq(kudu::peak_square(Cplx{kMin18, 0}), 2147483648LL, "peak of -2^17 is 2^31");
  check_eq(kudu::peak_square(Cplx{kMax18, 0}), 2147450880LL, "peak of 2^17-1 floors");
  check_eq(kudu::peak_square(Cplx{2, 1}), 0, "peak of (2, 1) floors to 0");
  check_eq(kudu::peak_square(Cplx{3, 0}), 1, "peak of 3 is 1");
  check_eq(kudu::peak_square(Cplx{-92682, 92682}), 2147488281LL, "peak of |(-92682, 92682)|^2");
}

// ---------------------------------------------------------------------------
// (12) Timing helpers of 6.3 and 8.1
// ---------------------------------------------------------------------------
void test_timing() {
  check_eq(kudu::ctrl_latency(0), 18, "L_CTRL at adc_delay 0");
  check_eq(kudu::ctrl_latency(7), 25, "L_CTRL at adc_delay 7");
  check_eq(kudu::ctrl_latency(14), 32, "L_CTRL at adc_delay 14");
  check_eq(kudu::ctrl_latency(15), 32, "adc_delay 15 acts as 14");
  using kudu::AbortCause;
  check_eq(kudu::abort_seen_cycle(AbortCause::RdErr, 1000), 1002, "RRESP error seen at h + 2");
  check_eq(kudu::abort_seen_cycle(AbortCause::WrErr, 1000), 1002, "BRESP error seen at h + 2");
  check_eq(kudu::abort_seen_cycle(AbortCause::CapOverflow, 1000), 1001, "capture overflow seen at u + 1");
  check_eq(kudu::abort_seen_cycle(AbortCause::Interlock, 1000), 1002, "interlock seen at p + 2");
  // First tick at 1000, SAMPLE_DIV 128, delay 0: sample k's decision cycle is 1017 + 128 k.
  check_eq(kudu::abort_index_for_cycle(500, 1000, 128, 0, 50), 0, "abort long before sample 0");
  check_eq(kudu::abort_index_for_cycle(1016, 1000, 128, 0, 50), 0, "seen one before decision 0");
  check_eq(kudu::abort_index_for_cycle(1017, 1000, 128, 0, 50), 1, "seen in decision 0: sample 0 runs");
  check_eq(kudu::abort_index_for_cycle(1144, 1000, 128, 0, 50), 1, "seen one before decision 1");
  check_eq(kudu::abort_index_for_cycle(1145, 1000, 128, 0, 50), 2, "seen in decision 1");
  // Delay 14: decisions at 1031 + 500 k at SAMPLE_DIV 500.
  check_eq(kudu::abort_index_for_cycle(1030, 1000, 500, 14, 50), 0, "delay 14: before decision 0");
  check_eq(kudu::abort_index_for_cycle(1031 + 500 * 7, 1000, 500, 14, 50), 8, "delay 14: in decision 7");
  check_eq(kudu::abort_index_for_cycle(1031 + 500 * 7 - 1, 1000, 500, 14, 50), 7, "delay 14: before decision 7");
  check_eq(kudu::abort_index_for_cycle(1017 + 128 * 60, 1000, 128, 0, 50), 50, "capped at n_all");
  check_eq(kudu::abort_index_for_cycle(1017 + 128 * 49, 1000, 128, 0, 50), 50, "in the last decision: n_all");
  check_eq(kudu::abort_index_for_cycle(1017 + 128 * 49 - 1, 1000, 128, 0, 50), 49, "before the last decision");
}

// ---------------------------------------------------------------------------
// (13) Model::tick: pole form and hold rule (6.7), pulse statistics (6.8), monitor (6.9)
// ---------------------------------------------------------------------------
struct FormLog {
  int active = 0, held = 0, exact_updates = 0, ab_wrong = 0, emu_wrong = 0, stats_wrong = 0, mon_wrong = 0;
  int idle_flags = 0, sat_samples = 0;
  uint32_t peak_drive = 0, peak_field = 0;
  bool state_sat = false, out_sat = false;
};

// One pulse as run_pulse runs it. At every tick: (A, B) of the update against the
// rule (first-order set: (w_half_t, dw); exact set: pole(w_half_t, dw) for a pulse
// sample, else the previous (A, B)); the model's emulator against a second
// emulator fed with those coefficients; the statistics against sums kept here; the
// monitor fields against the sample.
FormLog run_form_pulse(Harness& harness, kudu::Emulator& shadow, const kudu::Descriptor& desc,
                       const std::vector<kudu::TableEntry>& tables, int ticks_until_first, int ticks_after,
                       int abort_at = -1, int abort_call_tick = -1, bool after_load = false,
                       const kudu::TickIn* fixed_in = nullptr) {
  FormLog log;
  harness.model.arm_pulse(desc, tables, ticks_until_first);
  kudu::TickOut prev = harness.last;
  const int total = ticks_until_first + static_cast<int>(desc.n_all()) + ticks_after;
  const int n_all = static_cast<int>(desc.n_all());
  for (int t = 1; t <= total; ++t) {
    if (t == abort_call_tick) harness.model.abort_from(abort_at, after_load);
    const kudu::TickIn in = fixed_in ? *fixed_in : harness.random_in();
    const kudu::TickOut out = harness.tick(in);
    const int sample = t - ticks_until_first;
    const bool in_pulse = sample >= 0 && sample < n_all;
    const bool aborted = in_pulse && abort_at >= 0 && sample >= abort_at;
    const bool active = in_pulse && !aborted;
    const kudu::Descriptor& set = harness.model.active();
    kudu::PoleCoef want = prev.ab;
    if (!set.pole_exact) {
      want = kudu::PoleCoef{set.w_half_t, out.dw};
    } else if (active) {
      want = kudu::pole(set.w_half_t, out.dw);
      ++log.exact_updates;
    } else {
      ++log.held;
    }
    if (out.ab != want) ++log.ab_wrong;
    shadow.update_ab(want, set.f, out.emu_drive, out.emu_beam, active && sample == 0, out.phase);
    if (shadow.out() != out.emu_v || shadow.state_sat() != out.emu_state_sat ||
        shadow.out_sat() != out.emu_out_sat) {
      ++log.emu_wrong;
    }
    if (active) {
      ++log.active;
      log.peak_drive = std::max(log.peak_drive, kudu::peak_square(out.dac));
      log.peak_field = std::max(log.peak_field, kudu::peak_square(out.ctrl.y));
      if (shadow.state_sat() || shadow.out_sat()) ++log.sat_samples;
      log.state_sat = log.state_sat || shadow.state_sat();
      log.out_sat = log.out_sat || shadow.out_sat();
    } else if (shadow.state_sat() || shadow.out_sat()) {
      ++log.idle_flags;
    }
    if (harness.model.peak_drive_sq() != log.peak_drive || harness.model.peak_field_sq() != log.peak_field ||
        harness.model.emu_sat_count() != std::min(log.sat_samples, 65535) ||
        harness.model.emu_state_sat() != log.state_sat || harness.model.emu_out_sat() != log.out_sat) {
      ++log.stats_wrong;
    }
    // Monitor: valid for a pulse sample, fields of that sample; held otherwise.
    if (out.mon_valid != active) ++log.mon_wrong;
    if (active) {
      const int want_phase = sample < static_cast<int>(desc.fill_len) ? 1 : (sample < static_cast<int>(desc.n_tab()) ? 2 : 3);
      if (out.mon_u != out.dac || out.mon_v != out.ctrl.y || out.mon_index != sample ||
          out.mon_phase != want_phase || out.mon_first != (sample == 0) || out.mon_last != (sample == n_all - 1)) {
        ++log.mon_wrong;
      }
      if (want_phase == 3 && out.mon_u != Cplx{}) ++log.mon_wrong;  // zero drive in decay
    } else if (out.mon_u != prev.mon_u || out.mon_v != prev.mon_v || out.mon_index != prev.mon_index ||
               out.mon_phase != prev.mon_phase || out.mon_first != prev.mon_first ||
               out.mon_last != prev.mon_last) {
      ++log.mon_wrong;
    }
    prev = out;
  }
  return log;
}

void check_form(const FormLog& log, const std::string& name) {
  check(log.ab_wrong == 0, name + ": (A, B) of every update (" + std::to_string(log.ab_wrong) + " wrong)");
  check(log.emu_wrong == 0, name + ": emulator output and flags with those (A, B)");
  check(log.stats_wrong == 0, name + ": peaks, emu_sat_count and sticky flags");
  check(log.mon_wrong == 0, name + ": monitor valid, fields and hold (" + std::to_string(log.mon_wrong) + " wrong)");
}

void test_pole_form_model() {
  Harness harness;
  harness.model.reset();
  kudu::Emulator shadow(kudu::Config{kDataW, 32});
  shadow.reset();
  check(harness.model.coef() == kudu::PoleCoef{}, "(A, B) zero after reset");

  // Exact pulse: broken-line detuning; the (A, B) follow pole(a, dw) sample by sample.
  kudu::Descriptor exact1 = base_pulse(21);
  exact1.pole_exact = true;
  exact1.fill_len = 6;
  exact1.flat_len = 7;
  exact1.decay_len = 5;
  exact1.detune_start = -kDetune300Hz;
  exact1.fill_slope = 40000000;
  exact1.flat_slope = -30000000;
  FormLog log = run_form_pulse(harness, shadow, exact1, ff_tables(exact1, 9000), 3, 4);
  check_form(log, "exact pulse");
  check(log.active == 18 && log.exact_updates == 18 && log.held == 5, "exact pulse: 18 pole updates, 5 held after");
  check(harness.last.ab == kudu::pole(exact1.w_half_t, harness.last.dw), "between pulses: pole of the held dw");
  const kudu::PoleCoef exact1_last = harness.last.ab;

  // First-order pulse: (w_half_t, dw) at every update, between pulses too.
  kudu::Descriptor first1 = base_pulse(22);
  first1.w_half_t = 3 * kTeslaWHalfT;
  log = run_form_pulse(harness, shadow, first1, ff_tables(first1, 7000), 2, 3);
  check_form(log, "first-order pulse");
  check(log.held == 1 && log.exact_updates == 0, "first-order pulse: no pole updates; the tick before its load holds");
  check(harness.last.ab == kudu::PoleCoef{first1.w_half_t, harness.last.dw}, "first-order between pulses");
  check(harness.last.ab != exact1_last, "the form really changed");
  const kudu::PoleCoef first1_last = harness.last.ab;

  // Exact pulse cut after the active-set load, before sample 0's decision: the set
  // is exact but no sample runs, so every update keeps the first-order (A, B).
  kudu::Descriptor exact_cut = exact1;
  exact_cut.tag = 23;
  log = run_form_pulse(harness, shadow, exact_cut, ff_tables(exact_cut, 9000), 3, 3, 0, 3, true);
  check_form(log, "exact pulse cut after the load");
  check(harness.model.active().tag == 23 && harness.model.active().pole_exact, "cut after load: the set loaded");
  check(log.active == 0 && log.held == static_cast<int>(exact_cut.n_all()) + 4,
        "cut after load: every update from the load on held");
  check(harness.last.ab == first1_last, "cut after load: the first-order (A, B) held");
  check(harness.last.ab != kudu::pole(exact_cut.w_half_t, harness.last.dw), "the held value differs from a new pole");

  // Exact pulse aborted from sample 5: samples 5 on and the gap after keep pole(a, dw_4).
  kudu::Descriptor exact2 = exact1;
  exact2.tag = 24;
  exact2.w_half_t = 5 * kTeslaWHalfT;
  log = run_form_pulse(harness, shadow, exact2, ff_tables(exact2, 9000), 2, 3, 5, 2 + 3);
  check_form(log, "exact pulse aborted from 5");
  check(log.active == 5 && log.exact_updates == 5, "aborted exact pulse: five pole updates");

  // Late start of an exact pulse (cut before the load): the set stays, so do (A, B).
  const kudu::PoleCoef before_late = harness.last.ab;
  kudu::Descriptor late = exact1;
  late.tag = 25;
  late.w_half_t = 0;
  log = run_form_pulse(harness, shadow, late, ff_tables(late, 9000), 3, 1, 0, 1);
  check_form(log, "late start");
  check(harness.model.active().tag == 24 && harness.last.ab == before_late, "late start: set and (A, B) unchanged");

  // Saturating exact pulse on the emulator detector input: the state clips in the
  // pulse and the output stays clipped for a while after it; only pulse samples count.
  kudu::Descriptor hot = base_pulse(26);
  hot.pole_exact = true;
  hot.det_emu = true;
  hot.f = Cplx{kEMax, kEMax};
  hot.u0 = Cplx{0, 0};
  hot.fill_len = 40;
  hot.flat_len = 10;
  hot.decay_len = 30;
  hot.detune_start = 0;
  hot.fill_slope = 0;
  hot.flat_slope = 0;
  std::vector<kudu::TableEntry> hot_tables(hot.n_tab());
  for (auto& entry : hot_tables) entry.ff = Cplx{kMax18, kMax18};
  log = run_form_pulse(harness, shadow, hot, hot_tables, 1, 40);
  check_form(log, "saturating exact pulse");
  std::printf("MEASURED model_emu_sat samples=%d idle_flagged=%d peak_drive_sq=%u peak_field_sq=%u\n",
              harness.model.emu_sat_count(), log.idle_flags, harness.model.peak_drive_sq(),
              harness.model.peak_field_sq());
  check(harness.model.emu_sat_count() > 20 && harness.model.emu_state_sat() && harness.model.emu_out_sat(),
        "saturating pulse: count and both sticky flags");
  check(log.idle_flags > 10, "saturating pulse: clipped updates after the pulse exist and do not count");
  check(harness.model.peak_drive_sq() == kudu::peak_square(Cplx{kMax18, kMax18}), "peak drive of full-scale FF");
  check(harness.model.peak_field_sq() > 0, "peak field seen through the emulator");
  harness.model.clear_stats();
  check(harness.model.peak_drive_sq() == 0 && harness.model.peak_field_sq() == 0 && harness.model.emu_sat_count() == 0 &&
            !harness.model.emu_state_sat() && !harness.model.emu_out_sat() && harness.model.sat_count() == 0,
        "clear_stats zeroes the statistics");
  for (int t = 0; t < 5; ++t) {
    const kudu::TickOut out = harness.tick(harness.random_in());
    shadow.update_ab(out.ab, harness.model.active().f, out.emu_drive, out.emu_beam, false, out.phase);
  }
  check(harness.model.emu_sat_count() == 0 && !harness.model.emu_out_sat() && harness.model.peak_field_sq() == 0,
        "updates between pulses leave the cleared statistics at zero");

  // A first-order pulse after the exact ones: (w_half_t, dw) again from its first sample.
  kudu::Descriptor first2 = base_pulse(27);
  first2.det_emu = true;
  log = run_form_pulse(harness, shadow, first2, ff_tables(first2, 4000), 2, 2);
  check_form(log, "first-order pulse after exact ones");

  // Reset in operation: (A, B) back to zero, first-order.
  kudu::Descriptor exact3 = exact1;
  exact3.tag = 28;
  harness.model.arm_pulse(exact3, ff_tables(exact3, 9000), 1);
  for (int t = 0; t < 4; ++t) harness.tick(harness.random_in());
  check(harness.last.ab == kudu::pole(exact3.w_half_t, harness.last.dw), "exact pulse running before the reset");
  harness.model.reset();
  const kudu::TickOut after = harness.tick(harness.random_in());
  check(after.ab == kudu::PoleCoef{} && !after.mon_valid && after.mon_index == 0 && after.mon_u == Cplx{},
        "reset: (A, B) zero, monitor cleared");
}

}  // namespace

int main() {
  test_decay();
  test_decay_stall();
  test_gain_saturation();
  test_corners();
  test_detector_inverse();
  test_descriptor();
  test_model_tick();
  test_pole_accuracy();
  test_exact_decay();
  test_first_order_gap();
  test_emulator_flags();
  test_timing();
  test_pole_form_model();
  const bool pass = g_failures == 0 && g_checks > 100;
  std::printf("MEASURED model_selfcheck checks=%d failures=%d steps=%ld\n", g_checks, g_failures, g_steps);
  std::printf("RESULT %s model_selfcheck: %d checks, %d failed\n", pass ? "PASS" : "FAIL", g_checks,
              g_failures);
  return pass ? 0 : 1;
}
