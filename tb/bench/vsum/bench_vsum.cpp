// Bench run of kudu_vsum with kudu_llrf: eight probes made from one cavity
// (kudu_llrf's bit-true emulator model as the plant), each with its own gain,
// phase and offset, are calibrated back by kudu_vsum, whose sum drives
// kudu_llrf's ADC pin; kudu_llrf closes the loop on it. The models are chained
// the same way (plant -> kudu_vsum::Model -> kudu::Model -> plant) and run
// beside the RTL chain; every block is compared with its model sample for
// sample, and strobe to DAC is measured.
#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkudu_tb_vsum_bench.h"
#include "axi_mem.h"
#include "bench_plant.h"
#include "coverage_write.h"
#include "host.h"
#include "kudu_model.h"
#include "kudu_vsum_model.h"
#include "llrf_bench.h"

using kudu::Cplx;
using kudu::Descriptor;
using kudu::TableEntry;
using kudu_bench::c_data;
using kudu_bench::c_efmt;
using kudu_bench::clamp_bits;
using kudu_bench::e_fmt;
using kudu_bench::q_cal;
using kudu_bench::q_data;
using kudu_bench::q_gain;

namespace {

constexpr int kDataW = 18;
constexpr int kStateW = 32;
constexpr int kNumCh = kudu_vsum::kNumCh;
constexpr int kAdcDelay = kudu_vsum::kLatency;  // kudu_llrf takes the sum when it appears
constexpr int kMaxStrobeToDac = 32;
constexpr int kMaxStrobeToIf = 14;
using kudu_bench::kProbeFrac;
constexpr double kTwoPi = 6.283185307179586;
constexpr int64_t kPlantWHalfT = 257698038;  // omega_half*T = 0.015, E format
constexpr uint32_t kFlagDone = 1u << 0;
constexpr uint32_t kFlagErrors = 0x3FFEu;     // skipped, aborted and every error bit
constexpr uint32_t kFlagSaturated = 1u << 15;
constexpr double kCalErrorBoundLsb = 16.0;    // sanity bound on the calibrated sum
constexpr int kSettleSamples = 20;            // flattop samples left to the fill's transient

int64_t sext(uint64_t raw, int width) { return kudu_vsum::sign_extend(raw, width); }

using kudu_bench::calibration;
using kudu_bench::make_probes;
using kudu_bench::Probe;

struct VsumExpect {
  uint64_t strobe = 0;
  long tick = 0;
  kudu_vsum::Sample sample;
  bool sat = false;
  int sat_count = 0;
  kudu_vsum::Set active;
  Cplx field;  // the plant field the probes came from
  bool flattop = false;
};

using LlrfExpect = kudu_bench::ModelTick;

struct PulsePlan {
  Descriptor desc;
  std::vector<TableEntry> tables;
  uint64_t status_base = 0;
  uint64_t addr = 0;
  kudu_vsum::Set vsum_set;  // lands at this pulse's boundary
  bool started = false, ended = false;
  uint64_t trig_cycle = 0;
};

class Bench : public kudu_bench::LlrfBench<Vkudu_tb_vsum_bench> {
 public:
  Bench(VerilatedContext* ctx, uint32_t seed)
      : LlrfBench(ctx, seed, kudu_bench::LlrfPins{true, kStartDelay, kAdcDelay}, 400000),
        llrf_model(kudu::Config{kDataW, kStateW}),
        vsum_model(kDataW),
        plant_rtl(kudu::Config{kDataW, kStateW}),
        plant_model(kudu::Config{kDataW, kStateW}),
        rng(seed) {}

  // Trigger mid-sample: the boundary (busy_o rising) and the pulse's arming
  // come before the next tick, so the model chain takes them here.
  void trigger(PulsePlan& plan) {
    goto_mid();
    raise_trigger(plan.addr);
    plan.trig_cycle = cycle;
    running = &plan;
    delay_loaded = true;
    vsum_model.boundary(vsum_shadow);
    llrf_model.arm_pulse(plan.desc, plan.tables, static_cast<int>(std::max<uint32_t>(1, kStartDelay)));
  }

  void wait_end(PulsePlan& plan, const std::function<void()>& during = {}) {
    const uint64_t stop = cycle + (kStartDelay + plan.desc.n_all() + 40ull) * div;
    while (!plan.ended) {
      if (cycle >= stop) throw std::runtime_error("pulse did not end");
      if (during) during();
      step();
    }
    run(3ull * div);  // the last samples' monitors and the model catch up
  }

