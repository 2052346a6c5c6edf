// Top-level harness of kudu-llrf: clocks kudu_tb_top against the AXI4 memory
// model and the host model, checks every pulse against the bit-true model, and
// measures the specification's targets. Each run is one case.
#include <verilated.h>

#include "coverage_write.h"

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vkudu_tb_top.h"
#include "axi_mem.h"
#include "host.h"
#include "kudu_model.h"
#include "scoreboard.h"

using kudu::Cplx;
using kudu::Descriptor;
using kudu::TableEntry;
using kudu_tb::AxiEvent;
using kudu_tb::AxiMasterOut;
using kudu_tb::AxiMem;
using kudu_tb::AxiSlaveOut;
using kudu_tb::Host;
using kudu_tb::Pulse;
using kudu_tb::PulseExpect;
using kudu_tb::Scoreboard;
using kudu_tb::StatusOut;
namespace flag = kudu_tb;

namespace {

constexpr int kDataW = 18;
constexpr int kStateW = 32;
constexpr int64_t kFullScale = int64_t{1} << (kDataW - 1);
constexpr uint64_t kMemBytes = 8ull << 20;
constexpr int kTrigHighCycles = 6;
constexpr int kBusyRiseLimit = 12;           // trigger to busy_o: synchronizer plus edge
constexpr int kMaxStrobeToDac = 32;          // specification target
constexpr int kInterlockZeroLimit = 2 + 4;   // two synchronizer flops, then at most 4 cycles
constexpr int kBusErrZeroLimit = 8;          // "0 at once" after an error response
constexpr int kIrqAfterStatusLimit = 8;      // status B response to irq_o
constexpr int kCyclesPerUs = 500;            // 500 MHz clock
constexpr int64_t kTeslaWHalfT = 23423913;   // omega_half*T = 1.3635e-3 in E format
constexpr double kTwoPi = 6.283185307179586;

int64_t sext(uint64_t raw, int width) {
  const uint64_t mask = (uint64_t{1} << width) - 1;
  const uint64_t sign = uint64_t{1} << (width - 1);
  const uint64_t value = raw & mask;
  return static_cast<int64_t>((value ^ sign)) - static_cast<int64_t>(sign);
}

int64_t clamp_bits(double value, int width) {
  const double hi = std::ldexp(1.0, width - 1) - 1;
  const double lo = -std::ldexp(1.0, width - 1);
  return static_cast<int64_t>(std::max(lo, std::min(hi, std::floor(value + 0.5))));
}
// Number formats of specification section 6.
int64_t q_data(double value) { return clamp_bits(value * std::ldexp(1.0, kDataW - 1), kDataW); }
int64_t q_cal(double value) { return clamp_bits(value * std::ldexp(1.0, kDataW - 3), kDataW); }
int64_t q_gain(double value) { return clamp_bits(value * std::ldexp(1.0, kDataW - 9), kDataW); }
int64_t e_fmt(double value) { return clamp_bits(value * std::ldexp(1.0, 34), 32); }
int64_t slope_fmt(double value) { return clamp_bits(value * std::ldexp(1.0, 46), 32); }
Cplx c_data(std::complex<double> value) { return {q_data(value.real()), q_data(value.imag())}; }
Cplx c_cal(std::complex<double> value) { return {q_cal(value.real()), q_cal(value.imag())}; }
Cplx c_efmt(std::complex<double> value) { return {e_fmt(value.real()), e_fmt(value.imag())}; }

struct CaseFailed : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// Capture buffers and status slot of one pulse layout.
struct Buffers {
  uint64_t ucap = 0, vcap = 0, status = 0;
  uint32_t words = 0;
};

// Set-point, GAIN and FF tables in memory.
struct Tables {
  uint64_t sp = 0, gain = 0, ff = 0;
  uint32_t entries = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* ctx, uint32_t seed)
      : ctx_(ctx),
        top(new Vkudu_tb_top{ctx}),
        div(read_param(top.get(), 0)),
        max_samples(read_param(top.get(), 1)),
        burst_len(read_param(top.get(), 2)),
        mem(kMemBytes, seed * 7919u + 11u, burst_len),
        host(mem, seed * 104729u + 3u),
        sb(kudu::Config{kDataW, kStateW}, host, div),
        rng(seed) {
    adc_source = [](uint64_t) { return int64_t{0}; };
    ext_source = [](uint64_t) { return Cplx{}; };
  }

  static int read_param(Vkudu_tb_top* dut, int which) {
    dut->rst_ni = 0;
    dut->clk_i = 0;
    dut->eval();
    if (which == 0) return static_cast<int>(dut->param_sample_div_o);
    if (which == 1) return static_cast<int>(dut->param_max_samples_o);
    return static_cast<int>(dut->param_burst_len_o);
  }

  // ---------------------------------------------------------------------------
  // Clocking
  // ---------------------------------------------------------------------------
  void step() {
    if (cycle >= watchdog_limit) {
      sb.error(cycle, "watchdog: the case ran past its budget of " +
                          std::to_string(watchdog_limit) + " cycles");
      throw CaseFailed("watchdog");
    }
    prepare_inputs();
    const int landed = host.tick(cycle);
    if (landed > 0) on_host_writes();
    const AxiSlaveOut& slave = mem.drive(cycle);
    apply_inputs(slave);
    top->clk_i = 0;
    top->eval();
    AxiMasterOut master = read_master();
    mem.observe(cycle, master, !rst_n);
    for (const AxiEvent& event : mem.events()) on_axi_event(event);
    monitor();
    top->clk_i = 1;
    top->eval();
    ctx_->timeInc(1);
    ++cycle;
    if (ctx_->gotError() || ctx_->gotFinish()) {
      sb.error(cycle, "RTL assertion failed or $stop/$finish reached (see above)");
      throw CaseFailed("RTL assertion");
    }
  }

  void run(uint64_t cycles) {
    for (uint64_t count = 0; count < cycles; ++count) step();
  }

