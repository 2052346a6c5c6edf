// Resets of kudu_llrf (through kudu_tb_top, top-level properties bound) against the specification
// (3, 5.4, 6.4, 6.6, 8.1, 8.2): every output holds its reset value in reset and up to the first
// clock edge after the release; the emulator outputs, status_o and the monitor payload read zero
// until the first pulse; a trigger held across a reset is no edge; a reset shorter than a cycle, from
// random initial state, fires no assertion. Cases: +case=trigger_held (every phase), +case=short_reset.
#include <verilated.h>

#include "coverage_write.h"

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vkudu_tb_top.h"
#include "axi_mem.h"
#include "host.h"
#include "kudu_model.h"
#include "reset_values.h"

using kudu_tb::AxiEvent;
using kudu_tb::AxiMasterOut;
using kudu_tb::AxiMem;
using kudu_tb::AxiSlaveOut;
using kudu_tb::Host;

namespace {

constexpr int kDataW = 18;
constexpr int kAxiAw = 32;
constexpr uint64_t kMemBytes = 1ull << 20;
constexpr int kBurstLen = 8;  // kudu_tb_top's BURST_LEN, which both builds keep
constexpr int kMaxPrints = 40;
// Where a reset check runs: in reset, after the release before the first clock edge, or in the
// window from the release to the first pulse (specification 3, "Outputs in reset").
enum ResetWindow : unsigned { kInReset = 0, kAfterRelease = 1, kNoPulse = 2 };
// The outputs of that paragraph, in the groups the reset checks report.
enum OutputGroup : unsigned { kGroupControl = 0, kGroupStrobes, kGroupEmulator, kGroupStatus, kGroupMonitor };

// phase_e of kudu_pkg (specification 8.1).
enum Phase : int {
  kPhIdle = 0,
  kPhFetch = 1,
  kPhWaitStart = 2,
  kPhFill = 3,
  kPhFlattop = 4,
  kPhDecay = 5,
  kPhDrain = 6,
  kPhStatus = 7,
  kPhDone = 8
};
const char* phase_name(int phase) {
  static const char* const kNames[] = {"idle",  "fetch", "wait-start", "fill", "flattop",
                                       "decay", "drain", "status",     "done"};
  return phase >= 0 && phase <= kPhDone ? kNames[phase] : "?";
}
// Status flags of specification 5.4.
constexpr uint32_t kFlagDone = 1u << 0;
constexpr uint32_t kFlagAborted = 1u << 2;
constexpr uint32_t kFlagTrigIgnored = 1u << 14;

// trig_i first high at the clock edge of cycle p: the two-flop synchronizer shows the
// edge to the sequencer in p + 2 (E), and the fetch phase starts at E + 1 (specification 8.1).
constexpr int kTrigToFetch = 3;
// trig_i stays high this many sample periods after a release, then falls.
constexpr int kHighAfterReleasePeriods = 3;
// A pulse of a few samples: the tests look at control, not at the per-sample path.
struct PulseShape {
  uint32_t fill, flat, decay;
  uint16_t start_delay;
};

struct CaseFailed : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// Failure count with capped prints; one per run.
class Verdict {
 public:
  explicit Verdict(std::string run) : run_(std::move(run)) {}
  void set_context(const std::string& context) { context_ = context; }
  void fail(uint64_t cycle, const char* fmt, ...) __attribute__((format(printf, 3, 4))) {
    ++fails_;
    if (fails_ > kMaxPrints) return;
    std::printf("FAIL cycle %llu [%s]: ", static_cast<unsigned long long>(cycle), context_.c_str());
    va_list args;
    va_start(args, fmt);
    std::vprintf(fmt, args);
    va_end(args);
    std::printf("\n");
  }
  void count() { ++checks_; }
  long fails() const { return fails_; }
  long checks() const { return checks_; }
  const std::string& run() const { return run_; }

 private:
  std::string run_;
  std::string context_;
  long fails_ = 0;
  long checks_ = 0;
};

// What the block is expected to show while it must be idle.
struct IdleWindow {
  bool on = false;
  const char* why = "";
  bool reported = false;
};

class Bench {
 public:
  Bench(VerilatedContext* ctx, Verdict& verdict, uint32_t seed)
      : ctx_(ctx),
        verdict_(verdict),
        top_(new Vkudu_tb_top{ctx}),
        mem_(kMemBytes, seed * 7919u + 11u, kBurstLen),
        host_(mem_, seed * 104729u + 3u),
        rng_(seed) {
    top_->clk_i = 0;
    top_->rst_ni = 1;
    apply(AxiSlaveOut{});
    top_->eval();
    div_ = static_cast<int>(top_->param_sample_div_o);
    max_samples_ = static_cast<int>(top_->param_max_samples_o);
  }

  int div() const { return div_; }
  uint64_t cycle() const { return cycle_; }
  long rnd(long lo, long hi) { return std::uniform_int_distribution<long>(lo, hi)(rng_); }
  Vkudu_tb_top* top() { return top_.get(); }

