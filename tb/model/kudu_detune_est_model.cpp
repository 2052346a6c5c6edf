// Bit-true reference model of kudu_detune_est (see kudu_detune_est_model.h).
#include "kudu_detune_est_model.h"

#include <cmath>
#include <cstdlib>

namespace kudu_detune_est {

namespace {

int64_t g_cordic_peak = 0;

void note_peak(int64_t value) {
  const int64_t mag = value < 0 ? -value : value;
  if (mag > g_cordic_peak) g_cordic_peak = mag;
}

int64_t round_formula(double value) { return static_cast<int64_t>(std::floor(value + 0.5)); }

// Packs fields from the least significant bit up.
class BitWriter {
 public:
  explicit BitWriter(uint32_t* words, int count) : words_(words) {
    for (int word = 0; word < count; ++word) words_[word] = 0;
  }
  void put(unsigned __int128 value, int width) {
    for (int bit = 0; bit < width; ++bit) {
      if ((value >> bit) & 1u) words_[pos_ / 32] |= 1u << (pos_ % 32);
      ++pos_;
    }
  }

 private:
  uint32_t* words_;
  int pos_ = 0;
};

class BitReader {
 public:
  explicit BitReader(const uint32_t* words) : words_(words) {}
  unsigned __int128 get(int width) {
    unsigned __int128 value = 0;
    for (int bit = 0; bit < width; ++bit) {
      if ((words_[pos_ / 32] >> (pos_ % 32)) & 1u) value |= static_cast<unsigned __int128>(1) << bit;
      ++pos_;
    }
    return value;
  }
  __int128 get_signed(int width) {
    const unsigned __int128 raw = get(width);
    __int128 value = static_cast<__int128>(raw);
    if ((raw >> (width - 1)) & 1u) value -= static_cast<__int128>(1) << width;
    return value;
  }

