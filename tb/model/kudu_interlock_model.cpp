// Bit-true, cycle-true model of kudu_interlock, from its specification:
// squares, restart and spacing, hits, run counters, trip latch, quiet timer.
#include "kudu_interlock_model.h"

#include <algorithm>

namespace kudu_il {

namespace {

constexpr uint64_t kMagMask = (uint64_t{1} << kMagW) - 1;
constexpr uint32_t kRatioMask = (1u << kRatioW) - 1;
constexpr uint32_t kCountMax = (1u << kCountW) - 1;
constexpr uint32_t kQuietMax = (1u << kQuietW) - 1;
constexpr uint32_t kIndexMask = (1u << kIndexW) - 1;
constexpr uint32_t kTripCountMax = (1u << kTripCountW) - 1;

// Field layout, most significant first, with widths (specification, section 4).
constexpr int kFieldWidths[] = {1, 1, 1, 1, 36, 36, 36, 36, 18, 18, 8, 8, 8, 8, 24};
constexpr int kNumFields = sizeof(kFieldWidths) / sizeof(kFieldWidths[0]);

void put_bits(uint32_t words[kCfgWords], int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int pos = lsb + bit;
    const uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1) {
      words[pos / 32] |= mask;
    } else {
      words[pos / 32] &= ~mask;
    }
  }
}

uint64_t get_bits(const uint32_t words[kCfgWords], int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int pos = lsb + bit;
    value |= static_cast<uint64_t>((words[pos / 32] >> (pos % 32)) & 1) << bit;
  }
  return value;
}

void cfg_fields(const Cfg& cfg, uint64_t values[kNumFields]) {
  values[0] = cfg.field_en;
  values[1] = cfg.drive_en;
  values[2] = cfg.decay_en;
  values[3] = cfg.fall_en;
  values[4] = cfg.field_lim_sq & kMagMask;
  values[5] = cfg.drive_lim_sq & kMagMask;
  values[6] = cfg.fall_drive_sq & kMagMask;
  values[7] = cfg.ratio_min_sq & kMagMask;
  values[8] = cfg.decay_ratio & kRatioMask;
  values[9] = cfg.fall_ratio & kRatioMask;
  values[10] = cfg.field_count & kCountMax;
  values[11] = cfg.drive_count & kCountMax;
  values[12] = cfg.decay_count & kCountMax;
  values[13] = cfg.fall_count & kCountMax;
  values[14] = cfg.clear_quiet & kQuietMax;
}

// Run length and quiet time: 0 acts as 1.
uint32_t at_least_one(uint32_t value) { return std::max<uint32_t>(value, 1); }

}  // namespace

bool Cfg::operator==(const Cfg& other) const {
  uint64_t mine[kNumFields];
  uint64_t theirs[kNumFields];
  cfg_fields(*this, mine);
  cfg_fields(other, theirs);
  return std::equal(mine, mine + kNumFields, theirs);
}

void pack_cfg(const Cfg& cfg, uint32_t words[kCfgWords]) {
  uint64_t values[kNumFields];
  cfg_fields(cfg, values);
  std::fill(words, words + kCfgWords, 0u);
  int msb = kCfgBits;
  for (int field = 0; field < kNumFields; ++field) {
    msb -= kFieldWidths[field];
    put_bits(words, msb, kFieldWidths[field], values[field]);
  }
}

Cfg unpack_cfg(const uint32_t words[kCfgWords]) {
  uint64_t values[kNumFields];
  int msb = kCfgBits;
  for (int field = 0; field < kNumFields; ++field) {
    msb -= kFieldWidths[field];
    values[field] = get_bits(words, msb, kFieldWidths[field]);
  }
  Cfg cfg;
  cfg.field_en = values[0];
  cfg.drive_en = values[1];
  cfg.decay_en = values[2];
  cfg.fall_en = values[3];
  cfg.field_lim_sq = values[4];
  cfg.drive_lim_sq = values[5];
  cfg.fall_drive_sq = values[6];
  cfg.ratio_min_sq = values[7];
  cfg.decay_ratio = static_cast<uint32_t>(values[8]);
  cfg.fall_ratio = static_cast<uint32_t>(values[9]);
  cfg.field_count = static_cast<uint32_t>(values[10]);
  cfg.drive_count = static_cast<uint32_t>(values[11]);
  cfg.decay_count = static_cast<uint32_t>(values[12]);
  cfg.fall_count = static_cast<uint32_t>(values[13]);
  cfg.clear_quiet = static_cast<uint32_t>(values[14]);
  return cfg;
}

uint64_t mag_sq(int32_t re, int32_t im) {
  const int64_t r = re;
  const int64_t i = im;
  return static_cast<uint64_t>(r * r + i * i);
}

uint64_t ratio_threshold(uint64_t prev, uint32_t ratio) {
  const uint64_t product = (prev & kMagMask) * (ratio & kRatioMask);
  return (product >> kRatioW) + ((product & kRatioMask) != 0 ? 1 : 0);
}