  // One descriptor for every pulse of the bench, with its tables and buffers.
  void place_pulse(const PulseShape& shape) {
    shape_ = shape;
    kudu::Descriptor desc;
    desc.tag = 0x7E5E7001u;
    desc.fb_en = false;
    desc.ff_en = true;  // a table, so the pulse reads memory after its fetch
    desc.cap_en = true;
    desc.det_emu = true;
    desc.fill_len = shape.fill;
    desc.flat_len = shape.flat;
    desc.decay_len = shape.decay;
    const uint32_t n_tab = desc.n_tab(), n_all = desc.n_all();
    desc_addr_ = static_cast<uint32_t>(host_.alloc(128, 128));
    desc.ff_base = static_cast<uint32_t>(host_.alloc(8ull * n_tab, 64));
    desc.ucap_base = static_cast<uint32_t>(host_.alloc(8ull * n_all, 64));
    desc.vcap_base = static_cast<uint32_t>(host_.alloc(8ull * n_all, 64));
    desc.status_base = static_cast<uint32_t>(host_.alloc(32, 32));
    desc.c = {1 << (kDataW - 3), 0};
    desc.d = {1 << (kDataW - 3), 0};
    desc.f = {int64_t{1} << 26, 0};
    desc.w_half_t = int64_t{1} << 22;
    std::vector<kudu::Cplx> ff(n_tab, kudu::Cplx{20000, -12000});
    host_.write_table(desc.ff_base, ff);
    mem_.allow_writes(desc.ucap_base, desc.ucap_base + 8ull * n_all);
    mem_.allow_writes(desc.vcap_base, desc.vcap_base + 8ull * n_all);
    mem_.allow_writes(desc.status_base, desc.status_base + 32);
    const kudu::FetchResult valid = kudu::validate_descriptor(desc, max_samples_, kAxiAw);
    if (!valid.ok() || !valid.status_ok) throw std::logic_error("bench descriptor is not valid");
    host_.place_descriptor(desc_addr_, desc, 0);
    desc_ = desc;
    mem_.set_attrs(cfg_rd_cache_, cfg_rd_prot_, cfg_wr_cache_, cfg_wr_prot_);
  }

  // ---------------------------------------------------------------------------
  // Clocking: inputs, falling half, outputs observed, rising edge.
  // ---------------------------------------------------------------------------
  void step() {
    const AxiSlaveOut& slave = mem_.drive(cycle_);
    apply(slave);
    top_->clk_i = 0;
    top_->eval();
    ctx_->timeInc(1);
    const AxiMasterOut master = read_master();
    mem_.observe(cycle_, master, !rst_n_);
    for (const AxiEvent& event : mem_.events()) on_event(event);
    observe();
    top_->clk_i = 1;
    top_->eval();
    ctx_->timeInc(1);
    ++cycle_;
    if (top_->rst_ni) clocked_since_release_ = true;
    check_sim();
  }

  void run(long cycles) {
    for (long count = 0; count < cycles; ++count) step();
  }

  template <typename Done>
  void run_until(Done done, long limit, const char* what) {
    const uint64_t stop = cycle_ + static_cast<uint64_t>(limit);
    while (!done()) {
      if (cycle_ >= stop) {
        verdict_.fail(cycle_, "%s not reached within %ld cycles (phase %s)", what, limit,
                      phase_name(top_->phase_o));
        throw CaseFailed(what);
      }
      step();
    }
  }

  // A reset of the given number of clock edges: rst_ni falls now, between edges (the clock
  // is high after the last step), and rises before the falling half after the last edge.
  void reset_for(int edges) {
    assert_reset_now();
    run(edges);
    rst_n_ = true;  // applied with the next step's inputs, away from the rising edge
  }

  void assert_reset_now() {
    rst_n_ = false;
    top_->rst_ni = 0;
    top_->eval();
    ctx_->timeInc(1);
    mem_.reset();
    begin_reset_watch();
    check_sim();
  }

  // rst_ni falls in the same instant as a rising clock edge and rises before the next edge:
  // with the clock still high, or with the falling half of the next step. At the first edge
  // of the model's life the outputs before it are power-up junk and are not observed.
  void reset_at_edge(bool release_while_high, bool first_edge = false) {
    const AxiSlaveOut& slave = mem_.drive(cycle_);
    apply(slave);
    top_->clk_i = 0;
    top_->eval();
    ctx_->timeInc(1);
    const AxiMasterOut master = read_master();
    mem_.observe(cycle_, master, first_edge || !rst_n_);
    if (!first_edge) {
      for (const AxiEvent& event : mem_.events()) on_event(event);
      observe();
    }
    rst_n_ = false;
    top_->rst_ni = 0;
    top_->clk_i = 1;
    top_->eval();
    ctx_->timeInc(1);
    mem_.reset();
    begin_reset_watch();
    ++cycle_;
    rst_n_ = true;
    if (release_while_high) {
      top_->rst_ni = 1;
      top_->eval();
    }
    check_sim();
  }

