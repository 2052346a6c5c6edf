// Bench run of kudu_detune_est with kudu_llrf through its monitor port:
// kudu_llrf's exact-pole emulator, no noise, a decay from near full scale at
// several detunings and both lags. The models are chained like the RTL
// (kudu::Model -> kudu_detune_est::Model) and run beside it; kudu_llrf's monitor
// and every estimator output are compared with their models. Against the
// programmed cavity: every sample above 1/16 of full scale within the
// specification's per-sample bound (section 11.2), omega_half*T within 0.1 %,
// start detuning and slope within section 11.3's bounds.
#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vkudu_tb_detune_est_bench.h"
#include "axi_mem.h"
#include "coverage_write.h"
#include "host.h"
#include "kudu_detune_est_model.h"
#include "kudu_model.h"
#include "llrf_bench.h"

using kudu::Cplx;
using kudu::Descriptor;
using kudu_bench::c_data;
using kudu_bench::c_efmt;
using kudu_bench::e_fmt;
using kudu_bench::q_cal;
using kudu_bench::q_data;

namespace {

namespace de = kudu_detune_est;

constexpr int kDataW = 18;
constexpr int kStateW = 32;
constexpr int kAdcDelay = 0;
constexpr double kTwoPi = 6.283185307179586;
constexpr double kT = 1e-6;                        // sample period the figures are quoted at
constexpr int64_t kTeslaWHalfT = 23423913;         // 2 pi 217 Hz 1 us, E format
constexpr uint64_t kSixteenthSq = uint64_t{1} << 26;  // (1/16 of full scale)^2, LSB 2^-34
constexpr double kWHalfTRelBound = 1e-3;           // the requirement: 0.1 %
constexpr uint32_t kFlagDone = 1u << 0;
constexpr uint32_t kFlagErrors = 0x3FFEu;

int64_t sext(uint64_t raw, int width) { return kudu::sign_extend(raw, width); }

using LlrfExpect = kudu_bench::ModelTick;

struct EstExpect {
  long c0 = 0;
  de::Est est;
};

struct RecExpect {
  long c0 = 0;
  de::Record rec;
};

struct PulsePlan {
  std::string name;
  Descriptor desc;
  std::vector<kudu::TableEntry> tables;
  uint64_t addr = 0;
  uint64_t status_base = 0;
  de::Cfg cfg;
  double detune_hz = 0.0;
  bool started = false, ended = false;
  uint64_t trig_cycle = 0;
  // Per-pulse accuracy, from the model chain (equal to the RTL, which is compared).
  std::vector<de::Est> decay;
  bool have_record = false;
  de::Record record;
};

class Bench : public kudu_bench::LlrfBench<Vkudu_tb_detune_est_bench> {
 public:
  Bench(VerilatedContext* ctx, uint32_t seed)
      : LlrfBench(ctx, seed, kudu_bench::LlrfPins{true, kStartDelay, kAdcDelay}, 4000000),
        llrf_model(kudu::Config{kDataW, kStateW}) {}

  void reset() {
    rst_n = false;
    run(5);
    rst_n = true;
    // The estimator takes cfg_i into its active set in the first cycle after reset.
    de_model.reset();
    de_model.load_active(de_shadow);
    expected_active = de_shadow;
    run(3ull * div);
  }

  // Trigger mid-sample: busy_o rises (the boundary) before the next tick, after
  // every monitor sample of the previous pulse, so the model chain takes the
  // boundary here.
  void trigger(PulsePlan& plan) {
    goto_mid();
    de_shadow = plan.cfg;
    raise_trigger(plan.addr);
    plan.trig_cycle = cycle;
    running = &plan;
    model_pulse = &plan;
    de_model.boundary(de_shadow);
    llrf_model.arm_pulse(plan.desc, plan.tables, static_cast<int>(std::max<uint32_t>(1, kStartDelay)));
  }

  void wait_end(PulsePlan& plan) {
    const uint64_t stop = cycle + (kStartDelay + plan.desc.n_all() + 40ull) * div;
    while (!plan.ended) {
      if (cycle >= stop) throw std::runtime_error("pulse did not end");
      step();
    }
    run(de::kDoneLatency + 3ull * div);  // the record and the last outputs come
  }

