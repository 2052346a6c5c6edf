// Unit test of kudu_detune_est against the bit-true model kudu_detune_est::Model,
// cycle by cycle: every per-sample output at its fixed latency and every record at
// its done strobe. Directed corners (angles, the clamp, the E range, magnitudes and
// the mask, lags, windows, lost and dropped samples, solver overrun, swaps, short
// resets from random state, reset in operation, full scale), random decays; latencies.
#include <cmath>
#include <cstdint>
#include <algorithm>
#include <cstdio>
#include <vector>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vkudu_detune_est.h"
#include "kudu_detune_est_model.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

namespace de = kudu_detune_est;

constexpr double kTwoPi = 6.283185307179586;
constexpr int64_t kFull = (int64_t{1} << 17) - 1;
constexpr long kWatchdogCycles = 20000000;
constexpr int kQuiet = de::kDoneLatency + 10;  // cycles after which nothing is in flight

struct EstExpect {
  long due = 0;
  long c0 = 0;
  de::Est est;
};

struct RecExpect {
  long due = 0;
  long c0 = 0;
  de::Record rec;
};

int64_t clamp18(double value) {
  const double r = std::floor(value + 0.5);
  if (r > static_cast<double>(kFull)) return kFull;
  if (r < -static_cast<double>(kFull) - 1) return -kFull - 1;
  return static_cast<int64_t>(r);
}

class Harness {
 public:
  Harness(VerilatedContext* ctx, kudu_unit::Checker& checker, uint64_t seed)
      : dut_(new Vkudu_detune_est(ctx)), check_(checker), watchdog_(checker, kWatchdogCycles), rng_(seed) {
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    dut_->boundary_i = 0;
    dut_->mon_valid_i = 0;
    dut_->eval();
  }
  ~Harness() { dut_->final(); }

