// Runs the bit-true emulator and detuning generator over the TESLA parameter set,
// random parameter sets from fixed seeds and the ends of the detuning range, in both
// pole forms (first-order and exact), and writes the sample trace that the
// double-precision check of Eq. (3) (*Superconducting cavity driving with FPGA
// controller*) reads.
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "kudu_model.h"

namespace {

constexpr double kTwoPi = 6.283185307179586;
constexpr double kEScale = 17179869184.0;         // 2^34, E format
constexpr double kSlopeScale = 70368744177664.0;  // 2^46, slope format
constexpr int kDataW = 18;
constexpr int kStateW = 32;
constexpr int kMaxSamples = 4096;
constexpr int kDefaultRandomSets = 24;
constexpr uint64_t kBaseSeed = 0x6b75647545ULL;
constexpr double kFullScale = 131072.0;  // 2^(DATA_W-1)
constexpr int64_t kEMax = 2147483647;     // ends of the E-format detuning range
constexpr int64_t kEMin = -2147483648LL;
constexpr int64_t kSlopeMax = 2147483647;  // ends of the slope range
constexpr int64_t kSlopeMin = -2147483648LL;

struct Pulse {
  std::string name;
  kudu::Descriptor desc;
  std::vector<kudu::Cplx> drive;  // fill and flattop samples; decay is zero by the spec
};

// Uniform double in [lo, hi) from the raw generator (portable across libraries).
double uniform(std::mt19937_64& rng, double lo, double hi) {
  const double unit = static_cast<double>(rng() >> 11) * (1.0 / 9007199254740992.0);
  return lo + (hi - lo) * unit;
}

int64_t uniform_int(std::mt19937_64& rng, int64_t lo, int64_t hi) {  // inclusive
  return lo + static_cast<int64_t>(rng() % static_cast<uint64_t>(hi - lo + 1));
}

int64_t clamp_data(double value) {
  const double lim = kFullScale - 1.0;
  if (value > lim) value = lim;
  if (value < -kFullScale) value = -kFullScale;
  return static_cast<int64_t>(std::llround(value));
}

int64_t clamp_i32(double value) {
  if (value > 2147483647.0) value = 2147483647.0;
  if (value < -2147483648.0) value = -2147483648.0;
  return static_cast<int64_t>(std::llround(value));
}

// E of the descriptor's pole form in double precision, for planning drives only.
std::complex<double> plan_pole(const kudu::Descriptor& desc, double w_half_t, double dw) {
  if (desc.pole_exact) return std::exp(std::complex<double>(-w_half_t, dw));
  return std::complex<double>(1.0 - w_half_t, dw);
}

// The TESLA cavity of *Superconducting cavity driving with FPGA controller*
// (section 4): f_half = 217 Hz at T = 1 us, a fill with constant drive, a flattop
// that holds the field against the broken-line detuning, beam in the flattop and a
// free decay. The flattop drive is the steady state of the pulse's own pole form.
Pulse tesla_pulse(bool exact) {
  Pulse pulse;
  pulse.name = exact ? "tesla_exact" : "tesla";
  kudu::Descriptor& desc = pulse.desc;
  desc.pole_exact = exact;
  desc.fill_len = 500;
  desc.flat_len = 800;
  desc.decay_len = 1200;
  desc.w_half_t = 23423913;
  const double w_half_t = static_cast<double>(desc.w_half_t) / kEScale;
  const double f_mag = 1.3 * w_half_t;  // resonant steady state |v| = 1.3 |u|
  const double f_phase = 0.6;
  desc.f.re = std::llround(f_mag * std::cos(f_phase) * kEScale);
  desc.f.im = std::llround(f_mag * std::sin(f_phase) * kEScale);
  const double det_start_hz = -30.0;
  const double det_fill_end_hz = 60.0;
  const double det_flat_end_hz = 120.0;
  desc.detune_start = std::llround(kTwoPi * det_start_hz * 1e-6 * kEScale);
  desc.fill_slope =
      std::llround(kTwoPi * (det_fill_end_hz - det_start_hz) * 1e-6 / desc.fill_len * kSlopeScale);
  desc.flat_slope =
      std::llround(kTwoPi * (det_flat_end_hz - det_fill_end_hz) * 1e-6 / desc.flat_len * kSlopeScale);
  desc.ub = kudu::Cplx{static_cast<int64_t>(0.1 * kFullScale), static_cast<int64_t>(-0.05 * kFullScale)};
  desc.ub_start = 700;
  desc.ub_len = 400;

  // Fill: constant forward drive. Flattop: the steady-state drive u = (1 - E)·V / F
  // for the field level the fill reached.
  const double fill_drive = 0.6 * kFullScale;
  const std::complex<double> gain_f(static_cast<double>(desc.f.re) / kEScale,
                                    static_cast<double>(desc.f.im) / kEScale);
  std::complex<double> field(0.0, 0.0);
  double dw = static_cast<double>(desc.detune_start) / kEScale;
  for (uint32_t k = 0; k < desc.n_tab(); ++k) {
    if (k > 0) dw += static_cast<double>(k < desc.fill_len ? desc.fill_slope : desc.flat_slope) / kSlopeScale;
    const std::complex<double> pole = plan_pole(desc, w_half_t, dw);
    std::complex<double> drive(fill_drive, 0.0);
    if (k >= desc.fill_len) {
      drive = (1.0 - pole) * field / gain_f;
    } else {
      field = pole * field + gain_f * drive;
    }
    pulse.drive.push_back(kudu::Cplx{clamp_data(drive.real()), clamp_data(drive.imag())});
  }
  return pulse;
}

// A random parameter set that keeps |v| below full scale: |dw| <= sqrt(w_half_T)/2
// keeps the first-order |E| below one, and |F| is sized so that the resonant steady
// state |F|·|u - ub|/w_half_T stays below 0.8 of full scale for the largest |u - ub|.
// Odd-numbered sets run the exact form, even ones the first-order form.
Pulse random_pulse(int index) {
  std::mt19937_64 rng(kBaseSeed + static_cast<uint64_t>(index) * 7919U);
  Pulse pulse;
  kudu::Descriptor& desc = pulse.desc;
  desc.pole_exact = (index & 1) == 1;
  pulse.name = "random" + std::to_string(index) + (desc.pole_exact ? "x" : "");

  const double w_half_t_target = std::exp2(uniform(rng, -12.0, -6.0));
  desc.w_half_t = std::llround(w_half_t_target * kEScale);
  const double w_half_t = static_cast<double>(desc.w_half_t) / kEScale;
  // Half the sets detune by a few bandwidths, half out to the stability bound.
  const bool wide_detuning = uniform_int(rng, 0, 1) == 1;
  const double dw_max = wide_detuning ? 0.5 * std::sqrt(w_half_t) : std::fmin(0.5 * std::sqrt(w_half_t), 3.0 * w_half_t);

  const double drive_lim = uniform(rng, 0.2, 0.95);  // per component, of full scale
  const double beam_lim = uniform(rng, 0.0, 0.3);
  const double err_max = std::sqrt(2.0) * (drive_lim + beam_lim);
  const double f_mag = uniform(rng, 0.5, 1.0) * 0.8 * w_half_t / err_max;
  const double f_phase = uniform(rng, -3.14159, 3.14159);
  desc.f.re = std::llround(f_mag * std::cos(f_phase) * kEScale);
  desc.f.im = std::llround(f_mag * std::sin(f_phase) * kEScale);

  // Lengths: tens to a few thousand samples, sometimes with an empty fill or flattop.
  const int shape = static_cast<int>(uniform_int(rng, 0, 9));
  desc.fill_len = shape == 0 ? 0 : static_cast<uint32_t>(uniform_int(rng, 10, 1200));
  desc.flat_len = shape == 1 ? 0 : static_cast<uint32_t>(uniform_int(rng, 10, 1500));
  desc.decay_len = static_cast<uint32_t>(uniform_int(rng, 10, 1300));
  if (desc.n_all() > static_cast<uint32_t>(kMaxSamples)) desc.decay_len = kMaxSamples - desc.n_tab();

  // Detuning: constant (both slopes zero) in a third of the sets, one slope zero in
  // some, else a broken line through random corner values within +-dw_max.
  const double det0 = uniform(rng, -dw_max, dw_max);
  const double det1 = uniform(rng, -dw_max, dw_max);
  const double det2 = uniform(rng, -dw_max, dw_max);
  desc.detune_start = std::llround(det0 * kEScale);
  const int slope_kind = static_cast<int>(uniform_int(rng, 0, 5));
  if (slope_kind >= 2 && desc.fill_len > 0) {
    desc.fill_slope = clamp_i32((det1 - det0) / desc.fill_len * kSlopeScale);
  }
  if ((slope_kind == 3 || slope_kind >= 4) && desc.flat_len > 0) {
    const double det_fill_end = det0 + static_cast<double>(desc.fill_slope) / kSlopeScale * desc.fill_len;
    desc.flat_slope = clamp_i32((det2 - det_fill_end) / desc.flat_len * kSlopeScale);
  }
  if (slope_kind == 2) desc.flat_slope = 0;

  // Drive: segments of constant value or a random walk, within +-drive_lim.
  const double lim = drive_lim * kFullScale;
  uint32_t sample = 0;
  while (sample < desc.n_tab()) {
    const uint32_t seg = static_cast<uint32_t>(uniform_int(rng, 20, 400));
    const bool walk = uniform_int(rng, 0, 1) == 1;
    double u_re = uniform(rng, -lim, lim);
    double u_im = uniform(rng, -lim, lim);
    const double step = uniform(rng, 0.001, 0.02) * kFullScale;
    for (uint32_t j = 0; j < seg && sample < desc.n_tab(); ++j, ++sample) {
      if (walk) {
        u_re = std::fmin(lim, std::fmax(-lim, u_re + uniform(rng, -step, step)));
        u_im = std::fmin(lim, std::fmax(-lim, u_im + uniform(rng, -step, step)));
      }
      pulse.drive.push_back(kudu::Cplx{clamp_data(u_re), clamp_data(u_im)});
    }
  }

  // Beam: one phasor inside a random window, which may reach into decay.
  const double blim = beam_lim * kFullScale;
  desc.ub = kudu::Cplx{clamp_data(uniform(rng, -blim, blim)), clamp_data(uniform(rng, -blim, blim))};
  desc.ub_start = static_cast<uint32_t>(uniform_int(rng, 0, desc.n_all() - 1));
  desc.ub_len = static_cast<uint32_t>(uniform_int(rng, 0, desc.n_all()));
  return pulse;
}

// Exact-form pulses at the ends of the detuning range (|dw T| up to 2^-3 rad per
// sample, where the first-order |E| would exceed one): constant detuning at each
// end, and broken lines that leave each end at the largest slopes. |F| is small
// enough that the field's transient stays below full scale.
Pulse range_end_pulse(int which) {
  Pulse pulse;
  kudu::Descriptor& desc = pulse.desc;
  desc.pole_exact = true;
  desc.w_half_t = 23423913;
  const bool ramp = which >= 2;
  const bool low_end = (which & 1) == 0;
  const double f_mag = ramp ? 0.035 : 0.05;
  desc.f.re = std::llround(f_mag * std::cos(0.3) * kEScale);
  desc.f.im = std::llround(f_mag * std::sin(0.3) * kEScale);
  desc.detune_start = low_end ? kEMin : kEMax;
  desc.fill_len = ramp ? 1500 : 700;
  desc.flat_len = ramp ? 1000 : 900;
  desc.decay_len = ramp ? 1596 : 1200;
  if (ramp) {
    // Away from the end in fill, back towards it in flattop; the accumulator never clips.
    desc.fill_slope = low_end ? kSlopeMax : kSlopeMin;
    desc.flat_slope = low_end ? kSlopeMin : kSlopeMax;
  }
  pulse.name = std::string("exact_") + (ramp ? "ramp_" : "") + (low_end ? "dmin" : "dmax");
  desc.ub = kudu::Cplx{6000, -4000};
  desc.ub_start = 300;
  desc.ub_len = 900;
  for (uint32_t k = 0; k < desc.n_tab(); ++k) {
    const bool fill = k < desc.fill_len;
    pulse.drive.push_back(fill ? kudu::Cplx{91750, 0} : kudu::Cplx{45875, -20000});
  }
  return pulse;
}

bool write_pulse(FILE* out, Pulse& pulse) {
  const kudu::Config cfg{kDataW, kStateW};
  kudu::Emulator emulator(cfg);
  kudu::Detuning detuning;
  emulator.reset();
  detuning.reset();
  const kudu::Descriptor& desc = pulse.desc;
  std::fprintf(out, "pulse %s\n", pulse.name.c_str());
  std::fprintf(out, "param data_w %d\nparam state_w %d\n", kDataW, kStateW);
  std::fprintf(out, "param pole_exact %d\n", desc.pole_exact ? 1 : 0);
  std::fprintf(out, "param w_half_t %lld\n", static_cast<long long>(desc.w_half_t));
  std::fprintf(out, "param f_re %lld\nparam f_im %lld\n", static_cast<long long>(desc.f.re),
               static_cast<long long>(desc.f.im));
  std::fprintf(out, "param detune_start %lld\n", static_cast<long long>(desc.detune_start));
  std::fprintf(out, "param fill_slope %lld\nparam flat_slope %lld\n",
               static_cast<long long>(desc.fill_slope), static_cast<long long>(desc.flat_slope));
  std::fprintf(out, "param fill_len %u\nparam flat_len %u\nparam decay_len %u\n", desc.fill_len,
               desc.flat_len, desc.decay_len);
  const int64_t full_scale = 1 << (kDataW - 1);
  int64_t peak = 0;
  bool clipped = false;
  for (uint32_t k = 0; k < desc.n_all(); ++k) {
    const bool fill = k < desc.fill_len;
    const bool flat = !fill && k < desc.n_tab();
    if (k == 0) {
      detuning.first(desc);
    } else {
      detuning.step(fill ? 1 : (flat ? 2 : 0), desc);
    }
    const kudu::Cplx drive = (fill || flat) ? pulse.drive[k] : kudu::Cplx{};
    const bool in_beam = k >= desc.ub_start && k < desc.ub_start + desc.ub_len;
    const kudu::Cplx beam = in_beam ? desc.ub : kudu::Cplx{};
    // Every sample of the pulse runs, so the exact form takes pole(a, dw_k) each time.
    const kudu::PoleCoef coef = desc.pole_exact ? kudu::pole(desc.w_half_t, detuning.dw())
                                                : kudu::PoleCoef{desc.w_half_t, detuning.dw()};
    emulator.update_ab(coef, desc.f, drive, beam, k == 0, static_cast<int>(k & 3));
    clipped = clipped || emulator.state_sat() || emulator.out_sat();
    const kudu::Cplx v_out = emulator.out();
    peak = std::max(peak, std::max(v_out.re < 0 ? -v_out.re : v_out.re, v_out.im < 0 ? -v_out.im : v_out.im));
    std::fprintf(out, "s %u %lld %lld %lld %lld %lld %lld\n", k, static_cast<long long>(drive.re),
                 static_cast<long long>(drive.im), static_cast<long long>(beam.re),
                 static_cast<long long>(beam.im), static_cast<long long>(v_out.re),
                 static_cast<long long>(v_out.im));
  }
  // The sets are sized to stay clear of full scale; a clipped trace would test
  // saturation, not Eq. (3).
  if (peak >= full_scale - 1 || clipped) {
    std::fprintf(stderr, "emu_trace: pulse %s reaches full scale (%lld)\n", pulse.name.c_str(),
                 static_cast<long long>(peak));
    return false;
  }
  std::printf("emu_trace: pulse %-16s %-11s n=%-5u peak=%.3f FS slopes=%s\n", pulse.name.c_str(),
              desc.pole_exact ? "exact" : "first-order", desc.n_all(),
              static_cast<double>(peak) / static_cast<double>(full_scale),
              (desc.fill_slope == 0 && desc.flat_slope == 0) ? "zero" : "broken-line");
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: emu_trace OUT_FILE [RANDOM_SETS]\n");
    return 2;
  }
  const int random_sets = argc > 2 ? std::atoi(argv[2]) : kDefaultRandomSets;
  FILE* out = std::fopen(argv[1], "w");
  if (!out) {
    std::fprintf(stderr, "emu_trace: cannot open %s\n", argv[1]);
    return 2;
  }
  std::fprintf(out, "# kudu-llrf emulator trace from the bit-true model\n");
  std::fprintf(out, "# s k u_re u_im ub_re ub_im v_re v_im, DATA_W units\n");
  bool ok = true;
  std::vector<Pulse> pulses;
  pulses.push_back(tesla_pulse(false));
  pulses.push_back(tesla_pulse(true));
  for (int which = 0; which < 4; ++which) pulses.push_back(range_end_pulse(which));
  for (int i = 0; i < random_sets; ++i) pulses.push_back(random_pulse(i));
  int exact = 0;
  int constant_sets = 0;
  for (Pulse& pulse : pulses) {
    exact += pulse.desc.pole_exact ? 1 : 0;
    if (pulse.desc.fill_slope == 0 && pulse.desc.flat_slope == 0) ++constant_sets;
    ok &= write_pulse(out, pulse);
  }
  std::fclose(out);
  std::printf("emu_trace: %zu pulses (%d exact, %d with constant detuning) -> %s\n", pulses.size(), exact,
              constant_sets, argv[1]);
  return ok ? 0 : 1;
}
