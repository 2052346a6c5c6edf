// Scoreboard of the kudu-llrf harness: predicts each pulse's course from the bus events and the
// cycles of the harness's own stimulus (specification 8.1), records what the block did at every
// sample tick, runs the bit-true model over the same ticks, and checks every sample and record.
#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "axi_mem.h"
#include "host.h"
#include "kudu_model.h"

namespace kudu_tb {

// Status flag bits (specification section 5.4).
enum StatusFlag : uint32_t {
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
  kFlagEmuStateSat = 1u << 16,
  kFlagEmuOutSat = 1u << 17,
};
// Flags that follow from counts and the model's statistics rather than from the pulse's course.
constexpr uint32_t kDerivedFlags =
    kFlagTrigIgnored | kFlagSaturated | kFlagEmuStateSat | kFlagEmuOutSat;
// "done+rd_err" style names of a flag set, and back (0 and false on an unknown name).
std::string flag_names(uint32_t flags);
bool parse_flag_names(const std::string& text, uint32_t* flags);

// Phase encoding of phase_o (kudu_pkg::phase_e).
enum PhaseCode { kPhIdle = 0, kPhFetch = 1, kPhWaitStart = 2, kPhFill = 3, kPhFlattop = 4,
                 kPhDecay = 5, kPhDrain = 6, kPhStatus = 7, kPhDone = 8 };

struct StatusOut {
  StatusRec rec;
  bool written = false;
  bool wr_err = false;
};

// What a case intends for one pulse. The prediction decides what the block must do; these
// check that the case exercises what it claims to (a mismatch is a case error).
struct PulseExpect {
  std::vector<uint32_t> allowed{kFlagDone};  // flag sets without the derived bits; empty: any
  int abort_index = -1;                       // exact, when >= 0
  int written = -1;                           // 0 or 1 when >= 0
  bool no_reads = false;                      // no AXI read during the pulse
  int desc_reads = -1;                        // descriptor bursts, when >= 0
  std::vector<std::pair<uint64_t, uint64_t>> write_error_ranges;  // capture holes allowed there
  int sat = -1;                               // 1: drive saturation wanted, 0: none
  int emu_state_sat = -1, emu_out_sat = -1;   // 1: wanted, 0: must not happen
  bool check_cap_slack = false;               // the least capture slack must be cap_slack
  int64_t cap_slack = 0;
};

// The block's course for one pulse as the specification gives it from the bus events and the
// stimulus cycles; never from the block's outputs.
struct Prediction {
  bool decided = true;         // false: the case put an event where the outcome is open
  std::string why_undecided;
  bool addr_err = false;
  bool fetch_ended = false;    // a fetch result reached the shadow (not cut by an abort)
  kudu::Descriptor desc;       // the last read, decoded as the block must decode it
  kudu::FetchResult result;
  int reads = 0;               // descriptor bursts
  bool record = false;         // the status record is to be written
  bool loaded = false;         // the active-set load before sample 0 happens
  bool aborted = false;
  int abort_index = 0;
  std::string cause;           // the abort's cause
  uint64_t event_cycle = 0;    // its bus event or pin edge
  uint64_t seen_cycle = 0;     // the cycle the sequencer sees it (8.1)
  uint32_t flags = 0;          // without the derived bits
  uint32_t tag = 0;
  int adc_delay = 0;           // effective, 0 to 14
  int latency = 18;            // strobe to DAC of this pulse
  bool status_b = false;       // a B response reached the status slot
  uint32_t status_resp = 0;
  int64_t stall_slack = -1;    // least cycles between an entry landing and its tick (k >= 17)
  // Ignored triggers by the phase their synchronized edge is seen in (8.1): fetch to drain
  // count in the record; status and done reach status_o only, after the record is frozen.
  int ignored_record = 0;
  int ignored_frozen = 0;
  // Least cycles from the free that made room for a push to that push, over the pushes that
  // needed one; negative when that free came after the push that overflowed.
  bool cap_slack_known = false;
  int64_t cap_slack = -1;
  std::vector<std::string> block_errors;  // the bus shows the block breaking a rule
};

// Monitor port as seen in one cycle.
struct MonObs {
  kudu::Cplx u, v;
  int index = 0, phase = 0;
  bool first = false, last = false;
  bool operator==(const MonObs& other) const {
    return u == other.u && v == other.v && index == other.index && phase == other.phase &&
           first == other.first && last == other.last;
  }
  bool operator!=(const MonObs& other) const { return !(*this == other); }
};

// One tick as the block showed it.
struct TickObs {
  uint64_t strobe_cycle = 0;
  int64_t adc = 0;     // the IF value the ADC model presented for this tick
  int64_t emu_if = 0;  // emu_if_o in the strobe cycle: the IF sample this tick takes
  int delay = 0;       // active adc_delay at this tick, by the specification
  int updates = 0;
  uint64_t update_cycle = 0;
  kudu::Cplx dac, ext;
  int emu_valids = 0;
  uint64_t emu_valid_cycle = 0;
  kudu::Cplx emu_v;
  int mons = 0;
  uint64_t mon_cycle = 0;
  MonObs mon;
  int phase_mid = -1;
  bool complete = false;
};

struct Pulse {
  int id = 0;
  std::string name;
  uint64_t trig_cycle = 0;
  uint64_t ticks_before = 0;      // ticks seen before the trigger
  uint64_t first_tick_cycle = 0;  // strobe cycle of sample 0 by the spec
  uint32_t start_delay = 1;
  uint64_t desc_addr = 0;
  bool irq_en = true;
  uint32_t cfg_adc_delay = 0;
  uint32_t pulse_count = 0;       // expected pulse_count
  PulseExpect expect;
  int ignored = 0;                // ignored triggers in the record (fetch to drain)
  int ignored_frozen = 0;         // and in status or done: status_o only
  uint64_t ar_before = 0;         // AR count at the trigger
  uint64_t desc_reads_before = 0;

