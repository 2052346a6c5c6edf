// Unit test of kudu_sequencer against the pulse life cycle of the specification (sections
// 4, 5.4, 6.8, 8 and the sequencer's port contract). The bench plays the sample timer,
// descriptor fetch, prefetch, capture, controller, monitor and AXI-idle signals, and
// checks every cycle: roles (last and next_slope included), the ADC capture delay, the
// abort index of every cause from the cycle it is seen, the 32-byte record with the
// monitor's figures, and the drain that waits for the monitor.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkudu_tb_seq.h"
#include "kudu_model.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

// Bench timing. The sequencer takes ticks from outside, so the bench runs the
// smallest legal sample divider to keep pulses short.
constexpr long kDiv = 128;
constexpr int kDelayMax = 14;                 // largest ADC capture delay; 15 acts as 14
constexpr uint32_t kAxiAw = 24;               // test.mk builds with -GAXI_AW=24
constexpr long kWatchdogCycles = 40'000'000;  // the whole run needs about 7 million
constexpr long kPulseTimeout = 400'000;       // the longest scenario takes about 160,000
constexpr long kDoneWindow = 12;              // cycles allowed from "may finish" to busy_o low
constexpr long kFetchStartWindow = 4;         // trigger edge to fetch_start_o
constexpr long kStartWindow = 4;              // fetch_done_i to pf_start_o
constexpr long kForceZeroLatency = 2;         // cause seen to force_zero_o (spec 8.1)
constexpr long kResetCycles = 3;
// A trigger held across a reset stays high this long after the release, then low this long
// before the next scenario's edge (spec 8.1: a level high at the release is no edge).
constexpr long kTrigHeldAfterRelease = 3 * kDiv;
constexpr long kTrigLowBeforeEdge = 12;
constexpr uint32_t kSat16 = 0xFFFF;
constexpr int kPrimedEntries = 17;  // the staging register and the 16-entry FIFO
constexpr int kEmuLatencyMax = 64;  // DAC update to the emulator's result (monitor idle)

// Status flag bits, spec section 5.4.
enum : int {
  SfDone = 0,
  SfSkipped,
  SfAborted,
  SfAddrErr,
  SfDescBusErr,
  SfTorn,
  SfLenErr,
  SfAlignErr,
  SfLateStart,
  SfUnderrun,
  SfRdErr,
  SfWrErr,
  SfCapOverflow,
  SfInterlock,
  SfTrigIgnored,
  SfSaturated,
  SfEmuStateSat,
  SfEmuOutSat
};
// phase_e and slope_sel_e encodings of kudu_pkg.
enum : int { PhIdle = 0, PhFetch, PhWaitStart, PhFill, PhFlattop, PhDecay, PhDrain, PhStatus, PhDone };
enum : int { SlopeNone = 0, SlopeFill = 1, SlopeFlat = 2 };

enum class Outcome { Accept, LenErr, AlignErr, LenAlignErr, BusErr, Torn };
enum class Timing { OnTime, LateNotAccepted, LateNotPrimed };
enum class Cause { None, Underrun, RdErr, CapWrErr, CapOverflow, Interlock };
enum class Where { Fetch, WaitStart, Sample };
// Where in its sample a cause falls: anywhere, the cycle before the DAC-load cycle,
// the DAC-load cycle itself, or the DAC-update cycle right after it.
enum class Offset { Random, BeforeLoad, AtLoad, AtUpdate };

const char* cause_name(Cause cause) {
  switch (cause) {
    case Cause::None: return "none";
    case Cause::Underrun: return "underrun";
    case Cause::RdErr: return "rd_err";
    case Cause::CapWrErr: return "cap_wr_err";
    case Cause::CapOverflow: return "cap_overflow";
    case Cause::Interlock: return "interlock";
  }
  return "?";
}

int clamp_delay(int delay) { return std::min(delay, kDelayMax); }

struct Desc {
  uint32_t tag = 0x1234;
  bool fb_en = true, ff_en = true, cap_en = true;
  uint32_t fill = 3, flat = 4, decay = 2;
  uint32_t ub_start = 1, ub_len = 3;
  uint32_t status_base = 0x8000;
  uint32_t n_tab() const { return fill + flat; }
  uint32_t n_all() const { return fill + flat + decay; }
  int slope_of(long k) const {
    if (k < static_cast<long>(fill)) return SlopeFill;
    if (k < static_cast<long>(n_tab())) return SlopeFlat;
    return SlopeNone;
  }
};

// The monitor's figures of 6.8 as the bench's monitor shows them.
struct Figures {
  uint32_t peak_drive = 0, peak_field = 0;
  uint32_t count = 0;
  bool state_sat = false, out_sat = false;
  bool operator==(const Figures& other) const {
    return peak_drive == other.peak_drive && peak_field == other.peak_field && count == other.count &&
           state_sat == other.state_sat && out_sat == other.out_sat;
  }
};

struct Scenario {
  std::string name = "random";
  bool enable = true, irq_en = true;
  uint32_t desc_addr = 0x1000;
  uint16_t start_delay = 2;
  uint8_t rd_cache = 3, rd_prot = 1, wr_cache = 7, wr_prot = 2;
  uint8_t adc_delay = 0;
  Desc desc;
  Outcome outcome = Outcome::Accept;
  bool status_ok = true;
  Timing timing = Timing::OnTime;
  long fetch_lat = -1;  // -1: random within what the start delay allows
  Cause cause = Cause::None;
  Where where = Where::Sample;
  int cause_sample = 0;
  Offset offset = Offset::Random;
  bool drain_rd_err = false, drain_wr_err = false, drain_other = false;
  int busy_trigs = 0;
  bool after_last_load = false;  // the cause falls in the last sample's DAC-update cycle
  bool trig_flood = false, hold_trigger = false;
  bool cfg_churn = false, ack_storm = false, stat_err = false;
  long reset_after = -1;  // cycles after the trigger edge; -1: no reset
  // The held trigger stays high through the reset (at reset_after, or once the pulse has
  // completed when reset_after is -1) and after the release.
  bool trig_across_reset = false;
  double sat_prob = 0.3;
  double emu_flag_prob = 0.2;  // chance a pulse sample's emulator result clipped
  bool slow_monitor = false;   // the monitor's last result comes long after the last update
  long gap = 40;
  long edge_phase = -1;  // trigger edge at this cycle within the sample period; -1: any
};

// What the bench expects of one pulse, filled in as the pulse unfolds.
struct Pulse {
  Scenario sc;
  bool live = false;
  long trig_at = -1, t0 = -1, pre = -1;
  bool addr_ok = true, expect_fetch = false;
  bool fetch_optional = false;  // the first sample's pre-tick comes before a fetch can start
  uint32_t pulse_count = 0;
  // descriptor fetch
  long fetch_start = -1, done_plan = -1, done_at = -1;
  int fetch_starts = 0;
  bool fetch_abort_seen = false, fetch_abort_needed = false, fetch_abort_in_time = false;
  bool accepted = false, desc_read = false;
  Timing timing = Timing::OnTime;
  // prefetch
  long pf_start = -1, primed_at = -1;
  int pf_starts = 0, fifo_count = 0;
  uint32_t fifo_loaded = 0;
  std::deque<long> refills;
  long underrun_at = -1;
  // capture
  long cap_start = -1;
  int cap_starts = 0;
  // run
  long load_at = -1;
  bool loaded = false;
  long cause_at = -1;
  long abort_at = -1;
  int abort_index = 0;
  bool skipped = false, ended = false, normal_end = false;
  long end_at = -1;
  uint32_t flags = 0;
  uint32_t sat = 0, ign = 0;
  // drain and status
  bool idles_low = false;
  long rel_rd = -1, rel_wr = -1, rel_cap = -1, rel_mon = -1, release_all = -1;
  bool write_expected = false;
  long stat_req_at = -1, stat_done_plan = -1, stat_done_at = -1;
  int stat_reqs = 0;
  long ready = -1;
  long completed_at = -1, close_at = -1;
  bool busy_seen = false, irq_set = false, irq_masked = false;
  long storm_from = -1, storm_to = -1;
  long force_zero_seen = -1;
  // the record's figures once the drain is over (the monitor input may move after)
  bool frozen_valid = false;
  Figures frozen;
  uint32_t rec_seen[12] = {};  // stat_rec_o at the status request, held to stat_done_i

  int delay() const { return clamp_delay(sc.adc_delay); }
  long lat() const { return kudu::ctrl_latency(sc.adc_delay); }  // tick to DAC update
  bool running() const { return live && expect_fetch && !skipped && abort_at < 0 && !ended; }
  long tick_of(long k) const { return t0 + k * kDiv; }
  long last_update() const { return tick_of(sc.desc.n_all() - 1) + lat(); }
};

// The sample schedule of the last loaded pulse, which decides role_o and pop_o.
struct RoleContext {
  bool valid = false;
  long t0 = 0;
  Desc desc;
  long abort_at = -1;
};

struct Strobe {
  long at;
  Cause kind;
  bool main_cause;  // the pulse's abort cause: dropped if the pulse no longer runs
};

class Bench {
 public:
  Bench(int argc, char** argv);
  int run();
  VerilatedContext* context() { return ctx_.get(); }

 private:
  // one clock cycle
  void cycle();
  void drive();
  void drive_monitor();
  void check_outputs();
  void check_status_held();
  void clock_edge();

  // pulse flow
  void begin_scenario(const Scenario& sc);
  void on_fetch_start();
  void on_pf_start();
  void abort_pulse(long at, int index, int flag);
  void end_pulse(long at);
  void on_completion();
  void close_pulse();
  void apply_reset(bool trigger_held = false);
  uint32_t expected_flags() const;
  Figures expected_figures() const;

  // helpers
  template <typename... Args>
  void check(bool ok, const char* fmt, Args... args) {
    checker_.expect(ok, fmt, args...);
  }
  long rnd(long lo, long hi) { return std::uniform_int_distribution<long>(lo, hi)(rng_); }
  bool chance(double prob) { return std::uniform_real_distribution<double>(0, 1)(rng_) < prob; }
  int abort_index_for(long at) const;
  std::vector<Scenario> directed();
  Scenario random_scenario();

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vkudu_tb_seq> dut_;
  kudu_unit::Checker checker_;
  kudu_unit::Watchdog watchdog_;
  std::mt19937_64 rng_;
  long cyc_ = 0;
  bool verbose_ = false;

  // bench-driven state
  long reset_until_ = -1;
  long post_reset_until_ = -1;
  Scenario cfg_now_;  // what cfg_i shows now
  long trig_hi_from_ = -1, trig_hi_to_ = -1;
  long trig_hold_until_ = -1;  // trig_i high through a reset and after it, to this cycle
  std::deque<long> trig_edges_;
  std::vector<std::pair<long, long>> interlock_;
  std::vector<Strobe> strobes_;
  long ack_at_ = -1;
  bool ack_prev_ = false, irq_prev_ = false, busy_prev_ = false, stat_req_prev_ = false;
  uint64_t shadow_filler_ = 0;
  Desc shadow_;
  bool shadow_garbage_ = false;
  bool done_now_ = false;
  bool sat_now_ = false;
  uint32_t pulse_count_ = 0;
  int active_delay_ = 0;  // the ADC delay the bench's timer and controller run on