  // --- stimulus helpers ---------------------------------------------------
  int64_t uniform(int64_t lo, int64_t hi) { return std::uniform_int_distribution<int64_t>(lo, hi)(rng_); }
  double real(double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng_); }
  bool chance(double prob) { return std::bernoulli_distribution(prob)(rng_); }

  void set_shadow(const de::Cfg& cfg) { shadow_ = cfg; }
  const de::Cfg& shadow() const { return shadow_; }
  long cycle() const { return cycle_; }

  // Reset: asserted away from an edge (asynchronous), held, released; the model
  // follows, and takes the active set from cfg_i in the first cycle after it.
  void reset(int cycles = 3) {
    kudu_unit::reset_cycles(dut_.get(), cycles);
    model_.reset();
    est_q_.clear();
    rec_q_.clear();
    record_words_valid_ = false;
    load_after_reset_ = true;
    ++resets_;
    // In reset the outputs are zero.
    check_.expect(!dut_->est_valid_o && !dut_->done_o, "outputs strobe in reset");
    idle(2);
  }

  // Reset asserted in the middle of whatever is in flight.
  void reset_now() { reset(2); }

  // A short reset of one of the shapes of kudu_unit::short_reset. Valid and
  // boundary are low from the call on. As in reset(), its edges count neither
  // on the watchdog nor in cycle_, and the model follows as for reset().
  void short_reset(kudu_unit::ShortReset shape) {
    dut_->boundary_i = 0;
    dut_->mon_valid_i = 0;
    kudu_unit::short_reset(
        dut_.get(), shape, []() {}, [&](kudu_unit::ResetCheck, const char* when) { expect_reset_outputs(when); });
    model_.reset();
    est_q_.clear();
    rec_q_.clear();
    record_words_valid_ = false;
    load_after_reset_ = true;
    ++resets_;
  }

  // Section 9's reset: no strobe, the record all zero, both counters zero.
  void expect_reset_outputs(const char* when) {
    bool zero = !dut_->est_valid_o && !dut_->done_o && dut_->drop_count_o == 0 && dut_->lost_count_o == 0;
    for (int word = 0; word < de::kResWords; ++word) zero = zero && dut_->result_o[word] == 0;
    check_.expect(zero, "outputs not at their reset values %s (est_valid %u done %u drop %u lost %u)", when,
                  dut_->est_valid_o, dut_->done_o, static_cast<unsigned>(dut_->drop_count_o),
                  static_cast<unsigned>(dut_->lost_count_o));
  }

  // One clock cycle: the inputs of this cycle, the model, the edge, the checks.
  void step(bool valid = false, const de::MonIn& in = de::MonIn{}, bool boundary = false) {
    watchdog_.tick();
    put_cfg(shadow_);
    dut_->boundary_i = boundary;
    dut_->mon_valid_i = valid;
    // Outside their strobe the data pins carry noise.
    const de::MonIn pins = valid ? in : noise();
    dut_->mon_v_i_i = static_cast<uint32_t>(pins.v_re) & 0x3FFFFu;
    dut_->mon_v_q_i = static_cast<uint32_t>(pins.v_im) & 0x3FFFFu;
    dut_->mon_index_i = pins.index & 0xFFFFu;
    dut_->mon_phase_i = pins.phase & 3;
    dut_->mon_first_i = pins.first;
    dut_->mon_last_i = pins.last;
    if (load_after_reset_) {
      model_.load_active(shadow_);
      load_after_reset_ = false;
    }
    if (valid) {
      const de::SampleResult res = model_.sample(cycle_, in);
      if (res.accepted) {
        est_q_.push_back({res.est_cycle, cycle_, res.est});
        ++accepted_;
        last_est_ = res.est;
      } else {
        ++dropped_;
      }
      if (res.solved) rec_q_.push_back({res.rec_cycle, cycle_, res.rec});
      if (res.lost) ++lost_;
    }
    if (boundary) model_.boundary(shadow_);
    kudu_unit::clock_cycle(dut_.get());
    ++cycle_;
    observe();
    if (valid) last_valid_ = cycle_ - 1;
  }

  void idle(int cycles) {
    for (int count = 0; count < cycles; ++count) step();
  }

  // One sample gap cycles after the previous valid (the gap includes the valid).
  void send(const de::MonIn& in, int gap = 110, bool boundary_same_cycle = false) {
    while (cycle_ < last_valid_ + gap) step();
    step(true, in, boundary_same_cycle);
  }

  void boundary(const de::Cfg& cfg) {
    shadow_ = cfg;
    step(false, de::MonIn{}, true);
  }

  // A boundary in the cycle just before the sample's valid.
  void send_after_boundary(const de::MonIn& in, const de::Cfg& cfg, int gap = 110) {
    while (cycle_ < last_valid_ + gap - 1) step();
    boundary(cfg);
    step(true, in);
  }

  // Waits until nothing is in flight, then compares the counters.
  void drain() {
    idle(kQuiet);
    check_.expect(est_q_.empty() && rec_q_.empty(), "expected outputs never came (%zu samples, %zu records)",
                  est_q_.size(), rec_q_.size());
    check_.expect(dut_->drop_count_o == model_.drop_count(), "drop_count %u, model %u",
                  static_cast<unsigned>(dut_->drop_count_o), model_.drop_count());
    check_.expect(dut_->lost_count_o == model_.lost_count(), "lost_count %u, model %u",
                  static_cast<unsigned>(dut_->lost_count_o), model_.lost_count());
  }

  // A decay from amplitude amp at phase phase0, constant step dw (rad per sample)
  // and decay factor exp(-a), with the fill and flattop samples before it.
  void pulse(int n_fill, int n_flat, int n_decay, double amp, double phase0, double dw, double a,
             double noise_lsb = 0.0, int gap = 110) {
    const int n_all = n_fill + n_flat + n_decay;
    double mag = amp;
    double phase = phase0;
    for (int k = 0; k < n_all; ++k) {
      de::MonIn in;
      in.index = static_cast<uint32_t>(k);
      in.phase = k < n_fill ? 1 : (k < n_fill + n_flat ? 2 : 3);
      in.first = k == 0;
      in.last = k == n_all - 1;
      const double scale = std::ldexp(mag, 17);
      in.v_re = clamp18(scale * std::cos(phase) + noise_lsb * real(-1.0, 1.0));
      in.v_im = clamp18(scale * std::sin(phase) + noise_lsb * real(-1.0, 1.0));
      send(in, gap);
      if (in.phase == 3) {
        mag *= std::exp(-a);
        phase += dw;
      } else {
        phase += 0.01;
      }
    }
  }

  // Samples straight from a list of (re, im), all in decay, one pulse.
  void raw_pulse(const std::vector<std::pair<int64_t, int64_t>>& values, int gap = 110) {
    for (size_t k = 0; k < values.size(); ++k) {
      de::MonIn in;
      in.index = static_cast<uint32_t>(k);
      in.phase = 3;
      in.first = k == 0;
      in.last = k + 1 == values.size();
      in.v_re = values[k].first;
      in.v_im = values[k].second;
      send(in, gap);
    }
  }

  de::Model& model() { return model_; }
  Vkudu_detune_est* dut() { return dut_.get(); }
  long accepted() const { return accepted_; }
  long dropped() const { return dropped_; }
  long lost() const { return lost_; }
  long est_checked() const { return est_checked_; }
  long rec_checked() const { return rec_checked_; }
  long latency_min() const { return latency_min_; }
  long latency_max() const { return latency_max_; }
  long done_min() const { return done_min_; }
  long done_max() const { return done_max_; }
  long sat_seen() const { return sat_seen_; }
  long masked_seen() const { return masked_seen_; }
  long fit_seen() const { return fit_seen_; }
  const de::Est& last_est() const { return last_est_; }
  long resets() const { return resets_; }

 private:
  de::MonIn noise() {
    de::MonIn in;
    in.v_re = uniform(-kFull - 1, kFull);
    in.v_im = uniform(-kFull - 1, kFull);
    in.index = static_cast<uint32_t>(uniform(0, 0xFFFF));
    in.phase = static_cast<int>(uniform(0, 3));
    in.first = chance(0.5);
    in.last = chance(0.5);
    return in;
  }

  void put_cfg(const de::Cfg& cfg) {
    uint32_t words[de::kCfgWords];
    de::pack_cfg(cfg, words);
    for (int word = 0; word < de::kCfgWords; ++word) dut_->cfg_i[word] = words[word];
  }

  de::Cfg active_pins() const {
    uint32_t words[de::kCfgWords];
    for (int word = 0; word < de::kCfgWords; ++word) words[word] = dut_->cfg_active_o[word];
    return de::unpack_cfg(words);
  }

  de::Record record_pins() const {
    uint32_t words[de::kResWords];
    for (int word = 0; word < de::kResWords; ++word) words[word] = dut_->result_o[word];
    return de::unpack_record(words);
  }

  void observe() {
    // The active set: the model's, from the cycle after a boundary.
    const de::Cfg pins = active_pins();
    check_.expect(pins == model_.active(), "active set differs from the model's (lag2 %d/%d, skip %u/%u)",
                  pins.lag2, model_.active().lag2, pins.fit_skip, model_.active().fit_skip);

    // Per-sample outputs: each est_valid_o belongs to the oldest accepted sample
    // not yet shown; its latency is measured and must be c0 + 96.
    if (dut_->est_valid_o) {
      if (est_q_.empty()) {
        check_.expect(false, "est_valid_o with no accepted sample in flight");
      } else {
        const EstExpect want = est_q_.front();
        est_q_.pop_front();
        const long latency = cycle_ - want.c0;
        latency_min_ = std::min(latency_min_, latency);
        latency_max_ = std::max(latency_max_, latency);
        check_.expect(latency == de::kEstLatency, "sample k=%u: est_valid_o %ld cycles after its valid",
                      want.est.index, latency);
        ++est_checked_;
        const de::Est& e = want.est;
        const int64_t dw = de::sign_extend(dut_->est_dw_o, de::kAngW);
        const bool same = dut_->est_index_o == e.index && dut_->est_phase_o == static_cast<unsigned>(e.phase) &&
                          dut_->est_j_o == e.j && dw == e.dw && dut_->est_ln_o == e.ln &&
                          dut_->est_mag_sq_o == e.mag_sq && static_cast<bool>(dut_->est_masked_o) == e.masked &&
                          static_cast<bool>(dut_->est_sat_o) == e.sat && static_cast<bool>(dut_->est_fit_o) == e.fit;
        check_.expect(same,
                      "sample k=%u (c0 %ld): dw %lld ln %u mag %llu j %u m/s/f %d%d%d; model dw %lld ln %llu mag "
                      "%llu j %u m/s/f %d%d%d",
                      e.index, want.c0, static_cast<long long>(dw), static_cast<unsigned>(dut_->est_ln_o),
                      static_cast<unsigned long long>(dut_->est_mag_sq_o), static_cast<unsigned>(dut_->est_j_o),
                      dut_->est_masked_o, dut_->est_sat_o, dut_->est_fit_o, static_cast<long long>(e.dw),
                      static_cast<unsigned long long>(e.ln), static_cast<unsigned long long>(e.mag_sq), e.j,
                      e.masked, e.sat, e.fit);
        sat_seen_ += e.sat;
        masked_seen_ += e.masked;
        fit_seen_ += e.fit;
      }
    }
    while (!est_q_.empty() && est_q_.front().due < cycle_) {
      check_.expect(false, "sample k=%u (c0 %ld): no est_valid_o by cycle %ld", est_q_.front().est.index,
                    est_q_.front().c0, est_q_.front().due);
      est_q_.pop_front();
    }

    // Records: each done_o belongs to the oldest solved last sample; c0 + 600; the
    // record holds between strobes.
    uint32_t words[de::kResWords];
    for (int word = 0; word < de::kResWords; ++word) words[word] = dut_->result_o[word];
    if (record_words_valid_ && !dut_->done_o) {
      bool same = true;
      for (int word = 0; word < de::kResWords; ++word) same = same && words[word] == record_words_[word];
      check_.expect(same, "result_o changed without done_o");
    }
    for (int word = 0; word < de::kResWords; ++word) record_words_[word] = words[word];
    record_words_valid_ = true;
    if (dut_->done_o) {
      if (rec_q_.empty()) {
        check_.expect(false, "done_o with no solved pulse");
      } else {
        const RecExpect want = rec_q_.front();
        rec_q_.pop_front();
        const long latency = cycle_ - want.c0;
        done_min_ = std::min(done_min_, latency);
        done_max_ = std::max(done_max_, latency);
        check_.expect(latency == de::kDoneLatency, "done_o %ld cycles after the last sample's valid", latency);
        ++rec_checked_;
        const de::Record got = de::unpack_record(words);
        const de::Record& r = want.rec;
        check_.expect(got == r,
                      "record (last sample c0 %ld): ok %d n %u/%u/%u wh %lld start %lld slope %lld sat %d%d%d; "
                      "model ok %d n %u/%u/%u wh %lld start %lld slope %lld sat %d%d%d",
                      want.c0, got.fit_ok, got.n_fit, got.n_masked, got.n_sat, static_cast<long long>(got.w_half_t),
                      static_cast<long long>(got.dw_start), static_cast<long long>(got.dw_slope), got.wh_sat,
                      got.start_sat, got.slope_sat, r.fit_ok, r.n_fit, r.n_masked, r.n_sat,
                      static_cast<long long>(r.w_half_t), static_cast<long long>(r.dw_start),
                      static_cast<long long>(r.dw_slope), r.wh_sat, r.start_sat, r.slope_sat);
      }
    }
    while (!rec_q_.empty() && rec_q_.front().due < cycle_) {
      check_.expect(false, "record of the last sample at c0 %ld: no done_o by cycle %ld", rec_q_.front().c0,
                    rec_q_.front().due);
      rec_q_.pop_front();
    }
  }

  std::unique_ptr<Vkudu_detune_est> dut_;
  kudu_unit::Checker& check_;
  kudu_unit::Watchdog watchdog_;
  std::mt19937_64 rng_;
  de::Model model_;
  de::Cfg shadow_{};
  std::deque<EstExpect> est_q_;
  std::deque<RecExpect> rec_q_;
  uint32_t record_words_[de::kResWords] = {};
  bool record_words_valid_ = false;
  bool load_after_reset_ = false;
  long cycle_ = 0;
  long last_valid_ = -1000;
  long accepted_ = 0, dropped_ = 0, lost_ = 0;
  long est_checked_ = 0, rec_checked_ = 0;
  long latency_min_ = 1L << 40, latency_max_ = -1, done_min_ = 1L << 40, done_max_ = -1;
  long sat_seen_ = 0, masked_seen_ = 0, fit_seen_ = 0;
  long resets_ = 0;
  de::Est last_est_;
};

