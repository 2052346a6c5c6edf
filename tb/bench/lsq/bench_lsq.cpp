// Bench run of kudu_lsq with kudu_llrf: kudu_llrf drives its own emulator with
// a feed-forward pulse (fill, flattop, decay) and kudu_lsq accumulates the
// normal equations from its monitor port, over the decay in one pulse and over
// the fill in the next. The models are chained the same way (kudu::Model ->
// kudu_lsq::Model) beside the RTL; kudu_llrf's DAC and monitor and kudu_lsq's
// done_o, record_o and active set are compared with their models. The records
// and the programmed detuning go to a file for the double-precision solve.
#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vkudu_tb_lsq_bench.h"
#include "axi_mem.h"
#include "coverage_write.h"
#include "host.h"
#include "kudu_lsq_model.h"
#include "kudu_model.h"
#include "llrf_bench.h"

using kudu::Cplx;
using kudu::Descriptor;
using kudu::TableEntry;
using kudu_bench::q_data;

namespace {

constexpr int kDataW = 18;
constexpr int kStateW = 32;
constexpr int kOrder = 2;  // POLY_ORDER of the bench build
constexpr int kAdcDelay = 0;
constexpr uint32_t kFlagDone = 1u << 0;
constexpr uint32_t kFlagErrors = 0x3FFEu;  // skipped, aborted and every error bit

// The pulse of the specification's accuracy section.
constexpr uint32_t kFill = 1500, kFlat = 300, kDecay = 1500;
constexpr int64_t kWHalfT = 23423913;       // E format
constexpr int64_t kFRe = 40210762, kFIm = 12438646;
constexpr int64_t kDetuneStart = 5397215;   // E format
constexpr int64_t kFillSlope = 58951981;    // LSB 2^-46
constexpr int64_t kFlatSlope = -147379953;
constexpr int kBaseShift = 11;

std::string i128(__int128 value) {
  if (value == 0) return "0";
  const bool neg = value < 0;
  unsigned __int128 mag = neg ? static_cast<unsigned __int128>(-value) : static_cast<unsigned __int128>(value);
  std::string text;
  while (mag > 0) {
    text.insert(text.begin(), static_cast<char>('0' + static_cast<int>(mag % 10)));
    mag /= 10;
  }
  return neg ? "-" + text : text;
}

using LlrfExpect = kudu_bench::ModelTick;

struct PulsePlan {
  std::string name;
  Descriptor desc;
  std::vector<TableEntry> tables;
  kudu_lsq::Cfg lsq;  // lands at this pulse's boundary
  uint64_t addr = 0;
  uint64_t status_base = 0;
  bool started = false, ended = false;
  uint64_t trig_cycle = 0;
  std::map<int, int64_t> dw;  // the detuning generator's value per sample index (model)
  std::vector<kudu::TickOut> mon;  // the model's monitor samples (+dump)
  bool have_record = false;
  kudu_lsq::Record record;    // kudu_lsq's record at its done_o
  uint64_t done_cycle = 0;
};

class Bench : public kudu_bench::LlrfBench<Vkudu_tb_lsq_bench> {
 public:
  Bench(VerilatedContext* ctx, uint32_t seed)
      : LlrfBench(ctx, seed, kudu_bench::LlrfPins{true, kStartDelay, kAdcDelay}, 4000000),
        llrf_model(kudu::Config{kDataW, kStateW}),
        lsq_model(kOrder) {}

  // Trigger mid-sample. The model chain takes kudu_lsq's boundary here: the
  // RTL's comes when busy_o rises a few cycles later, with no sample between.
  void trigger(PulsePlan& plan) {
    goto_mid();
    raise_trigger(plan.addr);
    plan.trig_cycle = cycle;
    running = &plan;
    lsq_shadow = plan.lsq;
    model_boundary_at = cycle;
    llrf_model.arm_pulse(plan.desc, plan.tables, static_cast<int>(std::max<uint32_t>(1, kStartDelay)));
  }