  // The ADC delay output: the value expected now, the one before the last load
  // (also right in the load cycle), and the largest it may be (15 may show as 14 or 15).
  int adc_now_lo_ = 0, adc_now_hi_ = 0, adc_old_lo_ = 0, adc_old_hi_ = 0;
  long adc_load_at_ = -1;
  long adc_clamped_ = 0, adc_passed_15_ = 0;

  // The bench's monitor: figures shown to the sequencer, its idle and the
  // emulator results still to come.
  Figures mon_;
  long mon_busy_until_ = 0;       // mon_idle_i is low until this cycle
  bool mon_result_due_ = false;   // the figures of a pulse sample's emulator result land then
  bool mon_result_state_ = false, mon_result_out_ = false;
  bool mon_noise_ = false;        // the figures move at random (after the drain: must not matter)
  bool mon_update_now_ = false;

  Pulse pulse_;
  RoleContext role_;
  long last_close_ = 0;
  // status_o as the last completion left it, held until the next pulse's done
  bool status_known_ = false;
  uint32_t status_seen_[14] = {};

  // figures
  long force_zero_max_ = 0, fetch_start_max_ = 0, irq_after_ready_max_ = 0;
  int pulses_ = 0, done_pulses_ = 0, skipped_pulses_ = 0, aborted_pulses_ = 0, resets_ = 0;
  int stat_writes_ = 0, irqs_ = 0, emu_flag_records_ = 0, mon_waits_ = 0;
  int trig_held_resets_planned_ = 0, trig_held_resets_ = 0;
  uint32_t trig_held_reset_phases_ = 0;  // the phases those resets fell in, one bit each
  long ign_max_ = 0;
  int after_last_load_planned_ = 0, after_last_load_checked_ = 0;
  long delays_loaded_[16] = {};
  long last_marks_ = 0, next_slope_checks_ = 0;
  long abort_index_checks_ = 0;
};

Bench::Bench(int argc, char** argv)
    : ctx_(new VerilatedContext), checker_("unit_seq", 400), watchdog_(checker_, kWatchdogCycles), rng_(0x5e9u) {
  ctx_->commandArgs(argc, argv);
  // An RTL assertion counts as a failure but does not stop the run, so one fault does not
  // hide the scenarios after it.
  ctx_->fatalOnError(false);
  ctx_->errorLimit(1000000);
  checker_.set_kind_cap(3);
  rng_.seed(kudu_unit::plusarg_u64(ctx_.get(), "seed", 0x5e9u));
  dut_.reset(new Vkudu_tb_seq(ctx_.get()));
  verbose_ = kudu_unit::plusarg_flag(ctx_.get(), "verbose");
}

// Spec 8.1: a cause seen in cycle c gives the smallest k with c < t_k + L - 1 (sample
// k's decision cycle), at most n_all; from the bit-true model's timing helper.
int Bench::abort_index_for(long at) const {
  if (!pulse_.loaded) return 0;
  return kudu::abort_index_for_cycle(at, pulse_.t0, static_cast<int>(kDiv), pulse_.sc.adc_delay,
                                     static_cast<int>(pulse_.sc.desc.n_all()));
}

uint32_t Bench::expected_flags() const {
  uint32_t flags = pulse_.flags;
  if (pulse_.ign) flags |= 1u << SfTrigIgnored;
  if (pulse_.sat) flags |= 1u << SfSaturated;
  const Figures figures = expected_figures();
  if (figures.state_sat) flags |= 1u << SfEmuStateSat;
  if (figures.out_sat) flags |= 1u << SfEmuOutSat;
  return flags;
}

Figures Bench::expected_figures() const { return pulse_.frozen_valid ? pulse_.frozen : mon_; }

// ---------------------------------------------------------------------------
// Pulse flow
// ---------------------------------------------------------------------------
void Bench::begin_scenario(const Scenario& sc) {
  pulse_ = Pulse();
  pulse_.sc = sc;
  pulse_.live = true;
  checker_.set_context(sc.name);
  long edge = std::max({cyc_ + 3, last_close_ + sc.gap, post_reset_until_ + 1});
  for (auto& span : interlock_) edge = std::max(edge, span.second + 3);
  if (sc.edge_phase >= 0) edge += (sc.edge_phase - edge % kDiv + kDiv) % kDiv;
  pulse_.trig_at = edge;
  // cfg_i shows the scenario's settings from two cycles before the edge.
  cfg_now_ = sc;
  trig_hi_from_ = edge;
  trig_hi_to_ = sc.hold_trigger ? (1L << 60) : edge + rnd(0, 2);
  // The first sample is the start_delay-th tick after the edge; ticks in the edge's own
  // cycle do not count, and 0 acts as 1 (spec 4, 8.1).
  long delay = std::max<long>(1, sc.start_delay);
  long first_after = (edge / kDiv + 1) * kDiv;
  pulse_.t0 = first_after + (delay - 1) * kDiv;
  pulse_.pre = pulse_.t0 - 1;
  uint32_t limit = kAxiAw >= 32 ? 0xFFFFFFFFu : ((1u << kAxiAw) - 1);
  pulse_.addr_ok = (sc.desc_addr & 0x7F) == 0 && sc.desc_addr <= limit;
  pulse_.expect_fetch = sc.enable && pulse_.addr_ok;
  pulse_.fetch_optional = pulse_.pre <= edge + kFetchStartWindow;
  if (sc.enable) pulse_.pulse_count = ++pulse_count_;
  if (sc.enable && !pulse_.addr_ok) {
    // Skipped at the trigger: nothing fetched, no status write (spec 8.2).
    pulse_.skipped = true;
    pulse_.ended = true;
    pulse_.end_at = edge;
    pulse_.release_all = edge;
    pulse_.ready = edge;
    pulse_.flags = (1u << SfSkipped) | (1u << SfAddrErr);
  }
  ++pulses_;
  if (verbose_)
    std::printf("scenario %d %s: edge %ld t0 %ld lens %u/%u/%u delay %u adc %u outcome %d timing %d cause %s\n", pulses_,
                sc.name.c_str(), edge, pulse_.t0, sc.desc.fill, sc.desc.flat, sc.desc.decay, sc.start_delay,
                sc.adc_delay, static_cast<int>(sc.outcome), static_cast<int>(sc.timing), cause_name(sc.cause));
}

void Bench::on_fetch_start() {
  Pulse& pl = pulse_;
  const Scenario& sc = pl.sc;
  long s = cyc_;
  pl.fetch_start = s;
  pl.timing = sc.timing;
  // Room for fetch, prefetch start and priming before the pre-tick, with a margin so
  // the bench never sits on the boundary.
  long budget = pl.pre - 4 - s - 6;
  long lat;
  if (pl.timing == Timing::LateNotAccepted || budget < 1) {
    pl.timing = Timing::LateNotAccepted;
    lat = pl.pre + 3 - s + rnd(0, 150);
  } else if (sc.fetch_lat > 0) {
    lat = std::min(sc.fetch_lat, budget);
  } else {
    lat = chance(0.5) ? rnd(1, std::min<long>(budget, 40)) : rnd(1, budget);
  }
  if (sc.cause == Cause::Interlock && sc.where == Where::Fetch) {
    if (pl.timing != Timing::LateNotAccepted) lat = std::max(lat, std::min<long>(budget, 30));
  }
  pl.done_plan = s + lat;
  pl.idles_low = true;
  shadow_garbage_ = true;
  if (pl.ended) {
    // Late before the fetch began: the fetch must be aborted and drained.
    pl.fetch_abort_needed = true;
    pl.rel_rd = pl.done_plan + rnd(1, 30);
    pl.rel_wr = pl.rel_cap = s + rnd(0, 30);
    pl.rel_mon = s;
    pl.release_all = std::max({pl.rel_rd, pl.rel_wr, pl.rel_cap});
    pl.ready = pl.release_all;
    pl.storm_from = pl.storm_to = -1;  // re-placed on the new ready cycle
    return;
  }

  // Schedule the abort cause.
  const Desc& dsc = sc.desc;
  long n_all = dsc.n_all(), n_tab = dsc.n_tab();
  Cause cause = sc.cause;
  Where where = sc.where;
  if (cause == Cause::Interlock && where == Where::Fetch && lat < 12) where = Where::Sample;
  // An underrun is a fill or flattop tick that finds the staging register empty.
  if (cause == Cause::Underrun) where = Where::Sample;
  if (where == Where::WaitStart && (pl.done_plan + 6 > pl.pre - 6 || cause == Cause::CapWrErr ||
                                    cause == Cause::CapOverflow || cause == Cause::Underrun))
    where = Where::Sample;
  if ((cause == Cause::CapWrErr || cause == Cause::CapOverflow) && !dsc.cap_en) cause = Cause::RdErr;
  if (cause == Cause::Underrun && n_tab < 2) cause = Cause::RdErr;
  if (sc.outcome != Outcome::Accept || pl.timing != Timing::OnTime) cause = Cause::None;
  pl.sc.cause = cause;
  pl.sc.where = where;
  const long load = pl.lat() - 1;  // the DAC-load (decision) cycle within a sample
  if (cause != Cause::None) {
    if (where == Where::Fetch) {
      pl.cause_at = s + 2 + rnd(0, lat - 6);
    } else if (where == Where::WaitStart) {
      pl.cause_at = rnd(pl.done_plan + 6, pl.pre - 6);
    } else if (cause == Cause::Underrun) {
      long k = std::clamp<long>(sc.cause_sample, 1, n_tab - 1);
      pl.cause_at = pl.tick_of(k);
      pl.underrun_at = pl.cause_at;
    } else {
      long k = std::clamp<long>(sc.cause_sample, 0, n_all - 1);
      Offset off = sc.offset;
      bool last = k == n_all - 1;
      long offset;
      if (off == Offset::BeforeLoad || (off == Offset::AtLoad && last)) offset = load - 1;
      else if (off == Offset::AtLoad) offset = load;
      else if (off == Offset::AtUpdate) offset = pl.lat();
      else offset = last ? rnd(1, load - 1) : rnd(1, kDiv - 2);
      pl.cause_at = pl.tick_of(k) + offset;
    }
  }
  // Triggers while busy go where the sequencer is surely busy: before the earliest end.
  long e_min = pl.pre;
  if (pl.timing == Timing::OnTime && sc.outcome == Outcome::Accept) e_min = pl.last_update();
  if (sc.outcome != Outcome::Accept) e_min = std::min(e_min, pl.done_plan);
  if (pl.cause_at >= 0) e_min = std::min(e_min, pl.cause_at);
  long from = std::max(s + 3, trig_hi_to_ + 2);
  long to = e_min - 3;
  if (!sc.hold_trigger && to > from) {
    if (sc.trig_flood) {
      for (long at = from; at <= to; at += 2) trig_edges_.push_back(at);
    } else {
      std::vector<long> picks;
      for (int i = 0; i < sc.busy_trigs; ++i) picks.push_back(rnd(from, to));
      std::sort(picks.begin(), picks.end());
      long last_edge = -10;
      for (long at : picks) {
        if (at >= last_edge + 2) {
          trig_edges_.push_back(at);
          last_edge = at;
        }
      }
    }
    pl.ign = static_cast<uint32_t>(trig_edges_.size());
  }
  if (pl.cause_at >= 0) {
    if (cause == Cause::Interlock) {
      interlock_.push_back({pl.cause_at, pl.cause_at + rnd(0, 40)});
    } else if (cause != Cause::Underrun) {
      strobes_.push_back({pl.cause_at, cause, true});
    }
  }
}