de::Cfg make_cfg(uint64_t mag_min_sq, uint32_t fit_skip, uint32_t fit_len, bool lag2) {
  de::Cfg cfg;
  cfg.mag_min_sq = mag_min_sq;
  cfg.fit_skip = fit_skip;
  cfg.fit_len = fit_len;
  cfg.lag2 = lag2;
  return cfg;
}

// The model's constant tables against the entries the specification prints.
void check_tables(kudu_unit::Checker& check) {
  const de::Tables& t = de::tables();
  check.expect(t.atan[0] == 215888603272LL && t.atan[1] == 127446484322LL && t.atan[2] == 67339222166LL &&
                   t.atan[35] == 8,
               "AtanTab differs from the specification's first entries");
  check.expect(t.atanh[0] == 70207339137LL && t.atanh[1] == 34540392015LL && t.atanh[2] == 17202291381LL &&
                   t.atanh[3] == 17202291381LL && t.atanh[35] == 8,
               "AtanhTab differs from the specification's first entries");
  check.expect(t.ln2 == 190530846196LL, "Ln2Q38 %lld", static_cast<long long>(t.ln2));
  check.expect(t.hyp_shift[0] == 2 && t.hyp_shift[3] == 4 && t.hyp_shift[13] == 13 && t.hyp_shift[35] == 35,
               "HypShift sequence");
}