  void run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
    const uint64_t stop = cycle + limit;
    while (!done()) {
      if (cycle >= stop) {
        sb.error(cycle, "watchdog: " + what + " not reached within " + std::to_string(limit) +
                            " cycles");
        throw CaseFailed("watchdog");
      }
      step();
    }
  }

  // The next cycle to simulate is the middle of a sample period.
  void goto_mid() {
    run_until([&] { return seen_strobe && cycle == last_strobe + div / 2; }, 3ull * div,
              "mid-sample");
  }

  void goto_sample_mid(const Pulse& pulse, uint32_t index) {
    const uint64_t target = pulse.first_tick_cycle + static_cast<uint64_t>(index) * div + div / 2;
    run_until([&] { return cycle >= target; }, target + 10 - std::min(target, cycle), "sample");
  }

  // ---------------------------------------------------------------------------
  // Block reset
  // ---------------------------------------------------------------------------
  void reset_block(int cycles) {
    rst_n = false;
    mem.reset();
    sb.on_block_reset();
    if (running != nullptr) running->cut_by_reset = true;
    running = nullptr;
    last_ended = nullptr;
    ack_pending = false;
    irq_ack = false;
    trig = false;
    interlock = false;
    seen_strobe = false;
    run(cycles);
    rst_n = true;
    irq_prev = false;
    busy_prev = false;
  }

  // ---------------------------------------------------------------------------
  // Pulses
  // ---------------------------------------------------------------------------
  Pulse& trigger(const PulseExpect& expect) {
    goto_mid();
    if (running != nullptr) throw std::logic_error("trigger while a pulse runs");
    // The block samples cfg_i at this trigger; the AXI attributes must follow it.
    mem.set_attrs(cfg.rd_cache, cfg.rd_prot, cfg.wr_cache, cfg.wr_prot);
    Pulse& pulse =
        sb.on_trigger(cycle, last_strobe, cfg.start_delay, cfg.desc_addr, cfg.irq_en, expect);
    pulse.ar_before = mem.ar_total();
    pulse.desc_reads_before = mem.read_bursts_at(cfg.desc_addr);
    trig = true;
    trig_off_at = cycle + kTrigHighCycles;
    running = &pulse;
    busy_deadline = cycle + kBusyRiseLimit;
    return pulse;
  }

  // A trigger while the block is busy: ignored and counted in this pulse.
  void trigger_ignored() {
    goto_mid();
    if (running == nullptr || !top->busy_o) {
      sb.error(cycle, "case error: ignored trigger wanted but the block is idle");
      return;
    }
    trig = true;
    trig_off_at = cycle + kTrigHighCycles;
    ++running->ignored;
  }

  void wait_end(Pulse& pulse, const std::function<void()>& hook = {}) {
    const uint64_t budget = (static_cast<uint64_t>(pulse.start_delay) + max_samples + 64) * div;
    run_until(
        [&] {
          if (hook) hook();
          return pulse.ended && cycle > pulse.end_cycle + 3;
        },
        budget, "end of pulse " + std::to_string(pulse.id));
  }

  // Lets the model catch up with every pulse (the last samples complete at the next tick).
  void settle() {
    run_until([&] { return sb.all_checked(); }, 4ull * div, "model catching up");
  }

  Pulse& run_pulse(uint32_t desc_addr, const PulseExpect& expect,
                   const std::function<void(Pulse&)>& during = {}) {
    cfg.desc_addr = desc_addr;
    Pulse& pulse = trigger(expect);
    if (during) during(pulse);
    wait_end(pulse);
    settle();
    return pulse;
  }

  // ---------------------------------------------------------------------------
  // Memory layout helpers
  // ---------------------------------------------------------------------------
  Buffers alloc_buffers(uint32_t words, bool across_page) {
    Buffers buffers;
    buffers.words = words;
    const uint64_t bytes = 8ull * (words + 8);
    std::uniform_int_distribution<int> before(1, 40);
    buffers.ucap = across_page ? host.alloc_across_page(bytes, 8ull * before(rng))
                               : host.alloc(bytes, 64);
    buffers.vcap = across_page ? host.alloc_across_page(bytes, 8ull * before(rng))
                               : host.alloc(bytes, 64);
    buffers.status = host.alloc(16, 16);
    mem.allow_writes(buffers.ucap, buffers.ucap + bytes);
    mem.allow_writes(buffers.vcap, buffers.vcap + bytes);
    mem.allow_writes(buffers.status, buffers.status + 16);
    status_slots.insert(buffers.status);
    return buffers;
  }

  void prepare(const Buffers& buffers) {
    host.fill_canary(buffers.ucap, buffers.words + 8);
    host.fill_canary(buffers.vcap, buffers.words + 8);
    host.fill_canary(buffers.status, 2);
  }

  Tables put_tables(const std::vector<TableEntry>& entries, bool across_page) {
    Tables tables;
    tables.entries = static_cast<uint32_t>(entries.size());
    const uint64_t bytes = 8ull * std::max<size_t>(entries.size(), 1);
    std::uniform_int_distribution<int> before(1, 60);
    auto place = [&]() {
      return across_page ? host.alloc_across_page(bytes, 8ull * before(rng)) : host.alloc(bytes, 8);
    };
    tables.sp = place();
    tables.gain = place();
    tables.ff = place();
    std::vector<Cplx> sp, gain, ff;
    for (const TableEntry& entry : entries) {
      sp.push_back(entry.sp);
      gain.push_back(entry.gain);
      ff.push_back(entry.ff);
    }
    host.write_table(tables.sp, sp);
    host.write_table(tables.gain, gain);
    host.write_table(tables.ff, ff);
    return tables;
  }

  std::vector<TableEntry> random_tables(uint32_t entries, double gain_max) {
    std::uniform_real_distribution<double> unit(-1.0, 1.0);
    std::vector<TableEntry> table(entries);
    for (TableEntry& entry : table) {
      entry.sp = c_data({0.5 * unit(rng), 0.5 * unit(rng)});
      entry.gain = {q_gain(gain_max * unit(rng)), q_gain(gain_max * unit(rng))};
      entry.ff = c_data({0.4 * unit(rng), 0.4 * unit(rng)});
    }
    return table;
  }

  // A plausible cavity and calibration set.
  Descriptor base_desc(const Tables& tables, const Buffers& buffers, uint32_t fill, uint32_t flat,
                       uint32_t decay) {
    Descriptor desc;
    desc.tag = host.new_tag();
    desc.fb_en = true;
    desc.ff_en = true;
    desc.cap_en = true;
    desc.det_emu = true;
    desc.emu_ext = false;
    desc.fill_len = fill;
    desc.flat_len = flat;
    desc.decay_len = decay;
    desc.sp_base = static_cast<uint32_t>(tables.sp);
    desc.gain_base = static_cast<uint32_t>(tables.gain);
    desc.ff_base = static_cast<uint32_t>(tables.ff);
    desc.ucap_base = static_cast<uint32_t>(buffers.ucap);
    desc.vcap_base = static_cast<uint32_t>(buffers.vcap);
    desc.status_base = static_cast<uint32_t>(buffers.status);
    desc.c = c_cal({1.0, 0.0});
    desc.d = c_cal({1.0, 0.0});
    desc.u0 = {0, 0};
    desc.f = c_efmt(std::polar(4.0e-3, 0.2));
    desc.w_half_t = kTeslaWHalfT;
    desc.detune_start = e_fmt(kTwoPi * 30e-6);
    desc.fill_slope = slope_fmt(kTwoPi * 0.05e-6);
    desc.flat_slope = slope_fmt(-kTwoPi * 0.02e-6);
    desc.ub = c_data({0.02, -0.01});
    desc.ub_start = fill + flat / 4;
    desc.ub_len = flat / 2;
    return desc;
  }

  Descriptor random_desc(const Tables& tables, const Buffers& buffers, uint32_t fill,
                         uint32_t flat, uint32_t decay) {
    std::uniform_real_distribution<double> unit(-1.0, 1.0);
    std::uniform_real_distribution<double> mag(0.7, 1.3);
    Descriptor desc = base_desc(tables, buffers, fill, flat, decay);
    desc.fb_en = unit(rng) > -0.6;
    desc.ff_en = unit(rng) > -0.6;
    desc.cap_en = unit(rng) > -0.8;
    desc.det_emu = unit(rng) > 0.0;
    desc.emu_ext = unit(rng) > 0.4;
    desc.c = c_cal(std::polar(mag(rng), 0.5 * unit(rng)));
    desc.d = c_cal(std::polar(mag(rng), 0.5 * unit(rng)));
    desc.u0 = c_data({0.02 * unit(rng), 0.02 * unit(rng)});
    desc.f = c_efmt(std::polar(1.0e-3 + 5.0e-3 * std::fabs(unit(rng)), 3.0 * unit(rng)));
    desc.w_half_t = e_fmt(std::ldexp(1.0, -12) + std::ldexp(1.0, -7) * std::fabs(unit(rng)));
    desc.detune_start = e_fmt(kTwoPi * 100e-6 * unit(rng));
    desc.fill_slope = slope_fmt(kTwoPi * 0.3e-6 * unit(rng));
    desc.flat_slope = slope_fmt(kTwoPi * 0.3e-6 * unit(rng));
    desc.ub = c_data({0.05 * unit(rng), 0.05 * unit(rng)});
    const uint32_t n_all = fill + flat + decay;
    desc.ub_start = n_all > 0 ? static_cast<uint32_t>(rng() % n_all) : 0;
    desc.ub_len = n_all > 0 ? static_cast<uint32_t>(rng() % (n_all + 1)) : 0;
    return desc;
  }

  uint64_t place(const Descriptor& desc) {
    const uint64_t addr = host.alloc(128, 128);
    host.place_descriptor(addr, desc, cycle);
    return addr;
  }

  // The first sample whose DAC-load cycle follows `seen` (specification 8.2).
  int sample_after(const Pulse& pulse, uint64_t seen) const {
    const int latency = std::max(sb.latency_max(), 1);
    const uint64_t load0 = pulse.first_tick_cycle + latency - 1;
    if (seen < load0) return 0;
    return static_cast<int>((seen - load0) / div) + 1;
  }

  // Watches for the DAC pins to reach zero after an event.
  void watch_zero(const std::string& name, int limit, uint64_t from) {
    zero_watch_name = name;
    zero_watch_from = from;
    zero_watch_limit = limit;
    zero_watch_active = true;
    zero_watch_result = -1;
  }
  void report_zero_watch() {
    if (zero_watch_result < 0) {
      sb.error(cycle, "drive never reached zero after " + zero_watch_name);
      return;
    }
    std::printf("MEASURED %s_to_zero_cycles=%d (limit %d)\n", zero_watch_name.c_str(),
                zero_watch_result, zero_watch_limit);
    if (zero_watch_result > zero_watch_limit) {
      sb.error(zero_watch_from, "drive reached zero " + std::to_string(zero_watch_result) +
                                    " cycles after " + zero_watch_name + ", limit " +
                                    std::to_string(zero_watch_limit));
    }
  }

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  struct CfgIn {
    bool enable = true;
    bool irq_en = true;
    uint32_t desc_addr = 0;
    uint32_t start_delay = 3;
    uint32_t rd_cache = 0x3, rd_prot = 0x2, wr_cache = 0x3, wr_prot = 0x2;
  };

  VerilatedContext* ctx_;
  std::unique_ptr<Vkudu_tb_top> top;
  int div;
  int max_samples;
  int burst_len;
  AxiMem mem;
  Host host;
  Scoreboard sb;
  std::mt19937 rng;
  uint64_t cycle = 0;
  uint64_t watchdog_limit = 4000000;
  uint64_t debug_from = 0, debug_to = 0;  // cycles traced line by line, for debugging

  CfgIn cfg;
  bool rst_n = false;
  bool trig = false;
  bool interlock = false;
  bool irq_ack = false;
  int64_t adc = 0;
  Cplx ext;
  std::function<int64_t(uint64_t)> adc_source;
  std::function<Cplx(uint64_t)> ext_source;

  uint64_t last_strobe = 0;
  bool seen_strobe = false;
  uint64_t strobes = 0;
  uint64_t trig_off_at = 0;
  Pulse* running = nullptr;
  Pulse* last_ended = nullptr;
  uint64_t busy_deadline = 0;
  bool busy_prev = false;
  bool irq_prev = false;
  bool ack_prev = false;
  bool ack_pending = false;
  uint64_t ack_at = 0;
  Cplx dac_prev;
  std::set<uint64_t> status_slots;
  std::map<uint64_t, uint64_t> last_status_b;  // status slot -> cycle of its last B
  uint64_t last_rd_err_cycle = 0, last_wr_err_cycle = 0;
  int rd_errs = 0, wr_errs = 0;

  bool zero_watch_active = false;
  uint64_t zero_watch_from = 0;
  int zero_watch_limit = 0;
  int zero_watch_result = -1;
  std::string zero_watch_name;

  // Rewrite accounting for the mixed-settings measurement.
  struct RewriteLog {
    uint32_t tag = 0;
    bool while_busy = false;
    bool during_fetch = false;
  };
  std::vector<RewriteLog> rewrites;

 private:
  void prepare_inputs() {
    if (trig && cycle >= trig_off_at) trig = false;
    irq_ack = ack_pending && cycle == ack_at;
    if (irq_ack) ack_pending = false;
  }

  void on_host_writes() {
    if (rewrites.empty()) return;
    if (busy_prev) rewrites.back().while_busy = true;
    if (top->phase_o == flag::kPhFetch) rewrites.back().during_fetch = true;
  }

  void apply_inputs(const AxiSlaveOut& slave) {
    top->rst_ni = rst_n;
    top->cfg_enable_i = cfg.enable;
    top->cfg_irq_en_i = cfg.irq_en;
    top->cfg_desc_addr_i = cfg.desc_addr;
    top->cfg_start_delay_i = cfg.start_delay;
    top->cfg_rd_cache_i = cfg.rd_cache;
    top->cfg_rd_prot_i = cfg.rd_prot;
    top->cfg_wr_cache_i = cfg.wr_cache;
    top->cfg_wr_prot_i = cfg.wr_prot;
    top->trig_i = trig;
    top->interlock_i = interlock;
    top->irq_ack_i = irq_ack;
    const uint32_t mask = (1u << kDataW) - 1;
    top->adc_data_i = static_cast<uint32_t>(adc) & mask;
    top->ext_drive_i_i = static_cast<uint32_t>(ext.re) & mask;
    top->ext_drive_q_i = static_cast<uint32_t>(ext.im) & mask;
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

  void on_axi_event(const AxiEvent& event) {
    const bool status_slot = status_slots.count(event.addr) != 0;
    if (event.kind == AxiEvent::AwAccept && status_slot && event.len != 1) {
      sb.error(cycle, "status record not written as one 2-beat burst (AWLEN " +
                          std::to_string(event.len) + ")");
    }
    if (event.kind == AxiEvent::BResp && status_slot) last_status_b[event.addr] = cycle;
    if (event.kind == AxiEvent::RBeat && event.resp != AxiMem::kRespOkay) {
      last_rd_err_cycle = cycle;
      ++rd_errs;
    }
    if (event.kind == AxiEvent::BResp && event.resp != AxiMem::kRespOkay) {
      last_wr_err_cycle = cycle;
      ++wr_errs;
    }
  }

  void monitor() {
    const bool strobe = top->adc_strobe_o;
    const bool update = top->dac_update_o;
    const Cplx dac{sext(top->dac_i_o, kDataW), sext(top->dac_q_o, kDataW)};
    const bool busy = top->busy_o;
    const bool irq = top->irq_o;
    if (!rst_n && cycle == 0) {
      // Before the first clock edge no reset edge has reached the flops of
      // the simulation model yet; nothing is checked in that cycle.
      dac_prev = dac;
      return;
    }
    if (!rst_n) {
      // Every control output is reset asynchronously.
      if (dac != Cplx{}) sb.error(cycle, "DAC not zero in reset");
      if (busy) sb.error(cycle, "busy_o high in reset");
      if (irq) sb.error(cycle, "irq_o high in reset");
      if (top->ar_valid_o || top->aw_valid_o || top->w_valid_o) {
        sb.error(cycle, "AXI valid high in reset");
      }
      dac_prev = dac;
      return;
    }
    if (cycle >= debug_from && cycle < debug_to) {
      std::printf("DEBUG cycle %llu phase %d busy %d strobe %d update %d dac %lld,%lld trig %d irq %d\n",
                  static_cast<unsigned long long>(cycle), top->phase_o, busy, strobe, update,
                  static_cast<long long>(dac.re), static_cast<long long>(dac.im), trig, irq);
    }
    if (strobe) {
      sb.on_strobe(cycle, adc, sext(top->emu_if_o, kDataW));
      last_strobe = cycle;
      seen_strobe = true;
      ++strobes;
    }
    if (update) sb.on_update(cycle, dac, ext);
    if (top->emu_v_valid_o) {
      sb.on_emu_valid(cycle, Cplx{sext(top->emu_v_i_o, kDataW), sext(top->emu_v_q_o, kDataW)});
    }
    if (seen_strobe && cycle == last_strobe + div / 2) sb.on_mid(cycle, top->phase_o);
    // The DAC pins change only at dac_update_o, except when forced to zero.
    if (!update && dac != dac_prev && dac != Cplx{}) {
      sb.error(cycle, "DAC changed outside dac_update_o: " + std::to_string(dac_prev.re) + "," +
                          std::to_string(dac_prev.im) + " -> " + std::to_string(dac.re) + "," +
                          std::to_string(dac.im));
    }
    dac_prev = dac;
    if (zero_watch_active && dac == Cplx{}) {
      zero_watch_result = static_cast<int>(cycle - zero_watch_from);
      zero_watch_active = false;
    }

    // Pulse begin and end from busy_o.
    if (running != nullptr) {
      if (!running->started) {
        if (busy) {
          running->started = true;
        } else if (cycle > busy_deadline) {
          sb.error(cycle, "trigger not taken: busy_o did not rise", running);
          throw CaseFailed("trigger not taken");
        }
      } else if (!busy) {
        end_pulse(*running);
      }
    }

    // Interrupt: rises after the status response, stays until irq_ack_i.
    if (irq && !irq_prev) {
      Pulse* owner = running != nullptr ? running : last_ended;
      if (owner == nullptr || owner->irq_rose) {
        sb.error(cycle, "irq_o rose with no pulse completing");
      } else {
        owner->irq_rose = true;
        owner->irq_rise_cycle = cycle;
        if (!owner->irq_en) sb.error(cycle, "irq_o rose for a pulse with irq_en clear", owner);
      }
      ack_pending = true;
      ack_at = cycle + 2 + rng() % 18;
    }
    if (!irq && irq_prev && !ack_prev) sb.error(cycle, "irq_o fell without irq_ack_i");
    if (irq && irq_prev && ack_prev) sb.error(cycle, "irq_o still high the cycle after irq_ack_i");
    if (last_ended != nullptr && !last_ended->irq_checked_done && cycle >= last_ended->end_cycle + 2) {
      check_irq(*last_ended);
    }
    ack_prev = irq_ack;
    irq_prev = irq;
    busy_prev = busy;

    // Inputs for the coming cycles: the ADC value for the next tick, and the
    // ext pins for this tick's DAC update, both held for a whole sample.
    if (strobe) {
      adc = adc_source(strobes);
      ext = ext_source(strobes - 1);
    }
  }

  void end_pulse(Pulse& pulse) {
    StatusOut status;
    status.rec.tag = top->status_tag_o;
    status.rec.pulse_count = top->status_pulse_count_o;
    status.rec.flags = top->status_flags_o;
    status.rec.abort_index = top->status_abort_index_o;
    status.rec.sat_count = top->status_sat_count_o;
    status.rec.ignored_trigs = top->status_ignored_trigs_o;
    status.written = top->status_written_o;
    status.wr_err = top->status_wr_err_o;
    uint64_t status_b = 0;
    bool status_b_seen = false;
    if (const kudu_tb::DescVersion* version = host.version_by_tag(status.rec.tag)) {
      const auto found = last_status_b.find(version->desc.status_base);
      if (found != last_status_b.end() && found->second > pulse.trig_cycle) {
        status_b = found->second;
        status_b_seen = true;
      }
    }
    pulse.status_b_cycle = status_b;
    pulse.status_b_seen = status_b_seen;
    running = nullptr;
    last_ended = &pulse;
    sb.on_pulse_end(pulse, cycle, status, status_b, status_b_seen, mem.ar_total(),
                    mem.read_bursts_at(pulse.desc_addr));
  }

  void check_irq(Pulse& pulse) {
    pulse.irq_checked_done = true;
    if (!pulse.irq_en) {
      if (pulse.irq_rose) sb.error(cycle, "irq_o rose with irq_en clear", &pulse);
      return;
    }
    if (!pulse.irq_rose) {
      sb.error(cycle, "irq_o did not rise at the end of the pulse", &pulse);
      return;
    }
    const bool status_write = pulse.status.written || pulse.status.wr_err;
    if (status_write && pulse.status_b_seen) {
      if (pulse.irq_rise_cycle <= pulse.status_b_cycle) {
        sb.error(cycle, "irq_o rose before the status write's response", &pulse);
      } else if (pulse.irq_rise_cycle - pulse.status_b_cycle > kIrqAfterStatusLimit) {
        sb.error(cycle, "irq_o rose " +
                            std::to_string(pulse.irq_rise_cycle - pulse.status_b_cycle) +
                            " cycles after the status response", &pulse);
      }
    }
  }
};