void Bench::on_pf_start() {
  Pulse& pl = pulse_;
  long q = cyc_;
  pl.pf_start = q;
  long room = pl.pre - 4 - q;
  if (pl.timing == Timing::LateNotPrimed || room < 1) {
    pl.primed_at = pl.pre + 2 + rnd(0, 100);
  } else {
    pl.primed_at = q + (chance(0.5) ? rnd(1, std::min<long>(room, 20)) : rnd(1, room));
  }
}

void Bench::abort_pulse(long at, int index, int flag) {
  Pulse& pl = pulse_;
  pl.abort_at = at;
  pl.abort_index = index;
  pl.flags |= (1u << SfAborted) | (1u << flag);
  if (pl.loaded) role_.abort_at = at;
  // A fetch still running must be told to stop; the bench drops its result then.
  if (pl.done_at < 0) pl.fetch_abort_needed = true;
  pl.write_expected = pl.accepted;
  ++aborted_pulses_;
  ++abort_index_checks_;
  end_pulse(at);
}

void Bench::end_pulse(long at) {
  Pulse& pl = pulse_;
  pl.ended = true;
  pl.end_at = at;
  if (!pl.idles_low) {
    pl.release_all = at;
    if (!pl.write_expected) pl.ready = at;
    return;
  }
  auto delay = [&]() { return chance(0.3) ? 0 : rnd(1, 200); };
  pl.rel_rd = at + delay();
  pl.rel_wr = at + delay();
  pl.rel_cap = at + delay();
  // The monitor is idle once the last pulse sample's emulator result is in; a slow
  // one keeps the drain waiting after every other unit is idle.
  pl.rel_mon = std::max(mon_busy_until_, at);
  if (pl.sc.slow_monitor && pl.loaded) {
    pl.rel_mon = std::max({pl.rel_rd, pl.rel_wr, pl.rel_cap, pl.rel_mon}) + rnd(20, 120);
    mon_busy_until_ = std::max(mon_busy_until_, pl.rel_mon);
    ++mon_waits_;
  }
  bool extras = pl.abort_at >= 0 && (pl.sc.drain_rd_err || pl.sc.drain_wr_err || pl.sc.drain_other);
  if (extras) pl.rel_rd = std::max(pl.rel_rd, at + 40 + rnd(0, 100));
  // Beats of a fetch that was told to abort are still taken until its burst ends.
  if (pl.done_at < 0 && pl.done_plan > at) pl.rel_rd = std::max(pl.rel_rd, pl.done_plan + 1);
  pl.release_all = std::max({pl.rel_rd, pl.rel_wr, pl.rel_cap, pl.rel_mon});
  if (extras) {
    long span = std::max<long>(1, std::max({pl.rel_rd, pl.rel_wr, pl.rel_cap}) - at - 15);
    if (pl.sc.drain_rd_err) {
      strobes_.push_back({at + 5 + rnd(0, span), Cause::RdErr, false});
      pl.flags |= 1u << SfRdErr;
    }
    if (pl.sc.drain_wr_err) {
      strobes_.push_back({at + 5 + rnd(0, span), Cause::CapWrErr, false});
      pl.flags |= 1u << SfWrErr;
    }
    if (pl.sc.drain_other) {
      // Neither adds a flag once the pulse has aborted.
      long when = at + 5 + rnd(0, span);
      if (chance(0.5)) interlock_.push_back({when, when + rnd(0, 4)});
      else strobes_.push_back({when, Cause::CapOverflow, false});
    }
  }
  if (!pl.write_expected) pl.ready = pl.release_all;
}

void Bench::on_completion() {
  Pulse& pl = pulse_;
  pl.completed_at = cyc_;
  const Scenario& sc = pl.sc;
  if (!sc.enable) return;
  check(pl.ready >= 0 && cyc_ >= pl.ready + 1 - (pl.write_expected ? 0 : 1) && cyc_ <= pl.ready + kDoneWindow,
        "completion at %ld, allowed from %ld (ready) to +%ld", cyc_, pl.ready, kDoneWindow);
  if (pl.idles_low)
    check(cyc_ >= pl.release_all, "finished at %ld before all idles were high (%ld, monitor %ld)", cyc_,
          pl.release_all, pl.rel_mon);
  check(pl.stat_reqs == (pl.write_expected ? 1 : 0), "status writes %d, expected %d", pl.stat_reqs,
        pl.write_expected ? 1 : 0);
  // status_o holds the record of this pulse in every case (spec 8.1).
  auto* d = dut_.get();
  uint32_t flags = expected_flags();
  const Figures figures = expected_figures();
  check(d->st_flags_o == flags, "status_o flags 0x%05x, expected 0x%05x", d->st_flags_o, flags);
  check(d->st_pulse_count_o == pl.pulse_count, "status_o pulse_count %u, expected %u", d->st_pulse_count_o,
        pl.pulse_count);
  uint32_t index = (flags & (1u << SfAborted)) ? pl.abort_index : 0;
  check(d->st_abort_index_o == index, "status_o abort_index %u, expected %u (cause %s seen at %ld)",
        d->st_abort_index_o, index, cause_name(sc.cause), pl.abort_at);
  check(d->st_sat_count_o == std::min(pl.sat, kSat16), "status_o sat_count %u, expected %u", d->st_sat_count_o,
        std::min(pl.sat, kSat16));
  check(d->st_ignored_trigs_o == std::min(pl.ign, kSat16), "status_o ignored_trigs %u, expected %u",
        d->st_ignored_trigs_o, std::min(pl.ign, kSat16));
  check(d->st_emu_sat_count_o == figures.count && d->st_peak_drive_sq_o == figures.peak_drive &&
            d->st_peak_field_sq_o == figures.peak_field && d->st_reserved_o == 0,
        "status_o figures emu_sat_count %u peak_drive_sq %u peak_field_sq %u reserved %u, expected %u %u %u 0",
        d->st_emu_sat_count_o, d->st_peak_drive_sq_o, d->st_peak_field_sq_o, d->st_reserved_o, figures.count,
        figures.peak_drive, figures.peak_field);
  if (pl.desc_read)
    check(d->st_tag_o == sc.desc.tag, "status_o tag 0x%08x, expected 0x%08x", d->st_tag_o, sc.desc.tag);
  bool written = pl.write_expected && !sc.stat_err;
  bool wr_err = pl.write_expected && sc.stat_err;
  check(d->st_written_o == written && d->st_wr_err_o == wr_err, "status_o written %d wr_err %d, expected %d %d",
        d->st_written_o, d->st_wr_err_o, written, wr_err);
  if (pl.expect_fetch && !(pl.fetch_optional && pl.fetch_starts == 0))
    check(pl.fetch_starts == 1, "fetch starts %d, expected 1", pl.fetch_starts);
  else check(pl.fetch_starts == 0, "fetch started for a pulse skipped at the trigger");
  if (pl.fetch_abort_needed && pl.fetch_starts > 0)
    check(pl.fetch_abort_in_time, "abort during the fetch without fetch_abort_o");
  if (pl.accepted) check(pl.pf_starts == 1, "prefetch starts %d, expected 1", pl.pf_starts);
  if (sc.after_last_load) {
    // Spec 8.1: an abort after the last sample's DAC-load cycle counts as aborted,
    // not done, with abort_index = n_all (fill + flattop + decay).
    ++after_last_load_checked_;
    const uint32_t n_all = sc.desc.n_all();
    check(pl.cause_at == pl.last_update(), "the cause did not fall in the last DAC-update cycle");
    check((d->st_flags_o & (1u << SfAborted)) && !(d->st_flags_o & (1u << SfDone)) && d->st_abort_index_o == n_all,
          "abort after the last DAC load: flags 0x%05x abort_index %u, expected aborted, not done, index %u",
          d->st_flags_o, d->st_abort_index_o, n_all);
  }
  if (figures.state_sat || figures.out_sat) ++emu_flag_records_;
  if (pl.flags & (1u << SfSkipped)) ++skipped_pulses_;
  if (pl.normal_end) ++done_pulses_;
  ign_max_ = std::max<long>(ign_max_, pl.ign);
  // From here status_o must hold until the next pulse's done.
  const uint32_t now[14] = {d->st_tag_o,          d->st_pulse_count_o,  d->st_flags_o,         d->st_abort_index_o,
                            d->st_sat_count_o,    d->st_ignored_trigs_o, d->st_emu_sat_count_o, d->st_reserved_o,
                            d->st_peak_drive_sq_o, d->st_peak_field_sq_o, d->st_written_o,       d->st_wr_err_o,
                            0,                    0};
  std::copy(now, now + 14, status_seen_);
  status_known_ = true;
  // The monitor's figures may move from now on (the next pulse's clear, or noise):
  // the record is frozen.
  if (!pl.frozen_valid) {
    pl.frozen = mon_;
    pl.frozen_valid = true;
  }
  mon_noise_ = chance(0.5);
}

void Bench::check_status_held() {
  auto* d = dut_.get();
  if (!status_known_) return;
  if (d->phase_o == PhStatus || d->phase_o == PhDone) return;
  const uint32_t now[14] = {d->st_tag_o,          d->st_pulse_count_o,  d->st_flags_o,         d->st_abort_index_o,
                            d->st_sat_count_o,    d->st_ignored_trigs_o, d->st_emu_sat_count_o, d->st_reserved_o,
                            d->st_peak_drive_sq_o, d->st_peak_field_sq_o, d->st_written_o,       d->st_wr_err_o,
                            0,                    0};
  check(std::equal(now, now + 14, status_seen_),
        "status_o changed outside a pulse's done (flags 0x%05x peak_drive_sq %u emu_sat_count %u, held 0x%05x %u %u)",
        d->st_flags_o, d->st_peak_drive_sq_o, d->st_emu_sat_count_o, status_seen_[2], status_seen_[8],
        status_seen_[6]);
}

