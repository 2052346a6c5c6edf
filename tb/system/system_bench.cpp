// System bench: eight probes of one cavity -> kudu_vsum -> kudu_llrf -> kudu_predistort -> klystron
// -> the cavity; the monitor port into kudu_lsq, kudu_detune_est and kudu_interlock, whose trip
// drives interlock_i. The bit-true models run chained the same way and every block is compared with
// its own model. Scenario "chain": reset in operation, rewrites, a field trip; "faults": a read
// stall, RRESP and BRESP aborts, a trip released by clear_i, a quench trip.
#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <utility>
#include <vector>

#include "Vkudu_tb_system.h"
#include "axi_mem.h"
#include "bench_plant.h"
#include "coverage_write.h"
#include "host.h"
#include "kudu_detune_est_model.h"
#include "kudu_interlock_model.h"
#include "kudu_lsq_model.h"
#include "kudu_model.h"
#include "kudu_predistort_model.h"
#include "kudu_vsum_model.h"
#include "llrf_bench.h"

using kudu::Cplx;
using kudu::Descriptor;
using kudu::TableEntry;
using kudu_tb::Host;
using kudu_tb::StatusRec;

namespace {

namespace de = kudu_detune_est;
using cplx = std::complex<double>;

constexpr int kDataW = 18;
constexpr int kStateW = 32;
constexpr int kNumCh = kudu_vsum::kNumCh;
constexpr int kDiv = 128;                          // SAMPLE_DIV of the build (test.mk)
constexpr int kAdcDelay = kudu_vsum::kLatency;     // kudu_llrf takes the sum in the cycle it appears
constexpr int kMaxStrobeToDac = 32;
constexpr int kPdDepth = 256;
constexpr int kOrder = 2;                          // kudu_lsq POLY_ORDER of the build
constexpr uint32_t kStartDelay = 3;
// trig_i high at the edge of cycle p: the two-flop synchronizer shows the edge in p + 2, and
// busy_o rises the cycle after the accepted trigger (kudu_llrf specification, 8.1).
constexpr uint64_t kBoundaryAfterTrig = 3;
// The status phase is left in cycle h + 3, h the status write's B handshake; done lasts that one
// cycle and busy_o is low from the next, in idle (kudu_llrf specification, 8.1).
constexpr uint64_t kStatusBToDone = 3;
constexpr uint64_t kNever = ~0ull;
constexpr double kTwoPi = 6.283185307179586;
constexpr double kT = 1e-6;                        // figures in Hz are quoted at one sample per us
constexpr uint32_t kRdCache = 0x3, kRdProt = 0x2, kWrCache = 0x3, kWrProt = 0x2;
const kudu_bench::LlrfPins kLlrfPins{true, kStartDelay, kAdcDelay, kRdCache, kRdProt, kWrCache, kWrProt};

// Status flags (kudu_llrf specification, 5.4).
constexpr uint32_t kFlagDone = 1u << 0;
constexpr uint32_t kFlagAborted = 1u << 2;
constexpr uint32_t kFlagRdErr = 1u << 10;
constexpr uint32_t kFlagWrErr = 1u << 11;
constexpr uint32_t kFlagInterlock = 1u << 13;
constexpr uint32_t kFlagTrigIgnored = 1u << 14;
constexpr uint32_t kFlagSaturated = 1u << 15;
constexpr uint32_t kFlagEmuStateSat = 1u << 16;
constexpr uint32_t kFlagEmuOutSat = 1u << 17;

// The cavity: TESLA's half bandwidth (2 pi 217 Hz at 1 us per sample), exact pole, coupling F.
constexpr int64_t kWHalfT = 23423913;  // E format
const cplx kCavityF = std::polar(5.0e-3, 0.2);
constexpr double kTargetField = 0.85;   // flattop field, full-scale units
constexpr double kLoopGain = 4.0;       // kudu_llrf GAIN table, real
constexpr uint32_t kLsqRows = 1500;     // kudu_lsq's judged decay window: its specification's 1,500 rows
constexpr uint64_t kWatchdogCycles = 3000000;
// The quench: the cavity's loaded Q collapses to omega_half*T = 0.05 per sample, so |v|^2 falls by
// exp(-0.1) = 0.905 a sample, below the interlock's decay ratio of 0.98.
const int64_t kQuenchWHalfT = kudu_bench::e_fmt(0.05);
// The table entries the prefetch holds at the first sample: the staging register and 16 in the
// FIFO (kudu_llrf specification, 8.1).
constexpr uint32_t kPrimeEntries = 17;
// The host's interlock clear after a trip, in cycles from the interlock model's trip: a short
// clear before the quiet time has passed (not gone: it must do nothing), then clear_i held from
// kClearHoldFrom until kClearHoldAfter cycles after the release.
constexpr uint64_t kClearEarlyAt = 20, kClearEarlyLen = 8, kClearHoldFrom = 64, kClearHoldAfter = 16;

int64_t sext(uint64_t raw, int width) { return kudu::sign_extend(raw, width); }

using kudu_bench::c_data;
using kudu_bench::c_efmt;
using kudu_bench::clamp_bits;
using kudu_bench::calibration;
using kudu_bench::e_fmt;
using kudu_bench::kFullScale;
using kudu_bench::klystron;
using kudu_bench::kProbeFrac;
using kudu_bench::kSalehAlphaA;
using kudu_bench::limit_sq;
using kudu_bench::make_probes;
using kudu_bench::Probe;
using kudu_bench::q_cal;
using kudu_bench::q_data;
using kudu_bench::q_gain;

std::vector<kudu_pd::Pair> inverse_table(double gain) { return kudu_bench::inverse_table(gain, kPdDepth); }
double e_val(int64_t code) { return std::ldexp(static_cast<double>(code), -34); }
cplx to_c(const Cplx& value, double scale) {
  return cplx(static_cast<double>(value.re) * scale, static_cast<double>(value.im) * scale);
}
std::string cstr(const Cplx& value) {
  return "(" + std::to_string(value.re) + ", " + std::to_string(value.im) + ")";
}

// What the probe chain does to the field the detectors see, for the accuracy bounds (derived
// here; the estimators' specifications assume a field rounded once, to +-1/2 LSB a component):
// - e_lsb bounds |v - v_exact| on the monitor: the cavity output's rounding through the
//   calibrated probes (sqrt 2 sum |K_c G_c|), each probe's rounding (sum |K_c|), the sum's
//   rounding and the offset residual (1/sqrt 2 each);
// - kappa = sum K_c G_c and rho = sum K_c conj(G_c): the sum detects each probe's IF with a
//   two-sample detector before calibrating, so the detector's alternating term (kudu_detune_est
//   specification, 11.1) reaches kudu_llrf scaled by mix_factor(E) relative to one detector.
struct ChainFigures {
  double e_lsb = 0.0;
  cplx kappa, rho;
  double mix_factor(cplx pole) const {
    const cplx num = (rho * (std::conj(pole) - 1.0) + std::conj(kappa) * (std::conj(pole) + 1.0)) /
                     (2.0 * std::conj(pole));
    const cplx den = (kappa * (pole + 1.0) + std::conj(rho) * (pole - 1.0)) / (2.0 * pole);
    return std::max(1.0, std::abs(num / den));
  }
};
ChainFigures chain_figures(const Probe probes[kNumCh], const kudu_vsum::Set& set) {
  ChainFigures fig;
  double sum_k = 0.0, sum_kg = 0.0;
  for (int c = 0; c < kNumCh; ++c) {
    if (((set.ch_en >> c) & 1u) == 0) continue;
    const cplx coef(std::ldexp(static_cast<double>(set.coef[c].re), -kudu_vsum::kCoefFrac),
                    std::ldexp(static_cast<double>(set.coef[c].im), -kudu_vsum::kCoefFrac));
    const cplx probe_gain = probes[c].gain();
    sum_k += std::abs(coef);
    sum_kg += std::abs(coef * probe_gain);
    fig.kappa += coef * probe_gain;
    fig.rho += coef * std::conj(probe_gain);
  }
  fig.e_lsb = sum_k + std::sqrt(2.0) * sum_kg + 2.0 * std::sqrt(0.5);
  return fig;
}

// ---------------------------------------------------------------------------
// Least squares on kudu_lsq's record (its specification, 5.1) in long double
// ---------------------------------------------------------------------------
bool solve_scaled(std::vector<std::vector<long double>> matrix, std::vector<long double> rhs,
                  std::vector<long double>* solution) {
  const size_t size = rhs.size();
  std::vector<long double> scale(size);
  for (size_t i = 0; i < size; ++i) {
    if (!(matrix[i][i] > 0)) return false;
    scale[i] = 1.0L / std::sqrt(matrix[i][i]);
  }
  for (size_t i = 0; i < size; ++i) {
    rhs[i] *= scale[i];
    for (size_t j = 0; j < size; ++j) matrix[i][j] *= scale[i] * scale[j];
  }
  for (size_t col = 0; col < size; ++col) {
    size_t pivot = col;
    for (size_t row = col + 1; row < size; ++row) {
      if (std::fabs(matrix[row][col]) > std::fabs(matrix[pivot][col])) pivot = row;
    }
    if (std::fabs(matrix[pivot][col]) < 1e-30L) return false;
    std::swap(matrix[pivot], matrix[col]);
    std::swap(rhs[pivot], rhs[col]);
    for (size_t row = col + 1; row < size; ++row) {
      const long double factor = matrix[row][col] / matrix[col][col];
      for (size_t k = col; k < size; ++k) matrix[row][k] -= factor * matrix[col][k];
      rhs[row] -= factor * rhs[col];
    }
  }
  solution->assign(size, 0.0L);
  for (size_t i = size; i-- > 0;) {
    long double sum = rhs[i];
    for (size_t k = i + 1; k < size; ++k) sum -= matrix[i][k] * (*solution)[k];
    (*solution)[i] = sum / matrix[i][i];
  }
  for (size_t i = 0; i < size; ++i) (*solution)[i] *= scale[i];
  return true;
}

struct LsqFit {
  bool ok = false;
  double w_half_t = 0.0;        // -ln |E| at the range's middle row
  double dw_worst_err = 0.0;    // worst row |arg E_n - programmed|, rad
  int worst_row = -1;
  cplx f;                       // with_drive only
};

// Unknowns [a, c_0 .. c_L] (and F_r, F_i with the drive): E_n = a + i sum c_j b_j(n).
LsqFit lsq_fit(const kudu_lsq::Record& rec, bool with_drive, double dw_programmed) {
  LsqFit fit;
  const int order = kOrder;
  const int unknowns = with_drive ? order + 4 : order + 2;
  const int col_a = 0, col_c = 1, col_fr = order + 2, col_fi = order + 3;
  std::vector<std::vector<long double>> ztz(unknowns, std::vector<long double>(unknowns, 0.0L));
  std::vector<long double> ztv(unknowns, 0.0L);
  auto put = [&](int i, int j, __int128 value) {
    if (i >= unknowns || j >= unknowns) return;
    ztz[i][j] = ztz[j][i] = static_cast<long double>(value);
  };
  put(col_a, col_a, rec.zz_p[0]);
  put(col_a, col_fr, rec.zz_q[0]);
  put(col_a, col_fi, -rec.zz_r[0]);
  for (int j = 0; j <= order; ++j) {
    put(col_c, col_c + j, rec.zz_p[j]);
    put(col_c + j, col_fr, rec.zz_r[j]);
    put(col_c + j, col_fi, rec.zz_q[j]);
    ztv[col_c + j] = static_cast<long double>(rec.zv_x[j]);
  }
  for (int i = 1; i <= order; ++i) {
    for (int j = i; j <= order; ++j) put(col_c + i, col_c + j, rec.zz_pp[kudu_lsq::pair_index(i, j)]);
  }
  put(col_fr, col_fr, rec.zz_u);
  put(col_fi, col_fi, rec.zz_u);
  ztv[col_a] = static_cast<long double>(rec.zv_s);
  if (with_drive) {
    ztv[col_fr] = static_cast<long double>(rec.zv_g);
    ztv[col_fi] = static_cast<long double>(rec.zv_h);
  }
  std::vector<long double> unknown;
  if (rec.rows < unknowns || !solve_scaled(ztz, ztv, &unknown)) return fit;
  fit.ok = true;
  auto pole_at = [&](int n) {
    int64_t base[kudu_lsq::kMaxOrder + 1] = {};
    bool clip = false;
    kudu_lsq::base_functions(n, rec.base_shift, order, base, &clip);
    long double detune = 0.0L;
    for (int j = 0; j <= order; ++j) detune += unknown[col_c + j] * static_cast<long double>(base[j]);
    return cplx(static_cast<double>(unknown[col_a]), static_cast<double>(detune));
  };
  fit.w_half_t = -std::log(std::abs(pole_at(rec.rows / 2)));
  for (int n = 0; n < rec.rows; ++n) {
    const double err = std::fabs(std::arg(pole_at(n)) - dw_programmed);
    if (err > fit.dw_worst_err) {
      fit.dw_worst_err = err;
      fit.worst_row = rec.first_index + n;
    }
  }
  if (with_drive) fit.f = cplx(static_cast<double>(unknown[col_fr]), static_cast<double>(unknown[col_fi]));
  return fit;
}

// ---------------------------------------------------------------------------
// Pulses
// ---------------------------------------------------------------------------
// What a pulse is built to do: run to the end, or be cut by one abort cause.
enum class Expect { Done, FieldTrip, QuenchTrip, RdErr, WrErr };

struct PulsePlan {
  std::string name;
  Descriptor desc;
  std::vector<TableEntry> tables;
  uint64_t addr = 0;            // descriptor address
  uint64_t status_base = 0;
  Expect expect = Expect::Done;
  bool lsq_cut = false;         // kudu_lsq's range is still open at the abort
  int quench_at = -1;           // sample index whose tick the cavity's loaded Q collapses after
  int stall_at = -1;            // sample index whose tick a read stall starts after
  uint64_t stall_cycles = 0;
  bool clear_after_trip = false;  // the host clears the interlock after this pulse's trip
  bool cut_by_reset = false;    // reset in operation mid-pulse: no status, nothing judged
  int64_t cavity_dw = 0;        // the cavity's detuning during this pulse, E format
  double chain_gain = 0.0;      // predistorter and klystron, linear, the table this pulse runs
  kudu_vsum::Set vsum_set;
  kudu_lsq::Cfg lsq;
  de::Cfg de_cfg;
  kudu_il::Cfg il;
  ChainFigures chain;
  int ignored_trigs = 0;        // triggers sent during the pulse
  int pulse_count = 0;          // expected status pulse_count
  // Run time, RTL side.
  uint64_t trig_cycle = 0, boundary_cycle = 0;
  bool started = false, ended = false;
  std::map<uint32_t, uint64_t> rtl_mon_cycle;
  bool rtl_trip_seen = false, rtl_zero_seen = false;
  uint64_t rtl_trip_cycle = 0, rtl_offending_c0 = 0, rtl_zero_cycle = 0;
  uint32_t rtl_abort_index = 0, rtl_flags = 0;
  // Bus side (the memory model's handshakes): the first error response, the error flags it
  // adds, and when each table entry landed, by stream (SP, GAIN, FF).
  bool bus_event_seen = false;
  uint64_t bus_event_cycle = 0;
  uint32_t bus_err_flags = 0;
  std::vector<uint64_t> land[3];
  std::vector<std::pair<uint64_t, uint64_t>> err_bursts;  // [lo, hi) of the bursts answered SLVERR
  uint64_t stall_from = 0;
  // Run time, model chain.
  bool first_seen = false;
  uint64_t first_tick_cycle = 0;
  std::vector<bool> cap_have;
  std::vector<Cplx> cap_u, cap_v;
  std::map<uint32_t, uint64_t> model_mon_cycle;
  bool predicted_abort = false;
  uint32_t abort_flags = 0;     // the predicted abort's flags
  int predicted_index = -1;
  uint64_t predicted_pin_cycle = 0, predicted_zero_cycle = 0, model_offending_c0 = 0;
  int model_cause = 0;
  uint32_t model_trip_index = 0;
  uint64_t model_trip_cycle = 0, model_release_cycle = 0;
  std::vector<de::Est> decay_est;
  bool have_de_record = false;
  de::Record de_record;
  bool have_lsq_record = false;
  kudu_lsq::Record lsq_record;
};

struct VsumDue {
  uint64_t cycle = 0;
  long tick = 0;
  kudu_vsum::Sample sample;
  bool sat = false;
  int sat_count = 0;
  kudu_vsum::Set active;
};

struct LlrfDue {
  uint64_t cycle = 0;   // DAC update (or monitor valid) cycle
  uint64_t strobe = 0;
  long tick = 0;
  kudu::TickOut out;
};

// A tick of the kudu_llrf model waits for its sample's decision cycle (the DAC-load cycle, strobe +
// latency - 1, specification 8.2), so that an abort seen before it suppresses the sample.
struct PendingTick {
  uint64_t strobe = 0;
  uint64_t decision = 0;
  uint64_t due = 0;
  long tick = 0;
  kudu::TickIn in;
};

struct EstDue {
  uint64_t cycle = 0;
  de::Est est;
};

struct RecDue {
  uint64_t cycle = 0;
  de::Record rec;
};

struct PdWrite {
  bool commit = false;
  int addr = 0;
  uint64_t data = 0;
};

class Bench : public kudu_bench::LlrfBench<Vkudu_tb_system> {
 public:
  Bench(VerilatedContext* ctx, uint32_t seed)
      : LlrfBench(ctx, seed, kLlrfPins, kWatchdogCycles, 30),
        llrf_model(kudu::Config{kDataW, kStateW}),
        vsum_model(kDataW),
        pd_model(kudu_pd::Params{kDataW, kPdDepth}),
        lsq_model(kOrder),
        de_model(4096),
        cavity_rtl(kudu::Config{kDataW, kStateW}),
        cavity_model(kudu::Config{kDataW, kStateW}),
        rng(seed) {}

