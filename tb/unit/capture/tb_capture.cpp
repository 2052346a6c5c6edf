// Unit test of kudu_capture from the specification (5.3, 5.4, 8.1, 9, 10): a C++ write-port
// responder plays the AXI master (random AW/W backpressure and B latency, errors) over a memory;
// checks placement, burst rules (at most min(BURST_LEN, 8) beats), the 17-entry store and its
// overflow (strobed the cycle after the push), repeated fills of the ring, errors, abort, the
// 32-byte status record as one 4-beat burst, idle_o and reset.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vkudu_capture.h"
#include "kudu_model.h"
#include "unit_bench.h"
#include "verilated.h"

#ifndef TB_BURST_LEN
#define TB_BURST_LEN 8
#endif

namespace {

constexpr int kDataW = 18;
constexpr int kBurstLen = TB_BURST_LEN;  // must match the build's -GBURST_LEN
// The capture store holds 17 samples: a write stall starting just after a push catches that
// sample before its AW goes out, and the 16 pushes of a 16 us stall still need room (9).
constexpr long kCapDepth = 17;
// Capture bursts stop at half the store, rounded down, so the next burst's samples collect
// while one is written.
constexpr int kCapBurst = std::min<int>(kBurstLen, static_cast<int>(kCapDepth / 2));
constexpr uint32_t kPageBytes = 4096;    // AXI bursts never cross 4 KB
constexpr uint32_t kWordBytes = 8;
constexpr int kStatusWords = 4;          // the 32-byte status record
constexpr uint32_t kStatusBytes = kStatusWords * kWordBytes;
constexpr int kMasterMaxBursts = 4;      // write bursts the AXI master keeps outstanding
constexpr int kStrobeWindow = 2;         // cycles a registered strobe may trail its cause
constexpr int kOverflowDelay = 1;        // overflow_o the cycle after the push (section 8.1: u + 1)
constexpr int kIdleFallSlack = 1;        // idle_o may trail new work by one cycle
constexpr int kIdleRiseSlack = 3;        // and the end of work by three
constexpr int kFirstBeatSlack = 4;       // cycles from a burst's turn on W to its first beat
constexpr int kMinPushPeriod = 4;        // keeps each overflow_o strobe attributable to one push
constexpr long kWatchdogCycles = 40000000;
constexpr int64_t kFullScale = int64_t{1} << (kDataW - 1);

enum class BurstKind { U, V, Status };
const char* kind_name(BurstKind kind) { return kind == BurstKind::U ? "u" : (kind == BurstKind::V ? "v" : "status"); }

struct BusProfile {
  double aw_ready_prob = 1.0;
  double w_ready_prob = 1.0;
  int b_lat_min = 1;
  int b_lat_max = 10;
  int max_bursts = kMasterMaxBursts;
  double err_prob = 0.0;    // BRESP error on a capture burst
  bool status_err = false;  // BRESP error on the status burst
};

struct CaseSpec {
  std::string name;
  int n_samples = 0;
  bool cap_en = true;
  uint32_t ucap_base = 0;
  uint32_t vcap_base = 0;
  int push_period = 500;
  BusProfile bus;
  long abort_after_pushes = -1;    // raise abort_i after this many pushes
  bool abort_on_overflow = false;  // as the sequencer: abort at the first overflow
  bool hold_abort_in_status = true;
  long reset_after_cycles = -1;  // rst_ni mid-case, cycles after start_i
  bool status = true;            // stat_req_i at the end
  bool status_early = false;     // stat_req_i right after the last push, work still pending
  uint32_t stat_addr = 0;
  // Long backpressure to provoke overflow: AW or W held from the start until
  // hold_pushes pushes were made.
  bool hold_aw = false;
  bool hold_w = false;
  long hold_pushes = 0;
  // Repeated fills of the ring: AW held while fill_sizes[i] samples are pushed, then released
  // until every sample is written and answered, once per size; pushes only while AW is held.
  std::vector<long> fill_sizes;
  // Overflow pushes wanted in the case (1 = the first push), checked when not empty.
  std::vector<long> expect_overflow_pushes;
  bool check_overflow_pushes = false;
};

struct WriteBurst {
  BurstKind kind;
  uint32_t addr;
  long first_sample;
  int beats;
  int sent;
};

struct Response {
  BurstKind kind;
  long due_cycle;
  bool err;
};

struct Sample {
  kudu::Cplx u, v;
};

uint32_t lane_bits(int64_t value) { return static_cast<uint32_t>(value) & ((1u << kDataW) - 1); }

class Harness {
 public:
  Harness(VerilatedContext* ctx, kudu_unit::Checker& checker)
      : dut_(new Vkudu_capture(ctx)), checker_(checker), watchdog_(checker, kWatchdogCycles), rng_(0xcab7c0de) {
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    drive_idle_inputs();
    dut_->eval();
  }
  ~Harness() { dut_->final(); }

  bool expect(bool ok, const char* what) { return checker_.expect(ok, "%s", what); }

  void power_up() {
    drive_idle_inputs();
    kudu_unit::reset_cycles(dut_.get(), 5, [&](int edge) {
      if (edge > 0) {
        count_cycle();
        check_quiet_in_reset();
      }
    });
    clear_pulse_state();
    quiet_after_reset();
  }