  // Feed-forward only: the table drives the exact-pole emulator along a ramp to
  // amplitude amp in fill and holds it in flattop, rotating with the detuning.
  PulsePlan make_pulse(const std::string& name, double amp, double detune_hz, bool lag2, uint32_t fill,
                       uint32_t flat, uint32_t decay) {
    PulsePlan plan;
    plan.name = name;
    plan.detune_hz = detune_hz;
    plan.status_base = alloc_status();

    const Cplx f_code = c_efmt(std::polar(5.0e-2, 0.25));
    const std::complex<double> f_coef(std::ldexp(static_cast<double>(f_code.re), -34),
                                      std::ldexp(static_cast<double>(f_code.im), -34));
    const int64_t dw_code = e_fmt(kTwoPi * detune_hz * kT);
    const double a = std::ldexp(static_cast<double>(kTeslaWHalfT), -34);
    const double d = std::ldexp(static_cast<double>(dw_code), -34);
    const std::complex<double> pole = std::exp(std::complex<double>(-a, d));
    std::vector<Cplx> ff;
    std::complex<double> prev(0.0, 0.0);
    for (uint32_t index = 0; index < fill + flat; ++index) {
      const double level = index < fill ? amp * (index + 1.0) / fill : amp;
      const std::complex<double> target = std::polar(level, 0.3 + d * index);
      ff.push_back(c_data((target - pole * prev) / f_coef));
      prev = target;
    }
    const uint64_t ff_base = place_table(ff);

    Descriptor desc;
    desc.tag = host.new_tag();
    desc.fb_en = false;
    desc.ff_en = true;
    desc.cap_en = false;
    desc.det_emu = true;     // the detector takes the emulator: the monitor's v is its field
    desc.emu_ext = false;
    desc.pole_exact = true;  // Eq. (9): |v| decays as exp(-w k T), the phase steps by dw T
    desc.fill_len = fill;
    desc.flat_len = flat;
    desc.decay_len = decay;
    desc.ff_base = static_cast<uint32_t>(ff_base);
    desc.status_base = static_cast<uint32_t>(plan.status_base);
    desc.c = {q_cal(1.0), 0};
    desc.d = {q_cal(1.0), 0};
    desc.u0 = {0, 0};
    desc.f = f_code;
    desc.w_half_t = kTeslaWHalfT;
    desc.detune_start = dw_code;  // slopes 0: the same detuning all pulse long
    desc.fill_slope = 0;
    desc.flat_slope = 0;
    plan.desc = desc;
    plan.addr = place_descriptor(desc);
    plan.tables = host.read_tables(desc);

    plan.cfg.mag_min_sq = kSixteenthSq;  // mask below 1/16 of full scale
    plan.cfg.fit_skip = lag2 ? 3 : 2;    // the first clean decay sample (section 11.1)
    plan.cfg.fit_len = 0;
    plan.cfg.lag2 = lag2;
    return plan;
  }

  static constexpr uint32_t kStartDelay = 3;
  kudu::Model llrf_model;
  de::Model de_model;
  de::Cfg de_shadow{};

  PulsePlan* running = nullptr;
  PulsePlan* model_pulse = nullptr;
  long model_ticks = 0;

  std::deque<EstExpect> est_q;
  std::deque<RecExpect> rec_q;
  std::deque<uint64_t> rtl_mon_cycles;

  long est_checked = 0, rec_checked = 0;
  long latency_min = 1L << 40, latency_max = -1, done_min = 1L << 40, done_max = -1;
  int boundaries = 0;

 private:
  void drive_inputs() override {
    uint32_t words[de::kCfgWords];
    de::pack_cfg(de_shadow, words);
    for (int word = 0; word < de::kCfgWords; ++word) top->de_cfg_i[word] = words[word];
  }