  void reset() {
    rst_n = false;
    run(5);
    // Every sequencer is idle after the reset, and the trigger's edge detector starts afresh.
    spec_busy = false;
    spec_rise_at = kNever;
    spec_fall_at = kNever;
    busy_plan = nullptr;
    trig_pin_history = 0;
    mem.reset();
    llrf_model.reset();
    vsum_model.reset();
    pd_model.reset();
    lsq_model.reset();
    il_model.reset();
    de_model.reset();
    de_model.load_active(de_shadow);  // kudu_detune_est loads cfg_i in the first cycle after reset
    rst_n = true;
    reset_release = cycle;
    run(3ull * kDiv);
  }

  // rst_ni in the middle of a pulse: every block and its model back to reset together, the AXI
  // memory side with them; the cavity, outside the chip, rings on. The pulse gives no status.
  void reset_in_operation(PulsePlan& plan) {
    plan.cut_by_reset = true;
    plan.ended = true;
    running = nullptr;
    model_pulse = nullptr;
    lsq_owner = nullptr;
    model_boundary_cycle = ~0ull;
    busy_prev = irq_prev = ack_pending = false;
    accepted = 0;
    seen_strobe = false;
    rtl_ticks = model_ticks = 0;  // the IF phase counters restart with the reset
    load_countdown = 0;
    delay_loaded = false;
    prev_if_out = 0;
    strobe_index = -1;
    pending_ticks.clear();
    vsum_q.clear();
    dac_q.clear();
    mon_q.clear();
    est_q.clear();
    rec_q.clear();
    model_dac = Cplx{};
    model_zero_at = ~0ull;
    prev_model_trip = prev_rtl_trip = false;
    clear_armed = false;
    std::fill(std::begin(lsq_model_words), std::end(lsq_model_words), 0u);
    std::fill(std::begin(de_model_words), std::end(de_model_words), 0u);
    reset();
  }

  // Runs until the pulse reaches a sample index (its tick).
  void run_to_index(int index) {
    const uint64_t stop = cycle + (kStartDelay + index + 4ull) * kDiv;
    while (strobe_index < index) {
      if (cycle >= stop) throw std::runtime_error("the pulse never reached sample " + std::to_string(index));
      step();
    }
  }

  // Queues a table for the predistorter's shadow bank, one entry a cycle, then the commit.
  void write_pd_table(const std::vector<kudu_pd::Pair>& table) {
    for (int j = 0; j < kPdDepth; ++j) {
      PdWrite write;
      write.addr = j;
      write.data = kudu_pd::pack_entry(table[j], kDataW);
      pd_queue_.push_back(write);
    }
    PdWrite commit;
    commit.commit = true;
    pd_queue_.push_back(commit);
  }

  // Mid-sample, at the tick phase that gives sample 0 IF phase 0 (the set point tables
  // assume it); the model chain arms the pulse and its boundary here.
  void trigger(PulsePlan& plan) {
    const uint64_t stop = cycle + 12ull * kDiv;
    while (!(seen_strobe && cycle == last_strobe + kDiv / 2 &&
             (model_ticks + static_cast<long>(kStartDelay) - 1) % 4 == 0)) {
      if (cycle >= stop) throw std::runtime_error("no strobe");
      step();
    }
    if (host.rewrite_busy()) error(plan.name + ": the descriptor rewrite had not landed by the trigger");
    if (!pd_queue_.empty()) error(plan.name + ": the predistorter table had not been written by the trigger");
    if (!pending_ticks.empty()) error(plan.name + ": a model tick still waits for its decision at the trigger");
    // A trip already latched would abort the pulse in its fetch, a case the model chain does not predict.
    if (il_model.outputs().trip) error(plan.name + ": the interlock model is tripped at the trigger");
    raise_trigger(plan.addr);
    plan.trig_cycle = cycle;
    plan.boundary_cycle = cycle + kBoundaryAfterTrig;
    plan.pulse_count = ++accepted;
    running = &plan;
    model_pulse = &plan;
    model_boundary_cycle = plan.boundary_cycle;
    // The cavity's tuner moved between the pulses: both cavities from the next tick on.
    cavity_ab = kudu::pole(kWHalfT, plan.cavity_dw);
    load_countdown = static_cast<int>(kStartDelay);
    strobe_pulse_len = static_cast<int>(plan.desc.n_all());
    plan.cap_have.assign(plan.desc.n_all(), false);
    plan.cap_u.assign(plan.desc.n_all(), Cplx{});
    plan.cap_v.assign(plan.desc.n_all(), Cplx{});
    llrf_model.arm_pulse(plan.desc, plan.tables, static_cast<int>(kStartDelay));
  }

  // A trigger during a pulse: kudu_llrf ignores and counts it.
  void ignored_trigger(PulsePlan& plan) {
    trig = true;
    trig_off_at = cycle + kudu_bench::kTrigHighCycles;
    ++plan.ignored_trigs;
  }

  // The host's interlock clear for this pulse's trip (kClearEarlyAt and after).
  void arm_clear(PulsePlan& plan) {
    clear_armed = true;
    clear_plan = &plan;
    clear_trip_cycle = 0;
    clear_release_cycle = 0;
  }

  void wait_end(PulsePlan& plan, const std::function<void()>& during = {}) {
    const uint64_t stop = cycle + (kStartDelay + plan.desc.n_all() + 40ull) * kDiv;
    while (!plan.ended) {
      if (cycle >= stop) throw std::runtime_error(plan.name + " did not end");
      if (during) during();
      step();
    }
    run(de::kDoneLatency + 3ull * kDiv);  // the last estimates, records and monitors come in
  }

  // ---------------------------------------------------------------------------
  // Descriptor and tables of one pulse
  // ---------------------------------------------------------------------------
  // FF: a constant drive in fill that brings the cavity to `target` at the fill's end, the
  // drive that holds it in flattop, both through the chain's linear gain. SP: the field the
  // ideal linear chain gives at the monitor (with the detector's pairing, sample 0 at IF
  // phase 0). GAIN real.
  void make_pulse(PulsePlan& plan, cplx target, uint32_t fill, uint32_t flat, uint32_t decay) {
    const uint32_t n_tab = fill + flat;
    const uint32_t n_all = n_tab + decay;
    const Captures caps = alloc_captures(n_all);
    plan.status_base = alloc_status();

    const cplx pole = std::exp(cplx(-e_val(kWHalfT), e_val(plan.cavity_dw)));
    const cplx f_coef = to_c(c_efmt(kCavityF), std::ldexp(1.0, -34));
    const cplx drive_fill = target * (1.0 - pole) / (f_coef * (1.0 - std::pow(pole, static_cast<double>(fill))));
    const cplx drive_flat = target * (1.0 - pole) / f_coef;
    std::vector<Cplx> sp, gain_tab, ff;
    cplx field = 0.0, field_prev = 0.0, drive_prev = 0.0;
    for (uint32_t k = 0; k < n_tab; ++k) {
      const Cplx ff_code = c_data((k < fill ? drive_fill : drive_flat) / plan.chain_gain);
      field_prev = field;
      field = pole * field + f_coef * drive_prev;
      const cplx monitor = (k % 2 == 0) ? cplx(field.real(), field_prev.imag()) : cplx(field_prev.real(), field.imag());
      sp.push_back(c_data(monitor));
      ff.push_back(ff_code);
      gain_tab.push_back({q_gain(kLoopGain), 0});
      drive_prev = to_c(ff_code, plan.chain_gain / kFullScale);
    }
    const uint64_t sp_base = place_table(sp);
    const uint64_t gain_base = place_table(gain_tab);
    const uint64_t ff_base = place_table(ff);

    Descriptor& desc = plan.desc;
    desc.tag = host.new_tag();
    desc.fb_en = true;
    desc.ff_en = true;
    desc.cap_en = true;
    desc.det_emu = false;    // the detector takes the ADC pin: the vector sum
    desc.emu_ext = false;    // the built-in emulator runs beside, on the DAC value
    desc.pole_exact = true;  // the built-in emulator as a twin of the cavity
    desc.fill_len = fill;
    desc.flat_len = flat;
    desc.decay_len = decay;
    desc.sp_base = static_cast<uint32_t>(sp_base);
    desc.gain_base = static_cast<uint32_t>(gain_base);
    desc.ff_base = static_cast<uint32_t>(ff_base);
    desc.ucap_base = static_cast<uint32_t>(caps.ucap);
    desc.vcap_base = static_cast<uint32_t>(caps.vcap);
    desc.status_base = static_cast<uint32_t>(plan.status_base);
    desc.c = {q_cal(1.0), 0};  // the sum is calibrated already
    desc.d = {q_cal(1.0), 0};
    desc.u0 = {0, 0};
    desc.f = c_efmt(kCavityF);
    desc.w_half_t = kWHalfT;
    desc.detune_start = plan.cavity_dw;
    desc.fill_slope = 0;
    desc.flat_slope = 0;
    plan.tables = host.read_tables(desc);
    plan.chain = chain_figures(probes, plan.vsum_set);
  }

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  kudu::Model llrf_model;
  kudu_vsum::Model vsum_model;
  kudu_pd::Predistort pd_model;
  kudu_lsq::Model lsq_model;
  kudu_il::Interlock il_model;
  de::Model de_model;
  kudu::Emulator cavity_rtl, cavity_model;
  kudu::PoleCoef cavity_ab;
  Probe probes[kNumCh];
  std::mt19937 rng;

  // Shadow settings (host inputs, the same for both chains).
  kudu_vsum::Set vsum_shadow;
  kudu_lsq::Cfg lsq_shadow;
  de::Cfg de_shadow;
  kudu_il::Cfg il_shadow;
  bool pd_bypass = false;

