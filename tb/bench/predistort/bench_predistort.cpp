// Bench run of kudu_predistort with kudu_llrf: DAC pins -> kudu_predistort -> C++
// klystron (Saleh's AM/AM and AM/PM) -> ext_drive pins into the emulator, closed
// loop, beside the bit-true chain kudu::Model -> kudu_pd::predistort -> the same
// klystron, compared block by block each sample. Flattop field error against the
// set point with the predistorter in bypass and with the inverse table.
#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkudu_bench_predistort.h"
#include "axi_mem.h"
#include "bench_plant.h"
#include "coverage_write.h"
#include "host.h"
#include "kudu_model.h"
#include "kudu_predistort_model.h"
#include "llrf_bench.h"
#include "unit_bench.h"

namespace {

using kudu::Cplx;
using kudu_tb::AxiMem;
using kudu_tb::AxiSlaveOut;
using kudu_tb::Host;

constexpr int kDataW = 18;
constexpr int kStateW = 32;
constexpr int kSampleDiv = 128;  // the build's SAMPLE_DIV (test.mk passes the same)
constexpr int kDepth = 256;
constexpr int kCtrlLatency = 18;  // strobe to DAC update at adc_delay 0 (kudu_llrf 6.3)
constexpr int kPdLatencyLimit = 12;
using kudu_bench::kFullScale;
constexpr long kWatchdogCycles = 600000;
constexpr int kStartDelay = 2;
// No interrupt, default AXI attributes, the ADC taken in the strobe cycle.
const kudu_bench::LlrfPins kLlrfPins{false, kStartDelay, 0, 0, 0, 0, 0};

// Cavity and controller settings of the bench (per sample, T = one tick).
constexpr double kWHalfT = 1.0 / 32;       // emulator bandwidth, omega_half * T
constexpr double kF = 0.0293;              // drive coupling F (real)
constexpr double kFillDrive = 0.42;        // FF in fill, full-scale units
constexpr int kFillLen = 60;
constexpr int kFlatLen = 150;
constexpr int kDecayLen = 300;
constexpr double kGain = 2.0;              // loop gain, real
const double kFlatDrive = kFillDrive * (1.0 - std::pow(1.0 - kWHalfT, kFillLen));

using kudu_bench::clamp_bits;
using kudu_bench::kSalehAlphaA;
using kudu_bench::klystron;

int64_t sext(uint64_t raw, int width) { return kudu::sign_extend(raw, width); }

// The inverse table for the klystron's small-signal gain, so the chain is linear with that gain
// up to the saturation point.
std::vector<kudu_pd::Pair> inverse_table() { return kudu_bench::inverse_table(kSalehAlphaA, kDepth); }

// Set point from an ideal chain in double precision (written here, not the
// bit-true model): FF only, a linear klystron of its small-signal gain, the
// emulator's first-order recursion, its IF up-conversion and the detector, with
// the one-sample delay of the external drive. sample0_tick is the tick index
// of the pulse's first sample since reset (its IF phase is that mod 4).
std::vector<Cplx> ideal_set_point(const std::vector<double>& ff, int n_tab, int n_all, uint64_t sample0_tick) {
  std::vector<Cplx> sp(n_tab);
  std::complex<double> v = 0.0;       // emulator state
  std::complex<double> v_out = 0.0;   // its output, the IF source for the next tick
  double prev_if = 0.0;               // the detector's history (previous tick's IF)
  double prev_drive = 0.0;            // u_(k-1): what the ext pins carry at update k
  for (int k = 0; k < n_all; ++k) {
    const int phase = static_cast<int>((sample0_tick + k) & 3);
    const double if_now = (phase == 0)   ? v_out.real()
                          : (phase == 1) ? -v_out.imag()
                          : (phase == 2) ? -v_out.real()
                                         : v_out.imag();
    std::complex<double> iq;
    switch (phase) {
      case 0: iq = {if_now, prev_if}; break;
      case 1: iq = {prev_if, -if_now}; break;
      case 2: iq = {-if_now, -prev_if}; break;
      default: iq = {-prev_if, if_now}; break;
    }
    prev_if = if_now;
    if (k < n_tab) sp[k] = {clamp_bits(iq.real() * kFullScale, kDataW), clamp_bits(iq.imag() * kFullScale, kDataW)};
    const double drive = (k < n_tab) ? kSalehAlphaA * prev_drive : 0.0;
    v = (k == 0 ? std::complex<double>(0.0) : v * (1.0 - kWHalfT)) + kF * drive;
    v_out = v;
    prev_drive = (k < n_tab) ? ff[k] : 0.0;
  }
  return sp;
}

struct TickObs {
  uint64_t strobe_cycle = 0;
  int updates = 0;
  Cplx dac, ext;
  uint64_t update_cycle = 0;
  int mons = 0;
  Cplx mon_u, mon_v;
  int mon_index = 0, mon_phase = 0;
  bool mon_first = false, mon_last = false;
  int pd_outs = 0;
  Cplx pd_out;
  uint64_t pd_cycle = 0;
};

struct PulseRun {
  std::string name;
  bool bypass = true;
  kudu::Descriptor desc;
  std::vector<Cplx> sp;
  uint64_t arm_after_tick = 0;  // the last tick before the trigger
  double err_sq_sum = 0;
  double err_max = 0;
  int flat_samples = 0;
  bool armed = false;
  bool armed_in_model = false;  // the model chain runs this pulse's settings
};

class Bench {
 public:
  Bench(VerilatedContext* ctx, kudu_unit::Checker& checker, uint32_t seed)
      : ctx_(ctx), top_(new Vkudu_bench_predistort{ctx}), checker_(checker), watchdog_(checker, kWatchdogCycles),
        mem_(kudu_bench::kMemBytes, seed * 7919u + 11u, 8), host_(mem_, seed * 104729u + 3u),
        model_(kudu::Config{kDataW, kStateW}), rng_(seed) {
    mem_.set_attrs(0, 0, 0, 0);
    inverse_.entry = inverse_table();
    inverse_.known.assign(kDepth, true);
    status_base_ = host_.alloc(64, 32);
    mem_.allow_writes(status_base_, status_base_ + 64);
  }