void Bench::close_pulse() {
  Pulse& pl = pulse_;
  if (pl.sc.enable && pl.sc.irq_en) {
    check(pl.irq_set || pl.irq_masked, "no interrupt for a pulse with irq_en set at the trigger");
  }
  if (pl.storm_from >= 0) check(!dut_->irq_o, "irq_o still high after the acknowledge storm");
  pl.live = false;
  last_close_ = cyc_;
  if (trig_hi_to_ > cyc_) trig_hi_to_ = cyc_ + rnd(1, 20);  // release a held trigger
  // After the pulse, in idle: a reset with the trigger still high.
  if (pl.sc.trig_across_reset && pl.sc.reset_after < 0) apply_reset(true);
}

void Bench::apply_reset(bool trigger_held) {
  ++resets_;
  reset_until_ = cyc_ + kResetCycles;
  post_reset_until_ = reset_until_ + 40;
  if (trigger_held) {
    // The block must stay idle while the level holds, and after it falls until a new edge.
    ++trig_held_resets_;
    trig_held_reset_phases_ |= 1u << (dut_->phase_o & 15);
    trig_hold_until_ = reset_until_ + kTrigHeldAfterRelease;
    post_reset_until_ = trig_hold_until_ + kTrigLowBeforeEdge;
  }
  pulse_.live = false;
  role_ = RoleContext();
  pulse_count_ = 0;
  trig_edges_.clear();
  trig_hi_to_ = std::min(trig_hi_to_, cyc_ - 1);
  interlock_.clear();
  strobes_.clear();
  ack_at_ = -1;
  last_close_ = reset_until_ + 5;
  // The ADC delay is 0 after reset, and so are the monitor and status_o.
  active_delay_ = 0;
  adc_now_lo_ = adc_now_hi_ = adc_old_lo_ = adc_old_hi_ = 0;
  adc_load_at_ = -1;
  mon_ = Figures{};
  mon_busy_until_ = 0;
  mon_result_due_ = false;
  mon_noise_ = false;
  status_known_ = false;
}

// ---------------------------------------------------------------------------
// One cycle
// ---------------------------------------------------------------------------
// The monitor as the sequencer meets it: its figures rise with pulse samples'
// DAC updates and the emulator results after them, its idle is low meanwhile,
// and they clear when busy rises.
void Bench::drive_monitor() {
  auto* d = dut_.get();
  long c = cyc_;
  Pulse& pl = pulse_;
  mon_update_now_ = false;
  if (d->dac_update_i && pl.live && pl.loaded && c > pl.t0) {
    const long k = (c - pl.t0) / kDiv;
    const bool counted = k < static_cast<long>(pl.sc.desc.n_all()) &&
                         !(pl.abort_at >= 0 && pl.abort_at < pl.tick_of(k) + pl.lat() - 1);
    if (counted) {
      mon_update_now_ = true;
      if (chance(0.3)) mon_.peak_drive = std::max<uint32_t>(mon_.peak_drive, static_cast<uint32_t>(rng_()));
      if (chance(0.3)) mon_.peak_field = std::max<uint32_t>(mon_.peak_field, static_cast<uint32_t>(rng_()));
      mon_busy_until_ = std::max(mon_busy_until_, c + rnd(1, kEmuLatencyMax));
      mon_result_due_ = true;
      mon_result_state_ = chance(pl.sc.emu_flag_prob);
      mon_result_out_ = chance(pl.sc.emu_flag_prob);
    }
  }
  if (mon_result_due_ && c >= mon_busy_until_) {
    mon_result_due_ = false;
    if ((mon_result_state_ || mon_result_out_) && mon_.count < kSat16) ++mon_.count;
    mon_.state_sat = mon_.state_sat || mon_result_state_;
    mon_.out_sat = mon_.out_sat || mon_result_out_;
  }
  if (mon_noise_ && chance(0.2)) {
    mon_.peak_drive = static_cast<uint32_t>(rng_());
    mon_.peak_field = static_cast<uint32_t>(rng_());
    mon_.count = static_cast<uint32_t>(rng_() & 0xFFFF);
    mon_.state_sat = chance(0.5);
    mon_.out_sat = chance(0.5);
  }
  d->peak_drive_sq_i = mon_.peak_drive;
  d->peak_field_sq_i = mon_.peak_field;
  d->emu_sat_count_i = mon_.count;
  d->emu_state_sat_i = mon_.state_sat;
  d->emu_out_sat_i = mon_.out_sat;
  d->mon_idle_i = c >= mon_busy_until_ && !mon_update_now_;
}

void Bench::drive() {
  auto* d = dut_.get();
  long c = cyc_;
  Pulse& pl = pulse_;
  bool in_reset = c < reset_until_;
  // Reset in operation: rst_ni falls and rises away from the clock edge.
  if (in_reset) kudu_unit::assert_reset(d);
  else if (!d->rst_ni) kudu_unit::release_reset(d);

  // Sample timer and controller, free running (spec 6.1, 6.3, 7): the DAC-load cycle
  // and the update come 17 and 18 cycles after the capture, adc_delay after the tick.
  long phase = c % kDiv;
  const long update_at = kudu::ctrl_latency(active_delay_);
  d->tick_i = phase == 0;
  d->pre_tick_i = phase == kDiv - 1;
  d->upd_load_i = phase == update_at - 1;
  d->dac_update_i = phase == update_at;

  // Configuration: the scenario's values, or churn after the trigger.
  if (pl.live && pl.sc.cfg_churn && c > pl.trig_at + 2 && c % 37 == 0) {
    cfg_now_.enable = chance(0.5);
    cfg_now_.irq_en = chance(0.5);
    cfg_now_.desc_addr = static_cast<uint32_t>(rng_()) & ~0x3Fu;
    cfg_now_.start_delay = static_cast<uint16_t>(rnd(0, 9));
    cfg_now_.rd_cache = rnd(0, 15);
    cfg_now_.wr_cache = rnd(0, 15);
    cfg_now_.rd_prot = rnd(0, 7);
    cfg_now_.wr_prot = rnd(0, 7);
    cfg_now_.adc_delay = rnd(0, 15);
  }
  d->cfg_enable_i = cfg_now_.enable;
  d->cfg_irq_en_i = cfg_now_.irq_en;
  d->cfg_desc_addr_i = cfg_now_.desc_addr;
  d->cfg_start_delay_i = cfg_now_.start_delay;
  d->cfg_rd_cache_i = cfg_now_.rd_cache;
  d->cfg_rd_prot_i = cfg_now_.rd_prot;
  d->cfg_wr_cache_i = cfg_now_.wr_cache;
  d->cfg_wr_prot_i = cfg_now_.wr_prot;
  d->cfg_adc_delay_i = cfg_now_.adc_delay;

  // Trigger: the main edge (maybe held) and single-cycle edges while busy.
  bool trig = (!in_reset && c >= trig_hi_from_ && c <= trig_hi_to_) || c <= trig_hold_until_;
  while (!trig_edges_.empty() && trig_edges_.front() < c) trig_edges_.pop_front();
  if (!trig_edges_.empty() && trig_edges_.front() == c) trig = true;
  d->trig_i = trig;
  bool il = false;
  for (auto& span : interlock_) il = il || (c >= span.first && c <= span.second);
  d->interlock_i = il && !in_reset;

  // Strobes from prefetch and capture.
  d->rd_err_i = d->cap_wr_err_i = d->cap_overflow_i = 0;
  for (auto& st : strobes_) {
    if (st.at != c) continue;
    if (st.main_cause && !pl.running()) continue;
    if (st.kind == Cause::RdErr) d->rd_err_i = 1;
    if (st.kind == Cause::CapWrErr) d->cap_wr_err_i = 1;
    if (st.kind == Cause::CapOverflow) d->cap_overflow_i = 1;
  }

  // Descriptor fetch result.
  done_now_ = false;
  // An aborted fetch still finishes its burst and reports done; the sequencer must ignore
  // that result (the specification leaves open whether done follows an abort).
  if (pl.live && pl.fetch_start >= 0 && pl.done_at < 0 && c == pl.done_plan) {
    done_now_ = true;
    pl.done_at = c;
    Outcome out = pl.sc.outcome;
    if (!pl.fetch_abort_seen) {
      shadow_garbage_ = out == Outcome::BusErr || out == Outcome::Torn;
      shadow_ = pl.sc.desc;
    }
    if (pl.running()) {
      if (out == Outcome::Accept) {
        pl.accepted = true;
        pl.desc_read = true;
      } else {
        pl.skipped = true;
        pl.flags |= 1u << SfSkipped;
        if (out == Outcome::BusErr) pl.flags |= 1u << SfDescBusErr;
        if (out == Outcome::Torn) pl.flags |= 1u << SfTorn;
        if (out == Outcome::LenErr || out == Outcome::LenAlignErr) pl.flags |= 1u << SfLenErr;
        if (out == Outcome::AlignErr || out == Outcome::LenAlignErr) pl.flags |= 1u << SfAlignErr;
        bool lenalign = out == Outcome::LenErr || out == Outcome::AlignErr || out == Outcome::LenAlignErr;
        pl.desc_read = lenalign;
        pl.write_expected = lenalign && pl.sc.status_ok;
        end_pulse(c);
      }
    }
  }
  d->fetch_done_i = done_now_;
  Outcome out = pl.sc.outcome;
  d->res_bus_err_i = done_now_ && out == Outcome::BusErr;
  d->res_torn_i = done_now_ && out == Outcome::Torn;
  d->res_len_err_i = done_now_ && (out == Outcome::LenErr || out == Outcome::LenAlignErr);
  d->res_align_err_i = done_now_ && (out == Outcome::AlignErr || out == Outcome::LenAlignErr);
  d->res_status_ok_i = done_now_ && pl.sc.status_ok;
  if (!done_now_ && chance(0.5)) {
    // The result is only meaningful with done: show noise otherwise.
    d->res_bus_err_i = chance(0.5);
    d->res_torn_i = chance(0.5);
    d->res_len_err_i = chance(0.5);
    d->res_align_err_i = chance(0.5);
    d->res_status_ok_i = chance(0.5);
  }
  // The shadow only moves while a fetch runs (it is stable from done to the next start).
  bool fetching = pl.live && pl.fetch_start >= 0 && pl.done_at < 0 && pl.abort_at < 0 && c < pl.done_plan &&
                  c > pl.fetch_start;
  if (shadow_garbage_ && fetching && chance(0.2)) {
    shadow_.tag = static_cast<uint32_t>(rng_());
    shadow_.fill = rnd(0, 40);
    shadow_.flat = rnd(0, 40);
    shadow_.decay = rnd(0, 40);
    shadow_.cap_en = chance(0.5);
    shadow_.status_base = static_cast<uint32_t>(rng_());
    shadow_.ub_start = rnd(0, 40);
    shadow_.ub_len = rnd(0, 40);
  }
  if (fetching) shadow_filler_ = rng_();
  d->sh_tag_i = shadow_.tag;
  d->sh_fb_en_i = shadow_.fb_en;
  d->sh_ff_en_i = shadow_.ff_en;
  d->sh_cap_en_i = shadow_.cap_en;
  d->sh_det_emu_i = shadow_filler_ & 1;
  d->sh_emu_ext_i = (shadow_filler_ >> 1) & 1;
  d->sh_pole_exact_i = (shadow_filler_ >> 2) & 1;
  d->sh_fill_len_i = shadow_.fill;
  d->sh_flat_len_i = shadow_.flat;
  d->sh_decay_len_i = shadow_.decay;
  d->sh_sp_base_i = 0x10000;
  d->sh_gain_base_i = 0x20000;
  d->sh_ff_base_i = 0x30000;
  d->sh_ucap_base_i = 0x40000;
  d->sh_vcap_base_i = 0x50000;
  d->sh_status_base_i = shadow_.status_base;
  d->sh_ub_start_i = shadow_.ub_start;
  d->sh_ub_len_i = shadow_.ub_len;
  d->sh_filler_i = shadow_filler_;

  // Pre-tick before sample 0: load or late start (spec 8.1). The ADC delay sampled at
  // the trigger moves to adc_delay_o with the load; the timer and controller run on it
  // from the first sample's tick.
  if (pl.running() && c == pl.pre) {
    if (pl.accepted && pl.primed_at >= 0 && pl.primed_at <= c - 1) {
      pl.loaded = true;
      pl.load_at = c;
      role_ = RoleContext();
      role_.valid = true;
      role_.t0 = pl.t0;
      role_.desc = pl.sc.desc;
      adc_old_lo_ = adc_now_lo_;
      adc_old_hi_ = adc_now_hi_;
      adc_now_lo_ = clamp_delay(pl.sc.adc_delay);
      adc_now_hi_ = pl.sc.adc_delay;
      adc_load_at_ = c;
      active_delay_ = clamp_delay(pl.sc.adc_delay);
      ++delays_loaded_[pl.sc.adc_delay & 15];
    } else {
      abort_pulse(c, 0, SfLateStart);
    }
  }

  // Prefetch: refills, primed (17 entries or all), staging register full.
  while (!pl.refills.empty() && pl.refills.front() <= c) {
    pl.refills.pop_front();
    ++pl.fifo_count;
  }
  if (pl.live && pl.primed_at >= 0 && c == pl.primed_at) {
    pl.fifo_loaded = std::min<uint32_t>(kPrimedEntries, pl.sc.desc.n_tab());
    pl.fifo_count = static_cast<int>(pl.fifo_loaded);
  }
  bool primed = pl.live && pl.primed_at >= 0 && c >= pl.primed_at;
  d->pf_primed_i = primed;
  d->pf_entry_valid_i = primed && pl.fifo_count > 0 && c != pl.underrun_at;

  // The abort cause, as the sequencer sees it this cycle.
  if (pl.running() && pl.cause_at == c) {
    Cause cause = pl.sc.cause;
    int flag = cause == Cause::Underrun      ? SfUnderrun
               : cause == Cause::RdErr       ? SfRdErr
               : cause == Cause::CapWrErr    ? SfWrErr
               : cause == Cause::CapOverflow ? SfCapOverflow
                                             : SfInterlock;
    const int index = cause == Cause::Underrun
                          ? static_cast<int>((c - pl.t0) / kDiv)  // the sample whose tick found it empty
                          : abort_index_for(c);
    abort_pulse(c, index, flag);
  }

  // The monitor, before the end of the pulse is noted: the last update's result is due.
  drive_monitor();

  // Normal end after the last sample's DAC update.
  if (pl.running() && pl.loaded && c == pl.last_update()) {
    pl.normal_end = true;
    pl.flags |= 1u << SfDone;
    pl.write_expected = true;
    end_pulse(c);
  }

  // Controller saturation flag, for samples whose DAC-load role has drive_en (spec 6.3).
  sat_now_ = false;
  if (d->dac_update_i && pl.live && pl.loaded) {
    long k = (c - pl.t0) / kDiv;
    bool drive = c > pl.t0 && k < static_cast<long>(pl.sc.desc.n_tab()) &&
                 !(pl.abort_at >= 0 && pl.abort_at < pl.tick_of(k) + pl.lat() - 1);
    if (drive && chance(pl.sc.sat_prob)) {
      sat_now_ = true;
      ++pl.sat;
    }
  }
  d->sat_i = sat_now_;

  // AXI idle and capture idle.
  bool idle_rd = true, idle_wr = true, idle_cap = true;
  if (pl.live && pl.idles_low) {
    idle_rd = pl.rel_rd >= 0 && c >= pl.rel_rd;
    idle_wr = pl.rel_wr >= 0 && c >= pl.rel_wr;
    idle_cap = pl.rel_cap >= 0 && c >= pl.rel_cap;
  }
  d->rd_idle_i = idle_rd;
  d->wr_idle_i = idle_wr;
  d->cap_idle_i = idle_cap;

  // Status write response.
  bool stat_done = pl.live && pl.stat_done_plan == c;
  if (stat_done) {
    pl.stat_done_at = c;
    pl.ready = c;
    if (pl.sc.ack_storm) {
      pl.storm_from = c;
      pl.storm_to = c + kDoneWindow + 2;
    }
  }
  if (pl.live && pl.sc.ack_storm && !pl.write_expected && pl.ready >= 0 && pl.storm_from < 0) {
    pl.storm_from = pl.ready;
    pl.storm_to = pl.ready + kDoneWindow + 2;
  }
  d->stat_done_i = stat_done;
  d->stat_err_i = stat_done ? pl.sc.stat_err : chance(0.5);

  // Interrupt acknowledge: single strobes at random, or held through a completion.
  bool ack = c == ack_at_;
  if (pl.live && pl.storm_from >= 0 && c >= pl.storm_from && c <= pl.storm_to) ack = true;
  d->irq_ack_i = ack && !in_reset;
}

