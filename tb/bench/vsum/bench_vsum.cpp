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
#include "coverage_write.h"
#include "host.h"
#include "kudu_model.h"
#include "kudu_vsum_model.h"

using kudu::Cplx;
using kudu::Descriptor;
using kudu::TableEntry;
using kudu_tb::AxiMasterOut;
using kudu_tb::AxiMem;
using kudu_tb::AxiSlaveOut;
using kudu_tb::Host;

namespace {

constexpr int kDataW = 18;
constexpr int kStateW = 32;
constexpr int kNumCh = kudu_vsum::kNumCh;
constexpr int kAdcDelay = kudu_vsum::kLatency;  // kudu_llrf takes the sum when it appears
constexpr int kMaxStrobeToDac = 32;
constexpr int kMaxStrobeToIf = 14;
constexpr int kTrigHighCycles = 6;
constexpr int kBusyRiseLimit = 12;
constexpr uint64_t kMemBytes = 4ull << 20;
constexpr int kProbeFrac = 16;  // probe gain, Q2.16
constexpr double kTwoPi = 6.283185307179586;
constexpr int64_t kPlantWHalfT = 257698038;  // omega_half*T = 0.015, E format
constexpr uint32_t kFlagDone = 1u << 0;
constexpr uint32_t kFlagErrors = 0x3FFEu;     // skipped, aborted and every error bit
constexpr uint32_t kFlagSaturated = 1u << 15;
constexpr double kCalErrorBoundLsb = 16.0;    // sanity bound on the calibrated sum
constexpr int kSettleSamples = 20;            // flattop samples left to the fill's transient

int64_t sext(uint64_t raw, int width) { return kudu_vsum::sign_extend(raw, width); }

int64_t clamp_bits(double value, int width) {
  const double hi = std::ldexp(1.0, width - 1) - 1;
  const double lo = -std::ldexp(1.0, width - 1);
  return static_cast<int64_t>(std::max(lo, std::min(hi, std::floor(value + 0.5))));
}
int64_t q_data(double value) { return clamp_bits(value * std::ldexp(1.0, kDataW - 1), kDataW); }
int64_t q_cal(double value) { return clamp_bits(value * std::ldexp(1.0, kDataW - 3), kDataW); }
int64_t q_gain(double value) { return clamp_bits(value * std::ldexp(1.0, kDataW - 9), kDataW); }
int64_t e_fmt(double value) { return clamp_bits(value * std::ldexp(1.0, 34), 32); }
Cplx c_data(std::complex<double> value) { return {q_data(value.real()), q_data(value.imag())}; }
Cplx c_efmt(std::complex<double> value) { return {e_fmt(value.real()), e_fmt(value.imag())}; }

// One cavity probe: p = G * v + o (G in Q2.16, o in Q1.17), as an IF stream.
struct Probe {
  int64_t gain_re = 0, gain_im = 0;
  int64_t off_re = 0, off_im = 0;
};

// The probes' IF samples for one tick from the plant's field v (Q1.17).
void make_probes(const Probe probes[kNumCh], const Cplx& field, int phase, int64_t out[kNumCh]) {
  for (int c = 0; c < kNumCh; ++c) {
    const __int128 re = static_cast<__int128>(probes[c].gain_re) * field.re -
                        static_cast<__int128>(probes[c].gain_im) * field.im;
    const __int128 im = static_cast<__int128>(probes[c].gain_re) * field.im +
                        static_cast<__int128>(probes[c].gain_im) * field.re;
    const int64_t p_re =
        kudu_vsum::sat_to(kudu_vsum::round_half_up(re, kProbeFrac) + probes[c].off_re, kDataW, nullptr);
    const int64_t p_im =
        kudu_vsum::sat_to(kudu_vsum::round_half_up(im, kProbeFrac) + probes[c].off_im, kDataW, nullptr);
    out[c] = kudu_vsum::upconvert(p_re, p_im, phase, kDataW);
  }
}

// The calibration set that undoes the probes: K_c = 1 / (n G_c), B = -sum K_c o_c.
kudu_vsum::Set calibration(const Probe probes[kNumCh], uint32_t ch_en) {
  kudu_vsum::Set set;
  set.ch_en = ch_en;
  int enabled = 0;
  for (int c = 0; c < kNumCh; ++c) enabled += (ch_en >> c) & 1u;
  std::complex<double> offset(0.0, 0.0);
  for (int c = 0; c < kNumCh; ++c) {
    const std::complex<double> gain(std::ldexp(static_cast<double>(probes[c].gain_re), -kProbeFrac),
                                    std::ldexp(static_cast<double>(probes[c].gain_im), -kProbeFrac));
    const std::complex<double> coef = 1.0 / (gain * static_cast<double>(std::max(enabled, 1)));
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

struct LlrfExpect {
  uint64_t strobe = 0;
  long tick = 0;
  kudu::TickOut out;
  bool pulse_sample = false;  // fill, flattop or decay: adc_delay is the pulse's
};

struct PulsePlan {
  Descriptor desc;
  std::vector<TableEntry> tables;
  uint64_t status_base = 0;
  uint64_t addr = 0;
  kudu_vsum::Set vsum_set;  // lands at this pulse's boundary
  bool started = false, ended = false;
  uint64_t trig_cycle = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* ctx, uint32_t seed)
      : ctx_(ctx),
        top(new Vkudu_tb_vsum_bench{ctx}),
        mem(kMemBytes, seed * 7919u + 11u, 8),
        host(mem, seed * 104729u + 3u),
        llrf_model(kudu::Config{kDataW, kStateW}),
        vsum_model(kDataW),
        plant_rtl(kudu::Config{kDataW, kStateW}),
        plant_model(kudu::Config{kDataW, kStateW}),
        rng(seed) {}

  void error(const std::string& what) {
    ++errors;
    if (errors <= 25) std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle), what.c_str());
  }

