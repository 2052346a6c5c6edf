// Scoreboard and pulse predictor of the kudu-llrf harness (see scoreboard.h).
#include "scoreboard.h"

#include <algorithm>
#include <cstdio>
#include <limits>

namespace kudu_tb {

namespace {

constexpr int kMaxMessages = 60;
constexpr uint32_t kCountMax = 0xffff;    // 16-bit saturating status counters
constexpr int kCaptureMargin = 8;         // words after each buffer that must stay untouched
constexpr int kDescBeats = 16;            // the descriptor is one 16-beat burst
constexpr int kDescRefetches = 3;         // re-fetches after the first read (5.1)
constexpr int kFifoDepth = 16;            // prefetch FIFO entries (9)
constexpr int kPrimeEntries = kFifoDepth + 1;  // staging register and 16 FIFO entries (8.1)
// Capture store entries: one more than the prefetch FIFO, so that a write stall starting just
// after a push, which holds that sample before its AW can go out, still takes the 16 pushes
// of a 16 us stall (9).
constexpr int kCapDepth = 17;
constexpr int kEmuUpdateLimit = 64;       // DAC update to the emulator's result (6.4)
constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();
// Internal latencies the specification leaves to the design: an outcome that hangs on one of
// them is left undecided and the case has to move its event away.
constexpr uint64_t kFetchDoneMax = 6;     // last descriptor beat to the fetch's done strobe
constexpr uint64_t kAcceptMax = 8;        // last descriptor beat to acceptance
constexpr uint64_t kPrimeSlack = 4;       // table beat to the prefetch's primed flag
constexpr uint64_t kLandSlack = 4;        // table beat to the staging register
constexpr uint64_t kAcceptBeforePreTick = 2;  // acceptance at least two cycles before (8.1)

std::string cplx_str(const kudu::Cplx& value) {
  return "(" + std::to_string(value.re) + ", " + std::to_string(value.im) + ")";
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

int role_phase(kudu::Role role) {
  switch (role) {
    case kudu::Role::Fill: return kPhFill;
    case kudu::Role::Flattop: return kPhFlattop;
    case kudu::Role::Decay: return kPhDecay;
    default: return kPhIdle;
  }
}

bool run_phase(int phase) { return phase == kPhFill || phase == kPhFlattop || phase == kPhDecay; }

const char* const kFlagNameList[] = {
    "done",     "skipped",  "aborted",      "addr_err",  "desc_bus_err", "torn",
    "len_err",  "align_err", "late_start",  "underrun",  "rd_err",       "wr_err",
    "cap_overflow", "interlock", "trig_ignored", "saturated", "emu_state_sat", "emu_out_sat"};
constexpr int kFlagNames = sizeof kFlagNameList / sizeof kFlagNameList[0];

MonObs mon_of(const kudu::TickOut& out) {
  MonObs mon;
  mon.u = out.mon_u;
  mon.v = out.mon_v;
  mon.index = out.mon_index;
  mon.phase = out.mon_phase;
  mon.first = out.mon_first;
  mon.last = out.mon_last;
  return mon;
}

std::string mon_str(const MonObs& mon) {
  return "u " + cplx_str(mon.u) + " v " + cplx_str(mon.v) + " index " +
         std::to_string(mon.index) + " phase " + std::to_string(mon.phase) + " first " +
         std::to_string(mon.first) + " last " + std::to_string(mon.last);
}

}  // namespace

std::string flag_names(uint32_t flags) {
  std::string text;
  for (int bit = 0; bit < 32; ++bit) {
    if ((flags & (1u << bit)) == 0) continue;
    if (!text.empty()) text += "+";
    text += bit < kFlagNames ? kFlagNameList[bit] : ("bit" + std::to_string(bit));
  }
  return text.empty() ? "none" : text;
}

bool parse_flag_names(const std::string& text, uint32_t* flags) {
  *flags = 0;
  size_t start = 0;
  while (start <= text.size()) {
    const size_t end = std::min(text.find('+', start), text.size());
    const std::string name = text.substr(start, end - start);
    bool found = false;
    for (int bit = 0; bit < kFlagNames; ++bit) {
      if (name == kFlagNameList[bit]) {
        *flags |= 1u << bit;
        found = true;
      }
    }
    if (!found) return false;
    start = end + 1;
  }
  return true;
}

// ---------------------------------------------------------------------------
// Predictor
// ---------------------------------------------------------------------------
Predictor::Predictor(int sample_div, int max_samples, int data_w)
    : div_(sample_div), max_samples_(max_samples), data_w_(data_w) {}

void Predictor::begin(Pulse* pulse, bool addr_err, uint64_t interlock_since) {
  pulse_ = pulse;
  addr_err_ = addr_err;
  delay_ = static_cast<int>(std::min<uint32_t>(pulse->cfg_adc_delay, 14));
  reads_.clear();
  have_desc_ = false;
  desc_ = kudu::Descriptor{};
  for (auto& stream : land_) stream.clear();
  rd_err_ = wr_err_ = false;
  rd_err_cycle_ = wr_err_cycle_ = 0;
  w_beats_.clear();
  interlock_runs_.clear();
  if (interlock_since != kNoInterlock) interlock_runs_.push_back({interlock_since, kNoInterlock});
  status_b_ = false;
  status_resp_ = 0;
  status_b_cycle_ = 0;
  unexpected_reads_ = 0;
  load_decided_ = false;
  loads_ = false;
  trig_pins_.clear();
  phases_.clear();
  phases_until_ = 0;
}

uint64_t Predictor::tick(int64_t index) const {
  return pulse_->first_tick_cycle + static_cast<uint64_t>(index * div_);
}

int Predictor::stream_of(uint64_t addr, uint32_t* entry) const {
  const uint64_t bytes = 8ull * desc_.n_tab();
  const uint64_t bases[3] = {desc_.sp_base, desc_.gain_base, desc_.ff_base};
  const bool used[3] = {desc_.fb_en, desc_.fb_en, desc_.ff_en};
  for (int stream = 0; stream < 3; ++stream) {
    if (used[stream] && addr >= bases[stream] && addr < bases[stream] + bytes &&
        (addr - bases[stream]) % 8 == 0) {
      *entry = static_cast<uint32_t>((addr - bases[stream]) / 8);
      return stream;
    }
  }
  return -1;
}

uint64_t Predictor::landed(uint32_t entry) const {
  const bool used[3] = {desc_.fb_en, desc_.fb_en, desc_.ff_en};
  uint64_t last = 0;
  for (int stream = 0; stream < 3; ++stream) {
    if (!used[stream]) continue;
    if (entry >= land_[stream].size() || land_[stream][entry] == 0) return 0;
    last = std::max(last, land_[stream][entry]);
  }
  return last;
}

void Predictor::on_event(const AxiEvent& event) {
  if (pulse_ == nullptr) return;
  const uint64_t desc_addr = pulse_->desc_addr;
  switch (event.kind) {
    case AxiEvent::ArAccept:
      if (event.addr == desc_addr && event.len == kDescBeats - 1) reads_.push_back(Read{});
      break;
    case AxiEvent::RBeat: {
      if (event.addr >= desc_addr && event.addr < desc_addr + 8 * kDescBeats && !reads_.empty() &&
          reads_.back().beats < kDescBeats) {
        Read& read = reads_.back();
        const int word = static_cast<int>((event.addr - desc_addr) / 8);
        if (word == read.beats) {
          read.words[word] = event.data;
          read.err = read.err || event.resp != AxiMem::kRespOkay;
          ++read.beats;
          read.last_cycle = event.cycle;
          if (read.beats == kDescBeats) {
            desc_ = kudu::decode_descriptor(read.words, kudu::Config{data_w_, 32});
            have_desc_ = true;
          }
        }
        break;
      }
      uint32_t entry = 0;
      const int stream = have_desc_ ? stream_of(event.addr, &entry) : -1;
      if (stream < 0) {
        ++unexpected_reads_;
        break;
      }
      if (land_[stream].size() <= entry) land_[stream].resize(entry + 1, 0);
      land_[stream][entry] = event.cycle;
      if (event.resp != AxiMem::kRespOkay && !rd_err_) {
        rd_err_ = true;
        rd_err_cycle_ = event.cycle;
      }
      break;
    }
    case AxiEvent::WBeat: {
      WriteBeat beat;
      beat.shown = event.shown;
      beat.hs = event.cycle;
      beat.addr = event.addr;
      beat.len = event.len;
      beat.last = event.last;
      w_beats_.push_back(beat);
      break;
    }
    case AxiEvent::BResp: {
      if (!have_desc_) break;
      if (event.addr == desc_.status_base) {
        status_b_ = true;
        status_resp_ = event.resp;
        status_b_cycle_ = event.cycle;
        break;
      }
      const uint64_t words = desc_.n_all();
      const bool capture = (event.addr >= desc_.ucap_base &&
                            event.addr < desc_.ucap_base + 8 * words) ||
                           (event.addr >= desc_.vcap_base && event.addr < desc_.vcap_base + 8 * words);
      if (capture && event.resp != AxiMem::kRespOkay && !wr_err_) {
        wr_err_ = true;
        wr_err_cycle_ = event.cycle;
      }
      break;
    }
    case AxiEvent::AwAccept:
      break;
  }
}

void Predictor::on_interlock(uint64_t cycle) {
  if (pulse_ == nullptr) return;
  interlock_runs_.push_back({cycle, kNoInterlock});
}

void Predictor::on_interlock_fall(uint64_t cycle) {
  if (pulse_ == nullptr || interlock_runs_.empty()) return;
  if (interlock_runs_.back().second == kNoInterlock) interlock_runs_.back().second = cycle;
}

bool Predictor::expected_done(uint64_t* cycle) const {
  if (pulse_ == nullptr || !status_b_) return false;
  *cycle = status_b_cycle_ + kStatusBToDone;
  return true;
}

uint64_t Predictor::interlock_seen(uint64_t* first_high) const {
  // interlock_i is a level (specification 3): the sequencer sees it through the two-flop
  // synchronizer, from p + 2 to q + 1 for a pin high from cycle p to q - 1 (8.1), and it
  // aborts a pulse in fetch ... decay. Fetch begins the cycle after the trigger's edge is seen,
  // so a level still high then aborts the pulse at once, however long before it rose.
  const uint64_t fetch_first =
      static_cast<uint64_t>(kudu::trigger_seen_cycle(static_cast<int64_t>(pulse_->trig_cycle))) + 1;
  uint64_t best = kNever;
  for (const auto& run : interlock_runs_) {
    const uint64_t rise_seen = static_cast<uint64_t>(
        kudu::abort_seen_cycle(kudu::AbortCause::Interlock, static_cast<int64_t>(run.first)));
    const uint64_t seen = std::max(rise_seen, fetch_first);
    if (run.second != kNoInterlock) {
      const uint64_t fall_seen = static_cast<uint64_t>(
          kudu::abort_seen_cycle(kudu::AbortCause::Interlock, static_cast<int64_t>(run.second)));
      if (seen >= fall_seen) continue;  // low again before the fetch
    }
    if (seen < best) {
      best = seen;
      *first_high = run.first;
    }
  }
  return best;
}

std::vector<Predictor::Free> Predictor::capture_frees(const kudu::Descriptor& desc,
                                                      std::vector<std::string>* errors) const {
  // The capture FIFO frees a v burst's entries when the AXI master takes the burst's last W
  // beat from the capture writer into its two-entry W stage, up to two beats before that beat's
  // handshake on the bus (specification 9). From the W channel alone, the take t_j of beat j
  // (in stream order, with a_j its first cycle on the bus and h_j its handshake) is bounded:
  // - it precedes the beat on the bus: t_j <= a_j - 1;
  // - the stage holds two beats, so beat j - 2 has left: t_j >= h_(j-2) + 1;
  // - the stage passes a beat to the bus register as soon as that is free, so a beat shown
  //   after a bus cycle with no beat waiting (a_j >= h_(j-1) + 2, or the first beat of the
  //   pulse) was taken in the cycle before it showed: t_j = a_j - 1;
  // - within a burst the writer's beats follow without gaps in data availability (9): each is
  //   taken as soon as the stage has room, t_j = max(t_(j-1) + 1, h_(j-2) + 1).
  // Where the bus leaves the take open the free is an interval [lo, hi].
  std::vector<Free> frees;
  const uint64_t v_lo = desc.vcap_base, v_hi = v_lo + 8ull * desc.n_all();
  uint64_t lo_prev = 0, hi_prev = 0;
  for (size_t index = 0; index < w_beats_.size(); ++index) {
    const WriteBeat& beat = w_beats_[index];
    const bool have_prev = index >= 1;
    const bool have_prev2 = index >= 2;
    const uint64_t room = have_prev2 ? w_beats_[index - 2].hs + 1 : 0;
    uint64_t lo = 0, hi = beat.shown >= 1 ? beat.shown - 1 : 0;
    if (!have_prev || beat.shown >= w_beats_[index - 1].hs + 2) {
      lo = hi;
    } else {
      lo = std::max(room, lo_prev + 1);
      const bool same_burst = !w_beats_[index - 1].last;
      if (same_burst) hi = std::min(hi, std::max(hi_prev + 1, room));
    }
    if (lo > hi && errors != nullptr) {
      errors->push_back("W beat at " + hex(beat.addr) + " shown at cycle " +
                        std::to_string(beat.shown) + " before a two-entry W stage could take it " +
                        "(after cycle " + std::to_string(lo) + ", spec 9)");
      lo = hi;
    }
    if (beat.last && beat.addr >= v_lo && beat.addr < v_hi) {
      frees.push_back({lo, hi, static_cast<int>(beat.len) + 1});
    }
    lo_prev = lo;
    hi_prev = hi;
  }
  return frees;
}

void Predictor::on_trigger_pin(uint64_t cycle) {
  if (pulse_ != nullptr) trig_pins_.push_back(cycle);
}

void Predictor::on_phase(uint64_t cycle, int phase) {
  if (pulse_ == nullptr) return;
  phases_until_ = cycle;
  if (phases_.empty() || phases_.back().second != phase) phases_.push_back({cycle, phase});
}

void Predictor::undecided(Prediction& pred, const std::string& why) const {
  if (pred.decided) pred.why_undecided = why;
  pred.decided = false;
}

void Predictor::decide_load(uint64_t cycle) {
  if (pulse_ == nullptr || load_decided_ || cycle < pulse_->first_tick_cycle) return;
  Prediction pred;
  evaluate(pred, true);
  load_decided_ = true;
  loads_ = pred.loaded;
}

Prediction Predictor::finish() {
  Prediction pred;
  evaluate(pred, false);
  if (load_decided_ && loads_ != pred.loaded) {
    pred.block_errors.push_back("harness: the load decision changed after the first tick");
  }
  if (unexpected_reads_ > 0) {
    pred.block_errors.push_back(std::to_string(unexpected_reads_) +
                                " R beats outside the descriptor and the pulse's used tables");
  }
  // Each ignored trigger counts by the phase its synchronized edge is seen in (8.1): fetch to
  // drain in the record and status_o; status and done (the record is frozen at the drain's end)
  // in status_o only. Which cycle status begins depends on the drain's internal latencies, so the
  // phase is the one phase_o shows in the edge's cycle.
  for (const uint64_t pin : trig_pins_) {
    const uint64_t seen = static_cast<uint64_t>(kudu::trigger_seen_cycle(static_cast<int64_t>(pin)));
    int phase = -1;
    for (const auto& change : phases_) {
      if (change.first > seen) break;
      phase = change.second;
    }
    if (seen > phases_until_) phase = -1;  // after the pulse ended
    if (phase == kPhStatus || phase == kPhDone) {
      ++pred.ignored_frozen;
    } else if (phase >= kPhFetch && phase <= kPhDrain) {
      ++pred.ignored_record;
    } else {
      undecided(pred, "a trigger meant to be ignored is seen at cycle " + std::to_string(seen) +
                          ", outside the pulse (phase " + std::to_string(phase) + ")");
    }
  }
  return pred;
}

void Predictor::evaluate(Prediction& pred, bool up_to_load) const {
  pred = Prediction{};
  pred.adc_delay = delay_;
  pred.latency = kudu::ctrl_latency(delay_);
  pred.status_b = status_b_;
  pred.status_resp = status_resp_;
  if (addr_err_) {
    pred.addr_err = true;
    pred.flags = kFlagSkipped | kFlagAddrErr;
    if (!reads_.empty()) pred.block_errors.push_back("descriptor read after an address error");
    return;
  }
  const uint64_t first_tick = pulse_->first_tick_cycle;
  const uint64_t pre_tick = first_tick - 1;
  uint64_t interlock_first_high = 0;
  const uint64_t interlock_seen = this->interlock_seen(&interlock_first_high);

  // The fetch: up to four reads; an abort seen while a read is in flight lets it finish and
  // the fetch then ends with an empty result (8.1).
  bool ended = false;
  int ended_read = -1;
  for (size_t index = 0; index < reads_.size(); ++index) {
    const Read& read = reads_[index];
    pred.reads = static_cast<int>(index + 1);
    if (read.beats < kDescBeats) break;
    const uint64_t last = read.last_cycle;
    if (interlock_seen <= last || pre_tick <= last) break;
    if (interlock_seen < last + kFetchDoneMax) {
      undecided(pred, "interlock seen within " + std::to_string(kFetchDoneMax) +
                          " cycles of the descriptor's last beat");
    }
    const bool equal = static_cast<uint32_t>(read.words[0]) == static_cast<uint32_t>(read.words[15]);
    if (read.err || equal || index == kDescRefetches) {
      ended = true;
      ended_read = static_cast<int>(index);
      break;
    }
    if (index + 1 == reads_.size()) {
      // Tags unequal: a re-fetch is due, unless the pulse was cut first.
      if (interlock_seen > last + kFetchDoneMax && pre_tick > last + kFetchDoneMax) {
        pred.block_errors.push_back("tags unequal but no re-fetch (5.1)");
      }
    }
  }
  if (reads_.size() > static_cast<size_t>(kDescRefetches + 1)) {
    pred.block_errors.push_back("more than " + std::to_string(kDescRefetches + 1) +
                                " descriptor reads");
  }
  if (reads_.empty()) {
    if (interlock_seen == kNever && pre_tick > pulse_->trig_cycle + 64) {
      pred.block_errors.push_back("no descriptor read after the trigger");
    }
  }
  if (!ended) {
    // Cut by an abort before any fetch result: late start or interlock, abort index 0.
    pred.aborted = true;
    pred.abort_index = 0;
    if (interlock_seen < pre_tick) {
      pred.cause = "interlock";
      pred.flags = kFlagAborted | kFlagInterlock;
      pred.event_cycle = interlock_first_high;
      pred.seen_cycle = interlock_seen;
    } else {
      if (interlock_seen == pre_tick) undecided(pred, "interlock seen at the pre-tick");
      pred.cause = "late_start";
      pred.flags = kFlagAborted | kFlagLateStart;
      pred.event_cycle = pre_tick;
      pred.seen_cycle = pre_tick;
    }
    return;
  }
  const Read& final_read = reads_[ended_read];
  const uint64_t fetch_end = final_read.last_cycle;
  pred.fetch_ended = true;
  pred.desc = kudu::decode_descriptor(final_read.words, kudu::Config{data_w_, 32});
  pred.tag = static_cast<uint32_t>(final_read.words[0]);
  const bool equal =
      static_cast<uint32_t>(final_read.words[0]) == static_cast<uint32_t>(final_read.words[15]);
  pred.result = kudu::validate_descriptor(pred.desc, max_samples_, 32);
  pred.result.bus_err = final_read.err;
  pred.result.torn = !final_read.err && !equal;
  if (!pred.result.ok()) {
    pred.flags = kFlagSkipped;
    if (pred.result.bus_err) {
      pred.flags |= kFlagDescBusErr;
    } else if (pred.result.torn) {
      pred.flags |= kFlagTorn;
    } else {
      if (pred.result.len_err) pred.flags |= kFlagLenErr;
      if (pred.result.align_err) pred.flags |= kFlagAlignErr;
      pred.record = pred.result.status_ok;
    }
    return;
  }
  pred.record = pred.result.status_ok;

  // Accepted: the pre-tick check needs acceptance two cycles before it, and 17 entries landed.
  if (fetch_end + kAcceptMax + kAcceptBeforePreTick > pre_tick) {
    undecided(pred, "descriptor accepted within " + std::to_string(kAcceptMax) +
                        " cycles of the pre-tick check's deadline");
  }
  const uint64_t rd_err_seen =
      rd_err_ ? static_cast<uint64_t>(kudu::abort_seen_cycle(
                    kudu::AbortCause::RdErr, static_cast<int64_t>(rd_err_cycle_)))
              : kNever;
  const uint64_t early = std::min(interlock_seen, rd_err_seen);
  if (early == pre_tick) undecided(pred, "abort cause seen in the pre-tick cycle");
  if (early < pre_tick) {
    pred.aborted = true;
    pred.abort_index = 0;
    if (interlock_seen == early) {
      pred.flags |= kFlagAborted | kFlagInterlock;
      pred.cause = "interlock";
      pred.event_cycle = interlock_first_high;
    }
    if (rd_err_seen == early) {
      pred.flags |= kFlagAborted | kFlagRdErr;
      pred.cause = pred.cause.empty() ? "rd_err" : pred.cause + "+rd_err";
      pred.event_cycle = rd_err_cycle_;
    }
    pred.seen_cycle = early;
    if (rd_err_) pred.flags |= kFlagRdErr;
    return;
  }
  const bool streams = pred.desc.fb_en || pred.desc.ff_en;
  const uint32_t n_tab = pred.desc.n_tab();
  const uint32_t need = streams ? std::min<uint32_t>(kPrimeEntries, n_tab) : 0;
  // landed() reads desc_, which is the same read's decode once the fetch has ended.
  bool primed = true;
  for (uint32_t entry = 0; entry < need; ++entry) {
    const uint64_t when = landed(entry);
    if (when == 0 || when >= pre_tick) {
      primed = false;
      break;
    }
    if (when + kPrimeSlack > pre_tick) {
      undecided(pred, "table entry " + std::to_string(entry) + " landed within " +
                          std::to_string(kPrimeSlack) + " cycles of the pre-tick");
    }
  }
  if (!primed) {
    pred.aborted = true;
    pred.abort_index = 0;
    pred.cause = "late_start";
    pred.flags = kFlagAborted | kFlagLateStart;
    pred.event_cycle = pre_tick;
    pred.seen_cycle = pre_tick;
    if (rd_err_) pred.flags |= kFlagRdErr;
    return;
  }
  pred.loaded = true;
  if (up_to_load) return;

  // The run: the first cause seen decides; its sample by the decision cycles of 8.1.
  const uint32_t n_all = pred.desc.n_all();
  const int latency = pred.latency;
  const uint64_t last_update = tick(static_cast<int64_t>(n_all) - 1) + latency;
  const uint64_t wr_err_seen =
      wr_err_ ? static_cast<uint64_t>(kudu::abort_seen_cycle(
                    kudu::AbortCause::WrErr, static_cast<int64_t>(wr_err_cycle_)))
              : kNever;
  uint64_t best = std::min({interlock_seen, rd_err_seen, wr_err_seen});
  uint32_t best_flags = 0;
  std::string best_cause;
  uint64_t best_event = 0;
  if (best != kNever) {
    if (interlock_seen == best) {
      best_flags |= kFlagInterlock;
      best_cause = "interlock";
      best_event = interlock_first_high;
    }
    if (rd_err_seen == best) {
      best_flags |= kFlagRdErr;
      best_cause += best_cause.empty() ? "rd_err" : "+rd_err";
      best_event = rd_err_cycle_;
    }
    if (wr_err_seen == best) {
      best_flags |= kFlagWrErr;
      best_cause += best_cause.empty() ? "wr_err" : "+wr_err";
      best_event = wr_err_cycle_;
    }
  }
  int underrun_at = -1;
  uint64_t overflow_seen = kNever;  // a push that found the capture store full, seen at u + 1
  uint64_t overflow_push = 0;
  // Sample by sample: the underrun at the tick, then the overflow one cycle after the push.
  int pushes = 0;
  const std::vector<Free> frees = capture_frees(pred.desc, &pred.block_errors);
  size_t sure_index = 0, loose_index = 0;
  int freed_sure = 0, freed_loose = 0;
  size_t slack_index = 0;
  int slack_freed = 0;
  for (uint32_t index = 0; index < n_all; ++index) {
    const uint64_t tick_cycle = tick(index);
    if (tick_cycle >= best) break;
    if (streams && index < n_tab) {
      const uint64_t when = landed(index);
      if (when == 0 || when >= tick_cycle) {
        best = tick_cycle;
        best_flags = kFlagUnderrun;
        best_cause = "underrun";
        best_event = tick_cycle;
        underrun_at = static_cast<int>(index);
        break;
      }
      if (when + kLandSlack > tick_cycle) {
        undecided(pred, "table entry " + std::to_string(index) + " landed within " +
                            std::to_string(kLandSlack) + " cycles of its tick");
      }
      if (index >= static_cast<uint32_t>(kPrimeEntries)) {
        const int64_t slack = static_cast<int64_t>(tick_cycle - when);
        if (pred.stall_slack < 0 || slack < pred.stall_slack) pred.stall_slack = slack;
      }
    }
    if (pred.desc.cap_en) {
      const uint64_t push = tick_cycle + latency;
      // An entry is held from its push until the master takes its v burst's last W beat (9):
      // in the take's own cycle it is still held, so only a take before the push makes room.
      // Freed for certain (the latest take is before the push) and possibly (the earliest is).
      while (sure_index < frees.size() && frees[sure_index].hi < push) {
        freed_sure += frees[sure_index].entries;
        ++sure_index;
      }
      while (loose_index < frees.size() && frees[loose_index].lo < push) {
        freed_loose += frees[loose_index].entries;
        ++loose_index;
      }
      const int occupancy_strict = pushes - freed_sure;
      const int occupancy_loose = pushes - freed_loose;
      // Capture slack: how long before this push the free that made room for it came (negative:
      // after it). A write stall that delays that free by as many cycles overflows here.
      const int needed = pushes - (kCapDepth - 1);
      if (needed > 0) {
        while (slack_index < frees.size() && slack_freed < needed) {
          slack_freed += frees[slack_index].entries;
          ++slack_index;
        }
        if (slack_freed >= needed) {
          const int64_t slack =
              static_cast<int64_t>(push) - static_cast<int64_t>(frees[slack_index - 1].hi);
          if (!pred.cap_slack_known || slack < pred.cap_slack) pred.cap_slack = slack;
          pred.cap_slack_known = true;
        }
      }
      const uint64_t seen = static_cast<uint64_t>(
          kudu::abort_seen_cycle(kudu::AbortCause::CapOverflow, static_cast<int64_t>(push)));
      if (occupancy_strict >= kCapDepth && occupancy_loose >= kCapDepth) {
        overflow_seen = seen;
        overflow_push = push;
        if (seen < best) {
          best = seen;
          best_flags = kFlagCapOverflow;
          best_cause = "cap_overflow";
          best_event = push;
        }
        break;
      }
      if (occupancy_strict >= kCapDepth) {
        const Free& open = frees[sure_index];
        undecided(pred, "the master's take of a v burst's last W beat, between cycles " +
                            std::to_string(open.lo) + " and " + std::to_string(open.hi) +
                            " by the W channel, decides whether the push at cycle " +
                            std::to_string(push) + " finds the capture FIFO full (spec 9)");
      }
      ++pushes;
    }
  }
  // After the normal end at the last DAC update only the capture store can still abort: the last
  // sample's push, which finds it full, is seen in the drain at u + 1 and aborts with abort_index
  // n_all like an overflow at any earlier push. Every other cause seen after the last update
  // leaves the pulse done (a BRESP error only adds its flag; the interlock only forces the drive
  // to zero).
  const uint64_t post_end = last_update + 1;
  const bool run_abort = best != kNever && best <= last_update;
  if (!run_abort && overflow_seen == post_end) {
    if (interlock_seen == post_end) {
      undecided(pred, "the interlock seen in the cycle of the overflow after the normal end");
    }
    best = post_end;
    best_flags = kFlagCapOverflow;
    best_cause = "cap_overflow";
    best_event = overflow_push;
  }
  if (run_abort || overflow_seen == post_end) {
    pred.aborted = true;
    pred.flags = kFlagAborted | best_flags;
    pred.cause = best_cause;
    pred.event_cycle = best_event;
    pred.seen_cycle = best;
    if (underrun_at >= 0) {
      pred.abort_index = underrun_at;
    } else {
      pred.abort_index = kudu::abort_index_for_cycle(static_cast<int64_t>(best),
                                                     static_cast<int64_t>(first_tick), div_,
                                                     delay_, static_cast<int>(n_all));
    }
  } else {
    pred.flags = kFlagDone;
  }
  if (rd_err_) pred.flags |= kFlagRdErr;
  if (wr_err_) pred.flags |= kFlagWrErr;
}

// ---------------------------------------------------------------------------
// Scoreboard
// ---------------------------------------------------------------------------
Scoreboard::Scoreboard(const kudu::Config& cfg, Host& host, int sample_div)
    : cfg_(cfg), host_(host), sample_div_(sample_div), model_(cfg),
      latency_by_delay_(15, {1 << 30, -1}) {}

void Scoreboard::error(uint64_t cycle, const std::string& what, Pulse* pulse) {
  ++errors_;
  if (pulse != nullptr) pulse->failed = true;
  if (messages_ < kMaxMessages) {
    ++messages_;
    const std::string where =
        pulse != nullptr ? " pulse " + std::to_string(pulse->id) +
                               (pulse->name.empty() ? "" : " (" + pulse->name + ")")
                         : "";
    std::printf("ERROR cycle %llu%s: %s\n", static_cast<unsigned long long>(cycle), where.c_str(),
                what.c_str());
  } else if (messages_ == kMaxMessages) {
    ++messages_;
    std::printf("ERROR (further errors not printed)\n");
  }
}

void Scoreboard::case_error(uint64_t cycle, const std::string& what, Pulse* pulse) {
  if (pulse != nullptr) pulse->case_error = true;
  error(cycle, "case error: " + what, pulse);
}

void Scoreboard::on_strobe(uint64_t cycle, int64_t adc, int64_t emu_if, int delay) {
  if (!ticks_.empty()) {
    TickObs& prev = ticks_.back();
    prev.complete = true;
    if (prev.updates != 1) {
      error(prev.strobe_cycle, "tick had " + std::to_string(prev.updates) +
                                   " dac_update_o strobes before the next tick (want 1)");
    }
    if (prev.emu_valids != 1) {
      error(prev.strobe_cycle, "tick had " + std::to_string(prev.emu_valids) +
                                   " emu_v_valid_o strobes before the next tick (want 1)");
    }
    if (prev.mons > 1) {
      error(prev.strobe_cycle, "tick had " + std::to_string(prev.mons) + " mon_valid_o strobes");
    }
  }
  TickObs obs;
  obs.strobe_cycle = cycle;
  obs.adc = adc;
  obs.emu_if = emu_if;
  obs.delay = delay;
  ticks_.push_back(obs);
  ++ticks_seen_;
  process();
}

void Scoreboard::on_update(uint64_t cycle, const kudu::Cplx& dac, const kudu::Cplx& ext) {
  if (ticks_.empty()) {
    error(cycle, "dac_update_o before any adc_strobe_o");
    return;
  }
  TickObs& obs = ticks_.back();
  ++obs.updates;
  obs.update_cycle = cycle;
  obs.dac = dac;
  obs.ext = ext;
  const int latency = static_cast<int>(cycle - obs.strobe_cycle);
  latency_min_ = std::min(latency_min_, latency);
  latency_max_ = std::max(latency_max_, latency);
  auto& by_delay = latency_by_delay_[std::min(obs.delay, 14)];
  by_delay.first = std::min(by_delay.first, latency);
  by_delay.second = std::max(by_delay.second, latency);
}

void Scoreboard::on_emu_valid(uint64_t cycle, const kudu::Cplx& emu_v) {
  if (ticks_.empty()) {
    error(cycle, "emu_v_valid_o before any adc_strobe_o");
    return;
  }
  TickObs& obs = ticks_.back();
  ++obs.emu_valids;
  obs.emu_valid_cycle = cycle;
  obs.emu_v = emu_v;
}

void Scoreboard::on_mon(uint64_t cycle, const MonObs& mon) {
  if (ticks_.empty()) {
    error(cycle, "mon_valid_o before any adc_strobe_o");
    return;
  }
  TickObs& obs = ticks_.back();
  ++obs.mons;
  obs.mon_cycle = cycle;
  obs.mon = mon;
}

void Scoreboard::on_mid(uint64_t /*cycle*/, int phase) {
  if (!ticks_.empty()) ticks_.back().phase_mid = phase;
}

Pulse& Scoreboard::on_trigger(uint64_t cycle, uint64_t last_strobe, uint32_t start_delay,
                              uint64_t desc_addr, bool irq_en, uint32_t adc_delay,
                              const PulseExpect& expect) {
  auto pulse = std::make_unique<Pulse>();
  pulse->id = ++pulse_ids_;
  pulse->trig_cycle = cycle;
  pulse->ticks_before = ticks_seen_;
  pulse->start_delay = start_delay;
  // The first sample is the start_delay-th tick after the synchronized edge (0 acts as 1);
  // the trigger is raised mid-sample, so no tick is ambiguous.
  const uint32_t delay = std::max<uint32_t>(1, start_delay);
  pulse->first_tick_cycle = last_strobe + static_cast<uint64_t>(delay) * sample_div_;
  pulse->desc_addr = desc_addr;
  pulse->irq_en = irq_en;
  pulse->cfg_adc_delay = adc_delay;
  pulse->expect = expect;
  pulse->pulse_count = ++pulse_count_;
  pulses_.push_back(std::move(pulse));
  return *pulses_.back();
}

bool Scoreboard::in_error_range(const Pulse& pulse, uint64_t addr) const {
  for (const auto& range : pulse.expect.write_error_ranges) {
    if (addr >= range.first && addr < range.second) return true;
  }
  return false;
}

void Scoreboard::on_pulse_end(Pulse& pulse, uint64_t cycle, const StatusOut& status,
                              uint64_t ar_total, uint64_t desc_reads) {
  pulse.ended = true;
  pulse.end_cycle = cycle;
  pulse.status = status;
  const Prediction& pred = pulse.pred;
  pulse.ignored = pred.ignored_record;
  pulse.ignored_frozen = pred.ignored_frozen;
  if (pred.fetch_ended) {
    pulse.desc = pred.desc;
    pulse.version = host_.version_by_tag(pred.tag);
    pulse.tables = host_.read_tables(pulse.desc);
    const uint64_t words = pulse.desc.n_all() + kCaptureMargin;
    if (words < (1u << 20)) {
      pulse.ucap.resize(words);
      pulse.vcap.resize(words);
      for (uint64_t index = 0; index < words; ++index) {
        pulse.ucap[index] = host_.read_word(pulse.desc.ucap_base + 8 * index);
        pulse.vcap[index] = host_.read_word(pulse.desc.vcap_base + 8 * index);
      }
      pulse.snap_taken = true;
    }
  }
  pulse.ran = pred.loaded;
  if (verbose_) {
    std::printf("INFO pulse %d trigger %llu end %llu predicted %s index %d (%s seen %llu) | "
                "status_o %s written %d\n",
                pulse.id, static_cast<unsigned long long>(pulse.trig_cycle),
                static_cast<unsigned long long>(cycle), flag_names(pred.flags).c_str(),
                pred.abort_index, pred.cause.c_str(),
                static_cast<unsigned long long>(pred.seen_cycle),
                status_text(status.rec).c_str(), status.written);
  }
  check_status(pulse, ar_total, desc_reads);
  process();
}

void Scoreboard::check_status(Pulse& pulse, uint64_t ar_total, uint64_t desc_reads) {
  const StatusOut& status = pulse.status;
  const StatusRec& rec = status.rec;
  const Prediction& pred = pulse.pred;
  const uint64_t cycle = pulse.end_cycle;
  if (!pred.decided) {
    case_error(cycle, "the outcome is open by the specification: " + pred.why_undecided, &pulse);
  }
  for (const std::string& what : pred.block_errors) error(cycle, what, &pulse);

  // The case's intent against the prediction.
  if (!pulse.expect.allowed.empty() &&
      std::find(pulse.expect.allowed.begin(), pulse.expect.allowed.end(), pred.flags) ==
          pulse.expect.allowed.end()) {
    std::string allowed;
    for (uint32_t flags : pulse.expect.allowed) allowed += " " + flag_names(flags);
    case_error(cycle, "predicted flags " + flag_names(pred.flags) + " (" + pred.cause +
                          "), the case wants one of" + allowed, &pulse);
  }
  if (pulse.expect.abort_index >= 0 && pred.abort_index != pulse.expect.abort_index) {
    case_error(cycle, "predicted abort_index " + std::to_string(pred.abort_index) +
                          ", the case wants " + std::to_string(pulse.expect.abort_index), &pulse);
  }
  if (pulse.expect.check_cap_slack &&
      (!pred.cap_slack_known || pred.cap_slack != pulse.expect.cap_slack)) {
    case_error(cycle, "predicted least capture slack " +
                          (pred.cap_slack_known ? std::to_string(pred.cap_slack) : "none") +
                          " cycles, the case wants " + std::to_string(pulse.expect.cap_slack),
               &pulse);
  }
  const bool want_written = pred.record && pred.status_b && pred.status_resp == AxiMem::kRespOkay;
  const bool want_wr_err = pred.record && pred.status_b && pred.status_resp != AxiMem::kRespOkay;
  if (pulse.expect.written >= 0 && (pred.record ? 1 : 0) != pulse.expect.written) {
    case_error(cycle, "predicted status record " + std::string(pred.record ? "" : "not ") +
                          "written, the case wants the opposite", &pulse);
  }

  // The block against the prediction (5.4, 8.1, 8.2).
  const uint32_t base = rec.flags & ~kDerivedFlags;
  if (base != pred.flags) {
    error(cycle, "status flags " + flag_names(base) + " (" + hex(rec.flags) + "), expected " +
                     flag_names(pred.flags) + (pred.cause.empty() ? "" : " (" + pred.cause + ")") +
                     " (spec 5.4, 8.2)", &pulse);
  }
  const int want_index = pred.aborted ? pred.abort_index : 0;
  if (rec.abort_index != want_index) {
    error(cycle, "abort_index " + std::to_string(rec.abort_index) + ", expected " +
                     std::to_string(want_index) + " from the " + pred.cause + " event at cycle " +
                     std::to_string(pred.event_cycle) + ", seen " +
                     std::to_string(pred.seen_cycle) + ", first tick " +
                     std::to_string(pulse.first_tick_cycle) + " (spec 8.1)", &pulse);
  }
  if (rec.tag != pred.tag) {
    error(cycle, "status tag " + hex(rec.tag) + ", expected " + hex(pred.tag) +
                     " (the tag read; spec 8.1)", &pulse);
  }
  // status_o counts the triggers of status and done too (8.1).
  const int ignored_all = pulse.ignored + pulse.ignored_frozen;
  const bool trig_flag = (rec.flags & kFlagTrigIgnored) != 0;
  if (trig_flag != (ignored_all > 0)) {
    error(cycle, "status_o trig_ignored flag " + std::to_string(trig_flag) + " after " +
                     std::to_string(pulse.ignored) + " ignored triggers up to the drain's end and " +
                     std::to_string(pulse.ignored_frozen) + " in status or done", &pulse);
  }
  const uint32_t want_ignored = std::min<uint32_t>(ignored_all, kCountMax);
  if (rec.ignored_trigs != want_ignored) {
    error(cycle, "status_o ignored_trigs " + std::to_string(rec.ignored_trigs) + ", expected " +
                     std::to_string(want_ignored) + " (" + std::to_string(pulse.ignored) +
                     " up to the drain's end, " + std::to_string(pulse.ignored_frozen) +
                     " in status or done)", &pulse);
  }
  if (rec.pulse_count != pulse.pulse_count) {
    error(cycle, "pulse_count " + std::to_string(rec.pulse_count) + ", expected " +
                     std::to_string(pulse.pulse_count), &pulse);
  }
  if (rec.reserved != 0) error(cycle, "status reserved word not zero: " + hex(rec.reserved), &pulse);
  if (status.written != want_written) {
    error(cycle, "status_o.written " + std::to_string(status.written) + ", expected " +
                     std::to_string(want_written) + (pred.record ? "" : " (no record due, 8.1)"),
          &pulse);
  }
  if (status.wr_err != want_wr_err) {
    error(cycle, "status_o.wr_err " + std::to_string(status.wr_err) + ", expected " +
                     std::to_string(want_wr_err), &pulse);
  }
  if (pred.record && !pred.status_b) {
    error(cycle, "no status record write answered for a pulse whose record is due", &pulse);
  }
  if (!pred.record && pred.status_b) {
    error(cycle, "a status record was written for a pulse whose record is not due (8.1)", &pulse);
  }
  if (pulse.status_b_seen && pulse.status_b_cycle >= cycle) {
    error(cycle, "status write answered after the pulse ended", &pulse);
  }
  if (pulse.expect.no_reads && ar_total != pulse.ar_before) {
    error(cycle, "AXI reads issued for a pulse that must read nothing", &pulse);
  }
  if (pulse.expect.desc_reads >= 0 &&
      desc_reads - pulse.desc_reads_before != static_cast<uint64_t>(pulse.expect.desc_reads)) {
    error(cycle, "descriptor read " + std::to_string(desc_reads - pulse.desc_reads_before) +
                     " times, expected " + std::to_string(pulse.expect.desc_reads), &pulse);
  }
}

void Scoreboard::final_check(Pulse& pulse) {
  pulse.final_checked = true;
  const StatusRec& rec = pulse.status.rec;
  const Prediction& pred = pulse.pred;
  const uint64_t cycle = pulse.end_cycle;
  // The whole record from the prediction, the counts and the model's statistics (5.4, 6.8).
  StatusRec want;
  want.tag = pred.tag;
  want.pulse_count = pulse.pulse_count;
  want.abort_index = static_cast<uint16_t>(pred.aborted ? pred.abort_index : 0);
  // status_o: every ignored trigger, those of status and done included (8.1).
  const int ignored_all = pulse.ignored + pulse.ignored_frozen;
  want.ignored_trigs = static_cast<uint16_t>(std::min<uint32_t>(ignored_all, kCountMax));
  const bool ran = pulse.armed;
  want.sat_count = static_cast<uint16_t>(ran ? std::min<uint32_t>(model_.sat_count(), kCountMax) : 0);
  want.emu_sat_count =
      static_cast<uint16_t>(ran ? std::min<uint32_t>(model_.emu_sat_count(), kCountMax) : 0);
  want.peak_drive_sq = ran ? model_.peak_drive_sq() : 0;
  want.peak_field_sq = ran ? model_.peak_field_sq() : 0;
  want.reserved = 0;
  want.flags = pred.flags;
  if (ignored_all > 0) want.flags |= kFlagTrigIgnored;
  if (want.sat_count > 0) want.flags |= kFlagSaturated;
  if (ran && model_.emu_state_sat()) want.flags |= kFlagEmuStateSat;
  if (ran && model_.emu_out_sat()) want.flags |= kFlagEmuOutSat;
  ++records_checked_;
  if (rec != want) {
    error(cycle, "status_o record differs from the model (spec 5.4, 6.8):\n      got      " +
                     status_text(rec) + "\n      expected " + status_text(want), &pulse);
  }
  const bool written = pulse.status.written || pulse.status.wr_err;
  if (pred.fetch_ended && host_.in_memory(pred.desc.status_base, 32) &&
      host_.canary_words(pred.desc.status_base) >= Host::kStatusWords) {
    if (pulse.status.written) {
      // The record in memory was frozen at the drain's end: it counts no trigger of status or
      // done.
      StatusRec want_memory = want;
      want_memory.ignored_trigs =
          static_cast<uint16_t>(std::min<uint32_t>(pulse.ignored, kCountMax));
      want_memory.flags &= ~kFlagTrigIgnored;
      if (pulse.ignored > 0) want_memory.flags |= kFlagTrigIgnored;
      const StatusRec in_memory = host_.read_status(pred.desc.status_base);
      if (in_memory != want_memory) {
        error(cycle, "status record in memory differs from the model:\n      memory   " +
                         status_text(in_memory) + "\n      expected " + status_text(want_memory),
              &pulse);
      }
    } else if (!written && !host_.status_is_canary(pred.desc.status_base)) {
      error(cycle, "status record in memory changed though none was due or answered", &pulse);
    }
  }
  // The case's intent on saturation.
  if (pulse.expect.sat >= 0 && (want.sat_count > 0) != (pulse.expect.sat > 0)) {
    case_error(cycle, "model sat_count " + std::to_string(want.sat_count) +
                          " does not match the case's saturation intent", &pulse);
  }
  if (pulse.expect.emu_state_sat >= 0 &&
      ((want.flags & kFlagEmuStateSat) != 0) != (pulse.expect.emu_state_sat > 0)) {
    case_error(cycle, "model emu_state_sat " +
                          std::to_string((want.flags & kFlagEmuStateSat) != 0) +
                          " does not match the case's intent", &pulse);
  }
  if (pulse.expect.emu_out_sat >= 0 &&
      ((want.flags & kFlagEmuOutSat) != 0) != (pulse.expect.emu_out_sat > 0)) {
    case_error(cycle, "model emu_out_sat " + std::to_string((want.flags & kFlagEmuOutSat) != 0) +
                          " does not match the case's intent", &pulse);
  }
  check_capture(pulse);
}

void Scoreboard::check_capture(Pulse& pulse) {
  if (!pulse.snap_taken) return;
  const uint64_t cycle = pulse.end_cycle;
  const kudu::Descriptor& desc = pulse.desc;
  const uint32_t n_all = desc.n_all();
  const bool aborted = pulse.pred.aborted;
  const uint64_t bases[2] = {desc.ucap_base, desc.vcap_base};
  const std::vector<uint64_t>* snaps[2] = {&pulse.ucap, &pulse.vcap};
  const char* names[2] = {"u", "v"};
  for (int buffer = 0; buffer < 2; ++buffer) {
    // A buffer beyond the memory model (an align_err case) cannot be written.
    if (!host_.in_memory(bases[buffer], 8ull * (n_all + kCaptureMargin))) continue;
    // Only words the host prepared can be judged (a rejected descriptor may name lengths far
    // beyond its buffer).
    const uint64_t judged = std::min<uint64_t>(n_all + kCaptureMargin,
                                               host_.canary_words(bases[buffer]));
    if (judged < n_all + kCaptureMargin && pulse.armed) {
      case_error(cycle, std::string(names[buffer]) + " buffer smaller than the pulse", &pulse);
    }
    bool gap_seen = false;
    int64_t first_gap = -1;
    int reported = 0;
    for (uint32_t index = 0; index < judged; ++index) {
      const uint64_t word = (*snaps[buffer])[index];
      const uint64_t addr = bases[buffer] + 8ull * index;
      bool capture = false;
      uint64_t want = 0;
      if (pulse.armed && index < n_all && index < pulse.samples.size() &&
          pulse.samples[index].index == static_cast<int>(index)) {
        const kudu::TickOut& out = pulse.samples[index];
        capture = out.capture;
        want = kudu::pack_cplx(buffer == 0 ? out.cap_u : out.cap_v);
      }
      std::string problem;
      if (capture) {
        ++captures_checked_;
        if (word == want) {
          if (gap_seen) problem = "written after an unwritten entry: not a prefix";
        } else if (word == Host::kCanary) {
          if (!in_error_range(pulse, addr)) {
            if (!gap_seen) first_gap = index;
            gap_seen = true;
            if (!aborted) problem = "not written";
          }
        } else {
          problem = "expected " + hex(want) + " got " + hex(word);
        }
      } else if (word != Host::kCanary) {
        problem = "written (" + hex(word) + ") but not a captured sample";
      }
      if (!problem.empty() && reported++ < 4) {
        error(cycle, std::string("capture ") + names[buffer] + "[" + std::to_string(index) +
                         "] at " + hex(addr) + ": " + problem, &pulse);
      }
    }
    // An abort discards only what still waits in the capture FIFO: every sample pushed before
    // it is written, or among the last 17 (plus the one whose update met the abort).
    const int64_t abort_index = pulse.pred.abort_index;
    if (aborted && first_gap >= 0 && first_gap < abort_index - kCapDepth - 1) {
      error(cycle, std::string("capture ") + names[buffer] + " stops at sample " +
                       std::to_string(first_gap) + ", more than the capture store's " +
                       std::to_string(kCapDepth) + " before abort_index " +
                       std::to_string(abort_index), &pulse);
    }
  }
}

void Scoreboard::check_tick(const TickObs& obs, const TickObs& next, const kudu::TickOut& out) {
  ++ticks_checked_;
  Pulse* pulse = current_;
  const std::string where = "tick at cycle " + std::to_string(obs.strobe_cycle) +
                            (out.index >= 0 ? " sample " + std::to_string(out.index) : "") + ": ";
  auto mismatch = [&](const std::string& what) {
    if (pulse != nullptr) ++pulse->mismatches;
    error(obs.strobe_cycle, where + what, pulse);
  };
  const int want_latency = kudu::ctrl_latency(obs.delay);
  if (obs.updates == 1 && static_cast<int>(obs.update_cycle - obs.strobe_cycle) != want_latency) {
    mismatch("dac_update_o " + std::to_string(obs.update_cycle - obs.strobe_cycle) +
             " cycles after adc_strobe_o, expected 18 + adc_delay = " +
             std::to_string(want_latency) + " (spec 6.3)");
  }
  if (obs.dac != out.dac) {
    mismatch("DAC at dac_update_o (cycle " + std::to_string(obs.update_cycle) + ") expected " +
             cplx_str(out.dac) + " got " + cplx_str(obs.dac) + " (spec 6.3)");
  }
  if (obs.emu_v != out.emu_v) {
    mismatch("emu_v (cycle " + std::to_string(obs.emu_valid_cycle) + ") expected " +
             cplx_str(out.emu_v) + " got " + cplx_str(obs.emu_v) + " (spec 6.4, 6.7)");
  }
  if (obs.emu_valids == 1 && obs.updates == 1 &&
      (obs.emu_valid_cycle <= obs.update_cycle ||
       obs.emu_valid_cycle - obs.update_cycle > static_cast<uint64_t>(kEmuUpdateLimit))) {
    mismatch("emu_v_valid_o " + std::to_string(static_cast<int64_t>(obs.emu_valid_cycle) -
                                               static_cast<int64_t>(obs.update_cycle)) +
             " cycles after dac_update_o, limit 64 (spec 6.4)");
  }
  if (next.emu_if != out.emu_if_next) {
    mismatch("emu_if_o at the next tick expected " + std::to_string(out.emu_if_next) + " got " +
             std::to_string(next.emu_if) + " (spec 6.6)");
  }
  // Monitor port (6.9): one valid the cycle after the update, for pulse samples only.
  if (out.mon_valid) {
    ++mon_checked_;
    if (obs.mons != 1) {
      mismatch("mon_valid_o " + std::to_string(obs.mons) + " times, expected once (spec 6.9)");
    } else {
      if (obs.mon_cycle != obs.update_cycle + 1) {
        mismatch("mon_valid_o at cycle " + std::to_string(obs.mon_cycle) +
                 ", expected the cycle after dac_update_o, " +
                 std::to_string(obs.update_cycle + 1) + " (spec 6.9)");
      }
      const MonObs want = mon_of(out);
      if (obs.mon != want) {
        mismatch("monitor (cycle " + std::to_string(obs.mon_cycle) + ") expected " +
                 mon_str(want) + " got " + mon_str(obs.mon) + " (spec 6.9)");
      }
    }
  } else if (obs.mons != 0) {
    mismatch("mon_valid_o for a sample that is not a running pulse sample (cycle " +
             std::to_string(obs.mon_cycle) + ", spec 6.9)");
  }
  const bool running = out.index >= 0 && !out.aborted;
  if (running) {
    ++samples_checked_;
    const int want = role_phase(out.role);
    if (obs.phase_mid != want) {
      // The last sample before an abort may see the abort before mid-sample.
      const bool cut_next = pulse != nullptr && pulse->pred.aborted &&
                            out.index + 1 == pulse->pred.abort_index && !run_phase(obs.phase_mid);
      // After the last sample's DAC update the sequencer moves on to drain (8.1).
      const bool last_sample = pulse != nullptr &&
                               out.index + 1 == static_cast<int>(pulse->desc.n_all()) &&
                               !run_phase(obs.phase_mid);
      if (!cut_next && !last_sample) {
        mismatch("phase_o mid-sample " + std::to_string(obs.phase_mid) + ", expected " +
                 std::to_string(want));
      }
    }
  } else if (run_phase(obs.phase_mid)) {
    mismatch("phase_o shows run phase " + std::to_string(obs.phase_mid) +
             " for a sample that is not running");
  }
  if (pulse != nullptr && out.drive_en) {
    const int64_t full = (int64_t{1} << (cfg_.data_w - 1));
    const bool at_full = obs.dac.re == full - 1 || obs.dac.re == -full ||
                         obs.dac.im == full - 1 || obs.dac.im == -full;
    if (at_full) ++pulse->full_scale_samples;
  }
}

void Scoreboard::process() {
  while (ticks_.size() >= 2 && ticks_[0].complete) {
    for (auto& owned : pulses_) {
      Pulse& pulse = *owned;
      if (pulse.marker_passed || pulse.cut_by_reset || pulse.ticks_before != ticks_run_) continue;
      // The descriptor a pulse runs is known from the bus only once it is over: wait for it.
      if (!pulse.ended) return;
      pulse.marker_passed = true;
      current_ = &pulse;
      // busy_o rose: the statistics of 6.8 clear.
      model_.clear_stats();
      if (pulse.ran) {
        if (model_.pulse_running()) {
          error(pulse.trig_cycle, "pulse triggered while the model still runs the last one",
                &pulse);
        } else {
          model_.arm_pulse(pulse.desc, pulse.tables,
                           static_cast<int>(std::max<uint32_t>(1, pulse.start_delay)));
          if (pulse.pred.aborted) {
            model_.abort_from(pulse.pred.abort_index, pulse.pred.abort_index == 0);
          }
          pulse.armed = true;
        }
      } else {
        final_check(pulse);
      }
    }
    kudu::TickIn in;
    in.adc = ticks_[0].adc;
    in.ext = ticks_[0].ext;
    const kudu::TickOut out = model_.tick(in);
    check_tick(ticks_[0], ticks_[1], out);
    if (current_ != nullptr && current_->armed && out.index >= 0) {
      if (current_->samples.size() <= static_cast<size_t>(out.index)) {
        current_->samples.resize(out.index + 1);
      }
      current_->samples[out.index] = out;
    }
    if (current_ != nullptr && current_->armed && !current_->final_checked &&
        !model_.pulse_running()) {
      final_check(*current_);
    }
    ticks_.pop_front();
    ++ticks_run_;
  }
}

void Scoreboard::on_block_reset() {
  // Ticks not yet run and pulses cut by the reset cannot be checked.
  ticks_.clear();
  ticks_run_ = ticks_seen_;
  for (auto& owned : pulses_) {
    if (!owned->final_checked) owned->cut_by_reset = true;
  }
  model_.reset();
  current_ = nullptr;
  pulse_count_ = 0;
}

bool Scoreboard::all_checked() const {
  for (const auto& owned : pulses_) {
    if (!owned->final_checked && !owned->cut_by_reset) return false;
  }
  return true;
}

void Scoreboard::finish() {
  process();
  for (auto& owned : pulses_) {
    if (!owned->final_checked && !owned->cut_by_reset) {
      error(owned->trig_cycle, "pulse never fully checked (did it end?)", owned.get());
    }
  }
}

// ---------------------------------------------------------------------------
// Drive forced to zero by the interlock in every phase
// ---------------------------------------------------------------------------
void DriveZeroWatch::on_reset(uint64_t release_cycle) {
  armed_ = true;
  reported_ = false;
  from_reset_ = true;
  first_high_ = release_cycle;
  seen_ = 0;
  zero_from_ = release_cycle;
}

void DriveZeroWatch::on_interlock(uint64_t first_high) {
  const uint64_t seen = static_cast<uint64_t>(
      kudu::abort_seen_cycle(kudu::AbortCause::Interlock, static_cast<int64_t>(first_high)));
  if (armed_) {
    // Already forced: the drive stays off; a later edge only moves the release further.
    seen_ = std::max(seen_, seen);
    return;
  }
  armed_ = true;
  reported_ = false;
  from_reset_ = false;
  first_high_ = first_high;
  seen_ = seen;
  zero_from_ = static_cast<uint64_t>(kudu::drive_zero_cycle(static_cast<int64_t>(seen)));
}

void DriveZeroWatch::on_load(uint64_t pre_tick) {
  // A level seen at or after the pre-tick is a cause of that pulse (it cancels or aborts it):
  // the drive stays off.
  if (armed_ && seen_ < pre_tick) armed_ = false;
}

std::string DriveZeroWatch::check(uint64_t cycle, const kudu::Cplx& dac) {
  if (!armed_ || cycle < zero_from_) return "";
  ++checked_cycles_;
  if (dac == kudu::Cplx{} || reported_) return "";
  reported_ = true;
  if (from_reset_) {
    return "DAC " + cplx_str(dac) + " after reset (released at cycle " +
           std::to_string(first_high_) + ") before any active-set load: force_zero holds from " +
           "reset to the first load (spec 8.1)";
  }
  return "DAC " + cplx_str(dac) + " with the interlock's force_zero up: interlock_i first high " +
         "at cycle " + std::to_string(first_high_) + ", seen " + std::to_string(seen_) +
         ", drive zero from cycle " + std::to_string(zero_from_) +
         " until the next active-set load, in every phase (spec 8.1)";
}

}  // namespace kudu_tb
