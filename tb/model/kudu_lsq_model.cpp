// Bit-true model of kudu_lsq (doc/kudu_lsq.rst): rules of 5.4 in their order,
// rows of 5.1, base functions of 5.2, exact sums, done timing and the record.
#include "kudu_lsq_model.h"

#include <algorithm>

namespace kudu_lsq {

namespace {

// Field positions of lsq_record_t, low bit of each (section 4.2).
constexpr int kPosAborted = 1767;
constexpr int kPosRowLimit = 1766;
constexpr int kPosSeqErr = 1765;
constexpr int kPosOverrun = 1764;
constexpr int kPosBaseClip = 1763;
constexpr int kPosRangeSel = 1761;
constexpr int kPosULag = 1760;
constexpr int kPosBaseShift = 1756;
constexpr int kPosRows = 1744;
constexpr int kPosFirstIndex = 1728;
constexpr int kPosZzP = 1468;
constexpr int kPosZzPp = 976;
constexpr int kPosZzQ = 716;
constexpr int kPosZzR = 456;
constexpr int kPosZvX = 196;
constexpr int kPosZzU = 147;
constexpr int kPosZvS = 98;
constexpr int kPosZvG = 49;
constexpr int kPosZvH = 0;

void put_bits(uint32_t* words, int pos, int width, unsigned __int128 value) {
  for (int bit = 0; bit < width; ++bit) {
    const int at = pos + bit;
    const uint32_t mask = 1u << (at % 32);
    if ((value >> bit) & 1) {
      words[at / 32] |= mask;
    } else {
      words[at / 32] &= ~mask;
    }
  }
}

unsigned __int128 get_bits(const uint32_t* words, int pos, int width) {
  unsigned __int128 value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int at = pos + bit;
    if ((words[at / 32] >> (at % 32)) & 1u) value |= static_cast<unsigned __int128>(1) << bit;
  }
  return value;
}

__int128 get_signed(const uint32_t* words, int pos, int width) {
  unsigned __int128 raw = get_bits(words, pos, width);
  if ((raw >> (width - 1)) & 1) raw |= ~static_cast<unsigned __int128>(0) << width;
  return static_cast<__int128>(raw);
}

}  // namespace

uint64_t pack_cfg(const Cfg& cfg) {
  return (static_cast<uint64_t>(cfg.enable) << 39) | (static_cast<uint64_t>(cfg.range_sel & 3) << 37) |
         (static_cast<uint64_t>(cfg.u_lag & 1) << 36) | (static_cast<uint64_t>(cfg.base_shift & 15) << 32) |
         (static_cast<uint64_t>(cfg.win_start & 0xFFFFu) << 16) | static_cast<uint64_t>(cfg.win_len & 0xFFFFu);
}

Cfg unpack_cfg(uint64_t bits) {
  Cfg cfg;
  cfg.enable = (bits >> 39) & 1;
  cfg.range_sel = static_cast<int>((bits >> 37) & 3);
  cfg.u_lag = static_cast<int>((bits >> 36) & 1);
  cfg.base_shift = static_cast<int>((bits >> 32) & 15);
  cfg.win_start = static_cast<uint32_t>((bits >> 16) & 0xFFFFu);
  cfg.win_len = static_cast<uint32_t>(bits & 0xFFFFu);
  return cfg;
}

bool Record::operator==(const Record& other) const {
  if (aborted != other.aborted || row_limit != other.row_limit || seq_err != other.seq_err ||
      overrun != other.overrun || base_clip != other.base_clip || range_sel != other.range_sel ||
      u_lag != other.u_lag || base_shift != other.base_shift || rows != other.rows ||
      first_index != other.first_index || zz_u != other.zz_u || zv_s != other.zv_s || zv_g != other.zv_g ||
      zv_h != other.zv_h) {
    return false;
  }
  for (int j = 0; j <= kMaxOrder; ++j) {
    if (zz_p[j] != other.zz_p[j] || zz_q[j] != other.zz_q[j] || zz_r[j] != other.zz_r[j] ||
        zv_x[j] != other.zv_x[j]) {
      return false;
    }
  }
  for (int m = 0; m < kNumPairs; ++m) {
    if (zz_pp[m] != other.zz_pp[m]) return false;
  }
  return true;
}