  uint64_t reset_release = 0;
  int accepted = 0;
  PulsePlan* running = nullptr;      // RTL side: from the trigger to busy_o falling
  PulsePlan* model_pulse = nullptr;  // model chain: from the trigger on
  uint64_t model_boundary_cycle = ~0ull;

  // busy_o as the kudu_llrf specification times it (3, 8.1), from the trigger pin the bench drives
  // and the memory model's B handshakes alone: kudu_lsq's model takes it as busy_i, and the pin is
  // checked against it every cycle.
  bool spec_busy = false;
  uint64_t spec_rise_at = kNever, spec_fall_at = kNever;
  PulsePlan* busy_plan = nullptr;  // the pulse of the accepted trigger, until its predicted fall
  uint32_t trig_pin_history = 0;   // bit n: trig_i n cycles ago, from the reset release
  long busy_cycles = 0, busy_rises = 0, busy_falls = 0;

  long rtl_ticks = 0, model_ticks = 0;
  int64_t ch_data[kNumCh] = {};
  int load_countdown = 0;
  bool delay_loaded = false;
  int64_t prev_if_out = 0;
  int strobe_index = -1;     // the pulse's sample index at its tick (-1 between pulses)
  int strobe_pulse_len = 0;
  std::deque<PendingTick> pending_ticks;

  // The interlock's clear_i, the same pin for both chains.
  bool il_clear = false;
  bool clear_armed = false;
  PulsePlan* clear_plan = nullptr;
  uint64_t clear_trip_cycle = 0, clear_release_cycle = 0;

  std::deque<VsumDue> vsum_q;
  std::deque<LlrfDue> dac_q;
  std::deque<LlrfDue> mon_q;
  std::deque<EstDue> est_q;
  std::deque<RecDue> rec_q;
  std::deque<PdWrite> pd_queue_;
  PdWrite pd_in_;
  bool pd_wr_valid_ = false;

  // The model chain's pins.
  Cplx model_dac;
  bool model_update = false;
  uint64_t model_zero_at = ~0ull;
  bool model_mon_valid = false;
  kudu::TickOut model_mon;
  bool prev_model_trip = false, prev_rtl_trip = false;
  uint32_t lsq_model_words[kudu_lsq::kRecordWords] = {};
  uint32_t de_model_words[de::kResWords] = {};
  PulsePlan* lsq_owner = nullptr;
  uint64_t last_rtl_update = 0;

  // Figures.
  long probe_checked = 0, vsum_checked = 0, dac_checked = 0, pin_cycles = 0, mon_checked = 0;
  long pd_checked = 0, pd_cycles = 0, il_samples = 0, il_cycles = 0, lsq_cycles = 0, lsq_records = 0;
  long de_checked = 0, de_records = 0, status_checked = 0, capture_words = 0, boundaries = 0;
  int strobe_to_dac_min = 1 << 30, strobe_to_dac_max = -1;
  int strobe_to_if_min = 1 << 30, strobe_to_if_max = -1;
  int pd_lat_min = 1 << 30, pd_lat_max = -1;

 private:
  // The predistorter's write port takes one queued write a cycle.
  void before_cycle() override {
    pd_in_ = PdWrite{};
    pd_wr_valid_ = false;
    if (!pd_queue_.empty()) {
      pd_in_ = pd_queue_.front();
      pd_wr_valid_ = !pd_in_.commit;
      pd_queue_.pop_front();
    }
    il_clear = clear_level();
  }

  // clear_i of this cycle, from the interlock model's trip and release cycles.
  bool clear_level() {
    if (!clear_armed || clear_trip_cycle == 0) return false;
    if (clear_release_cycle != 0 && cycle >= clear_release_cycle + kClearHoldAfter) {
      clear_armed = false;
      return false;
    }
    const uint64_t since = cycle - clear_trip_cycle;
    return (since >= kClearEarlyAt && since < kClearEarlyAt + kClearEarlyLen) || since >= kClearHoldFrom;
  }

  void drive_inputs() override {
    uint32_t vsum_words[kudu_vsum::kCfgWords];
    kudu_vsum::pack_cfg(vsum_shadow, vsum_words);
    for (int word = 0; word < kudu_vsum::kCfgWords; ++word) top->vsum_cfg_i[word] = vsum_words[word];
    top->vsum_sat_clear_i = 0;
    drive_channels();
    top->pd_bypass_i = pd_bypass;
    top->pd_wr_valid_i = pd_wr_valid_;
    top->pd_wr_addr_i = static_cast<uint32_t>(pd_in_.addr);
    top->pd_wr_data_i = pd_in_.data;
    top->pd_commit_i = pd_in_.commit;
    top->lsq_cfg_i = kudu_lsq::pack_cfg(lsq_shadow);
    uint32_t de_words[de::kCfgWords];
    de::pack_cfg(de_shadow, de_words);
    for (int word = 0; word < de::kCfgWords; ++word) top->de_cfg_i[word] = de_words[word];
    uint32_t il_words[kudu_il::kCfgWords];
    kudu_il::pack_cfg(il_shadow, il_words);
    for (int word = 0; word < kudu_il::kCfgWords; ++word) top->il_cfg_i[word] = il_words[word];
    top->il_clear_i = il_clear;
  }

  void drive_channels() { kudu_bench::drive_probe_pins(*top, ch_data); }

  bool boundary_now() const { return cycle == model_boundary_cycle; }

  // ---------------------------------------------------------------------------
  // The sample tick: the RTL chain's cavity and probes, then the model chain's tick
  // ---------------------------------------------------------------------------
  void on_strobe() {
    if (seen_strobe && cycle - last_strobe != static_cast<uint64_t>(kDiv)) {
      error("adc_strobe_o " + std::to_string(cycle - last_strobe) + " cycles after the last one");
    }
    // RTL chain: the cavity takes the klystron's output of the predistorter's pins as they are
    // held now (the previous sample's drive), then the probes of this tick go on the pins.
    const Cplx pd_rtl{sext(top->pd_out_i_o, kDataW), sext(top->pd_out_q_o, kDataW)};
    cavity_rtl.update_ab(cavity_ab, c_efmt(kCavityF), klystron(pd_rtl), Cplx{}, false);
    make_probes(probes, cavity_rtl.out(), static_cast<int>(rtl_ticks & 3), ch_data);
    drive_channels();
    top->eval();
    ++rtl_ticks;
    model_tick();
  }

  void model_tick() {
    const kudu_pd::Pair pd_out = pd_model.out().out;
    cavity_model.update_ab(cavity_ab, c_efmt(kCavityF), klystron(Cplx{pd_out.re, pd_out.im}), Cplx{}, false);
    int64_t probe_if[kNumCh];
    make_probes(probes, cavity_model.out(), static_cast<int>(model_ticks & 3), probe_if);
    bool same = true;
    for (int c = 0; c < kNumCh; ++c) same = same && probe_if[c] == ch_data[c];
    ++probe_checked;
    if (!same) error("tick " + std::to_string(model_ticks) + ": the two chains' cavity probes differ");

    VsumDue vsum;
    vsum.cycle = cycle + kudu_vsum::kLatency;
    vsum.tick = model_ticks;
    vsum.sample = vsum_model.strobe(probe_if);
    vsum_model.account(vsum.sample);
    vsum.sat = vsum_model.sat();
    vsum.sat_count = vsum_model.sat_count();
    vsum.active = vsum_model.active();
    vsum_q.push_back(vsum);

    // kudu_llrf takes adc_delay with its first pulse's active-set load (before sample 0):
    // before it, its capture cycle is the strobe cycle, where the sum of the tick before shows.
    if (load_countdown > 0 && --load_countdown == 0) {
      delay_loaded = true;
      strobe_index = 0;
    } else if (strobe_index >= 0 && ++strobe_index >= strobe_pulse_len) {
      strobe_index = -1;
    }
    PendingTick pending;
    pending.in.adc = delay_loaded ? vsum.sample.if_out : prev_if_out;
    prev_if_out = vsum.sample.if_out;
    pending.strobe = cycle;
    pending.tick = model_ticks;
    pending.due = cycle + static_cast<uint64_t>(kudu::ctrl_latency(delay_loaded ? kAdcDelay : 0));
    pending.decision = pending.due - 1;
    pending_ticks.push_back(pending);
    ++model_ticks;
    tick_events();
  }

  // What the plant and the memory do at a pulse's tick: the quench switches both cavities to the
  // collapsed loaded Q from the next tick on; the read stall holds every R beat from the next cycle.
  void tick_events() {
    if (model_pulse == nullptr || strobe_index < 0) return;
    PulsePlan& plan = *model_pulse;
    if (strobe_index == plan.quench_at) cavity_ab = kudu::pole(kQuenchWHalfT, plan.cavity_dw);
    if (strobe_index == plan.stall_at && plan.stall_cycles > 0) {
      plan.stall_from = cycle + 1;
      mem.stall_r(plan.stall_from, plan.stall_cycles);
    }
  }

  // The kudu_llrf model's tick of each sample in its decision cycle, after every abort seen
  // before it has been given to the model.
  void llrf_decisions() {
    while (!pending_ticks.empty() && pending_ticks.front().decision <= cycle) {
      const PendingTick pending = pending_ticks.front();
      pending_ticks.pop_front();
      if (pending.decision < cycle) error("a model tick passed its decision cycle");
      LlrfDue llrf;
      llrf.strobe = pending.strobe;
      llrf.tick = pending.tick;
      llrf.cycle = pending.due;
      llrf.out = llrf_model.tick(pending.in);
      const kudu::TickOut& out = llrf.out;
      if (model_pulse != nullptr && out.role != kudu::Role::Idle && out.index >= 0) {
        PulsePlan& plan = *model_pulse;
        if (out.index == 0 && !plan.first_seen) {
          plan.first_seen = true;
          plan.first_tick_cycle = pending.strobe;
        }
        if (out.capture && out.index < static_cast<int>(plan.cap_have.size())) {
          plan.cap_have[out.index] = true;
          plan.cap_u[out.index] = out.cap_u;
          plan.cap_v[out.index] = out.cap_v;
        }
      }
      dac_q.push_back(llrf);
      if (out.mon_valid) {
        LlrfDue mon = llrf;
        mon.cycle = llrf.cycle + 1;
        mon_q.push_back(mon);
      }
    }
  }

  // The AXI handshakes of this cycle (the memory model's events). An error response to the
  // running pulse's table read or capture write predicts its abort from the handshake's cycle
  // alone (specification 8.1); every table beat's landing is kept for the read-stall figure.
  void bus_cycle() {
    if (running == nullptr) return;
    PulsePlan& plan = *running;
    const uint64_t n_tab = plan.desc.n_tab();
    const uint64_t n_all = plan.desc.n_all();
    const uint64_t stream_base[3] = {plan.desc.sp_base, plan.desc.gain_base, plan.desc.ff_base};
    for (const kudu_tb::AxiEvent& event : mem.events()) {
      if (event.kind == kudu_tb::AxiEvent::RBeat) {
        int stream = -1;
        uint64_t entry = 0;
        for (int s = 0; s < 3; ++s) {
          if (event.addr >= stream_base[s] && event.addr < stream_base[s] + 8 * n_tab) {
            stream = s;
            entry = (event.addr - stream_base[s]) / 8;
          }
        }
        if (event.resp == kudu_tb::AxiMem::kRespOkay) {
          if (stream < 0) continue;
          std::vector<uint64_t>& land = plan.land[stream];
          if (land.size() < n_tab) land.resize(n_tab, 0);
          land[entry] = event.cycle;
          continue;
        }
        if (stream < 0) {
          error(plan.name + ": an RRESP error outside the pulse's tables");
          continue;
        }
        predict_bus_abort(plan, kudu::AbortCause::RdErr, event.cycle);
      } else if (event.kind == kudu_tb::AxiEvent::BResp && event.resp != kudu_tb::AxiMem::kRespOkay) {
        const bool capture = (event.addr >= plan.desc.ucap_base && event.addr < plan.desc.ucap_base + 8 * n_all) ||
                             (event.addr >= plan.desc.vcap_base && event.addr < plan.desc.vcap_base + 8 * n_all);
        if (!capture) {
          error(plan.name + ": a BRESP error outside the pulse's capture buffers");
          continue;
        }
        plan.err_bursts.push_back({event.addr, event.addr + 8ull * (event.len + 1)});
        predict_bus_abort(plan, kudu::AbortCause::WrErr, event.cycle);
      }
    }
  }

  // An error response in handshake cycle h: seen by the sequencer at h + 2, the sample index from
  // the decision cycles, the DAC zero three cycles after it is seen (specification 8.1). A later
  // error only adds its flag (specification 5.4).
  void predict_bus_abort(PulsePlan& plan, kudu::AbortCause cause, uint64_t handshake) {
    const uint32_t flag = cause == kudu::AbortCause::RdErr ? kFlagRdErr : kFlagWrErr;
    plan.bus_err_flags |= flag;
    if (!plan.bus_event_seen) {
      plan.bus_event_seen = true;
      plan.bus_event_cycle = handshake;
    }
    if (plan.predicted_abort) return;
    if (!plan.first_seen) {
      error(plan.name + ": a bus error before the pulse's first sample, which this bench does not predict");
      return;
    }
    const int n_all = static_cast<int>(plan.desc.n_all());
    const int64_t seen = kudu::abort_seen_cycle(cause, static_cast<int64_t>(handshake));
    const int index =
        kudu::abort_index_for_cycle(seen, static_cast<int64_t>(plan.first_tick_cycle), kDiv, kAdcDelay, n_all);
    if (index >= n_all) {
      error(plan.name + ": a bus error after the last sample's decision, which this bench does not predict");
      return;
    }
    plan.predicted_abort = true;
    plan.abort_flags = kFlagAborted | flag;
    plan.predicted_index = index;
    plan.predicted_zero_cycle = static_cast<uint64_t>(kudu::drive_zero_cycle(seen));
    llrf_model.abort_from(index);
    model_zero_at = plan.predicted_zero_cycle;
  }