  // Before the first clock edge: rst_ni falls and rises again with the clock low.
  void reset_before_clock() {
    top_->rst_ni = 0;
    top_->eval();
    ctx_->timeInc(1);
    top_->rst_ni = 1;
    top_->eval();
    ctx_->timeInc(1);
    mem_.reset();
    begin_reset_watch();
    check_sim();
  }

  // The first edge of the model's life with rst_ni falling at it: clock and reset together.
  void first_edge_reset(bool release_while_high) { reset_at_edge(release_while_high, true); }

  // The memory model's protocol checker: every violation since the last call fails.
  void check_protocol() {
    verdict_.count();
    const int count = mem_.violation_count();
    if (count == violations_seen_) return;
    const std::vector<std::string>& kept = mem_.violations();
    for (size_t index = static_cast<size_t>(violations_seen_); index < kept.size(); ++index) {
      verdict_.fail(cycle_, "AXI protocol: %s", kept[index].c_str());
    }
    if (kept.size() < static_cast<size_t>(count)) verdict_.fail(cycle_, "AXI protocol: %d violations", count);
    violations_seen_ = count;
  }

  void set_trig(bool level) { trig_ = level; }
  void set_idle_window(bool on, const char* why) {
    idle_.on = on;
    idle_.why = why;
    idle_.reported = false;
  }
  bool idle_window_failed() const { return idle_.reported; }

  // ---------------------------------------------------------------------------
  // A whole pulse from a rising edge of trig_i applied in the next step: it must start at
  // E + 1, fetch its descriptor once, run every sample and reach done with pulse_count 1.
  // Returns false (and has reported) if it did not.
  // ---------------------------------------------------------------------------
  bool pulse_from_edge(uint32_t expect_count, const char* what) {
    begin_pulse_watch();
    const uint64_t rise = cycle_;
    set_trig(true);
    set_idle_window(true, "before the synchronized edge");
    // Idle through E = rise + 2; fetch from E + 1.
    while (cycle_ < rise + kTrigToFetch) step();
    const bool left_early = idle_.reported;
    set_idle_window(false, "");
    if (left_early) return false;
    step();  // the cycle E + 1, observed
    verdict_.count();
    if (seen_phase_at_ != rise + kTrigToFetch || seen_phase_ != kPhFetch) {
      verdict_.fail(cycle_, "%s: phase %s in cycle E + 1 after the rising edge, expected fetch", what,
                    phase_name(seen_phase_));
      return false;
    }
    const uint64_t budget = (static_cast<uint64_t>(shape_.start_delay) + desc_.n_all() + 40) * div_;
    run_until([&] { return done_seen_; }, static_cast<long>(budget), "done of the pulse");
    check_completion(expect_count, what);
    run_until([&] { return seen_phase_ == kPhIdle; }, 20, "idle after done");
    return true;
  }

  // Runs pulse 1 from a rising edge up to the given phase, the given cycles into it.
  // Returns false if the phase was not reached or left too early.
  bool pulse_to_phase(int phase, long offset) {
    begin_pulse_watch();
    const uint64_t rise = cycle_;
    set_trig(true);
    const uint64_t budget = (static_cast<uint64_t>(shape_.start_delay) + desc_.n_all() + 40) * div_;
    if (phase == kPhIdle) {
      run_until([&] { return done_seen_; }, static_cast<long>(budget), "done of pulse 1");
      run_until([&] { return seen_phase_ == kPhIdle; }, 20, "idle after pulse 1");
      run(offset);
      return top_->phase_o == kPhIdle && !top_->busy_o;
    }
    run_until([&] { return cycle_ > rise && top_->phase_o == phase; }, static_cast<long>(budget),
              phase_name(phase));
    for (long count = 0; count < offset; ++count) {
      step();
      if (top_->phase_o != phase) {
        verdict_.fail(cycle_, "pulse 1 left %s %ld cycles in, before the planned reset at %ld",
                      phase_name(phase), count + 1, offset);
        return false;
      }
    }
    return true;
  }

  const kudu::Descriptor& desc() const { return desc_; }
  uint32_t desc_addr() const { return desc_addr_; }

 private:
  void check_sim() {
    if (ctx_->gotFinish()) {
      verdict_.fail(cycle_, "$finish or $fatal reached in the RTL (see above)");
      throw CaseFailed("RTL finish");
    }
  }

