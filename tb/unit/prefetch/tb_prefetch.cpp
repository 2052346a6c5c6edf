// Unit test of kudu_prefetch from the specification (sections 5.2, 9, 10): a C++
// read-port responder plays the AXI master over a memory holding the SP, GAIN and
// FF tables; checks bursts, credit, the staging register, address walk and page
// ends, entries, priming, underrun (the last entry included), errors, abort,
// restart and reset, and measures the longest read stall ridden out at the worst
// phase against the tick.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vkudu_prefetch.h"
#include "kudu_model.h"
#include "unit_bench.h"
#include "verilated.h"

#ifndef TB_BURST_LEN
#define TB_BURST_LEN 8
#endif

namespace {

constexpr int kDataW = 18;
constexpr int kBurstLen = TB_BURST_LEN;     // must match the build's -GBURST_LEN
constexpr int kFifoDepth = 16;              // prefetch FIFO entries per stream
constexpr int kPrimedEntries = kFifoDepth + 1;  // the staging register and a full FIFO
constexpr uint32_t kPageBytes = 4096;       // AXI bursts never cross 4 KB
constexpr uint32_t kWordBytes = 8;
constexpr int kStreams = 3;                 // read tags: 0 SP, 1 GAIN, 2 FF
constexpr int kMasterMaxBursts = 4;         // read bursts the AXI master keeps outstanding
constexpr int kStrobeWindow = 2;            // cycles a registered strobe may trail its cause
constexpr int kFlagSlack = 2;               // cycles a level output may trail the state it reports
constexpr int kSampleDiv = 500;             // one sample per microsecond at 500 MHz
constexpr int kSequencerPopPeriod = 128;    // smallest legal SAMPLE_DIV: the fastest ticked pops
constexpr long kStallTarget = 16 * kSampleDiv;  // 16 us at SAMPLE_DIV 500
constexpr long kWatchdogCycles = 90000000;  // whole run; the test needs about a third of it

const char* const kStreamName[kStreams] = {"SP", "GAIN", "FF"};

enum class PopMode { Ticked, Fast };

// The responder's behaviour for one case.
struct BusProfile {
  double req_ready_prob = 1.0;
  int lat_min = 2;  // request acceptance to first beat, cycles
  int lat_max = 20;
  double beat_gap_prob = 0.0;  // chance of an idle cycle before a beat
  int max_bursts = kMasterMaxBursts;
  double err_prob = 0.0;  // chance of RRESP error on a beat
};

struct CaseSpec {
  std::string name;
  int n_entries = 0;
  bool fb_en = false;
  bool ff_en = false;
  uint32_t base[kStreams] = {0, 0, 0};
  PopMode pop_mode = PopMode::Fast;
  int pop_period = kSequencerPopPeriod;
  double fast_pop_prob = 1.0;
  bool wait_primed = true;  // first pop only once primed, as the sequencer's start check
  BusProfile bus;
  long abort_after_pops = -1;    // raise abort_i after this many pops
  bool abort_on_error = false;   // raise abort_i at the first rd_err_o, as the sequencer does
  long reset_after_cycles = -1;  // pull rst_ni low this many cycles after start_i
  bool restart_when_full = false;  // start_i again, without abort, once every credit is used
  // Read stall for the measurement: no beats for stall_cycles, from stall_phase
  // cycles after pop number stall_after_pops.
  long stall_after_pops = -1;
  long stall_phase = 0;
  long stall_cycles = 0;
  long stop_after_pops = -1;  // end the case early (measurement)
};

struct Burst {
  uint32_t addr;
  int len;  // AXI length, beats - 1
  int tag;
  long first_beat_cycle;
  int sent;
  long first_entry;
};

struct CaseOutcome {
  bool underrun = false;  // a ticked pop found no valid entry
  long underrun_pop = -1;  // the entry index the underrun tick wanted
  bool completed = false;
};

uint32_t lane_bits(int64_t value) { return static_cast<uint32_t>(value) & ((1u << kDataW) - 1); }

class Harness {
 public:
  Harness(VerilatedContext* ctx, kudu_unit::Checker& checker)
      : dut_(new Vkudu_prefetch(ctx)), checker_(checker), watchdog_(checker, kWatchdogCycles), rng_(0x5eed0f0e) {
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    drive_idle_inputs();
    dut_->eval();
  }
  ~Harness() { dut_->final(); }

  bool expect(bool ok, const char* what) { return checker_.expect(ok, "%s", what); }

  // Power-up from random state: reset held a few cycles, outputs checked quiet.
  void power_up() {
    drive_idle_inputs();
    kudu_unit::reset_cycles(dut_.get(), 5, [&](int edge) {
      if (edge > 0) count_cycle();
      if (edge > 0) check_quiet_in_reset();
    });
    clear_pulse_state();
    after_reset_ = true;
  }

