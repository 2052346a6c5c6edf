// kudu_llrf inside a companion bench: its configuration and AXI pins, the memory and host model
// behind them, the clock, the trigger, the interrupt acknowledge and busy_o's pulse edges, shared
// by every bench that wraps kudu_tb_top. A bench derives from LlrfBench<its Verilated top>, drives
// its own pins in drive_inputs() and makes its checks in monitor(); the free functions serve a
// bench with its own clocking.
#pragma once

#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "coverage_write.h"
#include "host.h"
#include "kudu_model.h"

namespace kudu_bench {

constexpr int kPinW = 18;                  // kudu_llrf's DATA_W in every bench build
constexpr uint64_t kMemBytes = 4ull << 20;
constexpr int kTrigHighCycles = 6;
constexpr int kBusyRiseLimit = 12;         // trigger to busy_o, cycles
constexpr int kIrqAckDelay = 3;            // interrupt to its acknowledge, cycles
constexpr double kFullScale = 131072.0;    // 2^(N-1)
constexpr uint64_t kDescBytes = 128;       // a descriptor's size and alignment

// Codes of descriptor and table fields from real values: rounded half up, clipped to width.
inline int64_t clamp_bits(double value, int width) {
  const double hi = std::ldexp(1.0, width - 1) - 1;
  const double lo = -std::ldexp(1.0, width - 1);
  return static_cast<int64_t>(std::max(lo, std::min(hi, std::floor(value + 0.5))));
}
inline int64_t q_data(double value) { return clamp_bits(value * std::ldexp(1.0, kPinW - 1), kPinW); }  // Q1.17
inline int64_t q_cal(double value) { return clamp_bits(value * std::ldexp(1.0, kPinW - 3), kPinW); }   // C, D
inline int64_t q_gain(double value) { return clamp_bits(value * std::ldexp(1.0, kPinW - 9), kPinW); }  // GAIN
inline int64_t e_fmt(double value) { return clamp_bits(value * std::ldexp(1.0, 34), 32); }              // E format
inline kudu::Cplx c_data(std::complex<double> value) { return {q_data(value.real()), q_data(value.imag())}; }
inline kudu::Cplx c_efmt(std::complex<double> value) { return {e_fmt(value.real()), e_fmt(value.imag())}; }
// A Q1.17 amplitude as a squared limit (LSB 2^-34), as the interlock compares it.
inline uint64_t limit_sq(double amplitude) {
  const uint64_t code = static_cast<uint64_t>(std::llround(amplitude * kFullScale));
  return code * code;
}

// The cfg_i fields a bench holds for the whole run (the descriptor address moves per pulse).
struct LlrfPins {
  bool irq_en = true;
  uint32_t start_delay = 3;
  uint32_t adc_delay = 0;
  uint32_t rd_cache = 0x3, rd_prot = 0x2, wr_cache = 0x3, wr_prot = 0x2;
};

template <class Top>
void drive_llrf_cfg(Top& top, const LlrfPins& pins, uint32_t desc_addr) {
  top.cfg_enable_i = 1;
  top.cfg_irq_en_i = pins.irq_en;
  top.cfg_desc_addr_i = desc_addr;
  top.cfg_start_delay_i = pins.start_delay;
  top.cfg_rd_cache_i = pins.rd_cache;
  top.cfg_rd_prot_i = pins.rd_prot;
  top.cfg_wr_cache_i = pins.wr_cache;
  top.cfg_wr_prot_i = pins.wr_prot;
  top.cfg_adc_delay_i = pins.adc_delay;
}

template <class Top>
void drive_axi_slave(Top& top, const kudu_tb::AxiSlaveOut& slave) {
  top.aw_ready_i = slave.aw_ready;
  top.w_ready_i = slave.w_ready;
  top.b_valid_i = slave.b_valid;
  top.b_id_i = slave.b_id;
  top.b_resp_i = slave.b_resp;
  top.ar_ready_i = slave.ar_ready;
  top.r_valid_i = slave.r_valid;
  top.r_id_i = slave.r_id;
  top.r_data_i = slave.r_data;
  top.r_resp_i = slave.r_resp;
  top.r_last_i = slave.r_last;
}

template <class Top>
kudu_tb::AxiMasterOut read_axi_master(const Top& top) {
  kudu_tb::AxiMasterOut master;
  master.aw_valid = top.aw_valid_o;
  master.aw_id = top.aw_id_o;
  master.aw_addr = top.aw_addr_o;
  master.aw_len = top.aw_len_o;
  master.aw_size = top.aw_size_o;
  master.aw_burst = top.aw_burst_o;
  master.aw_lock = top.aw_lock_o;
  master.aw_cache = top.aw_cache_o;
  master.aw_prot = top.aw_prot_o;
  master.aw_qos = top.aw_qos_o;
  master.w_valid = top.w_valid_o;
  master.w_data = top.w_data_o;
  master.w_strb = top.w_strb_o;
  master.w_last = top.w_last_o;
  master.b_ready = top.b_ready_o;
  master.ar_valid = top.ar_valid_o;
  master.ar_id = top.ar_id_o;
  master.ar_addr = top.ar_addr_o;
  master.ar_len = top.ar_len_o;
  master.ar_size = top.ar_size_o;
  master.ar_burst = top.ar_burst_o;
  master.ar_lock = top.ar_lock_o;
  master.ar_cache = top.ar_cache_o;
  master.ar_prot = top.ar_prot_o;
  master.ar_qos = top.ar_qos_o;
  master.r_ready = top.r_ready_o;
  return master;
}

template <class Top>
kudu::Cplx dac_pins(const Top& top) {
  return {kudu::sign_extend(top.dac_i_o, kPinW), kudu::sign_extend(top.dac_q_o, kPinW)};
}
template <class Top>
kudu::Cplx mon_u_pins(const Top& top) {
  return {kudu::sign_extend(top.mon_u_i_o, kPinW), kudu::sign_extend(top.mon_u_q_o, kPinW)};
}
template <class Top>
kudu::Cplx mon_v_pins(const Top& top) {
  return {kudu::sign_extend(top.mon_v_i_o, kPinW), kudu::sign_extend(top.mon_v_q_o, kPinW)};
}

// The whole monitor port against the model's sample: u, v, index, phase, first and last.
template <class Top>
bool monitor_matches(const Top& top, const kudu::TickOut& out) {
  return mon_u_pins(top) == out.mon_u && mon_v_pins(top) == out.mon_v &&
         static_cast<int>(top.mon_index_o) == out.mon_index && static_cast<int>(top.mon_phase_o) == out.mon_phase &&
         (top.mon_first_o != 0) == out.mon_first && (top.mon_last_o != 0) == out.mon_last;
}

enum class BusyEdge { None, Rose, Fell };

// One tick of the model chain's kudu::Model, waiting for its DAC update or monitor sample.
struct ModelTick {
  uint64_t strobe = 0;        // cycle of its adc_strobe_o
  long tick = 0;
  kudu::TickOut out;
  bool pulse_sample = false;  // fill, flattop or decay
};

// Seed from +seed=N (1 without it).
inline uint32_t seed_plusarg(VerilatedContext* ctx) {
  const char* seed_arg = ctx->commandArgsPlusMatch("seed=");
  return (seed_arg && *seed_arg) ? static_cast<uint32_t>(std::stoul(std::string(seed_arg).substr(6))) : 1u;
}

// The simulation context of a bench run: its plusargs, coverage armed, and an RTL assertion
// reported to the bench (which fails the run) rather than aborting it.
inline std::unique_ptr<VerilatedContext> open_context(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  kudu_cov::arm(ctx.get());
  ctx->fatalOnError(false);
  return ctx;
}

template <class Top>
class LlrfBench {
 public:
  LlrfBench(VerilatedContext* ctx, uint32_t seed, const LlrfPins& llrf_pins, uint64_t watchdog_cycles,
            int error_cap = 25)
      : ctx_(ctx),
        top(new Top{ctx}),
        mem(kMemBytes, seed * 7919u + 11u, 8),
        host(mem, seed * 104729u + 3u),
        pins(llrf_pins),
        watchdog_limit(watchdog_cycles),
        error_cap_(error_cap) {}
  virtual ~LlrfBench() = default;

