// Bit-true reference model of the kudu-llrf per-sample path and pulse phasing,
// written from the specification (number formats, emulator, detuning, sample
// timeline and pulse life cycle). Every rounding and saturation point is the spec's.
#include "kudu_model.h"

#include <cmath>
#include <stdexcept>
#include <string>

namespace kudu {

namespace {

constexpr int kEFrac = 34;        // E format LSB 2^-34
constexpr int kSlopeToAcc = 4;    // slope LSB 2^-46 onto accumulator LSB 2^-50
constexpr int kAccToE = 16;       // accumulator LSB 2^-50 onto E LSB 2^-34
constexpr int kAccW = 48;         // detuning accumulator width
constexpr int kLaneW = 32;        // one component of a 64-bit word
constexpr int kCalFracLoss = 3;   // C, D: Q3.(N-3)
constexpr int kGainFracLoss = 9;  // GAIN: Q9.(N-9)
constexpr int kStateInt = 2;      // emulator state: Q2.(S-2)
constexpr uint32_t kCountMax = 0xFFFF;  // 16-bit status counters saturate
constexpr uint64_t kStatusBytes = 32;   // status record: 32 bytes, 32-byte aligned
constexpr int kPoleInShift = 4;         // E format (2^-34) onto Q2.38
constexpr int kPeakShift = 3;           // squares' LSB 2^-34 onto the peaks' 2^-31
constexpr int kAdcDelayMax = 14;        // adc_delay above 14 acts as 14
constexpr int kCtrlBase = 18;           // capture cycle to dac_update_o

uint32_t lane(uint64_t word, int which) { return static_cast<uint32_t>(word >> (kLaneW * which)); }

uint64_t lane_bits(int64_t value) { return static_cast<uint64_t>(static_cast<uint32_t>(value)); }

void check_config(const Config& cfg) {
  // The emulator shifts the F*(u - ub) product by SF - N + 1, which must not be negative.
  if (cfg.data_w < 2 || cfg.data_w > kLaneW || cfg.state_w < cfg.data_w + 1 || cfg.state_w > 62) {
    throw std::invalid_argument("kudu model: unsupported data_w " + std::to_string(cfg.data_w) +
                                " / state_w " + std::to_string(cfg.state_w));
  }
}

// Exact complex product, both components before any rounding.
void cmul(const Cplx& lhs, const Cplx& rhs, __int128& re, __int128& im) {
  re = static_cast<__int128>(lhs.re) * rhs.re - static_cast<__int128>(lhs.im) * rhs.im;
  im = static_cast<__int128>(lhs.re) * rhs.im + static_cast<__int128>(lhs.im) * rhs.re;
}

// Round half up by shift, then saturate to width; ORs the clamp into *sat.
int64_t round_sat(__int128 value, int shift, int width, bool* sat) {
  return saturate(round_half_up(value, shift), width, sat);
}

}  // namespace

// ---------------------------------------------------------------------------
// Arithmetic
// ---------------------------------------------------------------------------
__int128 round_half_up(__int128 value, int shift) {
  if (shift <= 0) return value;
  const __int128 half = static_cast<__int128>(1) << (shift - 1);
  return (value + half) >> shift;  // arithmetic shift: floor
}

int64_t saturate(__int128 value, int width, bool* clipped) {
  const __int128 max_val = (static_cast<__int128>(1) << (width - 1)) - 1;
  const __int128 min_val = -(static_cast<__int128>(1) << (width - 1));
  if (value > max_val) {
    if (clipped) *clipped = true;
    return static_cast<int64_t>(max_val);
  }
  if (value < min_val) {
    if (clipped) *clipped = true;
    return static_cast<int64_t>(min_val);
  }
  return static_cast<int64_t>(value);
}

int64_t neg_sat(int64_t value, int width) { return saturate(-static_cast<__int128>(value), width); }

int64_t sign_extend(uint64_t raw, int width) {
  if (width >= 64) return static_cast<int64_t>(raw);
  const uint64_t mask = (static_cast<uint64_t>(1) << width) - 1;
  const uint64_t sign = static_cast<uint64_t>(1) << (width - 1);
  const uint64_t low = raw & mask;
  return static_cast<int64_t>((low ^ sign) - sign);
}

// ---------------------------------------------------------------------------
// Descriptor, validation, word packing
// ---------------------------------------------------------------------------
uint64_t pack_cplx(const Cplx& value) { return lane_bits(value.re) | (lane_bits(value.im) << kLaneW); }

Cplx unpack_cplx(uint64_t word, int width) {
  Cplx value;
  value.re = sign_extend(lane(word, 0), width);
  value.im = sign_extend(lane(word, 1), width);
  return value;
}

Descriptor decode_descriptor(const uint64_t words[16], const Config& cfg) {
  Descriptor desc;
  const uint64_t w0 = words[0];
  desc.tag = lane(w0, 0);
  desc.fb_en = (w0 >> 32) & 1;
  desc.ff_en = (w0 >> 33) & 1;
  desc.cap_en = (w0 >> 34) & 1;
  desc.det_emu = (w0 >> 35) & 1;
  desc.emu_ext = (w0 >> 36) & 1;
  desc.pole_exact = (w0 >> 37) & 1;
  desc.fill_len = static_cast<uint32_t>(words[1] & 0xFFFF);
  desc.flat_len = static_cast<uint32_t>((words[1] >> 16) & 0xFFFF);
  desc.decay_len = static_cast<uint32_t>((words[1] >> 32) & 0xFFFF);
  desc.sp_base = lane(words[2], 0);
  desc.gain_base = lane(words[2], 1);
  desc.ff_base = lane(words[3], 0);
  desc.ucap_base = lane(words[3], 1);
  desc.vcap_base = lane(words[4], 0);
  desc.status_base = lane(words[4], 1);
  desc.c = unpack_cplx(words[5], cfg.data_w);
  desc.d = unpack_cplx(words[6], cfg.data_w);
  desc.u0 = unpack_cplx(words[7], cfg.data_w);
  desc.f = unpack_cplx(words[8], kLaneW);
  desc.w_half_t = sign_extend(lane(words[9], 0), kLaneW);
  desc.detune_start = sign_extend(lane(words[9], 1), kLaneW);
  desc.fill_slope = sign_extend(lane(words[10], 0), kLaneW);
  desc.flat_slope = sign_extend(lane(words[10], 1), kLaneW);
  desc.ub = unpack_cplx(words[11], cfg.data_w);
  desc.ub_start = static_cast<uint32_t>(words[12] & 0xFFFF);
  desc.ub_len = static_cast<uint32_t>((words[12] >> 16) & 0xFFFF);
  return desc;
}

void encode_descriptor(const Descriptor& desc, uint64_t words[16]) {
  for (int w = 0; w < 16; ++w) words[w] = 0;
  words[0] = static_cast<uint64_t>(desc.tag) | (static_cast<uint64_t>(desc.fb_en) << 32) |
             (static_cast<uint64_t>(desc.ff_en) << 33) | (static_cast<uint64_t>(desc.cap_en) << 34) |
             (static_cast<uint64_t>(desc.det_emu) << 35) | (static_cast<uint64_t>(desc.emu_ext) << 36) |
             (static_cast<uint64_t>(desc.pole_exact) << 37);
  words[1] = (static_cast<uint64_t>(desc.fill_len & 0xFFFF)) |
             (static_cast<uint64_t>(desc.flat_len & 0xFFFF) << 16) |
             (static_cast<uint64_t>(desc.decay_len & 0xFFFF) << 32);
  words[2] = static_cast<uint64_t>(desc.sp_base) | (static_cast<uint64_t>(desc.gain_base) << 32);
  words[3] = static_cast<uint64_t>(desc.ff_base) | (static_cast<uint64_t>(desc.ucap_base) << 32);
  words[4] = static_cast<uint64_t>(desc.vcap_base) | (static_cast<uint64_t>(desc.status_base) << 32);
  words[5] = pack_cplx(desc.c);
  words[6] = pack_cplx(desc.d);
  words[7] = pack_cplx(desc.u0);
  words[8] = pack_cplx(desc.f);
  words[9] = lane_bits(desc.w_half_t) | (lane_bits(desc.detune_start) << kLaneW);
  words[10] = lane_bits(desc.fill_slope) | (lane_bits(desc.flat_slope) << kLaneW);
  words[11] = pack_cplx(desc.ub);
  words[12] = static_cast<uint64_t>(desc.ub_start & 0xFFFF) |
              (static_cast<uint64_t>(desc.ub_len & 0xFFFF) << 16);
  words[15] = static_cast<uint64_t>(desc.tag);
}

FetchResult validate_descriptor(const Descriptor& desc, int max_samples, int axi_aw) {
  FetchResult result;
  const uint64_t n_tab = desc.n_tab();
  const uint64_t n_all = desc.n_all();
  const uint64_t space = static_cast<uint64_t>(1) << axi_aw;
  result.len_err = n_all == 0 || n_all > static_cast<uint64_t>(max_samples);
  // A buffer is bad when its base is misaligned or its last byte sits at or above
  // 2^AXI_AW, i.e. its exclusive end base + bytes lies beyond 2^AXI_AW.
  auto bad = [space](uint32_t base, uint64_t align, uint64_t bytes) {
    return (base % align) != 0 || static_cast<uint64_t>(base) + bytes > space;
  };
  bool align = false;
  if (desc.fb_en) align |= bad(desc.sp_base, 8, 8 * n_tab) || bad(desc.gain_base, 8, 8 * n_tab);
  if (desc.ff_en) align |= bad(desc.ff_base, 8, 8 * n_tab);
  if (desc.cap_en) align |= bad(desc.ucap_base, 8, 8 * n_all) || bad(desc.vcap_base, 8, 8 * n_all);
  result.status_ok = !bad(desc.status_base, kStatusBytes, kStatusBytes);
  result.align_err = align || !result.status_ok;
  return result;
}

// ---------------------------------------------------------------------------
// IF up-conversion and detector
// ---------------------------------------------------------------------------
int64_t upconvert(const Cplx& v_out, int phase, int data_w) {
  switch (phase & 3) {
    case 0: return v_out.re;
    case 1: return neg_sat(v_out.im, data_w);
    case 2: return neg_sat(v_out.re, data_w);
    default: return v_out.im;
  }
}

Detector::Detector(const Config& cfg) : cfg_(cfg) { check_config(cfg); }

void Detector::reset() { prev_ = 0; }

Cplx Detector::step(int64_t if_sample, int phase) {
  const int data_w = cfg_.data_w;
  Cplx iq;
  switch (phase & 3) {
    case 0:
      iq.re = if_sample;
      iq.im = prev_;
      break;
    case 1:
      iq.re = prev_;
      iq.im = neg_sat(if_sample, data_w);
      break;
    case 2:
      iq.re = neg_sat(if_sample, data_w);
      iq.im = neg_sat(prev_, data_w);
      break;
    default:
      iq.re = neg_sat(prev_, data_w);
      iq.im = if_sample;
      break;
  }
  prev_ = if_sample;
  return iq;
}

// ---------------------------------------------------------------------------
// Controller path (section 6.3)
// ---------------------------------------------------------------------------
CtrlResult controller(const Config& cfg, const Descriptor& active, const TableEntry& entry,
                      const Cplx& iq) {
  const int data_w = cfg.data_w;
  CtrlResult result;
  bool sat = false;
  __int128 re = 0;
  __int128 im = 0;

  cmul(active.c, iq, re, im);
  result.y.re = round_sat(re, data_w - kCalFracLoss, data_w, &sat);
  result.y.im = round_sat(im, data_w - kCalFracLoss, data_w, &sat);

  if (active.fb_en) {
    result.e.re = saturate(static_cast<__int128>(entry.sp.re) - result.y.re, data_w, &sat);
    result.e.im = saturate(static_cast<__int128>(entry.sp.im) - result.y.im, data_w, &sat);
  }

  // g is exact at N + 10 bits: |GAIN·e| stays below 512, so it is never clamped.
  cmul(entry.gain, result.e, re, im);
  const __int128 g_re = round_half_up(re, data_w - kGainFracLoss);
  const __int128 g_im = round_half_up(im, data_w - kGainFracLoss);
  const Cplx ff = active.ff_en ? entry.ff : Cplx{};
  result.w.re = saturate(g_re + ff.re, data_w, &sat);
  result.w.im = saturate(g_im + ff.im, data_w, &sat);

  cmul(active.d, result.w, re, im);
  const __int128 z_re = round_half_up(re, data_w - kCalFracLoss);
  const __int128 z_im = round_half_up(im, data_w - kCalFracLoss);
  result.u.re = saturate(z_re + active.u0.re, data_w, &sat);
  result.u.im = saturate(z_im + active.u0.im, data_w, &sat);

  result.sat = sat;
  return result;
}

// ---------------------------------------------------------------------------
// Detuning generator (section 6.5)
// ---------------------------------------------------------------------------
void Detuning::reset() { acc_ = 0; }

void Detuning::first(const Descriptor& active) {
  acc_ = static_cast<int64_t>(active.detune_start) * (static_cast<int64_t>(1) << kAccToE);
}

void Detuning::step(int slope_sel, const Descriptor& active) {
  int64_t slope = 0;
  if (slope_sel == 1) slope = active.fill_slope;
  if (slope_sel == 2) slope = active.flat_slope;
  if (slope_sel == 0) return;
  acc_ = saturate(static_cast<__int128>(acc_) + static_cast<__int128>(slope) * (1 << kSlopeToAcc),
                  kAccW);
}

int64_t Detuning::dw() const { return acc_ >> kAccToE; }  // floor: arithmetic shift

// ---------------------------------------------------------------------------
// Exact pole (section 6.7)
// ---------------------------------------------------------------------------
namespace {

PoleTables make_pole_tables() {
  PoleTables tables{};
  const double scale = std::ldexp(1.0, PoleTables::kFrac);
  // Hyperbolic shifts 3 ... 36 with 4 and 13 repeated, as convergence requires.
  int step = 0;
  double gain_hyp = 1.0;
  for (int shift = 3; shift <= 36; ++shift) {
    const int repeats = (shift == 4 || shift == 13) ? 2 : 1;
    for (int rep = 0; rep < repeats; ++rep) {
      tables.hyp_shift[step] = shift;
      tables.atanh[step] = std::llround(std::atanh(std::ldexp(1.0, -shift)) * scale);
      gain_hyp *= std::sqrt(1.0 - std::ldexp(1.0, -2 * shift));
      ++step;
    }
  }
  if (step != PoleTables::kHypSteps) throw std::logic_error("kudu model: hyperbolic step count");
  double gain_circ = 1.0;
  for (int s = 0; s < PoleTables::kCircSteps; ++s) {
    const int shift = PoleTables::kCircFirstShift + s;
    tables.atan[s] = std::llround(std::atan(std::ldexp(1.0, -shift)) * scale);
    gain_circ *= std::sqrt(1.0 + std::ldexp(1.0, -2 * shift));
  }
  tables.x0 = std::llround(scale / (gain_hyp * gain_circ));
  return tables;
}

int64_t g_pole_peak = 0;

void note_peak(int64_t value) {
  const int64_t magnitude = value < 0 ? -value : value;
  if (magnitude > g_pole_peak) g_pole_peak = magnitude;
}

}  // namespace

const PoleTables& pole_tables() {
  static const PoleTables tables = make_pole_tables();
  return tables;
}

int64_t pole_take_peak() {
  const int64_t peak = g_pole_peak;
  g_pole_peak = 0;
  return peak;
}

int64_t pole_radius(int64_t w_half_t) {
  const PoleTables& tables = pole_tables();
  int64_t x = tables.x0;
  int64_t y = 0;
  int64_t z = -static_cast<int64_t>(static_cast<int32_t>(w_half_t)) * (int64_t{1} << kPoleInShift);
  note_peak(z);
  for (int s = 0; s < PoleTables::kHypSteps; ++s) {
    const int shift = tables.hyp_shift[s];
    const int64_t dx = y >> shift;  // arithmetic shift: floor
    const int64_t dy = x >> shift;
    if (z >= 0) {
      x += dx;
      y += dy;
      z -= tables.atanh[s];
    } else {
      x -= dx;
      y -= dy;
      z += tables.atanh[s];
    }
    note_peak(x);
    note_peak(y);
    note_peak(z);
  }
  const int64_t radius = x + y;
  note_peak(radius);
  return radius;
}

PoleCoef pole_rotate(int64_t radius, int64_t dw) {
  const PoleTables& tables = pole_tables();
  int64_t x = radius;
  int64_t y = 0;
  int64_t z = static_cast<int64_t>(static_cast<int32_t>(dw)) * (int64_t{1} << kPoleInShift);
  note_peak(z);
  for (int s = 0; s < PoleTables::kCircSteps; ++s) {
    const int shift = PoleTables::kCircFirstShift + s;
    const int64_t dx = y >> shift;
    const int64_t dy = x >> shift;
    if (z >= 0) {
      x -= dx;
      y += dy;
      z -= tables.atan[s];
    } else {
      x += dx;
      y -= dy;
      z += tables.atan[s];
    }
    note_peak(x);
    note_peak(y);
    note_peak(z);
  }
  PoleCoef coef;
  const __int128 one = static_cast<__int128>(1) << kEFrac;
  coef.a = saturate(one - round_half_up(x, kPoleInShift), kLaneW);
  coef.b = saturate(round_half_up(y, kPoleInShift), kLaneW);
  return coef;
}

PoleCoef pole(int64_t w_half_t, int64_t dw) { return pole_rotate(pole_radius(w_half_t), dw); }

// ---------------------------------------------------------------------------
// Emulator (section 6.4)
// ---------------------------------------------------------------------------
Emulator::Emulator(const Config& cfg) : cfg_(cfg) { check_config(cfg); }

void Emulator::reset() {
  state_ = Cplx{};
  state_sat_ = false;
  out_sat_ = false;
}

void Emulator::update(const Descriptor& active, int64_t dw, const Cplx& drive, const Cplx& beam,
                      bool clear_first) {
  update_ab(PoleCoef{active.w_half_t, dw}, active.f, drive, beam, clear_first);
}

void Emulator::update_ab(const PoleCoef& ab, const Cplx& f, const Cplx& drive, const Cplx& beam,
                         bool clear_first, int if_phase) {
  const int data_w = cfg_.data_w;
  const int sf = cfg_.state_w - kStateInt;
  const int in_shift = sf - data_w + 1;  // F·e has LSB 2^-(34+N-1); the sums have 2^-(34+SF)
  const Cplx v_prev = clear_first ? Cplx{} : state_;
  const __int128 coef_a = ab.a;
  const __int128 coef_b = ab.b;
  const __int128 fr = f.re;
  const __int128 fi = f.im;
  const __int128 er = static_cast<__int128>(drive.re) - beam.re;
  const __int128 ei = static_cast<__int128>(drive.im) - beam.im;
  const __int128 vr = v_prev.re;
  const __int128 vi = v_prev.im;
  const __int128 one = static_cast<__int128>(1) << kEFrac;
  const __int128 scale = static_cast<__int128>(1) << in_shift;

  const __int128 sum_re = vr * one - coef_a * vr - coef_b * vi + (fr * er - fi * ei) * scale;
  const __int128 sum_im = vi * one - coef_a * vi + coef_b * vr + (fr * ei + fi * er) * scale;
  bool state_clip = false;
  state_.re = round_sat(sum_re, kEFrac, cfg_.state_w, &state_clip);
  state_.im = round_sat(sum_im, kEFrac, cfg_.state_w, &state_clip);
  state_sat_ = state_clip;

  // Output rounding; then the IF sample's negation for the next tick's phase.
  const int shift = sf - data_w + 1;
  bool out_clip = false;
  Cplx rounded;
  rounded.re = round_sat(state_.re, shift, data_w, &out_clip);
  rounded.im = round_sat(state_.im, shift, data_w, &out_clip);
  if (if_phase >= 0) {
    const int64_t data_min = -(int64_t{1} << (data_w - 1));
    const int next = (if_phase + 1) & 3;
    if (next == 1 && rounded.im == data_min) out_clip = true;  // -vQ
    if (next == 2 && rounded.re == data_min) out_clip = true;  // -vI
  }
  out_sat_ = out_clip;
}

Cplx Emulator::out() const {
  const int data_w = cfg_.data_w;
  const int shift = cfg_.state_w - kStateInt - data_w + 1;
  Cplx rounded;
  rounded.re = round_sat(state_.re, shift, data_w, nullptr);
  rounded.im = round_sat(state_.im, shift, data_w, nullptr);
  return rounded;
}

// ---------------------------------------------------------------------------
// Timing (sections 6.3 and 8.1)
// ---------------------------------------------------------------------------
int ctrl_latency(int adc_delay) {
  int delay = adc_delay < 0 ? 0 : adc_delay;
  if (delay > kAdcDelayMax) delay = kAdcDelayMax;
  return kCtrlBase + delay;
}

int64_t abort_seen_cycle(AbortCause cause, int64_t event_cycle) {
  switch (cause) {
    case AbortCause::RdErr: return event_cycle + 2;        // R handshake h: seen at h + 2
    case AbortCause::WrErr: return event_cycle + 2;        // B handshake h: seen at h + 2
    case AbortCause::CapOverflow: return event_cycle + 1;  // dac_update_o cycle u: u + 1
    case AbortCause::Interlock: return event_cycle + 2;    // first high at an edge p: p + 2
  }
  throw std::invalid_argument("kudu model: unknown abort cause");
}

int64_t trigger_seen_cycle(int64_t first_high) { return first_high + 2; }

int64_t drive_zero_cycle(int64_t seen_cycle) { return seen_cycle + 3; }

int abort_index_for_cycle(int64_t seen_cycle, int64_t first_tick_cycle, int sample_div,
                          int adc_delay, int n_all) {
  if (sample_div <= 0) throw std::invalid_argument("kudu model: sample_div must be positive");
  const int64_t decision0 = first_tick_cycle + ctrl_latency(adc_delay) - 1;
  int64_t index = 0;
  if (seen_cycle >= decision0) index = (seen_cycle - decision0) / sample_div + 1;
  if (index > n_all) index = n_all;
  return static_cast<int>(index);
}

uint32_t peak_square(const Cplx& value) {
  const __int128 square = static_cast<__int128>(value.re) * value.re +
                          static_cast<__int128>(value.im) * value.im;
  const __int128 scaled = square >> kPeakShift;
  const __int128 max_val = 0xFFFFFFFFLL;
  return static_cast<uint32_t>(scaled > max_val ? max_val : scaled);
}

// ---------------------------------------------------------------------------
// Whole per-sample path with pulse phasing (sections 7 and 8)
// ---------------------------------------------------------------------------
// Conventions where the specification leaves the sample-level view open:
// - abort_from(sample) suppresses that sample and later ones; they are still reported with
//   their nominal role and index and aborted set (drive, capture, beam, sat
//   count all off, emulator drive and beam zero, detuning held).
// - abort_from(0) on a pulse that has not reached its first sample is a cut
//   before the active-set load (late start, interlock in wait-start): the
//   active set, detuning and emulator state are left as they were. With
//   after_load the set loads and sample 0 is suppressed like any later one.
// - A sample that pops no table entry (decay, between pulses, aborted) sees a
//   zero entry; only its drive-independent outputs (y, capture v) matter.
// - Tables shorter than n_tab read as zero for the missing entries.
// - The pole form is the active descriptor's: a first-order set uses
//   (w_half_t, dw) at every update; an exact set uses pole(w_half_t, dw) for a
//   pulse sample's update and holds the previous (A, B) for every other update.
Model::Model(const Config& cfg) : cfg_(cfg), detector_(cfg), emulator_(cfg) { reset(); }

void Model::reset() {
  active_ = Descriptor{};
  pending_ = Descriptor{};
  tables_.clear();
  armed_ = false;
  ticks_to_first_ = 0;
  index_ = -1;
  abort_index_ = -1;
  abort_after_load_ = false;
  phase_ = 0;
  emu_if_ = 0;
  ab_ = PoleCoef{};
  mon_ = TickOut{};
  clear_stats();
  detector_.reset();
  detuning_.reset();
  emulator_.reset();
}

void Model::clear_stats() {
  sat_count_ = 0;
  peak_drive_sq_ = 0;
  peak_field_sq_ = 0;
  emu_sat_count_ = 0;
  emu_state_sat_ = false;
  emu_out_sat_ = false;
}

bool Model::pulse_running() const {
  if (armed_) return true;
  if (index_ < 0) return false;
  const int next = index_ + 1;
  if (next >= static_cast<int>(pending_.n_all())) return false;
  return abort_index_ < 0 || next < abort_index_;
}

void Model::arm_pulse(const Descriptor& desc, const std::vector<TableEntry>& tables,
                      int ticks_until_first) {
  if (pulse_running()) throw std::logic_error("kudu model: arm_pulse while a pulse is running");
  pending_ = desc;
  tables_ = tables;
  armed_ = true;
  ticks_to_first_ = ticks_until_first < 1 ? 1 : ticks_until_first;
  index_ = -1;  // an aborted tail of the previous pulse ends here
  abort_index_ = -1;
  abort_after_load_ = false;
  clear_stats();
}

void Model::abort_from(int sample, bool after_load) {
  if (!armed_ && index_ < 0) return;
  const int from = sample < 0 ? 0 : sample;
  if (abort_index_ < 0 || from < abort_index_) {
    abort_index_ = from;
    abort_after_load_ = after_load;
  }
}

TickOut Model::tick(const TickIn& in) {
  const int data_w = cfg_.data_w;
  TickOut out;
  out.phase = phase_;
  phase_ = (phase_ + 1) & 3;

  // Advance the pulse: the active set loads at the pre-tick before sample 0,
  // so this sample and everything after it runs on the new settings.
  if (armed_) {
    if (--ticks_to_first_ == 0) {
      armed_ = false;
      index_ = 0;
      const bool cut_before_load = abort_index_ == 0 && !abort_after_load_;
      if (!cut_before_load) active_ = pending_;
    }
  } else if (index_ >= 0) {
    ++index_;
    if (index_ >= static_cast<int>(pending_.n_all())) index_ = -1;
  }

  const int sample = index_;
  const bool in_pulse = sample >= 0;
  if (in_pulse) {
    const int fill = static_cast<int>(pending_.fill_len);
    const int n_tab = static_cast<int>(pending_.n_tab());
    out.role = sample < fill ? Role::Fill : (sample < n_tab ? Role::Flattop : Role::Decay);
    out.index = sample;
    out.aborted = abort_index_ >= 0 && sample >= abort_index_;
  }
  const bool active = in_pulse && !out.aborted;
  const bool table_sample = out.role == Role::Fill || out.role == Role::Flattop;
  out.drive_en = active && table_sample;

  // IF mux and detector run at every tick, in and between pulses.
  out.x = active_.det_emu ? emu_if_ : sign_extend(static_cast<uint64_t>(in.adc), data_w);
  out.iq = detector_.step(out.x, out.phase);

  TableEntry entry;
  if (out.drive_en && sample < static_cast<int>(tables_.size())) entry = tables_[sample];
  out.ctrl = controller(cfg_, active_, entry, out.iq);
  out.dac = out.drive_en ? out.ctrl.u : Cplx{};
  out.sat_counted = out.drive_en && out.ctrl.sat;
  if (out.sat_counted && static_cast<uint32_t>(sat_count_) < kCountMax) ++sat_count_;

  out.capture = active && active_.cap_en;
  if (out.capture) {
    out.cap_u = out.dac;
    out.cap_v = out.ctrl.y;
  }

  if (out.drive_en) {
    if (active_.emu_ext) {
      out.emu_drive.re = sign_extend(static_cast<uint64_t>(in.ext.re), data_w);
      out.emu_drive.im = sign_extend(static_cast<uint64_t>(in.ext.im), data_w);
    } else {
      out.emu_drive = out.dac;
    }
  }
  const int64_t ub_start = active_.ub_start;
  const int64_t ub_end = ub_start + active_.ub_len;
  if (active && sample >= ub_start && sample < ub_end) out.emu_beam = active_.ub;

  // Detuning: start value at the first sample, a step by the sample's own phase
  // after it, held in decay, between pulses and for suppressed samples.
  const bool first = active && sample == 0;
  if (first) {
    detuning_.first(active_);
  } else if (active) {
    const int slope_sel = out.role == Role::Fill ? 1 : (out.role == Role::Flattop ? 2 : 0);
    detuning_.step(slope_sel, active_);
  }
  out.dw = detuning_.dw();

  // Pole form of the active set, with the hold rule of 6.7.
  if (!active_.pole_exact) {
    ab_ = PoleCoef{active_.w_half_t, out.dw};
  } else if (active) {
    ab_ = pole(active_.w_half_t, out.dw);
  }
  out.ab = ab_;

  emulator_.update_ab(ab_, active_.f, out.emu_drive, out.emu_beam, first, out.phase);
  out.emu_state_sat = emulator_.state_sat();
  out.emu_out_sat = emulator_.out_sat();
  out.emu_v = emulator_.out();
  emu_if_ = emulator_.if_sample(phase_);  // for the next tick's phase
  out.emu_if_next = emu_if_;

  // Pulse statistics (6.8) and the monitor port (6.9) cover pulse samples only.
  if (active) {
    const uint32_t drive_sq = peak_square(out.dac);
    const uint32_t field_sq = peak_square(out.ctrl.y);
    if (drive_sq > peak_drive_sq_) peak_drive_sq_ = drive_sq;
    if (field_sq > peak_field_sq_) peak_field_sq_ = field_sq;
    if (out.emu_state_sat || out.emu_out_sat) {
      if (static_cast<uint32_t>(emu_sat_count_) < kCountMax) ++emu_sat_count_;
    }
    emu_state_sat_ = emu_state_sat_ || out.emu_state_sat;
    emu_out_sat_ = emu_out_sat_ || out.emu_out_sat;
    mon_.mon_u = out.dac;
    mon_.mon_v = out.ctrl.y;
    mon_.mon_index = sample;
    mon_.mon_phase = out.role == Role::Fill ? 1 : (out.role == Role::Flattop ? 2 : 3);
    mon_.mon_first = sample == 0;
    mon_.mon_last = sample == static_cast<int>(pending_.n_all()) - 1;
  }
  out.mon_valid = active;
  out.mon_u = mon_.mon_u;
  out.mon_v = mon_.mon_v;
  out.mon_index = mon_.mon_index;
  out.mon_phase = mon_.mon_phase;
  out.mon_first = mon_.mon_first;
  out.mon_last = mon_.mon_last;
  return out;
}

}  // namespace kudu