  CaseOutcome run_case(const CaseSpec& spec) {
    CaseOutcome outcome;
    spec_ = spec;
    checker_.set_context("case '" + spec.name + "'");
    clear_pulse_state();
    build_tables();
    ++cases_;
    long case_limit = cycle_ + 400000 + static_cast<long>(spec.n_entries) *
                                            (spec.pop_mode == PopMode::Ticked ? spec.pop_period + 8 : 200);
    if (spec.stall_cycles > 0) case_limit += spec.stall_cycles;

    // start_i for one cycle; the set-up inputs carry junk in every other cycle.
    start_now_ = true;
    abort_ = false;
    one_cycle();
    start_now_ = false;
    after_reset_ = false;
    start_cycle_ = cycle_;
    if (spec.pop_mode == PopMode::Ticked && !spec.wait_primed) next_tick_ = cycle_ + uniform(1, spec.pop_period);

    bool restarted = false;
    while (true) {
      if (cycle_ > case_limit) {
        expect(false, "case watchdog: the case did not finish in time");
        std::printf("       popped %ld of %d, received SP %ld GAIN %ld FF %ld, in flight %zu\n", popped_,
                    spec.n_entries, received_[0], received_[1], received_[2], inflight_.size());
        do_reset(4);
        return outcome;
      }
      if (spec.reset_after_cycles >= 0 && cycle_ - start_cycle_ >= spec.reset_after_cycles) {
        do_reset(1 + static_cast<int>(uniform(0, 6)));
        outcome.completed = true;
        return outcome;
      }
      if (!abort_ && spec.abort_after_pops >= 0 && popped_ >= spec.abort_after_pops) raise_abort();
      if (!abort_ && spec.abort_on_error && error_seen_) raise_abort();
      if (abort_) break;
      if (underrun_) {
        outcome.underrun = true;
        outcome.underrun_pop = underrun_pop_;
        break;
      }
      if (spec.stop_after_pops >= 0 && popped_ >= spec.stop_after_pops) break;
      if (popped_ >= spec.n_entries) break;
      if (spec.restart_when_full && !restarted && credit_exhausted() && inflight_.empty() && popped_ > 0) {
        // A new start_i flushes: the second pulse runs on fresh tables and bases.
        // Pops are held so that no slot frees and nothing is in flight at start_i,
        // as between two pulses of the block.
        restarted = true;
        ++restarts_;
        hold_pops_ = true;
        for (int iter = 0; iter < 20; ++iter) one_cycle();
        hold_pops_ = false;
        expect(inflight_.empty() && !dut_->rd_req_valid_o, "no request with every credit used");
        CaseSpec next = spec;
        next.restart_when_full = false;
        next.name = spec.name + " (restarted)";
        for (int stream = 0; stream < kStreams; ++stream) next.base[stream] = spec.base[stream] + 0x40000;
        return run_case(next);
      }
      one_cycle();
    }

    if (abort_) {
      // No new burst; every beat in flight is still delivered and taken.
      long drain_limit = cycle_ + 20000;
      while ((!inflight_.empty() || !pending_errors_.empty()) && cycle_ < drain_limit) one_cycle();
      expect(inflight_.empty(), "beats in flight delivered after abort");
      for (int iter = 0; iter < 300; ++iter) one_cycle();
      outcome.completed = true;
      return outcome;
    }
    if (outcome.underrun || spec.stop_after_pops >= 0) {
      outcome.completed = !outcome.underrun;
      return outcome;
    }
    // Normal end: every entry was popped; nothing more may be requested or shown.
    for (int iter = 0; iter < 300; ++iter) one_cycle();
    for (int stream = 0; stream < kStreams; ++stream) {
      const bool enabled = stream_enabled(stream);
      checker_.expect(next_entry_[stream] == (enabled ? spec_.n_entries : 0),
                      "%s stream read every entry exactly once (%ld of %d)", kStreamName[stream], next_entry_[stream],
                      enabled ? spec_.n_entries : 0);
    }
    expect(inflight_.empty(), "no burst left in flight at the end");
    outcome.completed = true;
    return outcome;
  }

  // The stall trials end with the unit in the middle of a pulse: reset it.
  void run_case_reset() { do_reset(3); }

  long uniform(long lo, long hi) { return std::uniform_int_distribution<long>(lo, hi)(rng_); }
  double chance() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }

  long cycle_ = 0;
  long cases_ = 0;
  // What the cases exercised, to show the test checked something real.
  long bursts_ = 0, full_bursts_ = 0, page_cut_bursts_ = 0, single_bursts_ = 0, page_end_exact_ = 0;
  long pops_checked_ = 0, error_beats_ = 0, error_strobes_ = 0, resets_ = 0, aborts_ = 0;
  long max_credit_seen_ = 0, max_outstanding_seen_ = 0, late_ticks_ = 0, zero_stream_pops_ = 0, restarts_ = 0;
  long staged_at_pop_ = 0;  // pops whose next entry moved into the staging register at once

 private:
  bool stream_enabled(int stream) const { return stream == 2 ? spec_.ff_en : spec_.fb_en; }
  bool any_enabled() const { return spec_.fb_en || spec_.ff_en; }

  void count_cycle() {
    watchdog_.tick();
    ++cycle_;
  }

  void clear_pulse_state() {
    inflight_.clear();
    pending_errors_.clear();
    for (int stream = 0; stream < kStreams; ++stream) {
      issued_[stream] = 0;
      next_entry_[stream] = 0;
      received_[stream] = 0;
      for (long& value : free_history_[stream]) value = kFifoDepth;
    }
    popped_ = 0;
    tainted_.clear();
    complete_cycle_.clear();
    primed_since_ = -1;
    first_pop_done_ = false;
    error_seen_ = false;
    underrun_ = false;
    underrun_pop_ = -1;
    next_tick_ = -1;
    stall_begin_ = -1;
    stall_end_ = -1;
    prev_req_valid_ = false;
    prev_req_accepted_ = false;
    rise_min_free_ = kFifoDepth;
    next_beat_ok_cycle_ = 0;
    last_tick_cycle_ = -1;
  }

  void build_tables() {
    const int entries = spec_.n_entries;
    tainted_.assign(entries, false);
    memory_.clear();
    for (int stream = 0; stream < kStreams; ++stream) {
      table_[stream].assign(entries, 0);
      for (int entry = 0; entry < entries; ++entry) {
        // Random upper lane bits: only the low DATA_W bits of each lane are data.
        uint64_t word = rng_();
        const long pick = uniform(0, 15);
        if (pick == 0) word = (word & 0xfffc0000fffc0000ull) | 0x0002000000020000ull;  // most negative
        if (pick == 1) word = (word & 0xfffc0000fffc0000ull) | 0x0001ffff0001ffffull;  // most positive
        table_[stream][entry] = word;
        memory_[spec_.base[stream] + kWordBytes * static_cast<uint32_t>(entry)] = word;
      }
    }
  }

