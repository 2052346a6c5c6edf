// Bit-true reference model of the kudu-llrf per-sample path and pulse phasing.
// Written from the specification; every expected value of the tests comes from here.
#pragma once

#include <cstdint>
#include <vector>

namespace kudu {

struct Config {
  int data_w = 18;   // DATA_W
  int state_w = 32;  // STATE_W
};

struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
  bool operator==(const Cplx& other) const { return re == other.re && im == other.im; }
  bool operator!=(const Cplx& other) const { return !(*this == other); }
};

// ---------------------------------------------------------------------------
// Arithmetic of section 6
// ---------------------------------------------------------------------------
// floor((value + 2^(shift-1)) / 2^shift); shift 0 returns value.
__int128 round_half_up(__int128 value, int shift);
// Clamp to a width-bit two's complement range; sets *clipped (if given) when it clamps.
int64_t saturate(__int128 value, int width, bool* clipped = nullptr);
// Saturating negation at width bits.
int64_t neg_sat(int64_t value, int width);
// Sign-extend the low width bits of raw.
int64_t sign_extend(uint64_t raw, int width);

// ---------------------------------------------------------------------------
// Descriptor (section 5.1)
// ---------------------------------------------------------------------------
struct Descriptor {
  uint32_t tag = 0;
  bool fb_en = false, ff_en = false, cap_en = false, det_emu = false, emu_ext = false;
  bool pole_exact = false;    // word 0 bit 37: emulator pole 0 first-order, 1 exact
  uint32_t fill_len = 0, flat_len = 0, decay_len = 0;
  uint32_t sp_base = 0, gain_base = 0, ff_base = 0, ucap_base = 0, vcap_base = 0, status_base = 0;
  Cplx c, d, u0;              // data-width fields, sign-extended
  Cplx f;                     // E format
  int64_t w_half_t = 0;       // E format, signed 32-bit
  int64_t detune_start = 0;   // E format
  int64_t fill_slope = 0;     // LSB 2^-46, signed 32-bit
  int64_t flat_slope = 0;
  Cplx ub;                    // data width
  uint32_t ub_start = 0, ub_len = 0;

  uint32_t n_tab() const { return fill_len + flat_len; }
  uint32_t n_all() const { return fill_len + flat_len + decay_len; }
};

Descriptor decode_descriptor(const uint64_t words[16], const Config& cfg);
// Words 13 and 14 are written as zero; both tags from desc.tag.
void encode_descriptor(const Descriptor& desc, uint64_t words[16]);

struct FetchResult {
  bool bus_err = false, torn = false, len_err = false, align_err = false, status_ok = false;
  bool ok() const { return !bus_err && !torn && !len_err && !align_err; }
};
// Validation of section 8.4 (no bus error or tear here). The status record is
// 32 bytes at a 32-byte aligned base.
FetchResult validate_descriptor(const Descriptor& desc, int max_samples, int axi_aw);

// Table and capture word packing (sections 5.2, 5.3).
uint64_t pack_cplx(const Cplx& value);            // components sign-extended to 32-bit lanes
Cplx unpack_cplx(uint64_t word, int width);   // low width bits of each lane

// ---------------------------------------------------------------------------
// Exact pole (section 6.7): shift-and-add iterations in Q2.38
// ---------------------------------------------------------------------------
// (A, B) of 6.4 in E format: E_k - 1 = -A + iB.
struct PoleCoef {
  int64_t a = 0;
  int64_t b = 0;
  bool operator==(const PoleCoef& other) const { return a == other.a && b == other.b; }
  bool operator!=(const PoleCoef& other) const { return !(*this == other); }
};

// The constants of 6.7, evaluated in double precision from their formulas.
struct PoleTables {
  static constexpr int kHypSteps = 36;
  static constexpr int kCircSteps = 34;
  static constexpr int kCircFirstShift = 3;
  static constexpr int kWidth = 40;  // PoleW
  static constexpr int kFrac = 38;   // PoleFrac
  int hyp_shift[kHypSteps];          // 3, 4, 4, 5, ..., 13, 13, 14, ..., 36
  int64_t atanh[kHypSteps];          // round(atanh(2^-i) * 2^38), i = hyp_shift[s]
  int64_t atan[kCircSteps];          // round(atan(2^-(3+s)) * 2^38)
  int64_t x0;                        // round(2^38 / (K_h * K_c))
};
const PoleTables& pole_tables();

