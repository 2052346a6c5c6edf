// Scoreboard of the kudu-llrf harness (see scoreboard.h).
#include "scoreboard.h"

#include <algorithm>
#include <cstdio>

namespace kudu_tb {

namespace {

// Entries of the capture FIFO (section 9): what an abort can discard.
constexpr int64_t kCaptureFifoDepth = 16;
constexpr int kMaxMessages = 40;
constexpr uint32_t kCountMax = 0xffff;    // 16-bit saturating status counters
constexpr int kCaptureMargin = 8;         // words after each buffer that must stay untouched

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
}  // namespace

Scoreboard::Scoreboard(const kudu::Config& cfg, Host& host, int sample_div)
    : cfg_(cfg), host_(host), sample_div_(sample_div), model_(cfg) {}

void Scoreboard::error(uint64_t cycle, const std::string& what, Pulse* pulse) {
  ++errors_;
  if (pulse != nullptr) pulse->failed = true;
  if (messages_ < kMaxMessages) {
    ++messages_;
    std::printf("ERROR cycle %llu%s: %s\n", static_cast<unsigned long long>(cycle),
                pulse != nullptr ? (" pulse " + std::to_string(pulse->id)).c_str() : "",
                what.c_str());
  } else if (messages_ == kMaxMessages) {
    ++messages_;
    std::printf("ERROR (further errors not printed)\n");
  }
}

void Scoreboard::on_strobe(uint64_t cycle, int64_t adc, int64_t emu_if) {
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
  }
  TickObs obs;
  obs.strobe_cycle = cycle;
  obs.adc = adc;
  obs.emu_if = emu_if;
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
}

void Scoreboard::on_emu_valid(uint64_t cycle, const kudu::Cplx& emu_v) {
  if (ticks_.empty()) {
    error(cycle, "emu_v_valid_o before any adc_strobe_o");
    return;
  }
  ++ticks_.back().emu_valids;
  ticks_.back().emu_v = emu_v;
}

void Scoreboard::on_mid(uint64_t /*cycle*/, int phase) {
  if (!ticks_.empty()) ticks_.back().phase_mid = phase;
}

Pulse& Scoreboard::on_trigger(uint64_t cycle, uint64_t last_strobe, uint32_t start_delay,
                              uint64_t desc_addr, bool irq_en, const PulseExpect& expect) {
  auto pulse = std::make_unique<Pulse>();
  pulse->id = ++pulse_ids_;
  pulse->trig_cycle = cycle;
  pulse->ticks_before = ticks_seen_;
  pulse->start_delay = start_delay;
  // The first sample is the start_delay-th tick after the synchronized edge
  // (0 acts as 1); the trigger is raised mid-sample, so no tick is ambiguous.
  const uint32_t delay = std::max<uint32_t>(1, start_delay);
  pulse->first_tick_cycle = last_strobe + static_cast<uint64_t>(delay) * sample_div_;
  pulse->desc_addr = desc_addr;
  pulse->irq_en = irq_en;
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
                              uint64_t status_b_cycle, bool status_b_seen, uint64_t ar_total,
                              uint64_t desc_reads) {
  pulse.ended = true;
  pulse.end_cycle = cycle;
  pulse.status = status;
  const uint16_t flags = status.rec.flags;
  const bool read_whole = (flags & (kFlagAddrErr | kFlagDescBusErr | kFlagTorn)) == 0;
  if (read_whole) {
    pulse.version = host_.version_by_tag(status.rec.tag);
    // A late start before acceptance has no tag to name.
    if (pulse.version == nullptr && (flags & kFlagLateStart) == 0) {
      error(cycle, "status tag " + hex(status.rec.tag) + " names no descriptor version", &pulse);
    }
    if (pulse.version != nullptr && pulse.version->addr != pulse.desc_addr) {
      error(cycle, "status tag names a descriptor at " + hex(pulse.version->addr) +
                       ", the pulse read " + hex(pulse.desc_addr), &pulse);
    }
  }
  if (pulse.version != nullptr) {
    pulse.desc = pulse.version->desc;
    pulse.tables = host_.read_tables(pulse.desc);
    const uint64_t words = pulse.desc.n_all() + kCaptureMargin;
    pulse.ucap.resize(words);
    pulse.vcap.resize(words);
    for (uint64_t index = 0; index < words; ++index) {
      pulse.ucap[index] = host_.read_word(pulse.desc.ucap_base + 8 * index);
      pulse.vcap[index] = host_.read_word(pulse.desc.vcap_base + 8 * index);
    }
    pulse.snap_taken = true;
  }
  pulse.ran = pulse.version != nullptr && (flags & (kFlagSkipped | kFlagLateStart)) == 0;
  if (verbose_) {
    std::printf("INFO pulse %d trigger %llu end %llu tag %s flags %s abort %u sat %u written %d\n",
                pulse.id, static_cast<unsigned long long>(pulse.trig_cycle),
                static_cast<unsigned long long>(cycle), hex(status.rec.tag).c_str(),
                hex(flags).c_str(), status.rec.abort_index, status.rec.sat_count, status.written);
  }
  check_status(pulse, status_b_cycle, status_b_seen, ar_total, desc_reads);
  process();
}