  // ---------------------------------------------------------------------------
  // Layout helpers
  // ---------------------------------------------------------------------------
  PulsePlan make_pulse(double field, double phase0, double gain, uint32_t fill, uint32_t flat,
                       uint32_t decay) {
    PulsePlan plan;
    const uint32_t n_all = fill + flat + decay;
    const Captures caps = alloc_captures(n_all);
    plan.status_base = alloc_status();

    // Set point and feed-forward for the plant (no detuning in the tables;
    // feedback takes the plant's small detuning out).
    const double w_half = kPlantWHalfT * std::ldexp(1.0, -34);
    const std::complex<double> f_coef(plant_f.re * std::ldexp(1.0, -34), plant_f.im * std::ldexp(1.0, -34));
    const std::complex<double> rot = std::polar(1.0, phase0);
    std::vector<Cplx> sp, gain_tab, ff;
    for (uint32_t index = 0; index < fill + flat; ++index) {
      std::complex<double> sp_value, ff_value;
      if (index < fill) {
        ff_value = 2.0 * field * w_half * rot / f_coef;
        sp_value = 2.0 * field * (1.0 - std::exp(-w_half * (index + 1))) * rot;
      } else {
        ff_value = field * w_half * rot / f_coef;
        sp_value = field * rot;
      }
      sp.push_back(c_data(sp_value));
      ff.push_back(c_data(ff_value));
      gain_tab.push_back({q_gain(gain), 0});
    }
    const uint64_t sp_base = place_table(sp);
    const uint64_t gain_base = place_table(gain_tab);
    const uint64_t ff_base = place_table(ff);

    Descriptor desc;
    desc.tag = host.new_tag();
    desc.fb_en = true;
    desc.ff_en = true;
    desc.cap_en = true;
    desc.det_emu = false;  // kudu_llrf's detector takes the ADC pin: the vector sum
    desc.emu_ext = false;
    desc.fill_len = fill;
    desc.flat_len = flat;
    desc.decay_len = decay;
    desc.sp_base = static_cast<uint32_t>(sp_base);
    desc.gain_base = static_cast<uint32_t>(gain_base);
    desc.ff_base = static_cast<uint32_t>(ff_base);
    desc.ucap_base = static_cast<uint32_t>(caps.ucap);
    desc.vcap_base = static_cast<uint32_t>(caps.vcap);
    desc.status_base = static_cast<uint32_t>(plan.status_base);
    desc.c = {q_cal(1.0), 0};  // the sum is already calibrated
    desc.d = {q_cal(1.0), 0};
    desc.u0 = {0, 0};
    desc.f = plant_f;
    desc.w_half_t = kPlantWHalfT;
    plan.desc = desc;
    plan.addr = place_descriptor(desc);
    plan.tables = host.read_tables(desc);
    return plan;
  }

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  static constexpr uint32_t kStartDelay = 3;
  kudu::Model llrf_model;
  kudu_vsum::Model vsum_model;
  kudu::Emulator plant_rtl, plant_model;
  Descriptor plant;  // the cavity: w_half_t and f
  Cplx plant_f;
  int64_t plant_dw = 0;
  Probe probes[kNumCh];
  kudu_vsum::Set vsum_shadow;
  std::mt19937 rng;

  PulsePlan* running = nullptr;

  long rtl_ticks = 0, model_ticks = 0;
  int64_t ch_data[kNumCh] = {};
  Cplx model_dac_prev;
  bool trace = false;
  bool delay_loaded = false;  // a trigger has loaded kudu_llrf's adc_delay
  int64_t prev_if_out = 0;
  std::deque<VsumExpect> vsum_q;

  long vsum_checked = 0, probe_checked = 0;
  int strobe_to_if_min = 1 << 30, strobe_to_if_max = -1;
  int strobe_to_dac_min = 1 << 30, strobe_to_dac_max = -1;
  double cal_error_max = 0.0;      // flattop, calibrated sum against the plant field, LSB
  double flat_error_max = 0.0;     // flattop, plant field against the set point, LSB
  int boundaries = 0;

 private:
  void drive_inputs() override {
    top->interlock_i = 0;
    top->sat_clear_i = 0;
    uint32_t words[kudu_vsum::kCfgWords];
    kudu_vsum::pack_cfg(vsum_shadow, words);
    for (int word = 0; word < kudu_vsum::kCfgWords; ++word) top->vsum_cfg_i[word] = words[word];
    drive_channels();
  }

  void drive_channels() { kudu_bench::drive_probe_pins(*top, ch_data); }

