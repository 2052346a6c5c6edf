// The plant outside kudu_llrf that benches share: the klystron (Saleh's AM/AM and AM/PM model)
// with its inverse predistortion table, and the eight cavity probes with the vector-sum
// calibration that undoes them. Written from those models here, not from the RTL.
#pragma once

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <vector>

#include "kudu_model.h"
#include "kudu_predistort_model.h"
#include "kudu_vsum_model.h"
#include "llrf_bench.h"

namespace kudu_bench {

// Saleh's two-parameter model of a saturating amplifier (A. A. M. Saleh, "Frequency-independent
// and frequency-dependent nonlinear models of TWT amplifiers", 1981), with the coefficients of
// that paper's TWT fit: A(r) = aa r / (1 + ba r^2), Phi(r) = ap r^2 / (1 + bp r^2).
constexpr double kSalehAlphaA = 2.1587;
constexpr double kSalehBetaA = 1.1517;
constexpr double kSalehAlphaP = 4.0033;
constexpr double kSalehBetaP = 9.1040;

inline double saleh_amplitude(double amp) { return kSalehAlphaA * amp / (1.0 + kSalehBetaA * amp * amp); }
inline double saleh_phase(double amp) { return kSalehAlphaP * amp * amp / (1.0 + kSalehBetaP * amp * amp); }

// The klystron: drive code in, output code out (Q1.17 both), rounded and clipped.
inline kudu::Cplx klystron(const kudu::Cplx& drive) {
  const std::complex<double> input(drive.re / kFullScale, drive.im / kFullScale);
  const double amp = std::abs(input);
  if (amp == 0.0) return kudu::Cplx{};
  const std::complex<double> out = std::polar(saleh_amplitude(amp), std::arg(input) + saleh_phase(amp));
  return kudu::Cplx{clamp_bits(out.real() * kFullScale, kPinW), clamp_bits(out.imag() * kFullScale, kPinW)};
}

// The inverse table over |u|^2 (entry j at |u|^2 = j/depth) for a chain of linear gain `gain`:
// P = r'/r e^(-i Phi(r')) with A(r') = gain r up to the klystron's saturation, r' held at
// saturation beyond it. Entries are Q3.(N-3).
inline std::vector<kudu_pd::Pair> inverse_table(double gain, int depth) {
  const double r_sat = 1.0 / std::sqrt(kSalehBetaA);
  const double a_max = saleh_amplitude(r_sat);
  std::vector<kudu_pd::Pair> table(depth);
  for (int j = 0; j < depth; ++j) {
    std::complex<double> corr;
    if (j == 0) {
      corr = gain / kSalehAlphaA;  // the small-signal limit
    } else {
      const double amp = std::sqrt(static_cast<double>(j) / depth);
      const double target = gain * amp;
      double r_in = r_sat;
      if (target < a_max) {
        // ba t r'^2 - aa r' + t = 0, the root below saturation.
        const double disc = kSalehAlphaA * kSalehAlphaA - 4.0 * kSalehBetaA * target * target;
        r_in = (kSalehAlphaA - std::sqrt(disc)) / (2.0 * kSalehBetaA * target);
      }
      corr = std::polar(r_in / amp, -saleh_phase(r_in));
    }
    const double one = std::ldexp(1.0, kPinW - 3);
    table[j] = {clamp_bits(corr.real() * one, kPinW), clamp_bits(corr.imag() * one, kPinW)};
  }
  return table;
}

constexpr int kNumProbes = kudu_vsum::kNumCh;
constexpr int kProbeFrac = 16;  // probe gain, Q2.16 in 20 bits

// One cavity probe: p = G v + o (G in Q2.16, o in Q1.17).
struct Probe {
  int64_t gain_re = 0, gain_im = 0;
  int64_t off_re = 0, off_im = 0;
  std::complex<double> gain() const {
    return {std::ldexp(static_cast<double>(gain_re), -kProbeFrac), std::ldexp(static_cast<double>(gain_im), -kProbeFrac)};
  }
};

// The probes' IF samples of one tick from the cavity field v (Q1.17), up-converted at `phase`.
inline void make_probes(const Probe probes[kNumProbes], const kudu::Cplx& field, int phase, int64_t out[kNumProbes]) {
  for (int c = 0; c < kNumProbes; ++c) {
    const __int128 re = static_cast<__int128>(probes[c].gain_re) * field.re -
                        static_cast<__int128>(probes[c].gain_im) * field.im;
    const __int128 im = static_cast<__int128>(probes[c].gain_re) * field.im +
                        static_cast<__int128>(probes[c].gain_im) * field.re;
    const int64_t p_re =
        kudu_vsum::sat_to(kudu_vsum::round_half_up(re, kProbeFrac) + probes[c].off_re, kPinW, nullptr);
    const int64_t p_im =
        kudu_vsum::sat_to(kudu_vsum::round_half_up(im, kProbeFrac) + probes[c].off_im, kPinW, nullptr);
    out[c] = kudu_vsum::upconvert(p_re, p_im, phase, kPinW);
  }
}

// The calibration set that undoes the enabled probes: K_c = 1 / (n G_c), B = -sum K_c o_c with
// the quantized K.
inline kudu_vsum::Set calibration(const Probe probes[kNumProbes], uint32_t ch_en) {
  kudu_vsum::Set set;
  set.ch_en = ch_en;
  int enabled = 0;
  for (int c = 0; c < kNumProbes; ++c) enabled += (ch_en >> c) & 1u;
  std::complex<double> offset(0.0, 0.0);
  for (int c = 0; c < kNumProbes; ++c) {
    const std::complex<double> coef = 1.0 / (probes[c].gain() * static_cast<double>(std::max(enabled, 1)));
    set.coef[c].re = clamp_bits(std::ldexp(coef.real(), kudu_vsum::kCoefFrac), kudu_vsum::kCoefW);
    set.coef[c].im = clamp_bits(std::ldexp(coef.imag(), kudu_vsum::kCoefFrac), kudu_vsum::kCoefW);
    if ((ch_en >> c) & 1u) {
      const std::complex<double> quant(std::ldexp(static_cast<double>(set.coef[c].re), -kudu_vsum::kCoefFrac),
                                       std::ldexp(static_cast<double>(set.coef[c].im), -kudu_vsum::kCoefFrac));
      offset += quant * std::complex<double>(static_cast<double>(probes[c].off_re),
                                             static_cast<double>(probes[c].off_im));
    }
  }
  set.offset_re = clamp_bits(-offset.real(), kudu_vsum::kOffW);
  set.offset_im = clamp_bits(-offset.imag(), kudu_vsum::kOffW);
  return set;
}

// The probes' IF samples on a wrapper's packed channel pins, 18 bits a channel.
template <class Top>
void drive_probe_pins(Top& top, const int64_t ch_data[kNumProbes]) {
  uint32_t words[5] = {0, 0, 0, 0, 0};
  for (int c = 0; c < kNumProbes; ++c) {
    const uint64_t raw = static_cast<uint64_t>(ch_data[c]) & ((1u << kPinW) - 1);
    for (int bit = 0; bit < kPinW; ++bit) {
      const int pos = c * kPinW + bit;
      if ((raw >> bit) & 1u) words[pos / 32] |= 1u << (pos % 32);
    }
  }
  for (int word = 0; word < 5; ++word) top.ch_data_i[word] = words[word];
}

// Channel c of a packed 18-bit-a-channel output, sign-extended.
inline int64_t probe_lane(const uint32_t* words, int c) {
  uint64_t raw = 0;
  for (int bit = 0; bit < kPinW; ++bit) {
    const int pos = c * kPinW + bit;
    if ((words[pos / 32] >> (pos % 32)) & 1u) raw |= uint64_t{1} << bit;
  }
  return kudu::sign_extend(raw, kPinW);
}

}  // namespace kudu_bench