  // ---------------------------------------------------------------------------
  // Per cycle
  // ---------------------------------------------------------------------------
  void monitor() override {
    if (top->adc_strobe_o) on_strobe();

    // The boundary strobe: busy_o's rising edge, at the cycle the spec gives after the trigger.
    const bool rtl_boundary = top->boundary_o;
    if (rtl_boundary) ++boundaries;
    if (rtl_boundary != boundary_now()) {
      error(std::string("boundary strobe ") + (rtl_boundary ? "high" : "low") + ", the trigger's timing says " +
            (boundary_now() ? "high" : "low"));
    }
    if (boundary_now()) {
      vsum_model.boundary(vsum_shadow);
      lsq_owner = model_pulse;
    }

    busy_cycle();
    bus_cycle();
    llrf_decisions();
    dac_cycle();
    monitor_port_cycle();
    vsum_cycle();
    pd_cycle();
    il_cycle();
    lsq_cycle();
    de_cycle();
    pulse_cycle();
  }

  // busy_o is "sequencer not idle" (specification 3). It rises the cycle after the sequencer sees
  // an accepted trigger's synchronized edge, E = the first cycle trig_i is high at a clock edge + 2,
  // when the edge finds the sequencer idle (every other edge is ignored); a skipped pulse is busy
  // as well, through its drain. It falls the cycle after done, and done is the status write's B
  // handshake + 3 (8.1). Every pulse of this bench writes its record; one that wrote none would
  // keep the prediction high and fail here.
  void busy_cycle() {
    trig_pin_history = (trig_pin_history << 1) | (trig ? 1u : 0u);
    if (cycle == spec_rise_at) {
      spec_busy = true;
      spec_rise_at = kNever;
      ++busy_rises;
    }
    if (cycle == spec_fall_at) {
      spec_busy = false;
      spec_fall_at = kNever;
      busy_plan = nullptr;
      ++busy_falls;
    }
    ++busy_cycles;
    const bool rtl_busy = top->busy_o;
    if (rtl_busy != spec_busy) {
      error(std::string("busy_o ") + (rtl_busy ? "1" : "0") + ", the specification's timing gives " +
            (spec_busy ? "1" : "0") + " (trigger pin and status write's B handshake)");
    }

    // A synchronized edge in this cycle: trig_i high at the clock edge of cycle E - 2 and low at
    // the one before, both after the reset release (the edge detector resets high).
    const uint64_t sync_lag = static_cast<uint64_t>(kudu::trigger_seen_cycle(0));
    const bool edge = cycle >= reset_release + sync_lag + 1 && ((trig_pin_history >> sync_lag) & 1u) != 0 &&
                      ((trig_pin_history >> (sync_lag + 1)) & 1u) == 0;
    if (edge && !spec_busy && spec_rise_at == kNever) {
      spec_rise_at = cycle + 1;
      busy_plan = model_pulse;
      if (model_pulse == nullptr ||
          static_cast<uint64_t>(kudu::trigger_seen_cycle(static_cast<int64_t>(model_pulse->trig_cycle))) != cycle) {
        error("a trigger edge the bench did not send as a pulse's found kudu_llrf idle");
        busy_plan = nullptr;
      } else if (model_pulse->boundary_cycle != spec_rise_at) {
        error(model_pulse->name + ": the boundary cycle is not the one the trigger's synchronizer gives");
      }
    }

    // The status write's B handshake of this cycle (the memory model's events) times done.
    for (const kudu_tb::AxiEvent& event : mem.events()) {
      if (event.kind != kudu_tb::AxiEvent::BResp || busy_plan == nullptr) continue;
      if (event.addr != busy_plan->desc.status_base) continue;
      if (spec_fall_at != kNever) {
        error(busy_plan->name + ": a second status write's B handshake");
        continue;
      }
      spec_fall_at = event.cycle + kStatusBToDone + 1;
    }
  }

  // kudu_llrf's DAC pins, every cycle, against the model chain's: the update of each tick at
  // its specified cycle, and zero from the cycle the predicted abort forces it.
  void dac_cycle() {
    model_update = false;
    LlrfDue due;
    bool have_due = false;
    while (!dac_q.empty() && dac_q.front().cycle < cycle) {
      error("a model DAC update was never due");
      dac_q.pop_front();
    }
    if (!dac_q.empty() && dac_q.front().cycle == cycle) {
      due = dac_q.front();
      dac_q.pop_front();
      have_due = true;
      model_dac = due.out.dac;
      model_update = true;
    }
    if (cycle == model_zero_at) model_dac = Cplx{};
    const bool rtl_update = top->dac_update_o;
    const Cplx rtl_dac = kudu_bench::dac_pins(*top);
    ++pin_cycles;
    if (rtl_update != model_update) {
      error(std::string("dac_update_o ") + (rtl_update ? "high" : "low") + ", the model chain's " +
            (model_update ? "high" : "low"));
    }
    if (rtl_dac != model_dac) error("DAC pins " + cstr(rtl_dac) + ", the model chain's " + cstr(model_dac));
    if (rtl_update) last_rtl_update = cycle;
    if (have_due && rtl_update) {
      ++dac_checked;
      const int latency = static_cast<int>(cycle - due.strobe);
      if (due.out.role != kudu::Role::Idle) {
        strobe_to_dac_min = std::min(strobe_to_dac_min, latency);
        strobe_to_dac_max = std::max(strobe_to_dac_max, latency);
      }
    }
  }

  void monitor_port_cycle() {
    model_mon_valid = false;
    while (!mon_q.empty() && mon_q.front().cycle < cycle) {
      error("a model monitor sample was never due");
      mon_q.pop_front();
    }
    if (!mon_q.empty() && mon_q.front().cycle == cycle) {
      model_mon = mon_q.front().out;
      model_mon_valid = true;
      mon_q.pop_front();
      if (model_pulse != nullptr) model_pulse->model_mon_cycle[model_mon.mon_index & 0xffff] = cycle;
    }
    const bool rtl_valid = top->mon_valid_o;
    if (rtl_valid != model_mon_valid) {
      error(std::string("mon_valid_o ") + (rtl_valid ? "high" : "low") + ", the model chain's " +
            (model_mon_valid ? "high" : "low"));
      return;
    }
    if (!rtl_valid) return;
    ++mon_checked;
    const Cplx mon_u{sext(top->mon_u_i_o, kDataW), sext(top->mon_u_q_o, kDataW)};
    const Cplx mon_v{sext(top->mon_v_i_o, kDataW), sext(top->mon_v_q_o, kDataW)};
    if (mon_u != model_mon.mon_u || mon_v != model_mon.mon_v ||
        static_cast<int>(top->mon_index_o) != model_mon.mon_index ||
        static_cast<int>(top->mon_phase_o) != model_mon.mon_phase ||
        (top->mon_first_o != 0) != model_mon.mon_first || (top->mon_last_o != 0) != model_mon.mon_last) {
      error("monitor sample " + std::to_string(top->mon_index_o) + " u " + cstr(mon_u) + " v " + cstr(mon_v) +
            ", the model's " + std::to_string(model_mon.mon_index) + " u " + cstr(model_mon.mon_u) + " v " +
            cstr(model_mon.mon_v));
    }
    if (running != nullptr) running->rtl_mon_cycle[top->mon_index_o] = cycle;
  }

  void vsum_cycle() {
    while (!vsum_q.empty() && vsum_q.front().cycle < cycle) {
      error("a kudu_vsum model sample was never due");
      vsum_q.pop_front();
    }
    const bool due = !vsum_q.empty() && vsum_q.front().cycle == cycle;
    const bool rtl_valid = top->vsum_if_valid_o;
    if (rtl_valid != (top->vsum_mon_valid_o != 0)) error("kudu_vsum if_valid_o and mon_valid_o differ");
    if (rtl_valid != due) {
      error(std::string("kudu_vsum if_valid_o ") + (rtl_valid ? "high" : "low") + ", its model's " +
            (due ? "high" : "low"));
      return;
    }
    if (!due) return;
    const VsumDue want = vsum_q.front();
    vsum_q.pop_front();
    const int latency = static_cast<int>(cycle - last_strobe);
    strobe_to_if_min = std::min(strobe_to_if_min, latency);
    strobe_to_if_max = std::max(strobe_to_if_max, latency);
    ++vsum_checked;
    const kudu_vsum::Sample& sample = want.sample;
    const int64_t got_if = sext(top->adc_data_o, kDataW);
    const int64_t got_si = sext(top->vsum_sum_i_o, kDataW);
    const int64_t got_sq = sext(top->vsum_sum_q_o, kDataW);
    bool ok = got_if == sample.if_out && got_si == sample.sum_i && got_sq == sample.sum_q &&
              static_cast<int>(top->vsum_mon_phase_o) == sample.phase && (top->vsum_mon_sat_o != 0) == sample.sat &&
              (top->vsum_sat_o != 0) == want.sat && static_cast<int>(top->vsum_sat_count_o) == want.sat_count;
    for (int c = 0; c < kNumCh; ++c) {
      ok = ok && kudu_bench::probe_lane(top->vsum_ch_i_o.data(), c) == sample.ch_i[c] &&
           kudu_bench::probe_lane(top->vsum_ch_q_o.data(), c) == sample.ch_q[c];
    }
    if (!ok) {
      error("tick " + std::to_string(want.tick) + ": kudu_vsum if_o " + std::to_string(got_if) + " sum (" +
            std::to_string(got_si) + ", " + std::to_string(got_sq) + "), its model " + std::to_string(sample.if_out) +
            " (" + std::to_string(sample.sum_i) + ", " + std::to_string(sample.sum_q) + ")");
    }
    uint32_t words[kudu_vsum::kCfgWords];
    for (int word = 0; word < kudu_vsum::kCfgWords; ++word) words[word] = top->vsum_active_o[word];
    if (kudu_vsum::unpack_cfg(words) != want.active) {
      error("tick " + std::to_string(want.tick) + ": kudu_vsum active set differs from its model's");
    }
  }

  // kudu_predistort against its cycle model, every cycle; the model's input is the model
  // chain's DAC pins.
  void pd_cycle() {
    const kudu_pd::CycleOut& want = pd_model.out();
    ++pd_cycles;
    const bool rtl_valid = top->pd_out_valid_o;
    const kudu_pd::Pair got{sext(top->pd_out_i_o, kDataW), sext(top->pd_out_q_o, kDataW)};
    const bool same = rtl_valid == want.out_valid && got == want.out && (top->pd_sat_o != 0) == want.sat &&
                      (top->pd_sat_sticky_o != 0) == want.sat_sticky && top->pd_sat_count_o == want.sat_count &&
                      static_cast<int>(top->pd_active_bank_o) == want.active_bank &&
                      (top->pd_swap_pending_o != 0) == want.swap_pending &&
                      (top->pd_table_valid_o != 0) == want.table_valid;
    if (!same) {
      char text[240];
      std::snprintf(text, sizeof text,
                    "kudu_predistort valid %d out (%lld, %lld) sat %d/%d/%u bank %d pend %d tv %d; model valid %d "
                    "out (%lld, %lld) sat %d/%d/%u bank %d pend %d tv %d",
                    rtl_valid, static_cast<long long>(got.re), static_cast<long long>(got.im), top->pd_sat_o,
                    top->pd_sat_sticky_o, top->pd_sat_count_o, top->pd_active_bank_o, top->pd_swap_pending_o,
                    top->pd_table_valid_o, want.out_valid, static_cast<long long>(want.out.re),
                    static_cast<long long>(want.out.im), want.sat, want.sat_sticky, want.sat_count, want.active_bank,
                    want.swap_pending, want.table_valid);
      error(text);
    }
    if (rtl_valid) {
      ++pd_checked;
      const int latency = static_cast<int>(cycle - last_rtl_update);
      pd_lat_min = std::min(pd_lat_min, latency);
      pd_lat_max = std::max(pd_lat_max, latency);
      if (!want.defined) error("kudu_predistort model: a delivered sample used an unwritten table entry");
    }
    kudu_pd::CycleIn in;
    in.boundary = boundary_now();
    in.cfg_bypass = pd_bypass;
    in.wr_valid = pd_wr_valid_;
    in.wr_addr = pd_in_.addr;
    in.wr_data = kudu_pd::Pair{sext(pd_in_.data & ((1u << kDataW) - 1), kDataW),
                               sext((pd_in_.data >> kDataW) & ((1u << kDataW) - 1), kDataW)};
    in.commit = pd_in_.commit;
    in.in_valid = model_update;
    in.in = kudu_pd::Pair{model_dac.re, model_dac.im};
    pd_model.step(in);
  }