// Phase increments around the whole circle and across +-pi, in every quadrant of v,
// with w in all four quadrants (quadrants II and III clamp).
void angle_corners(Harness& h) {
  h.boundary(make_cfg(1, 0, 0, false));
  std::vector<std::pair<int64_t, int64_t>> values;
  const double amp = 0.8 * std::ldexp(1.0, 17);
  const double steps[] = {0.0, 1e-6, -1e-6, 0.05, -0.05, 0.1249, -0.1249, 0.125, -0.125, 0.126,
                          -0.126, 1.0, -1.0, 1.5707, -1.5707, 1.6, -1.6, 2.5, -2.5, 3.1415, -3.1415};
  double phase = 3.0;  // start near +pi so the small steps wrap across it
  for (double step : steps) {
    for (int rep = 0; rep < 3; ++rep) {
      values.push_back({clamp18(amp * std::cos(phase)), clamp18(amp * std::sin(phase))});
      phase += step;
    }
  }
  // v walking through all four quadrants with a small step, crossing -pi/pi.
  for (int k = 0; k < 80; ++k) {
    values.push_back({clamp18(amp * std::cos(phase)), clamp18(amp * std::sin(phase))});
    phase += kTwoPi / 40.0 + 1e-3;
  }
  h.raw_pulse(values);
  h.drain();
  // The same with lag 2.
  h.boundary(make_cfg(1, 0, 0, true));
  h.raw_pulse(values);
  h.drain();
}