void Scoreboard::check_status(Pulse& pulse, uint64_t status_b_cycle, bool status_b_seen,
                              uint64_t ar_total, uint64_t desc_reads) {
  const StatusOut& status = pulse.status;
  const StatusRec& rec = status.rec;
  const uint64_t cycle = pulse.end_cycle;
  const uint16_t base = rec.flags & static_cast<uint16_t>(~kDerivedFlags);
  if (std::find(pulse.expect.allowed.begin(), pulse.expect.allowed.end(), base) ==
      pulse.expect.allowed.end()) {
    std::string allowed;
    for (uint16_t flags : pulse.expect.allowed) allowed += " " + hex(flags);
    error(cycle, "status flags " + hex(rec.flags) + " (without derived bits " + hex(base) +
                     "), expected one of" + allowed, &pulse);
  }
  const bool trig_flag = (rec.flags & kFlagTrigIgnored) != 0;
  if (trig_flag != (pulse.ignored > 0)) {
    error(cycle, "trig_ignored flag " + std::to_string(trig_flag) + " after " +
                     std::to_string(pulse.ignored) + " ignored triggers", &pulse);
  }
  const uint32_t want_ignored = std::min<uint32_t>(pulse.ignored, kCountMax);
  if (rec.ignored_trigs != want_ignored) {
    error(cycle, "ignored_trigs " + std::to_string(rec.ignored_trigs) + ", expected " +
                     std::to_string(want_ignored), &pulse);
  }
  if (rec.pulse_count != pulse.pulse_count) {
    error(cycle, "pulse_count " + std::to_string(rec.pulse_count) + ", expected " +
                     std::to_string(pulse.pulse_count), &pulse);
  }
  const bool aborted = (rec.flags & kFlagAborted) != 0;
  if (!aborted && rec.abort_index != 0) {
    error(cycle, "abort_index " + std::to_string(rec.abort_index) + " without aborted", &pulse);
  }
  if (aborted && pulse.expect.abort_index >= 0 &&
      rec.abort_index != static_cast<uint16_t>(pulse.expect.abort_index)) {
    error(cycle, "abort_index " + std::to_string(rec.abort_index) + ", expected " +
                     std::to_string(pulse.expect.abort_index), &pulse);
  }
  if (aborted && pulse.expect.abort_lo >= 0 &&
      (rec.abort_index < pulse.expect.abort_lo || rec.abort_index > pulse.expect.abort_hi)) {
    error(cycle, "abort_index " + std::to_string(rec.abort_index) + ", expected " +
                     std::to_string(pulse.expect.abort_lo) + ".." +
                     std::to_string(pulse.expect.abort_hi), &pulse);
  }

  int want_written = pulse.expect.written;
  if (want_written < 0) {
    const bool no_record = (rec.flags & (kFlagAddrErr | kFlagDescBusErr | kFlagTorn)) != 0;
    want_written = (no_record || pulse.expect.status_base_bad || pulse.expect.status_wr_err) ? 0 : 1;
  }
  if (want_written != 2 && static_cast<int>(status.written) != want_written) {
    error(cycle, "status_o.written " + std::to_string(status.written) + ", expected " +
                     std::to_string(want_written), &pulse);
  }
  if (status.wr_err != pulse.expect.status_wr_err) {
    error(cycle, "status_o.wr_err " + std::to_string(status.wr_err) + ", expected " +
                     std::to_string(pulse.expect.status_wr_err), &pulse);
  }
  if (status.written && status.wr_err) error(cycle, "status_o written and wr_err both set", &pulse);
  if ((status.written || status.wr_err) && !status_b_seen) {
    error(cycle, "status_o reports a status write but no B response reached its address", &pulse);
  }
  if (status.written && status_b_seen && status_b_cycle >= cycle) {
    error(cycle, "status write answered after the pulse ended", &pulse);
  }
  if (pulse.version != nullptr && !pulse.expect.status_base_bad) {
    const uint64_t status_base = pulse.desc.status_base;
    if (status.written) {
      const StatusRec in_memory = host_.read_status(status_base);
      if (in_memory != rec) {
        error(cycle, "status record in memory differs from status_o: memory tag " +
                         hex(in_memory.tag) + " flags " + hex(in_memory.flags) + " count " +
                         std::to_string(in_memory.pulse_count) + " abort " +
                         std::to_string(in_memory.abort_index) + " sat " +
                         std::to_string(in_memory.sat_count), &pulse);
      }
    } else if (!host_.status_is_canary(status_base)) {
      error(cycle, "status record in memory changed though status_o says it was not written",
            &pulse);
    }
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
  const uint64_t cycle = pulse.end_cycle;
  const uint32_t sat = pulse.armed ? std::min<uint32_t>(model_.sat_count(), kCountMax) : 0;
  if (rec.sat_count != sat) {
    error(cycle, "sat_count " + std::to_string(rec.sat_count) + ", model " + std::to_string(sat),
          &pulse);
  }
  if (((rec.flags & kFlagSaturated) != 0) != (sat > 0)) {
    error(cycle, "saturated flag does not match a model sat_count of " + std::to_string(sat),
          &pulse);
  }
  if (!pulse.snap_taken) return;
  const kudu::Descriptor& desc = pulse.desc;
  const uint32_t n_all = desc.n_all();
  const bool aborted = (rec.flags & kFlagAborted) != 0;
  const uint64_t bases[2] = {desc.ucap_base, desc.vcap_base};
  const std::vector<uint64_t>* snaps[2] = {&pulse.ucap, &pulse.vcap};
  const char* names[2] = {"u", "v"};
  for (int buffer = 0; buffer < 2; ++buffer) {
    // A buffer beyond the memory model (an align_err case) cannot be written.
    if (!host_.in_memory(bases[buffer], 8ull * (n_all + kCaptureMargin))) continue;
    // Only words the host prepared can be judged (a rejected descriptor may
    // name lengths far beyond its buffer).
    const uint64_t judged = std::min<uint64_t>(n_all + kCaptureMargin,
                                               host_.canary_words(bases[buffer]));
    if (judged < n_all + kCaptureMargin && pulse.armed) {
      error(cycle, std::string("case error: ") + names[buffer] + " buffer smaller than the pulse",
            &pulse);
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
    // An abort discards only what still waits in the capture FIFO: every sample
    // pushed before it is written, or among the last 16 (plus the one whose
    // update met the abort).
    const int64_t abort_index = pulse.status.rec.abort_index;
    if (aborted && first_gap >= 0 && first_gap < abort_index - kCaptureFifoDepth - 1) {
      error(cycle, std::string("capture ") + names[buffer] + " stops at sample " +
                       std::to_string(first_gap) + ", more than the capture FIFO's " +
                       std::to_string(kCaptureFifoDepth) + " before abort_index " +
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
  if (obs.dac != out.dac) {
    mismatch("DAC at dac_update_o (cycle " + std::to_string(obs.update_cycle) + ") expected " +
             cplx_str(out.dac) + " got " + cplx_str(obs.dac));
  }
  if (obs.emu_v != out.emu_v) {
    mismatch("emu_v expected " + cplx_str(out.emu_v) + " got " + cplx_str(obs.emu_v));
  }
  if (next.emu_if != out.emu_if_next) {
    mismatch("emu_if_o at the next tick expected " + std::to_string(out.emu_if_next) + " got " +
             std::to_string(next.emu_if));
  }
  const bool running = out.index >= 0 && !out.aborted;
  if (running) {
    ++samples_checked_;
    const int want = role_phase(out.role);
    if (obs.phase_mid != want) {
      // The last sample before an abort may see the abort before mid-sample.
      const bool cut_next = pulse != nullptr && (pulse->status.rec.flags & kFlagAborted) != 0 &&
                            out.index + 1 == pulse->status.rec.abort_index &&
                            !run_phase(obs.phase_mid);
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
      // The version a pulse runs is known only from its status: wait for it.
      if (!pulse.ended) return;
      pulse.marker_passed = true;
      current_ = &pulse;
      if (pulse.ran) {
        if (model_.pulse_running()) {
          error(pulse.trig_cycle, "pulse triggered while the model still runs the last one",
                &pulse);
        } else {
          model_.arm_pulse(pulse.desc, pulse.tables,
                           static_cast<int>(std::max<uint32_t>(1, pulse.start_delay)));
          if ((pulse.status.rec.flags & kFlagAborted) != 0) {
            model_.abort_from(pulse.status.rec.abort_index);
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

}  // namespace kudu_tb