  void run_case(const CaseSpec& spec) {
    spec_ = spec;
    checker_.set_context("case '" + spec.name + "'");
    clear_pulse_state();
    ++cases_;
    const long case_limit = cycle_ + 300000 + static_cast<long>(spec.n_samples) * (spec.push_period + 40);

    start_now_ = true;
    abort_ = false;
    one_cycle();
    start_now_ = false;
    start_cycle_ = cycle_;
    hold_aw_ = spec.hold_aw;
    hold_w_ = spec.hold_w;
    long next_push = cycle_ + uniform(1, spec.push_period);
    bool pushing = true;

    auto case_watchdog = [&]() {
      if (cycle_ <= case_limit) return false;
      expect(false, "case watchdog: the case did not finish in time");
      std::printf("       pushes %ld accepted %ld next_u %ld next_v %ld W queue %zu B queue %zu idle_o %d\n", pushes_,
                  accepted_, next_u_, next_v_, w_queue_.size(), b_queue_.size(), dut_->idle_o);
      do_reset(3);
      return true;
    };

    // Pushes once per push_period cycles, as the sequencer's capture role does.
    while (pushing) {
      if (case_watchdog()) return;
      if (spec.reset_after_cycles >= 0 && cycle_ - start_cycle_ >= spec.reset_after_cycles) {
        do_reset(1 + static_cast<int>(uniform(0, 5)));
        return;
      }
      if (!abort_ && spec.abort_after_pushes >= 0 && pushes_ >= spec.abort_after_pushes) raise_abort();
      if (!abort_ && spec.abort_on_overflow && overflow_seen_) raise_abort();
      if (abort_) break;
      const bool filling = !spec.fill_sizes.empty();
      if (!filling && (hold_aw_ || hold_w_) && pushes_ >= spec.hold_pushes && pending_push_.empty()) {
        hold_aw_ = false;
        hold_w_ = false;
      }
      bool fills_over = false;
      if (filling) {
        if (hold_aw_ && pushes_ - fill_start_ >= spec.fill_sizes[fills_done_] && pending_push_.empty()) {
          // The fill is complete: the store holds min(size, 17) samples, none of them sent.
          const long want = std::min(spec.fill_sizes[fills_done_], kCapDepth);
          checker_.expect(occupancy_high() == want, "fill %ld of %ld samples holds %ld (%ld held)", fills_done_,
                          spec.fill_sizes[fills_done_], want, occupancy_high());
          if (want == kCapDepth) ++full_fills_;
          hold_aw_ = false;
          ++fills_done_;
        } else if (!hold_aw_ && fills_done_ < static_cast<long>(spec.fill_sizes.size()) && !busy() &&
                   pending_push_.empty()) {
          hold_aw_ = true;
          fill_start_ = pushes_;
        }
        fills_over = fills_done_ >= static_cast<long>(spec.fill_sizes.size());
      }
      const bool stop_pushing = pushes_ >= spec.n_samples || fills_over ||
                                (!filling && dropped_ > 0 && !(hold_aw_ || hold_w_)) || (filling && !hold_aw_);
      if (stop_pushing && pending_push_.empty() && (!filling || fills_over)) break;
      push_now_ = !stop_pushing && cycle_ >= next_push;
      if (push_now_) next_push = cycle_ + spec.push_period;
      one_cycle();
      push_now_ = false;
    }
    hold_aw_ = false;
    hold_w_ = false;
    if (spec.status && spec.status_early && !(abort_ && !spec.hold_abort_in_status)) request_status();

    // Drain: every accepted sample written (or discarded by abort), every B back.
    while (busy() || !idle_seen()) {
      if (case_watchdog()) return;
      if (spec.reset_after_cycles >= 0 && cycle_ - start_cycle_ >= spec.reset_after_cycles) {
        do_reset(2);
        return;
      }
      one_cycle();
    }
    if (abort_) ++aborts_completed_;
    if (abort_ && !spec.hold_abort_in_status) abort_ = false;  // released before the status write
    if (spec.status && !status_requested_) {
      for (int iter = 0; iter < 5; ++iter) one_cycle();
      request_status();
    }
    while (busy() || !stat_done_pending_.empty() || !idle_seen()) {
      if (case_watchdog()) return;
      if (spec.reset_after_cycles >= 0 && cycle_ - start_cycle_ >= spec.reset_after_cycles) {
        do_reset(2);
        return;
      }
      one_cycle();
    }
    for (int iter = 0; iter < 60; ++iter) one_cycle();
    if (spec.status) expect(status_done_, "the status write completed with stat_done_o");
    if (spec.status && status_done_) {
      // The whole record landed at stat_addr, word w at stat_addr + 8w.
      int words_ok = 0;
      for (int word = 0; word < kStatusWords; ++word) {
        auto found = memory_.find(spec.stat_addr + kWordBytes * static_cast<uint32_t>(word));
        if (found != memory_.end() && found->second == stat_rec_[word]) ++words_ok;
      }
      checker_.expect(words_ok == kStatusWords, "the 32-byte status record landed whole at 0x%08x (%d of 4 words)",
                      spec.stat_addr, words_ok);
    }
    // Placement: every accepted sample's u and v words are in memory (unless aborted).
    if (!aborted_ && spec.cap_en) {
      long missing = 0;
      for (long sample = 0; sample < accepted_; ++sample) {
        auto found_u = memory_.find(spec.ucap_base + kWordBytes * static_cast<uint32_t>(sample));
        auto found_v = memory_.find(spec.vcap_base + kWordBytes * static_cast<uint32_t>(sample));
        if (found_u == memory_.end() || found_u->second != kudu::pack_cplx(samples_[sample].u)) ++missing;
        if (found_v == memory_.end() || found_v->second != kudu::pack_cplx(samples_[sample].v)) ++missing;
      }
      checker_.expect(missing == 0, "every accepted sample's u and v landed (%ld of %ld words missing)", missing,
                      2 * accepted_);
      samples_written_ += accepted_;
    }
    if (!spec.cap_en) expect(capture_words_ == 0, "nothing is written without cap_en");
    if (spec.check_overflow_pushes) {
      std::string want, got;
      for (long push : spec.expect_overflow_pushes) want += " " + std::to_string(push);
      for (long push : overflow_pushes_) got += " " + std::to_string(push);
      checker_.expect(overflow_pushes_ == spec.expect_overflow_pushes, "overflow_o for pushes [%s ] (got [%s ])",
                      want.c_str(), got.c_str());
    }
    if (!spec.fill_sizes.empty()) {
      checker_.expect(fills_done_ == static_cast<long>(spec.fill_sizes.size()), "all %zu fills of the ring made (%ld)",
                      spec.fill_sizes.size(), fills_done_);
    }
  }

  long uniform(long lo, long hi) { return std::uniform_int_distribution<long>(lo, hi)(rng_); }
  double chance() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }

  long cycle_ = 0, cases_ = 0;
  long bursts_ = 0, full_bursts_ = 0, single_bursts_ = 0, page_cut_bursts_ = 0, samples_written_ = 0;
  long overflows_ = 0, wr_errors_ = 0, status_writes_ = 0, status_errors_ = 0, resets_ = 0;
  long aborts_ = 0, aborts_completed_ = 0, bursts_done_after_abort_ = 0, ambiguous_pushes_ = 0;
  long capture_words_ = 0, status_bursts_ = 0;
  long capped_bursts_ = 0, full_fills_ = 0;

 private:
  void count_cycle() {
    watchdog_.tick();
    ++cycle_;
  }

  void clear_pulse_state() {
    samples_.clear();
    memory_.clear();
    w_queue_.clear();
    b_queue_.clear();
    pending_push_.clear();
    wr_err_pending_.clear();
    stat_done_pending_.clear();
    pushes_ = accepted_ = dropped_ = 0;
    fills_done_ = fill_start_ = 0;
    overflow_pushes_.clear();
    next_u_ = next_v_ = 0;
    freed_ = 0;
    expect_v_ = false;
    pending_v_beats_ = 0;
    aborted_ = false;
    overflow_seen_ = false;
    status_requested_ = false;
    stat_pending_ = false;
    status_done_ = false;
    stat_req_now_ = false;
    capture_b_outstanding_ = 0;
    capture_words_ = 0;
    prev_aw_valid_ = prev_aw_accepted_ = false;
    prev_w_valid_ = prev_w_accepted_ = false;
    prev_w_nonlast_handshake_ = false;
    for (bool& value : busy_history_) value = false;
    for (bool& value : maybe_busy_history_) value = false;
    for (long& value : waiting_history_) value = 0;
    rise_min_waiting_ = 0;
    rise_available_ = 0;
    rise_status_ready_ = true;
    w_turn_since_ = -1;
  }

  void drive_idle_inputs() {
    dut_->start_i = 0;
    dut_->ucap_base_i = 0;
    dut_->vcap_base_i = 0;
    dut_->n_samples_i = 0;
    dut_->cap_en_i = 0;
    dut_->abort_i = 0;
    dut_->push_i = 0;
    dut_->u_re_i = 0;
    dut_->u_im_i = 0;
    dut_->v_re_i = 0;
    dut_->v_im_i = 0;
    dut_->wr_req_ready_i = 0;
    dut_->wr_data_ready_i = 0;
    dut_->wr_resp_valid_i = 0;
    dut_->wr_resp_err_i = 0;
    dut_->stat_req_i = 0;
    dut_->stat_addr_i = 0;
    for (int word = 0; word < 2 * kStatusWords; ++word) dut_->stat_rec_i[word] = 0;
  }

  void check_quiet_in_reset() {
    expect(!dut_->wr_req_valid_o, "no write request in reset");
    expect(!dut_->wr_data_valid_o, "no write data in reset");
    expect(!dut_->overflow_o && !dut_->wr_err_o && !dut_->stat_done_o, "no strobe in reset");
    expect(dut_->idle_o, "idle_o high in reset");
  }

  // Out of reset, before any start_i: idle and silent whatever the other inputs do.
  void quiet_after_reset() {
    for (int iter = 0; iter < 30; ++iter) {
      dut_->wr_req_ready_i = chance() < 0.5;
      dut_->eval();
      expect(!dut_->wr_req_valid_o, "no write request after reset");
      expect(dut_->idle_o, "idle_o high after reset");
      expect(!dut_->overflow_o && !dut_->wr_err_o && !dut_->stat_done_o, "no strobe after reset");
      count_cycle();
      kudu_unit::clock_cycle(dut_.get());
    }
    dut_->wr_req_ready_i = 0;
  }

  void do_reset(int hold_cycles) {
    drive_idle_inputs();
    kudu_unit::reset_cycles(dut_.get(), hold_cycles, [&](int edge) {
      if (edge > 0) count_cycle();
      check_quiet_in_reset();
    });
    clear_pulse_state();
    abort_ = false;
    push_now_ = false;
    ++resets_;
    quiet_after_reset();
  }

  void raise_abort() {
    abort_ = true;
    aborted_ = true;
    abort_cycle_ = cycle_;
    ++aborts_;
  }

  void request_status() {
    status_requested_ = true;
    stat_req_now_ = true;
    for (uint64_t& word : stat_rec_) word = rng_();
    one_cycle();
    stat_req_now_ = false;
  }

  // Nothing pending or outstanding, as the model sees it.
  bool busy() const {
    const bool data_waiting = spec_.cap_en && !aborted_ && accepted_ > next_v_;
    const bool push_in_flight = spec_.cap_en && !aborted_ && !pending_push_.empty();
    return data_waiting || !w_queue_.empty() || !b_queue_.empty() || stat_pending_ || push_in_flight;
  }
  bool idle_seen() const { return dut_->idle_o; }

  long occupancy_high() const { return accepted_ - freed_; }
  long occupancy_low() const {
    long in_progress = 0;
    if (!w_queue_.empty() && w_queue_.front().kind == BurstKind::V) in_progress = w_queue_.front().sent;
    return accepted_ - freed_ - in_progress;
  }