  // The model chain's tick: kudu_llrf's model; a monitor sample goes to the
  // estimator's model with the cycle it shows on the pins (strobe + L + 1).
  void model_tick() {
    kudu::TickIn in;  // the ADC pin is unused: the detector takes the emulator
    LlrfExpect llrf;
    llrf.strobe = cycle;
    llrf.tick = model_ticks;
    llrf.out = llrf_model.tick(in);
    if (llrf.out.mon_valid) {
      mon_q.push_back(llrf);
      const long c0 = static_cast<long>(cycle) + kudu::ctrl_latency(kAdcDelay) + 1;
      de::MonIn mon;
      mon.v_re = llrf.out.mon_v.re;
      mon.v_im = llrf.out.mon_v.im;
      mon.index = static_cast<uint32_t>(llrf.out.mon_index);
      mon.phase = llrf.out.mon_phase;
      mon.first = llrf.out.mon_first;
      mon.last = llrf.out.mon_last;
      const de::SampleResult res = de_model.sample(c0, mon);
      if (res.accepted) {
        est_q.push_back({c0, res.est});
        if (model_pulse != nullptr && res.est.phase == 3) model_pulse->decay.push_back(res.est);
      }
      if (res.solved) {
        rec_q.push_back({c0, res.rec});
        if (model_pulse != nullptr) {
          model_pulse->have_record = true;
          model_pulse->record = res.rec;
        }
      }
      if (res.lost) error("the estimator model lost a pulse's solve");
    }
    ++model_ticks;
  }

  void monitor() override {
    if (top->adc_strobe_o) model_tick();
    if (top->boundary_o) ++boundaries;

    if (top->mon_valid_o) rtl_mon_cycles.push_back(cycle);
    LlrfExpect want;
    if (check_monitor_sample(&want)) {
      const long c0_model = static_cast<long>(want.strobe) + kudu::ctrl_latency(kAdcDelay) + 1;
      if (static_cast<long>(cycle) != c0_model) error("monitor sample not at strobe + L + 1");
    }

    if (top->est_valid_o) check_est();
    if (top->de_done_o) check_record();
    check_hold();

    // The active set: the shadow set of the cycle of each boundary strobe (the
    // model chain took the same set at the trigger, a few cycles earlier).
    uint32_t words[de::kCfgWords];
    for (int word = 0; word < de::kCfgWords; ++word) words[word] = top->de_cfg_active_o[word];
    if (de::unpack_cfg(words) != expected_active) error("kudu_detune_est active set differs from the boundary's");
    if (top->boundary_o) expected_active = de_shadow;

    if (pulse_edge(running) == kudu_bench::BusyEdge::Fell) {
      running->ended = true;
      const uint32_t flags = top->status_flags_o;
      if ((flags & kFlagDone) == 0 || (flags & kFlagErrors) != 0) {
        char text[96];
        std::snprintf(text, sizeof text, "%s ended with status flags 0x%08x", running->name.c_str(), flags);
        error(text);
      }
      running = nullptr;
    }
  }

  void check_est() {
    if (est_q.empty()) {
      error("est_valid_o with no sample in flight");
      return;
    }
    const EstExpect want = est_q.front();
    est_q.pop_front();
    if (rtl_mon_cycles.empty()) {
      error("est_valid_o with no monitor sample before it");
    } else {
      const long latency = static_cast<long>(cycle - rtl_mon_cycles.front());
      rtl_mon_cycles.pop_front();
      latency_min = std::min(latency_min, latency);
      latency_max = std::max(latency_max, latency);
    }
    if (static_cast<long>(cycle) != want.c0 + de::kEstLatency) error("est_valid_o off the model's cycle");
    ++est_checked;
    const de::Est& e = want.est;
    const int64_t dw = sext(top->est_dw_o, de::kAngW);
    const bool same = top->est_index_o == e.index && top->est_phase_o == static_cast<unsigned>(e.phase) &&
                      top->est_j_o == e.j && dw == e.dw && top->est_ln_o == e.ln && top->est_mag_sq_o == e.mag_sq &&
                      static_cast<bool>(top->est_masked_o) == e.masked && static_cast<bool>(top->est_sat_o) == e.sat &&
                      static_cast<bool>(top->est_fit_o) == e.fit;
    if (!same) {
      char text[240];
      std::snprintf(text, sizeof text,
                    "estimator sample %u: dw %lld ln %u mag %llu j %u m/s/f %d%d%d; model dw %lld ln %llu mag %llu j %u "
                    "m/s/f %d%d%d",
                    e.index, static_cast<long long>(dw), static_cast<unsigned>(top->est_ln_o),
                    static_cast<unsigned long long>(top->est_mag_sq_o), static_cast<unsigned>(top->est_j_o),
                    top->est_masked_o, top->est_sat_o, top->est_fit_o, static_cast<long long>(e.dw),
                    static_cast<unsigned long long>(e.ln), static_cast<unsigned long long>(e.mag_sq), e.j, e.masked,
                    e.sat, e.fit);
      error(text);
    }
  }