 private:
  const uint32_t* words_;
  int pos_ = 0;
};

}  // namespace

// ---------------------------------------------------------------------------
// Tables and arithmetic
// ---------------------------------------------------------------------------
const Tables& tables() {
  static const Tables table = [] {
    Tables t{};
    int step = 0;
    for (int shift = 2; shift <= 35; ++shift) {
      t.hyp_shift[step++] = shift;
      if (shift == 4 || shift == 13) t.hyp_shift[step++] = shift;
    }
    for (int s = 0; s < kCordSteps; ++s) {
      t.atan[s] = round_formula(std::atan(std::ldexp(1.0, -s)) * std::ldexp(1.0, kCordFrac));
      t.atanh[s] = round_formula(std::atanh(std::ldexp(1.0, -t.hyp_shift[s])) * std::ldexp(1.0, kCordFrac));
    }
    t.ln2 = round_formula(std::log(2.0) * std::ldexp(1.0, kCordFrac));
    return t;
  }();
  return table;
}

__int128 floor_div(__int128 num, __int128 den) {
  __int128 quot = num / den;
  if ((num % den != 0) && ((num < 0) != (den < 0))) --quot;
  return quot;
}

__int128 round_half_up(__int128 value, int shift) {
  if (shift == 0) return value;
  return floor_div(value + (static_cast<__int128>(1) << (shift - 1)), static_cast<__int128>(1) << shift);
}

__int128 rdiv(__int128 num, __int128 den) { return floor_div(2 * num + den, 2 * den); }

int64_t sat32(__int128 value, bool* clipped) {
  const __int128 hi = (static_cast<__int128>(1) << 31) - 1;
  const __int128 lo = -(static_cast<__int128>(1) << 31);
  bool clip = false;
  if (value > hi) {
    value = hi;
    clip = true;
  } else if (value < lo) {
    value = lo;
    clip = true;
  }
  if (clipped) *clipped = clip;
  return static_cast<int64_t>(value);
}

int64_t sign_extend(uint64_t raw, int width) {
  const uint64_t mask = width >= 64 ? ~uint64_t{0} : ((uint64_t{1} << width) - 1);
  raw &= mask;
  if (width < 64 && ((raw >> (width - 1)) & 1u)) return static_cast<int64_t>(raw | ~mask);
  return static_cast<int64_t>(raw);
}

int64_t take_cordic_peak() {
  const int64_t peak = g_cordic_peak;
  g_cordic_peak = 0;
  return peak;
}

int64_t angle(int64_t w_re, int64_t w_im, bool lag2, bool* sat) {
  if (w_re < 0) {
    *sat = true;
    return w_im >= 0 ? (int64_t{1} << 31) - 1 : -(int64_t{1} << 31);
  }
  const Tables& t = tables();
  int64_t x = w_re * 16;
  int64_t y = w_im * 16;
  int64_t z = 0;
  note_peak(x);
  note_peak(y);
  for (int s = 0; s < kCordSteps; ++s) {
    const int64_t x_sh = x >> s;
    const int64_t y_sh = y >> s;
    if (y < 0) {
      x = x - y_sh;
      y = y + x_sh;
      z = z - t.atan[s];
    } else {
      x = x + y_sh;
      y = y - x_sh;
      z = z + t.atan[s];
    }
    note_peak(x);
    note_peak(y);
    note_peak(z);
  }
  bool clipped = false;
  const int64_t result = sat32(round_half_up(z, lag2 ? 5 : 4), &clipped);
  *sat = clipped;
  return result;
}

uint64_t log_mag(uint64_t mag_sq) {
  if (mag_sq == 0) return 0;
  const Tables& t = tables();
  const int lead = 63 - __builtin_clzll(mag_sq);
  const int64_t mant = static_cast<int64_t>(mag_sq << (kCordFrac - lead));
  const int64_t one = int64_t{1} << kCordFrac;
  int64_t x = mant + one;
  int64_t y = mant - one;
  int64_t z = 0;
  note_peak(x);
  note_peak(y);
  for (int s = 0; s < kCordSteps; ++s) {
    const int shift = t.hyp_shift[s];
    const int64_t x_sh = x >> shift;
    const int64_t y_sh = y >> shift;
    if (y < 0) {
      x = x + y_sh;
      y = y + x_sh;
      z = z - t.atanh[s];
    } else {
      x = x - y_sh;
      y = y - x_sh;
      z = z + t.atanh[s];
    }
    note_peak(x);
    note_peak(y);
    note_peak(z);
  }
  const __int128 total = static_cast<__int128>(2) * z + static_cast<__int128>(lead) * t.ln2;
  const __int128 rounded = round_half_up(total, 12);
  return rounded < 0 ? 0 : static_cast<uint64_t>(rounded);
}

// ---------------------------------------------------------------------------
// Structs on the wire
// ---------------------------------------------------------------------------
void pack_cfg(const Cfg& cfg, uint32_t words[kCfgWords]) {
  BitWriter out(words, kCfgWords);
  out.put(cfg.lag2 ? 1 : 0, 1);
  out.put(cfg.fit_len & 0xFFFFu, 16);
  out.put(cfg.fit_skip & 0xFFFFu, 16);
  out.put(cfg.mag_min_sq & ((uint64_t{1} << kMagW) - 1), kMagW);
}

Cfg unpack_cfg(const uint32_t words[kCfgWords]) {
  BitReader in(words);
  Cfg cfg;
  cfg.lag2 = in.get(1) != 0;
  cfg.fit_len = static_cast<uint32_t>(in.get(16));
  cfg.fit_skip = static_cast<uint32_t>(in.get(16));
  cfg.mag_min_sq = static_cast<uint64_t>(in.get(kMagW));
  return cfg;
}

bool Record::operator==(const Record& other) const {
  return fit_ok == other.fit_ok && wh_sat == other.wh_sat && start_sat == other.start_sat &&
         slope_sat == other.slope_sat && n_fit == other.n_fit && n_masked == other.n_masked &&
         n_sat == other.n_sat && w_half_t == other.w_half_t && dw_start == other.dw_start &&
         dw_slope == other.dw_slope && sum_j == other.sum_j && sum_jj == other.sum_jj && sum_l == other.sum_l &&
         sum_jl == other.sum_jl && sum_d == other.sum_d && sum_jd == other.sum_jd;
}

void pack_record(const Record& rec, uint32_t words[kResWords]) {
  BitWriter out(words, kResWords);
  out.put(static_cast<unsigned __int128>(rec.sum_jd), kSumJDW);
  out.put(static_cast<unsigned __int128>(static_cast<__int128>(rec.sum_d)), kSumDW);
  out.put(rec.sum_jl, kSumJLW);
  out.put(rec.sum_l, kSumLW);
  out.put(rec.sum_jj, kSumJJW);
  out.put(rec.sum_j, kSumJW);
  out.put(static_cast<unsigned __int128>(static_cast<__int128>(rec.dw_slope)), kAngW);
  out.put(static_cast<unsigned __int128>(static_cast<__int128>(rec.dw_start)), kAngW);
  out.put(static_cast<unsigned __int128>(static_cast<__int128>(rec.w_half_t)), kAngW);
  out.put(rec.n_sat, kCountW);
  out.put(rec.n_masked, kCountW);
  out.put(rec.n_fit, kCountW);
  out.put(rec.slope_sat ? 1 : 0, 1);
  out.put(rec.start_sat ? 1 : 0, 1);
  out.put(rec.wh_sat ? 1 : 0, 1);
  out.put(rec.fit_ok ? 1 : 0, 1);
}

Record unpack_record(const uint32_t words[kResWords]) {
  BitReader in(words);
  Record rec;
  rec.sum_jd = in.get_signed(kSumJDW);
  rec.sum_d = static_cast<int64_t>(in.get_signed(kSumDW));
  rec.sum_jl = static_cast<uint64_t>(in.get(kSumJLW));
  rec.sum_l = static_cast<uint64_t>(in.get(kSumLW));
  rec.sum_jj = static_cast<uint64_t>(in.get(kSumJJW));
  rec.sum_j = static_cast<uint64_t>(in.get(kSumJW));
  rec.dw_slope = static_cast<int64_t>(in.get_signed(kAngW));
  rec.dw_start = static_cast<int64_t>(in.get_signed(kAngW));
  rec.w_half_t = static_cast<int64_t>(in.get_signed(kAngW));
  rec.n_sat = static_cast<uint32_t>(in.get(kCountW));
  rec.n_masked = static_cast<uint32_t>(in.get(kCountW));
  rec.n_fit = static_cast<uint32_t>(in.get(kCountW));
  rec.slope_sat = in.get(1) != 0;
  rec.start_sat = in.get(1) != 0;
  rec.wh_sat = in.get(1) != 0;
  rec.fit_ok = in.get(1) != 0;
  return rec;
}

// ---------------------------------------------------------------------------
// Solve (section 7)
// ---------------------------------------------------------------------------
Record solve(const Sums& sums) {
  Record rec;
  rec.n_fit = sums.n;
  rec.n_masked = sums.n_masked;
  rec.n_sat = sums.n_sat;
  rec.sum_j = sums.s_j;
  rec.sum_jj = sums.s_jj;
  rec.sum_l = sums.s_l;
  rec.sum_jl = sums.s_jl;
  rec.sum_d = sums.s_d;
  rec.sum_jd = sums.s_jd;
  if (sums.n < 2) return rec;
  const __int128 n = sums.n;
  const __int128 s_j = static_cast<__int128>(sums.s_j);
  const __int128 s_jj = static_cast<__int128>(sums.s_jj);
  const __int128 s_l = static_cast<__int128>(sums.s_l);
  const __int128 s_jl = static_cast<__int128>(sums.s_jl);
  const __int128 s_d = sums.s_d;
  const __int128 s_jd = sums.s_jd;
  const __int128 det = n * s_jj - s_j * s_j;
  const __int128 num_l = n * s_jl - s_j * s_l;
  const __int128 num_d = n * s_jd - s_j * s_d;
  const __int128 num_b = s_jj * s_d - s_j * s_jd;
  rec.fit_ok = true;
  rec.w_half_t = sat32(rdiv(-num_l * 128, det), &rec.wh_sat);
  rec.dw_start = sat32(rdiv(num_b, det), &rec.start_sat);
  rec.dw_slope = sat32(rdiv(num_d * 4096, det), &rec.slope_sat);
  return rec;
}

// ---------------------------------------------------------------------------
// Per-sample model
// ---------------------------------------------------------------------------
void Model::reset() {
  active_ = Cfg{};
  any_accepted_ = false;
  last_accept_ = 0;
  first_after_reset_ = true;
  boundary_pending_ = false;
  prev_index_ = 0;
  chain_ = 0;
  for (int slot = 0; slot < 2; ++slot) {
    hist_re_[slot] = 0;
    hist_im_[slot] = 0;
    hist_mag_[slot] = 0;
  }
  base_valid_ = false;
  base_ = 0;
  sums_ = Sums{};
  solver_busy_until_ = -1;
  drop_count_ = 0;
  lost_count_ = 0;
}

void Model::boundary(const Cfg& cfg) {
  active_ = cfg;
  boundary_pending_ = true;
}

SampleResult Model::sample(long cycle, const MonIn& in) {
  SampleResult result;
  constexpr uint32_t kCounterMax = (1u << kCounterW) - 1;
  if (any_accepted_ && cycle - last_accept_ < kMinSpacing) {
    if (drop_count_ < kCounterMax) ++drop_count_;
    return result;
  }
  any_accepted_ = true;
  last_accept_ = cycle;
  result.accepted = true;
  const Cfg cfg = active_;
  const int lag = cfg.lag2 ? 2 : 1;

  Est& est = result.est;
  est.index = in.index & 0xFFFFu;
  est.phase = in.phase & 3;
  est.pulse_start = in.first || first_after_reset_ || boundary_pending_;
  first_after_reset_ = false;
  boundary_pending_ = false;
  const bool restart = est.pulse_start || est.index != ((prev_index_ + 1) & 0xFFFFu);
  chain_ = restart ? 0 : (chain_ + 1 > 2 ? 2 : chain_ + 1);
  est.has_pred = chain_ >= lag;

  const int64_t v_re = in.v_re, v_im = in.v_im;
  const int64_t p_re = hist_re_[lag - 1], p_im = hist_im_[lag - 1];
  est.mag_sq = static_cast<uint64_t>(v_re * v_re + v_im * v_im);
  est.pred_mag_sq = hist_mag_[lag - 1];
  est.w_re = v_re * p_re + v_im * p_im;
  est.w_im = v_im * p_re - v_re * p_im;
  const uint64_t threshold = cfg.mag_min_sq > 1 ? cfg.mag_min_sq : 1;
  est.masked = !est.has_pred || est.mag_sq < threshold || est.pred_mag_sq < threshold;
  if (est.has_pred) {
    est.dw = angle(est.w_re, est.w_im, cfg.lag2, &est.sat);
  }
  est.ln = log_mag(est.mag_sq);

  if (est.pulse_start) base_valid_ = false;
  if (est.phase == 3) {
    if (!base_valid_) {
      base_valid_ = true;
      base_ = est.index;
    }
    est.j = (est.index - base_) & 0xFFFFu;
  }
  est.in_window = est.phase == 3 && est.j >= cfg.fit_skip &&
                  (cfg.fit_len == 0 || est.j - cfg.fit_skip < cfg.fit_len) &&
                  est.j < static_cast<uint32_t>(max_samples_);
  est.fit = est.in_window && !est.masked && !est.sat;

  if (est.pulse_start) sums_ = Sums{};
  if (est.fit) {
    const uint64_t j = est.j;
    ++sums_.n;
    sums_.s_j += j;
    sums_.s_jj += j * j;
    sums_.s_l += est.ln;
    sums_.s_jl += j * est.ln;
    sums_.s_d += est.dw;
    sums_.s_jd += static_cast<__int128>(j) * est.dw;
  }
  if (est.in_window && est.masked) ++sums_.n_masked;
  if (est.in_window && !est.masked && est.sat) ++sums_.n_sat;

  hist_re_[1] = hist_re_[0];
  hist_im_[1] = hist_im_[0];
  hist_mag_[1] = hist_mag_[0];
  hist_re_[0] = v_re;
  hist_im_[0] = v_im;
  hist_mag_[0] = est.mag_sq;
  prev_index_ = est.index;

  result.est_cycle = cycle + kEstLatency;
  if (in.last) {
    const long commit = cycle + kEstLatency;
    if (commit <= solver_busy_until_) {
      result.lost = true;
      if (lost_count_ < kCounterMax) ++lost_count_;
    } else {
      result.solved = true;
      result.rec = solve(sums_);
      result.rec_cycle = cycle + kDoneLatency;
      solver_busy_until_ = cycle + kDoneLatency;
    }
  }
  return result;
}

}  // namespace kudu_detune_est
