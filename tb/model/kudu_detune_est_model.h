// Bit-true reference model of kudu_detune_est, the detuning and half-bandwidth
// estimator on kudu_llrf's monitor port, written from its specification.
#pragma once

#include <cstdint>

namespace kudu_detune_est {

constexpr int kDataW = 18;
constexpr int kMagW = 36;        // P = |v|^2, LSB 2^-34
constexpr int kAngW = 32;        // E format
constexpr int kLnW = 31;         // ln P, LSB 2^-26
constexpr int kCordW = 42;       // vectoring registers
constexpr int kCordFrac = 38;
constexpr int kCordSteps = 36;
constexpr int kEstLatency = 96;  // mon_valid_i to est_valid_o
constexpr int kMinSpacing = 100; // fewest cycles between two accepted samples
constexpr int kDoneLatency = 600;  // last sample's mon_valid_i to done_o
constexpr int kCountW = 13;
constexpr int kCounterW = 16;
constexpr int kIndexW = 16;
constexpr int kCfgBits = 69;
constexpr int kCfgWords = (kCfgBits + 31) / 32;
constexpr int kResBits = 393;
constexpr int kResWords = (kResBits + 31) / 32;

// Field widths of the record's sums (section 5).
constexpr int kSumJW = 23, kSumJJW = 35, kSumLW = 43, kSumJLW = 54, kSumDW = 44, kSumJDW = 55;

// cfg_t of section 4.
struct Cfg {
  uint64_t mag_min_sq = 0;  // 36 bits
  uint32_t fit_skip = 0;    // 16 bits
  uint32_t fit_len = 0;     // 16 bits
  bool lag2 = false;
  bool operator==(const Cfg& other) const {
    return mag_min_sq == other.mag_min_sq && fit_skip == other.fit_skip && fit_len == other.fit_len &&
           lag2 == other.lag2;
  }
  bool operator!=(const Cfg& other) const { return !(*this == other); }
};
// cfg_t as 32-bit words, bit 0 of word 0 the struct's bit 0.
void pack_cfg(const Cfg& cfg, uint32_t words[kCfgWords]);
Cfg unpack_cfg(const uint32_t words[kCfgWords]);

// The constant tables of section 6, from their formulas in double precision.
struct Tables {
  int64_t atan[kCordSteps];   // round(atan(2^-s) * 2^38)
  int hyp_shift[kCordSteps];  // 2, 3, 4, 4, 5, ..., 13, 13, 14, ..., 35
  int64_t atanh[kCordSteps];  // round(atanh(2^-hyp_shift[s]) * 2^38)
  int64_t ln2;                // round(ln 2 * 2^38)
};
const Tables& tables();

// Arithmetic of section 5.
__int128 round_half_up(__int128 value, int shift);
__int128 floor_div(__int128 num, __int128 den);  // den > 0
__int128 rdiv(__int128 num, __int128 den);       // floor((2 num + den) / (2 den)), den > 0
int64_t sat32(__int128 value, bool* clipped);
int64_t sign_extend(uint64_t raw, int width);

// Section 6.3: Delta omega_k T from w = v_k conj(v_(k-L)), w_re >= 0 or the clamp.
// sat reports the clamp. Only for a sample with a predecessor.
int64_t angle(int64_t w_re, int64_t w_im, bool lag2, bool* sat);
// Section 6.4: ln P, LSB 2^-26 (0 for P = 0).
uint64_t log_mag(uint64_t mag_sq);
// Largest |x|, |y| or |z| inside either vectoring since the last call (the 42-bit check).
int64_t take_cordic_peak();

// One monitor sample on the block's inputs.
struct MonIn {
  int64_t v_re = 0, v_im = 0;  // signed 18
  uint32_t index = 0;
  int phase = 0;
  bool first = false, last = false;
};

// The per-sample outputs of one accepted sample (section 3).
struct Est {
  uint32_t index = 0;
  int phase = 0;
  uint32_t j = 0;
  int64_t dw = 0;
  uint64_t ln = 0;
  uint64_t mag_sq = 0;
  bool masked = false, sat = false, fit = false;
  // Not on the outputs: what the checks and the double-precision reference need.
  bool has_pred = false, in_window = false, pulse_start = false;
  int64_t w_re = 0, w_im = 0;
  uint64_t pred_mag_sq = 0;
};

// The fit sums (section 5) and the window counts (section 6.6).
struct Sums {
  uint32_t n = 0;
  uint64_t s_j = 0, s_jj = 0, s_l = 0, s_jl = 0;
  int64_t s_d = 0;
  __int128 s_jd = 0;
  uint32_t n_masked = 0, n_sat = 0;
};

// res_t of section 7.
struct Record {
  bool fit_ok = false, wh_sat = false, start_sat = false, slope_sat = false;
  uint32_t n_fit = 0, n_masked = 0, n_sat = 0;
  int64_t w_half_t = 0, dw_start = 0, dw_slope = 0;
  uint64_t sum_j = 0, sum_jj = 0, sum_l = 0, sum_jl = 0;
  int64_t sum_d = 0;
  __int128 sum_jd = 0;
  bool operator==(const Record& other) const;
  bool operator!=(const Record& other) const { return !(*this == other); }
};
void pack_record(const Record& rec, uint32_t words[kResWords]);
Record unpack_record(const uint32_t words[kResWords]);
// The per-pulse solve of section 7 from a snapshot of the sums.
Record solve(const Sums& sums);

// What one monitor valid does.
struct SampleResult {
  bool accepted = false;
  Est est;
  long est_cycle = 0;       // est_valid_o cycle (c0 + 96)
  bool solved = false;      // a record comes at rec_cycle
  bool lost = false;        // a last sample found the solver busy
  Record rec;
  long rec_cycle = 0;       // done_o cycle (c0 + 600)
};

// Sample-level model with the cycle rules of sections 4, 6.1 and 7. The harness
// calls boundary() in the cycle of boundary_i (after sample() of that cycle, so
// the sample keeps the old set), load_active() in the first cycle after reset,
// and sample() for every mon_valid_i with its cycle.
class Model {
 public:
  explicit Model(int max_samples = 4096) : max_samples_(max_samples) { reset(); }
  void reset();
  void load_active(const Cfg& cfg) { active_ = cfg; }
  void boundary(const Cfg& cfg);
  SampleResult sample(long cycle, const MonIn& in);

  const Cfg& active() const { return active_; }
  const Sums& sums() const { return sums_; }
  uint32_t drop_count() const { return drop_count_; }
  uint32_t lost_count() const { return lost_count_; }

 private:
  int max_samples_;
  Cfg active_{};
  bool any_accepted_ = false;
  long last_accept_ = 0;
  bool first_after_reset_ = true;
  bool boundary_pending_ = false;
  uint32_t prev_index_ = 0;
  int chain_ = 0;
  int64_t hist_re_[2] = {}, hist_im_[2] = {};
  uint64_t hist_mag_[2] = {};
  bool base_valid_ = false;
  uint32_t base_ = 0;
  Sums sums_{};
  long solver_busy_until_ = -1;
  uint32_t drop_count_ = 0, lost_count_ = 0;
};

}  // namespace kudu_detune_est
