// Bench run of kudu_interlock on kudu_llrf's monitor port, its trip on interlock_i.
// The model chain (kudu::Model -> kudu_il::Interlock -> predicted abort) runs beside
// the RTL chain and checks both: a field above the limit and a quench (w_half_t far
// above the decay ratio) each trip; kudu_llrf aborts with its interlock flag at the
// predicted abort index; a clear releases; monitor sample to zero drive is measured.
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
#include <vector>

#include "Vkudu_tb_interlock_bench.h"
#include "axi_mem.h"
#include "coverage_write.h"
#include "host.h"
#include "kudu_interlock_model.h"
#include "kudu_model.h"
#include "llrf_bench.h"

using kudu::Cplx;
using kudu::Descriptor;
using kudu::TableEntry;
using kudu_bench::c_data;
using kudu_bench::c_efmt;
using kudu_bench::e_fmt;
using kudu_bench::limit_sq;
using kudu_bench::q_cal;
using kudu_bench::q_data;

namespace {

constexpr int kDataW = 18;
constexpr int kStateW = 32;
constexpr int kAdcDelay = 0;
constexpr uint32_t kFlagDone = 1u << 0;
constexpr uint32_t kFlagAborted = 1u << 2;
constexpr uint32_t kFlagInterlock = 1u << 13;
constexpr uint32_t kFlagErrors = 0x3FFEu;  // skipped, aborted and every error bit
constexpr int64_t kNominalWHalfT = 257698038;  // omega_half*T = 0.015, E format
constexpr double kQuenchWHalfT = 0.1;           // the quench: a loaded Q almost seven times lower
constexpr uint32_t kStartDelay = 3;

// The interlock's settings for this bench (one set, swapped in at every boundary).
kudu_il::Cfg interlock_cfg(int sample_div) {
  kudu_il::Cfg cfg;
  cfg.field_en = true;
  cfg.field_lim_sq = limit_sq(0.45);
  cfg.field_count = 3;
  cfg.drive_en = true;
  cfg.drive_lim_sq = limit_sq(0.9);
  cfg.drive_count = 2;
  cfg.decay_en = true;
  cfg.decay_ratio = 235930;  // 0.9: the nominal free decay is (1 - 0.015)^2 = 0.970 per sample
  cfg.decay_count = 4;
  cfg.fall_en = true;
  cfg.fall_ratio = 209715;  // 0.8
  cfg.fall_drive_sq = limit_sq(0.1);
  cfg.fall_count = 3;
  cfg.ratio_min_sq = 400 * 400;
  cfg.clear_quiet = static_cast<uint32_t>(2 * sample_div);
  return cfg;
}

using LlrfExpect = kudu_bench::ModelTick;

// A monitor sample of the model chain, due at the interlock's pins in a given cycle.
struct MonDue {
  uint64_t cycle = 0;
  kudu::TickOut out;
};

struct PulsePlan {
  std::string name;
  Descriptor desc;
  std::vector<TableEntry> tables;
  uint64_t status_base = 0;
  uint64_t addr = 0;
  bool expect_trip = false;
  int expect_cause = kudu_il::kCauseNone;
  bool started = false, ended = false;
  uint64_t trig_cycle = 0;
  // Filled in by the model chain.
  bool model_first_seen = false;
  uint64_t model_first_tick = 0;
  bool predicted_abort = false;
  int predicted_index = -1;
  uint64_t predicted_pin_cycle = 0;   // interlock_i high (the model's trip)
  uint64_t predicted_zero_cycle = 0;  // DAC pins zero
  uint64_t model_offending_c0 = 0;    // mon_valid cycle of the sample that tripped
  int model_cause = 0;
  uint32_t model_trip_index = 0;
  // Seen on the RTL.
  uint32_t flags = 0;
  int abort_index = -1;
  bool rtl_trip_seen = false;
  uint64_t rtl_trip_cycle = 0;
  uint64_t rtl_offending_c0 = 0;
  bool rtl_zero_seen = false;
  uint64_t rtl_zero_cycle = 0;
};

class Bench : public kudu_bench::LlrfBench<Vkudu_tb_interlock_bench> {
 public:
  Bench(VerilatedContext* ctx, uint32_t seed)
      : LlrfBench(ctx, seed, kudu_bench::LlrfPins{true, kStartDelay, kAdcDelay}, 400000),
        llrf_model(kudu::Config{kDataW, kStateW}),
        rng(seed) {}

