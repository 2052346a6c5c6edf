// AXI4 slave memory model of the kudu-llrf harness (see axi_mem.h).
#include "axi_mem.h"

#include <cstdio>

namespace kudu_tb {

namespace {
constexpr uint64_t kPage = 4096;     // AXI bursts never cross a 4 KB boundary
constexpr uint32_t kSize8Bytes = 3;  // AxSIZE for 64-bit beats
constexpr uint32_t kBurstIncr = 1;
constexpr uint32_t kDescBeats = 16;  // the descriptor is one 16-beat burst
constexpr int kMaxOutstanding = 4;   // per direction
constexpr size_t kMaxKeptMessages = 40;
}  // namespace

AxiMem::AxiMem(uint64_t size_bytes, uint32_t seed, int burst_len)
    : words_(size_bytes / 8, 0), rng_(seed), burst_len_(burst_len) {}

uint64_t AxiMem::peek(uint64_t addr) const {
  const uint64_t index = addr / 8;
  return index < words_.size() ? words_[index] : 0;
}

void AxiMem::poke(uint64_t addr, uint64_t data) {
  const uint64_t index = addr / 8;
  if (index < words_.size()) words_[index] = data;
}

void AxiMem::set_attrs(uint32_t rd_cache, uint32_t rd_prot, uint32_t wr_cache, uint32_t wr_prot) {
  rd_cache_ = rd_cache;
  rd_prot_ = rd_prot;
  wr_cache_ = wr_cache;
  wr_prot_ = wr_prot;
}

void AxiMem::clear_faults() {
  read_errors_.clear();
  write_errors_.clear();
  read_xor_.clear();
  r_stall_from_ = r_stall_to_ = 0;
  w_stall_from_ = w_stall_to_ = 0;
  aw_stall_from_ = aw_stall_to_ = 0;
  b_stall_from_ = b_stall_to_ = 0;
  wready_stalls_.clear();
  hold_addrs_.clear();
  hold_returned_ = 0;
  hold_until_ = 0;
}

void AxiMem::hold_last_of(const std::vector<uint64_t>& addrs, uint64_t until) {
  hold_addrs_ = std::set<uint64_t>(addrs.begin(), addrs.end());
  hold_returned_ = 0;
  hold_until_ = until;
}

void AxiMem::reset() {
  rd_q_.clear();
  aw_q_.clear();
  w_pending_.clear();
  b_q_.clear();
  writes_outstanding_ = 0;
  r_shown_ = false;
  b_shown_ = false;
  prev_valid_ = false;
  out_ = AxiSlaveOut{};
}

uint64_t AxiMem::read_bursts_at(uint64_t addr) const {
  const auto found = ar_counts_.find(addr);
  return found == ar_counts_.end() ? 0 : found->second;
}

void AxiMem::fail(uint64_t cycle, const std::string& what) {
  ++violation_count_;
  if (violations_.size() < kMaxKeptMessages) {
    violations_.push_back("cycle " + std::to_string(cycle) + ": " + what);
  }
}

bool AxiMem::chance(double prob) {
  if (prob >= 1.0) return true;
  if (prob <= 0.0) return false;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < prob;
}

int AxiMem::uniform(int lo, int hi) {
  if (hi <= lo) return lo;
  return std::uniform_int_distribution<int>(lo, hi)(rng_);
}

bool AxiMem::in_ranges(const std::vector<Range>& ranges, uint64_t lo, uint64_t hi) const {
  for (const Range& range : ranges) {
    if (lo < range.hi && range.lo < hi) return true;
  }
  return false;
}

bool AxiMem::inside_windows(uint64_t lo, uint64_t hi) const {
  for (const Range& window : write_windows_) {
    if (lo >= window.lo && hi <= window.hi) return true;
  }
  return false;
}

const AxiSlaveOut& AxiMem::drive(uint64_t cycle) {
  const bool w_stalled = cycle >= w_stall_from_ && cycle < w_stall_to_;
  const bool aw_stalled = w_stalled || (cycle >= aw_stall_from_ && cycle < aw_stall_to_);
  out_.ar_ready = chance(timing_.ar_ready_prob);
  out_.aw_ready = !aw_stalled && chance(timing_.aw_ready_prob);
  const bool wready_stalled = in_ranges(wready_stalls_, cycle, cycle + 1);
  out_.w_ready = !w_stalled && !wready_stalled && chance(timing_.w_ready_prob);

  // A beat once shown stays, payload unchanged, until it is taken.
  if (!r_shown_) {
    out_.r_valid = false;
    if (!rd_q_.empty()) {
      const ReadBurst& burst = rd_q_.front();
      const uint64_t addr = burst.addr + 8ull * burst.beat;
      const bool stalled = cycle >= r_stall_from_ && cycle < r_stall_to_;
      const bool held = hold_addrs_.count(addr) != 0 &&
                        hold_returned_ + 1 == hold_addrs_.size() && cycle < hold_until_;
      if (cycle >= burst.due && !stalled && !held && chance(timing_.r_valid_prob)) {
        // Memory is read now, when the beat is returned, so host writes that
        // landed since the AR are seen (the descriptor tag protocol needs this).
        uint64_t data = peek(addr);
        for (const XorRule& rule : read_xor_) {
          if (rule.addr == addr) data ^= rule.mask;
        }
        out_.r_valid = true;
        out_.r_id = 0;
        out_.r_data = data;
        out_.r_resp = in_ranges(read_errors_, addr, addr + 8) ? kRespSlvErr : kRespOkay;
        out_.r_last = burst.beat == burst.len;
        r_shown_ = true;
      }
    }
  }
  if (!b_shown_) {
    out_.b_valid = false;
    const bool b_stalled = cycle >= b_stall_from_ && cycle < b_stall_to_;
    if (!b_q_.empty() && cycle >= b_q_.front().due && !b_stalled && chance(timing_.b_valid_prob)) {
      out_.b_valid = true;
      out_.b_id = 0;
      out_.b_resp = b_q_.front().resp;
      b_shown_ = true;
    }
  }
  return out_;
}

void AxiMem::check_ax(uint64_t cycle, const char* chan, uint32_t id, uint32_t addr, uint32_t len,
                      uint32_t size, uint32_t burst, uint32_t lock, uint32_t cache, uint32_t prot,
                      uint32_t qos, uint32_t want_cache, uint32_t want_prot, bool is_read) {
  char text[200];
  const uint64_t beats = len + 1ull;
  auto report = [&](const char* what) {
    std::snprintf(text, sizeof text, "%s addr=0x%08x len=%u: %s", chan, addr, len, what);
    fail(cycle, text);
  };
  if (id != 0) report("ID is not 0");
  if (size != kSize8Bytes) report("AxSIZE is not 3 (8 bytes)");
  if (burst != kBurstIncr) report("burst type is not INCR");
  if (lock != 0) report("AxLOCK set");
  if (qos != 0) report("AxQOS not 0");
  if (cache != want_cache) report("AxCACHE differs from cfg_i at the trigger");
  if (prot != want_prot) report("AxPROT differs from cfg_i at the trigger");
  if (addr % 8 != 0) report("address not 8-byte aligned");
  if ((addr % kPage) + beats * 8 > kPage) report("burst crosses a 4 KB boundary");
  const bool is_desc = is_read && desc_addrs_.count(addr) != 0;
  if (is_desc) {
    if (beats != kDescBeats) report("descriptor not read as one 16-beat burst");
  } else if (beats > static_cast<uint64_t>(burst_len_)) {
    report("burst longer than BURST_LEN");
  }
  if (static_cast<uint64_t>(addr) + beats * 8 > size_bytes()) report("burst outside the memory");
}

void AxiMem::match_writes(uint64_t cycle) {
  while (!w_pending_.empty() && !aw_q_.empty()) {
    WriteBurst& burst = aw_q_.front();
    const WBeat beat = w_pending_.front();
    w_pending_.pop_front();
    const uint64_t addr = burst.addr + 8ull * burst.beats;
    const bool want_last = burst.beats == burst.len;
    if (beat.last != want_last) {
      fail(cycle, "WLAST " + std::string(beat.last ? "set before" : "missing on") +
                      " the last beat of the burst at 0x" + std::to_string(burst.addr));
    }
    // A slave answering SLVERR drops the data: the buffer keeps what it had.
    if (!burst.error) poke(addr, beat.data);
    events_.push_back(
        {AxiEvent::WBeat, beat.cycle, addr, burst.len, 0, beat.last, beat.data, beat.shown});
    ++burst.beats;
    if (burst.beats == burst.len + 1) {
      const uint32_t resp = burst.error ? kRespSlvErr : kRespOkay;
      const uint64_t due = cycle + uniform(timing_.b_latency_min, timing_.b_latency_max);
      b_q_.push_back({burst.addr, burst.len, resp, due});
      aw_q_.pop_front();
    }
  }
}

void AxiMem::observe(uint64_t cycle, const AxiMasterOut& master, bool in_reset) {
  events_.clear();
  if (in_reset) {
    prev_valid_ = false;
    return;
  }
  // The master must hold VALID and its payload until the handshake.
  if (prev_valid_) {
    if (prev_.ar_valid && !prev_ar_hs_) {
      if (!master.ar_valid) {
        fail(cycle, "ARVALID dropped before ARREADY");
      } else if (master.ar_addr != prev_.ar_addr || master.ar_len != prev_.ar_len ||
                 master.ar_size != prev_.ar_size || master.ar_burst != prev_.ar_burst ||
                 master.ar_id != prev_.ar_id || master.ar_cache != prev_.ar_cache ||
                 master.ar_prot != prev_.ar_prot) {
        fail(cycle, "AR payload changed while ARVALID waited for ARREADY");
      }
    }
    if (prev_.aw_valid && !prev_aw_hs_) {
      if (!master.aw_valid) {
        fail(cycle, "AWVALID dropped before AWREADY");
      } else if (master.aw_addr != prev_.aw_addr || master.aw_len != prev_.aw_len ||
                 master.aw_size != prev_.aw_size || master.aw_burst != prev_.aw_burst ||
                 master.aw_id != prev_.aw_id || master.aw_cache != prev_.aw_cache ||
                 master.aw_prot != prev_.aw_prot) {
        fail(cycle, "AW payload changed while AWVALID waited for AWREADY");
      }
    }
    if (prev_.w_valid && !prev_w_hs_) {
      if (!master.w_valid) {
        fail(cycle, "WVALID dropped before WREADY");
      } else if (master.w_data != prev_.w_data || master.w_strb != prev_.w_strb ||
                 master.w_last != prev_.w_last) {
        fail(cycle, "W payload changed while WVALID waited for WREADY");
      }
    }
  }
  // Spec section 9: RREADY and BREADY are always high.
  if (!master.r_ready) fail(cycle, "RREADY low");
  if (!master.b_ready) fail(cycle, "BREADY low");

  const bool ar_hs = master.ar_valid && out_.ar_ready;
  const bool r_hs = out_.r_valid && master.r_ready;
  const bool aw_hs = master.aw_valid && out_.aw_ready;
  const bool w_hs = master.w_valid && out_.w_ready;
  const bool b_hs = out_.b_valid && master.b_ready;

  if (r_hs) {
    ReadBurst& burst = rd_q_.front();
    const uint64_t addr = burst.addr + 8ull * burst.beat;
    events_.push_back({AxiEvent::RBeat, cycle, addr, burst.len, out_.r_resp, out_.r_last,
                       out_.r_data});
    if (hold_addrs_.count(addr) != 0) ++hold_returned_;
    ++burst.beat;
    if (out_.r_last) rd_q_.pop_front();
    r_shown_ = false;
  }
  if (ar_hs) {
    check_ax(cycle, "AR", master.ar_id, master.ar_addr, master.ar_len, master.ar_size,
             master.ar_burst, master.ar_lock, master.ar_cache, master.ar_prot, master.ar_qos,
             rd_cache_, rd_prot_, true);
    const uint64_t due = cycle + uniform(timing_.r_latency_min, timing_.r_latency_max);
    rd_q_.push_back({master.ar_addr, master.ar_len, 0, due});
    ++ar_total_;
    ++ar_counts_[master.ar_addr];
    events_.push_back({AxiEvent::ArAccept, cycle, master.ar_addr, master.ar_len, 0, false});
    if (static_cast<int>(rd_q_.size()) > max_rd_out_) max_rd_out_ = static_cast<int>(rd_q_.size());
    if (static_cast<int>(rd_q_.size()) > kMaxOutstanding) {
      fail(cycle, "more than 4 read bursts outstanding");
    }
  }
  if (aw_hs) {
    check_ax(cycle, "AW", master.aw_id, master.aw_addr, master.aw_len, master.aw_size,
             master.aw_burst, master.aw_lock, master.aw_cache, master.aw_prot, master.aw_qos,
             wr_cache_, wr_prot_, false);
    const uint64_t lo = master.aw_addr;
    const uint64_t hi = lo + 8ull * (master.aw_len + 1);
    if (!inside_windows(lo, hi)) {
      char text[120];
      std::snprintf(text, sizeof text, "write burst 0x%08llx..0x%08llx outside every buffer",
                    static_cast<unsigned long long>(lo), static_cast<unsigned long long>(hi));
      fail(cycle, text);
    }
    aw_q_.push_back({lo, master.aw_len, 0, in_ranges(write_errors_, lo, hi)});
    ++writes_outstanding_;
    ++aw_total_;
    events_.push_back({AxiEvent::AwAccept, cycle, lo, master.aw_len, 0, false});
    if (writes_outstanding_ > max_wr_out_) max_wr_out_ = writes_outstanding_;
    if (writes_outstanding_ > kMaxOutstanding) fail(cycle, "more than 4 write bursts outstanding");
  }
  // A beat is new on the bus when WVALID rises or follows a handshake.
  const bool w_new = master.w_valid && !(prev_valid_ && prev_.w_valid && !prev_w_hs_);
  if (w_new) w_shown_ = cycle;
  if (w_hs) {
    if (master.w_strb != 0xff) fail(cycle, "write strobes not all set");
    w_pending_.push_back({master.w_data, master.w_last, cycle, w_shown_});
    // W ahead of its AW is legal AXI; it is matched when the AW arrives.
    if (w_pending_.size() > 64) fail(cycle, "W beats far ahead of any AW");
  }
  match_writes(cycle);
  if (b_hs) {
    const BPending& resp = b_q_.front();
    events_.push_back({AxiEvent::BResp, cycle, resp.addr, resp.len, resp.resp, true});
    b_q_.pop_front();
    --writes_outstanding_;
    b_shown_ = false;
  }

  prev_ = master;
  prev_valid_ = true;
  prev_ar_hs_ = ar_hs;
  prev_aw_hs_ = aw_hs;
  prev_w_hs_ = w_hs;
}

}  // namespace kudu_tb
