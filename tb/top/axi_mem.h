// AXI4 slave memory model for the kudu-llrf harness: seeded random latency and
// backpressure, in-order responses, error and stall injection, and a checker of
// the master's side of the protocol (specification section 9) every cycle.
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

namespace kudu_tb {

// What the master drives in one cycle.
struct AxiMasterOut {
  bool aw_valid = false;
  uint32_t aw_id = 0, aw_addr = 0, aw_len = 0, aw_size = 0, aw_burst = 0, aw_lock = 0;
  uint32_t aw_cache = 0, aw_prot = 0, aw_qos = 0;
  bool w_valid = false;
  uint64_t w_data = 0;
  uint32_t w_strb = 0;
  bool w_last = false;
  bool b_ready = false;
  bool ar_valid = false;
  uint32_t ar_id = 0, ar_addr = 0, ar_len = 0, ar_size = 0, ar_burst = 0, ar_lock = 0;
  uint32_t ar_cache = 0, ar_prot = 0, ar_qos = 0;
  bool r_ready = false;
};

// What the slave drives in one cycle.
struct AxiSlaveOut {
  bool aw_ready = false;
  bool w_ready = false;
  bool b_valid = false;
  uint32_t b_id = 0, b_resp = 0;
  bool ar_ready = false;
  bool r_valid = false;
  uint32_t r_id = 0;
  uint64_t r_data = 0;
  uint32_t r_resp = 0;
  bool r_last = false;
};

// Random timing of the slave; every probability is per cycle.
struct AxiTiming {
  double ar_ready_prob = 0.6;
  double aw_ready_prob = 0.6;
  double w_ready_prob = 0.75;
  double r_valid_prob = 0.75;  // a beat that is due is shown in this cycle
  double b_valid_prob = 0.75;
  int r_latency_min = 2;       // AR handshake to first R beat, cycles
  int r_latency_max = 24;
  int b_latency_min = 1;       // last W beat to B, cycles
  int b_latency_max = 16;
};

// One handshake the harness may want to act on.
struct AxiEvent {
  enum Kind { ArAccept, RBeat, AwAccept, WBeat, BResp } kind;
  uint64_t cycle;
  uint64_t addr;   // burst start (Ar, Aw, B) or beat address (R, W)
  uint32_t len;    // AxLEN of the burst
  uint32_t resp;   // R and B
  bool last;
  uint64_t data = 0;   // R and W beats: the word on the bus
  uint64_t shown = 0;  // W beats: the first cycle WVALID showed this beat
};

class AxiMem {
 public:
  static constexpr uint32_t kRespOkay = 0;
  static constexpr uint32_t kRespSlvErr = 2;

  AxiMem(uint64_t size_bytes, uint32_t seed, int burst_len);

  // Backdoor access for the host model (no bus timing).
  uint64_t peek(uint64_t addr) const;
  void poke(uint64_t addr, uint64_t data);
  uint64_t size_bytes() const { return words_.size() * 8; }

  AxiTiming& timing() { return timing_; }
  void set_attrs(uint32_t rd_cache, uint32_t rd_prot, uint32_t wr_cache, uint32_t wr_prot);
  // Addresses where a 16-beat descriptor burst is legal (spec 5.1), all others
  // are held to BURST_LEN.
  void add_descriptor_addr(uint64_t addr) { desc_addrs_.insert(addr); }
  // Writes are legal only inside these windows.
  void allow_writes(uint64_t lo, uint64_t hi) { write_windows_.push_back({lo, hi}); }

  // Fault injection. Ranges are byte addresses [lo, hi).
  void add_read_error(uint64_t lo, uint64_t hi) { read_errors_.push_back({lo, hi}); }
  void add_write_error(uint64_t lo, uint64_t hi) { write_errors_.push_back({lo, hi}); }
  void add_read_xor(uint64_t addr, uint64_t mask) { read_xor_.push_back({addr, mask}); }
  void clear_faults();
  // No R beat is shown in [from, from + cycles); AR is still accepted.
  void stall_r(uint64_t from, uint64_t cycles) { r_stall_from_ = from; r_stall_to_ = from + cycles; }
  // AW and W ready low in [from, from + cycles).
  void stall_w(uint64_t from, uint64_t cycles) { w_stall_from_ = from; w_stall_to_ = from + cycles; }
  // AWREADY alone low in [from, from + cycles); W is ready as usual.
  void stall_aw(uint64_t from, uint64_t cycles) {
    aw_stall_from_ = from;
    aw_stall_to_ = from + cycles;
  }
  // WREADY alone low in [from, from + cycles), one window of several; AW is ready as usual.
  void stall_wready(uint64_t from, uint64_t cycles) {
    wready_stalls_.push_back({from, from + cycles});
  }
  // No B response is shown in [from, from + cycles); AW and W still flow.
  void stall_b(uint64_t from, uint64_t cycles) { b_stall_from_ = from; b_stall_to_ = from + cycles; }
  // The beat of whichever of these addresses comes back last is held until
  // the given cycle (the R channel stalls behind it, in order).
  void hold_last_of(const std::vector<uint64_t>& addrs, uint64_t until);