// ---------------------------------------------------------------------------
// Table 2 of "Superconducting cavity driving with FPGA controller":
// feed-forward and set-point for filling and flattop, from the
// descriptor's cavity parameters, detuning by the broken line of section 6.5.
// ---------------------------------------------------------------------------
std::vector<TableEntry> analytic_tables(const Descriptor& desc, double field, double phase0,
                                        std::complex<double> gain) {
  const double w_half = desc.w_half_t * std::ldexp(1.0, -34);
  const std::complex<double> f_coef(desc.f.re * std::ldexp(1.0, -34),
                                    desc.f.im * std::ldexp(1.0, -34));
  double detune = desc.detune_start * std::ldexp(1.0, -34);
  double phase = phase0;
  double flat_phase = phase0;
  const std::complex<double> imag_unit(0.0, 1.0);
  std::vector<TableEntry> table(desc.n_tab());
  for (uint32_t index = 0; index < desc.n_tab(); ++index) {
    const bool fill = index < desc.fill_len;
    if (index > 0) detune += (fill ? desc.fill_slope : desc.flat_slope) * std::ldexp(1.0, -46);
    phase += detune;
    std::complex<double> ff, sp;
    if (fill) {
      const double drive = 2.0 * field * w_half;  // U = 2 V omega_half T
      ff = drive * std::exp(imag_unit * phase) / f_coef;
      sp = 2.0 * field * (1.0 - std::exp(-w_half * (index + 1))) * std::exp(imag_unit * phase);
    } else {
      if (index == desc.fill_len) flat_phase = phase;
      const std::complex<double> target = std::polar(field, flat_phase);
      ff = target * (w_half - imag_unit * detune) / f_coef;
      sp = target;
    }
    table[index].sp = c_data(sp);
    table[index].ff = c_data(ff);
    table[index].gain = {q_gain(gain.real()), q_gain(gain.imag())};
  }
  return table;
}

