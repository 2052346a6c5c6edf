// Runs the bit-true emulator and detuning generator over the TESLA parameter set and
// random parameter sets from fixed seeds, and writes the sample trace that the
// double-precision check of Eq. (3) (*Superconducting cavity driving with FPGA
// controller*) reads.
#include <algorithm>
#include <cmath>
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

struct Pulse {
  std::string name;
  kudu::Descriptor desc;
  std::vector<kudu::Cplx> drive;  // fill and flattop samples; decay is zero by the spec
  std::vector<kudu::Cplx> beam;   // every sample; zero outside the window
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

// The TESLA cavity of *Superconducting cavity driving with FPGA controller*
// (section 4): f_half = 217 Hz at T = 1 us, a fill
// with constant drive, a flattop that holds the field against the broken-line
// detuning, beam in the flattop and a free decay.
Pulse tesla_pulse() {
  Pulse pulse;
  pulse.name = "tesla";
  kudu::Descriptor& desc = pulse.desc;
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

  // Fill: constant forward drive. Flattop: the steady-state drive of Eq. (3),
  // u = V·(w_half - i·dw)·T / F, for the field level the fill reached.
  const double fill_drive = 0.6 * kFullScale;
  const double fr = static_cast<double>(desc.f.re) / kEScale;
  const double fi = static_cast<double>(desc.f.im) / kEScale;
  double v_re = 0.0;
  double v_im = 0.0;
  double dw = static_cast<double>(desc.detune_start) / kEScale;
  for (uint32_t k = 0; k < desc.n_tab(); ++k) {
    if (k > 0) dw += static_cast<double>(k < desc.fill_len ? desc.fill_slope : desc.flat_slope) / kSlopeScale;
    double u_re = fill_drive;
    double u_im = 0.0;
    if (k >= desc.fill_len) {
      // (v_re + i v_im)(w_half_t - i dw) / F
      const double num_re = v_re * w_half_t + v_im * dw;
      const double num_im = v_im * w_half_t - v_re * dw;
      const double den = fr * fr + fi * fi;
      u_re = (num_re * fr + num_im * fi) / den;
      u_im = (num_im * fr - num_re * fi) / den;
    } else {
      const double nr = (1.0 - w_half_t) * v_re - dw * v_im + fr * u_re - fi * u_im;
      const double ni = (1.0 - w_half_t) * v_im + dw * v_re + fr * u_im + fi * u_re;
      v_re = nr;
      v_im = ni;
    }
    pulse.drive.push_back(kudu::Cplx{clamp_data(u_re), clamp_data(u_im)});
  }
  return pulse;
}

// A random parameter set that keeps |v| below full scale: |dw| <= sqrt(w_half_T)/2
// keeps |E| below one, and |F| is sized so that the resonant steady state
// |F|·|u - ub|/w_half_T stays below 0.8 of full scale for the largest |u - ub|.
Pulse random_pulse(int index) {
  std::mt19937_64 rng(kBaseSeed + static_cast<uint64_t>(index) * 7919U);
  Pulse pulse;
  pulse.name = "random" + std::to_string(index);
  kudu::Descriptor& desc = pulse.desc;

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

bool write_pulse(FILE* out, Pulse& pulse) {
  const kudu::Config cfg{kDataW, kStateW};
  kudu::Emulator emulator(cfg);
  kudu::Detuning detuning;
  emulator.reset();
  detuning.reset();
  const kudu::Descriptor& desc = pulse.desc;
  std::fprintf(out, "pulse %s\n", pulse.name.c_str());
  std::fprintf(out, "param data_w %d\nparam state_w %d\n", kDataW, kStateW);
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
    emulator.update(desc, detuning.dw(), drive, beam, k == 0);
    const kudu::Cplx v_out = emulator.out();
    peak = std::max(peak, std::max(v_out.re < 0 ? -v_out.re : v_out.re, v_out.im < 0 ? -v_out.im : v_out.im));
    std::fprintf(out, "s %u %lld %lld %lld %lld %lld %lld\n", k, static_cast<long long>(drive.re),
                 static_cast<long long>(drive.im), static_cast<long long>(beam.re),
                 static_cast<long long>(beam.im), static_cast<long long>(v_out.re),
                 static_cast<long long>(v_out.im));
  }
  // The random sets are sized to stay clear of full scale; a clipped trace would
  // test saturation, not Eq. (3).
  if (peak >= full_scale - 1) {
    std::fprintf(stderr, "emu_trace: pulse %s reaches full scale (%lld)\n", pulse.name.c_str(),
                 static_cast<long long>(peak));
    return false;
  }
  std::printf("emu_trace: pulse %-9s n=%-5u peak=%.3f FS slopes=%s\n", pulse.name.c_str(), desc.n_all(),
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
  Pulse tesla = tesla_pulse();
  ok &= write_pulse(out, tesla);
  int constant_sets = 0;
  for (int i = 0; i < random_sets; ++i) {
    Pulse pulse = random_pulse(i);
    if (pulse.desc.fill_slope == 0 && pulse.desc.flat_slope == 0) ++constant_sets;
    ok &= write_pulse(out, pulse);
  }
  std::fclose(out);
  std::printf("emu_trace: %d pulses (%d with constant detuning) -> %s\n", random_sets + 1,
              constant_sets, argv[1]);
  return ok ? 0 : 1;
}
