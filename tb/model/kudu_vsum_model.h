// Bit-true reference model of kudu_vsum, the eight-cavity vector-sum combiner,
// written from its specification: detection, calibration, exact sum, one rounding.
#pragma once

#include <cstdint>
#include <vector>

namespace kudu_vsum {

constexpr int kNumCh = 8;
constexpr int kCoefW = 20;     // Q3.17
constexpr int kCoefFrac = 17;
constexpr int kOffW = 18;      // Q1.17
constexpr int kOffFrac = 17;
constexpr int kSatCountW = 16;
constexpr int kLatency = 12;   // strobe to if_o and mon_valid_o
constexpr int kMinStrobeGap = 16;
constexpr int kCfgBits = 364;
constexpr int kCfgWords = (kCfgBits + 31) / 32;

struct Coef {
  int64_t re = 0;  // codes, sign-extended
  int64_t im = 0;
};

// One configuration set (vsum_cfg_t).
struct Set {
  uint32_t ch_en = 0;  // bit c enables channel c
  int64_t offset_re = 0;
  int64_t offset_im = 0;
  Coef coef[kNumCh];
  bool operator==(const Set& other) const;
  bool operator!=(const Set& other) const { return !(*this == other); }
};

// vsum_cfg_t as 32-bit words, bit 0 of word 0 the struct's bit 0.
void pack_cfg(const Set& set, uint32_t words[kCfgWords]);
Set unpack_cfg(const uint32_t words[kCfgWords]);

// Everything the block shows for one sample.
struct Sample {
  int phase = 0;             // IF phase p_n
  int64_t x[kNumCh] = {};    // the IF inputs
  int64_t ch_i[kNumCh] = {}; // detected I, before calibration
  int64_t ch_q[kNumCh] = {};
  __int128 s_re = 0, s_im = 0;  // exact sum, LSB 2^-(N+16)
  int64_t sum_i = 0, sum_q = 0; // rounded, saturated
  bool sat = false;             // the sample's saturation flag
  int64_t if_out = 0;           // up-converted output
};

// Per-strobe model. Cycle timing (latency, the boundary rule, the clear) is
// the harness's job; this keeps the state the specification names.
class Model {
 public:
  explicit Model(int data_w = 18);
  void reset();                         // phase 0 next, history 0, active set 0, flag and count 0
  void boundary(const Set& shadow) { active_ = shadow; }
  // One strobe with the eight IF samples; the active set of now applies.
  Sample strobe(const int64_t x[kNumCh]);
  // The sample's outputs appear: the flag and the count take it in.
  void account(const Sample& sample);
  void clear_sat() { sat_ = false; sat_count_ = 0; }

  const Set& active() const { return active_; }
  bool sat() const { return sat_; }
  int sat_count() const { return sat_count_; }
  int next_phase() const { return phase_; }
  int data_w() const { return data_w_; }

 private:
  int data_w_;
  Set active_{};
  int phase_ = 0;
  int64_t prev_[kNumCh] = {};
  bool sat_ = false;
  int sat_count_ = 0;
};

// Arithmetic of the specification (section 5), exposed for the benches.
int64_t neg_sat(int64_t value, int width);
int64_t sat_to(__int128 value, int width, bool* clipped);
__int128 round_half_up(__int128 value, int shift);
int64_t sign_extend(uint64_t raw, int width);
// Up-conversion of section 5.5 / kudu_llrf 6.6.
int64_t upconvert(int64_t sum_i, int64_t sum_q, int phase, int width);

}  // namespace kudu_vsum