  void check_record() {
    if (rec_q.empty()) {
      error("done_o with no solved pulse");
      return;
    }
    const RecExpect want = rec_q.front();
    rec_q.pop_front();
    const long latency = static_cast<long>(cycle) - want.c0;
    done_min = std::min(done_min, latency);
    done_max = std::max(done_max, latency);
    ++rec_checked;
    uint32_t words[de::kResWords];
    for (int word = 0; word < de::kResWords; ++word) words[word] = top->de_result_o[word];
    const de::Record got = de::unpack_record(words);
    if (got != want.rec) {
      char text[200];
      std::snprintf(text, sizeof text, "estimator record: w_half_t %lld start %lld slope %lld n %u; model %lld %lld %lld %u",
                    static_cast<long long>(got.w_half_t), static_cast<long long>(got.dw_start),
                    static_cast<long long>(got.dw_slope), got.n_fit, static_cast<long long>(want.rec.w_half_t),
                    static_cast<long long>(want.rec.dw_start), static_cast<long long>(want.rec.dw_slope),
                    want.rec.n_fit);
      error(text);
    }
  }

  // The record holds between done strobes.
  void check_hold() {
    uint32_t words[de::kResWords];
    for (int word = 0; word < de::kResWords; ++word) words[word] = top->de_result_o[word];
    if (have_words && !top->de_done_o) {
      for (int word = 0; word < de::kResWords; ++word) {
        if (words[word] != held_words[word]) {
          error("estimator record changed without done_o");
          break;
        }
      }
    }
    for (int word = 0; word < de::kResWords; ++word) held_words[word] = words[word];
    have_words = true;
  }