  kudu_unit::Checker& checker() { return checker_; }
  const std::vector<kudu_pd::Pair>& inverse_entries() const { return inverse_.entry; }
  uint64_t ticks() const { return ticks_seen_; }
  int pd_latency_min() const { return pd_lat_min_; }
  int pd_latency_max() const { return pd_lat_max_; }
  long compared() const { return compared_; }

  void reset(int cycles) {
    rst_n_ = false;
    for (int i = 0; i < cycles; ++i) step();
    mem_.reset();
    model_.reset();
    rst_n_ = true;
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step();
  }

  // Runs until the next strobe plus the given cycles.
  void to_tick_offset(int offset) {
    const uint64_t seen = ticks_seen_;
    while (ticks_seen_ == seen) step();
    run(offset);
  }

  // Writes the predistorter's shadow bank through its write port, one entry a
  // cycle, then commits.
  void write_pd_table(const std::vector<kudu_pd::Pair>& table) {
    for (int j = 0; j < kDepth; ++j) {
      pd_wr_valid_ = true;
      pd_wr_addr_ = j;
      pd_wr_data_ = kudu_pd::pack_entry(table[j], kDataW);
      step();
    }
    pd_wr_valid_ = false;
    pd_commit_ = true;
    step();
    pd_commit_ = false;
    checker_.expect(top_->pd_swap_pending_o, "the committed table waits for the boundary");
  }