  void drive_idle_inputs() {
    dut_->start_i = 0;
    dut_->abort_i = 0;
    dut_->pop_i = 0;
    dut_->rd_req_ready_i = 0;
    dut_->rd_beat_valid_i = 0;
    dut_->rd_beat_data_i = 0;
    dut_->rd_beat_last_i = 0;
    dut_->rd_beat_err_i = 0;
    dut_->rd_beat_tag_i = 0;
    dut_->sp_base_i = 0;
    dut_->gain_base_i = 0;
    dut_->ff_base_i = 0;
    dut_->n_entries_i = 0;
    dut_->fb_en_i = 0;
    dut_->ff_en_i = 0;
  }

  void check_quiet_in_reset() {
    expect(!dut_->rd_req_valid_o, "no read request in reset");
    expect(!dut_->entry_valid_o, "entry_valid_o low in reset");
    expect(!dut_->primed_o, "primed_o low in reset");
    expect(!dut_->rd_err_o, "rd_err_o low in reset");
  }

  // Reset in operation: rst_ni falls between edges, the AXI side resets with it.
  void do_reset(int hold_cycles) {
    drive_idle_inputs();
    kudu_unit::reset_cycles(dut_.get(), hold_cycles, [&](int edge) {
      if (edge > 0) count_cycle();
      check_quiet_in_reset();
    });
    clear_pulse_state();
    after_reset_ = true;
    abort_ = false;
    ++resets_;
    // Out of reset, before any start_i: nothing is requested and no entry shows.
    for (int iter = 0; iter < 40; ++iter) {
      dut_->rd_req_ready_i = chance() < 0.5;
      dut_->eval();
      expect(!dut_->rd_req_valid_o, "no read request after reset before start_i");
      expect(!dut_->entry_valid_o, "no entry after reset before start_i");
      expect(!dut_->rd_err_o, "no rd_err_o after reset");
      count_cycle();
      kudu_unit::clock_cycle(dut_.get());
    }
    dut_->rd_req_ready_i = 0;
  }

  void raise_abort() {
    abort_ = true;
    abort_cycle_ = cycle_;  // first cycle whose inputs carry abort_i
    ++aborts_;
  }

  // The staging register's content, by the two readings of "the entry lands": a
  // stream's next beat (per stream, the most slots a design can free) and the
  // whole next entry (every enabled stream, the fewest).
  bool staged_stream(int stream) const { return received_[stream] > popped_; }
  bool staged_entry() const { return popped_ < complete_entries(); }
  // The whole next entry, landed at least kFlagSlack cycles ago: surely moved in.
  bool staged_entry_settled() const {
    return staged_entry() && popped_ < static_cast<long>(complete_cycle_.size()) &&
           cycle_ - complete_cycle_[popped_] >= kFlagSlack;
  }

  bool credit_exhausted() const {
    for (int stream = 0; stream < kStreams; ++stream) {
      if (!stream_enabled(stream)) continue;
      const long left = spec_.n_entries - next_entry_[stream];
      const long in_fifo = issued_[stream] - popped_ - (staged_stream(stream) ? 1 : 0);
      if (left > 0 && in_fifo < kFifoDepth) return false;
    }
    return any_enabled();
  }

  // Entries whose every enabled stream has its beat.
  long complete_entries() const {
    if (!any_enabled()) return spec_.n_entries;
    long count = spec_.n_entries;
    for (int stream = 0; stream < kStreams; ++stream)
      if (stream_enabled(stream)) count = std::min(count, received_[stream]);
    return count;
  }

  void drive_cycle_inputs() {
    // Set-up inputs: the real values in the start_i cycle, junk otherwise.
    dut_->start_i = start_now_;
    if (start_now_) {
      dut_->sp_base_i = spec_.base[0];
      dut_->gain_base_i = spec_.base[1];
      dut_->ff_base_i = spec_.base[2];
      dut_->n_entries_i = static_cast<uint16_t>(spec_.n_entries);
      dut_->fb_en_i = spec_.fb_en;
      dut_->ff_en_i = spec_.ff_en;
    } else {
      dut_->sp_base_i = static_cast<uint32_t>(rng_());
      dut_->gain_base_i = static_cast<uint32_t>(rng_());
      dut_->ff_base_i = static_cast<uint32_t>(rng_());
      dut_->n_entries_i = static_cast<uint16_t>(rng_());
      dut_->fb_en_i = rng_() & 1;
      dut_->ff_en_i = rng_() & 1;
    }
    dut_->abort_i = abort_;
    // The master's request side: random ready, at most max_bursts outstanding.
    const BusProfile& bus = spec_.bus;
    dut_->rd_req_ready_i = static_cast<int>(inflight_.size()) < bus.max_bursts && chance() < bus.req_ready_prob;
    // Beats: in order, the head burst only, after its latency, outside a stall.
    beat_now_ = false;
    const bool stalled = stall_begin_ >= 0 && cycle_ >= stall_begin_ && cycle_ < stall_end_;
    if (!inflight_.empty() && !stalled) {
      const Burst& head = inflight_.front();
      if (head.first_beat_cycle <= cycle_ && next_beat_ok_cycle_ <= cycle_ && !(chance() < bus.beat_gap_prob))
        beat_now_ = true;
    }
    dut_->rd_beat_valid_i = beat_now_;
    if (beat_now_) {
      const Burst& head = inflight_.front();
      const uint32_t addr = head.addr + kWordBytes * static_cast<uint32_t>(head.sent);
      auto found = memory_.find(addr);
      beat_err_ = chance() < bus.err_prob;
      dut_->rd_beat_data_i = found == memory_.end() ? 0xdeadbeefdeadbeefull : found->second;
      dut_->rd_beat_last_i = head.sent == head.len;
      dut_->rd_beat_err_i = beat_err_;
      dut_->rd_beat_tag_i = static_cast<uint8_t>(head.tag);
      if (beat_err_) {
        pending_errors_.push_back(cycle_ + kStrobeWindow);
        ++error_beats_;
      }
    } else {
      // Junk on the beat bus while not valid.
      dut_->rd_beat_data_i = rng_();
      dut_->rd_beat_last_i = rng_() & 1;
      dut_->rd_beat_err_i = rng_() & 1;
      dut_->rd_beat_tag_i = rng_() & 3;
    }
  }