  bool started = false;           // busy_o rose
  bool ended = false;
  uint64_t end_cycle = 0;
  StatusOut status;
  Prediction pred;
  const DescVersion* version = nullptr;  // the host's version the predicted tag names
  kudu::Descriptor desc;
  bool ran = false;               // the model runs it (the active set loads)
  std::vector<kudu::TableEntry> tables;
  std::vector<uint64_t> ucap, vcap;  // memory snapshot at the end
  bool snap_taken = false;
  bool irq_rose = false;
  uint64_t irq_rise_cycle = 0;
  bool irq_checked_done = false;
  uint64_t status_b_cycle = 0;    // B response of the status write
  bool status_b_seen = false;
  uint64_t status_cycle = 0;      // first cycle phase_o showed status
  uint64_t done_cycle = 0;        // and done
  std::vector<std::pair<uint64_t, kudu::Cplx>> dac_trace;  // DAC pin changes from the trigger

  bool marker_passed = false;     // the model reached the trigger's tick
  bool armed = false;
  bool final_checked = false;
  bool cut_by_reset = false;
  std::vector<kudu::TickOut> samples;
  int mismatches = 0;
  int full_scale_samples = 0;     // DAC component at full scale
  int zero_cycles_after_abort = -1;  // abort event to drive zero, when measured
  bool failed = false;            // any check of this pulse failed
  bool case_error = false;        // the case does not do what it says
};

// Status write's B handshake h to the done cycle: status is left in cycle h + 3 (8.1).
constexpr uint64_t kStatusBToDone = 3;

// Follows one pulse from its trigger to its end: the descriptor reads, the table beats, the
// capture FIFO occupancy (pushes at each capture sample's DAC update, frees when the AXI
// master takes each v burst's last W beat, placed from the W channel's handshakes), the bus
// errors and the interlock level, and turns them into the specification's outcome (8.1, 8.2, 9).
class Predictor {
 public:
  static constexpr uint64_t kNoInterlock = ~uint64_t{0};

  Predictor(int sample_div, int max_samples, int data_w);