void pack_record(const Record& rec, uint32_t words[kRecordWords]) {
  for (int word = 0; word < kRecordWords; ++word) words[word] = 0;
  put_bits(words, kPosAborted, 1, rec.aborted);
  put_bits(words, kPosRowLimit, 1, rec.row_limit);
  put_bits(words, kPosSeqErr, 1, rec.seq_err);
  put_bits(words, kPosOverrun, 1, rec.overrun);
  put_bits(words, kPosBaseClip, 1, rec.base_clip);
  put_bits(words, kPosRangeSel, 2, static_cast<unsigned>(rec.range_sel));
  put_bits(words, kPosULag, 1, static_cast<unsigned>(rec.u_lag));
  put_bits(words, kPosBaseShift, 4, static_cast<unsigned>(rec.base_shift));
  put_bits(words, kPosRows, 12, static_cast<unsigned>(rec.rows));
  put_bits(words, kPosFirstIndex, 16, static_cast<unsigned>(rec.first_index));
  for (int j = 0; j <= kMaxOrder; ++j) {
    put_bits(words, kPosZzP + kSumW1 * j, kSumW1, static_cast<unsigned __int128>(rec.zz_p[j]));
    put_bits(words, kPosZzQ + kSumW1 * j, kSumW1, static_cast<unsigned __int128>(rec.zz_q[j]));
    put_bits(words, kPosZzR + kSumW1 * j, kSumW1, static_cast<unsigned __int128>(rec.zz_r[j]));
    put_bits(words, kPosZvX + kSumW1 * j, kSumW1, static_cast<unsigned __int128>(rec.zv_x[j]));
  }
  for (int m = 0; m < kNumPairs; ++m) {
    put_bits(words, kPosZzPp + kSumW2 * m, kSumW2, static_cast<unsigned __int128>(rec.zz_pp[m]));
  }
  put_bits(words, kPosZzU, kSumW0, static_cast<unsigned __int128>(rec.zz_u));
  put_bits(words, kPosZvS, kSumW0, static_cast<unsigned __int128>(rec.zv_s));
  put_bits(words, kPosZvG, kSumW0, static_cast<unsigned __int128>(rec.zv_g));
  put_bits(words, kPosZvH, kSumW0, static_cast<unsigned __int128>(rec.zv_h));
}

Record unpack_record(const uint32_t words[kRecordWords]) {
  Record rec;
  rec.aborted = get_bits(words, kPosAborted, 1) != 0;
  rec.row_limit = get_bits(words, kPosRowLimit, 1) != 0;
  rec.seq_err = get_bits(words, kPosSeqErr, 1) != 0;
  rec.overrun = get_bits(words, kPosOverrun, 1) != 0;
  rec.base_clip = get_bits(words, kPosBaseClip, 1) != 0;
  rec.range_sel = static_cast<int>(get_bits(words, kPosRangeSel, 2));
  rec.u_lag = static_cast<int>(get_bits(words, kPosULag, 1));
  rec.base_shift = static_cast<int>(get_bits(words, kPosBaseShift, 4));
  rec.rows = static_cast<int>(get_bits(words, kPosRows, 12));
  rec.first_index = static_cast<int>(get_bits(words, kPosFirstIndex, 16));
  for (int j = 0; j <= kMaxOrder; ++j) {
    rec.zz_p[j] = get_signed(words, kPosZzP + kSumW1 * j, kSumW1);
    rec.zz_q[j] = get_signed(words, kPosZzQ + kSumW1 * j, kSumW1);
    rec.zz_r[j] = get_signed(words, kPosZzR + kSumW1 * j, kSumW1);
    rec.zv_x[j] = get_signed(words, kPosZvX + kSumW1 * j, kSumW1);
  }
  for (int m = 0; m < kNumPairs; ++m) rec.zz_pp[m] = get_signed(words, kPosZzPp + kSumW2 * m, kSumW2);
  rec.zz_u = get_signed(words, kPosZzU, kSumW0);
  rec.zv_s = get_signed(words, kPosZvS, kSumW0);
  rec.zv_g = get_signed(words, kPosZvG, kSumW0);
  rec.zv_h = get_signed(words, kPosZvH, kSumW0);
  return rec;
}

int pair_index(int i, int j) {
  static const int kIndex[kMaxOrder + 1][kMaxOrder + 1] = {
      {-1, -1, -1, -1}, {-1, 0, 1, 2}, {-1, 1, 3, 4}, {-1, 2, 4, 5}};
  return kIndex[i][j];
}

void base_functions(int n, int base_shift, int order, int64_t b[kMaxOrder + 1], bool* clip) {
  const int shift = std::min(base_shift, kMaxShift);
  const int64_t span = int64_t{1} << shift;
  for (int j = 0; j <= kMaxOrder; ++j) b[j] = 0;
  b[0] = 1;
  *clip = n > span - 1;
  const int64_t clipped = std::min<int64_t>(n, span - 1);
  b[1] = clipped << (kBaseFrac - shift);
  for (int j = 2; j <= order; ++j) b[j] = (b[j - 1] * b[1]) >> kBaseFrac;  // floor: both are non-negative
  for (int j = order + 1; j <= kMaxOrder; ++j) b[j] = 0;
}

Model::Model(int poly_order) : order_(poly_order) { reset(); }

void Model::reset() {
  active_ = Cfg{};
  record_ = Record{};
  open_ = false;
  started_ = false;
  pulse_ = Record{};
  prev_ = Sample{};
  have_row_ = false;
  last_row_ = 0;
  busy_prev_ = false;
  pending_.clear();
}

void Model::open_pulse() {
  open_ = true;
  started_ = false;
  pulse_ = Record{};
}