  // One pulse: tables and descriptor placed, the predistorter's shadow bypass
  // set, the trigger raised mid-sample; runs to the end of the pulse.
  PulseRun& pulse(const std::string& name, bool bypass) {
    runs_.emplace_back();
    PulseRun& run = runs_.back();
    run.name = name;
    run.bypass = bypass;
    pd_bypass_ = bypass;
    to_tick_offset(kSampleDiv / 2);
    run.arm_after_tick = ticks_seen_ - 1;  // the tick whose window this is
    const uint64_t sample0_tick = run.arm_after_tick + kStartDelay;

    const int n_tab = kFillLen + kFlatLen;
    const int n_all = n_tab + kDecayLen;
    std::vector<double> ff(n_tab);
    for (int k = 0; k < n_tab; ++k) ff[k] = (k < kFillLen) ? kFillDrive : kFlatDrive;
    run.sp = ideal_set_point(ff, n_tab, n_all, sample0_tick);
    std::vector<Cplx> sp_tab(n_tab), gain_tab(n_tab), ff_tab(n_tab);
    for (int k = 0; k < n_tab; ++k) {
      sp_tab[k] = run.sp[k];
      gain_tab[k] = {clamp_bits(kGain * std::ldexp(1.0, kDataW - 9), kDataW), 0};
      ff_tab[k] = {clamp_bits(ff[k] * kFullScale, kDataW), 0};
    }
    kudu::Descriptor& desc = run.desc;
    desc.tag = host_.new_tag();
    desc.fb_en = true;
    desc.ff_en = true;
    desc.cap_en = false;
    desc.det_emu = true;
    desc.emu_ext = true;
    desc.pole_exact = false;
    desc.fill_len = kFillLen;
    desc.flat_len = kFlatLen;
    desc.decay_len = kDecayLen;
    desc.sp_base = static_cast<uint32_t>(host_.alloc(8ull * n_tab, 64));
    desc.gain_base = static_cast<uint32_t>(host_.alloc(8ull * n_tab, 64));
    desc.ff_base = static_cast<uint32_t>(host_.alloc(8ull * n_tab, 64));
    desc.ucap_base = static_cast<uint32_t>(host_.alloc(8ull * n_all, 64));
    desc.vcap_base = static_cast<uint32_t>(host_.alloc(8ull * n_all, 64));
    desc.status_base = static_cast<uint32_t>(status_base_);
    desc.c = {clamp_bits(std::ldexp(1.0, kDataW - 3), kDataW), 0};
    desc.d = desc.c;
    desc.u0 = {};
    desc.f = {clamp_bits(kF * std::ldexp(1.0, 34), 32), 0};
    desc.w_half_t = clamp_bits(kWHalfT * std::ldexp(1.0, 34), 32);
    host_.write_table(desc.sp_base, sp_tab);
    host_.write_table(desc.gain_base, gain_tab);
    host_.write_table(desc.ff_base, ff_tab);
    const uint64_t desc_addr = host_.alloc(128, 128);
    host_.place_descriptor(desc_addr, desc, cycle_);
    desc_addr_ = static_cast<uint32_t>(desc_addr);
    tables_ = host_.read_tables(desc);
    pending_run_ = &run;

    // The pin rule: the shadow settings are read at the boundary (busy rising).
    const int bank_before = top_->pd_active_bank_o;
    const bool pending_before = top_->pd_swap_pending_o;
    trig_ = true;
    trig_off_at_ = cycle_ + kudu_bench::kTrigHighCycles;
    uint64_t waited = 0;
    while (!top_->busy_o && waited < 64) {
      step();
      ++waited;
    }
    checker_.expect(top_->busy_o, "[%s] the trigger was taken", name.c_str());
    step();
    step();
    checker_.expect(top_->pd_active_bank_o == (pending_before ? 1 - bank_before : bank_before),
                    "[%s] the boundary swapped the predistorter's banks exactly when a table was pending",
                    name.c_str());
    checker_.expect(!top_->pd_swap_pending_o, "[%s] no swap pending after the boundary", name.c_str());
    while (top_->busy_o) step();
    run.armed = true;
    checker_.expect((top_->status_flags_o & 1u) != 0, "[%s] the pulse ran to its end (status flags %#x)",
                    name.c_str(), top_->status_flags_o);
    run_(4 * kSampleDiv);
    return run;
  }

  void finish_checks() {
    checker_.expect(mem_.violation_count() == 0, "AXI protocol: %d violations", mem_.violation_count());
    checker_.expect_no_rtl_errors(ctx_);
  }

 private:
  void run_(uint64_t cycles) { run(cycles); }

