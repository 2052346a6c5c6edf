// Scoreboard of the kudu-llrf harness: records what the block did at every
// sample tick, runs the bit-true model over the same ticks once each pulse's
// status names its descriptor version, and checks every sample and record.
#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "host.h"
#include "kudu_model.h"

namespace kudu_tb {

// Status flag bits (specification section 5.4).
enum StatusFlag : uint16_t {
  kFlagDone = 1u << 0,
  kFlagSkipped = 1u << 1,
  kFlagAborted = 1u << 2,
  kFlagAddrErr = 1u << 3,
  kFlagDescBusErr = 1u << 4,
  kFlagTorn = 1u << 5,
  kFlagLenErr = 1u << 6,
  kFlagAlignErr = 1u << 7,
  kFlagLateStart = 1u << 8,
  kFlagUnderrun = 1u << 9,
  kFlagRdErr = 1u << 10,
  kFlagWrErr = 1u << 11,
  kFlagCapOverflow = 1u << 12,
  kFlagInterlock = 1u << 13,
  kFlagTrigIgnored = 1u << 14,
  kFlagSaturated = 1u << 15,
};
constexpr uint16_t kDerivedFlags = kFlagTrigIgnored | kFlagSaturated;

// Phase encoding of phase_o (kudu_pkg::phase_e).
enum PhaseCode { kPhIdle = 0, kPhFetch = 1, kPhWaitStart = 2, kPhFill = 3, kPhFlattop = 4,
                 kPhDecay = 5, kPhDrain = 6, kPhStatus = 7, kPhDone = 8 };

struct StatusOut {
  StatusRec rec;
  bool written = false;
  bool wr_err = false;
};

// What a case expects of one pulse.
struct PulseExpect {
  std::vector<uint16_t> allowed{kFlagDone};  // flag sets, without the derived bits
  int abort_index = -1;                       // exact, when >= 0
  int abort_lo = -1, abort_hi = -1;           // inclusive range, when abort_lo >= 0
  int written = -1;                           // -1 from the flags, 0 or 1 exact, 2 either
  bool status_wr_err = false;                 // the status write gets SLVERR
  bool no_reads = false;                      // no AXI read during the pulse
  int desc_reads = -1;                        // descriptor bursts, when >= 0
  bool status_base_bad = false;               // align_err from the status base itself
  std::vector<std::pair<uint64_t, uint64_t>> write_error_ranges;  // holes allowed there
};

// One tick as the block showed it.
struct TickObs {
  uint64_t strobe_cycle = 0;
  int64_t adc = 0;
  int64_t emu_if = 0;  // emu_if_o in the strobe cycle: the IF sample this tick takes
  int updates = 0;
  uint64_t update_cycle = 0;
  kudu::Cplx dac, ext;
  int emu_valids = 0;
  kudu::Cplx emu_v;
  int phase_mid = -1;
  bool complete = false;
};

struct Pulse {
  int id = 0;
  uint64_t trig_cycle = 0;
  uint64_t ticks_before = 0;      // ticks seen before the trigger
  uint64_t first_tick_cycle = 0;  // strobe cycle of sample 0 by the spec
  uint32_t start_delay = 1;
  uint64_t desc_addr = 0;
  bool irq_en = true;
  uint32_t pulse_count = 0;       // expected pulse_count
  PulseExpect expect;
  int ignored = 0;
  uint64_t ar_before = 0;         // AR count at the trigger
  uint64_t desc_reads_before = 0;

  bool started = false;           // busy_o rose
  bool ended = false;
  uint64_t end_cycle = 0;
  StatusOut status;
  const DescVersion* version = nullptr;
  kudu::Descriptor desc;
  bool ran = false;               // the model runs it (accepted and loaded)
  std::vector<kudu::TableEntry> tables;
  std::vector<uint64_t> ucap, vcap;  // memory snapshot at the end
  bool snap_taken = false;
  bool irq_rose = false;
  uint64_t irq_rise_cycle = 0;
  bool irq_checked_done = false;
  uint64_t status_b_cycle = 0;    // B response of the status write
  bool status_b_seen = false;

  bool marker_passed = false;     // the model reached the trigger's tick
  bool armed = false;
  bool final_checked = false;
  bool cut_by_reset = false;
  std::vector<kudu::TickOut> samples;
  int mismatches = 0;
  int full_scale_samples = 0;     // DAC component at full scale
  bool failed = false;            // any check of this pulse failed
};

class Scoreboard {
 public:
  Scoreboard(const kudu::Config& cfg, Host& host, int sample_div);

  // Observations, in cycle order.
  void on_strobe(uint64_t cycle, int64_t adc, int64_t emu_if);
  void on_update(uint64_t cycle, const kudu::Cplx& dac, const kudu::Cplx& ext);
  void on_emu_valid(uint64_t cycle, const kudu::Cplx& emu_v);
  void on_mid(uint64_t cycle, int phase);
  Pulse& on_trigger(uint64_t cycle, uint64_t last_strobe, uint32_t start_delay, uint64_t desc_addr,
                    bool irq_en, const PulseExpect& expect);
  void on_pulse_end(Pulse& pulse, uint64_t cycle, const StatusOut& status,
                    uint64_t status_b_cycle, bool status_b_seen, uint64_t ar_total,
                    uint64_t desc_reads);
  void on_block_reset();

  void process();  // runs the model over every tick it may run now
  void finish();   // end of a case: everything must have been checked

  void error(uint64_t cycle, const std::string& what, Pulse* pulse = nullptr);
  int errors() const { return errors_; }
  void set_verbose(bool verbose) { verbose_ = verbose; }
  uint64_t ticks_seen() const { return ticks_seen_; }
  uint64_t ticks_checked() const { return ticks_checked_; }
  uint64_t samples_checked() const { return samples_checked_; }
  uint64_t captures_checked() const { return captures_checked_; }
  int latency_min() const { return latency_min_; }
  int latency_max() const { return latency_max_; }
  std::deque<std::unique_ptr<Pulse>>& pulses() { return pulses_; }
  Pulse* last_pulse() { return pulses_.empty() ? nullptr : pulses_.back().get(); }
  bool all_checked() const;
  const kudu::Model& model() const { return model_; }

 private:
  void check_status(Pulse& pulse, uint64_t status_b_cycle, bool status_b_seen, uint64_t ar_total,
                    uint64_t desc_reads);
  void final_check(Pulse& pulse);
  void check_tick(const TickObs& obs, const TickObs& next, const kudu::TickOut& out);
  bool in_error_range(const Pulse& pulse, uint64_t addr) const;

  kudu::Config cfg_;
  Host& host_;
  int sample_div_;
  kudu::Model model_;
  std::deque<TickObs> ticks_;       // not yet run by the model; front is tick ticks_run_
  uint64_t ticks_seen_ = 0;
  uint64_t ticks_run_ = 0;
  uint64_t ticks_checked_ = 0;
  uint64_t samples_checked_ = 0;
  uint64_t captures_checked_ = 0;
  std::deque<std::unique_ptr<Pulse>> pulses_;
  Pulse* current_ = nullptr;        // pulse whose samples the model is running
  int pulse_ids_ = 0;
  uint32_t pulse_count_ = 0;        // accepted triggers since reset
  int latency_min_ = 1 << 30, latency_max_ = -1;
  int errors_ = 0;
  int messages_ = 0;
  bool verbose_ = false;
};

}  // namespace kudu_tb