  bool decide_pop() {
    if (start_now_ || hold_pops_ || popped_ >= spec_.n_entries || abort_) return false;
    if (spec_.pop_mode == PopMode::Fast) {
      if (spec_.wait_primed && !first_pop_done_ && !dut_->primed_o) return false;
      return dut_->entry_valid_o && chance() < spec_.fast_pop_prob;
    }
    if (next_tick_ < 0) {
      // The first tick comes some time after the prefetch is primed.
      if (dut_->primed_o) next_tick_ = cycle_ + uniform(1, spec_.pop_period);
      return false;
    }
    if (cycle_ < next_tick_) return false;
    if (!dut_->entry_valid_o) {
      if (cycle_ == next_tick_) {
        // A fill or flattop tick that finds the staging register empty: underrun.
        if (spec_.stall_cycles > 0 || spec_.stall_after_pops >= 0) {
          underrun_ = true;
          underrun_pop_ = popped_;
        }
        ++late_ticks_;
      }
      return false;
    }
    last_tick_cycle_ = cycle_;
    next_tick_ += spec_.pop_period;
    if (next_tick_ <= cycle_) next_tick_ = cycle_ + 1;
    return true;
  }

  void check_outputs(bool pop) {
    const bool grace = start_now_ || cycle_ == start_cycle_;  // start_i cycle and the one after: flags settle
    // rd_err_o: one strobe per error beat, within the strobe window.
    while (!pending_errors_.empty() && pending_errors_.front() < cycle_) {
      expect(false, "rd_err_o missing for a beat with RRESP error");
      pending_errors_.pop_front();
    }
    if (dut_->rd_err_o) {
      ++error_strobes_;
      expect(!pending_errors_.empty(), "rd_err_o without an error beat");
      if (!pending_errors_.empty()) pending_errors_.pop_front();
      error_seen_ = true;
    }

    // entry_valid_o: the staging register holds the next entry, whole. It refills
    // from the FIFO head at once at a pop, or as soon as that entry lands.
    const bool head_complete = popped_ < complete_entries();
    if (!grace && !after_reset_) {
      if (dut_->entry_valid_o)
        checker_.expect(head_complete,
                        "entry_valid_o only with the next entry of every enabled stream landed (popped %ld, "
                        "received %ld/%ld/%ld, n %d)",
                        popped_, received_[0], received_[1], received_[2], spec_.n_entries);
      if (staged_entry_settled())
        expect(dut_->entry_valid_o, "entry_valid_o within 2 cycles of the next entry's last beat, at once after a pop");
    }
    if (after_reset_) expect(!dut_->entry_valid_o, "no entry before the first start_i after reset");

    // primed_o: 17 entries (the staging register and 16 in the FIFO), or all
    // n_entries if fewer, checked before the first pop.
    if (!first_pop_done_ && !after_reset_) {
      const bool model_primed = complete_entries() >= std::min<long>(kPrimedEntries, spec_.n_entries);
      if (model_primed && primed_since_ < 0) primed_since_ = cycle_;
      if (!grace && dut_->primed_o)
        checker_.expect(model_primed,
                        "primed_o only with 17 entries or all n_entries landed (%ld cycles after start_i, %ld "
                        "complete, n %d, received %ld/%ld/%ld issued %ld/%ld/%ld)",
                        cycle_ - start_cycle_, complete_entries(), spec_.n_entries, received_[0], received_[1],
                        received_[2], issued_[0], issued_[1], issued_[2]);
      if (model_primed && cycle_ - primed_since_ >= kFlagSlack)
        expect(dut_->primed_o, "primed_o within 2 cycles of the priming entry");
    }

    if (pop) check_popped_entry();

    // Read requests.
    const bool valid = dut_->rd_req_valid_o;
    const uint32_t addr = dut_->rd_req_addr_o;
    const int len = dut_->rd_req_len_o;
    const int tag = dut_->rd_req_tag_o;
    if (after_reset_) expect(!valid, "no read request before the first start_i after reset");
    const bool withdraw_allowed = abort_ || start_now_ || cycle_ == start_cycle_;
    if (prev_req_valid_ && !prev_req_accepted_ && !withdraw_allowed) {
      expect(valid && addr == prev_addr_ && len == prev_len_ && tag == prev_tag_,
             "a request not yet accepted holds valid, address, length and tag");
    }
    const bool rise = valid && (!prev_req_valid_ || prev_req_accepted_ || addr != prev_addr_ || tag != prev_tag_);
    if (rise && tag < kStreams) {
      rise_min_free_ = *std::min_element(free_history_[tag], free_history_[tag] + 3);
    }
    const bool accepted = valid && dut_->rd_req_ready_i;
    if (accepted) accept_request(addr, len, tag);
    prev_req_valid_ = valid;
    prev_req_accepted_ = accepted;
    prev_addr_ = addr;
    prev_len_ = len;
    prev_tag_ = tag;
  }