  // ---------------------------------------------------------------------------
  // One clock cycle (inputs, AXI slave, observation, rising edge)
  // ---------------------------------------------------------------------------
  void step() {
    if (cycle >= watchdog_limit) {
      error("watchdog: the run passed its budget of " + std::to_string(watchdog_limit) + " cycles");
      throw std::runtime_error("watchdog");
    }
    if (trig && cycle >= trig_off_at) trig = false;
    irq_ack = ack_pending && cycle == ack_at;
    if (irq_ack) ack_pending = false;
    host.tick(cycle);
    const AxiSlaveOut& slave = mem.drive(cycle);
    apply_inputs(slave);
    top->clk_i = 0;
    top->eval();
    mem.observe(cycle, read_master(), !rst_n);
    monitor();
    top->clk_i = 1;
    top->eval();
    ctx_->timeInc(1);
    ++cycle;
    if (ctx_->gotError() || ctx_->gotFinish()) {
      error("RTL assertion failed or $stop/$finish reached (see above)");
      throw std::runtime_error("RTL assertion");
    }
  }

  void run(uint64_t cycles) {
    for (uint64_t count = 0; count < cycles; ++count) step();
  }

  // ---------------------------------------------------------------------------
  // Pulses
  // ---------------------------------------------------------------------------
  void goto_mid() {
    const uint64_t stop = cycle + 3ull * div;
    while (!(seen_strobe && cycle == last_strobe + div / 2)) {
      if (cycle >= stop) throw std::runtime_error("no strobe");
      step();
    }
  }