  // Waits until the emulator's field has decayed to zero (the model's output,
  // four ticks in a row): the next pulse starts from a cavity at rest, as the
  // identification of the fill assumes (v_0 = 0).
  void wait_rest(long max_ticks) {
    const long stop = model_ticks + max_ticks;
    int zero_ticks = 0;
    long seen = model_ticks;
    while (zero_ticks < 4) {
      if (model_ticks >= stop) throw std::runtime_error("the cavity did not come to rest");
      step();
      if (model_ticks != seen) {
        seen = model_ticks;
        zero_ticks = (last_emu_v == Cplx{}) ? zero_ticks + 1 : 0;
      }
    }
  }

  void wait_end(PulsePlan& plan) {
    const uint64_t stop = cycle + (kStartDelay + plan.desc.n_all() + 40ull) * div;
    while (!plan.ended) {
      if (cycle >= stop) throw std::runtime_error("pulse did not end");
      step();
    }
    run(3ull * div);
  }

  PulsePlan make_pulse(const std::string& name, int range_sel) {
    PulsePlan plan;
    plan.name = name;
    const uint32_t n_all = kFill + kFlat + kDecay;
    const Captures caps = alloc_captures(n_all);
    plan.status_base = alloc_status();

    // Feed-forward only: FF = 0.5 in fill and flattop; set point and GAIN unused.
    std::vector<Cplx> sp, gain_tab, ff;
    for (uint32_t index = 0; index < kFill + kFlat; ++index) {
      sp.push_back({0, 0});
      gain_tab.push_back({0, 0});
      ff.push_back({q_data(0.5), 0});
    }
    const uint64_t sp_base = place_table(sp);
    const uint64_t gain_base = place_table(gain_tab);
    const uint64_t ff_base = place_table(ff);

    Descriptor desc;
    desc.tag = host.new_tag();
    desc.fb_en = false;
    desc.ff_en = true;
    desc.cap_en = true;
    desc.det_emu = true;   // the detector takes the emulator
    desc.emu_ext = false;  // the emulator takes the controller's DAC value
    desc.pole_exact = false;  // Eq. (3) as the rows model it
    desc.fill_len = kFill;
    desc.flat_len = kFlat;
    desc.decay_len = kDecay;
    desc.sp_base = static_cast<uint32_t>(sp_base);
    desc.gain_base = static_cast<uint32_t>(gain_base);
    desc.ff_base = static_cast<uint32_t>(ff_base);
    desc.ucap_base = static_cast<uint32_t>(caps.ucap);
    desc.vcap_base = static_cast<uint32_t>(caps.vcap);
    desc.status_base = static_cast<uint32_t>(plan.status_base);
    desc.c = {int64_t{1} << (kDataW - 3), 0};
    desc.d = {int64_t{1} << (kDataW - 3), 0};
    desc.u0 = {0, 0};
    desc.f = {kFRe, kFIm};
    desc.w_half_t = kWHalfT;
    desc.detune_start = kDetuneStart;
    desc.fill_slope = kFillSlope;
    desc.flat_slope = kFlatSlope;
    desc.ub = {0, 0};
    desc.ub_start = 0;
    desc.ub_len = 0;
    plan.desc = desc;
    plan.addr = place_descriptor(desc);
    plan.tables = host.read_tables(desc);

    plan.lsq.enable = true;
    plan.lsq.range_sel = range_sel;
    plan.lsq.u_lag = 1;  // the row of sample k takes u_(k-1): kudu_llrf's v_k answers the drive before it
    plan.lsq.base_shift = kBaseShift;
    plan.lsq.win_start = 0;
    plan.lsq.win_len = 0;
    return plan;
  }

  // --- state ---------------------------------------------------------------
  static constexpr uint32_t kStartDelay = 3;
  kudu::Model llrf_model;
  kudu_lsq::Model lsq_model;
  kudu_lsq::Cfg lsq_shadow;

