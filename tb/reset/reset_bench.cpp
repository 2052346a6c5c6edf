// Resets of kudu_llrf (through kudu_tb_top, top-level properties bound) against the specification
// (3, 5.4, 6.4, 6.6, 6.9, 8.1, 8.2) and the bit-true model: outputs hold their reset values in reset
// and after the release until the block may first change them; a trigger edge inside a reset is no
// edge; every tick after a reset matches the model. Cases: +case=trigger_held (a reset in every
// phase), +case=trigger_edge (resets around a trig_i edge, over idle and done), +case=short_reset.
#include <verilated.h>

#include "coverage_write.h"

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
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
constexpr int kAdcDelay = 0;  // cfg_adc_delay_i of every pulse of the bench
// Where a reset check runs: in reset, after the release before the first clock edge, from the
// release up to where the specification lets the value first change (section 3, "Outputs in
// reset"), or between the strobes that may change a held value (6.6, 6.9).
enum ResetWindow : unsigned { kInReset = 0, kAfterRelease = 1, kUntilFirstChange = 2, kHeld = 3 };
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
constexpr int kTrigSeen = 2;
constexpr int kTrigToFetch = 3;
// The sequencer leaves status in h + 3, h the cycle of the status write's B handshake (8.1).
constexpr int kStatusBToDone = 3;
// B of the status write is held this long after its AW, so that the done cycle is known in
// advance; longer than any W and B latency of the memory model.
constexpr int kStatusBHold = 64;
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

// What the block is expected to show while it must be idle; status_o counts the pulses the
// bench triggered since the reset (5.4).
struct IdleWindow {
  bool on = false;
  const char* why = "";
  bool reported = false;
  uint32_t pulse_count = 0;
};

// A move of rst_ni inside one step of the clock: with the inputs of the falling half (where
// trig_i changes), after the falling half but before the rising edge, in the instant of the
// rising edge (assertion only: a release there breaks the recovery time), or with the clock
// high after the edge.
enum class RstMove { None, Assert, Release };
struct StepPlan {
  RstMove with_inputs = RstMove::None;
  RstMove before_edge = RstMove::None;
  bool assert_at_edge = false;
  RstMove after_edge = RstMove::None;
};

kudu::Cplx port_pair(uint32_t re, uint32_t im) {
  return kudu::Cplx{kudu::sign_extend(re, kDataW), kudu::sign_extend(im, kDataW)};
}
std::string cplx_text(const kudu::Cplx& value) {
  return std::to_string(value.re) + "," + std::to_string(value.im);
}

// The monitor payload of specification 6.9.
struct MonSample {
  kudu::Cplx u, v;
  int index = 0;
  int phase = 0;
  bool first = false;
  bool last = false;
  bool operator==(const MonSample& other) const {
    return u == other.u && v == other.v && index == other.index && phase == other.phase &&
           first == other.first && last == other.last;
  }
  bool operator!=(const MonSample& other) const { return !(*this == other); }
};
std::string mon_text(const MonSample& mon) {
  return "u " + cplx_text(mon.u) + " v " + cplx_text(mon.v) + " index " + std::to_string(mon.index) +
         " phase " + std::to_string(mon.phase) + " first " + std::to_string(mon.first) + " last " +
         std::to_string(mon.last);
}

// The emulator outputs that hold between updates (6.6).
struct EmuView {
  int64_t if_sample = 0;
  kudu::Cplx v;
  bool operator!=(const EmuView& other) const { return if_sample != other.if_sample || v != other.v; }
};

// What one tick of the sample timer showed at the pins, from its adc_strobe_o to the next.
struct TickObs {
  uint64_t strobe_cycle = 0;
  int64_t emu_if = 0;  // emu_if_o at the strobe: the IF sample the last update made for this tick
  int updates = 0;
  uint64_t update_cycle = 0;
  kudu::Cplx dac;
  int emu_valids = 0;
  uint64_t emu_valid_cycle = 0;
  kudu::Cplx emu_v;
  int mons = 0;
  uint64_t mon_cycle = 0;
  MonSample mon;
};

class Bench {
 public:
  Bench(VerilatedContext* ctx, Verdict& verdict, uint32_t seed)
      : ctx_(ctx),
        verdict_(verdict),
        top_(new Vkudu_tb_top{ctx}),
        mem_(kMemBytes, seed * 7919u + 11u, kBurstLen),
        host_(mem_, seed * 104729u + 3u),
        rng_(seed),
        model_(kudu::Config{}) {
    top_->clk_i = 0;
    top_->rst_ni = 1;
    apply(AxiSlaveOut{});
    top_->eval();
    div_ = static_cast<int>(top_->param_sample_div_o);
    max_samples_ = static_cast<int>(top_->param_max_samples_o);
    b_valid_prob_ = mem_.timing().b_valid_prob;
  }