  void reset() {
    rst_n = false;
    il_model.reset();
    run(5);
    rst_n = true;
    run(3ull * div);
  }

  // Trigger mid-sample; the model chain arms the pulse and takes the boundary here
  // (before the next tick, as busy_o's rising edge comes before it).
  void trigger(PulsePlan& plan) {
    goto_mid();
    if (il_model.outputs().trip) error(plan.name + ": the interlock model is still tripped at the trigger");
    raise_trigger(plan.addr);
    plan.trig_cycle = cycle;
    running = &plan;
    model_pulse = &plan;
    rtl_mon_cycle.clear();
    model_mon_cycle.clear();
    model_boundary_due = true;
    llrf_model.arm_pulse(plan.desc, plan.tables, static_cast<int>(std::max<uint32_t>(1, kStartDelay)));
  }

  void wait_end(PulsePlan& plan) {
    const uint64_t stop = cycle + (kStartDelay + plan.desc.n_all() + 40ull) * div;
    while (!plan.ended) {
      if (cycle >= stop) throw std::runtime_error("pulse did not end");
      step();
    }
    run(3ull * div);
  }

  // After a tripped pulse: no sample comes, so the condition is gone once the
  // quiet time has passed; a clear then releases both the RTL and the model.
  void clear_trip(const std::string& name) {
    const uint64_t stop = cycle + 8ull * div;
    while (!il_model.outputs().gone) {
      if (cycle >= stop) {
        error(name + ": the model never reached gone after the trip");
        return;
      }
      step();
    }
    il_clear = true;
    run(2);
    il_clear = false;
    run(4);
    if (il_model.outputs().trip) error(name + ": the model did not release on a clear after gone");
    if (top->il_trip_o) error(name + ": kudu_interlock did not release on a clear after gone");
  }

  PulsePlan make_pulse(const std::string& name, double drive, int64_t w_half_t, uint32_t fill, uint32_t flat,
                       uint32_t decay) {
    PulsePlan plan;
    plan.name = name;
    plan.status_base = alloc_status();
    // Feed-forward only: a constant drive in fill and flattop fills the emulator.
    std::vector<Cplx> ff;
    for (uint32_t index = 0; index < fill + flat; ++index) ff.push_back(c_data(std::polar(drive, 0.4)));
    const uint64_t ff_base = place_table(ff);

    Descriptor desc;
    desc.tag = host.new_tag();
    desc.fb_en = false;
    desc.ff_en = true;
    desc.cap_en = false;
    desc.det_emu = true;  // the detector takes the emulator: the monitor's v is its field
    desc.emu_ext = false;
    desc.fill_len = fill;
    desc.flat_len = flat;
    desc.decay_len = decay;
    desc.ff_base = static_cast<uint32_t>(ff_base);
    desc.status_base = static_cast<uint32_t>(plan.status_base);
    desc.c = {q_cal(1.0), 0};
    desc.d = {q_cal(1.0), 0};
    desc.u0 = {0, 0};
    desc.f = c_efmt(std::polar(2.0e-2, 0.2));
    desc.w_half_t = w_half_t;
    plan.desc = desc;
    plan.addr = place_descriptor(desc);
    plan.tables = host.read_tables(desc);
    return plan;
  }

  kudu::Model llrf_model;
  kudu_il::Interlock il_model;
  kudu_il::Cfg il_shadow;
  std::mt19937 rng;

  bool il_clear = false;
  PulsePlan* running = nullptr;
  PulsePlan* model_pulse = nullptr;  // the pulse the model chain is in (until its samples are over)
  bool model_boundary_due = false;

  long model_ticks = 0;
  std::deque<MonDue> il_q;
  std::map<uint32_t, uint64_t> rtl_mon_cycle;    // RTL monitor valid cycle by index (this pulse)
  std::map<uint32_t, uint64_t> model_mon_cycle;  // the model chain's, by index
  bool prev_model_trip = false;
  bool prev_rtl_trip = false;

  long il_checked = 0, il_samples = 0;

 private:
  void drive_inputs() override {
    uint32_t words[kudu_il::kCfgWords];
    kudu_il::pack_cfg(il_shadow, words);
    for (int word = 0; word < kudu_il::kCfgWords; ++word) top->il_cfg_i[word] = words[word];
    top->il_clear_i = il_clear;
  }