  // The model chain's tick n: plant, probes, vector sum, kudu_llrf.
  void model_tick(const int64_t rtl_probes[kNumCh]) {
    if (model_ticks > 0) plant_model.update(plant, plant_dw, model_dac_prev, Cplx{}, false);
    int64_t x[kNumCh];
    make_probes(probes, plant_model.out(), static_cast<int>(model_ticks & 3), x);
    bool same = true;
    for (int c = 0; c < kNumCh; ++c) same = same && x[c] == rtl_probes[c];
    ++probe_checked;
    if (!same) error("tick " + std::to_string(model_ticks) + ": the two plants' probes differ");
    VsumExpect vsum;
    vsum.strobe = cycle;
    vsum.tick = model_ticks;
    vsum.sample = vsum_model.strobe(x);
    vsum_model.account(vsum.sample);
    vsum.sat = vsum_model.sat();
    vsum.sat_count = vsum_model.sat_count();
    vsum.active = vsum_model.active();
    vsum.field = plant_model.out();
    // kudu_llrf samples cfg_i, adc_delay included, at each accepted trigger:
    // before the first one it takes the pin in the strobe cycle, where the
    // sum of the tick before still shows.
    kudu::TickIn in;
    in.adc = delay_loaded ? vsum.sample.if_out : prev_if_out;
    prev_if_out = vsum.sample.if_out;
    LlrfExpect llrf;
    llrf.strobe = cycle;
    llrf.tick = model_ticks;
    llrf.out = llrf_model.tick(in);
    vsum.flattop = llrf.out.role == kudu::Role::Flattop && running != nullptr &&
                   llrf.out.index >= static_cast<int>(running->desc.fill_len) + kSettleSamples;
    llrf.pulse_sample = llrf.out.role != kudu::Role::Idle;
    if (trace && llrf.out.index >= 0) {  // +trace: one line per pulse sample
      std::printf("TRACE tick %ld idx %d role %d field (%lld, %lld) sum (%lld, %lld) y (%lld, %lld) dac (%lld, %lld) x0 %lld\n",
                  model_ticks, llrf.out.index, static_cast<int>(llrf.out.role), (long long)vsum.field.re,
                  (long long)vsum.field.im, (long long)vsum.sample.sum_i, (long long)vsum.sample.sum_q,
                  (long long)llrf.out.ctrl.y.re, (long long)llrf.out.ctrl.y.im, (long long)llrf.out.dac.re,
                  (long long)llrf.out.dac.im, (long long)x[0]);
    }
    model_dac_prev = llrf.out.dac;
    vsum_q.push_back(vsum);
    llrf_q.push_back(llrf);
    if (llrf.out.mon_valid) mon_q.push_back(llrf);
    if (llrf.out.role == kudu::Role::Flattop && llrf.out.index >= 0) {
      const size_t entry = static_cast<size_t>(llrf.out.index);
      if (running != nullptr && entry < running->tables.size()) {
        const Cplx sp = running->tables[entry].sp;
        const Cplx field = plant_model.out();
        const double err = std::hypot(static_cast<double>(field.re - sp.re), static_cast<double>(field.im - sp.im));
        // The first flattop samples still settle from the fill.
        if (entry >= running->desc.fill_len + kSettleSamples) flat_error_max = std::max(flat_error_max, err);
      }
    }
    ++model_ticks;
  }

  void monitor() override {
    if (top->adc_strobe_o) {
      // RTL chain: the plant takes the DAC pins as they are held now (the
      // previous sample's update), then the probes for this tick go on the
      // channel pins before this cycle's edge.
      const Cplx dac{sext(top->dac_i_o, kDataW), sext(top->dac_q_o, kDataW)};
      if (rtl_ticks > 0) plant_rtl.update(plant, plant_dw, dac, Cplx{}, false);
      make_probes(probes, plant_rtl.out(), static_cast<int>(rtl_ticks & 3), ch_data);
      drive_channels();
      top->eval();
      ++rtl_ticks;
      model_tick(ch_data);
    }

    if (top->boundary_o) ++boundaries;

    if (top->vsum_if_valid_o != top->vsum_mon_valid_o) error("kudu_vsum if_valid_o and mon_valid_o differ");
    if (top->vsum_if_valid_o) {
      if (vsum_q.empty()) {
        error("kudu_vsum output with no sample in flight");
      } else {
        const VsumExpect want = vsum_q.front();
        vsum_q.pop_front();
        const int latency = static_cast<int>(cycle - want.strobe);
        strobe_to_if_min = std::min(strobe_to_if_min, latency);
        strobe_to_if_max = std::max(strobe_to_if_max, latency);
        check_vsum(want);
      }
    }

    LlrfExpect want;
    if (check_dac_update(&want) && want.pulse_sample) {
      const int latency = static_cast<int>(cycle - want.strobe);
      strobe_to_dac_min = std::min(strobe_to_dac_min, latency);
      strobe_to_dac_max = std::max(strobe_to_dac_max, latency);
    }
    check_monitor_sample();

    // Pulse end from busy_o; the status record against the model.
    if (pulse_edge(running) == kudu_bench::BusyEdge::Fell) end_pulse(*running);
  }