void Bench::check_outputs() {
  auto* d = dut_.get();
  long c = cyc_;
  Pulse& pl = pulse_;
  if (c < reset_until_) {
    irq_prev_ = false;
    busy_prev_ = false;
    stat_req_prev_ = false;
    ack_prev_ = false;
    return;
  }
  if (c < post_reset_until_) {
    check(!d->busy_o && d->phase_o == PhIdle, "not idle after reset (phase %d)", d->phase_o);
    check(!d->irq_o, "irq_o high after reset");
    check(!d->role_active_o && !d->role_drive_en_o && !d->role_capture_o && !d->role_beam_o && !d->role_last_o,
          "sample role not cleared by reset");
    check(!d->fetch_start_o && !d->pf_start_o && !d->cap_start_o && !d->load_active_o && !d->stat_req_o &&
              !d->pop_o,
          "strobe after reset");
    check(d->adc_delay_o == 0, "adc_delay_o %u after reset, expected 0", d->adc_delay_o);
    check(d->st_pulse_count_o == 0, "status_o pulse_count %u after reset, expected 0 (no pulse since)",
          d->st_pulse_count_o);
  }

  // phase and busy agree.
  check(d->busy_o == (d->phase_o != PhIdle), "busy_o %d with phase %d", d->busy_o, d->phase_o);
  check(d->phase_o <= PhDone, "phase_o %d is not a phase", d->phase_o);

  // The monitor clears its figures when busy rises; from the next cycle on.
  if (d->busy_o && !busy_prev_) {
    mon_ = Figures{};
    mon_noise_ = false;
    mon_result_due_ = false;
  }

  // ADC delay: the value sampled at the trigger, on adc_delay_o from the active-set
  // load (in the load cycle or the one after), held otherwise; 15 may show as 14.
  {
    const int got = d->adc_delay_o;
    const bool in_range = got >= adc_now_lo_ && got <= adc_now_hi_;
    if (c == adc_load_at_) {
      check(in_range || (got >= adc_old_lo_ && got <= adc_old_hi_),
            "adc_delay_o %d in the load cycle, expected %d..%d (before) or %d..%d", got, adc_old_lo_, adc_old_hi_,
            adc_now_lo_, adc_now_hi_);
    } else {
      check(in_range, "adc_delay_o %d, expected %d..%d (the delay sampled at the trigger, from its load on)", got,
            adc_now_lo_, adc_now_hi_);
    }
    if (c == adc_load_at_ + 1 && adc_now_hi_ == 15) {
      if (got == 14) ++adc_clamped_;
      if (got == 15) ++adc_passed_15_;
    }
  }

  // ----- strobes, attributed to the pulse -----
  if (d->fetch_start_o) {
    bool ok = pl.live && pl.expect_fetch && pl.fetch_starts == 0 && c >= pl.trig_at &&
              c <= pl.trig_at + kFetchStartWindow;
    check(ok, "unexpected fetch_start_o");
    ++pl.fetch_starts;
    if (ok) {
      fetch_start_max_ = std::max(fetch_start_max_, c - pl.trig_at);
      check(d->cfgo_desc_addr_o == pl.sc.desc_addr, "fetch of 0x%08x, cfg sampled 0x%08x", d->cfgo_desc_addr_o,
            pl.sc.desc_addr);
      on_fetch_start();
    }
  }
  if (d->fetch_abort_o && pl.live && pl.fetch_start >= 0 && pl.done_at < 0) {
    pl.fetch_abort_seen = true;
    if (pl.abort_at >= 0 && c <= std::max(pl.abort_at, pl.fetch_start) + 3) pl.fetch_abort_in_time = true;
  }
  if (pl.live && pl.abort_at < 0 && !pl.skipped && pl.fetch_start >= 0)
    check(!d->fetch_abort_o, "fetch_abort_o without an abort");
  if (d->pf_start_o) {
    bool ok = pl.live && pl.accepted && pl.pf_starts == 0 && c >= pl.done_at && c <= pl.done_at + kStartWindow &&
              pl.abort_at < 0;
    check(ok, "unexpected pf_start_o");
    ++pl.pf_starts;
    if (ok) on_pf_start();
  }
  if (d->cap_start_o) {
    bool ok = pl.live && pl.accepted && pl.cap_starts == 0 && c >= pl.done_at &&
              !(pl.abort_at >= 0 && pl.abort_at < c - 1);
    check(ok, "unexpected cap_start_o");
    ++pl.cap_starts;
    if (ok) pl.cap_start = c;
  }
  if (pl.live && pl.loaded && c == pl.t0 + pl.lat() - 1)
    check(pl.cap_starts == 1, "capture not started before the first DAC update");
  // The active set loads only in the load cycle: the pre-tick before the first sample.
  check(d->load_active_o == (pl.live && pl.load_at == c), "load_active_o %d, expected %d", d->load_active_o,
        pl.live && pl.load_at == c);

  // pop_o exactly in the tick cycles of fill and flattop samples (spec 7).
  {
    bool expect = false, dont_care = false;
    if (role_.valid && d->tick_i) {
      long k = (c - role_.t0) / kDiv;
      if (c >= role_.t0 && k < static_cast<long>(role_.desc.n_tab())) {
        expect = !(role_.abort_at >= 0 && role_.abort_at < c);
        dont_care = role_.abort_at == c;
      }
    }
    if (!dont_care) check(d->pop_o == expect, "pop_o %d, expected %d", d->pop_o, expect);
    if (d->pop_o && pl.live) {
      if (pl.fifo_count > 0) --pl.fifo_count;
      if (pl.fifo_loaded < pl.sc.desc.n_tab()) {
        ++pl.fifo_loaded;
        pl.refills.push_back(c + rnd(1, 60));
      }
    }
  }

  // ----- sample role (spec 8.3), checked outside tick cycles -----
  if (!d->tick_i && c >= post_reset_until_) {
    bool in_pulse = false, aborted = false;
    long k = -1;
    if (role_.valid && c > role_.t0) {
      k = (c - role_.t0) / kDiv;
      in_pulse = k < static_cast<long>(role_.desc.n_all());
      aborted = role_.abort_at >= 0 && role_.abort_at <= c - 1;
    }
    const Desc& ds = role_.desc;
    if (in_pulse && !aborted) {
      bool fill = k < static_cast<long>(ds.fill);
      bool flat = !fill && k < static_cast<long>(ds.n_tab());
      int slope = ds.slope_of(k);
      const bool last = k == static_cast<long>(ds.n_all()) - 1;
      // The slope sample k + 1 will have if the pulse runs on; none past the end.
      const int next_slope = last ? SlopeNone : ds.slope_of(k + 1);
      bool beam = k >= ds.ub_start && k < static_cast<long>(ds.ub_start) + ds.ub_len;
      check(d->role_active_o && d->role_first_o == (k == 0) && d->role_last_o == last && d->role_slope_o == slope &&
                d->role_next_slope_o == next_slope && d->role_drive_en_o == (fill || flat) &&
                d->role_capture_o == ds.cap_en && d->role_beam_o == beam && d->role_index_o == k,
            "role of sample %ld: active %d first %d last %d slope %d next_slope %d drive %d capture %d beam %d "
            "index %d, expected 1 %d %d %d %d %d %d %d %ld",
            k, d->role_active_o, d->role_first_o, d->role_last_o, d->role_slope_o, d->role_next_slope_o,
            d->role_drive_en_o, d->role_capture_o, d->role_beam_o, d->role_index_o, k == 0, last, slope, next_slope,
            fill || flat, ds.cap_en, beam, k);
      if (last) ++last_marks_;
      ++next_slope_checks_;
    } else {
      check(!d->role_active_o && !d->role_drive_en_o && !d->role_capture_o && !d->role_beam_o,
            "role active %d drive %d capture %d beam %d outside a running sample", d->role_active_o,
            d->role_drive_en_o, d->role_capture_o, d->role_beam_o);
      if (!aborted) {
        check(!d->role_first_o || d->role_active_o, "role first without active");
        check(!d->role_last_o || d->role_active_o, "role last without active");
      }
      if (!in_pulse && !(role_.valid && role_.abort_at >= 0 && k >= 0 && c < role_.abort_at + 2 * kDiv))
        check(d->role_slope_o == SlopeNone && d->role_next_slope_o == SlopeNone,
              "role slope %d next_slope %d outside fill and flattop", d->role_slope_o, d->role_next_slope_o);
    }
  }

  // ----- phases and forcing -----
  if (pl.live && pl.sc.enable && c >= post_reset_until_) {
    if (pl.fetch_start >= 0 && c >= pl.fetch_start + 2 && pl.done_at < 0 && pl.abort_at < 0)
      check(d->phase_o == PhFetch, "phase %d during the fetch", d->phase_o);
    if (pl.accepted && c >= pl.done_at + 3 && c < pl.pre && pl.abort_at < 0)
      check(d->phase_o == PhWaitStart, "phase %d while waiting for the first sample", d->phase_o);
    if (pl.loaded && c > pl.t0 && !(pl.abort_at >= 0 && pl.abort_at < c)) {
      long k = (c - pl.t0) / kDiv;
      long in = c - pl.tick_of(k);
      if (k < static_cast<long>(pl.sc.desc.n_all()) && in >= 1 && in < pl.lat() - 1) {
        int expect = k < static_cast<long>(pl.sc.desc.fill)    ? PhFill
                     : k < static_cast<long>(pl.sc.desc.n_tab()) ? PhFlattop
                                                                 : PhDecay;
        check(d->phase_o == expect, "phase %d in sample %ld, expected %d", d->phase_o, k, expect);
      }
    }
    if (pl.expect_fetch && pl.ended && pl.completed_at < 0 && c >= pl.end_at + 3 && d->busy_o)
      check(d->phase_o == PhDrain || d->phase_o == PhStatus || d->phase_o == PhDone,
            "phase %d after the pulse ended, expected drain, status or done", d->phase_o);
    if (pl.loaded && pl.abort_at < 0 && c > pl.t0 && !pl.ended)
      check(!d->force_zero_o && !d->pf_abort_o && !d->cap_abort_o,
            "force_zero %d pf_abort %d cap_abort %d in a running pulse", d->force_zero_o, d->pf_abort_o,
            d->cap_abort_o);
    if (pl.abort_at >= 0 && pl.completed_at < 0) {
      if (d->force_zero_o && pl.force_zero_seen < 0) {
        pl.force_zero_seen = c;
        force_zero_max_ = std::max(force_zero_max_, c - pl.abort_at);
      }
      if (c >= pl.abort_at + kForceZeroLatency) {
        check(d->force_zero_o, "force_zero_o low %ld cycles after the abort", c - pl.abort_at);
        // Through the drain: the status phase may release them for the status write.
        bool draining = c < pl.release_all && d->busy_o;
        if (pl.pf_start >= 0 && draining)
          check(d->pf_abort_o, "pf_abort_o low %ld cycles after the abort, phase %d", c - pl.abort_at, d->phase_o);
        if (pl.cap_start >= 0 && draining)
          check(d->cap_abort_o, "cap_abort_o low %ld cycles after the abort, phase %d", c - pl.abort_at, d->phase_o);
      }
    }
    if (pl.fetch_start >= 0 && pl.completed_at < 0) {
      const Scenario& sc = pl.sc;
      check(d->cfgo_enable_o == sc.enable && d->cfgo_irq_en_o == sc.irq_en && d->cfgo_desc_addr_o == sc.desc_addr &&
                d->cfgo_start_delay_o == sc.start_delay && d->cfgo_rd_cache_o == sc.rd_cache &&
                d->cfgo_rd_prot_o == sc.rd_prot && d->cfgo_wr_cache_o == sc.wr_cache &&
                d->cfgo_wr_prot_o == sc.wr_prot && d->cfgo_adc_delay_o == sc.adc_delay,
            "cfg_o differs from cfg_i sampled at the trigger");
    }
  }

  // ----- status write request -----
  bool stat_rise = d->stat_req_o && !stat_req_prev_;
  if (stat_rise) {
    bool ok = pl.live && pl.write_expected && pl.ended && c >= pl.release_all && pl.stat_reqs == 0;
    check(ok, "unexpected stat_req_o (write expected %d, ended %d, idles at %ld, monitor at %ld)", pl.write_expected,
          pl.ended, pl.release_all, pl.rel_mon);
    ++pl.stat_reqs;
    if (ok) {
      pl.stat_req_at = c;
      pl.stat_done_plan = c + rnd(1, 40);
      ++stat_writes_;
      uint32_t flags = expected_flags();
      const Figures figures = expected_figures();
      uint32_t index = (flags & (1u << SfAborted)) ? pl.abort_index : 0;
      check(d->stat_addr_o == pl.sc.desc.status_base, "status address 0x%08x, expected 0x%08x", d->stat_addr_o,
            pl.sc.desc.status_base);
      check(d->rec_tag_o == pl.sc.desc.tag && d->rec_pulse_count_o == pl.pulse_count && d->rec_flags_o == flags &&
                d->rec_abort_index_o == index && d->rec_sat_count_o == std::min(pl.sat, kSat16) &&
                d->rec_ignored_trigs_o == std::min(pl.ign, kSat16),
            "status record tag 0x%08x count %u flags 0x%05x index %u sat %u ign %u, expected "
            "0x%08x %u 0x%05x %u %u %u",
            d->rec_tag_o, d->rec_pulse_count_o, d->rec_flags_o, d->rec_abort_index_o, d->rec_sat_count_o,
            d->rec_ignored_trigs_o, pl.sc.desc.tag, pl.pulse_count, flags, index, std::min(pl.sat, kSat16),
            std::min(pl.ign, kSat16));
      check(d->rec_emu_sat_count_o == figures.count && d->rec_peak_drive_sq_o == figures.peak_drive &&
                d->rec_peak_field_sq_o == figures.peak_field && d->rec_reserved_o == 0,
            "status record figures emu_sat_count %u peak_drive_sq %u peak_field_sq %u reserved %u, expected the "
            "monitor's %u %u %u and 0",
            d->rec_emu_sat_count_o, d->rec_peak_drive_sq_o, d->rec_peak_field_sq_o, d->rec_reserved_o, figures.count,
            figures.peak_drive, figures.peak_field);
      const uint32_t rec[12] = {d->rec_tag_o,          d->rec_pulse_count_o,  d->rec_flags_o,
                                d->rec_abort_index_o,  d->rec_sat_count_o,    d->rec_ignored_trigs_o,
                                d->rec_emu_sat_count_o, d->rec_reserved_o,     d->rec_peak_drive_sq_o,
                                d->rec_peak_field_sq_o, d->stat_addr_o,        0};
      std::copy(rec, rec + 12, pl.rec_seen);
      // The record is frozen: the monitor's figures may move from the next cycle on.
      pl.frozen = mon_;
      pl.frozen_valid = true;
      mon_noise_ = chance(0.5);
    }
  }
  if (pl.live && pl.stat_req_at >= 0 && c > pl.stat_req_at && pl.stat_done_at < 0) {
    const uint32_t rec[12] = {d->rec_tag_o,          d->rec_pulse_count_o,  d->rec_flags_o,
                              d->rec_abort_index_o,  d->rec_sat_count_o,    d->rec_ignored_trigs_o,
                              d->rec_emu_sat_count_o, d->rec_reserved_o,     d->rec_peak_drive_sq_o,
                              d->rec_peak_field_sq_o, d->stat_addr_o,        0};
    check(std::equal(rec, rec + 12, pl.rec_seen), "status record or address moved during the status write");
  }
  if (pl.live && pl.stat_done_at >= 0 && c > pl.stat_done_at)
    check(!d->stat_req_o, "stat_req_o still high after stat_done_i");
  stat_req_prev_ = d->stat_req_o;

  // ----- interrupt (spec 8.1): set after the response, held until ack, set wins -----
  {
    bool set = d->irq_o && (!irq_prev_ || ack_prev_);
    if (set) {
      bool ok = pl.live && pl.sc.enable && pl.sc.irq_en && !pl.irq_set && pl.ready >= 0 && c >= pl.ready + 1 &&
                c <= pl.ready + kDoneWindow;
      check(ok, "irq_o set outside a completion window (ready %ld)", pl.ready);
      if (ok) {
        pl.irq_set = true;
        ++irqs_;
        irq_after_ready_max_ = std::max(irq_after_ready_max_, c - pl.ready);
      }
    }
    if (irq_prev_ && !ack_prev_) check(d->irq_o, "irq_o dropped without irq_ack_i");
    // A set while irq_o is still high from the last pulse cannot be seen.
    if (pl.live && pl.ready >= 0 && c >= pl.ready + 1 && c <= pl.ready + kDoneWindow && irq_prev_ && !ack_prev_)
      pl.irq_masked = true;
    if (d->irq_o && ack_at_ < c && !(pl.live && pl.storm_from >= 0)) ack_at_ = c + rnd(1, 120);
    irq_prev_ = d->irq_o;
    ack_prev_ = d->irq_ack_i;
  }

  // ----- completion -----
  if (pl.live && d->busy_o) pl.busy_seen = true;
  if (pl.live && pl.completed_at < 0) {
    bool fell = busy_prev_ && !d->busy_o && pl.busy_seen;
    bool silent = !pl.busy_seen && !d->busy_o && c >= pl.trig_at + kDoneWindow + 2 && (!pl.sc.enable || !pl.addr_ok);
    if (!pl.sc.enable && pl.busy_seen) check(false, "a trigger with enable clear started a pulse");
    if (fell || silent) {
      on_completion();
    } else if (busy_prev_ || d->busy_o) {
      check_status_held();
    }
    if (c > pl.trig_at + kPulseTimeout) {
      check(false,
            "pulse did not finish within %ld cycles: phase %d, edge %ld, t0 %ld, fetch start %ld, done plan %ld, done "
            "%ld, fetch abort %d, abort %ld, idles at %ld, edge phase %ld, start_delay %d",
            kPulseTimeout, d->phase_o, pl.trig_at, pl.t0, pl.fetch_start, pl.done_plan, pl.done_at,
            pl.fetch_abort_seen, pl.abort_at, pl.release_all, pl.trig_at % kDiv, pl.sc.start_delay);
      // Recover with a reset so that the remaining scenarios still run.
      apply_reset();
      return;
    }
  } else {
    check_status_held();
  }
  if (pl.live && pl.completed_at >= 0) {
    long close = std::max(pl.completed_at, pl.ready + kDoneWindow + 1);
    if (pl.storm_to >= 0) close = std::max(close, pl.storm_to + 2);
    if (c >= close) close_pulse();
  }
  busy_prev_ = d->busy_o;
}