  void drive_cycle_inputs() {
    dut_->start_i = start_now_;
    if (start_now_) {
      dut_->ucap_base_i = spec_.ucap_base;
      dut_->vcap_base_i = spec_.vcap_base;
      dut_->n_samples_i = static_cast<uint16_t>(spec_.n_samples);
      dut_->cap_en_i = spec_.cap_en;
    } else {
      dut_->ucap_base_i = static_cast<uint32_t>(rng_());
      dut_->vcap_base_i = static_cast<uint32_t>(rng_());
      dut_->n_samples_i = static_cast<uint16_t>(rng_());
      dut_->cap_en_i = rng_() & 1;
    }
    dut_->abort_i = abort_;
    dut_->push_i = push_now_;
    if (push_now_) {
      Sample sample;
      auto component = [&]() {
        const long pick = uniform(0, 9);
        if (pick == 0) return -kFullScale;
        if (pick == 1) return kFullScale - 1;
        return static_cast<int64_t>(uniform(-kFullScale, kFullScale - 1));
      };
      sample.u = {component(), component()};
      sample.v = {component(), component()};
      push_sample_ = sample;
      dut_->u_re_i = lane_bits(sample.u.re);
      dut_->u_im_i = lane_bits(sample.u.im);
      dut_->v_re_i = lane_bits(sample.v.re);
      dut_->v_im_i = lane_bits(sample.v.im);
    } else {
      dut_->u_re_i = rng_() & ((1u << kDataW) - 1);
      dut_->u_im_i = rng_() & ((1u << kDataW) - 1);
      dut_->v_re_i = rng_() & ((1u << kDataW) - 1);
      dut_->v_im_i = rng_() & ((1u << kDataW) - 1);
    }
    // Status request: address and record held from the strobe to stat_done_o.
    dut_->stat_req_i = stat_req_now_;
    if (stat_req_now_ || stat_pending_) {
      dut_->stat_addr_i = spec_.stat_addr;
      for (int word = 0; word < kStatusWords; ++word) {
        dut_->stat_rec_i[2 * word] = static_cast<uint32_t>(stat_rec_[word]);
        dut_->stat_rec_i[2 * word + 1] = static_cast<uint32_t>(stat_rec_[word] >> 32);
      }
    } else {
      dut_->stat_addr_i = static_cast<uint32_t>(rng_());
      for (int word = 0; word < 2 * kStatusWords; ++word) dut_->stat_rec_i[word] = static_cast<uint32_t>(rng_());
    }
    // The master: AW ready at random, at most max_bursts outstanding; W taken only
    // for a burst whose AW was accepted; B in order after a random latency.
    const BusProfile& bus = spec_.bus;
    const long outstanding = static_cast<long>(w_queue_.size() + b_queue_.size());
    dut_->wr_req_ready_i = !hold_aw_ && outstanding < bus.max_bursts && chance() < bus.aw_ready_prob;
    dut_->wr_data_ready_i = !hold_w_ && !w_queue_.empty() && chance() < bus.w_ready_prob;
    b_now_ = !b_queue_.empty() && b_queue_.front().due_cycle <= cycle_;
    dut_->wr_resp_valid_i = b_now_;
    dut_->wr_resp_err_i = b_now_ ? b_queue_.front().err : (rng_() & 1);
    // The strobes a response owes are due from this very cycle on.
    if (b_now_) {
      const Response& response = b_queue_.front();
      if (response.kind == BurstKind::Status) stat_done_pending_.push_back({cycle_ + kStrobeWindow, response.err});
      if (response.kind != BurstKind::Status && response.err) wr_err_pending_.push_back(cycle_ + kStrobeWindow);
    }
  }

  void check_strobes() {
    // overflow_o: one per push that found the FIFO full, in the cycle after that push.
    if (dut_->overflow_o) {
      ++overflows_;
      overflow_seen_ = true;
      expect(!pending_push_.empty(), "overflow_o only for a push");
      if (!pending_push_.empty()) {
        const PendingPush& push = pending_push_.front();
        checker_.expect(push.verdict != Verdict::Accept,
                        "overflow_o for a push that found the FIFO not full (occupancy %ld to %ld)", push.occ_low,
                        push.occ_high);
        checker_.expect(cycle_ == push.cycle + kOverflowDelay,
                        "overflow_o %ld cycles after its push, expected %d (the sequencer sees it at u + 1)",
                        cycle_ - push.cycle, kOverflowDelay);
        if (push.stored) samples_.pop_back();
        overflow_pushes_.push_back(push.number);
        ++dropped_;
        pending_push_.pop_front();
        if (next_u_ > accepted_) expect(false, "a burst covered a dropped sample");
      }
    }
    while (!pending_push_.empty() && pending_push_.front().cycle + kOverflowDelay < cycle_) {
      const PendingPush& push = pending_push_.front();
      checker_.expect(push.verdict != Verdict::Drop,
                      "overflow_o in the cycle after a push that found the FIFO full (occupancy %ld)", push.occ_low);
      if (push.stored) ++accepted_;
      pending_push_.pop_front();
    }
    // wr_err_o: one per capture burst answered with an error.
    while (!wr_err_pending_.empty() && wr_err_pending_.front() < cycle_) {
      expect(false, "wr_err_o missing for a capture BRESP error");
      wr_err_pending_.pop_front();
    }
    if (dut_->wr_err_o) {
      ++wr_errors_;
      expect(!wr_err_pending_.empty(), "wr_err_o only for a capture BRESP error (never for the status write)");
      if (!wr_err_pending_.empty()) wr_err_pending_.pop_front();
    }
    // stat_done_o: once per status write, after its B, with stat_err_o from BRESP.
    while (!stat_done_pending_.empty() && stat_done_pending_.front().first < cycle_) {
      expect(false, "stat_done_o missing after the status write's response");
      stat_done_pending_.pop_front();
    }
    if (dut_->stat_done_o) {
      expect(!stat_done_pending_.empty(), "stat_done_o only after the status write's response");
      if (!stat_done_pending_.empty()) {
        expect(dut_->stat_err_o == stat_done_pending_.front().second, "stat_err_o equals the status BRESP error");
        stat_done_pending_.pop_front();
        status_done_ = true;
      }
    }
  }

  void check_idle() {
    // busy_history_[0] is the model's state now, [1] a cycle ago, and so on.
    // An abort just after a push may discard that sample or not yet: idle_o must
    // not rise while it may still be stored, and may rise once it is discarded.
    const bool maybe_busy =
        busy() || (spec_.cap_en && !pending_push_.empty()) || (aborted_ && cycle_ - abort_cycle_ <= 1);
    for (int index = 4; index > 0; --index) {
      busy_history_[index] = busy_history_[index - 1];
      maybe_busy_history_[index] = maybe_busy_history_[index - 1];
    }
    busy_history_[0] = busy();
    maybe_busy_history_[0] = maybe_busy;
    bool busy_recent = true;
    for (int index = 0; index <= kIdleFallSlack; ++index) busy_recent = busy_recent && busy_history_[index];
    bool idle_long = true;
    for (int index = 0; index <= kIdleRiseSlack; ++index) idle_long = idle_long && !maybe_busy_history_[index];
    if (dut_->idle_o)
      checker_.expect(!busy_recent,
                      "idle_o only with nothing pending (accepted %ld, v written to %ld, W queue %zu, B queue %zu, "
                      "status %d)",
                      accepted_, next_v_, w_queue_.size(), b_queue_.size(), stat_pending_);
    if (idle_long) expect(dut_->idle_o, "idle_o once nothing is pending or outstanding");
  }