  void check_popped_entry() {
    const long entry = popped_;
    ++pops_checked_;
    if (!any_enabled()) ++zero_stream_pops_;
    if (entry >= spec_.n_entries || tainted_[entry]) return;
    kudu::Cplx expected[kStreams];
    for (int stream = 0; stream < kStreams; ++stream)
      if (stream_enabled(stream)) expected[stream] = kudu::unpack_cplx(table_[stream][entry], kDataW);
    const uint32_t got[kStreams][2] = {{dut_->sp_re_o, dut_->sp_im_o},
                                       {dut_->gain_re_o, dut_->gain_im_o},
                                       {dut_->ff_re_o, dut_->ff_im_o}};
    for (int stream = 0; stream < kStreams; ++stream) {
      const bool match =
          got[stream][0] == lane_bits(expected[stream].re) && got[stream][1] == lane_bits(expected[stream].im);
      if (!expect(match, stream_enabled(stream) ? "popped entry equals the table word (low DATA_W bits, sign-extended)"
                                                : "a disabled stream reads as zero") &&
          checker_.last_printed()) {
        std::printf("       entry %ld %s: got (%lld, %lld) expected (%lld, %lld)\n", entry, kStreamName[stream],
                    static_cast<long long>(kudu::sign_extend(got[stream][0], kDataW)),
                    static_cast<long long>(kudu::sign_extend(got[stream][1], kDataW)),
                    static_cast<long long>(expected[stream].re), static_cast<long long>(expected[stream].im));
      }
    }
  }

  void accept_request(uint32_t addr, int len, int tag) {
    ++bursts_;
    if (abort_)
      checker_.expect(cycle_ <= abort_cycle_, "no burst accepted after abort_i (abort from cycle %ld)", abort_cycle_);
    expect(tag < kStreams, "request tag is 0 (SP), 1 (GAIN) or 2 (FF)");
    if (tag >= kStreams) return;
    checker_.expect(stream_enabled(tag), "no request from the disabled %s stream", kStreamName[tag]);
    const int beats = len + 1;
    checker_.expect(beats >= 1 && beats <= kBurstLen, "burst length %d beats within BURST_LEN %d", beats, kBurstLen);
    const uint32_t page_room = (kPageBytes - addr % kPageBytes) / kWordBytes;
    checker_.expect((addr % kPageBytes) + kWordBytes * static_cast<uint32_t>(beats) <= kPageBytes,
                    "burst at 0x%08x of %d beats stays inside its 4 KB page", addr, beats);
    const uint32_t expected_addr = spec_.base[tag] + kWordBytes * static_cast<uint32_t>(next_entry_[tag]);
    checker_.expect(addr == expected_addr, "%s burst address 0x%08x is base + 8*%ld = 0x%08x", kStreamName[tag], addr,
                    next_entry_[tag], expected_addr);
    const long left = spec_.n_entries - next_entry_[tag];
    checker_.expect(beats <= left, "%s burst of %d beats reads nothing past n_entries (%ld left)", kStreamName[tag],
                    beats, left);
    // Credit: slots reserved from issue until the entry leaves the FIFO for the
    // staging register never exceed the 16 of the FIFO (17 with the staging register).
    const long outstanding = issued_[tag] + beats - popped_;
    // The beat landing in this very cycle may go straight into an empty staging register.
    const bool landing_staged = beat_now_ && !inflight_.empty() && inflight_.front().tag == tag &&
                                received_[tag] == popped_;
    const long in_fifo = outstanding - (staged_stream(tag) || landing_staged ? 1 : 0);
    max_credit_seen_ = std::max(max_credit_seen_, in_fifo);
    max_outstanding_seen_ = std::max(max_outstanding_seen_, outstanding);
    checker_.expect(in_fifo <= kFifoDepth,
                    "%s beats issued and neither popped nor staged (%ld) never exceed the %d FIFO slots",
                    kStreamName[tag], in_fifo, kFifoDepth);
    checker_.expect(outstanding <= kPrimedEntries, "%s beats issued but not popped (%ld) never exceed %d",
                    kStreamName[tag], outstanding, kPrimedEntries);
    // Length rule of section 9: min(BURST_LEN, free slots, entries left, beats to the page end).
    const long lower = std::min<long>({kBurstLen, rise_min_free_, left, static_cast<long>(page_room)});
    checker_.expect(beats >= lower,
                    "%s burst of %d beats is min(BURST_LEN, free slots %ld, entries left %ld, page room %u) = %ld",
                    kStreamName[tag], beats, rise_min_free_, left, page_room, lower);
    if (beats == kBurstLen) ++full_bursts_;
    if (beats == 1) ++single_bursts_;
    if (static_cast<uint32_t>(beats) == page_room && beats < kBurstLen && beats < left) ++page_cut_bursts_;
    if (static_cast<uint32_t>(beats) == page_room) ++page_end_exact_;

    const long latency = uniform(spec_.bus.lat_min, spec_.bus.lat_max);
    inflight_.push_back({addr, len, tag, cycle_ + 1 + latency, 0, next_entry_[tag]});
    issued_[tag] += beats;
    next_entry_[tag] += beats;
  }

  void commit_edge(bool pop) {
    if (beat_now_) {
      Burst& head = inflight_.front();
      const int tag = head.tag;
      if (tag < kStreams && stream_enabled(tag)) {
        if (beat_err_ && received_[tag] < spec_.n_entries) tainted_[received_[tag]] = true;
        ++received_[tag];
      }
      ++head.sent;
      if (head.sent > head.len) inflight_.pop_front();
      next_beat_ok_cycle_ = cycle_ + 1;
    }
    if (pop) {
      ++popped_;
      if (staged_entry()) ++staged_at_pop_;
      first_pop_done_ = true;
      if (spec_.stall_after_pops >= 0 && popped_ == spec_.stall_after_pops) {
        stall_begin_ = cycle_ + spec_.stall_phase;
        stall_end_ = stall_begin_ + spec_.stall_cycles;
      }
    }
    // Entries that became whole this cycle: from the next cycle the model sees them.
    while (static_cast<long>(complete_cycle_.size()) < complete_entries()) complete_cycle_.push_back(cycle_);
    // Free slots as the strictest design counts them: the staging register holds
    // the next entry only once it is whole.
    for (int stream = 0; stream < kStreams; ++stream) {
      free_history_[stream][2] = free_history_[stream][1];
      free_history_[stream][1] = free_history_[stream][0];
      free_history_[stream][0] = kFifoDepth - (issued_[stream] - popped_ - (staged_entry_settled() ? 1 : 0));
    }
  }