void Bench::clock_edge() {
  watchdog_.tick();
  kudu_unit::clock_cycle(dut_.get());
  ++cyc_;
}

void Bench::cycle() {
  drive();
  dut_->eval();
  check_outputs();
  clock_edge();
  if (pulse_.live && pulse_.sc.reset_after >= 0 && cyc_ == pulse_.trig_at + pulse_.sc.reset_after)
    apply_reset(pulse_.sc.trig_across_reset);
}

// ---------------------------------------------------------------------------
// Scenarios
// ---------------------------------------------------------------------------
std::vector<Scenario> Bench::directed() {
  std::vector<Scenario> list;
  auto base = [](const char* name) {
    Scenario sc;
    sc.name = name;
    return sc;
  };
  list.push_back(base("basic"));
  // Every ADC capture delay, 15 acting as 14, with a pulse through all three phases.
  for (int delay = 0; delay <= 15; ++delay) {
    Scenario sc = base("adc_delay");
    sc.adc_delay = static_cast<uint8_t>(delay);
    sc.start_delay = 2;
    list.push_back(sc);
  }
  // Trigger edge in a tick cycle, a pre-tick cycle and just after a tick.
  for (long phase : {0L, kDiv - 1, 1L, kDiv - 2}) {
    for (uint16_t delay : {1, 2}) {
      Scenario sc = base("edge_phase");
      sc.edge_phase = phase;
      sc.start_delay = delay;
      list.push_back(sc);
    }
  }
  // First sample timing over start delays and fetch latencies.
  for (uint16_t delay : {0, 1, 2, 3, 7}) {
    for (long lat : {1L, 17L, 60L, 200L, 500L}) {
      Scenario sc = base("start_delay");
      sc.start_delay = delay;
      sc.fetch_lat = lat;
      sc.gap = 40 + lat % 97;
      list.push_back(sc);
    }
  }
  // Zero-length phases: role last and next_slope at every phase boundary.
  const uint32_t lens[][3] = {{0, 5, 3}, {4, 0, 3}, {4, 3, 0}, {0, 0, 5}, {5, 0, 0},
                              {0, 5, 0}, {1, 1, 1}, {0, 0, 1}, {1, 0, 0}, {0, 1, 0}};
  for (auto& len : lens) {
    Scenario sc = base("zero_length_phase");
    sc.desc.fill = len[0];
    sc.desc.flat = len[1];
    sc.desc.decay = len[2];
    sc.desc.ub_start = 0;
    sc.desc.ub_len = 2;
    sc.adc_delay = static_cast<uint8_t>(len[0] * 3 % 15);
    list.push_back(sc);
  }
  // Descriptor address check at the trigger.
  for (uint32_t addr : {0x1040u, 0x1008u, 0x1001u, 1u << kAxiAw, 0xFFFFFF80u, (1u << kAxiAw) - 128}) {
    Scenario sc = base("desc_addr");
    sc.desc_addr = addr;
    sc.adc_delay = 9;  // never loaded: adc_delay_o keeps the last pulse's
    list.push_back(sc);
  }
  {
    Scenario sc = base("trigger_disabled");
    sc.enable = false;
    sc.adc_delay = 11;
    list.push_back(sc);
  }
  // Fetch outcomes.
  for (Outcome out : {Outcome::BusErr, Outcome::Torn, Outcome::LenErr, Outcome::AlignErr, Outcome::LenAlignErr}) {
    for (bool status_ok : {true, false}) {
      Scenario sc = base("fetch_rejected");
      sc.outcome = out;
      sc.status_ok = status_ok;
      sc.busy_trigs = 2;
      sc.adc_delay = 5;
      list.push_back(sc);
    }
  }
  // Late start.
  for (Timing timing : {Timing::LateNotAccepted, Timing::LateNotPrimed}) {
    for (uint16_t delay : {1, 3}) {
      Scenario sc = base("late_start");
      sc.timing = timing;
      sc.start_delay = delay;
      sc.adc_delay = 13;
      list.push_back(sc);
    }
  }
  // Every abort cause in every run phase, on both sides of the DAC-load cycle, at
  // ADC delays 0, 7, 14 and 15: the abort index follows the decision cycle 17 +
  // delay after the tick.
  int delay_pick = 0;
  const uint8_t cause_delays[] = {0, 7, 14, 15};
  for (Cause cause : {Cause::RdErr, Cause::CapWrErr, Cause::CapOverflow, Cause::Interlock}) {
    if (cause == Cause::Interlock) {
      Scenario sc = base("abort_in_fetch");
      sc.cause = cause;
      sc.where = Where::Fetch;
      sc.start_delay = 6;
      sc.fetch_lat = 200;
      list.push_back(sc);
    }
    if (cause == Cause::RdErr || cause == Cause::Interlock) {
      Scenario sc = base("abort_in_wait_start");
      sc.cause = cause;
      sc.where = Where::WaitStart;
      sc.start_delay = 5;
      sc.fetch_lat = 20;
      list.push_back(sc);
    }
    for (int sample : {0, 2, 4, 5, 7, 8}) {  // fill 0..2, flattop 3..6, decay 7..8
      for (Offset off : {Offset::Random, Offset::BeforeLoad, Offset::AtLoad}) {
        Scenario sc = base("abort_in_sample");
        sc.desc.fill = 3;
        sc.desc.flat = 4;
        sc.desc.decay = 2;
        sc.cause = cause;
        sc.cause_sample = sample;
        sc.offset = off;
        sc.adc_delay = cause_delays[delay_pick++ % 4];
        list.push_back(sc);
      }
    }
  }
  // A cause in the DAC-update cycle of the last sample, the cycle after its
  // DAC-load cycle: the pulse still counts as aborted, with abort_index = n_all.
  // The last sample is decay, flattop (driving, so its saturation still counts)
  // or the one sample of a pulse.
  const uint32_t last_lens[][3] = {{3, 4, 2}, {3, 4, 0}, {0, 0, 1}, {2, 0, 0}};
  for (Cause cause : {Cause::RdErr, Cause::CapWrErr, Cause::CapOverflow, Cause::Interlock}) {
    for (auto& len : last_lens) {
      Scenario sc = base("abort_after_last_load");
      sc.desc.fill = len[0];
      sc.desc.flat = len[1];
      sc.desc.decay = len[2];
      sc.cause = cause;
      sc.cause_sample = static_cast<int>(sc.desc.n_all()) - 1;
      sc.offset = Offset::AtUpdate;
      sc.after_last_load = true;
      sc.sat_prob = 0.5;
      sc.adc_delay = cause_delays[delay_pick++ % 4];
      list.push_back(sc);
      ++after_last_load_planned_;
    }
  }
  // The same cycle of an earlier sample: the sample shows, the next is suppressed.
  for (int sample : {0, 3, 7}) {
    Scenario sc = base("abort_at_update");
    sc.cause = Cause::Interlock;
    sc.cause_sample = sample;
    sc.offset = Offset::AtUpdate;
    sc.adc_delay = cause_delays[delay_pick++ % 4];
    list.push_back(sc);
  }
  // Underrun, including the last flattop sample.
  for (int sample : {1, 2, 3, 6}) {
    Scenario sc = base("underrun");
    sc.desc.fill = 3;
    sc.desc.flat = 4;
    sc.cause = Cause::Underrun;
    sc.cause_sample = sample;
    sc.adc_delay = cause_delays[delay_pick++ % 4];
    list.push_back(sc);
  }
  // Responses that drain after an abort add rd_err / wr_err only.
  for (int mask = 1; mask < 8; ++mask) {
    Scenario sc = base("drain_errors");
    sc.cause = mask & 4 ? Cause::Interlock : Cause::CapOverflow;
    sc.cause_sample = 3;
    sc.drain_rd_err = mask & 1;
    sc.drain_wr_err = mask & 2;
    sc.drain_other = mask & 4;
    list.push_back(sc);
  }
  // The drain waits for the monitor: its last emulator result long after every other
  // unit is idle, after a normal end and after an abort; the emulator flags and the
  // figures land in the record.
  for (int variant = 0; variant < 6; ++variant) {
    Scenario sc = base("monitor_slow");
    sc.slow_monitor = true;
    sc.emu_flag_prob = variant % 2 ? 0.6 : 0.0;
    if (variant >= 3) {
      sc.cause = Cause::RdErr;
      sc.cause_sample = 4;
    }
    sc.adc_delay = static_cast<uint8_t>(variant * 3);
    list.push_back(sc);
  }
  // Triggers while busy, counted and saturating.
  {
    Scenario sc = base("busy_triggers");
    sc.busy_trigs = 9;
    sc.start_delay = 4;
    list.push_back(sc);
    Scenario flood = base("ignored_trigger_saturation");
    flood.trig_flood = true;
    flood.start_delay = 1120;  // about 143,000 cycles of wait-start: 71,000 edges
    flood.desc.fill = 1;
    flood.desc.flat = 1;
    flood.desc.decay = 1;
    list.push_back(flood);
    Scenario held = base("trigger_held_high");
    held.hold_trigger = true;
    list.push_back(held);
  }
  // Interrupt enable, configuration changes mid-pulse, acknowledge.
  {
    Scenario sc = base("irq_disabled");
    sc.irq_en = false;
    list.push_back(sc);
    for (int i = 0; i < 4; ++i) {
      Scenario churn = base("cfg_churn");
      churn.cfg_churn = true;
      churn.irq_en = i & 1;
      churn.start_delay = 3;
      churn.adc_delay = static_cast<uint8_t>(4 + i);
      list.push_back(churn);
    }
    Scenario storm = base("ack_storm_write");
    storm.ack_storm = true;
    list.push_back(storm);
    Scenario storm_nowrite = base("ack_storm_no_write");
    storm_nowrite.ack_storm = true;
    storm_nowrite.outcome = Outcome::BusErr;
    list.push_back(storm_nowrite);
    Scenario stat = base("status_write_error");
    stat.stat_err = true;
    list.push_back(stat);
  }
  // Reset in the middle of a pulse, in each phase: adc_delay_o back to 0.
  for (long after : {2L, 30L, 300L, 520L, 700L, 1100L, 1500L}) {
    Scenario sc = base("reset_mid_pulse");
    sc.start_delay = 4;
    sc.fetch_lat = 100;
    sc.reset_after = after;
    sc.adc_delay = 12;
    list.push_back(sc);
    list.push_back(base("after_reset"));
  }
  // A trigger held high across a reset is no edge (spec 8.1): in fetch, wait-start, fill,
  // flattop, decay and after the pulse (idle), trig_i stays high through the reset and three
  // sample periods after the release. The block stays idle, pulse_count 0, until trig_i falls
  // and rises again; that edge starts a pulse counted 1.
  for (long after : {2L, 300L, 700L, 1100L, 1500L, -1L}) {
    Scenario sc = base("trigger_high_at_reset_release");
    sc.start_delay = 4;
    sc.fetch_lat = 100;
    sc.hold_trigger = true;
    sc.trig_across_reset = true;
    sc.reset_after = after;
    sc.desc.decay = 4;  // decay long enough for the reset at 1500 to fall in it
    sc.adc_delay = 6;
    list.push_back(sc);
    list.push_back(base("after_reset"));
    ++trig_held_resets_planned_;
  }
  return list;
}