  int div() const { return div_; }
  uint64_t cycle() const { return cycle_; }
  long rnd(long lo, long hi) { return std::uniform_int_distribution<long>(lo, hi)(rng_); }
  Vkudu_tb_top* top() { return top_.get(); }
  long ticks_compared() const { return ticks_compared_; }
  long samples_compared() const { return samples_compared_; }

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
    // The model runs the tables as they stand in memory, read back by the host.
    tables_ = host_.read_tables(desc);
    mem_.set_attrs(cfg_rd_cache_, cfg_rd_prot_, cfg_wr_cache_, cfg_wr_prot_);
  }

  // ---------------------------------------------------------------------------
  // Clocking: inputs, falling half, outputs observed, rising edge; rst_ni may move at any
  // of the points of the plan.
  // ---------------------------------------------------------------------------
  void step(const StepPlan& plan = StepPlan{}) {
    if (plan.with_inputs == RstMove::Assert) {
      rst_n_ = false;
      mem_.reset();
    } else if (plan.with_inputs == RstMove::Release) {
      rst_n_ = true;
    }
    const AxiSlaveOut& slave = mem_.drive(cycle_);
    apply(slave);
    top_->clk_i = 0;
    top_->eval();
    ctx_->timeInc(1);
    if (plan.with_inputs == RstMove::Assert) begin_reset_watch();
    const AxiMasterOut master = read_master();
    mem_.observe(cycle_, master, !rst_n_);
    for (const AxiEvent& event : mem_.events()) on_event(event);
    observe();
    move_reset(plan.before_edge);
    if (plan.assert_at_edge) {
      rst_n_ = false;
      top_->rst_ni = 0;
    }
    top_->clk_i = 1;
    top_->eval();
    ctx_->timeInc(1);
    if (plan.assert_at_edge) {
      mem_.reset();
      begin_reset_watch();
    }
    ++cycle_;
    if (top_->rst_ni) clocked_since_release_ = true;
    move_reset(plan.after_edge);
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
    release_with_next_inputs();
  }

  void assert_reset_now() {
    move_reset(RstMove::Assert);
    check_sim();
  }

  // rst_ni rises with the inputs of the next step, away from the rising edge.
  void release_with_next_inputs() { rst_n_ = true; }
  bool in_reset() const { return !rst_n_; }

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
    idle_.pulse_count = pulses_since_reset_;
  }
  uint32_t pulses_since_reset() const { return pulses_since_reset_; }
  bool idle_window_failed() const { return idle_.reported; }

  // What the last step observed before its rising edge.
  bool observed_out_of_reset() const { return observed_out_of_reset_; }
  int observed_phase() const { return observed_phase_; }
  const kudu_tb::StatusRec& observed_status() const { return observed_status_; }
  bool status_b_seen() const { return status_b_seen_; }
  uint64_t status_b_at() const { return status_b_at_; }

  // The model arms a pulse for the trigger the sequencer sees in cycle seen (E): its first
  // sample is the start_delay-th tick after E, ticks in E itself not counting (8.1).
  void expect_trigger(uint64_t seen) {
    arm_pending_ = true;
    arm_after_ = seen;
  }

  // ---------------------------------------------------------------------------
  // A whole pulse from a rising edge of trig_i applied in the next step: it must start at
  // E + 1, fetch its descriptor once, run every sample as the model does and reach done with
  // the given pulse_count. Returns false (and has reported) if it did not start.
  // ---------------------------------------------------------------------------
  bool pulse_from_edge(uint32_t expect_count, const char* what) { return pulse_after_rise(cycle_, expect_count, what); }

  // The same for trig_i rising in step rise, now or later (trig_i is low until then).
  bool pulse_after_rise(uint64_t rise, uint32_t expect_count, const char* what) {
    begin_pulse_watch();
    expect_trigger(rise + kTrigSeen);
    set_idle_window(true, "before the synchronized edge");
    ++pulses_since_reset_;
    // Idle through E = rise + 2; fetch from E + 1.
    while (cycle_ < rise + kTrigToFetch) {
      if (cycle_ >= rise) set_trig(true);
      step();
    }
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
    // The model has run the pulse once the tick after its last sample has begun.
    run_until([&] { return model_pulse_done_; }, 2L * div_ + 64, "the model's end of the pulse");
    check_against_model(what);
    return true;
  }

  // Runs pulse 1 from a rising edge up to the given phase, the given cycles into it.
  // Returns false if the phase was not reached or left too early.
  bool pulse_to_phase(int phase, long offset) {
    begin_pulse_watch();
    const uint64_t rise = cycle_;
    set_trig(true);
    expect_trigger(rise + kTrigSeen);
    ++pulses_since_reset_;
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

  // A pulse from a rising edge now, run until its status write's AW is accepted; trig_i falls
  // once the fetch has begun. The status write's B is then held until the returned cycle h,
  // and shown there at once, so the sequencer enters done in h + 3.
  uint64_t pulse_to_status_write(const char* what) {
    begin_pulse_watch();
    const uint64_t rise = cycle_;
    set_trig(true);
    expect_trigger(rise + kTrigSeen);
    ++pulses_since_reset_;
    run_until([&] { return cycle_ > rise + kTrigToFetch; }, kTrigToFetch + 2, "fetch of the pulse");
    verdict_.count();
    if (seen_phase_ != kPhFetch || seen_phase_at_ != rise + kTrigToFetch) {
      verdict_.fail(cycle_, "%s: phase %s in cycle E + 1 after the rising edge, expected fetch", what,
                    phase_name(seen_phase_));
      throw CaseFailed("no fetch");
    }
    set_trig(false);
    const uint64_t budget = (static_cast<uint64_t>(shape_.start_delay) + desc_.n_all() + 40) * div_;
    run_until([&] { return status_aw_seen_; }, static_cast<long>(budget), "the status write's AW");
    const uint64_t planned = status_aw_at_ + kStatusBHold;
    mem_.timing().b_valid_prob = 1.0;
    mem_.stall_b(cycle_, planned - cycle_);
    return planned;
  }

  // The memory's B timing as it was before pulse_to_status_write.
  void restore_b_timing() {
    mem_.timing().b_valid_prob = b_valid_prob_;
    mem_.stall_b(0, 0);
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

  void move_reset(RstMove move) {
    if (move == RstMove::None) return;
    rst_n_ = move == RstMove::Release;
    top_->rst_ni = rst_n_;
    top_->eval();
    ctx_->timeInc(1);
    if (!rst_n_) {
      mem_.reset();
      begin_reset_watch();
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
    top_->cfg_adc_delay_i = kAdcDelay;
    top_->trig_i = trig_;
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
    if (event.kind == AxiEvent::AwAccept && event.addr == desc_.status_base && !status_aw_seen_) {
      status_aw_seen_ = true;
      status_aw_at_ = event.cycle;
    }
    if (event.kind == AxiEvent::BResp && event.addr == desc_.status_base && !status_b_seen_) {
      status_b_seen_ = true;
      status_b_at_ = event.cycle;
    }
  }

  void report_idle(const char* what) {
    verdict_.count();
    if (idle_.reported) return;
    idle_.reported = true;
    verdict_.fail(cycle_,
                  "%s: %s (phase %s, busy %d, ARVALID %d, AWVALID %d, WVALID %d, irq %d, dac %d,%d, "
                  "pulse_count %u, expected %u)",
                  idle_.why, what, phase_name(top_->phase_o), top_->busy_o, top_->ar_valid_o,
                  top_->aw_valid_o, top_->w_valid_o, top_->irq_o, static_cast<int>(top_->dac_i_o),
                  static_cast<int>(top_->dac_q_o), top_->status_pulse_count_o, idle_.pulse_count);
  }

  EmuView read_emu() const {
    EmuView emu;
    emu.if_sample = kudu::sign_extend(top_->emu_if_o, kDataW);
    emu.v = port_pair(top_->emu_v_i_o, top_->emu_v_q_o);
    return emu;
  }

  MonSample read_mon() const {
    MonSample mon;
    mon.u = port_pair(top_->mon_u_i_o, top_->mon_u_q_o);
    mon.v = port_pair(top_->mon_v_i_o, top_->mon_v_q_o);
    mon.index = static_cast<int>(top_->mon_index_o);
    mon.phase = static_cast<int>(top_->mon_phase_o);
    mon.first = top_->mon_first_o;
    mon.last = top_->mon_last_o;
    return mon;
  }

  void observe() {
    const int phase = top_->phase_o;
    const bool dac_zero = top_->dac_i_o == 0 && top_->dac_q_o == 0;
    observed_out_of_reset_ = rst_n_;
    observed_phase_ = phase;
    observed_status_ = read_status_o();
    if (!rst_n_) {
      // Every control output is reset asynchronously (specification 8.2: idle, drive zero).
      verdict_.count();
      const std::string control = kudu_tb::control_reset_fault(*top_);
      if (!control.empty()) verdict_.fail(cycle_, "in reset: %s", control.c_str());
      check_reset_values("in reset", kInReset);
      seen_phase_ = phase;
      seen_phase_at_ = cycle_;
      // The held values start from the reset values, whatever the reset showed.
      emu_prev_ = EmuView{};
      mon_prev_ = MonSample{};
      return;
    }
    if (!clocked_since_release_) {
      // No clock edge has run since the release, so every output still holds its reset value
      // (specification 3). A reset shorter than a cycle is observed only here.
      const char* const when = "after the release, before its first clock edge";
      check_group(kudu_tb::control_reset_fault(*top_), when, kAfterRelease, kGroupControl);
      check_reset_values(when, kAfterRelease);
    } else {
      watch_first_change(phase);
      watch_held();
      watch_ticks();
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
      } else if (top_->status_pulse_count_o != idle_.pulse_count) {
        report_idle("status_o pulse_count is not the count of pulses triggered since the reset");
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

  // Specification 3, "Outputs in reset": each group keeps its reset value after the release
  // until the block may first drive it, and every cycle up to there is checked.
  void watch_first_change(int phase) {
    // emu_if_o and emu_v_*_o change only with emu_v_valid_o (6.6), and the emulator restarts from
    // zero state and updates with u = 0 outside fill and flattop (6.4), which leaves zero at zero.
    // So the first update that may change them is that of the first fill or flattop sample.
    if (emu_window_ && top_->emu_v_valid_o && driven_update_seen_) emu_window_ = false;
    if (emu_window_) {
      check_group(kudu_tb::emulator_reset_fault(*top_), "before the update of the first driven sample",
                  kUntilFirstChange, kGroupEmulator);
    }
    if (top_->dac_update_o && (phase == kPhFill || phase == kPhFlattop)) driven_update_seen_ = true;
    // status_o is loaded at the status exit (8.1), so it first changes in the done cycle.
    if (phase == kPhDone) status_window_ = false;
    if (status_window_) {
      check_group(kudu_tb::status_reset_fault(*top_), "before the first done", kUntilFirstChange, kGroupStatus);
    }
    // The monitor payload changes only with mon_valid_o (6.9).
    if (top_->mon_valid_o) mon_window_ = false;
    if (mon_window_) {
      check_group(kudu_tb::monitor_reset_fault(*top_), "before the first mon_valid_o", kUntilFirstChange,
                  kGroupMonitor);
    }
  }

  // The emulator outputs hold between emu_v_valid_o (6.6), the monitor payload between
  // mon_valid_o (6.9).
  void watch_held() {
    const EmuView emu = read_emu();
    verdict_.count();
    if (!top_->emu_v_valid_o && emu != emu_prev_) {
      report_once(kHeld, kGroupEmulator, "emulator outputs changed without emu_v_valid_o: emu_if %lld, emu_v %s, "
                  "held emu_if %lld, emu_v %s",
                  static_cast<long long>(emu.if_sample), cplx_text(emu.v).c_str(),
                  static_cast<long long>(emu_prev_.if_sample), cplx_text(emu_prev_.v).c_str());
    }
    emu_prev_ = emu;
    const MonSample mon = read_mon();
    verdict_.count();
    if (!top_->mon_valid_o && mon != mon_prev_) {
      report_once(kHeld, kGroupMonitor, "monitor payload changed without mon_valid_o: %s, held %s",
                  mon_text(mon).c_str(), mon_text(mon_prev_).c_str());
    }
    mon_prev_ = mon;
  }

  // Each tick's DAC update, emulator update, monitor sample and next IF sample, for the model.
  void watch_ticks() {
    if (top_->adc_strobe_o) {
      TickObs obs;
      obs.strobe_cycle = cycle_;
      obs.emu_if = kudu::sign_extend(top_->emu_if_o, kDataW);
      ticks_.push_back(obs);
      run_model();
    }
    const bool any = top_->dac_update_o || top_->emu_v_valid_o || top_->mon_valid_o;
    if (!any) return;
    verdict_.count();
    if (ticks_.empty()) {
      verdict_.fail(cycle_, "dac_update_o %d, emu_v_valid_o %d or mon_valid_o %d before any adc_strobe_o since "
                    "the reset", top_->dac_update_o, top_->emu_v_valid_o, top_->mon_valid_o);
      return;
    }
    TickObs& obs = ticks_.back();
    if (top_->dac_update_o) {
      ++obs.updates;
      obs.update_cycle = cycle_;
      obs.dac = port_pair(top_->dac_i_o, top_->dac_q_o);
    }
    if (top_->emu_v_valid_o) {
      ++obs.emu_valids;
      obs.emu_valid_cycle = cycle_;
      obs.emu_v = port_pair(top_->emu_v_i_o, top_->emu_v_q_o);
    }
    if (top_->mon_valid_o) {
      ++obs.mons;
      obs.mon_cycle = cycle_;
      obs.mon = read_mon();
    }
  }

  // Runs the model over every tick whose successor has begun, from the reset on; the pulse the
  // bench triggered is armed before the first tick after its E.
  void run_model() {
    while (ticks_.size() >= 2) {
      const TickObs& obs = ticks_[0];
      if (arm_pending_ && obs.strobe_cycle > arm_after_) {
        arm_pending_ = false;
        verdict_.count();
        if (model_.pulse_running()) {
          verdict_.fail(obs.strobe_cycle, "model: a pulse is triggered while the last one still runs");
        } else {
          model_.arm_pulse(desc_, tables_, std::max<int>(1, shape_.start_delay));
          model_armed_ = true;
          model_pulse_done_ = false;
          model_samples_.assign(desc_.n_all(), kudu::TickOut{});
        }
      }
      const kudu::TickOut out = model_.tick(kudu::TickIn{});
      compare_tick(obs, ticks_[1], out);
      if (model_armed_ && out.index >= 0 && static_cast<size_t>(out.index) < model_samples_.size()) {
        model_samples_[static_cast<size_t>(out.index)] = out;
      }
      if (model_armed_ && !model_.pulse_running()) {
        model_armed_ = false;
        model_pulse_done_ = true;
      }
      ticks_.pop_front();
    }
  }

  // One tick against the model (sections 6.3, 6.4, 6.6, 6.9, 7): one DAC update at the strobe
  // plus the controller latency, one emulator update, the monitor sample of a pulse sample only.
  void compare_tick(const TickObs& obs, const TickObs& next, const kudu::TickOut& out) {
    ++ticks_compared_;
    if (out.index >= 0 && !out.aborted) ++samples_compared_;
    const uint64_t at = obs.strobe_cycle;
    const int index = out.index;
    verdict_.count();
    const uint64_t want_update = at + static_cast<uint64_t>(kudu::ctrl_latency(kAdcDelay));
    if (obs.updates != 1 || obs.update_cycle != want_update) {
      verdict_.fail(at, "tick (sample %d): %d dac_update_o, last at cycle %llu, expected one at %llu", index,
                    obs.updates, static_cast<unsigned long long>(obs.update_cycle),
                    static_cast<unsigned long long>(want_update));
    }
    verdict_.count();
    if (obs.dac != out.dac) {
      verdict_.fail(at, "tick (sample %d): DAC %s at the update, model %s", index, cplx_text(obs.dac).c_str(),
                    cplx_text(out.dac).c_str());
    }
    verdict_.count();
    if (obs.emu_valids != 1 || obs.emu_v != out.emu_v) {
      verdict_.fail(at, "tick (sample %d): %d emu_v_valid_o, emu_v %s, model one with %s", index, obs.emu_valids,
                    cplx_text(obs.emu_v).c_str(), cplx_text(out.emu_v).c_str());
    }
    verdict_.count();
    if (next.emu_if != out.emu_if_next) {
      verdict_.fail(next.strobe_cycle, "tick (sample %d): emu_if_o %lld at the next tick, model %lld", index,
                    static_cast<long long>(next.emu_if), static_cast<long long>(out.emu_if_next));
    }
    verdict_.count();
    if (out.mon_valid) {
      MonSample want;
      want.u = out.mon_u;
      want.v = out.mon_v;
      want.index = out.mon_index;
      want.phase = out.mon_phase;
      want.first = out.mon_first;
      want.last = out.mon_last;
      if (obs.mons != 1 || obs.mon_cycle != obs.update_cycle + 1 || obs.mon != want) {
        verdict_.fail(at, "tick (sample %d): %d mon_valid_o, at cycle %llu with %s; model one the cycle after "
                      "the update with %s", index, obs.mons, static_cast<unsigned long long>(obs.mon_cycle),
                      mon_text(obs.mon).c_str(), mon_text(want).c_str());
      }
    } else if (obs.mons != 0) {
      verdict_.fail(at, "tick: mon_valid_o at cycle %llu for a tick that is no pulse sample",
                    static_cast<unsigned long long>(obs.mon_cycle));
    }
  }

  kudu_tb::StatusRec read_status_o() const {
    kudu_tb::StatusRec rec;
    rec.tag = top_->status_tag_o;
    rec.pulse_count = top_->status_pulse_count_o;
    rec.flags = top_->status_flags_o;
    rec.abort_index = top_->status_abort_index_o;
    rec.sat_count = top_->status_sat_count_o;
    rec.ignored_trigs = top_->status_ignored_trigs_o;
    rec.emu_sat_count = top_->status_emu_sat_count_o;
    rec.reserved = top_->status_reserved_o;
    rec.peak_drive_sq = top_->status_peak_drive_sq_o;
    rec.peak_field_sq = top_->status_peak_field_sq_o;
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
    char text[768];
    va_list args;
    va_start(args, fmt);
    std::vsnprintf(text, sizeof text, fmt, args);
    va_end(args);
    verdict_.fail(cycle_, "%s", text);
  }

  // A reset has begun: the reset values are due until the first clock edge after the release,
  // the first-change windows of the emulator, status_o and the monitor are open again, and the
  // model restarts as the block does, with no pulse armed.
  void begin_reset_watch() {
    clocked_since_release_ = false;
    emu_window_ = true;
    driven_update_seen_ = false;
    status_window_ = true;
    mon_window_ = true;
    reported_since_reset_ = 0;
    pulses_since_reset_ = 0;
    emu_prev_ = EmuView{};
    mon_prev_ = MonSample{};
    ack_at_ = 0;
    ticks_.clear();
    model_.reset();
    arm_pending_ = false;
    model_armed_ = false;
  }

  void begin_pulse_watch() {
    done_seen_ = false;
    desc_reads_ = 0;
    mon_indices_.clear();
    status_aw_seen_ = false;
    status_b_seen_ = false;
    model_pulse_done_ = false;
    // Canaries, so that only this pulse's writes count as written.
    host_.fill_canary(desc_.status_base, Host::kStatusWords);
    host_.fill_canary(desc_.ucap_base, desc_.n_all());
    host_.fill_canary(desc_.vcap_base, desc_.n_all());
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

  // The pulse statistics of 6.8 in status_o and in the record, and the capture buffers (5.3),
  // against the model's run of the same pulse.
  void check_against_model(const char* what) {
    const kudu_tb::StatusRec mem_rec = host_.read_status(desc_.status_base);
    const kudu_tb::StatusRec* const recs[] = {&done_status_, &mem_rec};
    for (const kudu_tb::StatusRec* rec : recs) {
      const char* where = rec == &done_status_ ? "status_o" : "record in memory";
      verdict_.count();
      if (rec->sat_count != model_.sat_count() || rec->emu_sat_count != model_.emu_sat_count() ||
          rec->peak_drive_sq != model_.peak_drive_sq() || rec->peak_field_sq != model_.peak_field_sq()) {
        verdict_.fail(done_cycle_, "%s: %s sat_count %u emu_sat_count %u peaks %u %u, model %d %d %u %u", what,
                      where, rec->sat_count, rec->emu_sat_count, rec->peak_drive_sq, rec->peak_field_sq,
                      model_.sat_count(), model_.emu_sat_count(), model_.peak_drive_sq(), model_.peak_field_sq());
      }
    }
    int wrong = 0;
    for (size_t index = 0; index < model_samples_.size(); ++index) {
      const kudu::TickOut& out = model_samples_[index];
      for (int buffer = 0; buffer < 2; ++buffer) {
        const uint64_t addr = (buffer == 0 ? desc_.ucap_base : desc_.vcap_base) + 8ull * index;
        const uint64_t want = out.capture ? kudu::pack_cplx(buffer == 0 ? out.cap_u : out.cap_v) : Host::kCanary;
        const uint64_t got = host_.read_word(addr);
        verdict_.count();
        if (got != want && wrong++ < 4) {
          verdict_.fail(done_cycle_, "%s: capture %s[%zu] 0x%016llx, model 0x%016llx", what,
                        buffer == 0 ? "u" : "v", index, static_cast<unsigned long long>(got),
                        static_cast<unsigned long long>(want));
        }
      }
    }
  }

  VerilatedContext* ctx_;
  Verdict& verdict_;
  std::unique_ptr<Vkudu_tb_top> top_;
  AxiMem mem_;
  Host host_;
  std::mt19937 rng_;
  int div_ = 0, max_samples_ = 0;
  double b_valid_prob_ = 0;
  uint64_t cycle_ = 0;
  bool rst_n_ = true;
  bool trig_ = false;
  uint32_t desc_addr_ = 0;
  kudu::Descriptor desc_;
  std::vector<kudu::TableEntry> tables_;
  PulseShape shape_{2, 1, 2, 2};
  uint32_t cfg_rd_cache_ = 3, cfg_rd_prot_ = 1, cfg_wr_cache_ = 7, cfg_wr_prot_ = 2;
  IdleWindow idle_;
  int seen_phase_ = kPhIdle;
  uint64_t seen_phase_at_ = 0;
  bool observed_out_of_reset_ = false;
  int observed_phase_ = kPhIdle;
  kudu_tb::StatusRec observed_status_;
  bool done_seen_ = false;
  kudu_tb::StatusRec done_status_;
  bool done_written_ = false;
  uint64_t done_cycle_ = 0;
  int desc_reads_ = 0;
  bool status_aw_seen_ = false;
  uint64_t status_aw_at_ = 0;
  bool status_b_seen_ = false;
  uint64_t status_b_at_ = 0;
  int violations_seen_ = 0;
  std::vector<uint32_t> mon_indices_;
  bool irq_prev_ = false;
  uint64_t ack_at_ = 0;
  // Reset watch (specification 3, 5.4, 6.4, 6.6, 6.9): none is armed before the first reset,
  // since the model starts from random state.
  bool clocked_since_release_ = true;
  bool emu_window_ = false;
  bool driven_update_seen_ = false;
  bool status_window_ = false;
  bool mon_window_ = false;
  EmuView emu_prev_;
  MonSample mon_prev_;
  uint32_t reported_since_reset_ = 0;  // one bit per window and group
  uint32_t pulses_since_reset_ = 0;
  // The bit-true model, restarted at every reset, run tick by tick against the pins.
  kudu::Model model_;
  std::deque<TickObs> ticks_;
  bool arm_pending_ = false;
  uint64_t arm_after_ = 0;
  bool model_armed_ = false;
  bool model_pulse_done_ = false;
  std::vector<kudu::TickOut> model_samples_;
  long ticks_compared_ = 0;
  long samples_compared_ = 0;
};

// Brings a bench out of a plain reset of a few cycles into idle with trig_i low.
void settle(Bench& bench) {
  bench.set_trig(false);
  bench.restore_b_timing();
  bench.reset_for(4);
  bench.run(2L * bench.div());
}

// The end of a scenario: the AXI protocol held and no RTL assertion fired in it.
void close_scenario(Bench& bench, Verdict& verdict, VerilatedContext* ctx, uint64_t errors_before) {
  bench.check_protocol();
  const uint64_t fired = ctx->errorCount() - errors_before;
  verdict.count();
  if (fired != 0) {
    verdict.fail(bench.cycle(), "%llu RTL assertion failures (messages above)", static_cast<unsigned long long>(fired));
  }
}

// ---------------------------------------------------------------------------
// Case trigger_held: pulse 1 starts on a rising edge and trig_i stays high; rst_ni falls
// in one phase for 1 to 10 cycles; trig_i is high through the reset and for three sample
// periods after the release, then low, then rising again. After the release the block must
// stay idle until that edge, and only the edge starts a pulse, which runs to done.
// ---------------------------------------------------------------------------
// The coverage counters live in the model: a case writes them before its bench (and the
// model) goes, on every way out, by declaring one of these after the bench.
struct CoverageWriter {
  ~CoverageWriter() { kudu_cov::write(); }
};

// The pulse a case runs after each reset, placed and settled into idle. At the default
// divider a pulse of five samples keeps the run short.
PulseShape start_case(Bench& bench, Verdict& verdict) {
  const bool slow = bench.div() >= 500;
  const PulseShape shape = slow ? PulseShape{2, 1, 2, 2} : PulseShape{3, 2, 3, 3};
  bench.place_pulse(shape);
  verdict.set_context("start");
  settle(bench);
  return shape;
}

int case_trigger_held(VerilatedContext* ctx, Verdict& verdict, uint32_t seed) {
  Bench bench(ctx, verdict, seed);
  CoverageWriter coverage_writer;
  const PulseShape shape = start_case(bench, verdict);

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
      close_scenario(bench, verdict, ctx, errors_before);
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
  std::printf("MEASURED %s scenarios=%d failed=%d reset_cycles=1..%ld sample_div=%d cycles=%llu ticks_vs_model=%ld "
              "samples_vs_model=%ld\n",
              verdict.run().c_str(), scenarios, failed, max_reset, bench.div(),
              static_cast<unsigned long long>(bench.cycle()), bench.ticks_compared(), bench.samples_compared());
  return scenarios;
}

// ---------------------------------------------------------------------------
// Case trigger_edge: rst_ni falls, or rises, on the cycles around a rising edge of trig_i: before
// it, with it and after it at the pins, at and after each capture edge of the two-flop
// synchronizer, and at and after the edge at which the sequencer takes a synchronized edge; over
// idle, and over the done phase, where the edge is seen in the done cycle (a trigger ignored by
// the pulse without the reset). Specification 8.1: "A trigger is a synchronized rising edge of
// trig_i. The edge detector resets high: a level that is high at the reset release is no edge,
// and a pulse needs trig_i seen low and then high again"; 8.2: "A trig_i level that is high at the
// release starts no pulse". So a pulse starts only when trig_i was low at a clock edge after the
// release (the synchronizer samples nothing in reset) and high at a later one, at E = p + 2 with
// p its first high edge; an edge that fell inside the reset starts none. After every scenario a
// clean edge starts a pulse that the model matches, counted 1 (or 2 after a pulse of the edge).
// ---------------------------------------------------------------------------
struct EdgeMove {
  const char* name;
  int step;        // the step that moves rst_ni, counted from the step where trig_i rises
  StepPlan plan;
  bool starts_pulse;  // a release only: the edge after it is a trigger
};

StepPlan plan_with(RstMove with_inputs, RstMove before_edge, bool assert_at_edge, RstMove after_edge) {
  StepPlan plan;
  plan.with_inputs = with_inputs;
  plan.before_edge = before_edge;
  plan.assert_at_edge = assert_at_edge;
  plan.after_edge = after_edge;
  return plan;
}

const std::vector<EdgeMove>& assert_moves() {
  static const std::vector<EdgeMove> kMoves = {
      {"asserted two cycles before trig_i rises", -2, plan_with(RstMove::None, RstMove::None, false, RstMove::Assert),
       false},
      {"asserted after the last edge before trig_i rises", -1,
       plan_with(RstMove::None, RstMove::None, false, RstMove::Assert), false},
      {"asserted with the rise of trig_i", 0, plan_with(RstMove::Assert, RstMove::None, false, RstMove::None), false},
      {"asserted after the rise of trig_i, before the first flop's capture edge", 0,
       plan_with(RstMove::None, RstMove::Assert, false, RstMove::None), false},
      {"asserted at the first flop's capture edge", 0, plan_with(RstMove::None, RstMove::None, true, RstMove::None),
       false},
      {"asserted between the two flops' capture edges", 0,
       plan_with(RstMove::None, RstMove::None, false, RstMove::Assert), false},
      {"asserted at the second flop's capture edge", 1, plan_with(RstMove::None, RstMove::None, true, RstMove::None),
       false},
      {"asserted after the second flop's capture edge", 1,
       plan_with(RstMove::None, RstMove::None, false, RstMove::Assert), false},
      {"asserted at the edge where the sequencer takes the synchronized edge", 2,
       plan_with(RstMove::None, RstMove::None, true, RstMove::None), false},
      {"asserted after the sequencer took the synchronized edge", 3,
       plan_with(RstMove::None, RstMove::None, false, RstMove::Assert), false},
  };
  return kMoves;
}

const std::vector<EdgeMove>& release_moves() {
  static const std::vector<EdgeMove> kMoves = {
      {"released two cycles before trig_i rises", -2, plan_with(RstMove::Release, RstMove::None, false, RstMove::None),
       true},
      {"released one cycle before trig_i rises", -1, plan_with(RstMove::Release, RstMove::None, false, RstMove::None),
       true},
      {"released after the last edge before trig_i rises", -1,
       plan_with(RstMove::None, RstMove::None, false, RstMove::Release), false},
      {"released with the rise of trig_i", 0, plan_with(RstMove::Release, RstMove::None, false, RstMove::None), false},
      {"released after the rise of trig_i, before the first flop's capture edge", 0,
       plan_with(RstMove::None, RstMove::Release, false, RstMove::None), false},
      {"released after the first flop's capture edge", 0,
       plan_with(RstMove::None, RstMove::None, false, RstMove::Release), false},
      {"released after the second flop's capture edge", 1,
       plan_with(RstMove::None, RstMove::None, false, RstMove::Release), false},
      {"released after the edge where the sequencer would take the synchronized edge", 2,
       plan_with(RstMove::None, RstMove::None, false, RstMove::Release), false},
  };
  return kMoves;
}

enum class Over { Idle, Done };

class EdgeCase {
 public:
  EdgeCase(Bench& bench, Verdict& verdict) : bench_(bench), verdict_(verdict) {}

  // rst_ni falls at the move, around trig_i rising in step rise; it is released after 1 to 4
  // more edges with trig_i high.
  void assert_scenario(Over over, const EdgeMove& move) {
    left_idle_ = false;
    uint64_t rise = 0;
    uint64_t done_at = 0;
    bench_.set_trig(false);
    if (over == Over::Idle) {
      bench_.run(bench_.rnd(8, bench_.div()));
      rise = bench_.cycle() + 2;
      bench_.set_idle_window(true, "before the reset, idle with no synchronized edge yet");
    } else {
      // The edge is seen in the done cycle D = h + 3: trig_i rises in D - 2 = h + 1.
      const uint64_t status_b = bench_.pulse_to_status_write("the pulse that runs into done");
      rise = status_b + 1;
      done_at = status_b + kStatusBToDone;
    }
    // The sequencer takes the edge when the reset comes after E: the model arms the pulse.
    if (over == Over::Idle && move.step > kTrigSeen) bench_.expect_trigger(rise + kTrigSeen);
    const uint64_t move_step = rise + static_cast<uint64_t>(static_cast<int64_t>(move.step));
    while (bench_.cycle() <= move_step) {
      const uint64_t now = bench_.cycle();
      if (now >= rise) bench_.set_trig(true);
      if (over == Over::Idle && now == rise + kTrigToFetch) close_idle_window();
      const uint32_t pulses = bench_.pulses_since_reset();
      bench_.step(now == move_step ? move.plan : StepPlan{});
      if (bench_.observed_out_of_reset()) check_before_reset(over, now, rise, done_at, pulses);
    }
    close_idle_window();
    if (left_idle_) throw CaseFailed("left idle before the reset");
    if (!bench_.in_reset()) throw std::logic_error("trigger_edge: the planned assertion did not happen");
    // 1 to 4 more edges in reset, and at least up to the rise of trig_i, so that an edge planned
    // after the assertion falls inside the reset.
    const long hold = bench_.rnd(1, 4);
    for (long count = 0; count < hold || bench_.cycle() <= rise; ++count) {
      if (bench_.cycle() >= rise) bench_.set_trig(true);
      bench_.step();
    }
    if (!bench_.top()->trig_i) throw std::logic_error("trigger_edge: trig_i not high at the release");
    bench_.release_with_next_inputs();
    after_release_held_high();
  }

  // rst_ni rises at the move, around trig_i rising in step rise; it fell at least one edge before.
  void release_scenario(Over over, const EdgeMove& move) {
    left_idle_ = false;
    bench_.set_trig(false);
    uint64_t done_at = 0;
    if (over == Over::Idle) {
      bench_.run(bench_.rnd(8, bench_.div()));
      bench_.set_idle_window(true, "before the reset, idle");
      bench_.assert_reset_now();
    } else {
      // rst_ni falls in the done cycle, after it was observed, before its closing edge.
      const uint64_t status_b = bench_.pulse_to_status_write("the pulse that runs into done");
      done_at = status_b + kStatusBToDone;
      while (bench_.cycle() <= done_at) {
        const uint64_t now = bench_.cycle();
        const uint32_t pulses = bench_.pulses_since_reset();
        bench_.step(now == done_at ? plan_with(RstMove::None, RstMove::Assert, false, RstMove::None) : StepPlan{});
        if (bench_.observed_out_of_reset()) check_before_reset(over, now, 0, done_at, pulses);
      }
    }
    close_idle_window();
    if (left_idle_) throw CaseFailed("left idle before the reset");
    const uint64_t rise = bench_.cycle() + static_cast<uint64_t>(bench_.rnd(3, 8));
    const uint64_t move_step = rise + static_cast<uint64_t>(static_cast<int64_t>(move.step));
    while (bench_.cycle() <= move_step) {
      const uint64_t now = bench_.cycle();
      if (now >= rise) bench_.set_trig(true);
      bench_.step(now == move_step ? move.plan : StepPlan{});
    }
    if (bench_.in_reset()) throw std::logic_error("trigger_edge: the planned release did not happen");
    if (move.starts_pulse) {
      // trig_i was low at an edge after the release: its rise is a trigger, seen at rise + 2.
      if (!bench_.pulse_after_rise(rise, 1, "the pulse of the edge after the release")) throw CaseFailed("no pulse");
      ++pulses_;
      bench_.set_trig(false);
      bench_.run(8);
      if (!bench_.pulse_from_edge(2, "the next clean trigger")) throw CaseFailed("next pulse");
      ++pulses_;
      bench_.set_trig(false);
      bench_.run(8);
      return;
    }
    bench_.set_trig(true);
    after_release_held_high();
  }

  int pulses() const { return pulses_; }

 private:
  // Before the reset the block follows 8.1: over idle it stays idle up to E and is in fetch at
  // E + 1; over done it is in status until D, in done at D and idle at D + 1 with the edge seen
  // in done counted in status_o (an ignored trigger), and the status B handshake falls at h.
  void check_before_reset(Over over, uint64_t now, uint64_t rise, uint64_t done_at, uint32_t pulses) {
    const int phase = bench_.observed_phase();
    if (over == Over::Idle) {
      if (now != rise + kTrigToFetch) return;
      verdict_.count();
      if (phase != kPhFetch) {
        verdict_.fail(now, "phase %s in cycle E + 1 after the rising edge, expected fetch", phase_name(phase));
      }
      return;
    }
    const uint64_t status_b = done_at - kStatusBToDone;
    if (now == status_b) {
      verdict_.count();
      if (!bench_.status_b_seen() || bench_.status_b_at() != status_b) {
        verdict_.fail(now, "the status write's B handshake not in its planned cycle %llu (seen %d at %llu)",
                      static_cast<unsigned long long>(status_b), bench_.status_b_seen(),
                      static_cast<unsigned long long>(bench_.status_b_at()));
        throw CaseFailed("status B not where planned");
      }
    }
    const int want = now < done_at ? kPhStatus : now == done_at ? kPhDone : kPhIdle;
    verdict_.count();
    if (phase != want) {
      verdict_.fail(now, "phase %s, expected %s (done in h + 3, h the status B handshake at %llu)",
                    phase_name(phase), phase_name(want), static_cast<unsigned long long>(status_b));
    }
    if (now == done_at + 1) {
      const kudu_tb::StatusRec& status = bench_.observed_status();
      verdict_.count();
      if (status.ignored_trigs != 1 || (status.flags & kFlagTrigIgnored) == 0 ||
          status.pulse_count != pulses) {
        verdict_.fail(now, "status_o the cycle after done: ignored_trigs %u, flags 0x%05x, pulse_count %u; expected "
                      "the trigger seen in done counted (1, trig_ignored) and pulse_count %u",
                      status.ignored_trigs, status.flags, status.pulse_count, pulses);
      }
    }
  }

  // trig_i high at the release is no edge: idle while it stays high and after it falls; then a
  // clean rising edge starts pulse 1 of the reset, which the model matches.
  void after_release_held_high() {
    bench_.set_idle_window(true, "after the release with trig_i high since inside the reset");
    bench_.run(bench_.rnd(16, bench_.div()));
    if (bench_.idle_window_failed()) throw CaseFailed("left idle after the release");
    bench_.set_trig(false);
    bench_.set_idle_window(true, "after trig_i fell");
    bench_.run(bench_.rnd(8, 40));
    if (bench_.idle_window_failed()) throw CaseFailed("left idle after trig_i fell");
    if (!bench_.pulse_from_edge(1, "the next clean trigger")) throw CaseFailed("next pulse");
    ++pulses_;
    bench_.set_idle_window(false, "");
    bench_.set_trig(false);
    bench_.run(8);
  }

  // Ends the idle window before the reset, keeping whether it failed.
  void close_idle_window() {
    left_idle_ = left_idle_ || bench_.idle_window_failed();
    bench_.set_idle_window(false, "");
  }

  Bench& bench_;
  Verdict& verdict_;
  int pulses_ = 0;
  bool left_idle_ = false;
};

int case_trigger_edge(VerilatedContext* ctx, Verdict& verdict, uint32_t seed) {
  Bench bench(ctx, verdict, seed);
  CoverageWriter coverage_writer;
  start_case(bench, verdict);
  // Each move a few times, at random points of the sample period and with random reset widths.
  const int kRepeats = 3;
  EdgeCase edge_case(bench, verdict);
  int scenarios = 0, failed = 0;
  for (Over over : {Over::Idle, Over::Done}) {
    for (int kind = 0; kind < 2; ++kind) {
      const std::vector<EdgeMove>& moves = kind == 0 ? assert_moves() : release_moves();
      for (const EdgeMove& move : moves) {
        for (int repeat = 0; repeat < kRepeats; ++repeat) {
          ++scenarios;
          const long fails_before = verdict.fails();
          const uint64_t errors_before = ctx->errorCount();
          char context[160];
          std::snprintf(context, sizeof context, "over %s, reset %s", over == Over::Idle ? "idle" : "done", move.name);
          verdict.set_context(context);
          try {
            if (kind == 0) {
              edge_case.assert_scenario(over, move);
            } else {
              edge_case.release_scenario(over, move);
            }
          } catch (const CaseFailed&) {
            bench.set_idle_window(false, "");
            settle(bench);
          }
          bench.restore_b_timing();
          close_scenario(bench, verdict, ctx, errors_before);
          if (verdict.fails() != fails_before) ++failed;
        }
      }
    }
  }
  std::printf("MEASURED %s scenarios=%d failed=%d pulses_after_reset=%d sample_div=%d cycles=%llu ticks_vs_model=%ld "
              "samples_vs_model=%ld\n",
              verdict.run().c_str(), scenarios, failed, edge_case.pulses(), bench.div(),
              static_cast<unsigned long long>(bench.cycle()), bench.ticks_compared(), bench.samples_compared());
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
  long ticks_total = 0;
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
      ticks_total += bench.ticks_compared();
      verdict.count();
      if (fired != 0) {
        verdict.fail(bench.cycle(), "%llu RTL assertion failures (messages above)",
                     static_cast<unsigned long long>(fired));
      }
      std::printf("short reset seed %u, %s: %llu assertion failures\n", model_seed, short_name(kind),
                  static_cast<unsigned long long>(fired));
    }
  }
  std::printf("MEASURED %s scenarios=%d assertion_failures=%ld ticks_vs_model=%ld\n", verdict.run().c_str(), scenarios,
              fired_total, ticks_total);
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
    } else if (case_name == "trigger_edge") {
      scenarios = case_trigger_edge(ctx.get(), verdict, seed);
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