  PulsePlan* running = nullptr;
  PulsePlan* accumulating = nullptr;  // the pulse whose record kudu_lsq owes
  uint64_t model_boundary_at = ~0ull;

  long model_ticks = 0;
  Cplx last_emu_v;
  std::map<uint64_t, kudu_lsq::Sample> lsq_in;  // model monitor samples by their valid cycle

  long lsq_cycles = 0, lsq_dones = 0;
  int boundaries = 0;

 private:
  void drive_inputs() override {
    top->interlock_i = 0;
    top->lsq_cfg_i = kudu_lsq::pack_cfg(lsq_shadow);
  }

  // The model chain's tick: kudu_llrf's model on its own emulator; its monitor
  // sample goes to kudu_lsq's model at the specified valid cycle (the cycle
  // after the DAC update, ctrl_latency after the strobe).
  void model_tick() {
    kudu::TickIn in;  // det_emu: the ADC pin is not used
    LlrfExpect llrf;
    llrf.strobe = cycle;
    llrf.tick = model_ticks;
    llrf.out = llrf_model.tick(in);
    llrf.pulse_sample = llrf.out.role != kudu::Role::Idle;
    if (running != nullptr && llrf.out.role != kudu::Role::Idle && llrf.out.index >= 0) {
      running->dw[llrf.out.index] = llrf.out.dw;
    }
    last_emu_v = llrf.out.emu_v;
    llrf_q.push_back(llrf);
    if (llrf.out.mon_valid) {
      mon_q.push_back(llrf);
      if (running != nullptr) running->mon.push_back(llrf.out);
      kudu_lsq::Sample sample;
      sample.valid = true;
      sample.u_re = llrf.out.mon_u.re;
      sample.u_im = llrf.out.mon_u.im;
      sample.v_re = llrf.out.mon_v.re;
      sample.v_im = llrf.out.mon_v.im;
      sample.index = llrf.out.mon_index;
      sample.phase = llrf.out.mon_phase;
      sample.first = llrf.out.mon_first;
      sample.last = llrf.out.mon_last;
      lsq_in[cycle + kudu::ctrl_latency(kAdcDelay) + 1] = sample;
    }
    ++model_ticks;
  }

  void lsq_model_cycle() {
    kudu_lsq::CycleIn in;
    in.shadow = lsq_shadow;
    in.boundary = cycle == model_boundary_at;
    // kudu_llrf's busy_o falls only after its last monitor sample, when the
    // range is closed: the model chain keeps busy_i high.
    in.busy = true;
    auto found = lsq_in.find(cycle);
    if (found != lsq_in.end()) {
      in.mon = found->second;
      lsq_in.erase(found);
    }
    const kudu_lsq::CycleOut want = lsq_model.cycle(in);
    ++lsq_cycles;
    // The RTL against the model, every cycle: done_o and record_o.
    uint32_t words[kudu_lsq::kRecordWords];
    for (int word = 0; word < kudu_lsq::kRecordWords; ++word) words[word] = top->lsq_record_o[word];
    uint32_t want_words[kudu_lsq::kRecordWords];
    kudu_lsq::pack_record(want.record, want_words);
    bool same = true;
    for (int word = 0; word < kudu_lsq::kRecordWords; ++word) same = same && words[word] == want_words[word];
    if ((top->lsq_done_o != 0) != want.done) {
      error(std::string("kudu_lsq done_o ") + (top->lsq_done_o ? "1" : "0") + ", model " + (want.done ? "1" : "0"));
    }
    if (!same) error("kudu_lsq record_o differs from the model's");
    if (top->mon_valid_o || want.done) {
      if (kudu_lsq::unpack_cfg(top->lsq_active_o) != want.active) error("kudu_lsq active set differs from the model's");
    }
    if (top->lsq_done_o) {
      ++lsq_dones;
      if (accumulating == nullptr) {
        error("kudu_lsq done_o with no pulse owed");
      } else {
        accumulating->have_record = true;
        accumulating->record = kudu_lsq::unpack_record(words);
        accumulating->done_cycle = cycle;
        accumulating = nullptr;
      }
    }
  }