  void check_requests() {
    const bool valid = dut_->wr_req_valid_o;
    const uint32_t addr = dut_->wr_req_addr_o;
    const int len = dut_->wr_req_len_o;
    if (prev_aw_valid_ && !prev_aw_accepted_ && !abort_) {
      expect(valid && addr == prev_addr_ && len == prev_len_, "a request not yet accepted holds valid, address, length");
    }
    const bool rise = valid && (!prev_aw_valid_ || prev_aw_accepted_ || addr != prev_addr_);
    if (rise) {
      rise_min_waiting_ = *std::min_element(waiting_history_, waiting_history_ + 3);
      rise_available_ = accepted_ + static_cast<long>(pending_push_.size());
      rise_status_ready_ = (aborted_ || next_v_ == accepted_) && pending_push_.empty() && capture_b_outstanding_ == 0 &&
                           w_queue_.empty();
    }
    const bool accepted = valid && dut_->wr_req_ready_i;
    if (accepted) accept_request(addr, len);
    prev_aw_valid_ = valid;
    prev_aw_accepted_ = accepted;
    prev_addr_ = addr;
    prev_len_ = len;
  }

  void accept_request(uint32_t addr, int len) {
    ++bursts_;
    const int beats = len + 1;
    checker_.expect((addr % kPageBytes) + kWordBytes * static_cast<uint32_t>(beats) <= kPageBytes,
                    "burst at 0x%08x of %d beats stays inside its 4 KB page", addr, beats);
    if (stat_pending_ && addr == spec_.stat_addr && !status_issued_) {
      // The status record: one INCR burst of its four words at the 32-byte
      // aligned status address, whatever BURST_LEN.
      status_issued_ = true;
      ++status_bursts_;
      checker_.expect(beats == kStatusWords, "the status record is one 4-beat burst (%d beats)", beats);
      checker_.expect(addr % kStatusBytes == 0, "the status burst starts 32-byte aligned (0x%08x)", addr);
      expect(rise_status_ready_, "the status write waits for an empty FIFO and every capture response");
      w_queue_.push_back({BurstKind::Status, addr, 0, beats, 0});
      return;
    }
    checker_.expect(beats >= 1 && beats <= kCapBurst, "capture burst of %d beats within min(BURST_LEN %d, 8) = %d",
                    beats, kBurstLen, kCapBurst);
    if (aborted_)
      checker_.expect(cycle_ <= abort_cycle_, "no capture burst starts after abort_i (abort from cycle %ld)",
                      abort_cycle_);
    expect(spec_.cap_en, "no capture burst without cap_en");
    BurstKind kind;
    long first_sample;
    if (!expect_v_) {
      kind = BurstKind::U;
      first_sample = next_u_;
      const uint32_t expected = spec_.ucap_base + kWordBytes * static_cast<uint32_t>(next_u_);
      checker_.expect(addr == expected, "u burst address 0x%08x is ucap_base + 8*%ld = 0x%08x", addr, next_u_,
                      expected);
      checker_.expect(next_u_ + beats <= rise_available_,
                      "u burst of %d beats holds only samples already pushed (%ld waiting)", beats,
                      rise_available_ - next_u_);
      const uint32_t v_addr = spec_.vcap_base + kWordBytes * static_cast<uint32_t>(next_u_);
      const long room_u = (kPageBytes - expected % kPageBytes) / kWordBytes;
      const long room_v = (kPageBytes - v_addr % kPageBytes) / kWordBytes;
      checker_.expect(beats <= room_v, "the v burst of the same %d samples at 0x%08x stays inside its 4 KB page", beats,
                      v_addr);
      const long lower = std::min<long>({kCapBurst, rise_min_waiting_, room_u, room_v});
      checker_.expect(beats >= lower,
                      "u burst of %d beats is min(BURST_LEN, 8, samples waiting %ld, u page room %ld, v page room "
                      "%ld) = %ld",
                      beats, rise_min_waiting_, room_u, room_v, lower);
      if (beats == kCapBurst) ++full_bursts_;
      if (beats == kCapBurst && kCapBurst < kBurstLen && rise_min_waiting_ > kCapBurst) ++capped_bursts_;
      if (beats == 1) ++single_bursts_;
      if ((beats == room_u || beats == room_v) && beats < kCapBurst && beats < rise_min_waiting_) ++page_cut_bursts_;
      next_u_ += beats;
      expect_v_ = true;
      pending_v_beats_ = beats;
    } else {
      kind = BurstKind::V;
      first_sample = next_v_;
      const uint32_t expected = spec_.vcap_base + kWordBytes * static_cast<uint32_t>(next_v_);
      checker_.expect(addr == expected, "v burst address 0x%08x is vcap_base + 8*%ld = 0x%08x (after its u burst)",
                      addr, next_v_, expected);
      expect(beats == pending_v_beats_, "the v burst carries the same samples as the u burst before it");
      next_v_ += beats;
      expect_v_ = false;
    }
    w_queue_.push_back({kind, addr, first_sample, beats, 0});
    ++capture_b_outstanding_;
  }