  // The block's reset also resets the memory side: drop everything in flight.
  void reset();

  // Per cycle: drive() before the clock's rising edge is evaluated, observe()
  // with the master's outputs of the same cycle.
  const AxiSlaveOut& drive(uint64_t cycle);
  void observe(uint64_t cycle, const AxiMasterOut& master, bool in_reset);

  // Handshakes of the last observed cycle.
  const std::vector<AxiEvent>& events() const { return events_; }
  const std::vector<std::string>& violations() const { return violations_; }
  int violation_count() const { return violation_count_; }
  int reads_outstanding() const { return static_cast<int>(rd_q_.size()); }
  int writes_outstanding() const { return writes_outstanding_; }
  bool idle() const { return rd_q_.empty() && writes_outstanding_ == 0 && w_pending_.empty(); }
  uint64_t read_bursts_at(uint64_t addr) const;  // AR count with this start address
  uint64_t ar_total() const { return ar_total_; }
  uint64_t aw_total() const { return aw_total_; }
  int max_reads_outstanding() const { return max_rd_out_; }
  int max_writes_outstanding() const { return max_wr_out_; }

 private:
  struct Range {
    uint64_t lo, hi;
  };
  struct XorRule {
    uint64_t addr, mask;
  };
  struct ReadBurst {
    uint64_t addr;
    uint32_t len;
    uint32_t beat = 0;
    uint64_t due;
  };
  struct WriteBurst {
    uint64_t addr;
    uint32_t len;
    uint32_t beats = 0;
    bool error = false;
  };
  struct BPending {
    uint64_t addr;
    uint32_t len;
    uint32_t resp;
    uint64_t due;
  };
  struct WBeat {
    uint64_t data;
    bool last;
    uint64_t cycle;  // of its handshake
    uint64_t shown;  // first cycle on the bus
  };

  void fail(uint64_t cycle, const std::string& what);
  bool chance(double prob);
  int uniform(int lo, int hi);
  bool in_ranges(const std::vector<Range>& ranges, uint64_t lo, uint64_t hi) const;
  bool inside_windows(uint64_t lo, uint64_t hi) const;
  void check_ax(uint64_t cycle, const char* chan, uint32_t id, uint32_t addr, uint32_t len,
                uint32_t size, uint32_t burst, uint32_t lock, uint32_t cache, uint32_t prot,
                uint32_t qos, uint32_t want_cache, uint32_t want_prot, bool is_read);
  void match_writes(uint64_t cycle);

  std::vector<uint64_t> words_;
  std::mt19937_64 rng_;
  int burst_len_;
  AxiTiming timing_;
  uint32_t rd_cache_ = 0, rd_prot_ = 0, wr_cache_ = 0, wr_prot_ = 0;
  std::set<uint64_t> desc_addrs_;
  std::vector<Range> write_windows_;
  std::vector<Range> read_errors_, write_errors_;
  std::vector<XorRule> read_xor_;
  uint64_t r_stall_from_ = 0, r_stall_to_ = 0, w_stall_from_ = 0, w_stall_to_ = 0;
  uint64_t aw_stall_from_ = 0, aw_stall_to_ = 0;
  uint64_t b_stall_from_ = 0, b_stall_to_ = 0;
  std::vector<Range> wready_stalls_;
  std::set<uint64_t> hold_addrs_;
  size_t hold_returned_ = 0;
  uint64_t hold_until_ = 0;

  std::deque<ReadBurst> rd_q_;
  std::deque<WriteBurst> aw_q_;     // accepted, data not complete
  std::deque<WBeat> w_pending_;     // W beats ahead of their AW
  std::deque<BPending> b_q_;
  int writes_outstanding_ = 0;      // AW accepted, B not yet taken
  int max_rd_out_ = 0, max_wr_out_ = 0;

  AxiSlaveOut out_;
  bool r_shown_ = false, b_shown_ = false;
  AxiMasterOut prev_;
  bool prev_valid_ = false;
  bool prev_aw_hs_ = false, prev_w_hs_ = false, prev_ar_hs_ = false;
  uint64_t w_shown_ = 0;  // first cycle the W beat now on the bus was shown

  std::vector<AxiEvent> events_;
  std::vector<std::string> violations_;
  int violation_count_ = 0;
  std::map<uint64_t, uint64_t> ar_counts_;
  uint64_t ar_total_ = 0, aw_total_ = 0;
};

}  // namespace kudu_tb
