// Bit-true reference model of kudu_predistort: index and fraction over |u|^2,
// interpolation, correction, saturation, and the cycle timing of the table
// swap, zero follow and saturation count, from the specification alone.
#include "kudu_predistort_model.h"

#include <cstdlib>
#include <stdexcept>

namespace kudu_pd {

int Params::log_depth() const {
  int bits = 0;
  while ((1 << bits) < depth) ++bits;
  return bits;
}

__int128 round_half_up(__int128 value, int shift) {
  if (shift == 0) return value;
  const __int128 half = static_cast<__int128>(1) << (shift - 1);
  const __int128 sum = value + half;
  // Arithmetic shift of a negative value rounds towards minus infinity (floor).
  return sum >> shift;
}

int64_t saturate(__int128 value, int width, bool* clipped) {
  const __int128 hi = (static_cast<__int128>(1) << (width - 1)) - 1;
  const __int128 lo = -(static_cast<__int128>(1) << (width - 1));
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
  const uint64_t mask = (width >= 64) ? ~uint64_t{0} : ((uint64_t{1} << width) - 1);
  const uint64_t sign = uint64_t{1} << (width - 1);
  const uint64_t value = raw & mask;
  return static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign);
}

uint64_t square_sum(const Pair& u) {
  return static_cast<uint64_t>(u.re * u.re) + static_cast<uint64_t>(u.im * u.im);
}

Position position(uint64_t square, const Params& params) {
  const int n = params.data_w;
  const int ln = params.log_depth();
  const int index_shift = 2 * n - 2 - ln;
  const int frac_shift = index_shift - kFracW;
  if (frac_shift < 0) throw std::invalid_argument("kudu_pd: DATA_W and DEPTH leave no fraction bits");
  const uint64_t one = uint64_t{1} << (2 * n - 2);
  const uint64_t j_raw = square >> index_shift;
  const uint32_t f_raw = static_cast<uint32_t>((square >> frac_shift) & ((uint64_t{1} << kFracW) - 1));
  Position pos;
  if (square >= one || j_raw >= static_cast<uint64_t>(params.depth - 1)) {
    pos.index = params.depth - 1;
    pos.frac = 0;
    pos.clamped = true;
  } else {
    pos.index = static_cast<int>(j_raw);
    pos.frac = f_raw;
  }
  return pos;
}

static int64_t interpolate_one(int64_t base, int64_t next, uint32_t frac) {
  const __int128 delta = static_cast<__int128>(next) - base;
  const __int128 sum = (static_cast<__int128>(base) << kFracW) + static_cast<__int128>(frac) * delta +
                       (static_cast<__int128>(1) << (kFracW - 1));
  return static_cast<int64_t>(sum >> kFracW);
}

Pair interpolate(const Pair& base, const Pair& next, uint32_t frac) {
  return {interpolate_one(base.re, next.re, frac), interpolate_one(base.im, next.im, frac)};
}

Pair correct(const Pair& corr, const Pair& u, int data_w, bool* sat) {
  const __int128 pr = static_cast<__int128>(corr.re) * u.re - static_cast<__int128>(corr.im) * u.im;
  const __int128 pi = static_cast<__int128>(corr.re) * u.im + static_cast<__int128>(corr.im) * u.re;
  bool clip_re = false;
  bool clip_im = false;
  Pair out;
  out.re = saturate(round_half_up(pr, data_w - 3), data_w, &clip_re);
  out.im = saturate(round_half_up(pi, data_w - 3), data_w, &clip_im);
  if (sat) *sat = clip_re || clip_im;
  return out;
}

Pair predistort(const Bank& bank, const Pair& u, const Params& params, bool* sat, bool* defined) {
  const Position pos = position(square_sum(u), params);
  const Pair& base = bank.entry[pos.index];
  bool known = bank.known[pos.index];
  Pair next = base;
  if (pos.frac != 0) {
    // With f = 0 the neighbour does not matter (and does not exist at the last entry).
    next = bank.entry[pos.index + 1];
    known = known && bank.known[pos.index + 1];
  }
  const Pair corr = interpolate(base, next, pos.frac);
  if (defined) *defined = known;
  return correct(corr, u, params.data_w, sat);
}

