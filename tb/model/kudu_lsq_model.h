// Bit-true model of kudu_lsq, the least-squares accumulator, cycle by cycle:
// pulse and range rules, rows, base functions, exact sums and the done timing.
// Written from the specification (doc/kudu_lsq.rst) alone.
#pragma once

#include <cstdint>
#include <deque>

namespace kudu_lsq {

constexpr int kDataW = 18;
constexpr int kMaxOrder = 3;
constexpr int kNumPairs = 6;
constexpr int kBaseFrac = 17;
constexpr int kMaxShift = 12;
constexpr int kMaxRows = 4095;
constexpr int kRowBusy = 104;
constexpr int kSumW0 = 49;
constexpr int kSumW1 = 65;
constexpr int kSumW2 = 82;
constexpr int kCfgBits = 40;
constexpr int kRecordBits = 1768;
constexpr int kRecordWords = (kRecordBits + 31) / 32;
constexpr int kCloseToDone = 3;  // done at least this many cycles after the close

enum RangeSel { kRangeDecay = 0, kRangeFill = 1, kRangeFlattop = 2, kRangeWindow = 3 };

// lsq_cfg_t (section 4.1).
struct Cfg {
  bool enable = false;
  int range_sel = 0;
  int u_lag = 0;
  int base_shift = 0;  // raw 4 bits
  uint32_t win_start = 0;
  uint32_t win_len = 0;
  bool operator==(const Cfg& other) const {
    return enable == other.enable && range_sel == other.range_sel && u_lag == other.u_lag &&
           base_shift == other.base_shift && win_start == other.win_start && win_len == other.win_len;
  }
  bool operator!=(const Cfg& other) const { return !(*this == other); }
};
uint64_t pack_cfg(const Cfg& cfg);
Cfg unpack_cfg(uint64_t bits);

// lsq_record_t (section 4.2); sums as exact integers.
struct Record {
  bool aborted = false, row_limit = false, seq_err = false, overrun = false, base_clip = false;
  int range_sel = 0, u_lag = 0, base_shift = 0;
  int rows = 0;
  int first_index = 0;
  __int128 zz_p[kMaxOrder + 1] = {};
  __int128 zz_pp[kNumPairs] = {};
  __int128 zz_q[kMaxOrder + 1] = {};
  __int128 zz_r[kMaxOrder + 1] = {};
  __int128 zv_x[kMaxOrder + 1] = {};
  __int128 zz_u = 0, zv_s = 0, zv_g = 0, zv_h = 0;
  bool operator==(const Record& other) const;
  bool operator!=(const Record& other) const { return !(*this == other); }
};
// Packs into kRecordWords 32-bit words, bit 0 of word 0 the record's bit 0.
void pack_record(const Record& rec, uint32_t words[kRecordWords]);
Record unpack_record(const uint32_t words[kRecordWords]);
// Pair index m(i, j) of 4.2 for 1 <= i <= j <= 3.
int pair_index(int i, int j);
// Base functions b_0 .. b_L of section 5.2 for position n and raw shift; *clip when n > 2^s - 1.
void base_functions(int n, int base_shift, int order, int64_t b[kMaxOrder + 1], bool* clip);

// One monitor sample.
struct Sample {
  bool valid = false;
  int64_t u_re = 0, u_im = 0, v_re = 0, v_im = 0;
  int index = 0;
  int phase = 0;
  bool first = false, last = false;
};

struct CycleIn {
  Cfg shadow;          // cfg_i
  bool boundary = false;
  bool busy = true;    // busy_i
  Sample mon;
};

struct CycleOut {
  bool done = false;   // done_o in this cycle
  Record record;       // record_o in this cycle
  Cfg active;          // active_o in this cycle
};

class Model {
 public:
  explicit Model(int poly_order);
  // As after rst_ni: active set, record and every pulse state zero, nothing waiting.
  void reset();
  // One clock cycle: returns the outputs of this cycle (from earlier cycles' inputs),
  // then takes this cycle's inputs.
  CycleOut cycle(const CycleIn& in);

  long now() const { return now_; }
  bool pulse_open() const { return open_; }
  int closes() const { return closes_; }
  const Cfg& active() const { return active_; }

 private:
  struct Pending {
    long done_cycle;
    Record record;
  };
  bool dp_busy(long cycle) const { return have_row_ && cycle >= last_row_ + 1 && cycle <= last_row_ + kRowBusy; }
  void open_pulse();
  void accumulate(const Sample& cur, int n);
  void close(long cycle, bool aborted);

  int order_;
  long now_ = 0;
  Cfg active_;
  Record record_;         // on record_o
  bool open_ = false;
  bool started_ = false;  // the range has its first row
  Record pulse_;          // the open pulse's sums, flags and counts
  Sample prev_;
  bool have_row_ = false;
  long last_row_ = 0;     // r: the last accumulated row's valid cycle
  bool busy_prev_ = false;
  int closes_ = 0;
  std::deque<Pending> pending_;
};

}  // namespace kudu_lsq