void print_latency(Bench& bench) {
  const int lo = bench.sb.latency_min();
  const int hi = bench.sb.latency_max();
  if (hi < 0) {
    bench.sb.error(bench.cycle, "no dac_update_o seen");
    return;
  }
  std::printf("MEASURED strobe_to_dac_cycles=%d (target <= %d)\n", hi, kMaxStrobeToDac);
  if (lo != hi) {
    bench.sb.error(bench.cycle, "strobe to DAC latency not constant: " + std::to_string(lo) +
                                    ".." + std::to_string(hi));
  }
  if (hi > kMaxStrobeToDac) bench.sb.error(bench.cycle, "strobe to DAC latency above 32 cycles");
}

PulseExpect expect_flags(std::initializer_list<uint16_t> allowed) {
  PulseExpect expect;
  expect.allowed = allowed;
  return expect;
}

// ---------------------------------------------------------------------------
// Cases
// ---------------------------------------------------------------------------
void case_closed_loop(Bench& bench) {
  // Emulator closed on the controller: feedback and FF on, gain 100.
  struct Shot {
    double field, phase;
    double detune_hz, fill_slope_hz, flat_slope_hz;
  };
  const Shot shots[] = {{0.5, 0.0, 30.0, 0.05, -0.02}, {0.4, 0.7, -60.0, 0.1, 0.03},
                        {0.55, -1.2, 10.0, 0.0, 0.0}};
  const uint32_t fill = 508, flat = 300, decay = 150;  // fill reaches V at ln2 / (omega_half T)
  Buffers buffers = bench.alloc_buffers(fill + flat + decay, true);
  for (const Shot& shot : shots) {
    Descriptor desc = bench.base_desc(Tables{}, buffers, fill, flat, decay);
    desc.detune_start = e_fmt(kTwoPi * shot.detune_hz * 1e-6);
    desc.fill_slope = slope_fmt(kTwoPi * shot.fill_slope_hz * 1e-6);
    desc.flat_slope = slope_fmt(kTwoPi * shot.flat_slope_hz * 1e-6);
    desc.u0 = {20, -20};
    Tables tables = bench.put_tables(analytic_tables(desc, shot.field, shot.phase, {100.0, 0.0}),
                                     true);
    desc.sp_base = static_cast<uint32_t>(tables.sp);
    desc.gain_base = static_cast<uint32_t>(tables.gain);
    desc.ff_base = static_cast<uint32_t>(tables.ff);
    const uint64_t addr = bench.place(desc);
    bench.prepare(buffers);
    Pulse& pulse = bench.run_pulse(static_cast<uint32_t>(addr), expect_flags({flag::kFlagDone}));
    // The loop should hold the field near the set-point at the end of flattop.
    if (pulse.snap_taken) {
      const Cplx v_end = kudu::unpack_cplx(pulse.vcap[fill + flat - 1], kDataW);
      std::printf("INFO pulse %d: |v| at the end of flattop %.4f, set-point %.4f\n", pulse.id,
                  std::abs(std::complex<double>(v_end.re, v_end.im)) / double(kFullScale),
                  shot.field);
    }
  }
}

void case_back_to_back(Bench& bench) {
  // ADC pins as detector source with a synthetic IF; some pulses drive the
  // emulator from the ext pins. Each trigger follows the previous pulse at once.
  std::mt19937 signal_rng(77);
  bench.adc_source = [&signal_rng](uint64_t tick) {
    const double angle = 0.003 * static_cast<double>(tick);
    const double in_phase = 0.4 * std::cos(angle), quadrature = 0.4 * std::sin(angle);
    const double carrier = (tick % 4 == 0) ? in_phase
                           : (tick % 4 == 1) ? -quadrature
                           : (tick % 4 == 2) ? -in_phase
                                             : quadrature;
    const int64_t noise = static_cast<int64_t>(signal_rng() % 129) - 64;
    return q_data(carrier) + noise;
  };
  Cplx walk;
  bench.ext_source = [&walk, &signal_rng](uint64_t) {
    walk.re = std::max<int64_t>(-40000, std::min<int64_t>(40000, walk.re + int64_t(signal_rng() % 2001) - 1000));
    walk.im = std::max<int64_t>(-40000, std::min<int64_t>(40000, walk.im + int64_t(signal_rng() % 2001) - 1000));
    return walk;
  };
  const int pulses = 7;
  std::vector<uint64_t> addrs;
  std::vector<Buffers> buffers;
  for (int index = 0; index < pulses; ++index) {
    const uint32_t fill = 5 + bench.rng() % 36, flat = 5 + bench.rng() % 56, decay = bench.rng() % 31;
    buffers.push_back(bench.alloc_buffers(fill + flat + decay, index % 2 == 0));
    Tables tables = bench.put_tables(bench.random_tables(fill + flat, 3.0), index % 2 == 1);
    Descriptor desc = bench.random_desc(tables, buffers.back(), fill, flat, decay);
    desc.det_emu = false;
    desc.emu_ext = index % 3 == 1;
    desc.cap_en = index != 4;
    addrs.push_back(bench.place(desc));
  }
  for (int index = 0; index < pulses; ++index) {
    bench.prepare(buffers[index]);
    bench.cfg.desc_addr = static_cast<uint32_t>(addrs[index]);
    bench.cfg.start_delay = 2 + bench.rng() % 4;
    bench.cfg.irq_en = index != 3;
    bench.cfg.rd_cache = bench.rng() % 16;
    bench.cfg.rd_prot = bench.rng() % 8;
    bench.cfg.wr_cache = bench.rng() % 16;
    bench.cfg.wr_prot = bench.rng() % 8;
    Pulse& pulse = bench.trigger(expect_flags({flag::kFlagDone}));
    // cfg_i changes mid-pulse must only act at the next trigger.
    bench.run(40);
    bench.cfg.desc_addr = static_cast<uint32_t>(addrs[(index + 1) % pulses]);
    bench.cfg.rd_cache = bench.rng() % 16;
    bench.cfg.wr_prot = bench.rng() % 8;
    bench.cfg.start_delay = 1;
    bench.wait_end(pulse);
    bench.cfg.desc_addr = static_cast<uint32_t>(addrs[index]);
  }
  bench.settle();
}