  // Trigger mid-sample: the boundary (busy_o rising) and the pulse's arming
  // come before the next tick, so the model chain takes them here.
  void trigger(PulsePlan& plan) {
    goto_mid();
    cfg_desc_addr = static_cast<uint32_t>(plan.addr);
    mem.set_attrs(kRdCache, kRdProt, kWrCache, kWrProt);
    plan.trig_cycle = cycle;
    trig = true;
    trig_off_at = cycle + kTrigHighCycles;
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
    const uint64_t cap_bytes = 8ull * (n_all + 8);
    const uint64_t ucap = host.alloc(cap_bytes, 64);
    const uint64_t vcap = host.alloc(cap_bytes, 64);
    plan.status_base = host.alloc(32, 32);
    mem.allow_writes(ucap, ucap + cap_bytes);
    mem.allow_writes(vcap, vcap + cap_bytes);
    mem.allow_writes(plan.status_base, plan.status_base + 32);
    host.fill_canary(ucap, n_all + 8);
    host.fill_canary(vcap, n_all + 8);
    host.fill_canary(plan.status_base, Host::kStatusWords);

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
    const uint64_t bytes = 8ull * std::max<size_t>(sp.size(), 1);
    const uint64_t sp_base = host.alloc(bytes, 8);
    const uint64_t gain_base = host.alloc(bytes, 8);
    const uint64_t ff_base = host.alloc(bytes, 8);
    host.write_table(sp_base, sp);
    host.write_table(gain_base, gain_tab);
    host.write_table(ff_base, ff);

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
    desc.ucap_base = static_cast<uint32_t>(ucap);
    desc.vcap_base = static_cast<uint32_t>(vcap);
    desc.status_base = static_cast<uint32_t>(plan.status_base);
    desc.c = {q_cal(1.0), 0};  // the sum is already calibrated
    desc.d = {q_cal(1.0), 0};
    desc.u0 = {0, 0};
    desc.f = plant_f;
    desc.w_half_t = kPlantWHalfT;
    plan.desc = desc;
    plan.addr = host.alloc(128, 128);
    host.place_descriptor(plan.addr, desc, cycle);
    plan.tables = host.read_tables(desc);
    return plan;
  }

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  static constexpr uint32_t kStartDelay = 3;
  static constexpr uint32_t kRdCache = 0x3, kRdProt = 0x2, kWrCache = 0x3, kWrProt = 0x2;

  VerilatedContext* ctx_;
  std::unique_ptr<Vkudu_tb_vsum_bench> top;
  AxiMem mem;
  Host host;
  kudu::Model llrf_model;
  kudu_vsum::Model vsum_model;
  kudu::Emulator plant_rtl, plant_model;
  Descriptor plant;  // the cavity: w_half_t and f
  Cplx plant_f;
  int64_t plant_dw = 0;
  Probe probes[kNumCh];
  kudu_vsum::Set vsum_shadow;
  std::mt19937 rng;

  int div = 128;
  uint64_t cycle = 0;
  uint64_t watchdog_limit = 400000;
  bool rst_n = false;
  bool trig = false;
  uint64_t trig_off_at = 0;
  bool irq_ack = false, ack_pending = false, irq_prev = false;
  uint64_t ack_at = 0;
  uint32_t cfg_desc_addr = 0;
  PulsePlan* running = nullptr;
  bool busy_prev = false;

  bool seen_strobe = false;
  uint64_t last_strobe = 0;
  long rtl_ticks = 0, model_ticks = 0;
  int64_t ch_data[kNumCh] = {};
  Cplx model_dac_prev;
  bool trace = false;
  bool delay_loaded = false;  // a trigger has loaded kudu_llrf's adc_delay
  int64_t prev_if_out = 0;
  std::deque<VsumExpect> vsum_q;
  std::deque<LlrfExpect> llrf_q;
  std::deque<LlrfExpect> mon_q;

  int errors = 0;
  long vsum_checked = 0, dac_checked = 0, mon_checked = 0, probe_checked = 0;
  int strobe_to_if_min = 1 << 30, strobe_to_if_max = -1;
  int strobe_to_dac_min = 1 << 30, strobe_to_dac_max = -1;
  double cal_error_max = 0.0;      // flattop, calibrated sum against the plant field, LSB
  double flat_error_max = 0.0;     // flattop, plant field against the set point, LSB
  int boundaries = 0;