// Detuning at both ends of the E range: steps of +-2^-3 exactly and just inside,
// at full scale and at small amplitude.
void range_ends(Harness& h) {
  for (bool lag2 : {false, true}) {
    h.boundary(make_cfg(1, 0, 0, lag2));
    for (double amp_fs : {0.999, 0.01}) {
      const double amp = amp_fs * std::ldexp(1.0, 17);
      for (double step : {0.125, -0.125, 0.125 - 1e-5, -0.125 + 1e-5, 0.2499, -0.2499, 0.25, -0.25}) {
        std::vector<std::pair<int64_t, int64_t>> values;
        double phase = 0.7;
        for (int k = 0; k < 8; ++k) {
          values.push_back({clamp18(amp * std::cos(phase)), clamp18(amp * std::sin(phase))});
          phase += step;
        }
        h.raw_pulse(values);
      }
    }
  }
  // Exact full-scale corners: -2^17 components.
  h.raw_pulse({{-kFull - 1, -kFull - 1}, {-kFull - 1, -kFull - 1}, {kFull, -kFull - 1}, {-kFull - 1, kFull},
               {kFull, kFull}, {-kFull - 1, 0}, {0, -kFull - 1}, {-kFull - 1, -kFull - 1}});
  h.drain();
}

// Near-zero magnitudes, P = 0 and the mask threshold exactly.
void magnitudes(Harness& h) {
  // Threshold 1025 = 32^2 + 1^2; 1024 = 32^2 is one below it (masked).
  const uint64_t theta = 1025;
  h.boundary(make_cfg(theta, 0, 0, false));
  h.raw_pulse({{32, 1}, {32, 1}, {32, 0}, {32, 1}, {1, 32}, {0, 0}, {0, 0}, {1, 0}, {0, 1}, {-1, 0}, {0, -1},
               {1, 1}, {32, 1}, {-1, 32}, {-32, -1}, {1, -32}, {32, 1}, {-32, 0}, {-32, 1}});
  // Threshold 0 acts as 1: P = 0 masked, P = 1 not.
  h.boundary(make_cfg(0, 0, 0, false));
  h.raw_pulse({{0, 0}, {1, 0}, {0, 1}, {0, 0}, {-1, 0}, {0, -1}, {1, 0}});
  // A threshold of 1/16 of full scale and a decay through it, both lags.
  for (bool lag2 : {false, true}) {
    h.boundary(make_cfg(uint64_t{1} << 26, 2, 0, lag2));
    h.pulse(0, 0, 400, 0.2, 0.4, 2e-3, 0.01);
  }
  h.drain();
}

// Window corners: skip and length, a window beyond the decay, and decay-only,
// fill-only and very short pulses.
void windows(Harness& h) {
  struct Case {
    uint32_t skip, len;
  };
  const Case cases[] = {{0, 0}, {2, 0}, {3, 5}, {0, 1}, {10, 1}, {39, 1}, {40, 3}, {100, 0}, {5, 0xFFFF}};
  for (const Case& c : cases) {
    h.boundary(make_cfg(1, c.skip, c.len, false));
    h.pulse(3, 4, 40, 0.7, 1.0, 1e-3, 1.3e-3);
  }
  h.boundary(make_cfg(1, 0, 0, false));
  h.pulse(0, 0, 1, 0.5, 0.0, 0.0, 0.0);   // one decay sample: n = 1, fit_ok = 0
  h.pulse(0, 0, 2, 0.5, 0.0, 1e-3, 1e-3);  // two samples
  h.pulse(5, 5, 0, 0.5, 0.0, 1e-3, 1e-3);  // no decay at all
  h.drain();
}

