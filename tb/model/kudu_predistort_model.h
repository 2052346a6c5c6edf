// Bit-true reference model of kudu_predistort (klystron predistortion table),
// written from its specification; the unit test and the bench take every
// expected value from here.
#pragma once

#include <cstdint>
#include <deque>
#include <vector>

namespace kudu_pd {

constexpr int kFracW = 17;    // interpolation fraction bits (FracW)
constexpr int kLatency = 12;  // in_valid_i to out_valid_o
constexpr int kCountW = 16;   // sat_count_o width
constexpr uint32_t kCountMax = (1u << kCountW) - 1;

struct Params {
  int data_w = 18;  // DATA_W, N
  int depth = 256;  // DEPTH, entries per bank
  int log_depth() const;
};

struct Pair {
  int64_t re = 0;
  int64_t im = 0;
  bool operator==(const Pair& other) const { return re == other.re && im == other.im; }
  bool operator!=(const Pair& other) const { return !(*this == other); }
};

// Arithmetic of section 5: round half up on the exact integer, saturation to
// width bits (flagged), sign extension of a raw field.
__int128 round_half_up(__int128 value, int shift);
int64_t saturate(__int128 value, int width, bool* clipped);
int64_t sign_extend(uint64_t raw, int width);

// Section 5.1: s = ur^2 + ui^2 (unsigned, 2N bits), index j and fraction f.
uint64_t square_sum(const Pair& u);
struct Position {
  int index = 0;      // j
  uint32_t frac = 0;  // f, kFracW bits
  bool clamped = false;
};
Position position(uint64_t square, const Params& params);

// Section 5.2: P = (P_j * 2^F + f * (P_(j+1) - P_j) + 2^(F-1)) >> F per component.
Pair interpolate(const Pair& base, const Pair& next, uint32_t frac);

// Section 5.3: u' = sat_N(round(P * u, N - 3)); sat is the OR of both clips.
Pair correct(const Pair& corr, const Pair& u, int data_w, bool* sat);

// A bank's entries with a written mark each (RAM contents are not reset).
struct Bank {
  std::vector<Pair> entry;
  std::vector<bool> known;
};

// Sections 5.1 to 5.4 for one sample of a table (not bypassed, no zero follow):
// the corrected drive and its saturation. *defined is false when an entry the
// result depends on was never written.
Pair predistort(const Bank& bank, const Pair& u, const Params& params, bool* sat, bool* defined);

// Table entry raw code: [N-1:0] real, [2N-1:N] imaginary (tab_wr_data_i).
uint64_t pack_entry(const Pair& entry, int data_w);

// Cycle-accurate model of the whole block (sections 5.4, 5.5, 6, 7, 8): one
// step() per clock cycle with that cycle's inputs; out() gives the outputs as
// seen in the cycle after the last step (the registered outputs).
struct CycleIn {
  bool boundary = false;
  bool cfg_bypass = false;
  bool wr_valid = false;
  int wr_addr = 0;
  Pair wr_data;
  bool commit = false;
  bool in_valid = false;
  Pair in;
};

struct CycleOut {
  bool out_valid = false;
  Pair out;
  bool sat = false;
  bool sat_sticky = false;
  uint32_t sat_count = 0;
  int active_bank = 0;
  bool swap_pending = false;
  bool table_valid = false;
  // The sample delivered at this out_valid used only written entries (or none).
  bool defined = true;
};

// What the model decided for one sample, for the test's own bookkeeping.
struct SampleTrace {
  uint64_t in_cycle = 0;
  Pair in;
  int bank = 0;           // bank read in the read cycle
  bool bypass = false;    // the sample's bypass (cfg OR NOT table_valid)
  bool zero_follow = false;
  Pair delivered;
  bool sat = false;       // delivered sat (0 when bypassed or zero-followed)
  bool defined = true;
};

class Predistort {
 public:
  explicit Predistort(const Params& params);
  // rst_ni: pipeline, outputs, counters and bank state to their reset values;
  // the RAM contents stay as they are.
  void reset();
  void step(const CycleIn& in);
  const CycleOut& out() const { return out_; }
  uint64_t cycle() const { return cycle_; }
  // The sample delivered with the latest out_valid.
  const SampleTrace& last_delivered() const { return last_; }
  const Bank& bank(int which) const { return banks_[which]; }
  const Params& params() const { return params_; }

 private:
  struct InFlight {
    SampleTrace trace;
    bool read_done = false;
  };

  Params params_;
  Bank banks_[2];
  // Bank state of section 7, as visible in the current cycle.
  int active_ = 0;
  bool pending_ = false;
  bool table_valid_ = false;
  bool active_bypass_ = true;
  // Write registered in the previous cycle, applied in this one.
  bool wr_pending_ = false;
  int wr_addr_q_ = 0;
  Pair wr_data_q_;
  bool zero_prev_ = true;  // z(c-1)
  std::deque<InFlight> flight_;
  CycleOut out_;
  SampleTrace last_;
  uint64_t cycle_ = 0;
};

}  // namespace kudu_pd