// r of 6.7 step 1, Q2.38: exp(-w_half_t) / K_c from the hyperbolic iterations.
int64_t pole_radius(int64_t w_half_t);
// Steps 2 and 3 from a radius r of step 1 and a detuning d (E format).
PoleCoef pole_rotate(int64_t radius, int64_t dw);
// 6.7 steps 1-3: pole_rotate(pole_radius(w_half_t), dw).
PoleCoef pole(int64_t w_half_t, int64_t dw);
// Largest |x|, |y| or |z| seen inside the iterations since the last call (for the
// self-check that every add is exact in 40 bits); resets to zero.
int64_t pole_take_peak();

// ---------------------------------------------------------------------------
// Units
// ---------------------------------------------------------------------------
struct TableEntry {
  Cplx sp, gain, ff;
};

// IF up-conversion of section 6.6.
int64_t upconvert(const Cplx& v_out, int phase, int data_w);

class Detector {  // section 6.2
 public:
  explicit Detector(const Config& cfg);
  void reset();                          // x_(n-1) = 0
  Cplx step(int64_t if_sample, int phase);  // returns (I, Q) of this sample
 private:
  Config cfg_;
  int64_t prev_ = 0;
};

struct CtrlResult {
  Cplx y;      // calibrated field, captured as v_k
  Cplx e;      // error
  Cplx w;      // after GAIN and FF
  Cplx u;      // u' before drive gating
  bool sat = false;
};
// Section 6.3, one sample; coefficients from the active descriptor.
CtrlResult controller(const Config& cfg, const Descriptor& active, const TableEntry& entry,
                      const Cplx& iq);

class Detuning {  // section 6.5
 public:
  void reset();                                      // acc = 0
  void first(const Descriptor& active);              // acc = start * 2^16
  void step(int slope_sel, const Descriptor& active); // 0 none, 1 fill, 2 flattop
  int64_t dw() const;                                // floor(acc / 2^16)
  int64_t acc() const { return acc_; }
 private:
  int64_t acc_ = 0;
};

class Emulator {  // section 6.4
 public:
  explicit Emulator(const Config& cfg);
  void reset();
  // One update; clear_first starts from zero state (a pulse's first sample).
  // The first-order form: update_ab({active.w_half_t, dw}, active.f, ...).
  void update(const Descriptor& active, int64_t dw, const Cplx& drive, const Cplx& beam,
              bool clear_first);
  // One update with the coefficients (A, B) of 6.4. if_phase is the IF phase taken
  // with the update (the RTL's if_phase_i); the IF sample it makes is for phase
  // if_phase + 1, and its negation clip counts in out_sat(). With if_phase < 0 only
  // the output rounding's clip counts.
  void update_ab(const PoleCoef& ab, const Cplx& f, const Cplx& drive, const Cplx& beam,
                 bool clear_first, int if_phase = -1);
  Cplx state() const { return state_; }
  Cplx out() const;                       // rounded to DATA_W
  int64_t if_sample(int phase) const { return upconvert(out(), phase, cfg_.data_w); }
  bool state_sat() const { return state_sat_; }  // either sat_S of the last update clipped
  bool out_sat() const { return out_sat_; }      // v_out or the IF negation clipped
 private:
  Config cfg_;
  Cplx state_;
  bool state_sat_ = false;
  bool out_sat_ = false;
};

// ---------------------------------------------------------------------------
// Timing of sections 6.3 and 8.1
// ---------------------------------------------------------------------------
// Strobe to DAC update: 18 + min(adc_delay, 14) cycles.
int ctrl_latency(int adc_delay);
enum class AbortCause { RdErr, WrErr, CapOverflow, Interlock };
// Cycle the sequencer sees the cause in: RRESP/BRESP handshake + 2, the
// dac_update_o cycle of the overflowing push + 1, interlock_i first high + 2.
int64_t abort_seen_cycle(AbortCause cause, int64_t event_cycle);
// A trigger edge at the pin, trig_i first high at an edge in cycle p, is seen by the sequencer
// in p + 2 (the two-flop synchronizer, as for interlock_i): the cycle E of 8.1.
int64_t trigger_seen_cycle(int64_t first_high);
// An abort cause, or the interlock in any phase, seen in cycle c: the role clears at c + 1,
// force_zero rises at c + 2 and the DAC pins are zero from c + 3. After an interlock outside
// fetch..decay (a pulse ended on a fill or flattop sample, whose drive still holds) the pins
// stay zero until the next pulse's active-set load.
int64_t drive_zero_cycle(int64_t seen_cycle);
// Smallest k >= 0 with seen_cycle < first_tick_cycle + k*sample_div + ctrl_latency(adc_delay) - 1
// (sample k's decision cycle), capped at n_all.
int abort_index_for_cycle(int64_t seen_cycle, int64_t first_tick_cycle, int sample_div,
                          int adc_delay, int n_all);