void Model::accumulate(const Sample& cur, int n) {
  const Sample& prv = prev_;
  const int64_t vr = cur.v_re, vi = cur.v_im;
  const int64_t pr = prv.v_re, pi = prv.v_im;  // v' = v_(k-1)
  const int64_t ur = active_.u_lag ? prv.u_re : cur.u_re;
  const int64_t ui = active_.u_lag ? prv.u_im : cur.u_im;
  const __int128 p = static_cast<__int128>(pr) * pr + static_cast<__int128>(pi) * pi;
  const __int128 q = static_cast<__int128>(pr) * ur + static_cast<__int128>(pi) * ui;
  const __int128 r = static_cast<__int128>(pr) * ui - static_cast<__int128>(pi) * ur;
  const __int128 x = static_cast<__int128>(pr) * vi - static_cast<__int128>(pi) * vr;
  const __int128 u = static_cast<__int128>(ur) * ur + static_cast<__int128>(ui) * ui;
  const __int128 s = static_cast<__int128>(pr) * vr + static_cast<__int128>(pi) * vi;
  const __int128 g = static_cast<__int128>(ur) * vr + static_cast<__int128>(ui) * vi;
  const __int128 h = static_cast<__int128>(ur) * vi - static_cast<__int128>(ui) * vr;
  int64_t b[kMaxOrder + 1];
  bool clip = false;
  base_functions(n, active_.base_shift, order_, b, &clip);
  if (clip) pulse_.base_clip = true;
  for (int j = 0; j <= order_; ++j) {
    pulse_.zz_p[j] += p * b[j];
    pulse_.zz_q[j] += q * b[j];
    pulse_.zz_r[j] += r * b[j];
    pulse_.zv_x[j] += x * b[j];
  }
  for (int i = 1; i <= order_; ++i) {
    for (int j = i; j <= order_; ++j) pulse_.zz_pp[pair_index(i, j)] += p * b[i] * b[j];
  }
  pulse_.zz_u += u;
  pulse_.zv_s += s;
  pulse_.zv_g += g;
  pulse_.zv_h += h;
  ++pulse_.rows;
}

void Model::close(long cycle, bool aborted) {
  open_ = false;
  ++closes_;
  Record rec = pulse_;
  rec.aborted = rec.aborted || aborted;
  rec.range_sel = active_.range_sel;
  rec.u_lag = active_.u_lag;
  rec.base_shift = active_.base_shift;
  long done = cycle + kCloseToDone;
  if (have_row_) done = std::max(done, last_row_ + kRowBusy + kCloseToDone);
  pending_.push_back({done, rec});
}

CycleOut Model::cycle(const CycleIn& in) {
  const long c = now_;
  // Outputs of this cycle.
  CycleOut out;
  if (!pending_.empty() && pending_.front().done_cycle == c) {
    record_ = pending_.front().record;
    pending_.pop_front();
    out.done = true;
  }
  out.record = record_;
  out.active = active_;

  // This cycle's inputs, in the order of 5.4.
  const Sample& cur = in.mon;
  if (cur.valid) {
    if (dp_busy(c)) {
      if (open_) pulse_.overrun = true;
    } else if (cur.first) {
      if (open_) {
        pulse_.seq_err = true;
      } else if (active_.enable) {
        open_pulse();
        if (cur.last) close(c, false);
        prev_ = cur;
      }
    } else if (open_) {
      if (((prev_.index + 1) & 0x1FFFF) != cur.index) {
        pulse_.seq_err = true;
      } else {
        const int u_phase = active_.u_lag ? prev_.phase : cur.phase;
        bool in_range = false;
        const long win_end = static_cast<long>(active_.win_start) + static_cast<long>(active_.win_len);
        switch (active_.range_sel) {
          case kRangeDecay: in_range = u_phase == 3; break;
          case kRangeFill: in_range = u_phase == 1; break;
          case kRangeFlattop: in_range = u_phase == 2; break;
          default: in_range = cur.index >= static_cast<long>(active_.win_start) && cur.index < win_end; break;
        }
        if (in_range) {
          if (!started_) {
            started_ = true;
            pulse_.first_index = cur.index;
          }
          // n is not defined by the specification when the index wraps inside a
          // range (a sequence error, 5.4); the model takes it modulo 2^16, the
          // width of the index.
          const int n = (cur.index - pulse_.first_index) & 0xFFFF;
          if (pulse_.rows < kMaxRows) {
            accumulate(cur, n);
            have_row_ = true;
            last_row_ = c;
          } else {
            pulse_.row_limit = true;
          }
          if (active_.range_sel == kRangeWindow && cur.index == win_end - 1) close(c, false);
        } else if (started_) {
          close(c, false);
        }
      }
      if (open_ && cur.last) close(c, false);
      prev_ = cur;
    }
  }
  // A pulse still open closes, aborted, at a boundary or busy_i's fall.
  const bool busy_fall = busy_prev_ && !in.busy;
  if (open_ && (in.boundary || busy_fall)) close(c, true);
  busy_prev_ = in.busy;
  if (in.boundary) active_ = in.shadow;
  ++now_;
  return out;
}

}  // namespace kudu_lsq