Scenario Bench::random_scenario() {
  Scenario sc;
  sc.name = "random";
  sc.irq_en = chance(0.8);
  sc.desc_addr = static_cast<uint32_t>(rnd(0, (1 << kAxiAw) / 128 - 1)) * 128;
  if (chance(0.04)) sc.desc_addr |= 8u << rnd(0, 3);
  if (chance(0.02)) sc.desc_addr += 1u << kAxiAw;
  sc.start_delay = static_cast<uint16_t>(rnd(0, 6));
  sc.rd_cache = rnd(0, 15);
  sc.rd_prot = rnd(0, 7);
  sc.wr_cache = rnd(0, 15);
  sc.wr_prot = rnd(0, 7);
  sc.adc_delay = static_cast<uint8_t>(rnd(0, 15));
  Desc& ds = sc.desc;
  ds.tag = static_cast<uint32_t>(rng_());
  ds.cap_en = chance(0.7);
  do {
    ds.fill = chance(0.2) ? 0 : rnd(1, 8);
    ds.flat = chance(0.2) ? 0 : rnd(1, 8);
    ds.decay = chance(0.2) ? 0 : rnd(1, 6);
  } while (ds.n_all() == 0);
  ds.ub_start = chance(0.1) ? 0xFFF0 + rnd(0, 15) : rnd(0, 12);
  ds.ub_len = chance(0.1) ? 0xFFFF : rnd(0, 8);
  ds.status_base = static_cast<uint32_t>(rng_()) & ~0x1Fu;
  double pick = std::uniform_real_distribution<double>(0, 1)(rng_);
  if (pick < 0.12) {
    const Outcome outs[] = {Outcome::BusErr, Outcome::Torn, Outcome::LenErr, Outcome::AlignErr, Outcome::LenAlignErr};
    sc.outcome = outs[rnd(0, 4)];
    sc.status_ok = chance(0.6);
  } else if (pick < 0.2) {
    sc.timing = chance(0.5) ? Timing::LateNotAccepted : Timing::LateNotPrimed;
  } else if (pick < 0.55) {
    const Cause causes[] = {Cause::Underrun, Cause::RdErr, Cause::CapWrErr, Cause::CapOverflow, Cause::Interlock};
    sc.cause = causes[rnd(0, 4)];
    sc.where = chance(0.15) ? (chance(0.5) ? Where::Fetch : Where::WaitStart) : Where::Sample;
    sc.cause_sample = rnd(0, static_cast<long>(ds.n_all()) - 1);
    sc.offset = static_cast<Offset>(rnd(0, 3));
    sc.drain_rd_err = chance(0.2);
    sc.drain_wr_err = chance(0.2);
    sc.drain_other = chance(0.2);
    if (sc.where != Where::Sample) sc.start_delay = static_cast<uint16_t>(rnd(4, 8));
  }
  sc.busy_trigs = chance(0.3) ? rnd(1, 6) : 0;
  sc.cfg_churn = chance(0.2);
  sc.ack_storm = chance(0.08);
  sc.stat_err = chance(0.15);
  sc.sat_prob = chance(0.3) ? 0.0 : 0.4;
  sc.emu_flag_prob = chance(0.5) ? 0.0 : 0.3;
  sc.slow_monitor = chance(0.15);
  sc.gap = rnd(3, 300);
  if (chance(0.03)) sc.reset_after = rnd(1, 2000);
  return sc;
}