  void check_vsum(const VsumExpect& want) {
    ++vsum_checked;
    const kudu_vsum::Sample& s = want.sample;
    const int64_t got_if = sext(top->vsum_if_o, kDataW);
    const int64_t got_si = sext(top->vsum_sum_i_o, kDataW);
    const int64_t got_sq = sext(top->vsum_sum_q_o, kDataW);
    bool ok = got_if == s.if_out && got_si == s.sum_i && got_sq == s.sum_q &&
              static_cast<int>(top->vsum_mon_phase_o) == s.phase && (top->vsum_mon_sat_o != 0) == s.sat &&
              (top->vsum_sat_o != 0) == want.sat && static_cast<int>(top->vsum_sat_count_o) == want.sat_count;
    for (int c = 0; c < kNumCh; ++c) {
      ok = ok && kudu_bench::probe_lane(top->vsum_ch_i_o.data(), c) == s.ch_i[c] && kudu_bench::probe_lane(top->vsum_ch_q_o.data(), c) == s.ch_q[c];
    }
    uint32_t words[kudu_vsum::kCfgWords];
    for (int word = 0; word < kudu_vsum::kCfgWords; ++word) words[word] = top->vsum_active_o[word];
    const bool active_ok = kudu_vsum::unpack_cfg(words) == want.active;
    if (!ok) {
      error("tick " + std::to_string(want.tick) + ": kudu_vsum if_o " + std::to_string(got_if) + " sum (" +
            std::to_string(got_si) + ", " + std::to_string(got_sq) + "), model " + std::to_string(s.if_out) + " (" +
            std::to_string(s.sum_i) + ", " + std::to_string(s.sum_q) + ")");
    }
    if (!active_ok) error("tick " + std::to_string(want.tick) + ": kudu_vsum active set differs from the model's");
    if (want.flattop) {
      const double err = std::hypot(static_cast<double>(s.sum_i - want.field.re),
                                    static_cast<double>(s.sum_q - want.field.im));
      cal_error_max = std::max(cal_error_max, err);
    }
  }

  void end_pulse(PulsePlan& plan) {
    plan.ended = true;
    running = nullptr;
    const uint32_t flags = top->status_flags_o;
    const int sat_count = top->status_sat_count_o;
    if ((flags & kFlagDone) == 0 || (flags & kFlagErrors) != 0) {
      char text[96];
      std::snprintf(text, sizeof text, "pulse ended with status flags 0x%08x (done, no error expected)", flags);
      error(text);
    }
    if (sat_count != llrf_model.sat_count()) {
      error("status sat_count " + std::to_string(sat_count) + ", model " + std::to_string(llrf_model.sat_count()));
    }
    if (((flags & kFlagSaturated) != 0) != (llrf_model.sat_count() > 0)) error("saturated flag against the model");
  }
};

}  // namespace