void case_lengths(Bench& bench, bool full) {
  struct Len {
    uint32_t fill, flat, decay;
  };
  std::vector<Len> lengths;
  if (full) {
    lengths = {{1000, 2600, 496}};  // MAX_SAMPLES in total
  } else {
    lengths = {{1, 0, 0},  {0, 1, 0},  {0, 0, 1},  {0, 3, 2},   {2, 0, 0},  {0, 0, 5},
               {5, 0, 3},  {1, 15, 1}, {16, 0, 0}, {0, 17, 0},  {8, 8, 8},  {33, 31, 0},
               {1, 1, 1},  {3, 0, 40}, {0, 40, 3}, {64, 64, 64}};
  }
  uint32_t most = 0;
  for (const Len& len : lengths) most = std::max(most, len.fill + len.flat + len.decay);
  Buffers buffers = bench.alloc_buffers(most, true);
  int index = 0;
  for (const Len& len : lengths) {
    Tables tables = bench.put_tables(bench.random_tables(len.fill + len.flat, 2.0), true);
    Descriptor desc = bench.base_desc(tables, buffers, len.fill, len.flat, len.decay);
    desc.det_emu = index % 2 == 0;
    desc.ub_start = 0;
    desc.ub_len = (len.fill + len.flat + len.decay) / 2;
    const uint64_t addr = bench.place(desc);
    bench.prepare(buffers);
    bench.cfg.start_delay = 2 + index % 3;
    bench.run_pulse(static_cast<uint32_t>(addr), expect_flags({flag::kFlagDone}));
    ++index;
  }
}

void case_rewrites(Bench& bench) {
  // One descriptor address, rewritten by the host at random times, also while
  // the block fetches it; every pulse is checked against the version its
  // status names.
  const int pulses = 240;
  const uint32_t table_entries = 40;
  std::vector<Tables> table_sets;
  for (int index = 0; index < 6; ++index) {
    table_sets.push_back(bench.put_tables(bench.random_tables(table_entries, 3.0), index % 2 == 0));
  }
  std::vector<Buffers> buffer_sets;
  for (int index = 0; index < 3; ++index) buffer_sets.push_back(bench.alloc_buffers(64, index != 1));
  auto version = [&]() {
    const uint32_t fill = 1 + bench.rng() % 12, flat = 1 + bench.rng() % 16, decay = bench.rng() % 9;
    Descriptor desc = bench.random_desc(table_sets[bench.rng() % table_sets.size()],
                                        buffer_sets[bench.rng() % buffer_sets.size()], fill, flat,
                                        decay);
    desc.cap_en = bench.rng() % 8 != 0;
    return desc;
  };
  const uint64_t addr = bench.host.alloc(128, 128);
  bench.host.place_descriptor(addr, version(), bench.cycle);
  bench.cfg.desc_addr = static_cast<uint32_t>(addr);
  bench.cfg.start_delay = 6;  // leaves room for three re-fetches before the first sample
  int mixed = 0, torn = 0, done = 0;
  for (int index = 0; index < pulses; ++index) {
    for (const Buffers& buffers : buffer_sets) bench.prepare(buffers);
    // Sometimes start a rewrite shortly before the trigger, so that it lands
    // during the fetch.
    bench.run_until([&] { return bench.cycle == bench.last_strobe + 1; }, 2ull * bench.div,
                    "tick");
    const uint64_t lead = bench.rng() % (bench.div / 2 - 4);
    bench.run(bench.div / 2 - 1 - lead);
    if (!bench.host.rewrite_busy() && bench.rng() % 10 < 6) {
      const Descriptor desc = version();
      bench.rewrites.push_back({desc.tag, false, false});
      bench.host.start_rewrite(addr, desc, static_cast<int>(bench.rng() % 8), bench.cycle);
    }
    const kudu_tb::DescVersion* whole = nullptr;
    Pulse& pulse = bench.trigger(PulseExpect{});
    pulse.expect.allowed = {flag::kFlagDone, flag::kFlagSkipped | flag::kFlagTorn};
    whole = bench.host.latest_done(addr, pulse.trig_cycle);
    const uint32_t whole_seq = whole != nullptr ? whole->seq : 0;
    // And one more rewrite at a random time while the pulse runs.
    const uint64_t span = (pulse.start_delay + 36ull) * bench.div;
    const uint64_t when = pulse.trig_cycle + bench.rng() % span;
    bench.wait_end(pulse, [&] {
      if (bench.cycle == when && !bench.host.rewrite_busy()) {
        const Descriptor desc = version();
        bench.rewrites.push_back({desc.tag, false, false});
        bench.host.start_rewrite(addr, desc, static_cast<int>(bench.rng() % 30), bench.cycle);
      }
    });
    bench.settle();
    bool bad = pulse.failed;
    if ((pulse.status.rec.flags & flag::kFlagDone) != 0) {
      ++done;
      if (pulse.version == nullptr) {
        bad = true;
      } else if (pulse.version->seq < static_cast<int>(whole_seq)) {
        bench.sb.error(pulse.end_cycle, "pulse ran an older version than the one whole at the trigger",
                       &pulse);
        bad = true;
      } else if (pulse.version->done_cycle > pulse.end_cycle) {
        bench.sb.error(pulse.end_cycle, "pulse ran a version not yet whole", &pulse);
        bad = true;
      }
    }
    if ((pulse.status.rec.flags & flag::kFlagTorn) != 0) ++torn;
    if (bad) ++mixed;
  }
  int mid_pulse = 0, in_fetch = 0;
  for (const auto& log : bench.rewrites) {
    mid_pulse += log.while_busy ? 1 : 0;
    in_fetch += log.during_fetch ? 1 : 0;
  }
  std::printf("MEASURED mixed_settings_pulses=%d over %d mid-pulse rewrites (target 0, m >= 200)\n",
              mixed, mid_pulse);
  std::printf("MEASURED rewrites_during_fetch=%d torn_skips=%d done_pulses=%d of %d\n", in_fetch,
              torn, done, pulses);
  if (mixed != 0) bench.sb.error(bench.cycle, "pulses with mixed or wrong settings");
  if (mid_pulse < 200) bench.sb.error(bench.cycle, "fewer than 200 mid-pulse rewrites");
  if (in_fetch == 0) bench.sb.error(bench.cycle, "no rewrite landed during a fetch");
}