  // kudu_interlock against its cycle model; the model's input is the kudu_llrf model's monitor
  // sample. Its trip predicts kudu_llrf's abort: interlock_i the next cycle, seen two cycles
  // later through the synchronizer, the DAC zero three after that (kudu_llrf specification, 8.1).
  void il_cycle() {
    const kudu_il::Outputs want = il_model.outputs();
    ++il_cycles;
    const bool same = (top->il_trip_o != 0) == want.trip && static_cast<int>(top->il_trip_cause_o) == want.cause &&
                      top->il_trip_index_o == want.index && top->il_trip_count_o == want.count &&
                      (top->il_gone_o != 0) == want.gone && (top->interlock_o != 0) == want.trip;
    if (!same) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "kudu_interlock trip %u cause %u index %u count %u gone %u; model trip %d cause %d index %u "
                    "count %u gone %d",
                    top->il_trip_o, top->il_trip_cause_o, top->il_trip_index_o, top->il_trip_count_o, top->il_gone_o,
                    want.trip, want.cause, want.index, want.count, want.gone);
      error(text);
    }
    if (cycle >= reset_release + 2) {
      uint32_t words[kudu_il::kCfgWords];
      for (int word = 0; word < kudu_il::kCfgWords; ++word) words[word] = top->il_cfg_active_o[word];
      if (kudu_il::unpack_cfg(words) != want.active) error("kudu_interlock active set differs from its model's");
    }
    kudu_il::Inputs in;
    in.cfg = il_shadow;
    in.clear = il_clear;
    in.boundary = boundary_now();
    if (model_mon_valid) {
      in.mon_valid = true;
      in.u_i = static_cast<int32_t>(model_mon.mon_u.re);
      in.u_q = static_cast<int32_t>(model_mon.mon_u.im);
      in.v_i = static_cast<int32_t>(model_mon.mon_v.re);
      in.v_q = static_cast<int32_t>(model_mon.mon_v.im);
      in.index = static_cast<uint32_t>(model_mon.mon_index);
      in.phase = model_mon.mon_phase;
      in.first = model_mon.mon_first;
      ++il_samples;
    }
    il_model.step(in);
    const kudu_il::Outputs after = il_model.outputs();
    if (after.trip && !prev_model_trip && model_pulse != nullptr) {
      PulsePlan& plan = *model_pulse;
      if (!plan.first_seen) {
        error(plan.name + ": the interlock model tripped before the pulse's first sample");
      } else if (!plan.predicted_abort) {
        const kudu_bench::InterlockAbort abort = kudu_bench::predict_interlock_abort(
            cycle, plan.first_tick_cycle, kDiv, kAdcDelay, static_cast<int>(plan.desc.n_all()));
        plan.predicted_abort = true;
        plan.abort_flags = kFlagAborted | kFlagInterlock;
        plan.model_trip_cycle = cycle;
        plan.predicted_pin_cycle = abort.pin_cycle;
        plan.predicted_zero_cycle = abort.zero_cycle;
        plan.predicted_index = abort.index;
        plan.model_cause = after.cause;
        plan.model_trip_index = after.index;
        plan.model_offending_c0 = plan.model_mon_cycle[after.index & 0xffff];
        llrf_model.abort_from(plan.predicted_index);
        model_zero_at = plan.predicted_zero_cycle;
      }
    }
    if (clear_armed && after.trip && !prev_model_trip && clear_trip_cycle == 0) clear_trip_cycle = cycle;
    if (clear_armed && clear_trip_cycle != 0 && prev_model_trip && !after.trip && clear_release_cycle == 0) {
      clear_release_cycle = cycle;
      clear_plan->model_release_cycle = cycle;
    }
    prev_model_trip = after.trip;

    // The RTL trip and the cycles from its offending monitor sample to zero at the DAC pins.
    const bool rtl_trip = top->il_trip_o;
    if (running != nullptr) {
      PulsePlan& plan = *running;
      if (rtl_trip && !prev_rtl_trip && !plan.rtl_trip_seen) {
        plan.rtl_trip_seen = true;
        plan.rtl_trip_cycle = cycle;
        plan.rtl_offending_c0 = plan.rtl_mon_cycle[top->il_trip_index_o];
      }
      const bool cut = plan.rtl_trip_seen || plan.bus_event_seen;
      if (cut && !plan.rtl_zero_seen && top->dac_i_o == 0 && top->dac_q_o == 0) {
        plan.rtl_zero_seen = true;
        plan.rtl_zero_cycle = cycle;
      }
    }
    prev_rtl_trip = rtl_trip;
  }

  // kudu_lsq against its cycle model. The RTL takes busy_o as busy_i, the model the busy that the
  // specification's timing predicts (busy_cycle): the fall closes a pulse that kudu_llrf aborted
  // with the range open, in the cycle after done.
  void lsq_cycle() {
    kudu_lsq::CycleIn in;
    in.shadow = lsq_shadow;
    in.boundary = boundary_now();
    in.busy = spec_busy;
    if (model_mon_valid) {
      in.mon.valid = true;
      in.mon.u_re = model_mon.mon_u.re;
      in.mon.u_im = model_mon.mon_u.im;
      in.mon.v_re = model_mon.mon_v.re;
      in.mon.v_im = model_mon.mon_v.im;
      in.mon.index = model_mon.mon_index;
      in.mon.phase = model_mon.mon_phase;
      in.mon.first = model_mon.mon_first;
      in.mon.last = model_mon.mon_last;
    }
    const kudu_lsq::CycleOut want = lsq_model.cycle(in);
    ++lsq_cycles;
    if (want.done) {
      kudu_lsq::pack_record(want.record, lsq_model_words);
      if (lsq_owner == nullptr) {
        error("kudu_lsq model closed a pulse that belongs to none");
      } else {
        lsq_owner->have_lsq_record = true;
        lsq_owner->lsq_record = want.record;
      }
    }
    if ((top->lsq_done_o != 0) != want.done) {
      error(std::string("kudu_lsq done_o ") + (top->lsq_done_o ? "1" : "0") + ", its model " + (want.done ? "1" : "0"));
    }
    if (top->lsq_done_o) ++lsq_records;
    bool same = true;
    for (int word = 0; word < kudu_lsq::kRecordWords; ++word) same = same && top->lsq_record_o[word] == lsq_model_words[word];
    if (!same) error("kudu_lsq record_o differs from its model's");
    if (kudu_lsq::unpack_cfg(top->lsq_active_o) != want.active) error("kudu_lsq active set differs from its model's");
  }

  // kudu_detune_est against its model: every estimate at c0 + 96, every record at c0 + 600.
  void de_cycle() {
    if (cycle >= reset_release + 2) {
      uint32_t words[de::kCfgWords];
      for (int word = 0; word < de::kCfgWords; ++word) words[word] = top->de_cfg_active_o[word];
      if (de::unpack_cfg(words) != de_model.active()) error("kudu_detune_est active set differs from its model's");
    }
    if (model_mon_valid) {
      de::MonIn mon;
      mon.v_re = model_mon.mon_v.re;
      mon.v_im = model_mon.mon_v.im;
      mon.index = static_cast<uint32_t>(model_mon.mon_index);
      mon.phase = model_mon.mon_phase;
      mon.first = model_mon.mon_first;
      mon.last = model_mon.mon_last;
      const de::SampleResult res = de_model.sample(static_cast<long>(cycle), mon);
      if (res.accepted) {
        est_q.push_back({cycle + de::kEstLatency, res.est});
        if (model_pulse != nullptr && res.est.phase == 3) model_pulse->decay_est.push_back(res.est);
      }
      if (res.solved) {
        rec_q.push_back({static_cast<uint64_t>(res.rec_cycle), res.rec});
        if (model_pulse != nullptr) {
          model_pulse->have_de_record = true;
          model_pulse->de_record = res.rec;
        }
      }
      if (res.lost) error("the kudu_detune_est model lost a pulse's solve");
    }
    if (boundary_now()) de_model.boundary(de_shadow);

    while (!est_q.empty() && est_q.front().cycle < cycle) {
      error("a kudu_detune_est model estimate was never due");
      est_q.pop_front();
    }
    const bool est_due = !est_q.empty() && est_q.front().cycle == cycle;
    if ((top->est_valid_o != 0) != est_due) {
      error(std::string("kudu_detune_est est_valid_o ") + (top->est_valid_o ? "high" : "low") + ", its model's " +
            (est_due ? "high" : "low"));
    } else if (est_due) {
      const de::Est est = est_q.front().est;
      est_q.pop_front();
      ++de_checked;
      const int64_t dw = sext(top->est_dw_o, de::kAngW);
      const bool same = top->est_index_o == est.index && top->est_phase_o == static_cast<unsigned>(est.phase) &&
                        top->est_j_o == est.j && dw == est.dw && top->est_ln_o == est.ln &&
                        top->est_mag_sq_o == est.mag_sq && (top->est_masked_o != 0) == est.masked &&
                        (top->est_sat_o != 0) == est.sat && (top->est_fit_o != 0) == est.fit;
      if (!same) {
        char text[240];
        std::snprintf(text, sizeof text,
                      "kudu_detune_est sample %u: dw %lld ln %u mag %llu j %u m/s/f %d%d%d; model dw %lld ln %llu mag "
                      "%llu j %u m/s/f %d%d%d",
                      est.index, static_cast<long long>(dw), static_cast<unsigned>(top->est_ln_o),
                      static_cast<unsigned long long>(top->est_mag_sq_o), static_cast<unsigned>(top->est_j_o),
                      top->est_masked_o, top->est_sat_o, top->est_fit_o, static_cast<long long>(est.dw),
                      static_cast<unsigned long long>(est.ln), static_cast<unsigned long long>(est.mag_sq), est.j,
                      est.masked, est.sat, est.fit);
        error(text);
      }
    }
    while (!rec_q.empty() && rec_q.front().cycle < cycle) {
      error("a kudu_detune_est model record was never due");
      rec_q.pop_front();
    }
    const bool rec_due = !rec_q.empty() && rec_q.front().cycle == cycle;
    if (rec_due) {
      de::pack_record(rec_q.front().rec, de_model_words);
      rec_q.pop_front();
    }
    if ((top->de_done_o != 0) != rec_due) {
      error(std::string("kudu_detune_est done_o ") + (top->de_done_o ? "high" : "low") + ", its model's " +
            (rec_due ? "high" : "low"));
    }
    if (top->de_done_o) ++de_records;
    bool same = true;
    for (int word = 0; word < de::kResWords; ++word) same = same && top->de_result_o[word] == de_model_words[word];
    if (!same) error("kudu_detune_est result_o differs from its model's");
  }

  // Pulse begin and end from busy_o; at the end the status record, in status_o and in memory,
  // and the capture buffers against the model chain.
  void pulse_cycle() {
    const bool busy = top->busy_o;
    if (running != nullptr) {
      if (!running->started) {
        if (busy) {
          running->started = true;
          if (cycle != running->boundary_cycle) error(running->name + ": busy_o rose off the trigger's timing");
        } else if (cycle > running->boundary_cycle + 2) {
          error(running->name + ": trigger not taken");
          throw std::runtime_error("trigger not taken");
        }
      } else if (!busy && busy_prev) {
        end_pulse(*running);
        running = nullptr;
      }
    }
  }

  void end_pulse(PulsePlan& plan) {
    plan.ended = true;
    ++status_checked;
    StatusRec want;
    want.tag = plan.desc.tag;
    want.pulse_count = static_cast<uint32_t>(plan.pulse_count);
    uint32_t flags = 0;
    if (plan.predicted_abort) {
      flags |= plan.abort_flags;
      want.abort_index = static_cast<uint16_t>(plan.predicted_index);
    } else {
      flags |= kFlagDone;
    }
    flags |= plan.bus_err_flags;
    if (plan.ignored_trigs > 0) flags |= kFlagTrigIgnored;
    if (llrf_model.sat_count() > 0) flags |= kFlagSaturated;
    if (llrf_model.emu_state_sat()) flags |= kFlagEmuStateSat;
    if (llrf_model.emu_out_sat()) flags |= kFlagEmuOutSat;
    want.flags = flags;
    want.sat_count = static_cast<uint16_t>(llrf_model.sat_count());
    want.ignored_trigs = static_cast<uint16_t>(plan.ignored_trigs);
    want.emu_sat_count = static_cast<uint16_t>(llrf_model.emu_sat_count());
    want.peak_drive_sq = llrf_model.peak_drive_sq();
    want.peak_field_sq = llrf_model.peak_field_sq();
    StatusRec got;
    got.tag = top->status_tag_o;
    got.pulse_count = top->status_pulse_count_o;
    got.flags = top->status_flags_o;
    got.abort_index = static_cast<uint16_t>(top->status_abort_index_o);
    got.sat_count = static_cast<uint16_t>(top->status_sat_count_o);
    got.ignored_trigs = static_cast<uint16_t>(top->status_ignored_trigs_o);
    got.emu_sat_count = static_cast<uint16_t>(top->status_emu_sat_count_o);
    got.reserved = top->status_reserved_o;
    got.peak_drive_sq = top->status_peak_drive_sq_o;
    got.peak_field_sq = top->status_peak_field_sq_o;
    plan.rtl_flags = got.flags;
    plan.rtl_abort_index = got.abort_index;
    if (got != want) {
      error(plan.name + ": status_o " + kudu_tb::status_text(got) + ", the model chain's " + kudu_tb::status_text(want));
    }
    if (!top->status_written_o || top->status_wr_err_o) error(plan.name + ": status record not written");
    const StatusRec in_mem = host.read_status(plan.status_base);
    if (in_mem != want) {
      error(plan.name + ": status record in memory " + kudu_tb::status_text(in_mem) + ", the model chain's " +
            kudu_tb::status_text(want));
    }
    const bool expect_abort = plan.expect != Expect::Done;
    if (expect_abort != plan.predicted_abort) {
      error(plan.name + (expect_abort ? ": the model chain predicted no abort" : ": an unexpected abort"));
    }
    // Capture buffers: every captured sample of a normal pulse; after an abort, a word either
    // holds the model's value or was never written, and nothing from the abort index on. A burst
    // answered SLVERR left its words as they were (the memory model drops its data).
    const uint32_t n_all = plan.desc.n_all();
    auto dropped = [&](uint64_t addr) {
      for (const auto& burst : plan.err_bursts) {
        if (addr >= burst.first && addr < burst.second) return true;
      }
      return false;
    };
    for (uint32_t k = 0; k < n_all + 8; ++k) {
      const uint64_t u_addr = plan.desc.ucap_base + 8ull * k;
      const uint64_t v_addr = plan.desc.vcap_base + 8ull * k;
      const uint64_t u_word = host.read_word(u_addr);
      const uint64_t v_word = host.read_word(v_addr);
      const bool have = k < n_all && plan.cap_have[k];
      const bool canary = u_word == Host::kCanary && v_word == Host::kCanary;
      if (!have) {
        if (!canary) error(plan.name + ": capture word " + std::to_string(k) + " written for no captured sample");
        continue;
      }
      ++capture_words;
      const bool u_ok = dropped(u_addr) ? u_word == Host::kCanary : u_word == kudu::pack_cplx(plan.cap_u[k]);
      const bool v_ok = dropped(v_addr) ? v_word == Host::kCanary : v_word == kudu::pack_cplx(plan.cap_v[k]);
      const bool match = u_ok && v_ok;
      if (!match && !(plan.predicted_abort && canary)) {
        error(plan.name + ": capture word " + std::to_string(k) + " differs from the model's");
      }
    }
  }
};