int Bench::run() {
  auto* d = dut_.get();
  d->clk_i = 0;
  reset_until_ = 5;
  post_reset_until_ = reset_until_ + 10;
  last_close_ = reset_until_ + 5;
  kudu_unit::assert_reset(d);

  std::vector<Scenario> plan = directed();
  const int kRandomPulses = 400;
  for (int i = 0; i < kRandomPulses; ++i) plan.push_back(random_scenario());

  size_t next = 0;
  while (true) {
    if (!pulse_.live && cyc_ >= reset_until_ + 2) {
      if (next == plan.size()) break;
      begin_scenario(plan[next++]);
    }
    cycle();
    if (ctx_->gotFinish()) break;
  }
  checker_.set_context("");
  checker_.expect_no_rtl_errors(ctx_.get());
  dut_->final();

  std::printf("MEASURED seq_pulses %d (done %d, skipped %d, aborted %d, resets %d)\n", pulses_, done_pulses_,
              skipped_pulses_, aborted_pulses_, resets_);
  std::printf("MEASURED seq_status_writes %d, interrupts %d, records with emulator flags %d, drains waiting for the "
              "monitor %d\n",
              stat_writes_, irqs_, emu_flag_records_, mon_waits_);
  std::printf("MEASURED seq_trigger_to_fetch_start_max %ld cycles (allowed %ld)\n", fetch_start_max_,
              kFetchStartWindow);
  std::printf("MEASURED seq_cause_to_force_zero_max %ld cycles (spec: %ld)\n", force_zero_max_, kForceZeroLatency);
  std::printf("MEASURED seq_irq_after_ready_max %ld cycles\n", irq_after_ready_max_);
  std::printf("MEASURED seq_ignored_triggers_max_in_a_pulse %ld\n", ign_max_);
  std::printf("MEASURED seq_aborts_after_last_load %d of %d planned\n", after_last_load_checked_,
              after_last_load_planned_);
  std::printf("MEASURED seq_abort_index_checks %ld, last marks %ld, next_slope checks %ld\n", abort_index_checks_,
              last_marks_, next_slope_checks_);
  std::printf("MEASURED seq_adc_delay_15_shown_as_14=%ld shown_as_15=%ld\n", adc_clamped_, adc_passed_15_);
  std::printf("MEASURED seq_resets_with_trigger_held_high %d of %d planned\n", trig_held_resets_,
              trig_held_resets_planned_);
  check(next == plan.size(), "every scenario ran (%zu of %zu)", next, plan.size());
  check(trig_held_resets_planned_ > 0 && trig_held_resets_ == trig_held_resets_planned_,
        "every reset with the trigger held high ran (%d of %d)", trig_held_resets_, trig_held_resets_planned_);
  const uint32_t held_phases = (1u << PhIdle) | (1u << PhFetch) | (1u << PhWaitStart) | (1u << PhFill) |
                               (1u << PhFlattop) | (1u << PhDecay);
  check(trig_held_reset_phases_ == held_phases,
        "resets with the trigger held high fell in idle, fetch, wait-start, fill, flattop and decay (phase mask "
        "0x%03x, expected 0x%03x)",
        trig_held_reset_phases_, held_phases);
  check(checker_.checks() > 100000, "more than 100000 checks (%ld)", checker_.checks());
  check(after_last_load_planned_ > 0 && after_last_load_checked_ == after_last_load_planned_,
        "every abort after the last DAC load checked (%d of %d)", after_last_load_checked_, after_last_load_planned_);
  bool every_delay = true;
  for (long count : delays_loaded_) every_delay = every_delay && count > 0;
  check(every_delay, "every ADC delay 0 .. 15 loaded");
  check(emu_flag_records_ > 10 && mon_waits_ > 5 && last_marks_ > 100,
        "coverage goals: records with emulator flags, drains waiting for the monitor, last marks");
  return checker_.finish(std::to_string(next) + " of " + std::to_string(plan.size()) + " scenarios, " +
                         std::to_string(cyc_) + " cycles");
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h);
  // Checker::finish writes it at the end.
  kudu_cov::arm(bench.context());
  return bench.run();
}