void case_stall(Bench& bench) {
  // R channel held for S microseconds from the middle of flattop sample 20;
  // the FIFO must ride out 16 us (specification section 9). Then the same
  // sweep on the write side, against the capture FIFO.
  const uint32_t fill = 8, flat = 64, decay = 4;
  Buffers buffers = bench.alloc_buffers(fill + flat + decay, true);
  Tables tables = bench.put_tables(bench.random_tables(fill + flat, 2.0), true);
  Descriptor desc = bench.base_desc(tables, buffers, fill, flat, decay);
  const uint64_t addr = bench.place(desc);
  const double stalls_us[] = {4, 8, 12, 14, 15, 15.5, 16, 16.5, 17, 18, 20};
  const uint32_t stall_sample = 20;
  double longest = 0;
  bool all_survived = true;
  bool longest_failed = false;
  for (double stall_us : stalls_us) {
    bench.prepare(buffers);
    PulseExpect expect =
        expect_flags({flag::kFlagDone, flag::kFlagAborted | flag::kFlagUnderrun});
    // Full FIFO at the stall start lasts 16 ticks; the underrun cannot come sooner.
    expect.abort_lo = stall_sample + 15;
    expect.abort_hi = stall_sample + static_cast<int>(std::ceil(stall_us)) + 2;
    Pulse& pulse = bench.run_pulse(static_cast<uint32_t>(addr), expect, [&](Pulse& started) {
      const uint64_t from = started.first_tick_cycle + stall_sample * bench.div + bench.div / 2;
      bench.mem.stall_r(from, static_cast<uint64_t>(stall_us * kCyclesPerUs));
    });
    const bool underrun = (pulse.status.rec.flags & flag::kFlagUnderrun) != 0;
    std::printf("INFO read stall %.1f us: %s\n", stall_us,
                underrun ? ("underrun at sample " + std::to_string(pulse.status.rec.abort_index)).c_str()
                         : "ridden out");
    if (!underrun && all_survived) longest = stall_us;
    if (underrun) all_survived = false;
    if (stall_us == stalls_us[sizeof stalls_us / sizeof stalls_us[0] - 1]) longest_failed = underrun;
  }
  bench.mem.clear_faults();
  std::printf(
      "MEASURED longest_read_stall_us=%.1f (target 16): R valid held low for S us from "
      "mid-sample %u, S stepped 4..20, longest S with no underrun\n",
      longest, stall_sample);
  if (longest < 16) bench.sb.error(bench.cycle, "read stall target of 16 us missed");
  if (!longest_failed) {
    bench.sb.error(bench.cycle, "a 20 us stall caused no underrun: the stall did not bite");
  }

  // Underrun on the last flattop sample: the last table beat to come back is
  // held past that sample's tick.
  const uint32_t fill2 = 4, flat2 = 36, decay2 = 6;
  const uint32_t last = fill2 + flat2 - 1;
  Tables tables2 = bench.put_tables(bench.random_tables(fill2 + flat2, 2.0), false);
  Descriptor desc2 = bench.base_desc(tables2, buffers, fill2, flat2, decay2);
  const uint64_t addr2 = bench.place(desc2);
  bench.prepare(buffers);
  PulseExpect expect = expect_flags({flag::kFlagAborted | flag::kFlagUnderrun});
  expect.abort_index = static_cast<int>(last);
  bench.run_pulse(static_cast<uint32_t>(addr2), expect, [&](Pulse& started) {
    const uint64_t until = started.first_tick_cycle + last * bench.div + bench.div / 2;
    bench.mem.hold_last_of({tables2.sp + 8ull * last, tables2.gain + 8ull * last,
                            tables2.ff + 8ull * last},
                           until);
  });
  bench.mem.clear_faults();

  // Write side, capture on: AW and W ready held low (then, separately, B held
  // back) for S microseconds from the middle of flattop sample 20. The target
  // is the requirement's 16 us for both; the capture FIFO is nearly empty when
  // a stall begins. A B stall lets up to 4 bursts (two samples) leave the FIFO
  // before the master runs out of write credit, so it rides out more.
  const double write_stalls_us[] = {4, 8, 12, 14, 15, 15.5, 16, 16.5, 17, 18, 20, 22, 24};
  const size_t write_stall_count = sizeof write_stalls_us / sizeof write_stalls_us[0];
  auto write_sweep = [&](bool b_channel, bool& longest_overflowed) {
    double survived = 0;
    bool all_ok = true;
    longest_overflowed = false;
    for (size_t step = 0; step < write_stall_count; ++step) {
      const double stall_us = write_stalls_us[step];
      bench.prepare(buffers);
      PulseExpect write_expect =
          expect_flags({flag::kFlagDone, flag::kFlagAborted | flag::kFlagCapOverflow});
      // 16 free entries at the stall start: no overflow before 15 more pushes.
      write_expect.abort_lo = stall_sample + 15;
      write_expect.abort_hi = stall_sample + static_cast<int>(std::ceil(stall_us)) + 4;
      Pulse& pulse = bench.run_pulse(static_cast<uint32_t>(addr), write_expect, [&](Pulse& started) {
        const uint64_t from = started.first_tick_cycle + stall_sample * bench.div + bench.div / 2;
        const uint64_t cycles = static_cast<uint64_t>(stall_us * kCyclesPerUs);
        if (b_channel) {
          bench.mem.stall_b(from, cycles);
        } else {
          bench.mem.stall_w(from, cycles);
        }
      });
      const bool overflow = (pulse.status.rec.flags & flag::kFlagCapOverflow) != 0;
      std::printf("INFO %s stall %.1f us: %s\n", b_channel ? "B" : "AW/W", stall_us,
                  overflow ? ("capture overflow, abort at sample " +
                              std::to_string(pulse.status.rec.abort_index)).c_str()
                           : "ridden out");
      if (!overflow && all_ok) survived = stall_us;
      if (overflow) all_ok = false;
      if (step + 1 == write_stall_count) longest_overflowed = overflow;
    }
    bench.mem.clear_faults();
    return survived;
  };
  bool aw_w_bit = false, b_bit = false;
  const double longest_write = write_sweep(false, aw_w_bit);
  const double longest_b = write_sweep(true, b_bit);
  std::printf(
      "MEASURED longest_write_stall_us=%.1f (target 16): AWREADY and WREADY held low for S us "
      "from mid-sample %u, S stepped 4..24, longest S with no cap_overflow\n",
      longest_write, stall_sample);
  std::printf("MEASURED longest_bresp_stall_us=%.1f (target 16): B held back for S us from "
              "mid-sample %u, longest S with no cap_overflow\n",
              longest_b, stall_sample);
  if (longest_write < 16) {
    bench.sb.error(bench.cycle, "write stall of 16 us not ridden out");
  }
  if (longest_b < 16) {
    bench.sb.error(bench.cycle, "B stall of 16 us not ridden out");
  }
  if (!aw_w_bit || !b_bit) {
    bench.sb.error(bench.cycle, "a 24 us write-side stall caused no capture overflow: the stall "
                                "did not bite");
  }
}