  void check_write_data() {
    const bool valid = dut_->wr_data_valid_o;
    const uint64_t data = dut_->wr_data_o;
    const bool last = dut_->wr_data_last_o;
    if (prev_w_valid_ && !prev_w_accepted_) {
      expect(valid && data == prev_data_ && last == prev_last_, "W data not yet taken holds valid, data and last");
    }
    if (prev_w_nonlast_handshake_) expect(valid, "no gap inside a W burst");
    // A burst whose turn on W has come presents its first beat promptly.
    if (!w_queue_.empty() && w_queue_.front().sent == 0) {
      if (w_turn_since_ < 0) w_turn_since_ = cycle_;
      if (cycle_ - w_turn_since_ >= kFirstBeatSlack) expect(valid, "first W beat of an accepted burst without delay");
    } else {
      w_turn_since_ = -1;
    }
    const bool handshake = valid && dut_->wr_data_ready_i;
    prev_w_nonlast_handshake_ = false;
    if (handshake) {
      expect(!w_queue_.empty(), "W data only for an accepted burst");
      if (!w_queue_.empty()) {
        WriteBurst& burst = w_queue_.front();
        const uint32_t addr = burst.addr + kWordBytes * static_cast<uint32_t>(burst.sent);
        uint64_t expected = 0;
        if (burst.kind == BurstKind::Status) {
          expected = burst.sent < kStatusWords ? stat_rec_[burst.sent] : 0;
        } else {
          const long sample = burst.first_sample + burst.sent;
          if (sample < static_cast<long>(samples_.size()))
            expected = kudu::pack_cplx(burst.kind == BurstKind::U ? samples_[sample].u : samples_[sample].v);
          ++capture_words_;
        }
        checker_.expect(data == expected, "%s beat %d at 0x%08x: data 0x%016llx equals 0x%016llx",
                        kind_name(burst.kind), burst.sent, addr, static_cast<unsigned long long>(data),
                        static_cast<unsigned long long>(expected));
        expect(last == (burst.sent == burst.beats - 1), "W last on the final beat of each burst only");
        expect(memory_.find(addr) == memory_.end(), "each address is written once");
        memory_[addr] = data;
        prev_w_nonlast_handshake_ = burst.sent != burst.beats - 1;
      }
    }
    w_handshake_ = handshake;
    prev_w_valid_ = valid;
    prev_w_accepted_ = handshake;
    prev_data_ = data;
    prev_last_ = last;
  }

  void note_push() {
    if (!push_now_) return;
    ++pushes_;
    // Verdict from the FIFO occupancy: entries are freed once the v burst of
    // their samples has gone out; the cycle of that last beat is either way.
    PendingPush push;
    push.number = pushes_;
    push.cycle = cycle_;
    push.stored = spec_.cap_en;
    push.occ_high = occupancy_high();
    push.occ_low = occupancy_low();
    const bool freeing_now = w_handshake_ && !w_queue_.empty() && w_queue_.front().kind == BurstKind::V;
    if (!spec_.cap_en) {
      push.verdict = Verdict::Accept;  // capture off: nothing is stored, nothing overflows
    } else if (push.occ_high < kCapDepth) {
      push.verdict = Verdict::Accept;
    } else if (push.occ_low >= kCapDepth && !freeing_now) {
      push.verdict = Verdict::Drop;
    } else {
      push.verdict = Verdict::Either;
      ++ambiguous_pushes_;
    }
    pending_push_.push_back(push);
    if (spec_.cap_en) samples_.push_back(push_sample_);
  }

  void commit_edge() {
    // W beat taken.
    if (w_handshake_ && !w_queue_.empty()) {
      WriteBurst& burst = w_queue_.front();
      ++burst.sent;
      if (burst.kind == BurstKind::V) {
        if (burst.sent == burst.beats) freed_ += burst.beats;
      }
      if (burst.sent == burst.beats) {
        const bool err = burst.kind == BurstKind::Status ? spec_.bus.status_err : chance() < spec_.bus.err_prob;
        b_queue_.push_back({burst.kind, cycle_ + uniform(spec_.bus.b_lat_min, spec_.bus.b_lat_max), err});
        if (aborted_) ++bursts_done_after_abort_;
        w_queue_.pop_front();
        w_turn_since_ = -1;  // the next burst's turn on W starts now
      }
    }
    // B taken (BREADY is always high).
    if (b_now_) {
      const Response response = b_queue_.front();
      b_queue_.pop_front();
      if (response.kind == BurstKind::Status) {
        stat_pending_ = false;
        ++status_writes_;
        if (response.err) ++status_errors_;
      } else {
        --capture_b_outstanding_;
      }
    }
    if (stat_req_now_) {
      stat_pending_ = true;
      status_issued_ = false;
    }
    for (int index = 2; index > 0; --index) waiting_history_[index] = waiting_history_[index - 1];
    waiting_history_[0] = accepted_ - next_u_;
  }

  void one_cycle() {
    drive_cycle_inputs();
    dut_->eval();
    // Error responses must strobe within the window from the B cycle itself.
    check_strobes();
    check_idle();
    check_requests();
    check_write_data();
    note_push();
    count_cycle();
    kudu_unit::clock_cycle(dut_.get());
    commit_edge();
  }

  enum class Verdict { Accept, Drop, Either };
  struct PendingPush {
    long number = 0;  // 1 = the case's first push
    long cycle = 0;
    bool stored = true;
    long occ_high = 0;
    long occ_low = 0;
    Verdict verdict = Verdict::Accept;
  };

  std::unique_ptr<Vkudu_capture> dut_;
  kudu_unit::Checker& checker_;
  kudu_unit::Watchdog watchdog_;
  std::mt19937_64 rng_;
  CaseSpec spec_;
  std::vector<Sample> samples_;  // pushed samples, dropped ones removed
  std::unordered_map<uint32_t, uint64_t> memory_;
  std::deque<WriteBurst> w_queue_;  // accepted AW, W beats still owed
  std::deque<Response> b_queue_;
  std::deque<PendingPush> pending_push_;
  std::deque<long> wr_err_pending_;
  std::deque<std::pair<long, bool>> stat_done_pending_;
  Sample push_sample_;
  uint64_t stat_rec_[kStatusWords] = {0, 0, 0, 0};
  long pushes_ = 0, accepted_ = 0, dropped_ = 0;
  long fills_done_ = 0, fill_start_ = 0;
  std::vector<long> overflow_pushes_;
  long next_u_ = 0, next_v_ = 0, freed_ = 0;
  long pending_v_beats_ = 0;
  long capture_b_outstanding_ = 0;
  long start_cycle_ = 0, abort_cycle_ = -1;
  long waiting_history_[3] = {0, 0, 0};
  long rise_min_waiting_ = 0, rise_available_ = 0;
  long w_turn_since_ = -1;
  bool busy_history_[5] = {false, false, false, false, false};
  bool maybe_busy_history_[5] = {false, false, false, false, false};
  bool rise_status_ready_ = true;
  bool expect_v_ = false;
  bool aborted_ = false, abort_ = false;
  bool overflow_seen_ = false;
  bool status_requested_ = false, stat_pending_ = false, status_done_ = false, status_issued_ = false;
  bool start_now_ = false, push_now_ = false, stat_req_now_ = false;
  bool hold_aw_ = false, hold_w_ = false;
  bool b_now_ = false, w_handshake_ = false;
  bool prev_aw_valid_ = false, prev_aw_accepted_ = false;
  bool prev_w_valid_ = false, prev_w_accepted_ = false, prev_w_nonlast_handshake_ = false;
  bool prev_last_ = false;
  uint32_t prev_addr_ = 0;
  int prev_len_ = 0;
  uint64_t prev_data_ = 0;
};