  void apply(const AxiSlaveOut& slave) {
    top_->rst_ni = rst_n_;
    top_->cfg_enable_i = 1;
    top_->cfg_irq_en_i = 1;
    top_->cfg_desc_addr_i = desc_addr_;
    top_->cfg_start_delay_i = shape_.start_delay;
    top_->cfg_rd_cache_i = cfg_rd_cache_;
    top_->cfg_rd_prot_i = cfg_rd_prot_;
    top_->cfg_wr_cache_i = cfg_wr_cache_;
    top_->cfg_wr_prot_i = cfg_wr_prot_;
    top_->cfg_adc_delay_i = 0;
    top_->trig_i = trig_;
    if (trig_ && !trig_applied_ && rst_n_) no_trigger_since_reset_ = false;
    trig_applied_ = trig_;
    top_->interlock_i = 0;
    top_->irq_ack_i = ack_at_ != 0 && cycle_ == ack_at_;
    top_->adc_data_i = 0;
    top_->ext_drive_i_i = 0;
    top_->ext_drive_q_i = 0;
    top_->aw_ready_i = slave.aw_ready;
    top_->w_ready_i = slave.w_ready;
    top_->b_valid_i = slave.b_valid;
    top_->b_id_i = slave.b_id;
    top_->b_resp_i = slave.b_resp;
    top_->ar_ready_i = slave.ar_ready;
    top_->r_valid_i = slave.r_valid;
    top_->r_id_i = slave.r_id;
    top_->r_data_i = slave.r_data;
    top_->r_resp_i = slave.r_resp;
    top_->r_last_i = slave.r_last;
  }

  AxiMasterOut read_master() const {
    AxiMasterOut master;
    master.aw_valid = top_->aw_valid_o;
    master.aw_id = top_->aw_id_o;
    master.aw_addr = top_->aw_addr_o;
    master.aw_len = top_->aw_len_o;
    master.aw_size = top_->aw_size_o;
    master.aw_burst = top_->aw_burst_o;
    master.aw_lock = top_->aw_lock_o;
    master.aw_cache = top_->aw_cache_o;
    master.aw_prot = top_->aw_prot_o;
    master.aw_qos = top_->aw_qos_o;
    master.w_valid = top_->w_valid_o;
    master.w_data = top_->w_data_o;
    master.w_strb = top_->w_strb_o;
    master.w_last = top_->w_last_o;
    master.b_ready = top_->b_ready_o;
    master.ar_valid = top_->ar_valid_o;
    master.ar_id = top_->ar_id_o;
    master.ar_addr = top_->ar_addr_o;
    master.ar_len = top_->ar_len_o;
    master.ar_size = top_->ar_size_o;
    master.ar_burst = top_->ar_burst_o;
    master.ar_lock = top_->ar_lock_o;
    master.ar_cache = top_->ar_cache_o;
    master.ar_prot = top_->ar_prot_o;
    master.ar_qos = top_->ar_qos_o;
    master.r_ready = top_->r_ready_o;
    return master;
  }

  void on_event(const AxiEvent& event) {
    if (event.kind == AxiEvent::ArAccept) {
      if (idle_.on) {
        report_idle("AR request accepted");
      }
      if (event.addr == desc_addr_) ++desc_reads_;
    }
  }

  void report_idle(const char* what) {
    verdict_.count();
    if (idle_.reported) return;
    idle_.reported = true;
    verdict_.fail(cycle_,
                  "%s: %s (phase %s, busy %d, ARVALID %d, AWVALID %d, WVALID %d, irq %d, dac %d,%d, "
                  "pulse_count %u)",
                  idle_.why, what, phase_name(top_->phase_o), top_->busy_o, top_->ar_valid_o,
                  top_->aw_valid_o, top_->w_valid_o, top_->irq_o, static_cast<int>(top_->dac_i_o),
                  static_cast<int>(top_->dac_q_o), top_->status_pulse_count_o);
  }

  void observe() {
    const int phase = top_->phase_o;
    const bool dac_zero = top_->dac_i_o == 0 && top_->dac_q_o == 0;
    if (!rst_n_) {
      // Every control output is reset asynchronously (specification 8.2: idle, drive zero).
      verdict_.count();
      const std::string control = kudu_tb::control_reset_fault(*top_);
      if (!control.empty()) verdict_.fail(cycle_, "in reset: %s", control.c_str());
      check_reset_values("in reset", kInReset);
      seen_phase_ = phase;
      seen_phase_at_ = cycle_;
      return;
    }
    // Specification 6.4 and 6.6: after reset the emulator state is zero and it updates with u = 0
    // until a pulse drives it, so its outputs stay zero until the update of the first pulse sample,
    // L + 41 cycles after that sample's tick; the window closes at the first pulse phase seen.
    if (phase == kPhFill || phase == kPhFlattop || phase == kPhDecay) no_pulse_sample_since_reset_ = false;
    if (!clocked_since_release_) {
      // No clock edge has run since the release, so every output still holds its reset value
      // (specification 3). A reset shorter than a cycle is observed only here.
      const char* const when = "after the release, before its first clock edge";
      check_group(kudu_tb::control_reset_fault(*top_), when, kAfterRelease, kGroupControl);
      check_reset_values(when, kAfterRelease);
    } else {
      if (no_pulse_sample_since_reset_) {
        check_group(kudu_tb::emulator_reset_fault(*top_), "with no pulse sample since the reset", kNoPulse,
                    kGroupEmulator);
      }
      // Specification 5.4 and 6.9: status_o is zero after reset and the monitor payload changes
      // only with mon_valid_o, so both read zero until a trigger has started a pulse.
      if (no_trigger_since_reset_) {
        check_group(kudu_tb::status_reset_fault(*top_), "with no trigger since the reset", kNoPulse, kGroupStatus);
        check_group(kudu_tb::monitor_reset_fault(*top_), "with no trigger since the reset", kNoPulse,
                    kGroupMonitor);
      }
    }
    if (idle_.on) {
      verdict_.count();
      if (phase != kPhIdle || top_->busy_o) {
        report_idle("the sequencer left idle with no rising edge of trig_i");
      } else if (top_->ar_valid_o || top_->aw_valid_o || top_->w_valid_o) {
        report_idle("an AXI request while idle");
      } else if (!dac_zero || top_->mon_valid_o) {
        report_idle("drive or a monitor sample while idle");
      } else if (top_->irq_o) {
        report_idle("irq_o high with no pulse completed");
      } else if (top_->status_pulse_count_o != 0) {
        report_idle("status_o pulse_count is not 0 with no pulse since the reset");
      }
    }
    if (phase != seen_phase_) seen_phase_at_ = cycle_;
    seen_phase_ = phase;
    if (top_->mon_valid_o) mon_indices_.push_back(top_->mon_index_o);
    if (phase == kPhDone && !done_seen_) {
      done_seen_ = true;
      done_status_ = read_status_o();
      done_written_ = top_->status_written_o;
      done_cycle_ = cycle_;
    }
    if (top_->irq_o && !irq_prev_) ack_at_ = cycle_ + 3;
    irq_prev_ = top_->irq_o;
  }