  void error(const std::string& what) {
    ++errors;
    if (errors <= error_cap_) std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle), what.c_str());
  }

  // One clock cycle: inputs, AXI slave, observation (out of reset), rising edge.
  void step() {
    if (cycle >= watchdog_limit) {
      error("watchdog: the run passed its budget of " + std::to_string(watchdog_limit) + " cycles");
      throw std::runtime_error("watchdog");
    }
    if (trig && cycle >= trig_off_at) trig = false;
    irq_ack = ack_pending && cycle == ack_at;
    if (irq_ack) ack_pending = false;
    before_cycle();
    host.tick(cycle);
    const kudu_tb::AxiSlaveOut& slave = mem.drive(cycle);
    top->rst_ni = rst_n;
    drive_llrf_cfg(*top, pins, cfg_desc_addr);
    top->trig_i = trig;
    top->irq_ack_i = irq_ack;
    drive_axi_slave(*top, slave);
    drive_inputs();
    top->clk_i = 0;
    top->eval();
    mem.observe(cycle, read_axi_master(*top), !rst_n);
    if (rst_n) {
      monitor();
      note_cycle_edges();
    }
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

  // Half a sample after a strobe: a trigger here is taken before the next tick.
  void goto_mid() {
    const uint64_t stop = cycle + 3ull * div;
    while (!(seen_strobe && cycle == last_strobe + div / 2)) {
      if (cycle >= stop) throw std::runtime_error("no strobe");
      step();
    }
  }

  // The status record of a pulse, writable and filled with the canary; returns its base.
  uint64_t alloc_status() {
    const uint64_t base = host.alloc(kudu_tb::Host::kStatusWords * 8, kudu_tb::Host::kStatusWords * 8);
    mem.allow_writes(base, base + kudu_tb::Host::kStatusWords * 8);
    host.fill_canary(base, kudu_tb::Host::kStatusWords);
    return base;
  }

  // Capture buffers for n_all samples and a margin of eight words that no capture may touch,
  // writable and filled with the canary.
  struct Captures {
    uint64_t ucap = 0, vcap = 0;
  };
  Captures alloc_captures(uint32_t n_all) {
    const uint64_t words = n_all + 8ull;
    Captures caps;
    caps.ucap = host.alloc(8 * words, 64);
    caps.vcap = host.alloc(8 * words, 64);
    for (const uint64_t base : {caps.ucap, caps.vcap}) {
      mem.allow_writes(base, base + 8 * words);
      host.fill_canary(base, words);
    }
    return caps;
  }

  // A table in memory, 8-byte aligned (one word where it is empty); returns its base.
  uint64_t place_table(const std::vector<kudu::Cplx>& values) {
    const uint64_t base = host.alloc(8ull * std::max<size_t>(values.size(), 1), 8);
    host.write_table(base, values);
    return base;
  }

  // A whole descriptor at a new aligned address, written at once (no pulse may be fetching it).
  uint64_t place_descriptor(const kudu::Descriptor& desc) {
    const uint64_t addr = host.alloc(kDescBytes, kDescBytes);
    host.place_descriptor(addr, desc, cycle);
    return addr;
  }

  // At dac_update_o: the DAC pins against the oldest model tick in flight (given to *due).
  bool check_dac_update(ModelTick* due = nullptr) {
    if (!top->dac_update_o) return false;
    if (llrf_q.empty()) {
      error("dac_update_o with no sample in flight");
      return false;
    }
    const ModelTick want = llrf_q.front();
    llrf_q.pop_front();
    const kudu::Cplx dac = dac_pins(*top);
    ++dac_checked;
    if (dac != want.out.dac) {
      error("tick " + std::to_string(want.tick) + ": DAC (" + std::to_string(dac.re) + ", " + std::to_string(dac.im) +
            "), model (" + std::to_string(want.out.dac.re) + ", " + std::to_string(want.out.dac.im) + ")");
    }
    if (due != nullptr) *due = want;
    return true;
  }

  // At mon_valid_o: the monitor port against the oldest model monitor sample (given to *due).
  bool check_monitor_sample(ModelTick* due = nullptr) {
    if (!top->mon_valid_o) return false;
    if (mon_q.empty()) {
      error("kudu_llrf monitor sample the model does not have");
      return false;
    }
    const ModelTick want = mon_q.front();
    mon_q.pop_front();
    const kudu::TickOut& out = want.out;
    ++mon_checked;
    if (!monitor_matches(*top, out)) {
      const kudu::Cplx mon_v = mon_v_pins(*top);
      error("tick " + std::to_string(want.tick) + ": monitor sample " + std::to_string(top->mon_index_o) + " v (" +
            std::to_string(mon_v.re) + ", " + std::to_string(mon_v.im) + ") differs from the model's " +
            std::to_string(out.mon_index) + " v (" + std::to_string(out.mon_v.re) + ", " +
            std::to_string(out.mon_v.im) + ")");
    }
    if (due != nullptr) *due = want;
    return true;
  }

  // trig_i high for a few cycles with the descriptor at desc_addr.
  void raise_trigger(uint64_t desc_addr) {
    cfg_desc_addr = static_cast<uint32_t>(desc_addr);
    mem.set_attrs(pins.rd_cache, pins.rd_prot, pins.wr_cache, pins.wr_prot);
    trig = true;
    trig_off_at = cycle + kTrigHighCycles;
  }

  // The running pulse's busy_o edges: it rises with the boundary strobe within kBusyRiseLimit
  // of the trigger (a trigger never taken stops the run), and falls at the pulse's end.
  template <class Plan>
  BusyEdge pulse_edge(Plan* running) {
    if (running == nullptr) return BusyEdge::None;
    const bool busy = top->busy_o;
    if (!running->started) {
      if (busy) {
        running->started = true;
        if (!top->boundary_o) error("busy_o rose without the boundary strobe");
        if (cycle - running->trig_cycle > kBusyRiseLimit) error("busy_o rose late");
        return BusyEdge::Rose;
      }
      if (cycle - running->trig_cycle > kBusyRiseLimit) {
        error("trigger not taken");
        throw std::runtime_error("trigger not taken");
      }
    } else if (!busy && busy_prev) {
      return BusyEdge::Fell;
    }
    return BusyEdge::None;
  }

  VerilatedContext* ctx_;
  std::unique_ptr<Top> top;
  kudu_tb::AxiMem mem;
  kudu_tb::Host host;
  LlrfPins pins;

  int div = 128;  // SAMPLE_DIV of the bench builds
  uint64_t cycle = 0;
  uint64_t watchdog_limit;
  bool rst_n = false;
  bool trig = false;
  uint64_t trig_off_at = 0;
  bool irq_ack = false, ack_pending = false, irq_prev = false;
  uint64_t ack_at = 0;
  uint32_t cfg_desc_addr = 0;
  bool busy_prev = false;
  bool seen_strobe = false;
  uint64_t last_strobe = 0;
  int irqs = 0;
  int errors = 0;
  std::deque<ModelTick> llrf_q;  // model ticks waiting for their DAC update
  std::deque<ModelTick> mon_q;   // model monitor samples waiting for mon_valid_o
  long dac_checked = 0, mon_checked = 0;

 protected:
  virtual void before_cycle() {}  // bench inputs that must be set before the host's tick
  virtual void drive_inputs() {}  // the bench's own pins, after kudu_llrf's
  virtual void monitor() = 0;     // checks, with the clock low, out of reset

  // Out of reset, after the bench's checks: the strobe's cycle, an interrupt's acknowledge
  // kIrqAckDelay cycles after it rises, and busy_o for its next edge.
  void note_cycle_edges() {
    if (top->adc_strobe_o) {
      last_strobe = cycle;
      seen_strobe = true;
    }
    const bool irq = top->irq_o;
    if (irq && !irq_prev) {
      ++irqs;
      ack_pending = true;
      ack_at = cycle + kIrqAckDelay;
    }
    irq_prev = irq;
    busy_prev = top->busy_o;
  }

 private:
  int error_cap_;
};

// kudu_llrf's abort after kudu_interlock's trip output rises in cycle trip_cycle:
// the trip shows on interlock_i in the next cycle, the sequencer sees it through
// its synchronizer (specification 8.1) and the DAC is zero three cycles later.
struct InterlockAbort {
  uint64_t pin_cycle = 0;
  uint64_t zero_cycle = 0;
  int index = 0;
};

inline InterlockAbort predict_interlock_abort(uint64_t trip_cycle, uint64_t first_tick_cycle, int sample_div,
                                              int adc_delay, int n_all) {
  InterlockAbort abort;
  abort.pin_cycle = trip_cycle + 1;
  const int64_t seen = kudu::abort_seen_cycle(kudu::AbortCause::Interlock, static_cast<int64_t>(abort.pin_cycle));
  abort.zero_cycle = static_cast<uint64_t>(seen) + 3;
  abort.index =
      kudu::abort_index_for_cycle(seen, static_cast<int64_t>(first_tick_cycle), sample_div, adc_delay, n_all);
  return abort;
}

}  // namespace kudu_bench