// Capture bases: u and v in their own regions, 8-byte aligned, often a few words
// below a 4 KB boundary (and u and v at different offsets, so each cuts bursts).
uint32_t pick_base(Harness& harness, uint32_t region) {
  const uint32_t page = static_cast<uint32_t>(harness.uniform(0, 200));
  const long kind = harness.uniform(0, 3);
  uint32_t offset = 0;
  if (kind <= 1) offset = kPageBytes - kWordBytes * static_cast<uint32_t>(harness.uniform(1, kBurstLen + 3));
  if (kind == 2) offset = kWordBytes * static_cast<uint32_t>(harness.uniform(0, kPageBytes / kWordBytes - 1));
  return region + page * kPageBytes + offset;
}

CaseSpec base_case(Harness& harness, const std::string& name, int samples) {
  CaseSpec spec;
  spec.name = name;
  spec.n_samples = samples;
  spec.ucap_base = pick_base(harness, 0x40000000u);
  spec.vcap_base = pick_base(harness, 0x50000000u);
  // 32-byte aligned, anywhere in a page, the last record of a page included.
  spec.stat_addr = 0x70000000u + static_cast<uint32_t>(harness.uniform(0, 255)) * kStatusBytes;
  return spec;
}

BusProfile random_bus(Harness& harness) {
  BusProfile bus;
  const long kind = harness.uniform(0, 4);
  bus.aw_ready_prob = kind == 0 ? 1.0 : 0.2 + 0.8 * harness.chance();
  bus.w_ready_prob = kind == 1 ? 1.0 : 0.2 + 0.8 * harness.chance();
  bus.b_lat_min = static_cast<int>(harness.uniform(0, 10));
  bus.b_lat_max = bus.b_lat_min + static_cast<int>(harness.uniform(0, kind == 2 ? 400 : 40));
  bus.max_bursts = static_cast<int>(harness.uniform(1, kMasterMaxBursts));
  bus.err_prob = harness.chance() < 0.15 ? 0.1 : 0.0;
  bus.status_err = harness.chance() < 0.2;
  return bus;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h).
  kudu_cov::arm(ctx.get());
  const std::string suffix = kBurstLen == 8 ? "" : "_bl" + std::to_string(kBurstLen);
  kudu_unit::Checker checker("unit_capture" + suffix, 25);
  Harness harness(ctx.get(), checker);
  harness.power_up();

  // Directed: one sample per microsecond, an ideal bus, then the status record.
  harness.run_case(base_case(harness, "directed 40 samples every 500 cycles", 40));
  // Directed: small counts, fast pushes, pages cut near the bases.
  for (int samples : {1, 2, 7, 8, 9, 16, 17, 33}) {
    CaseSpec spec = base_case(harness, "directed " + std::to_string(samples) + " samples", samples);
    spec.push_period = kMinPushPeriod;
    spec.bus.w_ready_prob = 0.5;
    harness.run_case(spec);
  }
  // The status record at the first and the last 32 bytes of a 4 KB page.
  for (uint32_t offset : {0u, kPageBytes - kStatusBytes}) {
    CaseSpec spec = base_case(harness, "status record at page offset " + std::to_string(offset), 5);
    spec.stat_addr = 0x70010000u + offset;
    spec.bus.w_ready_prob = 0.6;
    harness.run_case(spec);
  }
  // The 17-entry store: with AW held (then W held) 17 pushes are kept, the 18th overflows; with
  // 17 pushes and the hold released, nothing overflows and all 17 are written.
  for (int variant = 0; variant < 2; ++variant) {
    const char* held = variant == 0 ? "AW" : "W";
    for (long samples : {17L, 18L}) {
      CaseSpec spec = base_case(harness, std::to_string(samples) + " pushes with " + held + " held", samples);
      spec.push_period = 8;
      spec.hold_aw = variant == 0;
      spec.hold_w = variant == 1;
      spec.hold_pushes = samples;
      spec.check_overflow_pushes = true;
      if (samples == 18) spec.expect_overflow_pushes = {18};
      harness.run_case(spec);
    }
  }
  // Many fills of the ring, of 1 to 19 samples with a full one every third, so that the
  // pointers wrap at every position of the 17 entries; the data is checked word for word.
  {
    CaseSpec spec = base_case(harness, "repeated fills of the 17-entry ring", 4096);
    spec.push_period = kMinPushPeriod + 1;
    spec.bus.w_ready_prob = 0.7;
    spec.check_overflow_pushes = true;
    long pushed = 0;
    for (int fill = 0; fill < 90; ++fill) {
      const long size = fill % 3 == 0 ? kCapDepth : harness.uniform(1, kCapDepth + 2);
      spec.fill_sizes.push_back(size);
      for (long push = kCapDepth + 1; push <= size; ++push) spec.expect_overflow_pushes.push_back(pushed + push);
      pushed += size;
    }
    harness.run_case(spec);
  }
  // Overflow: AW held, then W held, while pushes continue past 17 entries.
  for (int variant = 0; variant < 2; ++variant) {
    CaseSpec spec = base_case(harness, variant == 0 ? "overflow with AW held" : "overflow with W held", 24);
    spec.push_period = 8;
    spec.hold_aw = variant == 0;
    spec.hold_w = variant == 1;
    spec.hold_pushes = 21;
    harness.run_case(spec);
    CaseSpec aborting = base_case(harness, "overflow then abort", 40);
    aborting.push_period = 6;
    aborting.hold_aw = variant == 0;
    aborting.hold_w = variant == 1;
    aborting.hold_pushes = 18;
    aborting.abort_on_overflow = true;
    aborting.hold_abort_in_status = variant == 0;
    harness.run_case(aborting);
  }
  // Abort with bursts started: they complete (W and B), the rest is discarded.
  for (int variant = 0; variant < 4; ++variant) {
    CaseSpec spec = base_case(harness, "abort mid pulse " + std::to_string(variant), 200);
    spec.push_period = kMinPushPeriod + variant;
    spec.bus.w_ready_prob = 0.3;
    spec.bus.b_lat_min = 20;
    spec.bus.b_lat_max = 200;
    spec.abort_after_pushes = 30 + 20 * variant;
    spec.hold_abort_in_status = variant % 2 == 0;
    harness.run_case(spec);
    harness.run_case(base_case(harness, "pulse after abort", 25));
  }
  // Capture BRESP errors, and a status write answered with an error.
  {
    CaseSpec spec = base_case(harness, "capture BRESP errors", 60);
    spec.push_period = 10;
    spec.bus.err_prob = 0.3;
    harness.run_case(spec);
    CaseSpec status_err = base_case(harness, "status BRESP error", 10);
    status_err.bus.status_err = true;
    harness.run_case(status_err);
  }
  // Capture off: pushes are ignored, nothing is written, the status still is.
  {
    CaseSpec spec = base_case(harness, "cap_en off", 40);
    spec.cap_en = false;
    spec.push_period = kMinPushPeriod;
    harness.run_case(spec);
  }
  // Status requested while capture work is still pending.
  for (int variant = 0; variant < 3; ++variant) {
    CaseSpec spec = base_case(harness, "status requested early " + std::to_string(variant), 30 + variant * 20);
    spec.push_period = kMinPushPeriod;
    spec.bus.w_ready_prob = 0.4;
    spec.bus.b_lat_min = 30;
    spec.bus.b_lat_max = 90;
    spec.status_early = true;
    harness.run_case(spec);
  }
  // Reset in operation.
  for (int variant = 0; variant < 6; ++variant) {
    CaseSpec spec = base_case(harness, "reset mid pulse " + std::to_string(variant), 100);
    spec.push_period = 5;
    spec.bus.w_ready_prob = 0.5;
    spec.reset_after_cycles = harness.uniform(1, 500);
    harness.run_case(spec);
    harness.run_case(base_case(harness, "pulse after reset", 12));
  }
  // A full-size capture buffer at the fastest push rate.
  {
    CaseSpec spec = base_case(harness, "4096 samples every 4 cycles", 4096);
    spec.push_period = kMinPushPeriod;
    spec.bus.w_ready_prob = 0.9;
    spec.abort_on_overflow = true;
    harness.run_case(spec);
  }
  // Random cases.
  for (int index = 0; index < 150; ++index) {
    const int samples = harness.chance() < 0.1 ? static_cast<int>(harness.uniform(1, 2000))
                                               : static_cast<int>(harness.uniform(1, 120));
    CaseSpec spec = base_case(harness, "random " + std::to_string(index), samples);
    spec.bus = random_bus(harness);
    const long pace = harness.uniform(0, 3);
    spec.push_period = pace == 0 ? 500 : (pace == 1 ? 128 : static_cast<int>(harness.uniform(kMinPushPeriod, 40)));
    if (samples > 400) spec.push_period = static_cast<int>(harness.uniform(kMinPushPeriod, 20));
    spec.cap_en = harness.chance() > 0.08;
    spec.abort_on_overflow = harness.chance() < 0.5;
    spec.status = harness.chance() < 0.85;
    spec.status_early = harness.chance() < 0.3;
    spec.hold_abort_in_status = harness.chance() < 0.5;
    const long event = harness.uniform(0, 9);
    if (event == 0) spec.abort_after_pushes = harness.uniform(0, samples);
    if (event == 1) spec.reset_after_cycles = harness.uniform(0, 3000);
    if (event == 2) {
      spec.hold_aw = harness.chance() < 0.5;
      spec.hold_w = !spec.hold_aw;
      spec.hold_pushes = harness.uniform(1, 30);
    }
    harness.run_case(spec);
  }
  checker.set_context("");

  std::printf("MEASURED capture%s_bursts=%ld full=%ld single=%ld cut_at_4k=%ld samples_written=%ld overflows=%ld "
              "ambiguous_pushes=%ld wr_err=%ld status_writes=%ld status_bursts=%ld status_errors=%ld aborts=%ld "
              "bursts_finished_after_abort=%ld resets=%ld\n",
              suffix.c_str(), harness.bursts_, harness.full_bursts_, harness.single_bursts_, harness.page_cut_bursts_,
              harness.samples_written_, harness.overflows_, harness.ambiguous_pushes_, harness.wr_errors_,
              harness.status_writes_, harness.status_bursts_, harness.status_errors_, harness.aborts_,
              harness.bursts_done_after_abort_, harness.resets_);
  std::printf("MEASURED capture%s_store_depth=%ld full_fills=%ld ring_wraps=%ld capped_bursts=%ld (bursts of "
              "min(BURST_LEN, 8) = %d beats)\n",
              suffix.c_str(), kCapDepth, harness.full_fills_, harness.samples_written_ / kCapDepth,
              harness.capped_bursts_, kCapBurst);
  checker.expect(harness.full_fills_ >= 30, "the ring was filled to 17 entries at least 30 times (%ld)",
                 harness.full_fills_);
  checker.expect(kCapBurst == kBurstLen || harness.capped_bursts_ > 0,
                 "with BURST_LEN above 8 some burst was cut to 8 beats with more samples waiting");
  checker.expect(harness.full_bursts_ > 0 && harness.single_bursts_ > 0 && harness.page_cut_bursts_ > 0 &&
                     harness.overflows_ >= 8 && harness.wr_errors_ > 0 && harness.status_writes_ > 50 &&
                     harness.status_errors_ > 0 && harness.resets_ > 5 && harness.aborts_completed_ > 4 &&
                     harness.bursts_done_after_abort_ > 0 && harness.samples_written_ > 5000,
                 "coverage of the cases: burst kinds, overflows, errors, status writes, resets, aborts");
  return checker.finish("BURST_LEN=" + std::to_string(kBurstLen) + ", " + std::to_string(harness.cases_) + " cases, " +
                        std::to_string(harness.cycle_) + " cycles");
}