  // The model chain's tick: kudu_llrf's model, and its monitor sample scheduled
  // at the interlock model's pins L + 1 cycles later.
  void model_tick() {
    kudu::TickIn in;  // the ADC pin is tied to zero; the detector takes the emulator
    LlrfExpect llrf;
    llrf.strobe = cycle;
    llrf.tick = model_ticks;
    llrf.out = llrf_model.tick(in);
    if (model_pulse != nullptr && llrf.out.index == 0 && llrf.out.role != kudu::Role::Idle &&
        !model_pulse->model_first_seen) {
      model_pulse->model_first_seen = true;
      model_pulse->model_first_tick = cycle;
    }
    llrf_q.push_back(llrf);
    if (llrf.out.mon_valid) {
      mon_q.push_back(llrf);
      MonDue due;
      due.cycle = cycle + static_cast<uint64_t>(kudu::ctrl_latency(kAdcDelay)) + 1;
      due.out = llrf.out;
      il_q.push_back(due);
    }
    ++model_ticks;
  }

  // The interlock model's cycle: its pins from the model chain, and the abort the
  // model chain predicts when its trip rises.
  void interlock_model_cycle() {
    // Compare the RTL interlock with the model for this cycle (registered outputs).
    const kudu_il::Outputs want = il_model.outputs();
    ++il_checked;
    const bool same = (top->il_trip_o != 0) == want.trip && static_cast<int>(top->il_trip_cause_o) == want.cause &&
                      top->il_trip_index_o == want.index && top->il_trip_count_o == want.count &&
                      (top->il_gone_o != 0) == want.gone;
    if (!same) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "kudu_interlock trip %u cause %u index %u count %u gone %u; model trip %d cause %d index %u "
                    "count %u gone %d",
                    top->il_trip_o, top->il_trip_cause_o, top->il_trip_index_o, top->il_trip_count_o, top->il_gone_o,
                    want.trip, want.cause, want.index, want.count, want.gone);
      error(text);
    }

    kudu_il::Inputs in;
    in.cfg = il_shadow;
    in.clear = il_clear;
    in.boundary = model_boundary_due;
    model_boundary_due = false;
    if (!il_q.empty() && il_q.front().cycle < cycle) {
      error("a model monitor sample was not delivered in its cycle");
      il_q.pop_front();
    }
    if (!il_q.empty() && il_q.front().cycle == cycle) {
      const kudu::TickOut& out = il_q.front().out;
      in.mon_valid = true;
      in.u_i = static_cast<int32_t>(out.mon_u.re);
      in.u_q = static_cast<int32_t>(out.mon_u.im);
      in.v_i = static_cast<int32_t>(out.mon_v.re);
      in.v_q = static_cast<int32_t>(out.mon_v.im);
      in.index = static_cast<uint32_t>(out.mon_index);
      in.phase = out.mon_phase;
      in.first = out.mon_first;
      il_q.pop_front();
      ++il_samples;
      model_mon_cycle[in.index & 0xffff] = cycle;
      // The active set the sample is compared with (3 cycles on) is the one shown now.
      uint32_t words[kudu_il::kCfgWords];
      for (int word = 0; word < kudu_il::kCfgWords; ++word) words[word] = top->il_cfg_active_o[word];
      if (kudu_il::unpack_cfg(words) != il_model.outputs().active) {
        error("kudu_interlock active set differs from the model's at a sample");
      }
    }
    il_model.step(in);
    const kudu_il::Outputs after = il_model.outputs();
    if (after.trip && !prev_model_trip && model_pulse != nullptr) {
      PulsePlan& plan = *model_pulse;
      if (!plan.model_first_seen) {
        error(plan.name + ": the model tripped before the pulse's first sample");
      } else if (!plan.predicted_abort) {
        const kudu_bench::InterlockAbort abort = kudu_bench::predict_interlock_abort(
            cycle, plan.model_first_tick, div, kAdcDelay, static_cast<int>(plan.desc.n_all()));
        plan.predicted_abort = true;
        plan.predicted_pin_cycle = abort.pin_cycle;
        plan.predicted_zero_cycle = abort.zero_cycle;
        plan.predicted_index = abort.index;
        plan.model_cause = after.cause;
        plan.model_trip_index = after.index;
        plan.model_offending_c0 = model_mon_cycle[after.index & 0xffff];
        llrf_model.abort_from(plan.predicted_index);
      }
    }
    prev_model_trip = after.trip;
  }

  void monitor() override {
    if (top->adc_strobe_o) model_tick();

    check_dac_update();
    LlrfExpect want;
    if (check_monitor_sample(&want)) {
      const uint64_t due = want.strobe + static_cast<uint64_t>(kudu::ctrl_latency(kAdcDelay)) + 1;
      if (cycle != due) error("monitor valid " + std::to_string(cycle - want.strobe) + " cycles after its tick");
      rtl_mon_cycle[top->mon_index_o] = cycle;
    }

    interlock_model_cycle();

    // The RTL trip and the cycles from its monitor sample to zero at the DAC pins.
    const bool rtl_trip = top->il_trip_o;
    if (running != nullptr || model_pulse != nullptr) {
      PulsePlan* plan = running != nullptr ? running : model_pulse;
      if (rtl_trip && !prev_rtl_trip && !plan->rtl_trip_seen) {
        plan->rtl_trip_seen = true;
        plan->rtl_trip_cycle = cycle;
        plan->rtl_offending_c0 = rtl_mon_cycle[top->il_trip_index_o];
      }
      if (plan->rtl_trip_seen && !plan->rtl_zero_seen && top->dac_i_o == 0 && top->dac_q_o == 0) {
        plan->rtl_zero_seen = true;
        plan->rtl_zero_cycle = cycle;
      }
    }
    prev_rtl_trip = rtl_trip;

    // Pulse end from busy_o; the status against the model chain.
    if (pulse_edge(running) == kudu_bench::BusyEdge::Fell) {
      running->ended = true;
      running->flags = top->status_flags_o;
      running->abort_index = top->status_abort_index_o;
      running = nullptr;
    }
  }
};