  de::Cfg expected_active{};
  bool have_words = false;
  uint32_t held_words[de::kResWords] = {};
};

// Section 11.2's per-sample bound for one sample and lag.
double sample_bound(double a, double d, double y_k, double y_kl, bool lag2) {
  const double lag = lag2 ? 2.0 : 1.0;
  const double mix = lag2 ? 1.09 * std::fabs(d) * std::hypot(a, d) : 1.001 * std::hypot(a, d);
  const double quant = 1.01 * std::pow(2.0, -17.5) * (1.0 / y_k + 1.0 / y_kl) / lag;
  const double comp = std::ldexp(1.0, -32) / (y_k * y_kl) / lag + std::ldexp(1.0, -32);
  return mix + quant + comp;
}

struct Accuracy {
  double worst_ratio = 0.0;   // per-sample error over its bound
  double worst_err_rad = 0.0;
  double worst_err_rad_lag[2] = {0.0, 0.0};  // L = 1, L = 2
  long samples = 0;
  double worst_wh_rel = 0.0;
  double worst_start_ratio = 0.0, worst_slope_ratio = 0.0;
  double start_v0 = 1.0;      // lowest decay start amplitude, fraction of full scale
};

// Judges one pulse against its programmed cavity.
void judge(Bench& bench, const PulsePlan& plan, Accuracy& acc) {
  const double a = std::ldexp(static_cast<double>(plan.desc.w_half_t), -34);
  const double d = std::ldexp(static_cast<double>(plan.desc.detune_start), -34);
  const bool lag2 = plan.cfg.lag2;
  double low_amp = 1.0;
  std::vector<double> js;
  long checked = 0;
  double pulse_ratio = 0.0, pulse_err = 0.0;
  if (!plan.decay.empty()) {
    acc.start_v0 = std::min(acc.start_v0, std::sqrt(static_cast<double>(plan.decay.front().mag_sq)) / 131072.0);
  }
  for (const de::Est& e : plan.decay) {
    if (e.fit) js.push_back(static_cast<double>(e.j));
    // Every sample above 1/16 of full scale (both amplitudes) from the first clean one.
    if (e.masked || e.j < plan.cfg.fit_skip) continue;
    const double y_k = std::sqrt(static_cast<double>(e.mag_sq)) / 131072.0;
    const double y_kl = std::sqrt(static_cast<double>(e.pred_mag_sq)) / 131072.0;
    low_amp = std::min(low_amp, std::min(y_k, y_kl));
    const double err = std::fabs(std::ldexp(static_cast<double>(e.dw), -34) - d);
    const double bound = sample_bound(a, d, y_k, y_kl, lag2);
    pulse_ratio = std::max(pulse_ratio, err / bound);
    pulse_err = std::max(pulse_err, err);
    ++checked;
    if (err > bound) {
      char text[160];
      std::snprintf(text, sizeof text, "%s: sample %u (j %u) dw error %.3e rad over its bound %.3e", plan.name.c_str(),
                    e.index, e.j, err, bound);
      bench.error(text);
    }
  }
  if (checked < 1000) bench.error(plan.name + ": fewer than 1,000 decay samples above 1/16 of full scale");
  acc.worst_ratio = std::max(acc.worst_ratio, pulse_ratio);
  acc.worst_err_rad = std::max(acc.worst_err_rad, pulse_err);
  acc.worst_err_rad_lag[lag2 ? 1 : 0] = std::max(acc.worst_err_rad_lag[lag2 ? 1 : 0], pulse_err);
  acc.samples += checked;

  if (!plan.have_record || !plan.record.fit_ok) {
    bench.error(plan.name + ": no fitted record");
    return;
  }
  const de::Record& r = plan.record;
  const double wh_rel = std::fabs(static_cast<double>(r.w_half_t - plan.desc.w_half_t)) /
                        static_cast<double>(plan.desc.w_half_t);
  acc.worst_wh_rel = std::max(acc.worst_wh_rel, wh_rel);
  if (wh_rel > kWHalfTRelBound) {
    bench.error(plan.name + ": w_half_t " + std::to_string(r.w_half_t) + " against " +
                std::to_string(plan.desc.w_half_t) + " beyond 0.1 %");
  }
  // Start and slope (section 11.3): Lambda0 B and Lambda1 B, B at the lowest fitted amplitude.
  const double n = static_cast<double>(js.size());
  double s_j = 0, s_jj = 0;
  for (double j : js) {
    s_j += j;
    s_jj += j * j;
  }
  const double det = n * s_jj - s_j * s_j;
  double lam0 = 0, lam1 = 0;
  for (double j : js) {
    lam0 += std::fabs(s_jj - s_j * j) / det;
    lam1 += std::fabs(n * j - s_j) / det;
  }
  const double b_low = sample_bound(a, d, low_amp, low_amp, lag2);
  const double start_err = std::fabs(std::ldexp(static_cast<double>(r.dw_start), -34) - d);
  const double slope_err = std::fabs(std::ldexp(static_cast<double>(r.dw_slope), -46));  // programmed slope 0
  const double start_bound = lam0 * b_low + std::ldexp(0.5, -34);
  const double slope_bound = lam1 * b_low + std::ldexp(0.5, -46);
  acc.worst_start_ratio = std::max(acc.worst_start_ratio, start_err / start_bound);
  acc.worst_slope_ratio = std::max(acc.worst_slope_ratio, slope_err / slope_bound);
  if (start_err > start_bound) bench.error(plan.name + ": start detuning beyond Lambda0 B");
  if (slope_err > slope_bound) bench.error(plan.name + ": detuning slope beyond Lambda1 B");
  std::printf("PULSE %s: %+.0f Hz, L = %d, %ld samples checked, worst dw error %.3e rad (%.2f Hz, %.3f of its bound), "
              "w_half_t %lld (programmed %lld, %.2e relative), start %.3e rad off, slope %.3e rad/sample\n",
              plan.name.c_str(), plan.detune_hz, lag2 ? 2 : 1, checked, pulse_err, pulse_err / (kTwoPi * kT),
              pulse_ratio, static_cast<long long>(r.w_half_t), static_cast<long long>(plan.desc.w_half_t), wh_rel,
              start_err, slope_err);
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = kudu_bench::open_context(argc, argv);
  const uint32_t seed = kudu_bench::seed_plusarg(ctx.get());

  Bench bench(ctx.get(), seed);
  Accuracy acc;
  bool finished = false;
  std::vector<std::unique_ptr<PulsePlan>> plans;
  try {
    bench.reset();
    struct Shot {
      const char* name;
      double hz;
      bool lag2;
    };
    const Shot shots[] = {{"tesla_0hz_l2", 0.0, true},
                          {"tesla_300hz_l2", 300.0, true},
                          {"tesla_m2khz_l2", -2000.0, true},
                          {"tesla_5khz_l2", 5000.0, true},
                          {"tesla_300hz_l1", 300.0, false}};
    for (const Shot& shot : shots) {
      plans.push_back(std::make_unique<PulsePlan>(bench.make_pulse(shot.name, 0.9, shot.hz, shot.lag2, 300, 50, 2000)));
      bench.trigger(*plans.back());
      bench.wait_end(*plans.back());
    }
    finished = true;
  } catch (const std::exception& failure) {
    std::printf("ERROR run stopped: %s\n", failure.what());
  }
  for (const auto& plan : plans) {
    if (plan->ended) judge(bench, *plan, acc);
  }

  for (const std::string& violation : bench.mem.violations()) std::printf("ERROR AXI: %s\n", violation.c_str());
  if (!bench.est_q.empty()) bench.error(std::to_string(bench.est_q.size()) + " estimator samples never shown");
  if (!bench.rec_q.empty()) bench.error(std::to_string(bench.rec_q.size()) + " records never shown");
  if (bench.latency_max != de::kEstLatency || bench.latency_min != de::kEstLatency) {
    bench.error("monitor to estimator output not the specified 96 cycles");
  }
  if (bench.done_max != de::kDoneLatency || bench.done_min != de::kDoneLatency) bench.error("done_o not at 600 cycles");
  if (bench.boundaries != static_cast<int>(plans.size())) bench.error("boundary count");
  if (acc.start_v0 < 0.8) bench.error("the decay did not start near full scale");
  std::printf("MEASURED detune_est_bench_dw_err_over_bound=%.3f (worst over %ld decay samples above 1/16 of full "
              "scale; bound of section 11.2)\n",
              acc.worst_ratio, acc.samples);
  std::printf("MEASURED detune_est_bench_dw_err_hz=%.2f (worst |dw T - programmed|, L = 2 pulses: 0, +300, -2000, "
              "+5000 Hz; at T = 1 us)\n",
              acc.worst_err_rad_lag[1] / (kTwoPi * kT));
  std::printf("MEASURED detune_est_bench_dw_err_l1_hz=%.2f (the same, L = 1 pulse at +300 Hz: the detector's "
              "alternation)\n",
              acc.worst_err_rad_lag[0] / (kTwoPi * kT));
  std::printf("MEASURED detune_est_bench_w_half_t_rel_err=%.2e (worst over %zu pulses; target 1e-3)\n",
              acc.worst_wh_rel, plans.size());
  std::printf("MEASURED detune_est_bench_start_over_bound=%.3f detune_est_bench_slope_over_bound=%.3f (section 11.3)\n",
              acc.worst_start_ratio, acc.worst_slope_ratio);
  std::printf("MEASURED detune_est_bench_latency_cycles=%ld detune_est_bench_done_cycles=%ld\n", bench.latency_max,
              bench.done_max);
  std::printf("MEASURED detune_est_bench_decay_start_fs=%.3f\n", acc.start_v0);
  const int errors = bench.errors + bench.mem.violation_count();
  const bool real = finished && bench.est_checked > 5000 && bench.rec_checked == static_cast<long>(plans.size()) &&
                    bench.mon_checked > 5000;
  const bool pass = errors == 0 && real && !ctx->gotError();
  std::printf("RESULT %s bench_detune_est: monitor_samples=%ld estimator_samples=%ld records=%ld errors=%d cycles=%llu\n",
              pass ? "PASS" : "FAIL", bench.mon_checked, bench.est_checked, bench.rec_checked, errors,
              static_cast<unsigned long long>(bench.cycle));
  bench.top->final();
  kudu_cov::write();
  return pass ? 0 : 1;
}