  void one_cycle() {
    drive_cycle_inputs();
    dut_->pop_i = 0;
    dut_->eval();
    const bool pop = decide_pop();
    dut_->pop_i = pop;
    dut_->eval();
    check_outputs(pop);
    count_cycle();
    kudu_unit::clock_cycle(dut_.get());
    commit_edge(pop);
  }

  std::unique_ptr<Vkudu_prefetch> dut_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
  std::mt19937_64 rng_;
  CaseSpec spec_;
  std::unordered_map<uint32_t, uint64_t> memory_;
  std::vector<uint64_t> table_[kStreams];
  std::vector<bool> tainted_;  // entries holding a beat answered with an error
  std::vector<long> complete_cycle_;  // first cycle each entry was seen whole
  std::deque<Burst> inflight_;
  std::deque<long> pending_errors_;  // deadline cycle of each rd_err_o strobe owed
  long issued_[kStreams] = {0, 0, 0};
  long next_entry_[kStreams] = {0, 0, 0};
  long received_[kStreams] = {0, 0, 0};
  long free_history_[kStreams][3] = {};
  long popped_ = 0;
  long start_cycle_ = -10;
  long primed_since_ = -1;
  long next_tick_ = -1;
  long last_tick_cycle_ = -1;
  long stall_begin_ = -1;
  long stall_end_ = -1;
  long abort_cycle_ = -1;
  long next_beat_ok_cycle_ = 0;
  long rise_min_free_ = kFifoDepth;
  long underrun_pop_ = -1;
  bool first_pop_done_ = false;
  bool hold_pops_ = false;
  bool error_seen_ = false;
  bool underrun_ = false;
  bool start_now_ = false;
  bool abort_ = false;
  bool after_reset_ = true;
  bool beat_now_ = false;
  bool beat_err_ = false;
  bool prev_req_valid_ = false;
  bool prev_req_accepted_ = false;
  uint32_t prev_addr_ = 0;
  int prev_len_ = 0;
  int prev_tag_ = 0;
};

// Table bases: one region per stream, 8-byte aligned, often a few words below a
// 4 KB boundary so that bursts must be cut there.
uint32_t pick_base(Harness& harness, int stream) {
  const uint32_t region = 0x10000000u * static_cast<uint32_t>(stream + 1);
  const uint32_t page = static_cast<uint32_t>(harness.uniform(0, 200));
  uint32_t offset;
  const long kind = harness.uniform(0, 3);
  if (kind <= 1) {
    offset = kPageBytes - kWordBytes * static_cast<uint32_t>(harness.uniform(1, kBurstLen + 3));
  } else if (kind == 2) {
    offset = kWordBytes * static_cast<uint32_t>(harness.uniform(0, kPageBytes / kWordBytes - 1));
  } else {
    offset = 0;
  }
  return region + page * kPageBytes + offset;
}

BusProfile random_bus(Harness& harness) {
  BusProfile bus;
  const long kind = harness.uniform(0, 4);
  bus.req_ready_prob = kind == 0 ? 1.0 : (kind == 1 ? 0.1 : 0.3 + 0.7 * harness.chance());
  bus.lat_min = static_cast<int>(harness.uniform(1, 10));
  bus.lat_max = bus.lat_min + static_cast<int>(harness.uniform(0, kind == 2 ? 300 : 60));
  bus.beat_gap_prob = harness.chance() < 0.5 ? 0.0 : 0.5 * harness.chance();
  bus.max_bursts = static_cast<int>(harness.uniform(1, kMasterMaxBursts));
  return bus;
}

CaseSpec random_case(Harness& harness, const std::string& name, int entries, int combo) {
  CaseSpec spec;
  spec.name = name;
  spec.n_entries = entries;
  spec.fb_en = combo & 1;
  spec.ff_en = (combo >> 1) & 1;
  for (int stream = 0; stream < kStreams; ++stream) spec.base[stream] = pick_base(harness, stream);
  spec.bus = random_bus(harness);
  return spec;
}

// One stall trial at one pop per microsecond: a stall of the given length from
// the given phase after a tick, well into steady state (one-beat bursts, FIFO
// and staging register full). Returns whether it was ridden out.
bool stall_trial(Harness& harness, long phase, long stall) {
  CaseSpec spec;
  spec.name = "stall " + std::to_string(stall) + " cycles at phase " + std::to_string(phase);
  spec.n_entries = 400;
  spec.fb_en = true;
  spec.ff_en = true;
  spec.base[0] = 0x10000000u + kPageBytes - 3 * kWordBytes;
  spec.base[1] = 0x20000000u + 0x200u;
  spec.base[2] = 0x30000000u + kPageBytes - 5 * kWordBytes;
  spec.pop_mode = PopMode::Ticked;
  spec.pop_period = kSampleDiv;
  spec.bus.req_ready_prob = 0.8;
  spec.bus.lat_min = 8;
  spec.bus.lat_max = 40;
  spec.stall_after_pops = 30;
  spec.stall_phase = phase;
  spec.stall_cycles = stall;
  spec.stop_after_pops = 30 + stall / kSampleDiv + 30;
  const CaseOutcome outcome = harness.run_case(spec);
  harness.run_case_reset();
  return outcome.completed && !outcome.underrun;
}