// Lost samples (index jumps) restart the chain; a jump inside the decay leaves a gap in j.
void lost_samples(Harness& h) {
  h.boundary(make_cfg(1, 0, 0, false));
  const double amp = 0.6 * std::ldexp(1.0, 17);
  double phase = 0.0;
  uint32_t index = 0;
  for (int k = 0; k < 30; ++k) {
    de::MonIn in;
    in.index = index;
    in.phase = k < 5 ? 2 : 3;
    in.first = k == 0;
    in.last = k == 29;
    in.v_re = clamp18(amp * std::cos(phase));
    in.v_im = clamp18(amp * std::sin(phase));
    h.send(in);
    phase += 2e-3;
    index += (k == 10 || k == 20) ? 3 : 1;  // two jumps
  }
  // Index wrap modulo 2^16 is contiguous.
  for (int k = 0; k < 6; ++k) {
    de::MonIn in;
    in.index = static_cast<uint32_t>(0xFFFD + k) & 0xFFFFu;
    in.phase = 3;
    in.first = k == 0;
    in.last = k == 5;
    in.v_re = clamp18(amp * std::cos(phase));
    in.v_im = clamp18(amp * std::sin(phase));
    h.send(in);
    phase += 2e-3;
  }
  h.drain();
}

// Dropped samples: spacing 99 drops, 100 is accepted.
void spacing(Harness& h) {
  h.boundary(make_cfg(1, 0, 0, false));
  const double amp = 0.6 * std::ldexp(1.0, 17);
  const int gaps[] = {110, 99, 100, 100, 1, 99, 100, 50, 100, 130};
  double phase = 0.0;
  for (int k = 0; k < 10; ++k) {
    de::MonIn in;
    in.index = static_cast<uint32_t>(k);
    in.phase = 3;
    in.first = k == 0;
    in.last = k == 9;
    in.v_re = clamp18(amp * std::cos(phase));
    in.v_im = clamp18(amp * std::sin(phase));
    h.send(in, gaps[k]);
    phase += 1e-3;
  }
  h.drain();
}

// Solver overrun: two last samples closer than the solver's busy time.
void solver_overrun(Harness& h) {
  h.boundary(make_cfg(1, 0, 0, false));
  for (int round = 0; round < 3; ++round) {
    h.pulse(0, 0, 3, 0.5, 0.1 * round, 1e-3, 1e-3, 0.0, 100);
    h.pulse(0, 0, 2, 0.5, 0.2, 2e-3, 2e-3, 0.0, 100);  // its last sample lands while the first is solved
  }
  h.drain();
}

// Settings swap at the boundary: a shadow change without a boundary never lands;
// a boundary in a sample's own cycle applies from the next sample; a boundary one
// cycle before a sample applies to it. Each boundary starts a pulse.
void swaps(Harness& h) {
  h.boundary(make_cfg(1, 0, 0, false));
  const double amp = 0.7 * std::ldexp(1.0, 17);
  double phase = 0.3;
  for (int k = 0; k < 40; ++k) {
    de::MonIn in;
    in.index = static_cast<uint32_t>(k);
    in.phase = 3;
    in.first = k == 0;
    in.last = k == 39;
    in.v_re = clamp18(amp * std::cos(phase));
    in.v_im = clamp18(amp * std::sin(phase));
    if (k == 10) h.set_shadow(make_cfg(uint64_t{1} << 20, 3, 7, true));
    if (k == 20) {
      h.set_shadow(make_cfg(1, 2, 0, true));
      h.send(in, 110, true);
    } else if (k == 30) {
      h.send_after_boundary(in, make_cfg(1, 1, 0, false));
    } else {
      h.send(in);
    }
    phase += 1.5e-3;
  }
  h.drain();
}

// Reset in operation: in the middle of a decay with samples in flight, and while
// the solver works on a record.
void resets(Harness& h) {
  h.boundary(make_cfg(1, 0, 0, false));
  const double amp = 0.7 * std::ldexp(1.0, 17);
  double phase = 0.0;
  for (int k = 0; k < 30; ++k) {
    de::MonIn in;
    in.index = static_cast<uint32_t>(k);
    in.phase = 3;
    in.first = k == 0;
    in.v_re = clamp18(amp * std::cos(phase));
    in.v_im = clamp18(amp * std::sin(phase));
    h.send(in);
    phase += 1e-3;
    if (k == 20) {
      h.idle(40);  // sample 20 in flight
      h.reset_now();
    }
  }
  h.pulse(0, 0, 5, 0.5, 0.0, 1e-3, 1e-3);
  h.idle(300);  // the solver works
  h.reset_now();
  // After reset the first sample is a pulse start even without a first mark.
  phase = 1.0;
  for (int k = 0; k < 12; ++k) {
    de::MonIn in;
    in.index = static_cast<uint32_t>(100 + k);
    in.phase = 3;
    in.last = k == 11;
    in.v_re = clamp18(amp * std::cos(phase));
    in.v_im = clamp18(amp * std::sin(phase));
    h.send(in);
    phase += 1e-3;
  }
  h.drain();
}