  void step() {
    watchdog_.tick();
    if (trig_ && cycle_ >= trig_off_at_) trig_ = false;
    const AxiSlaveOut& slave = mem_.drive(cycle_);
    apply_inputs(slave);
    top_->clk_i = 0;
    top_->eval();
    mem_.observe(cycle_, kudu_bench::read_axi_master(*top_), !rst_n_);
    if (rst_n_) monitor();
    top_->clk_i = 1;
    top_->eval();
    ctx_->timeInc(1);
    ++cycle_;
  }

  void apply_inputs(const AxiSlaveOut& slave) {
    const uint32_t mask = (1u << kDataW) - 1;
    top_->rst_ni = rst_n_;
    kudu_bench::drive_llrf_cfg(*top_, kLlrfPins, desc_addr_);
    top_->trig_i = trig_;
    top_->interlock_i = 0;
    top_->irq_ack_i = 0;
    top_->adc_data_i = 0;
    // The klystron between the predistorter's output and the ext_drive pins.
    const Cplx pd_out{sext(top_->pd_out_i_o, kDataW), sext(top_->pd_out_q_o, kDataW)};
    ext_ = klystron(pd_out);
    top_->ext_drive_i_i = static_cast<uint32_t>(ext_.re) & mask;
    top_->ext_drive_q_i = static_cast<uint32_t>(ext_.im) & mask;
    top_->pd_bypass_i = pd_bypass_;
    top_->pd_wr_valid_i = pd_wr_valid_;
    top_->pd_wr_addr_i = pd_wr_addr_;
    top_->pd_wr_data_i = pd_wr_data_;
    top_->pd_commit_i = pd_commit_;
    kudu_bench::drive_axi_slave(*top_, slave);
  }

  // Records what the RTL shows in this cycle into the current tick's window.
  void monitor() {
    if (top_->adc_strobe_o) {
      if (!ticks_.empty()) {
        if (ticks_.size() >= 1 && cycle_ != ticks_.back().strobe_cycle + kSampleDiv) {
          checker_.expect(false, "strobe at cycle %llu, %d cycles after the last",
                          static_cast<unsigned long long>(cycle_),
                          static_cast<int>(cycle_ - ticks_.back().strobe_cycle));
        }
        process_tick(ticks_.back());
        ticks_.clear();
      }
      TickObs obs;
      obs.strobe_cycle = cycle_;
      ticks_.push_back(obs);
      ++ticks_seen_;
      return;
    }
    if (ticks_.empty()) return;
    TickObs& obs = ticks_.back();
    if (top_->dac_update_o) {
      ++obs.updates;
      obs.update_cycle = cycle_;
      obs.dac = kudu_bench::dac_pins(*top_);
      obs.ext = ext_;
    }
    if (top_->mon_valid_o) {
      ++obs.mons;
      obs.mon_u = kudu_bench::mon_u_pins(*top_);
      obs.mon_v = kudu_bench::mon_v_pins(*top_);
      obs.mon_index = top_->mon_index_o;
      obs.mon_phase = top_->mon_phase_o;
      obs.mon_first = top_->mon_first_o;
      obs.mon_last = top_->mon_last_o;
    }
    if (top_->pd_out_valid_o) {
      ++obs.pd_outs;
      obs.pd_out = {sext(top_->pd_out_i_o, kDataW), sext(top_->pd_out_q_o, kDataW)};
      obs.pd_cycle = cycle_;
    }
  }