 private:
  void apply_inputs(const AxiSlaveOut& slave) {
    top->rst_ni = rst_n;
    top->cfg_enable_i = 1;
    top->cfg_irq_en_i = 1;
    top->cfg_desc_addr_i = cfg_desc_addr;
    top->cfg_start_delay_i = kStartDelay;
    top->cfg_rd_cache_i = kRdCache;
    top->cfg_rd_prot_i = kRdProt;
    top->cfg_wr_cache_i = kWrCache;
    top->cfg_wr_prot_i = kWrProt;
    top->cfg_adc_delay_i = kAdcDelay;
    top->trig_i = trig;
    top->interlock_i = 0;
    top->irq_ack_i = irq_ack;
    top->sat_clear_i = 0;
    uint32_t words[kudu_vsum::kCfgWords];
    kudu_vsum::pack_cfg(vsum_shadow, words);
    for (int word = 0; word < kudu_vsum::kCfgWords; ++word) top->vsum_cfg_i[word] = words[word];
    drive_channels();
    top->aw_ready_i = slave.aw_ready;
    top->w_ready_i = slave.w_ready;
    top->b_valid_i = slave.b_valid;
    top->b_id_i = slave.b_id;
    top->b_resp_i = slave.b_resp;
    top->ar_ready_i = slave.ar_ready;
    top->r_valid_i = slave.r_valid;
    top->r_id_i = slave.r_id;
    top->r_data_i = slave.r_data;
    top->r_resp_i = slave.r_resp;
    top->r_last_i = slave.r_last;
  }

  void drive_channels() {
    uint32_t words[5] = {0, 0, 0, 0, 0};
    for (int c = 0; c < kNumCh; ++c) {
      const uint64_t raw = static_cast<uint64_t>(ch_data[c]) & ((1u << kDataW) - 1);
      for (int bit = 0; bit < kDataW; ++bit) {
        const int pos = c * kDataW + bit;
        if ((raw >> bit) & 1u) words[pos / 32] |= 1u << (pos % 32);
      }
    }
    for (int word = 0; word < 5; ++word) top->ch_data_i[word] = words[word];
  }

  AxiMasterOut read_master() const {
    AxiMasterOut master;
    master.aw_valid = top->aw_valid_o;
    master.aw_id = top->aw_id_o;
    master.aw_addr = top->aw_addr_o;
    master.aw_len = top->aw_len_o;
    master.aw_size = top->aw_size_o;
    master.aw_burst = top->aw_burst_o;
    master.aw_lock = top->aw_lock_o;
    master.aw_cache = top->aw_cache_o;
    master.aw_prot = top->aw_prot_o;
    master.aw_qos = top->aw_qos_o;
    master.w_valid = top->w_valid_o;
    master.w_data = top->w_data_o;
    master.w_strb = top->w_strb_o;
    master.w_last = top->w_last_o;
    master.b_ready = top->b_ready_o;
    master.ar_valid = top->ar_valid_o;
    master.ar_id = top->ar_id_o;
    master.ar_addr = top->ar_addr_o;
    master.ar_len = top->ar_len_o;
    master.ar_size = top->ar_size_o;
    master.ar_burst = top->ar_burst_o;
    master.ar_lock = top->ar_lock_o;
    master.ar_cache = top->ar_cache_o;
    master.ar_prot = top->ar_prot_o;
    master.ar_qos = top->ar_qos_o;
    master.r_ready = top->r_ready_o;
    return master;
  }

  static int64_t lane(const uint32_t* words, int c) {
    uint64_t raw = 0;
    for (int bit = 0; bit < kDataW; ++bit) {
      const int pos = c * kDataW + bit;
      if ((words[pos / 32] >> (pos % 32)) & 1u) raw |= uint64_t{1} << bit;
    }
    return sext(raw, kDataW);
  }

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

