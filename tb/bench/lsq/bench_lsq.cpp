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
constexpr int kOrder = 2;  // POLY_ORDER of the bench build
constexpr int kAdcDelay = 0;
constexpr int kTrigHighCycles = 6;
constexpr int kBusyRiseLimit = 12;
constexpr uint64_t kMemBytes = 4ull << 20;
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

int64_t sext(uint64_t raw, int width) { return kudu::sign_extend(raw, width); }

int64_t q_data(double value) {
  const double scaled = std::floor(value * std::ldexp(1.0, kDataW - 1) + 0.5);
  return static_cast<int64_t>(std::max(-std::ldexp(1.0, kDataW - 1), std::min(std::ldexp(1.0, kDataW - 1) - 1, scaled)));
}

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

struct LlrfExpect {
  uint64_t strobe = 0;
  long tick = 0;
  kudu::TickOut out;
  bool pulse_sample = false;
};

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

class Bench {
 public:
  Bench(VerilatedContext* ctx, uint32_t seed)
      : ctx_(ctx),
        top(new Vkudu_tb_lsq_bench{ctx}),
        mem(kMemBytes, seed * 7919u + 11u, 8),
        host(mem, seed * 104729u + 3u),
        llrf_model(kudu::Config{kDataW, kStateW}),
        lsq_model(kOrder) {}

  void error(const std::string& what) {
    ++errors;
    if (errors <= 25) std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle), what.c_str());
  }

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

  void goto_mid() {
    const uint64_t stop = cycle + 3ull * div;
    while (!(seen_strobe && cycle == last_strobe + div / 2)) {
      if (cycle >= stop) throw std::runtime_error("no strobe");
      step();
    }
  }

  // Trigger mid-sample. The model chain takes kudu_lsq's boundary here: the
  // RTL's comes when busy_o rises a few cycles later, with no sample between.
  void trigger(PulsePlan& plan) {
    goto_mid();
    cfg_desc_addr = static_cast<uint32_t>(plan.addr);
    mem.set_attrs(kRdCache, kRdProt, kWrCache, kWrProt);
    plan.trig_cycle = cycle;
    trig = true;
    trig_off_at = cycle + kTrigHighCycles;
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

    // Feed-forward only: FF = 0.5 in fill and flattop; set point and GAIN unused.
    std::vector<Cplx> sp, gain_tab, ff;
    for (uint32_t index = 0; index < kFill + kFlat; ++index) {
      sp.push_back({0, 0});
      gain_tab.push_back({0, 0});
      ff.push_back({q_data(0.5), 0});
    }
    const uint64_t bytes = 8ull * sp.size();
    const uint64_t sp_base = host.alloc(bytes, 8);
    const uint64_t gain_base = host.alloc(bytes, 8);
    const uint64_t ff_base = host.alloc(bytes, 8);
    host.write_table(sp_base, sp);
    host.write_table(gain_base, gain_tab);
    host.write_table(ff_base, ff);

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
    desc.ucap_base = static_cast<uint32_t>(ucap);
    desc.vcap_base = static_cast<uint32_t>(vcap);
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
    plan.addr = host.alloc(128, 128);
    host.place_descriptor(plan.addr, desc, cycle);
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
  static constexpr uint32_t kRdCache = 0x3, kRdProt = 0x2, kWrCache = 0x3, kWrProt = 0x2;

  VerilatedContext* ctx_;
  std::unique_ptr<Vkudu_tb_lsq_bench> top;
  AxiMem mem;
  Host host;
  kudu::Model llrf_model;
  kudu_lsq::Model lsq_model;
  kudu_lsq::Cfg lsq_shadow;

  int div = 128;
  uint64_t cycle = 0;
  uint64_t watchdog_limit = 4000000;
  bool rst_n = false;
  bool trig = false;
  uint64_t trig_off_at = 0;
  bool irq_ack = false, ack_pending = false, irq_prev = false;
  uint64_t ack_at = 0;
  uint32_t cfg_desc_addr = 0;
  PulsePlan* running = nullptr;
  PulsePlan* accumulating = nullptr;  // the pulse whose record kudu_lsq owes
  bool busy_prev = false;
  uint64_t model_boundary_at = ~0ull;

  bool seen_strobe = false;
  uint64_t last_strobe = 0;
  long model_ticks = 0;
  Cplx last_emu_v;
  std::deque<LlrfExpect> llrf_q;
  std::deque<LlrfExpect> mon_q;
  std::map<uint64_t, kudu_lsq::Sample> lsq_in;  // model monitor samples by their valid cycle

  int errors = 0;
  long dac_checked = 0, mon_checked = 0, lsq_cycles = 0, lsq_dones = 0;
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
    top->lsq_cfg_i = kudu_lsq::pack_cfg(lsq_shadow);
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

  void monitor() {
    if (!rst_n) return;
    const bool strobe = top->adc_strobe_o;
    const bool busy = top->busy_o;
    if (strobe) {
      if (seen_strobe && cycle - last_strobe != static_cast<uint64_t>(div)) error("adc_strobe_o period off");
      model_tick();
      last_strobe = cycle;
      seen_strobe = true;
    }
    if (top->boundary_o) ++boundaries;

    if (top->dac_update_o) {
      if (llrf_q.empty()) {
        error("dac_update_o with no sample in flight");
      } else {
        const LlrfExpect want = llrf_q.front();
        llrf_q.pop_front();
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
        if (cycle != want.strobe + kudu::ctrl_latency(kAdcDelay) + 1) {
          error("monitor sample " + std::to_string(out.mon_index) + " not in the cycle after its DAC update");
        }
        if (mon_u != out.mon_u || mon_v != out.mon_v || static_cast<int>(top->mon_index_o) != out.mon_index ||
            static_cast<int>(top->mon_phase_o) != out.mon_phase || (top->mon_first_o != 0) != out.mon_first ||
            (top->mon_last_o != 0) != out.mon_last) {
          error("tick " + std::to_string(want.tick) + ": monitor sample " + std::to_string(top->mon_index_o) +
                " differs from the model's " + std::to_string(out.mon_index));
        }
      }
    }

    lsq_model_cycle();

    if (running != nullptr) {
      if (!running->started) {
        if (busy) {
          running->started = true;
          accumulating = running;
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
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  kudu_cov::arm(ctx.get());
  ctx->fatalOnError(false);
  const char* seed_arg = ctx->commandArgsPlusMatch("seed=");
  const uint32_t seed =
      (seed_arg && *seed_arg) ? static_cast<uint32_t>(std::stoul(std::string(seed_arg).substr(6))) : 1u;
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