void Interlock::reset() {
  cycle_ = 0;
  loaded_ = false;
  active_ = Cfg{};
  have_prev_since_boundary_ = false;
  have_prev_since_reset_ = false;
  prev_c0_ = 0;
  prev_index_ = 0;
  prev_p_v_ = 0;
  pipe_.clear();
  std::fill(run_, run_ + 5, 0u);
  trip_ = false;
  cause_ = kCauseNone;
  trip_index_ = 0;
  count_ = 0;
  quiet_ = 0;
  trace_ = CompareTrace{};
}

Outputs Interlock::outputs() const {
  Outputs out;
  out.trip = trip_;
  out.cause = cause_;
  out.index = trip_index_;
  out.count = count_;
  out.gone = trip_ && quiet_ >= at_least_one(active_.clear_quiet);
  out.active = active_;
  return out;
}

void Interlock::step(const Inputs& in) {
  const long now = cycle_;
  const Cfg& set = active_;  // the active set during this cycle
  trace_ = CompareTrace{};

  // Compare stage: the sample whose valid came 3 cycles ago.
  bool fire_any = false;
  int set_cause = kCauseNone;
  uint32_t set_index = 0;
  bool hit_latched = false;
  if (!pipe_.empty() && pipe_.front().c0 + 3 == now) {
    const Sample sample = pipe_.front();
    pipe_.pop_front();
    const bool ratio_ok = !sample.restart && sample.spaced && prev_p_v_ >= (set.ratio_min_sq & kMagMask);
    const uint64_t scaled = sample.p_v << kRatioW;
    bool hit[5] = {false, false, false, false, false};
    hit[kCauseField] = set.field_en && sample.p_v >= (set.field_lim_sq & kMagMask);
    hit[kCauseDrive] = set.drive_en && sample.p_u >= (set.drive_lim_sq & kMagMask);
    hit[kCauseDecay] = set.decay_en && sample.phase == kMonDecay && ratio_ok &&
                       scaled < static_cast<uint64_t>(set.decay_ratio & kRatioMask) * prev_p_v_;
    hit[kCauseFall] = set.fall_en && (sample.phase == kMonFill || sample.phase == kMonFlattop) && ratio_ok &&
                      sample.p_u >= (set.fall_drive_sq & kMagMask) &&
                      scaled < static_cast<uint64_t>(set.fall_ratio & kRatioMask) * prev_p_v_;
    const uint32_t counts[5] = {0, set.field_count & kCountMax, set.drive_count & kCountMax,
                                set.decay_count & kCountMax, set.fall_count & kCountMax};
    trace_.valid = true;
    trace_.restart = sample.restart;
    trace_.spaced = sample.spaced;
    trace_.ratio_ok = ratio_ok;
    trace_.index = sample.index;
    for (int cause = kCauseField; cause <= kCauseFall; ++cause) {
      const uint32_t base = sample.restart ? 0 : run_[cause];
      const bool fire = hit[cause] && base + 1 >= at_least_one(counts[cause]);
      run_[cause] = hit[cause] ? std::min(base + 1, kCountMax) : 0;
      trace_.hit[cause] = hit[cause];
      trace_.fire[cause] = fire;
      if (fire && !fire_any) {
        fire_any = true;
        set_cause = cause;
      }
    }
    set_index = sample.index;
    hit_latched = trip_ && cause_ != kCauseNone && hit[cause_];
    prev_p_v_ = sample.p_v;
  }

  // Trip latch, release and quiet timer.
  const bool gone = quiet_ >= at_least_one(set.clear_quiet);
  const bool release = trip_ && in.clear && gone;
  const bool latch = fire_any && (!trip_ || release);
  if (latch) {
    trip_ = true;
    cause_ = set_cause;
    trip_index_ = set_index;
    quiet_ = 0;
    count_ = std::min(count_ + 1, kTripCountMax);
  } else if (release) {
    trip_ = false;
    cause_ = kCauseNone;
    trip_index_ = 0;
    quiet_ = std::min(quiet_ + 1, kQuietMax);
  } else if (trip_ && hit_latched) {
    quiet_ = 0;
  } else {
    quiet_ = std::min(quiet_ + 1, kQuietMax);
  }
  trace_.set_cause = set_cause;
  trace_.latch = latch;
  trace_.release = release;

  // A new sample: restart and spacing from the history, squares of its pins.
  if (in.mon_valid) {
    Sample sample;
    sample.c0 = now;
    const uint32_t index = in.index & kIndexMask;
    const bool consecutive = index == ((prev_index_ + 1) & kIndexMask);
    sample.restart = in.first || !have_prev_since_boundary_ || !consecutive;
    sample.spaced = !have_prev_since_reset_ || now - prev_c0_ >= kRatioSpacing;
    sample.p_v = mag_sq(in.v_i, in.v_q);
    sample.p_u = mag_sq(in.u_i, in.u_q);
    sample.index = index;
    sample.phase = in.phase & 3;
    pipe_.push_back(sample);
    have_prev_since_boundary_ = true;
    have_prev_since_reset_ = true;
    prev_c0_ = now;
    prev_index_ = index;
  }

  // The active set: at a boundary, and once in the first cycle after reset.
  if (in.boundary) have_prev_since_boundary_ = false;
  if (in.boundary || !loaded_) {
    active_ = in.cfg;
    loaded_ = true;
  }
  ++cycle_;
}

}  // namespace kudu_il