void case_errors(Bench& bench) {
  const uint32_t fill = 8, flat = 40, decay = 8;
  Buffers buffers = bench.alloc_buffers(80, true);
  Tables tables = bench.put_tables(bench.random_tables(64, 2.0), true);
  Descriptor good = bench.base_desc(tables, buffers, fill, flat, decay);
  const uint64_t good_addr = bench.place(good);
  auto clean = [&]() {
    bench.prepare(buffers);
    bench.run_pulse(static_cast<uint32_t>(good_addr), expect_flags({flag::kFlagDone}));
  };
  auto variant = [&](const std::function<void(Descriptor&)>& change) {
    Descriptor desc = good;
    desc.tag = bench.host.new_tag();
    change(desc);
    return bench.place(desc);
  };
  clean();

  // Trigger with enable clear: dropped, nothing starts.
  {
    bench.cfg.enable = false;
    bench.goto_mid();
    const uint64_t reads = bench.mem.ar_total();
    const uint32_t count = bench.top->status_pulse_count_o;
    bench.trig = true;
    bench.trig_off_at = bench.cycle + kTrigHighCycles;
    bench.run(3ull * bench.div);
    if (bench.top->busy_o || bench.mem.ar_total() != reads ||
        bench.top->status_pulse_count_o != count) {
      bench.sb.error(bench.cycle, "a trigger with enable clear started something");
    }
    bench.cfg.enable = true;
  }

  // Misaligned descriptor address: skipped, nothing read, no record written.
  {
    PulseExpect expect = expect_flags({flag::kFlagSkipped | flag::kFlagAddrErr});
    expect.no_reads = true;
    bench.prepare(buffers);
    bench.run_pulse(static_cast<uint32_t>(good_addr + 64), expect);
  }
  // RRESP error on a descriptor beat.
  {
    bench.mem.add_read_error(good_addr + 40, good_addr + 48);
    bench.prepare(buffers);
    bench.run_pulse(static_cast<uint32_t>(good_addr),
                    expect_flags({flag::kFlagSkipped | flag::kFlagDescBusErr}));
    bench.mem.clear_faults();
  }
  clean();
  // Torn descriptor: word 15 never matches word 0: one read and three re-fetches.
  {
    bench.mem.add_read_xor(good_addr + 120, 0x1);
    PulseExpect expect = expect_flags({flag::kFlagSkipped | flag::kFlagTorn});
    expect.desc_reads = 4;
    bench.prepare(buffers);
    bench.run_pulse(static_cast<uint32_t>(good_addr), expect);
    bench.mem.clear_faults();
  }
  // RRESP error on a table read mid-pulse: abort, drive zero at once.
  {
    const uint64_t bad_word = tables.sp + 8ull * 30;
    bench.mem.add_read_error(bad_word, bad_word + 8);
    bench.prepare(buffers);
    const int errs_before = bench.rd_errs;
    bench.run_pulse(static_cast<uint32_t>(good_addr),
                    expect_flags({flag::kFlagAborted | flag::kFlagRdErr}), [&](Pulse& pulse) {
                      bench.run_until([&] { return bench.rd_errs > errs_before; },
                                      60ull * bench.div, "table read error");
                      bench.watch_zero("rd_err", kBusErrZeroLimit, bench.last_rd_err_cycle);
                      pulse.expect.abort_lo = bench.sample_after(pulse, bench.last_rd_err_cycle + 1);
                      pulse.expect.abort_hi = bench.sample_after(pulse, bench.last_rd_err_cycle + 6);
                    });
    bench.report_zero_watch();
    bench.mem.clear_faults();
  }
  clean();
  // Length errors: above MAX_SAMPLES, and zero; the record is written.
  {
    const uint64_t too_long = variant([&](Descriptor& desc) {
      desc.fill_len = 2000;
      desc.flat_len = 2000;
      desc.decay_len = bench.max_samples - 4000 + 1;
    });
    bench.prepare(buffers);
    bench.run_pulse(static_cast<uint32_t>(too_long),
                    expect_flags({flag::kFlagSkipped | flag::kFlagLenErr}));
    const uint64_t empty = variant([](Descriptor& desc) {
      desc.fill_len = 0;
      desc.flat_len = 0;
      desc.decay_len = 0;
    });
    bench.prepare(buffers);
    bench.run_pulse(static_cast<uint32_t>(empty),
                    expect_flags({flag::kFlagSkipped | flag::kFlagLenErr}));
    const uint64_t both = variant([](Descriptor& desc) {
      desc.fill_len = 0;
      desc.flat_len = 0;
      desc.decay_len = 0;
      desc.gain_base += 4;
    });
    bench.prepare(buffers);
    bench.run_pulse(static_cast<uint32_t>(both),
                    expect_flags({flag::kFlagSkipped | flag::kFlagLenErr | flag::kFlagAlignErr}));
  }
  // Alignment errors: a used table, a capture buffer beyond 2^AXI_AW, the
  // status base itself; a disabled table is not checked.
  {
    const uint64_t sp_bad = variant([](Descriptor& desc) { desc.sp_base += 4; });
    bench.prepare(buffers);
    bench.run_pulse(static_cast<uint32_t>(sp_bad),
                    expect_flags({flag::kFlagSkipped | flag::kFlagAlignErr}));
    const uint64_t cap_high = variant([](Descriptor& desc) { desc.ucap_base = 0xffffff00u; });
    bench.prepare(buffers);
    bench.run_pulse(static_cast<uint32_t>(cap_high),
                    expect_flags({flag::kFlagSkipped | flag::kFlagAlignErr}));
    const uint64_t status_bad = variant([](Descriptor& desc) { desc.status_base += 8; });
    PulseExpect expect = expect_flags({flag::kFlagSkipped | flag::kFlagAlignErr});
    expect.status_base_bad = true;
    bench.prepare(buffers);
    bench.run_pulse(static_cast<uint32_t>(status_bad), expect);
    const uint64_t ff_off = variant([](Descriptor& desc) {
      desc.ff_en = false;
      desc.ff_base += 4;
    });
    bench.prepare(buffers);
    bench.run_pulse(static_cast<uint32_t>(ff_off), expect_flags({flag::kFlagDone}));
  }
  // Late start: start_delay 1 against slow memory.
  {
    const kudu_tb::AxiTiming saved = bench.mem.timing();
    bench.mem.timing().r_latency_min = 150;
    bench.mem.timing().r_latency_max = 200;
    bench.cfg.start_delay = 1;
    PulseExpect expect = expect_flags({flag::kFlagAborted | flag::kFlagLateStart});
    expect.abort_index = 0;
    expect.written = 2;  // written only if the descriptor was accepted by then
    bench.prepare(buffers);
    Pulse& pulse = bench.run_pulse(static_cast<uint32_t>(good_addr), expect);
    std::printf("INFO late start: status record %s\n",
                pulse.status.written ? "written" : "not written (not accepted in time)");
    bench.mem.timing() = saved;
    bench.cfg.start_delay = 3;
  }
  clean();
  // Late start, accepted but not primed: the descriptor comes back at normal
  // speed and is accepted long before the pre-tick, but the first table beats
  // are held until after the first tick, so the prefetch FIFO cannot be primed.
  // Section 8.2: aborted with late_start, abort_index 0, and the record is
  // written because the descriptor was accepted.
  {
    PulseExpect expect = expect_flags({flag::kFlagAborted | flag::kFlagLateStart});
    expect.abort_index = 0;
    expect.written = 1;
    bench.prepare(buffers);
    const auto table_bursts = [&]() {
      return bench.mem.read_bursts_at(tables.sp) + bench.mem.read_bursts_at(tables.gain) +
             bench.mem.read_bursts_at(tables.ff);
    };
    const uint64_t bursts_before = table_bursts();
    int phase_before_pre_tick = -1;
    uint64_t bursts_by_pre_tick = 0;
    bool held_past_tick = false;
    Pulse& pulse = bench.run_pulse(static_cast<uint32_t>(good_addr), expect, [&](Pulse& started) {
      // The R channel is in order: holding the first beat of one table holds
      // every table beat behind it, so not even entry 0 is complete.
      const uint64_t release = started.first_tick_cycle + bench.div / 2;
      bench.mem.hold_last_of({tables.sp, tables.gain, tables.ff}, release);
      // Three cycles before the pre-tick the descriptor must already be accepted
      // (wait-start) and the prefetch under way: this is the primed branch of the
      // check, not the not-accepted one.
      bench.run_until([&] { return bench.cycle + 4 >= started.first_tick_cycle; },
                      4ull * started.start_delay * bench.div, "cycles before the pre-tick");
      phase_before_pre_tick = bench.top->phase_o;
      bursts_by_pre_tick = table_bursts() - bursts_before;
      bench.run_until([&] { return bench.cycle > started.first_tick_cycle; }, 16, "first tick");
      held_past_tick = bench.mem.reads_outstanding() > 0;
    });
    bench.mem.clear_faults();
    std::printf("INFO late start, accepted not primed: phase %d before the pre-tick, %llu table "
                "bursts issued, flags 0x%x abort_index %u written %d\n",
                phase_before_pre_tick, static_cast<unsigned long long>(bursts_by_pre_tick),
                pulse.status.rec.flags, pulse.status.rec.abort_index, pulse.status.written);
    if (phase_before_pre_tick != flag::kPhWaitStart) {
      bench.sb.error(pulse.end_cycle, "case error: descriptor not accepted before the pre-tick "
                                      "(phase " + std::to_string(phase_before_pre_tick) + ")",
                     &pulse);
    }
    if (bursts_by_pre_tick == 0 || !held_past_tick) {
      bench.sb.error(pulse.end_cycle, "case error: no table read in flight at the first tick",
                     &pulse);
    }
    // The record in memory, field by field from the specification (5.4, 8.2).
    kudu_tb::StatusRec want;
    want.tag = good.tag;
    want.pulse_count = pulse.pulse_count;
    want.flags = flag::kFlagAborted | flag::kFlagLateStart;
    want.abort_index = 0;
    want.sat_count = 0;
    want.ignored_trigs = 0;
    const kudu_tb::StatusRec in_memory = bench.host.read_status(buffers.status);
    if (in_memory != want || bench.host.status_is_canary(buffers.status)) {
      bench.sb.error(pulse.end_cycle,
                     "late start (accepted): record in memory tag " +
                         std::to_string(in_memory.tag) + " count " +
                         std::to_string(in_memory.pulse_count) + " flags " +
                         std::to_string(in_memory.flags) + " abort " +
                         std::to_string(in_memory.abort_index) + ", expected tag " +
                         std::to_string(want.tag) + " count " + std::to_string(want.pulse_count) +
                         " flags " + std::to_string(want.flags) + " abort 0",
                     &pulse);
    }
    if (pulse.status.rec != want || !pulse.status.written || pulse.status.wr_err) {
      bench.sb.error(pulse.end_cycle, "late start (accepted): status_o differs from the record "
                                      "the specification gives, or not marked written",
                     &pulse);
    }
  }
  clean();
  // BRESP error on a capture write: abort, drive zero at once.
  {
    const uint64_t bad_lo = buffers.ucap + 8ull * 12, bad_hi = bad_lo + 8;
    bench.mem.add_write_error(bad_lo, bad_hi);
    PulseExpect expect = expect_flags({flag::kFlagAborted | flag::kFlagWrErr});
    expect.write_error_ranges.push_back({buffers.ucap, buffers.ucap + 8ull * 80});
    bench.prepare(buffers);
    const int errs_before = bench.wr_errs;
    bench.run_pulse(static_cast<uint32_t>(good_addr), expect, [&](Pulse& pulse) {
      bench.run_until([&] { return bench.wr_errs > errs_before; }, 80ull * bench.div,
                      "capture write error");
      bench.watch_zero("wr_err", kBusErrZeroLimit, bench.last_wr_err_cycle);
      pulse.expect.abort_lo = bench.sample_after(pulse, bench.last_wr_err_cycle + 1);
      pulse.expect.abort_hi = bench.sample_after(pulse, bench.last_wr_err_cycle + 6);
    });
    bench.report_zero_watch();
    bench.mem.clear_faults();
  }
  clean();
  // BRESP error on the status write: the pulse is done, status_o says wr_err.
  {
    bench.mem.add_write_error(buffers.status, buffers.status + 16);
    PulseExpect expect = expect_flags({flag::kFlagDone});
    expect.status_wr_err = true;
    bench.prepare(buffers);
    bench.run_pulse(static_cast<uint32_t>(good_addr), expect);
    bench.mem.clear_faults();
  }
  // Capture overflow: the write side is stalled until the capture FIFO fills.
  {
    const uint64_t long_addr = variant([](Descriptor& desc) {
      desc.fill_len = 8;
      desc.flat_len = 50;
      desc.decay_len = 10;
    });
    PulseExpect expect = expect_flags({flag::kFlagAborted | flag::kFlagCapOverflow});
    expect.abort_lo = 2 + 8;
    expect.abort_hi = 2 + 40;
    bench.prepare(buffers);
    bench.run_pulse(static_cast<uint32_t>(long_addr), expect, [&](Pulse& pulse) {
      bench.mem.stall_w(pulse.first_tick_cycle + 2ull * bench.div, 40ull * bench.div);
    });
    bench.mem.clear_faults();
  }
  clean();
  // Interlock mid-flattop: drive zero within 4 cycles of the synchronized edge.
  {
    PulseExpect expect = expect_flags({flag::kFlagAborted | flag::kFlagInterlock});
    const uint32_t at = fill + 10;
    expect.abort_index = static_cast<int>(at + 1);  // seen mid-sample, before the next load
    bench.prepare(buffers);
    bench.run_pulse(static_cast<uint32_t>(good_addr), expect, [&](Pulse& pulse) {
      bench.goto_sample_mid(pulse, at);
      bench.interlock = true;
      bench.watch_zero("interlock", kInterlockZeroLimit, bench.cycle);
      bench.run(30);
      bench.interlock = false;
    });
    bench.report_zero_watch();
  }
  clean();
  // Triggers during a pulse: ignored and counted, the pulse unaffected.
  {
    bench.prepare(buffers);
    bench.run_pulse(static_cast<uint32_t>(good_addr), expect_flags({flag::kFlagDone}),
                    [&](Pulse& pulse) {
                      bench.goto_sample_mid(pulse, 5);
                      bench.trigger_ignored();
                      bench.goto_sample_mid(pulse, 20);
                      bench.trigger_ignored();
                      bench.goto_sample_mid(pulse, fill + flat + 2);
                      bench.trigger_ignored();
                    });
  }
  clean();
}