  // interlock_since: the first cycle of the interlock_i level that is high at the trigger,
  // kNoInterlock when it is low.
  void begin(Pulse* pulse, bool addr_err, uint64_t interlock_since = kNoInterlock);
  bool active() const { return pulse_ != nullptr; }
  Pulse* pulse() const { return pulse_; }
  void cancel() { pulse_ = nullptr; }
  void on_event(const AxiEvent& event);
  void on_interlock(uint64_t cycle);       // the first cycle interlock_i is high at an edge
  void on_interlock_fall(uint64_t cycle);  // the first cycle it is low again
  // The done cycle the specification fixes once the status write is answered (8.1); false
  // before that B.
  bool expected_done(uint64_t* cycle) const;
  // The first cycle trig_i is high at an edge, for a trigger the pulse must ignore.
  void on_trigger_pin(uint64_t cycle);
  // phase_o in this cycle: which phase an ignored trigger's edge falls in.
  void on_phase(uint64_t cycle, int phase);
  // At the first tick's strobe cycle: the load is decided by then (events up to the pre-tick).
  bool load_decided() const { return load_decided_; }
  void decide_load(uint64_t cycle);
  bool loads() const { return loads_; }
  int delay() const { return delay_; }
  // Once busy_o fell: the whole outcome.
  Prediction finish();

 private:
  struct Read {
    uint64_t words[16] = {};
    int beats = 0;
    bool err = false;
    uint64_t last_cycle = 0;
  };
  // One W beat of the pulse on the bus, in stream order.
  struct WriteBeat {
    uint64_t shown = 0;  // first cycle on the bus
    uint64_t hs = 0;     // handshake
    uint64_t addr = 0;
    uint32_t len = 0;
    bool last = false;
  };
  // A v burst's entries freed when the master takes its last beat, in [lo, hi].
  struct Free {
    uint64_t lo = 0, hi = 0;
    int entries = 0;
  };
  std::vector<Free> capture_frees(const kudu::Descriptor& desc,
                                  std::vector<std::string>* errors) const;
  // The first cycle from the fetch on that the sequencer sees the interlock level (8.1).
  uint64_t interlock_seen(uint64_t* first_high) const;
  void evaluate(Prediction& pred, bool up_to_load) const;
  void undecided(Prediction& pred, const std::string& why) const;
  int stream_of(uint64_t addr, uint32_t* entry) const;
  uint64_t landed(uint32_t entry) const;  // 0: not landed
  uint64_t tick(int64_t index) const;

  int div_, max_samples_, data_w_;
  Pulse* pulse_ = nullptr;
  bool addr_err_ = false;
  int delay_ = 0;
  std::vector<Read> reads_;
  bool have_desc_ = false;      // decoded from a completed read with equal tags
  kudu::Descriptor desc_;       // of the last completed read
  std::vector<uint64_t> land_[3];  // per table stream, per entry: beat handshake cycle
  bool rd_err_ = false;
  uint64_t rd_err_cycle_ = 0;   // first table beat with RRESP error
  bool wr_err_ = false;
  uint64_t wr_err_cycle_ = 0;   // first capture burst with BRESP error
  std::vector<WriteBeat> w_beats_;
  // interlock_i high from first to last cycle: [from, to), to kNoInterlock while high.
  std::vector<std::pair<uint64_t, uint64_t>> interlock_runs_;
  std::vector<uint64_t> trig_pins_;                 // ignored triggers' first high cycles
  std::vector<std::pair<uint64_t, int>> phases_;    // phase_o changes: (cycle, phase)
  uint64_t phases_until_ = 0;                        // last cycle phase_o was observed
  bool status_b_ = false;
  uint32_t status_resp_ = 0;
  uint64_t status_b_cycle_ = 0;
  uint64_t unexpected_reads_ = 0;
  bool load_decided_ = false;
  bool loads_ = false;
};

// The interlock forces the drive to zero in every phase (8.1): the pins are zero from the
// third cycle after the synchronized level is seen until the next pulse's active-set load, also
// after a pulse that ended on a fill or flattop sample, whose drive would otherwise hold to the
// next DAC update. The same holds from reset to the first load.
class DriveZeroWatch {
 public:
  void on_reset(uint64_t release_cycle);
  void on_interlock(uint64_t first_high);  // rising edge of interlock_i at the pin
  void on_load(uint64_t pre_tick);         // a predicted active-set load at this pre-tick
  // The rule's breach in this cycle (once per interlock), else empty.
  std::string check(uint64_t cycle, const kudu::Cplx& dac);
  uint64_t checked_cycles() const { return checked_cycles_; }