  kudu_tb::StatusRec read_status_o() const {
    kudu_tb::StatusRec rec;
    rec.tag = top_->status_tag_o;
    rec.pulse_count = top_->status_pulse_count_o;
    rec.flags = top_->status_flags_o;
    rec.abort_index = top_->status_abort_index_o;
    rec.ignored_trigs = top_->status_ignored_trigs_o;
    return rec;
  }

  // Specification 3, "Outputs in reset": the groups beyond the control check of observe().
  void check_reset_values(const char* when, ResetWindow window) {
    check_group(kudu_tb::strobe_reset_fault(*top_), when, window, kGroupStrobes);
    check_group(kudu_tb::emulator_reset_fault(*top_), when, window, kGroupEmulator);
    check_group(kudu_tb::status_reset_fault(*top_), when, window, kGroupStatus);
    check_group(kudu_tb::monitor_reset_fault(*top_), when, window, kGroupMonitor);
  }

  // One group's check (tb/top/reset_values.h), counted once per observed cycle.
  void check_group(const std::string& fault, const char* when, ResetWindow window, OutputGroup group) {
    verdict_.count();
    if (!fault.empty()) report_once(window, group, "%s: %s", when, fault.c_str());
  }

  // A failure of one group in one window is printed and counted once per reset: a held wrong
  // value would otherwise fail every cycle of the window and hide the other scenarios' prints.
  void report_once(ResetWindow window, OutputGroup group, const char* fmt, ...)
      __attribute__((format(printf, 4, 5))) {
    const uint32_t key = 1u << (window * 8u + group);
    if ((reported_since_reset_ & key) != 0) return;
    reported_since_reset_ |= key;
    char text[512];
    va_list args;
    va_start(args, fmt);
    std::vsnprintf(text, sizeof text, fmt, args);
    va_end(args);
    verdict_.fail(cycle_, "%s", text);
  }

  // A reset has begun: the reset values are due until the first clock edge after the release,
  // and the zero windows of the emulator, status_o and the monitor are open again.
  void begin_reset_watch() {
    clocked_since_release_ = false;
    no_trigger_since_reset_ = true;
    no_pulse_sample_since_reset_ = true;
    reported_since_reset_ = 0;
  }

  void begin_pulse_watch() {
    done_seen_ = false;
    desc_reads_ = 0;
    mon_indices_.clear();
  }