void case_saturation(Bench& bench) {
  // GAIN +-250 and a complex 250: the drive clips to full scale, never wraps.
  const uint32_t fill = 100, flat = 100, decay = 30;
  Buffers buffers = bench.alloc_buffers(fill + flat + decay, true);
  const std::complex<double> gains[] = {{250.0, 0.0}, {-250.0, 0.0}, std::polar(250.0, 1.0)};
  for (const std::complex<double>& gain : gains) {
    Descriptor desc = bench.base_desc(Tables{}, buffers, fill, flat, decay);
    Tables tables = bench.put_tables(analytic_tables(desc, 0.5, 0.3, gain), true);
    desc.sp_base = static_cast<uint32_t>(tables.sp);
    desc.gain_base = static_cast<uint32_t>(tables.gain);
    desc.ff_base = static_cast<uint32_t>(tables.ff);
    const uint64_t addr = bench.place(desc);
    bench.prepare(buffers);
    Pulse& pulse = bench.run_pulse(static_cast<uint32_t>(addr), expect_flags({flag::kFlagDone}));
    std::printf("MEASURED sat_count gain=(%.0f,%.0f) %u of %u drive samples, %d at full scale\n",
                gain.real(), gain.imag(), pulse.status.rec.sat_count, fill + flat,
                pulse.full_scale_samples);
    if (pulse.status.rec.sat_count == 0 || pulse.full_scale_samples == 0) {
      bench.sb.error(bench.cycle, "GAIN 250 did not saturate the drive", &pulse);
    }
  }
}

void case_reset(Bench& bench) {
  const uint32_t fill = 10, flat = 30, decay = 10;
  Buffers buffers = bench.alloc_buffers(fill + flat + decay, true);
  Tables tables = bench.put_tables(bench.random_tables(fill + flat, 2.0), true);
  Descriptor desc = bench.base_desc(tables, buffers, fill, flat, decay);
  const uint32_t addr = static_cast<uint32_t>(bench.place(desc));
  auto clean = [&]() {
    bench.prepare(buffers);
    bench.run_pulse(addr, expect_flags({flag::kFlagDone}));
  };
  auto after_reset = [&]() {
    // The block idles with drive zero.
    bench.run(3ull * bench.div);
    if (bench.top->busy_o || bench.top->phase_o != flag::kPhIdle || bench.top->irq_o ||
        bench.top->dac_i_o != 0 || bench.top->dac_q_o != 0) {
      bench.sb.error(bench.cycle, "block not idle with drive zero after reset");
    }
  };
  clean();
  // Reset in the middle of flattop.
  bench.cfg.desc_addr = addr;
  bench.prepare(buffers);
  Pulse& mid = bench.trigger(expect_flags({flag::kFlagDone}));
  bench.goto_sample_mid(mid, fill + 5);
  bench.reset_block(7);
  after_reset();
  clean();
  // Reset during the descriptor fetch.
  bench.prepare(buffers);
  bench.trigger(expect_flags({flag::kFlagDone}));
  bench.run(12);
  bench.reset_block(3);
  after_reset();
  clean();
  // Reset while the block drains or writes status.
  bench.prepare(buffers);
  bench.trigger(expect_flags({flag::kFlagDone}));
  bench.run_until([&] { return bench.top->phase_o == flag::kPhDrain || bench.top->phase_o == flag::kPhStatus; },
                  (fill + flat + decay + 10ull) * bench.div, "drain phase");
  bench.reset_block(2);
  after_reset();
  clean();
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h).
  kudu_cov::arm(ctx.get());
  // An RTL assertion ends the case through the harness, so it still reports.
  ctx->fatalOnError(false);
  // commandArgsPlusMatch returns a shared buffer: copy each answer at once.
  auto plus_arg = [&ctx](const char* name) {
    const std::string match = ctx->commandArgsPlusMatch(name);
    const std::string prefix = std::string("+") + name;
    return match.size() >= prefix.size() ? match.substr(prefix.size()) : std::string();
  };
  const std::string case_name = plus_arg("case=");
  const std::string seed_text = plus_arg("seed=");
  const uint32_t seed = seed_text.empty() ? 1u : static_cast<uint32_t>(std::stoul(seed_text));
  const std::string debug_from = plus_arg("debug_from=");
  const std::string debug_to = plus_arg("debug_to=");
  const bool verbose = ctx->commandArgsPlusMatch("verbose")[0] != '\0';

  Bench bench(ctx.get(), seed);
  if (!debug_from.empty()) bench.debug_from = std::stoull(debug_from);
  if (!debug_to.empty()) bench.debug_to = std::stoull(debug_to);
  bench.sb.set_verbose(verbose);
  std::printf("INFO case %s seed %u SAMPLE_DIV %d MAX_SAMPLES %d BURST_LEN %d\n", case_name.c_str(),
              seed, bench.div, bench.max_samples, bench.burst_len);
  bool ran = true;
  try {
    bench.rst_n = false;
    bench.run(5);
    bench.rst_n = true;
    if (case_name == "closed_loop") {
      case_closed_loop(bench);
    } else if (case_name == "back_to_back") {
      case_back_to_back(bench);
    } else if (case_name == "lengths_short") {
      case_lengths(bench, false);
    } else if (case_name == "lengths_full") {
      bench.watchdog_limit = 3000000;
      case_lengths(bench, true);
    } else if (case_name == "rewrites") {
      case_rewrites(bench);
    } else if (case_name == "stall") {
      case_stall(bench);
    } else if (case_name == "errors") {
      case_errors(bench);
    } else if (case_name == "saturation") {
      case_saturation(bench);
    } else if (case_name == "reset") {
      case_reset(bench);
    } else {
      std::printf("ERROR unknown case '%s'\n", case_name.c_str());
      ran = false;
    }
    if (ran) {
      // Let the model catch up, then close the books.
      bench.run(2ull * bench.div);
      bench.sb.finish();
    }
  } catch (const CaseFailed& failure) {
    std::printf("ERROR case stopped: %s\n", failure.what());
  }
  if (ran) print_latency(bench);

  for (const std::string& violation : bench.mem.violations()) {
    std::printf("ERROR AXI: %s\n", violation.c_str());
  }
  int pulses = 0, failed_pulses = 0;
  for (const auto& pulse : bench.sb.pulses()) {
    ++pulses;
    failed_pulses += pulse->failed ? 1 : 0;
  }
  const int errors = bench.sb.errors() + bench.mem.violation_count();
  const bool real = ran && pulses > 0 && bench.sb.samples_checked() > 0;
  const bool pass = errors == 0 && real && !ctx->gotError();
  std::printf(
      "RESULT top_%s %s: pulses=%d failed_pulses=%d samples=%llu ticks=%llu captures=%llu "
      "axi_violations=%d errors=%d cycles=%llu max_rd_out=%d max_wr_out=%d\n",
      case_name.c_str(), pass ? "PASS" : "FAIL", pulses, failed_pulses,
      static_cast<unsigned long long>(bench.sb.samples_checked()),
      static_cast<unsigned long long>(bench.sb.ticks_checked()),
      static_cast<unsigned long long>(bench.sb.captures_checked()), bench.mem.violation_count(),
      errors, static_cast<unsigned long long>(bench.cycle), bench.mem.max_reads_outstanding(),
      bench.mem.max_writes_outstanding());
  bench.top->final();
  kudu_cov::write();
  return pass ? 0 : 1;
}