// ---------------------------------------------------------------------------
// Judging the identification blocks against the programmed cavity
// ---------------------------------------------------------------------------
// kudu_lsq over a window of clean decay rows (its specification, 7: omega_half*T within 1e-3,
// the detuning of every row within 3 Hz, for 1,500 decay rows from near full scale), with the
// exact pole: omega_half*T = -ln |E|, detuning = arg E. The default decay range starts with two
// rows whose v' still carries the last flattop drive through the detectors, and a fill window
// has the drive and the feedback in it; their results are reported, not judged.
void judge_lsq(Bench& bench, const PulsePlan& plan) {
  if (!plan.have_lsq_record) {
    bench.error(plan.name + ": no kudu_lsq record");
    return;
  }
  const kudu_lsq::Record& rec = plan.lsq_record;
  if (rec.aborted || rec.row_limit || rec.seq_err || rec.overrun || rec.base_clip) {
    bench.error(plan.name + ": kudu_lsq record has a flag set");
  }
  const double w_half = e_val(kWHalfT);
  const double detune = e_val(plan.cavity_dw);
  const bool window = plan.lsq.range_sel == kudu_lsq::kRangeWindow;
  const bool clean_decay = window && plan.lsq.win_start >= plan.desc.n_tab() + 3;
  const bool decay_range = plan.lsq.range_sel == kudu_lsq::kRangeDecay;
  const LsqFit fit = lsq_fit(rec, !(clean_decay || decay_range), detune);
  if (!fit.ok) {
    bench.error(plan.name + ": the normal equations of kudu_lsq's record do not solve");
    return;
  }
  const double wh_rel = (fit.w_half_t - w_half) / w_half;
  const double dw_hz = fit.dw_worst_err / (kTwoPi * kT);
  if (clean_decay) {
    if (std::fabs(wh_rel) > 1e-3) bench.error(plan.name + ": kudu_lsq omega_half*T beyond 1e-3 relative");
    if (dw_hz > 3.0) bench.error(plan.name + ": kudu_lsq detuning beyond 3 Hz in a row");
    std::printf("MEASURED lsq_%s_rows=%d (decay window from k %d) lsq_%s_w_half_t_rel_err=%.3e (bound 1e-3) "
                "lsq_%s_detune_worst_hz=%.3f (bound 3, row k = %d)\n",
                plan.name.c_str(), rec.rows, rec.first_index, plan.name.c_str(), wh_rel, plan.name.c_str(), dw_hz,
                fit.worst_row);
  } else if (decay_range) {
    std::printf("MEASURED lsq_%s_rows=%d (default decay range from k %d; reported, not judged) "
                "lsq_%s_w_half_t_rel_err=%.3e lsq_%s_detune_worst_hz=%.3f (row k = %d)\n",
                plan.name.c_str(), rec.rows, rec.first_index, plan.name.c_str(), wh_rel, plan.name.c_str(), dw_hz,
                fit.worst_row);
  } else {
    // F is the cavity's coupling times the predistorter and klystron's linear gain.
    const cplx f_eff = kCavityF * plan.chain_gain;
    std::printf("MEASURED lsq_%s_rows=%d (fill window from k %d, under feedback; reported, not judged) "
                "lsq_%s_w_half_t_rel_err=%.3e lsq_%s_detune_worst_hz=%.2f lsq_%s_f_rel_err=%.3e\n",
                plan.name.c_str(), rec.rows, rec.first_index, plan.name.c_str(), wh_rel, plan.name.c_str(), dw_hz,
                plan.name.c_str(), std::abs(fit.f - f_eff) / std::abs(f_eff));
  }
}

// kudu_detune_est's per-sample bound (its specification, 11.2), with the probe chain's
// figures of chain_figures(): B_q for e_lsb instead of 1/sqrt 2, B_mix times mix_factor.
double de_sample_bound(const PulsePlan& plan, double y_k, double y_kl) {
  const double w_half = e_val(kWHalfT);
  const double detune = e_val(plan.cavity_dw);
  const bool lag2 = plan.de_cfg.lag2;
  const double lag = lag2 ? 2.0 : 1.0;
  const double mix_factor = plan.chain.mix_factor(std::exp(cplx(-w_half, detune)));
  const double alternation = std::hypot(w_half, detune);
  const double mix = mix_factor * (lag2 ? 1.09 * std::fabs(detune) * alternation : 1.001 * alternation);
  const double quant = 1.01 * plan.chain.e_lsb * std::ldexp(1.0, -17) * (1.0 / y_k + 1.0 / y_kl) / lag;
  const double comp = std::ldexp(1.0, -32) / (y_k * y_kl) / lag + std::ldexp(1.0, -32);
  return mix + quant + comp;
}

void judge_de(Bench& bench, const PulsePlan& plan) {
  const double w_half = e_val(kWHalfT);
  const double detune = e_val(plan.cavity_dw);
  double low_amp = 1.0, worst_ratio = 0.0, worst_amp = 0.0, worst_err = 0.0;
  uint32_t worst_j = 0;
  std::vector<double> js;
  long checked = 0;
  for (const de::Est& est : plan.decay_est) {
    if (est.fit) js.push_back(static_cast<double>(est.j));
    if (est.masked || est.j < plan.de_cfg.fit_skip) continue;
    const double y_k = std::sqrt(static_cast<double>(est.mag_sq)) / kFullScale;
    const double y_kl = std::sqrt(static_cast<double>(est.pred_mag_sq)) / kFullScale;
    low_amp = std::min(low_amp, std::min(y_k, y_kl));
    const double err = std::fabs(e_val(est.dw) - detune);
    const double bound = de_sample_bound(plan, y_k, y_kl);
    if (err / bound > worst_ratio) {
      worst_ratio = err / bound;
      worst_j = est.j;
      worst_amp = y_k;
      worst_err = err;
    }
    ++checked;
    if (err > bound) {
      char text[160];
      std::snprintf(text, sizeof text, "%s: kudu_detune_est sample %u (j %u) error %.3e rad over its bound %.3e",
                    plan.name.c_str(), est.index, est.j, err, bound);
      bench.error(text);
    }
  }
  if (checked < 1000) bench.error(plan.name + ": fewer than 1,000 decay samples above the mask");
  if (!plan.have_de_record || !plan.de_record.fit_ok) {
    bench.error(plan.name + ": no fitted kudu_detune_est record");
    return;
  }
  const de::Record& rec = plan.de_record;
  const double wh_rel = (e_val(rec.w_half_t) - w_half) / w_half;
  if (std::fabs(wh_rel) > 1e-3) bench.error(plan.name + ": kudu_detune_est omega_half*T beyond 0.1 %");
  // Start and slope (section 11.3): Lambda0 B and Lambda1 B at the lowest fitted amplitude.
  const double count = static_cast<double>(js.size());
  double s_j = 0, s_jj = 0;
  for (double j : js) {
    s_j += j;
    s_jj += j * j;
  }
  const double det = count * s_jj - s_j * s_j;
  double lam0 = 0, lam1 = 0;
  for (double j : js) {
    lam0 += std::fabs(s_jj - s_j * j) / det;
    lam1 += std::fabs(count * j - s_j) / det;
  }
  const double b_low = de_sample_bound(plan, low_amp, low_amp);
  const double start_err = std::fabs(e_val(rec.dw_start) - detune);
  const double slope_err = std::fabs(std::ldexp(static_cast<double>(rec.dw_slope), -46));  // the cavity's is 0
  const double start_ratio = start_err / (lam0 * b_low + std::ldexp(0.5, -34));
  const double slope_ratio = slope_err / (lam1 * b_low + std::ldexp(0.5, -46));
  if (start_ratio > 1.0) bench.error(plan.name + ": kudu_detune_est start detuning beyond Lambda0 B");
  if (slope_ratio > 1.0) bench.error(plan.name + ": kudu_detune_est detuning slope beyond Lambda1 B");
  std::printf("MEASURED detune_est_%s_w_half_t_rel_err=%.3e (bound 1e-3; L = %d, %u fitted) "
              "detune_est_%s_dw_err_over_bound=%.3f (worst of %ld samples: j %u at %.3f of full scale, %.2e rad; "
              "section 11.2 with e_v %.2f LSB) "
              "detune_est_%s_start_over_bound=%.3f detune_est_%s_slope_over_bound=%.3f (section 11.3)\n",
              plan.name.c_str(), wh_rel, plan.de_cfg.lag2 ? 2 : 1, rec.n_fit, plan.name.c_str(), worst_ratio, checked,
              worst_j, worst_amp, worst_err, plan.chain.e_lsb, plan.name.c_str(), start_ratio, plan.name.c_str(), slope_ratio);
}

// kudu_lsq on a pulse that kudu_llrf aborted with the range open (its specification, 5.4): closed
// at the fall of busy_i, aborted, with the rows received so far: in window mode the samples from
// win_start to the one before the abort index, each the row of its own index.
void check_lsq_cut(Bench& bench, const PulsePlan& plan) {
  if (!plan.have_lsq_record) {
    bench.error(plan.name + ": no kudu_lsq record");
    return;
  }
  const kudu_lsq::Record& rec = plan.lsq_record;
  if (!rec.aborted) bench.error(plan.name + ": kudu_lsq's record of the aborted pulse is not marked aborted");
  if (rec.row_limit || rec.seq_err || rec.overrun || rec.base_clip) {
    bench.error(plan.name + ": kudu_lsq record has a flag other than aborted set");
  }
  int want_rows = -1;
  if (plan.lsq.range_sel == kudu_lsq::kRangeWindow && plan.predicted_index > static_cast<int>(plan.lsq.win_start)) {
    want_rows = plan.predicted_index - static_cast<int>(plan.lsq.win_start);
    if (static_cast<uint32_t>(want_rows) > plan.lsq.win_len) bench.error(plan.name + ": the window closes before the abort");
  }
  if (want_rows < 0) bench.error(plan.name + ": kudu_lsq's window does not straddle the abort");
  if (rec.rows != want_rows) {
    bench.error(plan.name + ": kudu_lsq closed with " + std::to_string(rec.rows) + " rows, the abort index gives " +
                std::to_string(want_rows));
  }
  std::printf("MEASURED lsq_%s_rows=%d (window from k %u, aborted at k %d: closed at busy_o's fall, aborted)\n",
              plan.name.c_str(), rec.rows, plan.lsq.win_start, plan.predicted_index);
}

// The read stall's figure: how long before its sample's tick each table entry past the prime
// landed (the last of its three streams), the least over the pulse.
struct StallFigure {
  int64_t slack = -1;
  int entry = -1;
};
StallFigure stall_figure(Bench& bench, const PulsePlan& plan) {
  StallFigure figure;
  const uint32_t n_tab = plan.desc.n_tab();
  for (uint32_t entry = kPrimeEntries; entry < n_tab; ++entry) {
    uint64_t landed = 0;
    for (const std::vector<uint64_t>& land : plan.land) {
      if (entry >= land.size() || land[entry] == 0) {
        bench.error(plan.name + ": table entry " + std::to_string(entry) + " never landed");
        return figure;
      }
      landed = std::max(landed, land[entry]);
    }
    const int64_t tick = static_cast<int64_t>(plan.first_tick_cycle + static_cast<uint64_t>(entry) * kDiv);
    const int64_t slack = tick - static_cast<int64_t>(landed);
    if (figure.entry < 0 || slack < figure.slack) {
      figure.slack = slack;
      figure.entry = static_cast<int>(entry);
    }
  }
  return figure;
}

// ---------------------------------------------------------------------------
// Scenarios
// ---------------------------------------------------------------------------
constexpr uint32_t kFill = 400, kFlat = 100, kDecay = 2000;
// The first clean decay sample: v_k on the monitor draws on the cavity outputs k, k-1 and
// k-2 (kudu_vsum's detectors, then kudu_llrf's: one sample more than a single detector,
// kudu_detune_est specification 11.1), so v_k = E v_(k-1) holds from decay sample j = 3 on
// and v_k = E^2 v_(k-2) from j = 4. kudu_detune_est fits from j = L + 2; kudu_lsq's clean
// rows start at j = 3.
constexpr uint32_t kCleanRow = kFill + kFlat + 3;

// Probes: gains 0.55 to 1.0 (a probe stays below full scale at the flattop field), any phase,
// offsets up to 1 % of full scale.
void draw_probes(Bench& bench) {
  std::uniform_real_distribution<double> gain(0.55, 1.0);
  std::uniform_real_distribution<double> angle(-3.1, 3.1);
  std::uniform_real_distribution<double> offset(-0.01, 0.01);
  for (int c = 0; c < kNumCh; ++c) {
    const cplx probe_gain = std::polar(gain(bench.rng), angle(bench.rng));
    bench.probes[c].gain_re = clamp_bits(std::ldexp(probe_gain.real(), kProbeFrac), 20);
    bench.probes[c].gain_im = clamp_bits(std::ldexp(probe_gain.imag(), kProbeFrac), 20);
    bench.probes[c].off_re = q_data(offset(bench.rng));
    bench.probes[c].off_im = q_data(offset(bench.rng));
  }
}