// ---------------------------------------------------------------------------
// Whole per-sample path, tick by tick, with pulse phasing (sections 7 and 8)
// ---------------------------------------------------------------------------
enum class Role { Idle, Fill, Flattop, Decay };

struct TickIn {
  int64_t adc = 0;   // adc_data_i at this tick
  Cplx ext;          // ext_drive pins at this sample's DAC update
};

struct TickOut {
  int phase = 0;          // IF phase of this tick
  int64_t x = 0;          // IF mux output
  Cplx iq;                // detector output
  CtrlResult ctrl;        // controller internals
  Role role = Role::Idle;
  int index = -1;         // sample index in the pulse, -1 between pulses
  bool aborted = false;   // suppressed by an abort
  bool drive_en = false;
  Cplx dac;               // DAC pins after this sample's update
  bool sat_counted = false;  // counts in sat_count
  bool capture = false;   // writes (cap_u, cap_v)
  Cplx cap_u, cap_v;
  Cplx emu_drive, emu_beam;
  int64_t dw = 0;
  PoleCoef ab;            // (A, B) of this sample's emulator update
  bool emu_state_sat = false, emu_out_sat = false;  // of this sample's update
  Cplx emu_v;             // emulator output after this sample's update (emu_v_*_o)
  int64_t emu_if_next = 0;  // emu_if_o for the next tick
  // Monitor port for this sample (6.9): mon_valid for a pulse sample only; the
  // other fields hold their last values between valids (zero after reset).
  bool mon_valid = false;
  Cplx mon_u, mon_v;
  int mon_index = 0;
  int mon_phase = 0;      // 1 fill, 2 flattop, 3 decay
  bool mon_first = false, mon_last = false;
};

class Model {
 public:
  explicit Model(const Config& cfg);
  void reset();  // as after rst_ni: active set zero, detector and emulator cleared, phase 0 next

  // Arm a pulse whose first sample is the n-th tick from now (n >= 1: the next tick is 1).
  // The descriptor becomes active just before that tick; tables hold n_tab entries.
  // Clears the pulse's counts and statistics as clear_stats() does.
  void arm_pulse(const Descriptor& desc, const std::vector<TableEntry>& tables, int ticks_until_first);
  // Suppress every sample of the armed or running pulse from this sample index on.
  // abort_from(0) before the first sample is a cut before the active-set load (late
  // start, an abort seen before the pre-tick); with after_load the set loads at the
  // first sample and sample 0 is suppressed (a cause seen between the load and
  // sample 0's decision cycle).
  void abort_from(int sample, bool after_load = false);
  bool pulse_running() const;   // armed or still inside fill, flattop or decay

  TickOut tick(const TickIn& in);   // one sample

  const Descriptor& active() const { return active_; }
  int sat_count() const { return sat_count_; }  // of the current or last pulse

  // Pulse statistics of 6.8 (and sat_count) cleared, as at an accepted trigger.
  void clear_stats();
  uint32_t peak_drive_sq() const { return peak_drive_sq_; }
  uint32_t peak_field_sq() const { return peak_field_sq_; }
  int emu_sat_count() const { return emu_sat_count_; }
  bool emu_state_sat() const { return emu_state_sat_; }
  bool emu_out_sat() const { return emu_out_sat_; }
  PoleCoef coef() const { return ab_; }   // (A, B) of the last update

 private:
  Config cfg_;
  Descriptor active_{};
  Descriptor pending_{};
  std::vector<TableEntry> tables_;
  bool armed_ = false;
  int ticks_to_first_ = 0;
  int index_ = -1;
  int abort_index_ = -1;
  bool abort_after_load_ = false;
  int phase_ = 0;
  int sat_count_ = 0;
  int64_t emu_if_ = 0;   // IF sample waiting for the next tick
  PoleCoef ab_;          // held (A, B)
  uint32_t peak_drive_sq_ = 0, peak_field_sq_ = 0;
  int emu_sat_count_ = 0;
  bool emu_state_sat_ = false, emu_out_sat_ = false;
  TickOut mon_;          // monitor fields as last shown
  Detector detector_;
  Detuning detuning_;
  Emulator emulator_;
};

// min(2^32 - 1, floor((re^2 + im^2) / 2^3)) of 6.8.
uint32_t peak_square(const Cplx& value);

}  // namespace kudu