 private:
  bool armed_ = true;       // from the start of simulation, which begins in reset
  bool reported_ = false;
  uint64_t first_high_ = 0;
  uint64_t seen_ = 0;       // the sequencer sees the level
  uint64_t zero_from_ = 0;  // DAC zero from here
  bool from_reset_ = true;
  uint64_t checked_cycles_ = 0;
};

class Scoreboard {
 public:
  Scoreboard(const kudu::Config& cfg, Host& host, int sample_div);

  // Observations, in cycle order.
  void on_strobe(uint64_t cycle, int64_t adc, int64_t emu_if, int delay);
  void on_update(uint64_t cycle, const kudu::Cplx& dac, const kudu::Cplx& ext);
  void on_emu_valid(uint64_t cycle, const kudu::Cplx& emu_v);
  void on_mon(uint64_t cycle, const MonObs& mon);
  void on_mid(uint64_t cycle, int phase);
  Pulse& on_trigger(uint64_t cycle, uint64_t last_strobe, uint32_t start_delay, uint64_t desc_addr,
                    bool irq_en, uint32_t adc_delay, const PulseExpect& expect);
  void on_pulse_end(Pulse& pulse, uint64_t cycle, const StatusOut& status, uint64_t ar_total,
                    uint64_t desc_reads);
  void on_block_reset();

  void process();  // runs the model over every tick it may run now
  void finish();   // end of a case: everything must have been checked

  void error(uint64_t cycle, const std::string& what, Pulse* pulse = nullptr);
  void case_error(uint64_t cycle, const std::string& what, Pulse* pulse = nullptr);
  int errors() const { return errors_; }
  void set_verbose(bool verbose) { verbose_ = verbose; }
  uint64_t ticks_seen() const { return ticks_seen_; }
  uint64_t ticks_checked() const { return ticks_checked_; }
  uint64_t samples_checked() const { return samples_checked_; }
  uint64_t captures_checked() const { return captures_checked_; }
  uint64_t mon_checked() const { return mon_checked_; }
  uint64_t records_checked() const { return records_checked_; }
  int latency_min() const { return latency_min_; }
  int latency_max() const { return latency_max_; }
  // Strobe to DAC per active adc_delay: (min, max) over the ticks of that delay.
  const std::vector<std::pair<int, int>>& latency_by_delay() const { return latency_by_delay_; }
  std::deque<std::unique_ptr<Pulse>>& pulses() { return pulses_; }
  Pulse* last_pulse() { return pulses_.empty() ? nullptr : pulses_.back().get(); }
  bool all_checked() const;
  const kudu::Model& model() const { return model_; }

 private:
  void check_status(Pulse& pulse, uint64_t ar_total, uint64_t desc_reads);
  void final_check(Pulse& pulse);
  void check_capture(Pulse& pulse);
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
  uint64_t mon_checked_ = 0;
  uint64_t records_checked_ = 0;
  std::deque<std::unique_ptr<Pulse>> pulses_;
  Pulse* current_ = nullptr;        // pulse whose samples the model is running
  int pulse_ids_ = 0;
  uint32_t pulse_count_ = 0;        // accepted triggers since reset
  int latency_min_ = 1 << 30, latency_max_ = -1;
  std::vector<std::pair<int, int>> latency_by_delay_;  // index: delay 0..14
  int errors_ = 0;
  int messages_ = 0;
  bool verbose_ = false;
};

}  // namespace kudu_tb