  // One tick of both chains: the bit-true models advance one sample, and each
  // RTL block's output of this tick is compared with its model's.
  void process_tick(const TickObs& obs) {
    const uint64_t tick = ticks_processed_++;
    kudu::TickIn in;
    in.adc = 0;
    in.ext = model_ext_;
    const kudu::TickOut out = model_.tick(in);

    // The predistorter's settings for this sample: a boundary in the window
    // of the trigger's tick lands after that tick's table read.
    PulseRun* owner = nullptr;
    for (PulseRun& run : runs_) {
      if (run.armed_in_model && tick > run.arm_after_tick) owner = &run;
    }
    const bool bypass = (owner == nullptr) || owner->bypass;
    kudu_pd::Pair pd_in{out.dac.re, out.dac.im};
    kudu_pd::Pair pd_model = pd_in;
    if (!bypass) {
      bool sat = false;
      bool defined = true;
      pd_model = kudu_pd::predistort(inverse_, pd_in, kudu_pd::Params{kDataW, kDepth}, &sat, &defined);
    }
    const Cplx pd_out{pd_model.re, pd_model.im};
    const Cplx ext_next = klystron(pd_out);

    checker_.set_cycle(static_cast<long>(obs.strobe_cycle));
    checker_.expect(obs.updates == 1 && obs.update_cycle == obs.strobe_cycle + kCtrlLatency,
                    "tick %llu: one DAC update %d cycles after the strobe (saw %d)",
                    static_cast<unsigned long long>(tick), kCtrlLatency, obs.updates);
    checker_.expect(obs.dac == out.dac, "tick %llu: kudu_llrf DAC (%lld, %lld), model (%lld, %lld)",
                    static_cast<unsigned long long>(tick), static_cast<long long>(obs.dac.re),
                    static_cast<long long>(obs.dac.im), static_cast<long long>(out.dac.re),
                    static_cast<long long>(out.dac.im));
    checker_.expect(obs.ext == in.ext, "tick %llu: klystron output on ext_drive (%lld, %lld), model chain (%lld, %lld)",
                    static_cast<unsigned long long>(tick), static_cast<long long>(obs.ext.re),
                    static_cast<long long>(obs.ext.im), static_cast<long long>(in.ext.re),
                    static_cast<long long>(in.ext.im));
    checker_.expect(obs.pd_outs == 1, "tick %llu: one predistorter output strobe (saw %d)",
                    static_cast<unsigned long long>(tick), obs.pd_outs);
    if (obs.pd_outs == 1 && obs.updates == 1) {
      const int latency = static_cast<int>(obs.pd_cycle - obs.update_cycle);
      pd_lat_min_ = std::min(pd_lat_min_, latency);
      pd_lat_max_ = std::max(pd_lat_max_, latency);
    }
    checker_.expect(obs.pd_out == pd_out, "tick %llu: kudu_predistort out (%lld, %lld), model (%lld, %lld)",
                    static_cast<unsigned long long>(tick), static_cast<long long>(obs.pd_out.re),
                    static_cast<long long>(obs.pd_out.im), static_cast<long long>(pd_out.re),
                    static_cast<long long>(pd_out.im));
    checker_.expect((obs.mons == 1) == out.mon_valid && obs.mons <= 1,
                    "tick %llu: monitor valid %d, model %d", static_cast<unsigned long long>(tick), obs.mons,
                    out.mon_valid);
    if (obs.mons == 1 && out.mon_valid) {
      checker_.expect(obs.mon_v == out.mon_v && obs.mon_u == out.mon_u && obs.mon_index == out.mon_index &&
                          obs.mon_phase == out.mon_phase && obs.mon_first == out.mon_first &&
                          obs.mon_last == out.mon_last,
                      "tick %llu: monitor v (%lld, %lld) index %d phase %d, model v (%lld, %lld) index %d phase %d",
                      static_cast<unsigned long long>(tick), static_cast<long long>(obs.mon_v.re),
                      static_cast<long long>(obs.mon_v.im), obs.mon_index, obs.mon_phase,
                      static_cast<long long>(out.mon_v.re), static_cast<long long>(out.mon_v.im), out.mon_index,
                      out.mon_phase);
      ++compared_;
      // The flattop field error against the set point, from the RTL's monitor.
      if (obs.mon_phase == 2 && owner != nullptr && obs.mon_index < static_cast<int>(owner->sp.size())) {
        PulseRun& run = *owner;
        const Cplx& sp = run.sp[obs.mon_index];
        const double err = std::hypot(static_cast<double>(obs.mon_v.re - sp.re),
                                      static_cast<double>(obs.mon_v.im - sp.im));
        run.err_sq_sum += err * err;
        run.err_max = std::max(run.err_max, err);
        ++run.flat_samples;
      }
    }
    ++compared_;

    // Arm the model's pulse after the last tick before its trigger.
    for (PulseRun& run : runs_) {
      if (tick == run.arm_after_tick && &run == pending_run_) {
        model_.clear_stats();
        model_.arm_pulse(run.desc, tables_, kStartDelay);
        run.armed_in_model = true;
      }
    }
    model_ext_ = ext_next;
  }