  // Specification 5.4 and 8.1: a pulse that ran to its end has done set, not aborted,
  // abort_index 0, the descriptor's tag, pulse_count counting accepted triggers since reset,
  // no trigger ignored (trig_i has no edge while busy); its record is written and answered,
  // and the monitor showed every sample once, in order (6.9).
  void check_completion(uint32_t expect_count, const char* what) {
    const kudu_tb::StatusRec& got = done_status_;
    verdict_.count();
    if (got.pulse_count != expect_count) {
      verdict_.fail(done_cycle_, "%s: status_o pulse_count %u at done, expected %u", what, got.pulse_count,
                    expect_count);
    }
    verdict_.count();
    if ((got.flags & kFlagDone) == 0 || (got.flags & kFlagAborted) != 0 || got.abort_index != 0 ||
        got.tag != desc_.tag) {
      verdict_.fail(done_cycle_, "%s: status_o flags 0x%05x abort_index %u tag 0x%08x, expected done, not aborted, "
                    "index 0, tag 0x%08x",
                    what, got.flags, got.abort_index, got.tag, desc_.tag);
    }
    verdict_.count();
    if (got.ignored_trigs != 0 || (got.flags & kFlagTrigIgnored) != 0) {
      verdict_.fail(done_cycle_, "%s: %u ignored triggers with no edge while busy", what, got.ignored_trigs);
    }
    verdict_.count();
    if (!done_written_) verdict_.fail(done_cycle_, "%s: status record not written and answered OKAY", what);
    const kudu_tb::StatusRec mem_rec = host_.read_status(desc_.status_base);
    verdict_.count();
    if (mem_rec.pulse_count != expect_count || (mem_rec.flags & kFlagDone) == 0 ||
        (mem_rec.flags & kFlagAborted) != 0) {
      verdict_.fail(done_cycle_, "%s: record in memory: %s, expected pulse_count %u and done", what,
                    kudu_tb::status_text(mem_rec).c_str(), expect_count);
    }
    verdict_.count();
    if (desc_reads_ != 1) verdict_.fail(done_cycle_, "%s: %d descriptor reads, expected 1", what, desc_reads_);
    bool in_order = mon_indices_.size() == desc_.n_all();
    for (size_t index = 0; in_order && index < mon_indices_.size(); ++index) {
      in_order = mon_indices_[index] == index;
    }
    verdict_.count();
    if (!in_order) {
      verdict_.fail(done_cycle_, "%s: %zu monitor samples, expected indices 0 to %u once each", what,
                    mon_indices_.size(), desc_.n_all() - 1);
    }
  }