  void monitor() {
    if (!rst_n) return;
    const bool strobe = top->adc_strobe_o;
    const bool busy = top->busy_o;

    if (strobe) {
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
      last_strobe = cycle;
      seen_strobe = true;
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

    if (top->dac_update_o) {
      if (llrf_q.empty()) {
        error("dac_update_o with no sample in flight");
      } else {
        const LlrfExpect want = llrf_q.front();
        llrf_q.pop_front();
        const int latency = static_cast<int>(cycle - want.strobe);
        if (want.pulse_sample) {
          strobe_to_dac_min = std::min(strobe_to_dac_min, latency);
          strobe_to_dac_max = std::max(strobe_to_dac_max, latency);
        }
        const Cplx dac{sext(top->dac_i_o, kDataW), sext(top->dac_q_o, kDataW)};
        ++dac_checked;
        if (dac != want.out.dac) {
          error("tick " + std::to_string(want.tick) + ": DAC (" + std::to_string(dac.re) + ", " +
                std::to_string(dac.im) + "), model (" + std::to_string(want.out.dac.re) + ", " +
                std::to_string(want.out.dac.im) + ")");
        }
      }
    }

    if (top->mon_valid_o) {
      if (mon_q.empty()) {
        error("kudu_llrf monitor sample the model does not have");
      } else {
        const LlrfExpect want = mon_q.front();
        mon_q.pop_front();
        const kudu::TickOut& out = want.out;
        const Cplx mon_u{sext(top->mon_u_i_o, kDataW), sext(top->mon_u_q_o, kDataW)};
        const Cplx mon_v{sext(top->mon_v_i_o, kDataW), sext(top->mon_v_q_o, kDataW)};
        ++mon_checked;
        if (mon_u != out.mon_u || mon_v != out.mon_v || static_cast<int>(top->mon_index_o) != out.mon_index ||
            static_cast<int>(top->mon_phase_o) != out.mon_phase || (top->mon_first_o != 0) != out.mon_first ||
            (top->mon_last_o != 0) != out.mon_last) {
          error("tick " + std::to_string(want.tick) + ": monitor sample " + std::to_string(top->mon_index_o) +
                " v (" + std::to_string(mon_v.re) + ", " + std::to_string(mon_v.im) + ") differs from the model's " +
                std::to_string(out.mon_index) + " v (" + std::to_string(out.mon_v.re) + ", " +
                std::to_string(out.mon_v.im) + ")");
        }
      }
    }

    // Pulse begin and end from busy_o; the status record against the model.
    if (running != nullptr) {
      if (!running->started) {
        if (busy) {
          running->started = true;
          if (!top->boundary_o) error("busy_o rose without the boundary strobe");
          if (cycle - running->trig_cycle > kBusyRiseLimit) error("busy_o rose late");
        } else if (cycle - running->trig_cycle > kBusyRiseLimit) {
          error("trigger not taken");
          throw std::runtime_error("trigger not taken");
        }
      } else if (!busy && busy_prev) {
        end_pulse(*running);
      }
    }
    const bool irq = top->irq_o;
    if (irq && !irq_prev) {
      ack_pending = true;
      ack_at = cycle + 3;
    }
    irq_prev = irq;
    busy_prev = busy;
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
      ok = ok && lane(top->vsum_ch_i_o.data(), c) == s.ch_i[c] && lane(top->vsum_ch_q_o.data(), c) == s.ch_q[c];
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
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  kudu_cov::arm(ctx.get());
  ctx->fatalOnError(false);
  const char* seed_arg = ctx->commandArgsPlusMatch("seed=");
  const uint32_t seed = (seed_arg && *seed_arg) ? static_cast<uint32_t>(std::stoul(std::string(seed_arg).substr(6))) : 1u;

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