// Longest read stall ridden out at one phase, to 5 cycles.
long stall_ridden_cycles(Harness& harness, long phase) {
  long good = 0, bad = 24 * kSampleDiv;
  if (!stall_trial(harness, phase, good)) return 0;
  if (stall_trial(harness, phase, bad)) return bad;
  while (bad - good > 5) {
    const long mid = (good + bad) / 2;
    if (stall_trial(harness, phase, mid)) good = mid;
    else bad = mid;
  }
  return good;
}

void functional_cases(Harness& harness, kudu_unit::Checker& checker) {
  // Directed: every enable combination with small, exact and large tables.
  const int directed_sizes[] = {1, 2, 15, 16, 17, 18, kBurstLen + 1, 100};
  for (int combo = 0; combo < 4; ++combo) {
    for (int entries : directed_sizes) {
      CaseSpec spec = random_case(harness, "directed n=" + std::to_string(entries) + " combo " + std::to_string(combo),
                                  entries, combo);
      spec.bus = BusProfile{};
      spec.pop_mode = PopMode::Ticked;
      spec.pop_period = kSequencerPopPeriod;
      harness.run_case(spec);
    }
  }
  // Page ends: bases at a page start, one word and one burst before a page end.
  const uint32_t page_offsets[] = {0, kPageBytes - kWordBytes, kPageBytes - kWordBytes * kBurstLen,
                                   kPageBytes - kWordBytes * (kBurstLen + 1)};
  for (uint32_t offset : page_offsets) {
    CaseSpec spec = random_case(harness, "page end offset " + std::to_string(offset), 3 * kBurstLen + 5, 3);
    for (int stream = 0; stream < kStreams; ++stream)
      spec.base[stream] = 0x10000000u * static_cast<uint32_t>(stream + 1) + 7 * kPageBytes + offset;
    spec.bus = BusProfile{};
    spec.pop_mode = PopMode::Ticked;
    spec.pop_period = kSequencerPopPeriod;
    harness.run_case(spec);
  }
  // n_entries = 0: nothing is read, primed at once, no entry.
  for (int combo = 0; combo < 4; ++combo) {
    CaseSpec spec = random_case(harness, "n=0 combo " + std::to_string(combo), 0, combo);
    harness.run_case(spec);
  }
  // Full-size tables: one at the sequencer's pace, one as fast as entries arrive.
  {
    CaseSpec spec = random_case(harness, "n=4096 ticked every 128 cycles", 4096, 3);
    spec.pop_mode = PopMode::Ticked;
    spec.pop_period = kSequencerPopPeriod;
    harness.run_case(spec);
    for (int combo = 0; combo < 4; ++combo) {
      CaseSpec fast = random_case(harness, "n=4096 fast pops combo " + std::to_string(combo), 4096, combo);
      fast.pop_mode = PopMode::Fast;
      fast.wait_primed = combo != 2;
      harness.run_case(fast);
    }
  }
  // Underrun on the last entry (the last flattop sample): a read stall from the
  // tick whose freed slot asks for the last entry, longer than the 17 entries
  // landed last; every entry before the last is on time.
  for (int combo = 1; combo < 4; ++combo) {
    for (int entries : {18, 40, 100}) {
      CaseSpec spec = random_case(harness, "underrun on the last entry n=" + std::to_string(entries) + " combo " +
                                               std::to_string(combo),
                                  entries, combo);
      spec.bus = BusProfile{};
      spec.pop_mode = PopMode::Ticked;
      spec.pop_period = kSequencerPopPeriod;
      spec.stall_after_pops = entries - kPrimedEntries;
      spec.stall_phase = 0;
      spec.stall_cycles = (kPrimedEntries + 1) * kSequencerPopPeriod + 100;
      const CaseOutcome outcome = harness.run_case(spec);
      checker.expect(outcome.underrun && outcome.underrun_pop == entries - 1,
                     "underrun at the last entry's tick (entry %d), seen %d at entry %ld", entries - 1,
                     outcome.underrun, outcome.underrun_pop);
      harness.run_case_reset();
    }
  }
  // Random cases: sizes, bases, bus behaviour and pop pacing.
  for (int index = 0; index < 120; ++index) {
    const int entries = harness.chance() < 0.1 ? static_cast<int>(harness.uniform(1, 4096))
                                               : static_cast<int>(harness.uniform(1, 300));
    CaseSpec spec =
        random_case(harness, "random " + std::to_string(index), entries, static_cast<int>(harness.uniform(0, 3)));
    if (harness.chance() < 0.4) {
      spec.pop_mode = PopMode::Ticked;
      spec.pop_period = static_cast<int>(harness.chance() < 0.5 ? kSequencerPopPeriod : harness.uniform(2, 200));
    } else {
      spec.pop_mode = PopMode::Fast;
      spec.fast_pop_prob = harness.chance() < 0.5 ? 1.0 : 0.05 + 0.9 * harness.chance();
      spec.wait_primed = harness.chance() < 0.5;
    }
    const long event = harness.uniform(0, 9);
    if (event == 0) spec.abort_after_pops = harness.uniform(0, entries);
    if (event == 1) spec.reset_after_cycles = harness.uniform(0, 3000);
    if (event == 2) {
      spec.bus.err_prob = 0.02 + 0.1 * harness.chance();
      spec.abort_on_error = true;
    }
    if (event == 3 && entries > 40) spec.restart_when_full = true;
    harness.run_case(spec);
  }
  // Directed abort with bursts in flight, then a new pulse on other tables.
  for (int combo = 1; combo < 4; ++combo) {
    CaseSpec spec = random_case(harness, "abort with bursts in flight combo " + std::to_string(combo), 500, combo);
    spec.bus.lat_min = 50;
    spec.bus.lat_max = 120;
    spec.bus.req_ready_prob = 0.7;
    spec.pop_mode = PopMode::Fast;
    spec.abort_after_pops = 40;
    harness.run_case(spec);
    CaseSpec after = random_case(harness, "pulse after abort combo " + std::to_string(combo), 50, combo);
    harness.run_case(after);
  }
  // Error beats with the sequencer's reaction, then a clean pulse.
  for (int combo = 1; combo < 4; ++combo) {
    CaseSpec spec = random_case(harness, "RRESP errors combo " + std::to_string(combo), 300, combo);
    spec.bus.err_prob = 0.05;
    spec.abort_on_error = true;
    harness.run_case(spec);
    CaseSpec errors_only = random_case(harness, "RRESP errors kept running combo " + std::to_string(combo), 60, combo);
    errors_only.bus.err_prob = 0.2;
    harness.run_case(errors_only);
    harness.run_case(random_case(harness, "clean pulse after errors", 40, combo));
  }
  // Restart without abort: start_i flushes a full FIFO.
  for (int combo = 1; combo < 4; ++combo) {
    CaseSpec spec = random_case(harness, "flush by start_i combo " + std::to_string(combo), 200, combo);
    spec.pop_mode = PopMode::Fast;
    spec.fast_pop_prob = 0.05;
    spec.restart_when_full = true;
    harness.run_case(spec);
  }
  // Reset in the middle of a pulse, then a clean pulse.
  for (int index = 0; index < 6; ++index) {
    CaseSpec spec = random_case(harness, "reset mid pulse " + std::to_string(index), 300, 3);
    spec.reset_after_cycles = harness.uniform(1, 2000);
    harness.run_case(spec);
    harness.run_case(random_case(harness, "pulse after reset", 30, static_cast<int>(harness.uniform(0, 3))));
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h).
  kudu_cov::arm(ctx.get());
  // +stall16: the 16 us read stall at the worst of 25 phases against the tick
  // (a 16 us trial at each phase, and the longest ridden out there); otherwise
  // the functional cases and the longest stall at 7 phases, against the same target.
  const bool stall16 = kudu_unit::plusarg_flag(ctx.get(), "stall16");
  // The default build reports under the plain name; other BURST_LEN builds add a suffix.
  const std::string suffix = kBurstLen == 8 ? "" : "_bl" + std::to_string(kBurstLen);
  kudu_unit::Checker checker(std::string(stall16 ? "unit_prefetch_stall16" : "unit_prefetch") + suffix,
                             static_cast<long>(kudu_unit::plusarg_u64(ctx.get(), "max_prints", 25)));
  Harness harness(ctx.get(), checker);
  harness.power_up();

  if (!stall16) functional_cases(harness, checker);

  // Phases of the stall's start against the tick: the corners just after a tick
  // and just before the next, and an even spread between.
  std::vector<long> phases;
  if (stall16) {
    for (long phase : {0L, 1L, 2L, 3L, 5L, 498L, 499L}) phases.push_back(phase);
    for (long step = 1; step <= 18; ++step) phases.push_back(step * kSampleDiv / 19);
  } else {
    phases = {1, 20, 45, 125, 250, 375, 499};
  }
  long worst = -1, worst_phase = -1;
  int exact_trials = 0, exact_ok = 0;
  for (long phase : phases) {
    if (stall16) {
      ++exact_trials;
      const bool ok = stall_trial(harness, phase, kStallTarget);
      checker.expect(ok, "a 16 us read stall from phase %ld after the tick is ridden out", phase);
      if (ok) ++exact_ok;
    }
    const long ridden = stall_ridden_cycles(harness, phase);
    if (worst < 0 || ridden < worst) {
      worst = ridden;
      worst_phase = phase;
    }
  }
  checker.set_context("");
  const double ridden_us = static_cast<double>(worst) / kSampleDiv;
  std::printf("MEASURED prefetch_stall_ridden_us%s=%.2f (worst of %zu phases at phase %ld, target 16)\n",
              suffix.c_str(), ridden_us, phases.size(), worst_phase);
  if (stall16) std::printf("MEASURED prefetch_stall16_phases_ridden=%d/%d\n", exact_ok, exact_trials);
  std::printf("MEASURED prefetch_bursts=%ld full=%ld single=%ld cut_at_4k=%ld to_page_end=%ld pops=%ld "
              "staged_at_pop=%ld error_beats=%ld rd_err_strobes=%ld aborts=%ld restarts=%ld resets=%ld "
              "max_fifo_credit=%ld max_outstanding=%ld late_ticks=%ld\n",
              harness.bursts_, harness.full_bursts_, harness.single_bursts_, harness.page_cut_bursts_,
              harness.page_end_exact_, harness.pops_checked_, harness.staged_at_pop_, harness.error_beats_,
              harness.error_strobes_, harness.aborts_, harness.restarts_, harness.resets_, harness.max_credit_seen_,
              harness.max_outstanding_seen_, harness.late_ticks_);
  checker.expect(worst >= kStallTarget, "the longest stall ridden out at the worst phase, %ld cycles, is at least 16 us",
                 worst);
  if (stall16) {
    checker.expect(static_cast<int>(phases.size()) >= 16, "at least 16 phases swept");
  } else {
    checker.expect(harness.full_bursts_ > 0 && harness.page_cut_bursts_ > 0 && harness.single_bursts_ > 0 &&
                       harness.page_end_exact_ > 0 && harness.pops_checked_ > 10000 && harness.error_strobes_ > 0 &&
                       harness.resets_ > 5 && harness.aborts_ > 3 && harness.restarts_ > 0 &&
                       harness.max_credit_seen_ == kFifoDepth && harness.max_outstanding_seen_ == kPrimedEntries &&
                       harness.zero_stream_pops_ > 0 && harness.staged_at_pop_ > 1000,
                   "coverage of the cases: full, single, page-cut bursts, pops, errors, resets, aborts, restarts, "
                   "a full FIFO behind a full staging register");
  }
  return checker.finish("BURST_LEN=" + std::to_string(kBurstLen) + ", " + std::to_string(harness.cases_) + " cases, " +
                        std::to_string(harness.cycle_) + " cycles");
}