  VerilatedContext* ctx_;
  Verdict& verdict_;
  std::unique_ptr<Vkudu_tb_top> top_;
  AxiMem mem_;
  Host host_;
  std::mt19937 rng_;
  int div_ = 0, max_samples_ = 0;
  uint64_t cycle_ = 0;
  bool rst_n_ = true;
  bool trig_ = false;
  uint32_t desc_addr_ = 0;
  kudu::Descriptor desc_;
  PulseShape shape_{2, 1, 2, 2};
  uint32_t cfg_rd_cache_ = 3, cfg_rd_prot_ = 1, cfg_wr_cache_ = 7, cfg_wr_prot_ = 2;
  IdleWindow idle_;
  int seen_phase_ = kPhIdle;
  uint64_t seen_phase_at_ = 0;
  bool done_seen_ = false;
  kudu_tb::StatusRec done_status_;
  bool done_written_ = false;
  uint64_t done_cycle_ = 0;
  int desc_reads_ = 0;
  int violations_seen_ = 0;
  std::vector<uint32_t> mon_indices_;
  bool irq_prev_ = false;
  uint64_t ack_at_ = 0;
  // Reset watch (specification 3, 5.4, 6.4): none is armed before the first reset, since the
  // model starts from random state.
  bool clocked_since_release_ = true;
  bool no_trigger_since_reset_ = false;
  bool no_pulse_sample_since_reset_ = false;
  bool trig_applied_ = false;
  uint32_t reported_since_reset_ = 0;  // one bit per window and group
};

// Brings a bench out of a plain reset of a few cycles into idle with trig_i low.
void settle(Bench& bench) {
  bench.set_trig(false);
  bench.reset_for(4);
  bench.run(2L * bench.div());
}

// ---------------------------------------------------------------------------
// Case trigger_held: pulse 1 starts on a rising edge and trig_i stays high; rst_ni falls
// in one phase for 1 to 10 cycles; trig_i is high through the reset and for three sample
// periods after the release, then low, then rising again. After the release the block must
// stay idle until that edge, and only the edge starts a pulse, which runs to done.
// ---------------------------------------------------------------------------
int case_trigger_held(VerilatedContext* ctx, Verdict& verdict, uint32_t seed) {
  Bench bench(ctx, verdict, seed);
  // The coverage counters live in the model: write them before the bench (and its model)
  // goes, on every way out of this function (declared after it, so destroyed first).
  struct CoverageWriter {
    ~CoverageWriter() { kudu_cov::write(); }
  } coverage_writer;
  const bool slow = bench.div() >= 500;
  // At the default divider a pulse of five samples keeps the run short.
  const PulseShape shape = slow ? PulseShape{2, 1, 2, 2} : PulseShape{3, 2, 3, 3};
  bench.place_pulse(shape);
  verdict.set_context("start");
  settle(bench);

  struct Where {
    int phase;
    long max_offset;  // cycles into the phase at most; the short phases are hit early
  };
  const Where wheres[] = {{kPhFetch, 8},
                          {kPhWaitStart, 40},
                          {kPhFill, static_cast<long>(shape.fill - 1) * bench.div()},
                          {kPhFlattop, static_cast<long>(shape.flat) * bench.div() / 2},
                          {kPhDecay, static_cast<long>(shape.decay - 1) * bench.div()},
                          {kPhDrain, 2},
                          {kPhStatus, 1},
                          {kPhDone, 0},
                          {kPhIdle, 40}};
  int scenarios = 0, failed = 0;
  long max_reset = 0;
  int hits[kPhDone + 1] = {};
  const bool verbose = ctx->commandArgsPlusMatch("verbose")[0] != 0;
  for (const Where& where : wheres) {
    for (int edges = 1; edges <= 10; ++edges) {
      ++scenarios;
      const long fails_before = verdict.fails();
      const uint64_t errors_before = ctx->errorCount();
      char context[96];
      std::snprintf(context, sizeof context, "reset of %d cycles in %s", edges, phase_name(where.phase));
      verdict.set_context(context);
      try {
        // Pulse 1 from a rising edge at a random point of the sample period.
        bench.run(bench.rnd(4, bench.div()));
        const long offset = where.phase == kPhIdle ? bench.rnd(1, where.max_offset) : bench.rnd(0, where.max_offset);
        if (!bench.pulse_to_phase(where.phase, offset)) throw CaseFailed("phase not reached");
        // rst_ni low for the given edges with trig_i high throughout, from this phase.
        const int at_phase = bench.top()->phase_o;
        if (at_phase == where.phase && bench.top()->trig_i) ++hits[where.phase];
        if (verbose) {
          std::printf("scenario %d: reset of %d cycles at cycle %llu in %s\n", scenarios, edges,
                      static_cast<unsigned long long>(bench.cycle()), phase_name(at_phase));
        }
        bench.reset_for(edges);
        max_reset = std::max<long>(max_reset, edges);
        bench.set_idle_window(true, "after the release with trig_i held high");
        bench.run(static_cast<long>(kHighAfterReleasePeriods) * bench.div());
        if (bench.idle_window_failed()) throw CaseFailed("left idle after the release");
        bench.set_trig(false);
        bench.set_idle_window(true, "after trig_i fell");
        bench.run(bench.rnd(8, 40));
        if (bench.idle_window_failed()) throw CaseFailed("left idle after the release");
        // The new rising edge: pulse_count counts from the reset, so this pulse is 1.
        if (!bench.pulse_from_edge(1, "the pulse of the new edge")) throw CaseFailed("new pulse");
        bench.set_idle_window(false, "");
        // trig_i falls again so the next scenario begins with a rising edge.
        bench.set_trig(false);
        bench.run(8);
      } catch (const CaseFailed&) {
        // Recover: a plain reset with trig_i low, then idle.
        bench.set_idle_window(false, "");
        settle(bench);
      }
      bench.check_protocol();
      const uint64_t fired = ctx->errorCount() - errors_before;
      verdict.count();
      if (fired != 0) {
        verdict.fail(bench.cycle(), "%llu RTL assertion failures (messages above)",
                     static_cast<unsigned long long>(fired));
      }
      if (verdict.fails() != fails_before) ++failed;
    }
  }
  // Every planned reset fell in its phase with trig_i high.
  for (const Where& where : wheres) {
    verdict.count();
    if (hits[where.phase] != 10) {
      verdict.fail(bench.cycle(), "%d of 10 resets fell in %s with trig_i high", hits[where.phase],
                   phase_name(where.phase));
    }
  }
  std::printf("MEASURED %s scenarios=%d failed=%d reset_cycles=1..%ld sample_div=%d cycles=%llu\n",
              verdict.run().c_str(), scenarios, failed, max_reset, bench.div(),
              static_cast<unsigned long long>(bench.cycle()));
  return scenarios;
}

// ---------------------------------------------------------------------------
// Case short_reset: from random initial state (every seed a fresh model), a reset that no
// clock edge sees whole: rst_ni falls in the instant of a rising edge and rises before the
// next one (with the clock high, or with its falling half), or falls and rises before the
// clock has ever ticked; also the edge-aligned reset in the middle of a pulse's fill. Then
// idle with drive zero for two sample periods, no assertion fired, and a normal pulse.
// ---------------------------------------------------------------------------
enum class Short { EdgeReleaseHigh, EdgeReleaseLow, BeforeClock, MidPulseEdge };
const char* short_name(Short kind) {
  switch (kind) {
    case Short::EdgeReleaseHigh: return "at an edge, released with the clock high";
    case Short::EdgeReleaseLow: return "at an edge, released with the falling half";
    case Short::BeforeClock: return "released before the first clock edge";
    case Short::MidPulseEdge: return "at an edge in fill, released with the clock high";
  }
  return "?";
}

// Every scenario has a context of its own (a model cannot join a context whose time has
// run); the contexts and models stay alive until their coverage is written.
struct Kept {
  std::vector<std::unique_ptr<VerilatedContext>> contexts;
  std::vector<std::unique_ptr<Bench>> benches;
};

int case_short_reset(int argc, char** argv, Verdict& verdict, uint32_t seed, Kept& keep) {
  const int kSeeds = 6;
  int scenarios = 0;
  long fired_total = 0;
  for (int index = 0; index < kSeeds; ++index) {
    for (Short kind : {Short::EdgeReleaseHigh, Short::EdgeReleaseLow, Short::BeforeClock, Short::MidPulseEdge}) {
      ++scenarios;
      const uint32_t model_seed = seed * 1000u + static_cast<uint32_t>(index) * 10u + static_cast<uint32_t>(kind);
      // Each model starts from its own random state (+verilator+rand+reset+2).
      keep.contexts.emplace_back(new VerilatedContext);
      VerilatedContext* ctx = keep.contexts.back().get();
      ctx->commandArgs(argc, argv);
      ctx->fatalOnError(false);
      ctx->errorLimit(1000000);
      ctx->randSeed(static_cast<int>(model_seed));
      Verilated::threadContextp(ctx);
      keep.benches.emplace_back(new Bench(ctx, verdict, model_seed));
      Bench& bench = *keep.benches.back();
      bench.place_pulse(PulseShape{3, 2, 3, 3});
      char context[128];
      std::snprintf(context, sizeof context, "seed %u, reset %s", model_seed, short_name(kind));
      verdict.set_context(context);
      const uint64_t errors_before = ctx->errorCount();
      try {
        switch (kind) {
          case Short::EdgeReleaseHigh:
          case Short::EdgeReleaseLow: bench.first_edge_reset(kind == Short::EdgeReleaseHigh); break;
          case Short::BeforeClock: bench.reset_before_clock(); break;
          case Short::MidPulseEdge:
            // A plain reset first, then a pulse into fill, then the edge-aligned reset.
            settle(bench);
            if (!bench.pulse_to_phase(kPhFill, bench.rnd(0, bench.div()))) throw CaseFailed("fill not reached");
            bench.set_trig(false);
            bench.reset_at_edge(true);
            break;
        }
        bench.set_trig(false);
        bench.set_idle_window(true, "after the short reset");
        bench.run(2L * bench.div());
        if (bench.idle_window_failed()) throw CaseFailed("not idle after the short reset");
        if (!bench.pulse_from_edge(1, "the first pulse after the short reset")) throw CaseFailed("pulse");
        bench.set_trig(false);
        bench.run(8);
      } catch (const CaseFailed&) {
      }
      bench.check_protocol();
      const uint64_t fired = ctx->errorCount() - errors_before;
      fired_total += static_cast<long>(fired);
      verdict.count();
      if (fired != 0) {
        verdict.fail(bench.cycle(), "%llu RTL assertion failures (messages above)",
                     static_cast<unsigned long long>(fired));
      }
      std::printf("short reset seed %u, %s: %llu assertion failures\n", model_seed, short_name(kind),
                  static_cast<unsigned long long>(fired));
    }
  }
  std::printf("MEASURED %s scenarios=%d assertion_failures=%ld\n", verdict.run().c_str(), scenarios, fired_total);
  return scenarios;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  // An assertion fails the run; counting instead of stopping lets every one of them show.
  ctx->fatalOnError(false);
  ctx->errorLimit(1000000);
  kudu_cov::arm(ctx.get());
  const char* case_arg = ctx->commandArgsPlusMatch("case=");
  const std::string case_name = case_arg && *case_arg ? std::string(case_arg).substr(6) : "";
  const char* run_arg = ctx->commandArgsPlusMatch("run=");
  const std::string run = run_arg && *run_arg ? std::string(run_arg).substr(5) : "reset_" + case_name;
  const char* seed_arg = ctx->commandArgsPlusMatch("seed=");
  const uint32_t seed =
      seed_arg && *seed_arg ? static_cast<uint32_t>(std::strtoul(seed_arg + 6, nullptr, 0)) : 1u;

  Verdict verdict(run);
  Kept keep;
  int scenarios = 0;
  try {
    if (case_name == "trigger_held") {
      scenarios = case_trigger_held(ctx.get(), verdict, seed);
    } else if (case_name == "short_reset") {
      scenarios = case_short_reset(argc, argv, verdict, seed, keep);
    } else {
      verdict.fail(0, "unknown +case=%s", case_name.c_str());
    }
  } catch (const std::exception& error) {
    verdict.fail(0, "case stopped: %s", error.what());
  }
  Verilated::threadContextp(ctx.get());
  // Every assertion failure was charged to its scenario; any outside one fails too.
  uint64_t rtl_errors = ctx->errorCount();
  for (const auto& other : keep.contexts) rtl_errors += other->errorCount();
  if (rtl_errors != 0 && verdict.fails() == 0) {
    verdict.fail(0, "%llu RTL assertion failures (messages above)", static_cast<unsigned long long>(rtl_errors));
  }
  const bool pass = verdict.fails() == 0 && verdict.checks() > 0 && scenarios > 0;
  std::printf("RESULT %s %s: scenarios=%d checks=%ld failures=%ld rtl_assertion_failures=%llu\n", run.c_str(),
              pass ? "PASS" : "FAIL", scenarios, verdict.checks(), verdict.fails(),
              static_cast<unsigned long long>(rtl_errors));
  std::fflush(stdout);
#if VM_COVERAGE
  // The scenario contexts' data next to the run's own file, each in a file of its own.
  for (size_t index = 0; index < keep.contexts.size(); ++index) {
    VerilatedContext* other = keep.contexts[index].get();
    other->coveragep()->write(other->coverageFilename() + "." + std::to_string(index + 1) + ".dat");
  }
#endif
  kudu_cov::write();
  return pass ? 0 : 1;
}
