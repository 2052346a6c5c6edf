// Bit-true, cycle-true model of kudu_interlock (quench and field-limit
// interlock on kudu_llrf's monitor port), written from its specification.
#pragma once

#include <cstdint>
#include <deque>

namespace kudu_il {

constexpr int kDataW = 18;
constexpr int kMagW = 36;
constexpr int kRatioW = 18;
constexpr int kCountW = 8;
constexpr int kQuietW = 24;
constexpr int kIndexW = 16;
constexpr int kTripCountW = 16;
constexpr int kTripLatency = 4;
constexpr int kRatioSpacing = 3;
constexpr int kCfgBits = 240;
constexpr int kCfgWords = 8;  // 32-bit words of the packed configuration

enum Cause : int { kCauseNone = 0, kCauseField = 1, kCauseDrive = 2, kCauseDecay = 3, kCauseFall = 4 };
enum MonPhase : int { kMonNone = 0, kMonFill = 1, kMonFlattop = 2, kMonDecay = 3 };

// The configuration struct, field by field (formats of the specification, section 4).
struct Cfg {
  bool field_en = false;
  bool drive_en = false;
  bool decay_en = false;
  bool fall_en = false;
  uint64_t field_lim_sq = 0;   // 36 bits, LSB 2^-34
  uint64_t drive_lim_sq = 0;   // 36 bits
  uint64_t fall_drive_sq = 0;  // 36 bits
  uint64_t ratio_min_sq = 0;   // 36 bits
  uint32_t decay_ratio = 0;    // 18 bits, Q0.18
  uint32_t fall_ratio = 0;     // 18 bits
  uint32_t field_count = 0;    // 8 bits; 0 acts as 1
  uint32_t drive_count = 0;
  uint32_t decay_count = 0;
  uint32_t fall_count = 0;
  uint32_t clear_quiet = 0;  // 24 bits; 0 acts as 1

  bool operator==(const Cfg& other) const;
  bool operator!=(const Cfg& other) const { return !(*this == other); }
};

// Packs and unpacks the 240-bit struct, most significant field first, into
// 32-bit words with word 0 holding bits 31:0 (Verilator's wide-port layout).
void pack_cfg(const Cfg& cfg, uint32_t words[kCfgWords]);
Cfg unpack_cfg(const uint32_t words[kCfgWords]);

// The pins of one clock cycle, as the block sees them before the rising edge.
struct Inputs {
  bool boundary = false;
  bool mon_valid = false;
  int32_t u_i = 0, u_q = 0, v_i = 0, v_q = 0;  // signed 18-bit values
  uint32_t index = 0;                          // 16 bits
  int phase = kMonNone;                        // 2 bits
  bool first = false;
  bool clear = false;
  Cfg cfg;
};

// The outputs during a cycle (registered ones, and gone from the state).
struct Outputs {
  bool trip = false;
  int cause = kCauseNone;
  uint32_t index = 0;
  uint32_t count = 0;
  bool gone = false;
  Cfg active;
};

// What the compare stage decided in the last stepped cycle (for tests' intent checks).
struct CompareTrace {
  bool valid = false;
  bool restart = false;
  bool spaced = false;
  bool ratio_ok = false;
  bool hit[5] = {false, false, false, false, false};   // by cause code
  bool fire[5] = {false, false, false, false, false};  // by cause code
  int set_cause = kCauseNone;
  uint32_t index = 0;
  bool latch = false;
  bool release = false;
};

// |x|^2 of two signed 18-bit components, exact.
uint64_t mag_sq(int32_t re, int32_t im);
// The smallest integer T with P < T exactly when P * 2^18 < R * prev (ceil(R * prev / 2^18)).
uint64_t ratio_threshold(uint64_t prev, uint32_t ratio);

class Interlock {
 public:
  Interlock() { reset(); }

  // State as while rst_ni is low (trip, counters, timer, pipeline, active set cleared).
  void reset();
  // Outputs during the current cycle.
  Outputs outputs() const;
  // One rising edge with rst_ni high: the inputs of the cycle before it.
  void step(const Inputs& in);
  const CompareTrace& last_compare() const { return trace_; }
  uint32_t run(int cause) const { return run_[cause]; }
  uint32_t quiet() const { return quiet_; }

 private:
  struct Sample {
    long c0 = 0;
    bool restart = false;
    bool spaced = false;
    uint64_t p_v = 0;
    uint64_t p_u = 0;
    uint32_t index = 0;
    int phase = 0;
  };

  long cycle_ = 0;
  bool loaded_ = false;
  Cfg active_;
  // Sample history for restart and spacing (formed at each valid).
  bool have_prev_since_boundary_ = false;
  bool have_prev_since_reset_ = false;
  long prev_c0_ = 0;
  uint32_t prev_index_ = 0;
  // The previous compared sample's |v|^2 (the ratio units' input).
  uint64_t prev_p_v_ = 0;
  std::deque<Sample> pipe_;
  uint32_t run_[5] = {0, 0, 0, 0, 0};
  bool trip_ = false;
  int cause_ = kCauseNone;
  uint32_t trip_index_ = 0;
  uint32_t count_ = 0;
  uint32_t quiet_ = 0;
  CompareTrace trace_;
};

}  // namespace kudu_il