// Full-length window at full scale: 4,096 decay samples with the largest steps,
// for the widths of the sums.
void full_scale(Harness& h) {
  for (double step : {0.1249, -0.1249}) {
    h.boundary(make_cfg(1, 0, 0, false));
    h.pulse(0, 0, 4096, 0.99999, 0.0, step, 0.0, 0.0, 100);
  }
  h.drain();
}

// Random decays: TESLA-like and wider cavities, noise, random windows, both lags.
void random_decays(Harness& h, int count) {
  for (int round = 0; round < count; ++round) {
    const bool lag2 = h.chance(0.5);
    const uint64_t theta = h.chance(0.5) ? (uint64_t{1} << 26) : static_cast<uint64_t>(h.uniform(0, 1 << 20));
    const uint32_t skip = static_cast<uint32_t>(h.uniform(0, 5));
    const uint32_t len = h.chance(0.5) ? 0 : static_cast<uint32_t>(h.uniform(1, 300));
    h.boundary(make_cfg(theta, skip, len, lag2));
    const double dw = h.real(-0.12, 0.12) * (h.chance(0.5) ? 1.0 : 0.02);
    const double a = h.real(0.0, 0.02);
    h.pulse(static_cast<int>(h.uniform(0, 5)), static_cast<int>(h.uniform(0, 5)),
            static_cast<int>(h.uniform(20, 300)), h.real(0.05, 0.99), h.real(-3.1, 3.1), dw, a, h.real(0.0, 3.0),
            static_cast<int>(h.uniform(100, 140)));
  }
  h.drain();
}