kudu_il::Cfg nominal_interlock() {
  kudu_il::Cfg nominal;
  nominal.field_en = true;
  nominal.field_lim_sq = limit_sq(0.97);
  nominal.field_count = 3;
  nominal.drive_en = true;
  nominal.drive_lim_sq = limit_sq(0.9);
  nominal.drive_count = 2;
  nominal.decay_en = true;
  nominal.decay_ratio = 256901;  // 0.98; the free decay is exp(-2 omega_half T) = 0.9973 per sample
  nominal.decay_count = 4;
  nominal.fall_en = true;
  nominal.fall_ratio = 131072;   // 0.5
  nominal.fall_drive_sq = limit_sq(0.05);
  nominal.fall_count = 4;
  nominal.ratio_min_sq = 4000ull * 4000ull;  // ratio checks above 4,000 LSB (the chain's noise)
  nominal.clear_quiet = 2 * kDiv;
  return nominal;
}

PulsePlan* add_plan(std::deque<PulsePlan>& plans, const std::string& name, double detune_hz, double chain_gain,
                    const kudu_vsum::Set& set) {
  plans.emplace_back();
  PulsePlan& plan = plans.back();
  plan.name = name;
  plan.cavity_dw = e_fmt(kTwoPi * detune_hz * kT);
  plan.chain_gain = chain_gain;
  plan.vsum_set = set;
  return &plan;
}

// What a scenario must have produced by its end.
struct Tally {
  size_t pulses = 0;
  long boundaries = 0, irqs = 0, lsq_records = 0, de_records = 0, trip_count = 0;
};

// A reset in operation, three pulses from one descriptor address rewritten mid-pulse by the host,
// an ignored trigger, and a field-limit trip to end.
Tally run_chain(Bench& bench, std::deque<PulsePlan>& plans) {
  draw_probes(bench);
  const kudu_vsum::Set all = calibration(bench.probes, 0xFF);
  const kudu_vsum::Set seven = calibration(bench.probes, 0xFF & ~(1u << 5));
  const double gain_one = kSalehAlphaA;  // the klystron's small-signal gain
  const double gain_two = 1.9;
  const kudu_il::Cfg nominal = nominal_interlock();
  kudu_il::Cfg field_low = nominal;
  field_low.field_lim_sq = limit_sq(0.5);  // the deliberate trip: a field limit set low

  PulsePlan* cut = add_plan(plans, "p0_reset", 150.0, gain_one, all);
  cut->lsq = {true, kudu_lsq::kRangeDecay, 1, 11, 0, 0};
  cut->de_cfg = {uint64_t{1} << 26, 4, 0, true};
  cut->il = nominal;
  bench.make_pulse(*cut, std::polar(kTargetField, 0.4), kFill, kFlat, 40);
  PulsePlan* first = add_plan(plans, "p1", 150.0, gain_one, all);
  first->lsq = {true, kudu_lsq::kRangeWindow, 1, 11, kCleanRow, kLsqRows};
  first->de_cfg = {uint64_t{1} << 26, 4, 0, true};
  first->il = nominal;
  bench.make_pulse(*first, std::polar(kTargetField, 0.4), kFill, kFlat, kDecay);
  PulsePlan* second = add_plan(plans, "p2", -250.0, gain_two, seven);
  second->lsq = {true, kudu_lsq::kRangeDecay, 1, 11, 0, 0};
  second->de_cfg = {uint64_t{1} << 26, 3, 0, false};
  second->il = nominal;
  bench.make_pulse(*second, std::polar(kTargetField, -0.9), kFill, kFlat, kDecay);
  PulsePlan* third = add_plan(plans, "p3_trip", -250.0, gain_two, all);
  third->lsq = {true, kudu_lsq::kRangeWindow, 1, 8, 1, 180};  // closes before the trip
  third->de_cfg = {uint64_t{1} << 26, 4, 0, true};
  third->il = field_low;
  third->expect = Expect::FieldTrip;
  bench.make_pulse(*third, std::polar(kTargetField, 1.2), kFill, kFlat, 300);

  // A pulse from its own descriptor, cut by rst_ni in its fill; then one descriptor address
  // for the rest: the first version placed, the later ones rewritten by the host with the tag
  // protocol while the pulse before runs.
  cut->addr = bench.place_descriptor(cut->desc);
  const uint64_t desc_addr = bench.place_descriptor(first->desc);
  first->addr = second->addr = third->addr = desc_addr;
  bench.vsum_shadow = first->vsum_set;
  bench.lsq_shadow = first->lsq;
  bench.de_shadow = first->de_cfg;
  bench.il_shadow = first->il;
  bench.reset();

  // The predistorter's table goes in before a pulse and swaps in at its boundary; after the
  // reset the block passes the drive through until a table swaps in again.
  bench.write_pd_table(inverse_table(gain_one));
  bench.run(kPdDepth + 8);
  bench.trigger(*cut);
  bench.run_to_index(30);
  bench.run(kDiv / 3);
  bench.reset_in_operation(*cut);
  bench.write_pd_table(inverse_table(gain_one));
  bench.run(kPdDepth + 8);

  bench.trigger(*first);
  bool rewritten = false;
  bench.wait_end(*first, [&] {
    if (!rewritten && bench.strobe_index >= static_cast<int>(kFill + 30)) {
      rewritten = true;
      bench.host.start_rewrite(desc_addr, second->desc, 16, bench.cycle);
      bench.vsum_shadow = second->vsum_set;  // channel 5 off from the next pulse on
      bench.lsq_shadow = second->lsq;
      bench.de_shadow = second->de_cfg;
      bench.il_shadow = second->il;
      bench.write_pd_table(inverse_table(gain_two));  // into the shadow bank, swapped at the next boundary
    }
  });

  bench.trigger(*second);
  bool ignored = false;
  rewritten = false;
  bench.wait_end(*second, [&] {
    if (!ignored && bench.strobe_index >= static_cast<int>(kFill + 20)) {
      ignored = true;
      bench.ignored_trigger(*second);
    }
    if (!rewritten && bench.strobe_index >= static_cast<int>(kFill + 50)) {
      rewritten = true;
      bench.host.start_rewrite(desc_addr, third->desc, 16, bench.cycle);
      bench.vsum_shadow = third->vsum_set;
      bench.lsq_shadow = third->lsq;
      bench.de_shadow = third->de_cfg;
      bench.il_shadow = third->il;
    }
  });

  bench.trigger(*third);
  bench.wait_end(*third);

  Tally tally;
  tally.pulses = 4;
  tally.boundaries = 4;
  tally.irqs = 3;
  tally.lsq_records = 3;
  tally.de_records = 2;
  tally.trip_count = 1;
  return tally;
}

// Between two pulses: the next pulse's companion settings into the shadows (each block swaps
// them in at the boundary).
void set_shadows(Bench& bench, const PulsePlan& plan) {
  bench.vsum_shadow = plan.vsum_set;
  bench.lsq_shadow = plan.lsq;
  bench.de_shadow = plan.de_cfg;
  bench.il_shadow = plan.il;
}

// Each pulse from its own descriptor: a 16-sample read stall ridden out, an RRESP error on a
// table read, a BRESP error on a capture write, a field-limit trip released by the interlock's
// clear_i, a pulse that runs after the release, and a quench (the loaded Q collapses in decay)
// that trips the decay cause.
// An aborted pulse leaves the cavity filled: it rings down as long as a full decay (to about 7 %,
// as after a pulse that ran to the end) before the next trigger, so the next fill does not start
// into a driven-to-saturation error.
constexpr uint64_t kRingDownCycles = static_cast<uint64_t>(kDecay) * kDiv;

Tally run_faults(Bench& bench, std::deque<PulsePlan>& plans) {
  draw_probes(bench);
  const kudu_vsum::Set all = calibration(bench.probes, 0xFF);
  const double gain_one = kSalehAlphaA;
  const kudu_il::Cfg nominal = nominal_interlock();
  kudu_il::Cfg field_low = nominal;
  field_low.field_lim_sq = limit_sq(0.5);
  const uint32_t n_tab = kFill + kFlat;

  PulsePlan* stall = add_plan(plans, "f1_stall", 150.0, gain_one, all);
  stall->lsq = {true, kudu_lsq::kRangeWindow, 1, 11, kCleanRow, kLsqRows};
  stall->de_cfg = {uint64_t{1} << 26, 4, 0, true};
  stall->il = nominal;
  stall->stall_at = static_cast<int>(kFill + 40);
  stall->stall_cycles = 16ull * kDiv;  // 16 sample periods, from the cycle after a tick
  bench.make_pulse(*stall, std::polar(kTargetField, 0.4), kFill, kFlat, kDecay);

  PulsePlan* rd_err = add_plan(plans, "f2_rd_err", 150.0, gain_one, all);
  rd_err->lsq = {true, kudu_lsq::kRangeWindow, 1, 8, 1, 380};  // open at the abort
  rd_err->lsq_cut = true;
  rd_err->de_cfg = {uint64_t{1} << 26, 4, 0, true};
  rd_err->il = nominal;
  rd_err->expect = Expect::RdErr;
  bench.make_pulse(*rd_err, std::polar(kTargetField, -0.6), kFill, kFlat, 300);

  PulsePlan* wr_err = add_plan(plans, "f3_wr_err", -250.0, gain_one, all);
  wr_err->lsq = {true, kudu_lsq::kRangeWindow, 1, 8, 200, 300};  // open at the abort
  wr_err->lsq_cut = true;
  wr_err->de_cfg = {uint64_t{1} << 26, 3, 0, false};
  wr_err->il = nominal;
  wr_err->expect = Expect::WrErr;
  bench.make_pulse(*wr_err, std::polar(kTargetField, 1.0), kFill, kFlat, 300);

  PulsePlan* trip = add_plan(plans, "f4_trip", -250.0, gain_one, all);
  trip->lsq = {true, kudu_lsq::kRangeWindow, 1, 8, 1, 180};  // closes before the trip
  trip->de_cfg = {uint64_t{1} << 26, 4, 0, true};
  trip->il = field_low;
  trip->expect = Expect::FieldTrip;
  trip->clear_after_trip = true;
  bench.make_pulse(*trip, std::polar(kTargetField, 1.2), kFill, kFlat, 300);

  PulsePlan* after = add_plan(plans, "f5_after_clear", -250.0, gain_one, all);
  after->lsq = {true, kudu_lsq::kRangeWindow, 1, 11, kCleanRow, kLsqRows};
  after->de_cfg = {uint64_t{1} << 26, 4, 0, true};
  after->il = nominal;
  bench.make_pulse(*after, std::polar(kTargetField, -0.3), kFill, kFlat, kDecay);

  PulsePlan* quench = add_plan(plans, "f6_quench", 150.0, gain_one, all);
  quench->lsq = {true, kudu_lsq::kRangeWindow, 1, 11, kCleanRow, 200};  // open at the abort
  quench->lsq_cut = true;
  quench->de_cfg = {uint64_t{1} << 26, 4, 0, true};
  quench->il = nominal;
  quench->expect = Expect::QuenchTrip;
  quench->quench_at = static_cast<int>(n_tab + 40);
  bench.make_pulse(*quench, std::polar(kTargetField, 0.4), kFill, kFlat, 300);

  for (PulsePlan& plan : plans) plan.addr = bench.place_descriptor(plan.desc);
  set_shadows(bench, *stall);
  bench.reset();
  bench.write_pd_table(inverse_table(gain_one));
  bench.run(kPdDepth + 8);

  bench.trigger(*stall);
  bench.wait_end(*stall);

  // One table beat answered SLVERR: GAIN entry 250, in fill; the prefetch reads it about 16
  // samples ahead of its tick.
  const uint64_t bad_read = rd_err->desc.gain_base + 8ull * 250;
  bench.mem.add_read_error(bad_read, bad_read + 8);
  set_shadows(bench, *rd_err);
  bench.trigger(*rd_err);
  bench.wait_end(*rd_err);
  bench.mem.clear_faults();
  bench.run(kRingDownCycles);

  // One capture word's burst answered SLVERR: v of sample 450, in flattop.
  const uint64_t bad_write = wr_err->desc.vcap_base + 8ull * 450;
  bench.mem.add_write_error(bad_write, bad_write + 8);
  set_shadows(bench, *wr_err);
  bench.trigger(*wr_err);
  bench.wait_end(*wr_err);
  bench.mem.clear_faults();
  bench.run(kRingDownCycles);

  set_shadows(bench, *trip);
  bench.arm_clear(*trip);
  bench.trigger(*trip);
  bench.wait_end(*trip);
  const uint64_t stop = bench.cycle + 20ull * kDiv;
  while (bench.clear_armed) {
    if (bench.cycle >= stop) throw std::runtime_error("the interlock clear did not finish");
    bench.step();
  }
  if (bench.il_model.outputs().trip) bench.error("f4_trip: the interlock model still trips after the clear");
  bench.run(kRingDownCycles);

  set_shadows(bench, *after);
  bench.trigger(*after);
  bench.wait_end(*after);

  set_shadows(bench, *quench);
  bench.trigger(*quench);
  bench.wait_end(*quench);

  Tally tally;
  tally.pulses = 6;
  tally.boundaries = 6;
  tally.irqs = 6;
  tally.lsq_records = 6;
  tally.de_records = 2;
  tally.trip_count = 2;
  return tally;
}