// The pulse's outcome against the model chain's prediction; returns the measured
// cycles from the offending monitor sample to zero drive (-1 if not measured).
long check_pulse(Bench& bench, PulsePlan& plan) {
  long measured = -1;
  if (!plan.expect_trip) {
    if ((plan.flags & kFlagDone) == 0 || (plan.flags & kFlagErrors) != 0) {
      char text[120];
      std::snprintf(text, sizeof text, "%s: status flags 0x%08x, expected done without error", plan.name.c_str(),
                    plan.flags);
      bench.error(text);
    }
    if (plan.predicted_abort || plan.rtl_trip_seen) bench.error(plan.name + ": an unexpected trip");
    std::printf("pulse %-8s flags 0x%04x done, no trip (model: no trip)\n", plan.name.c_str(), plan.flags);
    return measured;
  }
  if (!plan.predicted_abort) {
    bench.error(plan.name + ": the model chain predicted no trip");
    return measured;
  }
  if (plan.model_cause != plan.expect_cause) {
    bench.error(plan.name + ": the model tripped with cause " + std::to_string(plan.model_cause) + ", expected " +
                std::to_string(plan.expect_cause));
  }
  const uint32_t want_flags = kFlagAborted | kFlagInterlock;
  if ((plan.flags & kFlagErrors) != want_flags || (plan.flags & kFlagDone) != 0) {
    char text[120];
    std::snprintf(text, sizeof text, "%s: status flags 0x%08x, expected aborted and interlock only",
                  plan.name.c_str(), plan.flags);
    bench.error(text);
  }
  if (plan.abort_index != plan.predicted_index) {
    bench.error(plan.name + ": abort_index " + std::to_string(plan.abort_index) + ", the models predict " +
                std::to_string(plan.predicted_index));
  }
  if (!plan.rtl_trip_seen) {
    bench.error(plan.name + ": kudu_interlock never tripped");
  } else {
    if (plan.rtl_trip_cycle != plan.predicted_pin_cycle) {
      bench.error(plan.name + ": trip at cycle " + std::to_string(plan.rtl_trip_cycle) + ", the model's at " +
                  std::to_string(plan.predicted_pin_cycle));
    }
    if (plan.rtl_offending_c0 != plan.model_offending_c0) {
      bench.error(plan.name + ": the offending monitor sample came at a different cycle than the model's");
    }
    if (!plan.rtl_zero_seen) {
      bench.error(plan.name + ": the DAC pins never went to zero after the trip");
    } else {
      measured = static_cast<long>(plan.rtl_zero_cycle - plan.rtl_offending_c0);
      // In decay the drive is zero already; with drive on it goes at the predicted cycle.
      const bool drive_was_on = plan.rtl_zero_cycle > plan.rtl_trip_cycle;
      if (drive_was_on && plan.rtl_zero_cycle != plan.predicted_zero_cycle) {
        bench.error(plan.name + ": DAC zero at cycle " + std::to_string(plan.rtl_zero_cycle) + ", predicted " +
                    std::to_string(plan.predicted_zero_cycle));
      }
    }
  }
  std::printf("pulse %-8s flags 0x%04x abort_index %d (models %d), cause %d at sample %u, monitor sample to zero "
              "drive %ld cycles\n",
              plan.name.c_str(), plan.flags, plan.abort_index, plan.predicted_index, plan.model_cause,
              plan.model_trip_index, measured);
  return measured;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = kudu_bench::open_context(argc, argv);
  const uint32_t seed = kudu_bench::seed_plusarg(ctx.get());

  Bench bench(ctx.get(), seed);
  bool finished = false;
  long field_to_zero = -1;
  long quench_to_zero = -1;
  try {
    bench.il_shadow = interlock_cfg(bench.div);
    bench.reset();

    // Pulse 1: nominal cavity, field below the limit, free decay above the ratio.
    PulsePlan nominal = bench.make_pulse("nominal", 0.25, kNominalWHalfT, 60, 60, 40);
    bench.trigger(nominal);
    bench.wait_end(nominal);
    check_pulse(bench, nominal);

    // Pulse 2: the drive fills the emulator above the field limit in flattop.
    PulsePlan field = bench.make_pulse("field", 0.45, kNominalWHalfT, 60, 60, 40);
    field.expect_trip = true;
    field.expect_cause = kudu_il::kCauseField;
    bench.trigger(field);
    bench.wait_end(field);
    field_to_zero = check_pulse(bench, field);
    bench.clear_trip("field");

    // Pulse 3: a quench, a descriptor whose w_half_t makes the free decay far
    // faster than the interlock's decay ratio expects.
    PulsePlan quench = bench.make_pulse("quench", 0.25, e_fmt(kQuenchWHalfT), 40, 40, 40);
    quench.expect_trip = true;
    quench.expect_cause = kudu_il::kCauseDecay;
    bench.trigger(quench);
    bench.wait_end(quench);
    quench_to_zero = check_pulse(bench, quench);
    bench.clear_trip("quench");

    // Pulse 4: nominal again once cleared.
    PulsePlan again = bench.make_pulse("again", 0.25, kNominalWHalfT, 60, 60, 40);
    bench.trigger(again);
    bench.wait_end(again);
    check_pulse(bench, again);
    finished = true;
  } catch (const std::exception& failure) {
    std::printf("ERROR run stopped: %s\n", failure.what());
  }

  for (const std::string& violation : bench.mem.violations()) std::printf("ERROR AXI: %s\n", violation.c_str());
  if (bench.mem.violation_count() > 0) bench.error("AXI protocol violations");
  if (bench.dac_checked == 0 || bench.mon_checked == 0 || bench.il_samples == 0) bench.error("nothing compared");
  if (field_to_zero < 0) bench.error("monitor sample to zero drive not measured");
  if (!finished) bench.error("the run did not finish");

  std::printf("MEASURED interlock_mon_to_zero_cycles=%ld (field trip, drive on; quench in decay: drive already zero, "
              "%ld)\n",
              field_to_zero, quench_to_zero);
  std::printf("MEASURED bench_interlock_compared dac=%ld monitor=%ld interlock_cycles=%ld interlock_samples=%ld\n",
              bench.dac_checked, bench.mon_checked, bench.il_checked, bench.il_samples);
  const bool pass = bench.errors == 0;
  std::printf("RESULT %s bench_interlock: %d errors, %ld DAC updates, %ld monitor samples, %ld interlock cycles "
              "compared\n",
              pass ? "PASS" : "FAIL", bench.errors, bench.dac_checked, bench.mon_checked, bench.il_checked);
  kudu_cov::write();
  return pass ? 0 : 1;
}