// Short resets, first in the run, from the random power-up state
// (+verilator+rand+reset+2). Each shape of kudu_unit::short_reset runs at
// power-up on a block of its own, so each starts from random state, and then
// in operation on that block, at offsets from a pulse's last sample that span
// its estimate pipeline (up to EstLatency), its solve (up to DoneLatency) and
// its done cycle; a record of the pulse before is held and a dropped sample
// counted when the reset comes. After each reset no RTL assertion may fire,
// the outputs are at their reset values, and the pulse that follows, with no
// first mark (the first sample after a reset starts a pulse), matches the
// model to its record. The blocks stay alive to the end of the run, so their
// coverage is written with the rest.
void case_short_resets(VerilatedContext* ctx, kudu_unit::Checker& check,
                       std::vector<std::unique_ptr<Harness>>& blocks) {
  using Shape = kudu_unit::ShortReset;
  const Shape shapes[] = {Shape::kBeforeEdge, Shape::kWithEdge, Shape::kOneEdge, Shape::kNoEdge};
  const int offsets[] = {0,  1,  2,  5,   10,  20,  40,  60,  80,  de::kEstLatency - 1, de::kEstLatency,
                         de::kEstLatency + 1, 150, 250, 350, 450, 550, de::kDoneLatency - 1, de::kDoneLatency,
                         de::kDoneLatency + 1};
  const double amp = 0.7 * std::ldexp(1.0, 17);
  // Decay samples 0 .. n - 1 of one pulse; the first without its first mark
  // when the pulse follows a reset.
  auto decay = [&](Harness& block, int n, uint32_t first_index, bool first_mark, double phase) {
    for (int k = 0; k < n; ++k) {
      de::MonIn in;
      in.index = first_index + static_cast<uint32_t>(k);
      in.phase = 3;
      in.first = first_mark && k == 0;
      in.last = k == n - 1;
      in.v_re = clamp18(amp * std::exp(-0.01 * k) * std::cos(phase));
      in.v_im = clamp18(amp * std::exp(-0.01 * k) * std::sin(phase));
      block.send(in);
      if (first_mark && k == 0) block.send(in, 50);  // dropped: too close
      phase += 2e-3;
    }
  };
  for (int index = 0; index < 4; ++index) {
    const Shape shape = shapes[index];
    Harness& block = *blocks[index];
    const std::string shape_name = kudu_unit::shape_name(shape);
    const uint64_t shape_errors_before = ctx->errorCount();
    int resets = 0;
    // The pulse after a reset, against the model to its record; then no
    // assertion may have fired since the reset began.
    auto resume_and_check = [&](uint64_t errors_before, const std::string& where) {
      const long records_before = block.rec_checked();
      block.set_shadow(make_cfg(1, 1, 0, (resets & 1) != 0));
      // The first sample comes after the cycle that reloads the active set:
      // the specification does not settle which set a sample in that very
      // cycle takes (the reset value or the one being loaded).
      block.idle(2);
      decay(block, 8, 200, false, 0.5);
      block.drain();
      check.expect(block.rec_checked() == records_before + 1, "one record after the %s %s, %ld seen",
                   shape_name.c_str(), where.c_str(), block.rec_checked() - records_before);
      const uint64_t fired = ctx->errorCount() - errors_before;
      check.expect(fired == 0, "%llu RTL assertion failures after a %s %s (messages above)",
                   static_cast<unsigned long long>(fired), shape_name.c_str(), where.c_str());
    };

    check.set_context("power-up, " + shape_name);
    uint64_t errors_before = ctx->errorCount();
    block.short_reset(shape);
    ++resets;
    resume_and_check(errors_before, "at power-up");

    for (int offset : offsets) {
      const std::string where = std::to_string(offset) + " cycles after a pulse's last sample";
      check.set_context(shape_name + ", " + where);
      block.boundary(make_cfg(1, 0, 0, (offset & 1) != 0));
      decay(block, 6, 0, true, 1.0);
      block.idle(offset);
      errors_before = ctx->errorCount();
      block.short_reset(shape);
      ++resets;
      resume_and_check(errors_before, where);
    }
    std::printf("short resets, %s: %d resets, %llu RTL assertion failures\n", shape_name.c_str(), resets,
                static_cast<unsigned long long>(ctx->errorCount() - shape_errors_before));
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  kudu_cov::arm(ctx.get());
  const uint64_t seed = kudu_unit::plusarg_u64(ctx.get(), "seed", 1);
  kudu_unit::Checker check("unit_detune_est");
  check.set_kind_cap(4);
  check_tables(check);

  Harness h(ctx.get(), check, seed);
  // The short-reset blocks, one per shape: Verilator adds models only at time zero.
  std::vector<std::unique_ptr<Harness>> short_reset_blocks;
  for (uint64_t index = 0; index < 4; ++index) {
    short_reset_blocks.push_back(std::make_unique<Harness>(ctx.get(), check, seed + 1000 + index));
  }
  // First: it needs the blocks' power-up state.
  case_short_resets(ctx.get(), check, short_reset_blocks);
  check.set_context("");
  h.reset(4);
  check.set_context("angles");
  angle_corners(h);
  check.set_context("range ends");
  range_ends(h);
  check.set_context("magnitudes");
  magnitudes(h);
  check.set_context("windows");
  windows(h);
  check.set_context("lost samples");
  lost_samples(h);
  check.set_context("spacing");
  spacing(h);
  check.set_context("solver overrun");
  solver_overrun(h);
  check.set_context("swaps");
  swaps(h);
  check.set_context("reset");
  resets(h);
  check.set_context("full scale");
  full_scale(h);
  check.set_context("random");
  random_decays(h, 40);
  check.set_context("");

  // The model never let a vectoring register leave 42 bits.
  const int64_t peak = kudu_detune_est::take_cordic_peak();
  check.expect(peak < (int64_t{1} << (kudu_detune_est::kCordW - 1)), "vectoring peak %lld exceeds 42 bits",
               static_cast<long long>(peak));
  // The run must have reached its corners.
  check.expect(h.sat_seen() > 0 && h.masked_seen() > 0 && h.fit_seen() > 1000, "corners not reached: sat %ld masked %ld fit %ld",
               h.sat_seen(), h.masked_seen(), h.fit_seen());
  check.expect(h.dropped() > 0 && h.lost() > 0, "no dropped sample (%ld) or lost record (%ld)", h.dropped(), h.lost());
  check.expect(h.latency_max() >= 0 && h.done_max() >= 0, "no latency measured");
  check.expect_no_rtl_errors(ctx.get());
  std::printf("MEASURED detune_est_latency_cycles=%ld (min %ld, max %ld over %ld samples; specified %d)\n",
              h.latency_max(), h.latency_min(), h.latency_max(), h.est_checked(), kudu_detune_est::kEstLatency);
  std::printf("MEASURED detune_est_done_cycles=%ld (min %ld, max %ld over %ld records; specified %d)\n",
              h.done_max(), h.done_min(), h.done_max(), h.rec_checked(), kudu_detune_est::kDoneLatency);
  char summary[200];
  std::snprintf(summary, sizeof summary, "%ld samples, %ld records, %ld dropped, %ld lost, %ld resets",
                h.est_checked(), h.rec_checked(), h.dropped(), h.lost(), h.resets());
  return check.finish(summary);
}