const char* expect_name(Expect expect) {
  switch (expect) {
    case Expect::Done: return "done";
    case Expect::FieldTrip: return "field trip";
    case Expect::QuenchTrip: return "quench trip";
    case Expect::RdErr: return "RRESP abort";
    case Expect::WrErr: return "BRESP abort";
  }
  return "?";
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = kudu_bench::open_context(argc, argv);
  const uint32_t seed = kudu_bench::seed_plusarg(ctx.get());
  const char* scenario_arg = ctx->commandArgsPlusMatch("scenario=");
  const std::string scenario =
      (scenario_arg && *scenario_arg) ? std::string(scenario_arg).substr(std::string("+scenario=").size()) : "chain";
  const bool faults = scenario == "faults";
  const std::string run_name = faults ? "system_bench_faults" : "system_bench";

  Bench bench(ctx.get(), seed);
  std::deque<PulsePlan> plans;
  Tally want;
  bool finished = false;
  try {
    if (scenario != "chain" && !faults) throw std::runtime_error("unknown scenario " + scenario);
    want = faults ? run_faults(bench, plans) : run_chain(bench, plans);
    finished = true;
  } catch (const std::exception& failure) {
    std::printf("ERROR run stopped: %s\n", failure.what());
  }

  for (const std::string& violation : bench.mem.violations()) std::printf("ERROR AXI: %s\n", violation.c_str());
  if (bench.mem.violation_count() > 0) bench.error("AXI protocol violations");
  if (!bench.vsum_q.empty() || !bench.dac_q.empty() || !bench.mon_q.empty() || !bench.est_q.empty() ||
      !bench.rec_q.empty() || !bench.pending_ticks.empty()) {
    bench.error("model samples still waiting for the RTL at the end of the run");
  }

  long mon_to_zero = -1;
  int trip_index = -1, abort_index = -1, predicted_index = -1;
  for (size_t p = 0; p < plans.size(); ++p) {
    PulsePlan& plan = plans[p];
    if (plan.cut_by_reset) continue;
    if (!plan.ended) {
      bench.error(plan.name + ": never ended");
      continue;
    }
    std::printf("pulse %-14s tag 0x%08x status flags 0x%05x abort_index %u (model chain %d) ignored %d: %s\n",
                plan.name.c_str(), plan.desc.tag, plan.rtl_flags, plan.rtl_abort_index, plan.predicted_index,
                plan.ignored_trigs, expect_name(plan.expect));
    if (plan.expect == Expect::Done) {
      judge_lsq(bench, plan);
      judge_de(bench, plan);
      if (plan.stall_cycles > 0) {
        const StallFigure figure = stall_figure(bench, plan);
        // The stall must take the FIFO to within a sample of empty, or it did not test its depth.
        if (figure.entry < 0 || figure.slack >= kDiv) bench.error(plan.name + ": the read stall did not drain the FIFO");
        std::printf("MEASURED %s_read_stall_cycles=%llu (%llu sample periods from the cycle after the tick of k %d) "
                    "%s_stall_min_slack_cycles=%lld (table entry %d landed that long before its tick)\n",
                    plan.name.c_str(), static_cast<unsigned long long>(plan.stall_cycles),
                    static_cast<unsigned long long>(plan.stall_cycles / kDiv), plan.stall_at, plan.name.c_str(),
                    static_cast<long long>(figure.slack), figure.entry);
      }
      continue;
    }
    if (plan.lsq_cut) {
      check_lsq_cut(bench, plan);
    } else {
      judge_lsq(bench, plan);
    }
    if (plan.have_de_record) bench.error(plan.name + ": kudu_detune_est solved an aborted pulse");
    if (!plan.predicted_abort) {
      bench.error(plan.name + ": the model chain predicted no abort");
      continue;
    }
    if ((plan.rtl_flags & plan.abort_flags) != plan.abort_flags) {
      bench.error(plan.name + ": kudu_llrf did not abort with the cause's flag");
    }
    if (static_cast<int>(plan.rtl_abort_index) != plan.predicted_index) {
      bench.error(plan.name + ": abort_index " + std::to_string(plan.rtl_abort_index) + ", the model chain predicts " +
                  std::to_string(plan.predicted_index));
    }
    // In decay the drive is zero already; an abort there shows at the monitor and the captures.
    const bool drive_on = plan.predicted_index < static_cast<int>(plan.desc.n_tab());
    if (drive_on && (!plan.rtl_zero_seen || plan.rtl_zero_cycle != plan.predicted_zero_cycle)) {
      bench.error(plan.name + ": the DAC pins did not go to zero at the predicted cycle");
    }
    const bool trip_kind = plan.expect == Expect::FieldTrip || plan.expect == Expect::QuenchTrip;
    if (!trip_kind) {
      const uint32_t want_flag = plan.expect == Expect::RdErr ? kFlagRdErr : kFlagWrErr;
      if (!plan.bus_event_seen || plan.abort_flags != (kFlagAborted | want_flag)) {
        bench.error(plan.name + ": not aborted by the planted error response");
        continue;
      }
      std::printf("MEASURED %s_abort_index=%u (model chain %d, from the %s handshake at cycle %llu) "
                  "%s_handshake_to_zero_cycles=%lld\n",
                  plan.name.c_str(), plan.rtl_abort_index, plan.predicted_index,
                  plan.expect == Expect::RdErr ? "R" : "B", static_cast<unsigned long long>(plan.bus_event_cycle),
                  plan.name.c_str(),
                  static_cast<long long>(plan.rtl_zero_cycle) - static_cast<long long>(plan.bus_event_cycle));
      continue;
    }
    if (!plan.rtl_trip_seen || plan.abort_flags != (kFlagAborted | kFlagInterlock)) {
      bench.error(plan.name + ": no interlock trip");
      continue;
    }
    const int want_cause = plan.expect == Expect::FieldTrip ? kudu_il::kCauseField : kudu_il::kCauseDecay;
    if (plan.model_cause != want_cause) bench.error(plan.name + ": the trip's cause is not the one planted");
    if (plan.rtl_trip_cycle != plan.predicted_pin_cycle) bench.error(plan.name + ": trip off the model's cycle");
    if (plan.rtl_offending_c0 != plan.model_offending_c0) {
      bench.error(plan.name + ": the offending monitor sample came off the model's cycle");
    }
    mon_to_zero = drive_on ? static_cast<long>(plan.rtl_zero_cycle - plan.rtl_offending_c0) : -1;
    trip_index = static_cast<int>(plan.model_trip_index);
    abort_index = static_cast<int>(plan.rtl_abort_index);
    predicted_index = plan.predicted_index;
    if (faults) {
      const std::string to_zero = drive_on ? std::to_string(mon_to_zero) : "none (in decay the drive is zero already)";
      std::printf("MEASURED %s_trip_index=%d cause=%d abort_index=%d (model chain %d) %s_mon_to_zero_cycles=%s\n",
                  plan.name.c_str(), trip_index, plan.model_cause, abort_index, predicted_index, plan.name.c_str(),
                  to_zero.c_str());
    }
    if (plan.clear_after_trip) {
      // The early clear (before the quiet time) must not release; the held one releases at the
      // first gone cycle, as the model says, and the RTL follows it cycle for cycle (il_cycle).
      const uint64_t release = plan.model_release_cycle;
      if (release == 0) {
        bench.error(plan.name + ": the interlock was never released by clear_i");
      } else if (release < plan.model_trip_cycle + kClearHoldFrom) {
        bench.error(plan.name + ": the release came before clear_i was held: the early clear released it");
      } else {
        std::printf("MEASURED %s_release_after_trip_cycles=%llu (clear_i for %llu cycles at trip + %llu, held from "
                    "trip + %llu; quiet time %d)\n",
                    plan.name.c_str(), static_cast<unsigned long long>(release - plan.model_trip_cycle),
                    static_cast<unsigned long long>(kClearEarlyLen), static_cast<unsigned long long>(kClearEarlyAt),
                    static_cast<unsigned long long>(kClearHoldFrom), 2 * kDiv);
      }
    }
  }
  if (plans.size() != want.pulses) bench.error("the run did not plan every pulse");
  if (!faults && (plans.empty() || plans.back().expect != Expect::FieldTrip)) {
    bench.error("the run does not end with the trip pulse");
  }

  if (bench.strobe_to_dac_max < 0 || bench.strobe_to_if_max < 0 || bench.pd_lat_max < 0) bench.error("no latency measured");
  if (bench.strobe_to_dac_min != bench.strobe_to_dac_max || bench.strobe_to_dac_max > kMaxStrobeToDac ||
      bench.strobe_to_dac_max != kudu::ctrl_latency(kAdcDelay)) {
    bench.error("strobe to DAC " + std::to_string(bench.strobe_to_dac_min) + " to " +
                std::to_string(bench.strobe_to_dac_max) + " cycles, specified " +
                std::to_string(kudu::ctrl_latency(kAdcDelay)));
  }
  if (bench.strobe_to_if_min != kudu_vsum::kLatency || bench.strobe_to_if_max != kudu_vsum::kLatency) {
    bench.error("strobe to kudu_vsum output not 12 cycles");
  }
  if (bench.pd_lat_min != kudu_pd::kLatency || bench.pd_lat_max != kudu_pd::kLatency) {
    bench.error("DAC update to kudu_predistort output not 12 cycles");
  }
  if (bench.boundaries != want.boundaries) {
    bench.error("boundary strobes: " + std::to_string(bench.boundaries) + ", expected " + std::to_string(want.boundaries));
  }
  if (bench.irqs != want.irqs) {
    bench.error("interrupts: " + std::to_string(bench.irqs) + ", expected " + std::to_string(want.irqs));
  }
  // The predicted busy rose at every accepted trigger and fell at the end of every pulse that
  // wrote its status (a pulse cut by the reset has no fall: the reset takes busy_o down).
  long status_pulses = 0;
  for (const PulsePlan& plan : plans) status_pulses += plan.cut_by_reset ? 0 : 1;
  if (bench.busy_rises != want.boundaries || bench.busy_falls != status_pulses) {
    bench.error("predicted busy rose " + std::to_string(bench.busy_rises) + " and fell " +
                std::to_string(bench.busy_falls) + " times, expected " + std::to_string(want.boundaries) + " and " +
                std::to_string(status_pulses));
  }
  if (bench.lsq_records != want.lsq_records) {
    bench.error("kudu_lsq records: " + std::to_string(bench.lsq_records) + ", expected " +
                std::to_string(want.lsq_records));
  }
  if (bench.de_records != want.de_records) {
    bench.error("kudu_detune_est records: " + std::to_string(bench.de_records) + ", expected " +
                std::to_string(want.de_records));
  }
  if (bench.de_model.drop_count() != 0 || bench.de_model.lost_count() != 0 || bench.top->de_drop_count_o != 0 ||
      bench.top->de_lost_count_o != 0) {
    bench.error("kudu_detune_est dropped or lost something");
  }
  if (static_cast<long>(bench.top->il_trip_count_o) != want.trip_count) {
    bench.error("kudu_interlock trip count not " + std::to_string(want.trip_count));
  }
  if (!finished) bench.error("the run did not finish");

  if (faults) {
    std::printf("MEASURED system_faults_pulses=%zu (a 16-sample read stall ridden out, an RRESP abort, a BRESP abort, a "
                "field trip released by clear_i, a pulse after the release, a quench trip; one descriptor each)\n",
                plans.size());
  } else {
    std::printf("MEASURED system_pulses=%zu (1 cut by a reset in operation, 2 ran to the end, the last aborted by the "
                "interlock; one descriptor address for the last three, 2 host rewrites mid-pulse, 1 ignored trigger)\n",
                plans.size());
  }
  std::printf("MEASURED system_compared probe_ticks=%ld vsum_samples=%ld llrf_dac_updates=%ld llrf_pin_cycles=%ld "
              "llrf_monitor_samples=%ld predistort_samples=%ld predistort_cycles=%ld interlock_samples=%ld "
              "interlock_cycles=%ld lsq_cycles=%ld lsq_records=%ld detune_est_samples=%ld detune_est_records=%ld "
              "status_records=%ld capture_words=%ld\n",
              bench.probe_checked, bench.vsum_checked, bench.dac_checked, bench.pin_cycles, bench.mon_checked,
              bench.pd_checked, bench.pd_cycles, bench.il_samples, bench.il_cycles, bench.lsq_cycles, bench.lsq_records,
              bench.de_checked, bench.de_records, bench.status_checked, bench.capture_words);
  std::printf("MEASURED system_busy_cycles=%ld busy_rises=%ld busy_falls=%ld (busy_o against the specification's "
              "timing from the trigger pin and the status write's B handshake, every cycle; kudu_lsq's model takes "
              "the predicted busy)\n",
              bench.busy_cycles, bench.busy_rises, bench.busy_falls);
  std::printf("MEASURED strobe_to_dac_cycles=%d (target <= %d, kudu_llrf adc_delay %d behind kudu_vsum)\n",
              bench.strobe_to_dac_max, kMaxStrobeToDac, kAdcDelay);
  std::printf("MEASURED vsum_strobe_to_if_cycles=%d dac_to_predistort_cycles=%d\n", bench.strobe_to_if_max,
              bench.pd_lat_max);
  if (!faults) {
    std::printf("MEASURED interlock_trip_index=%d abort_index=%d (model chain %d) interlock_mon_to_zero_cycles=%ld\n",
                trip_index, abort_index, predicted_index, mon_to_zero);
  }
  const int errors = bench.errors;
  const bool real = finished && bench.vsum_checked > 4000 && bench.dac_checked > 4000 && bench.mon_checked > 4000 &&
                    bench.pd_checked > 4000 && bench.de_checked > 4000 && bench.lsq_records == want.lsq_records;
  const bool pass = errors == 0 && real && !ctx->gotError();
  std::printf("RESULT %s %s: errors=%d pulses=%zu vsum=%ld dac=%ld monitor=%ld predistort=%ld "
              "interlock_samples=%ld lsq_records=%ld detune_est_samples=%ld cycles=%llu\n",
              pass ? "PASS" : "FAIL", run_name.c_str(), errors, plans.size(), bench.vsum_checked, bench.dac_checked,
              bench.mon_checked, bench.pd_checked, bench.il_samples, bench.lsq_records, bench.de_checked,
              static_cast<unsigned long long>(bench.cycle));
  bench.top->final();
  kudu_cov::write();
  return pass ? 0 : 1;
}