  void monitor() override {
    if (top->adc_strobe_o) {
      if (seen_strobe && cycle - last_strobe != static_cast<uint64_t>(div)) error("adc_strobe_o period off");
      model_tick();
    }
    if (top->boundary_o) ++boundaries;

    check_dac_update();
    LlrfExpect want;
    if (check_monitor_sample(&want) && cycle != want.strobe + kudu::ctrl_latency(kAdcDelay) + 1) {
      error("monitor sample " + std::to_string(want.out.mon_index) + " not in the cycle after its DAC update");
    }

    lsq_model_cycle();

    const kudu_bench::BusyEdge edge = pulse_edge(running);
    if (edge == kudu_bench::BusyEdge::Rose) accumulating = running;
    if (edge == kudu_bench::BusyEdge::Fell) end_pulse(*running);
  }

  void end_pulse(PulsePlan& plan) {
    plan.ended = true;
    running = nullptr;
    const uint32_t flags = top->status_flags_o;
    if ((flags & kFlagDone) == 0 || (flags & kFlagErrors) != 0) {
      char text[96];
      std::snprintf(text, sizeof text, "pulse ended with status flags 0x%08x (done, no error expected)", flags);
      error(text);
    }
  }
};

void write_pulse(FILE* out, const PulsePlan& plan, bool dump) {
  const kudu_lsq::Record& rec = plan.record;
  std::fprintf(out, "PULSE %s range %d order %d\n", plan.name.c_str(), plan.lsq.range_sel, kOrder);
  std::fprintf(out, "PROG w_half_t %lld f_re %lld f_im %lld\n", static_cast<long long>(plan.desc.w_half_t),
               static_cast<long long>(plan.desc.f.re), static_cast<long long>(plan.desc.f.im));
  std::fprintf(out, "REC rows %d first_index %d base_shift %d u_lag %d range %d flags %d %d %d %d %d\n", rec.rows,
               rec.first_index, rec.base_shift, rec.u_lag, rec.range_sel, rec.aborted, rec.row_limit, rec.seq_err,
               rec.overrun, rec.base_clip);
  auto array = [&](const char* name, const __int128* values, int count) {
    std::fprintf(out, "SUM %s", name);
    for (int j = 0; j < count; ++j) std::fprintf(out, " %s", i128(values[j]).c_str());
    std::fprintf(out, "\n");
  };
  array("zz_p", rec.zz_p, kudu_lsq::kMaxOrder + 1);
  array("zz_pp", rec.zz_pp, kudu_lsq::kNumPairs);
  array("zz_q", rec.zz_q, kudu_lsq::kMaxOrder + 1);
  array("zz_r", rec.zz_r, kudu_lsq::kMaxOrder + 1);
  array("zv_x", rec.zv_x, kudu_lsq::kMaxOrder + 1);
  array("zz_u", &rec.zz_u, 1);
  array("zv_s", &rec.zv_s, 1);
  array("zv_g", &rec.zv_g, 1);
  array("zv_h", &rec.zv_h, 1);
  for (const auto& entry : plan.dw) std::fprintf(out, "DW %d %lld\n", entry.first, static_cast<long long>(entry.second));
  if (dump) {
    for (const kudu::TickOut& mon : plan.mon) {
      std::fprintf(out, "MON %d %d %lld %lld %lld %lld\n", mon.mon_index, mon.mon_phase, static_cast<long long>(mon.mon_u.re),
                   static_cast<long long>(mon.mon_u.im), static_cast<long long>(mon.mon_v.re),
                   static_cast<long long>(mon.mon_v.im));
    }
  }
  std::fprintf(out, "END\n");
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = kudu_bench::open_context(argc, argv);
  const uint32_t seed = kudu_bench::seed_plusarg(ctx.get());
  const char* out_arg = ctx->commandArgsPlusMatch("out=");
  const std::string out_path = (out_arg && *out_arg) ? std::string(out_arg).substr(5) : std::string("bench_lsq.rec");

  Bench bench(ctx.get(), seed);
  bool finished = false;
  PulsePlan decay_pulse, fill_pulse;
  try {
    bench.rst_n = false;
    bench.run(5);
    bench.rst_n = true;
    bench.run(3ull * bench.div);
    decay_pulse = bench.make_pulse("decay", kudu_lsq::kRangeDecay);
    bench.trigger(decay_pulse);
    bench.wait_end(decay_pulse);
    bench.wait_rest(12000);
    fill_pulse = bench.make_pulse("fill", kudu_lsq::kRangeFill);
    bench.trigger(fill_pulse);
    bench.wait_end(fill_pulse);
    bench.run(400);
    finished = true;
  } catch (const std::exception& failure) {
    std::printf("ERROR run stopped: %s\n", failure.what());
  }

  for (const std::string& violation : bench.mem.violations()) std::printf("ERROR AXI: %s\n", violation.c_str());
  if (bench.boundaries != 2) bench.error("boundary strobes: " + std::to_string(bench.boundaries) + ", expected 2");
  if (!bench.mon_q.empty()) bench.error(std::to_string(bench.mon_q.size()) + " monitor samples never shown");
  if (bench.lsq_dones != 2) bench.error("kudu_lsq done strobes: " + std::to_string(bench.lsq_dones) + ", expected 2");
  for (const PulsePlan* plan : {&decay_pulse, &fill_pulse}) {
    if (!plan->have_record) {
      bench.error("no kudu_lsq record for the " + plan->name + " pulse");
      continue;
    }
    const kudu_lsq::Record& rec = plan->record;
    if (rec.aborted || rec.row_limit || rec.seq_err || rec.overrun || rec.base_clip) {
      bench.error("kudu_lsq record of the " + plan->name + " pulse has a flag set");
    }
    std::printf("MEASURED lsq_%s_rows=%d (first row k = %d, done %llu cycles after the trigger)\n", plan->name.c_str(),
                rec.rows, rec.first_index, static_cast<unsigned long long>(plan->done_cycle - plan->trig_cycle));
  }
  // Rows expected from the range rules with u_lag = 1: decay rows k = 1801 ..
  // 3299 (sample 1800's u is the last flattop drive), fill rows k = 1 .. 1500
  // (sample 0 opens the pulse; row 1501's u is the first flattop drive).
  if (decay_pulse.have_record && decay_pulse.record.rows != static_cast<int>(kDecay) - 1) {
    bench.error("decay rows " + std::to_string(decay_pulse.record.rows));
  }
  if (fill_pulse.have_record && fill_pulse.record.rows != static_cast<int>(kFill)) {
    bench.error("fill rows " + std::to_string(fill_pulse.record.rows));
  }
  if (FILE* out = std::fopen(out_path.c_str(), "w")) {
    const bool dump = ctx->commandArgsPlusMatch("dump")[0] != '\0';
    if (decay_pulse.have_record) write_pulse(out, decay_pulse, dump);
    if (fill_pulse.have_record) write_pulse(out, fill_pulse, dump);
    std::fclose(out);
  } else {
    bench.error("cannot write " + out_path);
  }
  const int errors = bench.errors + bench.mem.violation_count();
  const bool real = finished && bench.dac_checked > 6000 && bench.mon_checked > 6000 && bench.lsq_dones == 2;
  const bool pass = errors == 0 && real && !ctx->gotError();
  std::printf("RESULT %s bench_lsq (chain): dac_samples=%ld monitor_samples=%ld lsq_cycles=%ld lsq_records=%ld "
              "errors=%d cycles=%llu\n",
              pass ? "PASS" : "FAIL", bench.dac_checked, bench.mon_checked, bench.lsq_cycles, bench.lsq_dones, errors,
              static_cast<unsigned long long>(bench.cycle));
  bench.top->final();
  kudu_cov::write();
  return pass ? 0 : 1;
}
