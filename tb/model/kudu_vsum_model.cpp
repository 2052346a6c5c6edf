// Bit-true reference model of kudu_vsum (its specification, sections 4 and 5).
#include "kudu_vsum_model.h"

namespace kudu_vsum {

bool Set::operator==(const Set& other) const {
  if (ch_en != other.ch_en || offset_re != other.offset_re || offset_im != other.offset_im) return false;
  for (int c = 0; c < kNumCh; ++c) {
    if (coef[c].re != other.coef[c].re || coef[c].im != other.coef[c].im) return false;
  }
  return true;
}

namespace {

void put_bits(uint32_t words[kCfgWords], int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int pos = lsb + bit;
    const uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1u) {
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
    if ((words[pos / 32] >> (pos % 32)) & 1u) value |= uint64_t{1} << bit;
  }
  return value;
}

uint64_t low_bits(int64_t value, int width) {
  return static_cast<uint64_t>(value) & ((uint64_t{1} << width) - 1);
}

// Field positions of section 4: ch_en [363:356], offset_re [355:338],
// offset_im [337:320], coef[c].re [40c+39:40c+20], coef[c].im [40c+19:40c].
constexpr int kChEnLsb = 356;
constexpr int kOffReLsb = 338;
constexpr int kOffImLsb = 320;

}  // namespace

void pack_cfg(const Set& set, uint32_t words[kCfgWords]) {
  for (int word = 0; word < kCfgWords; ++word) words[word] = 0;
  put_bits(words, kChEnLsb, kNumCh, set.ch_en & 0xFFu);
  put_bits(words, kOffReLsb, kOffW, low_bits(set.offset_re, kOffW));
  put_bits(words, kOffImLsb, kOffW, low_bits(set.offset_im, kOffW));
  for (int c = 0; c < kNumCh; ++c) {
    put_bits(words, 40 * c + 20, kCoefW, low_bits(set.coef[c].re, kCoefW));
    put_bits(words, 40 * c, kCoefW, low_bits(set.coef[c].im, kCoefW));
  }
}

Set unpack_cfg(const uint32_t words[kCfgWords]) {
  Set set;
  set.ch_en = static_cast<uint32_t>(get_bits(words, kChEnLsb, kNumCh));
  set.offset_re = sign_extend(get_bits(words, kOffReLsb, kOffW), kOffW);
  set.offset_im = sign_extend(get_bits(words, kOffImLsb, kOffW), kOffW);
  for (int c = 0; c < kNumCh; ++c) {
    set.coef[c].re = sign_extend(get_bits(words, 40 * c + 20, kCoefW), kCoefW);
    set.coef[c].im = sign_extend(get_bits(words, 40 * c, kCoefW), kCoefW);
  }
  return set;
}

int64_t sign_extend(uint64_t raw, int width) {
  const uint64_t mask = (width >= 64) ? ~uint64_t{0} : ((uint64_t{1} << width) - 1);
  uint64_t value = raw & mask;
  if (width < 64 && ((value >> (width - 1)) & 1u)) value |= ~mask;
  return static_cast<int64_t>(value);
}

__int128 round_half_up(__int128 value, int shift) {
  if (shift <= 0) return value;
  const __int128 half = static_cast<__int128>(1) << (shift - 1);
  // Arithmetic right shift of a signed __int128 is a floor with gcc.
  return (value + half) >> shift;
}

int64_t sat_to(__int128 value, int width, bool* clipped) {
  const __int128 max = (static_cast<__int128>(1) << (width - 1)) - 1;
  const __int128 min = -(static_cast<__int128>(1) << (width - 1));
  bool clip = false;
  if (value > max) {
    value = max;
    clip = true;
  } else if (value < min) {
    value = min;
    clip = true;
  }
  if (clipped) *clipped = clip;
  return static_cast<int64_t>(value);
}

int64_t neg_sat(int64_t value, int width) {
  const int64_t min = -(int64_t{1} << (width - 1));
  const int64_t max = (int64_t{1} << (width - 1)) - 1;
  return value == min ? max : -value;
}

int64_t upconvert(int64_t sum_i, int64_t sum_q, int phase, int width) {
  switch (phase & 3) {
    case 0: return sum_i;
    case 1: return neg_sat(sum_q, width);
    case 2: return neg_sat(sum_i, width);
    default: return sum_q;
  }
}

Model::Model(int data_w) : data_w_(data_w) { reset(); }

void Model::reset() {
  active_ = Set{};
  phase_ = 0;
  for (int c = 0; c < kNumCh; ++c) prev_[c] = 0;
  sat_ = false;
  sat_count_ = 0;
}

Sample Model::strobe(const int64_t x[kNumCh]) {
  const int width = data_w_;
  Sample out;
  out.phase = phase_;
  // Section 5.3: sum starts from the offset, scaled to the product LSB.
  __int128 s_re = static_cast<__int128>(active_.offset_re) * (static_cast<__int128>(1) << (width - 1));
  __int128 s_im = static_cast<__int128>(active_.offset_im) * (static_cast<__int128>(1) << (width - 1));
  for (int c = 0; c < kNumCh; ++c) {
    const int64_t now = x[c];
    const int64_t prev = prev_[c];
    out.x[c] = now;
    int64_t det_i = 0, det_q = 0;
    switch (phase_) {  // section 5.2
      case 0: det_i = now; det_q = prev; break;
      case 1: det_i = prev; det_q = neg_sat(now, width); break;
      case 2: det_i = neg_sat(now, width); det_q = neg_sat(prev, width); break;
      default: det_i = neg_sat(prev, width); det_q = now; break;
    }
    out.ch_i[c] = det_i;
    out.ch_q[c] = det_q;
    prev_[c] = now;
    const bool enabled = (active_.ch_en >> c) & 1u;
    const int64_t kr = enabled ? active_.coef[c].re : 0;
    const int64_t ki = enabled ? active_.coef[c].im : 0;
    s_re += static_cast<__int128>(det_i) * kr - static_cast<__int128>(det_q) * ki;
    s_im += static_cast<__int128>(det_i) * ki + static_cast<__int128>(det_q) * kr;
  }
  out.s_re = s_re;
  out.s_im = s_im;
  bool clip_re = false, clip_im = false;
  out.sum_i = sat_to(round_half_up(s_re, kCoefFrac), width, &clip_re);
  out.sum_q = sat_to(round_half_up(s_im, kCoefFrac), width, &clip_im);
  out.sat = clip_re || clip_im;
  out.if_out = upconvert(out.sum_i, out.sum_q, out.phase, width);
  phase_ = (phase_ + 1) & 3;
  return out;
}

void Model::account(const Sample& sample) {
  if (!sample.sat) return;
  sat_ = true;
  const int max = (1 << kSatCountW) - 1;
  if (sat_count_ < max) ++sat_count_;
}

}  // namespace kudu_vsum