uint64_t pack_entry(const Pair& entry, int data_w) {
  const uint64_t mask = (uint64_t{1} << data_w) - 1;
  return (static_cast<uint64_t>(entry.re) & mask) | ((static_cast<uint64_t>(entry.im) & mask) << data_w);
}

Predistort::Predistort(const Params& params) : params_(params) {
  if (params.depth < 16 || (params.depth & (params.depth - 1)) != 0) {
    throw std::invalid_argument("kudu_pd: DEPTH must be a power of two of at least 16");
  }
  for (Bank& bank : banks_) {
    bank.entry.assign(params.depth, Pair{});
    bank.known.assign(params.depth, false);
  }
  reset();
}

void Predistort::reset() {
  active_ = 0;
  pending_ = false;
  table_valid_ = false;
  active_bypass_ = true;
  wr_pending_ = false;
  zero_prev_ = true;
  flight_.clear();
  out_ = CycleOut{};
  last_ = SampleTrace{};
}

void Predistort::step(const CycleIn& in) {
  const uint64_t now = cycle_;

  // A new sample enters in its in_valid cycle (cycle 0).
  if (in.in_valid) {
    InFlight sample;
    sample.trace.in_cycle = now;
    sample.trace.in = in.in;
    flight_.push_back(sample);
  }

  // Read cycle (cycle 3): bank, bypass and table_valid as they stand in this
  // cycle; the bank holds every write of earlier cycles (this cycle's write,
  // if any, goes to the other bank).
  for (InFlight& sample : flight_) {
    if (sample.read_done || now != sample.trace.in_cycle + 3) continue;
    sample.read_done = true;
    sample.trace.bank = active_;
    sample.trace.bypass = active_bypass_ || !table_valid_;
    if (sample.trace.bypass) {
      sample.trace.delivered = sample.trace.in;
      sample.trace.sat = false;
      sample.trace.defined = true;
    } else {
      bool sat = false;
      bool defined = true;
      sample.trace.delivered = predistort(banks_[active_], sample.trace.in, params_, &sat, &defined);
      sample.trace.sat = sat;
      sample.trace.defined = defined;
    }
  }

  // Load cycle (cycle 11): output register, flag and count (sections 5.5, 8).
  CycleOut next = out_;
  next.out_valid = false;
  bool loaded = false;
  bool loaded_sat = false;
  while (!flight_.empty() && flight_.front().trace.in_cycle + (kLatency - 1) == now) {
    SampleTrace trace = flight_.front().trace;
    flight_.pop_front();
    loaded = true;
    if (zero_prev_) {
      trace.zero_follow = true;
      trace.delivered = Pair{};
      trace.sat = false;
      trace.defined = true;
    }
    loaded_sat = trace.sat;
    next.out_valid = true;
    last_ = trace;
    if (!zero_prev_) {
      next.out = trace.delivered;
      next.sat = trace.sat;
      next.defined = trace.defined;
    }
  }
  if (zero_prev_) {
    next.out = Pair{};
    next.sat = false;
    next.defined = true;
  }
  if (in.boundary) {
    next.sat_count = (loaded && loaded_sat) ? 1 : 0;
    next.sat_sticky = loaded && loaded_sat;
  } else if (loaded && loaded_sat) {
    next.sat_sticky = true;
    if (next.sat_count < kCountMax) ++next.sat_count;
  }

  // Write port: the write registered last cycle lands now in this cycle's
  // shadow bank; this cycle's write is registered.
  if (wr_pending_) {
    Bank& shadow = banks_[1 - active_];
    shadow.entry[wr_addr_q_] = wr_data_q_;
    shadow.known[wr_addr_q_] = true;
  }
  wr_pending_ = in.wr_valid;
  wr_addr_q_ = in.wr_addr & (params_.depth - 1);
  wr_data_q_ = in.wr_data;

  // Swap control (section 7), effective from the next cycle.
  const bool pend = pending_ || in.commit;
  if (in.boundary) {
    if (pend) {
      active_ = 1 - active_;
      table_valid_ = true;
      pending_ = false;
    }
    active_bypass_ = in.cfg_bypass;
  } else {
    pending_ = pend;
  }
  next.active_bank = active_;
  next.swap_pending = pending_;
  next.table_valid = table_valid_;

  zero_prev_ = (in.in.re == 0 && in.in.im == 0);
  out_ = next;
  ++cycle_;
}

}  // namespace kudu_pd