  VerilatedContext* ctx_;
  std::unique_ptr<Vkudu_bench_predistort> top_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
  AxiMem mem_;
  Host host_;
  kudu::Model model_;
  std::mt19937 rng_;
  kudu_pd::Bank inverse_;
  uint64_t cycle_ = 0;
  bool rst_n_ = false;
  bool trig_ = false;
  uint64_t trig_off_at_ = 0;
  uint32_t desc_addr_ = 0;
  uint64_t status_base_ = 0;
  bool pd_bypass_ = true;
  bool pd_wr_valid_ = false;
  uint32_t pd_wr_addr_ = 0;
  uint64_t pd_wr_data_ = 0;
  bool pd_commit_ = false;
  Cplx ext_;
  Cplx model_ext_;
  std::vector<kudu::TableEntry> tables_;
  std::vector<TickObs> ticks_;
  std::deque<PulseRun> runs_;
  PulseRun* pending_run_ = nullptr;
  uint64_t ticks_seen_ = 0;
  uint64_t ticks_processed_ = 0;
  int pd_lat_min_ = 1 << 30;
  int pd_lat_max_ = -1;
  long compared_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  kudu_cov::arm(ctx.get());
  kudu_unit::Checker checker("bench_predistort");
  checker.set_kind_cap(4);
  const uint32_t seed = static_cast<uint32_t>(kudu_unit::plusarg_u64(ctx.get(), "+seed", 61));
  Bench bench(ctx.get(), checker, seed);

  bench.reset(8);
  bench.run(3 * kSampleDiv);

  // Pulse 1: predistorter in bypass (no table has been swapped in yet).
  PulseRun& bypass = bench.pulse("bypass", true);
  // The inverse table goes in between the pulses and swaps in at the next boundary.
  bench.write_pd_table(bench.inverse_entries());
  PulseRun& inverse = bench.pulse("inverse", false);
  bench.finish_checks();

  const double rms_bypass = bypass.flat_samples ? std::sqrt(bypass.err_sq_sum / bypass.flat_samples) : -1;
  const double rms_inverse = inverse.flat_samples ? std::sqrt(inverse.err_sq_sum / inverse.flat_samples) : -1;
  checker.expect(bypass.flat_samples == kFlatLen && inverse.flat_samples == kFlatLen,
                 "every flattop sample measured (%d, %d of %d)", bypass.flat_samples, inverse.flat_samples, kFlatLen);
  checker.expect(rms_inverse >= 0 && rms_inverse < rms_bypass,
                 "flattop error with the inverse table (%.1f LSB rms) below bypass (%.1f LSB rms)", rms_inverse,
                 rms_bypass);
  const bool latency_ok = bench.pd_latency_max() >= 0 && bench.pd_latency_max() <= kPdLatencyLimit &&
                          bench.pd_latency_min() == bench.pd_latency_max();
  checker.expect(latency_ok, "dac_update_o to predistorter output: %d to %d cycles (limit %d)",
                 bench.pd_latency_min(), bench.pd_latency_max(), kPdLatencyLimit);
  std::printf("MEASURED flattop_err_rms_bypass_lsb=%.2f\n", rms_bypass);
  std::printf("MEASURED flattop_err_rms_inverse_lsb=%.2f\n", rms_inverse);
  std::printf("MEASURED flattop_err_max_bypass_lsb=%.2f\n", bypass.err_max);
  std::printf("MEASURED flattop_err_max_inverse_lsb=%.2f\n", inverse.err_max);
  std::printf("MEASURED dac_to_predistort_cycles=%d (target <= %d)\n", bench.pd_latency_max(), kPdLatencyLimit);
  std::printf("MEASURED bench_predistort_ticks=%llu compared=%ld\n", static_cast<unsigned long long>(bench.ticks()),
              bench.compared());
  return checker.finish();
}