int main(int argc, char** argv) {
  auto ctx = kudu_bench::open_context(argc, argv);
  const uint32_t seed = kudu_bench::seed_plusarg(ctx.get());

  Bench bench(ctx.get(), seed);
  bench.trace = ctx->commandArgsPlusMatch("trace")[0] != '\0';
  bool finished = false;
  try {
    // Plant: a cavity ten times wider than TESLA's, so a pulse of a few
    // hundred samples fills it; coupling F, a small constant detuning.
    bench.plant_f = c_efmt(std::polar(2.0e-2, 0.2));
    bench.plant.w_half_t = kPlantWHalfT;
    bench.plant.f = bench.plant_f;
    bench.plant_dw = e_fmt(kTwoPi * 20e-6);
    std::uniform_real_distribution<double> gain(0.6, 1.4);
    std::uniform_real_distribution<double> angle(-3.1, 3.1);
    std::uniform_real_distribution<double> offset(-0.01, 0.01);
    for (int c = 0; c < kNumCh; ++c) {
      const std::complex<double> g = std::polar(gain(bench.rng), angle(bench.rng));
      bench.probes[c].gain_re = clamp_bits(std::ldexp(g.real(), kProbeFrac), 20);
      bench.probes[c].gain_im = clamp_bits(std::ldexp(g.imag(), kProbeFrac), 20);
      bench.probes[c].off_re = q_data(offset(bench.rng));
      bench.probes[c].off_im = q_data(offset(bench.rng));
    }
    const kudu_vsum::Set all = calibration(bench.probes, 0xFF);
    const kudu_vsum::Set seven = calibration(bench.probes, 0xFF & ~(1u << 5));

    bench.rst_n = false;
    bench.run(5);
    bench.rst_n = true;
    bench.run(3ull * bench.div);

    // Pulse 1: all eight probes. During it the shadow set changes to seven
    // probes (channel 5 off); that set lands only at pulse 2's boundary.
    bench.vsum_shadow = all;
    PulsePlan first = bench.make_pulse(0.3, 0.3, 20.0, 60, 80, 40);
    bench.trigger(first);
    bool swapped = false;
    bench.wait_end(first, [&] {
      if (!swapped && bench.model_ticks > 60) {
        bench.vsum_shadow = seven;
        swapped = true;
      }
    });
    PulsePlan second = bench.make_pulse(0.25, -1.0, 25.0, 60, 70, 30);
    bench.trigger(second);
    bench.wait_end(second);
    // Pulse 3: back to all eight, a different field and phase.
    bench.vsum_shadow = all;
    PulsePlan third = bench.make_pulse(0.35, 2.0, 15.0, 70, 60, 50);
    bench.trigger(third);
    bench.wait_end(third);
    finished = true;
  } catch (const std::exception& failure) {
    std::printf("ERROR run stopped: %s\n", failure.what());
  }

  for (const std::string& violation : bench.mem.violations()) std::printf("ERROR AXI: %s\n", violation.c_str());
  if (bench.strobe_to_dac_max < 0 || bench.strobe_to_if_max < 0) bench.error("no output measured");
  if (bench.strobe_to_dac_min != bench.strobe_to_dac_max) {
    bench.error("strobe to DAC latency not constant: " + std::to_string(bench.strobe_to_dac_min) + " to " +
                std::to_string(bench.strobe_to_dac_max));
  }
  if (bench.strobe_to_if_min != bench.strobe_to_if_max) bench.error("strobe to kudu_vsum output not constant");
  if (bench.strobe_to_dac_max > kMaxStrobeToDac) bench.error("strobe to DAC above 32 cycles");
  if (bench.strobe_to_if_max > kMaxStrobeToIf) bench.error("strobe to kudu_vsum output above 14 cycles");
  if (bench.strobe_to_dac_max != kudu::ctrl_latency(kAdcDelay)) {
    bench.error("strobe to DAC " + std::to_string(bench.strobe_to_dac_max) + ", specified " +
                std::to_string(kudu::ctrl_latency(kAdcDelay)));
  }
  if (bench.boundaries != 3) bench.error("boundary strobes: " + std::to_string(bench.boundaries) + ", expected 3");
  if (!bench.mon_q.empty()) bench.error(std::to_string(bench.mon_q.size()) + " monitor samples never shown");
  if (bench.cal_error_max > kCalErrorBoundLsb) bench.error("calibrated sum far from the cavity field");
  std::printf("MEASURED strobe_to_dac_cycles=%d (target <= %d, kudu_llrf adc_delay %d)\n", bench.strobe_to_dac_max,
              kMaxStrobeToDac, kAdcDelay);
  std::printf("MEASURED vsum_strobe_to_if_cycles=%d (target <= %d)\n", bench.strobe_to_if_max, kMaxStrobeToIf);
  std::printf("MEASURED vsum_cal_error_lsb=%.2f (flattop, calibrated sum against the cavity field)\n",
              bench.cal_error_max);
  std::printf("MEASURED vsum_flattop_error_lsb=%.2f (cavity field against the set point, closed on the sum)\n",
              bench.flat_error_max);
  const int errors = bench.errors + bench.mem.violation_count();
  const bool real = finished && bench.vsum_checked > 300 && bench.dac_checked > 300 && bench.mon_checked > 300;
  const bool pass = errors == 0 && real && !ctx->gotError();
  std::printf("RESULT %s bench_vsum: vsum_samples=%ld dac_samples=%ld monitor_samples=%ld probe_ticks=%ld errors=%d cycles=%llu\n",
              pass ? "PASS" : "FAIL", bench.vsum_checked, bench.dac_checked, bench.mon_checked, bench.probe_checked,
              errors, static_cast<unsigned long long>(bench.cycle));
  bench.top->final();
  kudu_cov::write();
  return pass ? 0 : 1;
}
