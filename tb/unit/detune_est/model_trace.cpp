// Drives the kudu_detune_est bit-true model with random and corner samples and
// decaying pulses, and writes what the double-precision check needs: each
// sample with its predecessor and outputs, each fitted sample and each record.
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>

#include "kudu_detune_est_model.h"

namespace {

namespace de = kudu_detune_est;

constexpr int64_t kFull = (int64_t{1} << 17) - 1;

int64_t clamp18(double value) {
  const double r = std::floor(value + 0.5);
  if (r > static_cast<double>(kFull)) return kFull;
  if (r < -static_cast<double>(kFull) - 1) return -kFull - 1;
  return static_cast<int64_t>(r);
}

class Tracer {
 public:
  Tracer(FILE* out, uint64_t seed) : out_(out), rng_(seed) {}

  double real(double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng_); }
  int64_t uniform(int64_t lo, int64_t hi) { return std::uniform_int_distribution<int64_t>(lo, hi)(rng_); }

  void configure(const de::Cfg& cfg) {
    model_.boundary(cfg);
    cfg_ = cfg;
  }

  // One pulse of decay samples from a list of values.
  template <typename Gen>
  void pulse(int count, Gen&& gen) {
    for (int k = 0; k < count; ++k) {
      de::MonIn in;
      in.index = static_cast<uint32_t>(k);
      in.phase = 3;
      in.first = k == 0;
      in.last = k == count - 1;
      gen(k, &in.v_re, &in.v_im);
      cycle_ += 128;
      const de::SampleResult res = model_.sample(cycle_, in);
      if (!res.accepted) continue;
      const de::Est& e = res.est;
      std::fprintf(out_, "S %d %d %lld %lld %lld %lld %lld %d %llu %llu %llu\n", cfg_.lag2 ? 1 : 0, e.has_pred ? 1 : 0,
                   static_cast<long long>(in.v_re), static_cast<long long>(in.v_im), static_cast<long long>(e.w_re),
                   static_cast<long long>(e.w_im), static_cast<long long>(e.dw), e.sat ? 1 : 0,
                   static_cast<unsigned long long>(e.ln), static_cast<unsigned long long>(e.mag_sq),
                   static_cast<unsigned long long>(e.pred_mag_sq));
      if (e.fit) {
        std::fprintf(out_, "F %u %llu %lld\n", e.j, static_cast<unsigned long long>(e.ln),
                     static_cast<long long>(e.dw));
      }
      if (res.solved) {
        const de::Record& r = res.rec;
        std::fprintf(out_, "R %d %u %lld %lld %lld %d %d %d\n", r.fit_ok ? 1 : 0, r.n_fit,
                     static_cast<long long>(r.w_half_t), static_cast<long long>(r.dw_start),
                     static_cast<long long>(r.dw_slope), r.wh_sat ? 1 : 0, r.start_sat ? 1 : 0,
                     r.slope_sat ? 1 : 0);
        ++records_;
      }
    }
    cycle_ += 1000;  // the solver is idle again
  }

  long records() const { return records_; }

 private:
  FILE* out_;
  std::mt19937_64 rng_;
  de::Model model_;
  de::Cfg cfg_{};
  long cycle_ = 0;
  long records_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "model_trace: needs the output file\n");
    return 1;
  }
  FILE* out = std::fopen(argv[1], "w");
  if (!out) {
    std::fprintf(stderr, "model_trace: cannot write %s\n", argv[1]);
    return 1;
  }
  const uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  Tracer tracer(out, seed);
  for (bool lag2 : {false, true}) {
    de::Cfg cfg;
    cfg.mag_min_sq = 1;
    cfg.lag2 = lag2;
    tracer.configure(cfg);
    // Random pairs: any magnitude and any angle step, every quadrant.
    tracer.pulse(6000, [&](int, int64_t* re, int64_t* im) {
      const double mag = std::ldexp(1.0, 17) * std::pow(2.0, -tracer.real(0.0, 16.0));
      const double phase = tracer.real(-3.2, 3.2);
      *re = clamp18(mag * std::cos(phase));
      *im = clamp18(mag * std::sin(phase));
    });
    // Small steps near the E range's ends and near zero at random amplitudes.
    double phase = 0.0;
    tracer.pulse(6000, [&](int k, int64_t* re, int64_t* im) {
      const double step_set[] = {0.1249, -0.1249, 1e-4, -1e-4, 0.03, -0.07};
      phase += step_set[k % 6] + tracer.real(-1e-5, 1e-5);
      const double mag = std::ldexp(1.0, 17) * tracer.real(0.02, 1.0);
      *re = clamp18(mag * std::cos(phase));
      *im = clamp18(mag * std::sin(phase));
    });
    // Magnitudes at the extremes: zero, one LSB, full scale.
    tracer.pulse(400, [&](int k, int64_t* re, int64_t* im) {
      const int64_t picks[] = {0, 1, -1, kFull, -kFull - 1, 3, -2};
      *re = picks[tracer.uniform(0, 6)];
      *im = picks[(k * 3 + tracer.uniform(0, 6)) % 7];
    });
    // Decays for the fit: TESLA-like and wider, with and without detuning noise.
    for (int round = 0; round < 30; ++round) {
      de::Cfg fit_cfg;
      fit_cfg.mag_min_sq = uint64_t{1} << 26;
      fit_cfg.fit_skip = static_cast<uint32_t>(tracer.uniform(0, 4));
      fit_cfg.fit_len = round % 3 == 0 ? static_cast<uint32_t>(tracer.uniform(2, 500)) : 0;
      fit_cfg.lag2 = lag2;
      tracer.configure(fit_cfg);
      const double a = tracer.real(1e-4, 2e-2);
      const double dw0 = tracer.real(-0.12, 0.12) * (round % 2 ? 1.0 : 0.02);
      const double slope = tracer.real(-1e-5, 1e-5);
      const double amp = tracer.real(0.3, 0.99);
      const int count = static_cast<int>(tracer.uniform(3, 4096));
      double ph = tracer.real(-3.1, 3.1);
      double mag = amp;
      tracer.pulse(count, [&](int k, int64_t* re, int64_t* im) {
        const double scale = std::ldexp(mag, 17);
        *re = clamp18(scale * std::cos(ph) + tracer.real(-2.0, 2.0));
        *im = clamp18(scale * std::sin(ph) + tracer.real(-2.0, 2.0));
        mag *= std::exp(-a);
        ph += dw0 + slope * k;
      });
    }
  }
  std::fclose(out);
  std::printf("model_trace: %ld records written to %s\n", tracer.records(), argv[1]);
  return 0;
}
