// Unit test of kudu_desc_fetch against the specification (5.1, 8.2, 8.4 and its port
// contract) and the model's decode_descriptor / validate_descriptor: a scripted read
// responder with random latency, torn tags, beat errors, aborts and resets; the
// 32-byte aligned status record; the shadow and active sets at the ports.
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkudu_tb_desc_fetch.h"
#include "kudu_model.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

using Words = std::array<uint64_t, 16>;
constexpr int kDescBeats = 16;
constexpr int kDescRefetches = 3;            // spec 8.2: tags unequal after 3 re-reads
constexpr long kWatchdogCycles = 3'000'000;  // the run needs about 0.3 million
constexpr long kJobTimeout = 5000;
constexpr long kDoneWindow = 8;  // last beat to done_o
constexpr int kDataW = 18;       // DATA_W of the data-width fields
constexpr uint32_t kStatusAlign = 32;  // the status record's size and alignment
constexpr int kFields = 27;

struct Job {
  std::string name = "random";
  uint32_t addr = 0;
  std::vector<Words> reads;  // what each successive read returns
  int err_read = -1, err_beat = -1;
  long abort_after = -1;  // cycles after start_i; -1: no abort
  bool abort_hold = false;
  long reset_after = -1;
  kudu::Descriptor desc;  // the whole descriptor of the last read
  Words final_words{};
};

// One accepted read request and the beats still to deliver.
struct Burst {
  long first_beat_at;
  int read_index;
  int next_beat = 0;
};

class Bench {
 public:
  Bench(int argc, char** argv);
  int run();
  VerilatedContext* context() { return ctx_.get(); }

 private:
  void clock();
  template <typename... Args>
  void check(bool ok, const char* fmt, Args... args) {
    checker_.expect(ok, fmt, args...);
  }
  long rnd(long lo, long hi) { return std::uniform_int_distribution<long>(lo, hi)(rng_); }
  bool chance(double prob) { return std::uniform_real_distribution<double>(0, 1)(rng_) < prob; }
  uint32_t r32() { return static_cast<uint32_t>(rng_()); }

  kudu::Descriptor random_desc();
  Words encode(const kudu::Descriptor& desc, bool reserved_noise);
  Job make_job(const std::string& name, const kudu::Descriptor& desc, int torn_reads);
  std::vector<Job> directed();
  void run_job(const Job& job);
  void compare_desc(const char* which, const kudu::Descriptor& want, bool active);

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vkudu_tb_desc_fetch> dut_;
  kudu_unit::Checker checker_;
  kudu_unit::Watchdog watchdog_;
  std::mt19937_64 rng_;
  long cyc_ = 0;
  bool verbose_ = false;
  int axi_aw_ = 32, max_samples_ = 4096;

  // snapshot of the previous cycle for stability checks
  std::vector<uint64_t> prev_shadow_, prev_active_;
  bool prev_load_ = false, have_prev_ = false;
  bool prev_req_valid_ = false;
  uint64_t prev_req_addr_ = 0, prev_req_len_ = 0;

  int jobs_ = 0, accepted_ = 0, torn_ = 0, bus_err_ = 0, len_err_ = 0, align_err_ = 0, status_bad_ = 0;
  int aborts_ = 0, dones_after_abort_ = 0, resets_ = 0, loads_ = 0, exact_poles_ = 0;
  long max_refetch_ = 0;
};

Bench::Bench(int argc, char** argv)
    : ctx_(new VerilatedContext), checker_("unit_desc_fetch", 300), watchdog_(checker_, kWatchdogCycles),
      rng_(0xdf37u) {
  ctx_->commandArgs(argc, argv);
  ctx_->fatalOnError(false);  // an RTL assertion fails the run but does not stop it
  ctx_->errorLimit(1000000);
  checker_.set_kind_cap(3);
  rng_.seed(kudu_unit::plusarg_u64(ctx_.get(), "seed", 0xdf37u));
  dut_.reset(new Vkudu_tb_desc_fetch(ctx_.get()));
  verbose_ = kudu_unit::plusarg_flag(ctx_.get(), "verbose");
}

void Bench::clock() {
  watchdog_.tick();
  kudu_unit::clock_cycle(dut_.get());
  ++cyc_;
}

// The RTL's desc_t fields in a fixed order, the shadow or the active set.
#define DESC_FIELDS(P)                                                                                \
  {d->P##_tag_o,         d->P##_fb_en_o,        d->P##_ff_en_o,      d->P##_cap_en_o,                 \
   d->P##_det_emu_o,     d->P##_emu_ext_o,      d->P##_pole_exact_o, d->P##_fill_len_o,               \
   d->P##_flat_len_o,    d->P##_decay_len_o,    d->P##_sp_base_o,    d->P##_gain_base_o,              \
   d->P##_ff_base_o,     d->P##_ucap_base_o,    d->P##_vcap_base_o,  d->P##_status_base_o,            \
   d->P##_c_o,           d->P##_d_o,            d->P##_u0_o,         d->P##_f_o,                      \
   d->P##_w_half_t_o,    d->P##_detune_start_o, d->P##_fill_slope_o, d->P##_flat_slope_o,             \
   d->P##_ub_o,          d->P##_ub_start_o,     d->P##_ub_len_o}

std::vector<uint64_t> shadow_fields(Vkudu_tb_desc_fetch* d) { return DESC_FIELDS(sh); }
std::vector<uint64_t> active_fields(Vkudu_tb_desc_fetch* d) { return DESC_FIELDS(ac); }

const char* const kFieldNames[kFields] = {
    "tag",       "fb_en",     "ff_en",       "cap_en",       "det_emu",    "emu_ext",    "pole_exact",
    "fill_len",  "flat_len",  "decay_len",   "sp_base",      "gain_base",  "ff_base",    "ucap_base",
    "vcap_base", "status_base", "c",         "d",            "u0",         "f",          "w_half_t",
    "detune_start", "fill_slope", "flat_slope", "ub",        "ub_start",   "ub_len"};

int64_t lane_sext(uint64_t word, int lane, int width) {
  return kudu::sign_extend((word >> (32 * lane)) & 0xFFFFFFFFu, width);
}

// Field-by-field comparison of the RTL's decoded descriptor with the model's decode.
void Bench::compare_desc(const char* which, const kudu::Descriptor& want, bool active) {
  auto* d = dut_.get();
  std::vector<uint64_t> got = active ? active_fields(d) : shadow_fields(d);
  auto cplx_ok = [](uint64_t word, const kudu::Cplx& value, int width) {
    return lane_sext(word, 0, width) == value.re && lane_sext(word, 1, width) == value.im;
  };
  const bool ok[kFields] = {got[0] == want.tag,
                            got[1] == want.fb_en,
                            got[2] == want.ff_en,
                            got[3] == want.cap_en,
                            got[4] == want.det_emu,
                            got[5] == want.emu_ext,
                            got[6] == want.pole_exact,
                            got[7] == want.fill_len,
                            got[8] == want.flat_len,
                            got[9] == want.decay_len,
                            got[10] == want.sp_base,
                            got[11] == want.gain_base,
                            got[12] == want.ff_base,
                            got[13] == want.ucap_base,
                            got[14] == want.vcap_base,
                            got[15] == want.status_base,
                            cplx_ok(got[16], want.c, kDataW),
                            cplx_ok(got[17], want.d, kDataW),
                            cplx_ok(got[18], want.u0, kDataW),
                            cplx_ok(got[19], want.f, 32),
                            lane_sext(got[20], 0, 32) == want.w_half_t,
                            lane_sext(got[21], 0, 32) == want.detune_start,
                            lane_sext(got[22], 0, 32) == want.fill_slope,
                            lane_sext(got[23], 0, 32) == want.flat_slope,
                            cplx_ok(got[24], want.ub, kDataW),
                            got[25] == want.ub_start,
                            got[26] == want.ub_len};
  for (int i = 0; i < kFields; ++i)
    check(ok[i], "%s field %s = 0x%llx differs from the model's decode", which, kFieldNames[i],
          static_cast<unsigned long long>(got[i]));
}

kudu::Descriptor Bench::random_desc() {
  kudu::Descriptor ds;
  ds.tag = r32();
  ds.fb_en = chance(0.7);
  ds.ff_en = chance(0.7);
  ds.cap_en = chance(0.7);
  ds.det_emu = chance(0.5);
  ds.emu_ext = chance(0.5);
  ds.pole_exact = chance(0.5);
  uint32_t max = static_cast<uint32_t>(max_samples_);
  switch (rnd(0, 5)) {
    case 0:
      ds.fill_len = rnd(0, 0xFFFF);
      ds.flat_len = rnd(0, 0xFFFF);
      ds.decay_len = rnd(0, 0xFFFF);
      break;
    case 1:
      ds.fill_len = rnd(0, max);
      ds.flat_len = rnd(0, max - ds.fill_len);
      ds.decay_len = max - ds.fill_len - ds.flat_len + rnd(0, 1);
      break;
    default:
      ds.fill_len = rnd(0, 40);
      ds.flat_len = rnd(0, 40);
      ds.decay_len = rnd(0, 40);
      break;
  }
  uint64_t space = 1ull << axi_aw_;
  auto base = [&](uint32_t align) -> uint32_t {
    uint64_t value;
    if (chance(0.2)) value = space - align * rnd(1, 2 * max);  // near the end of the space
    else value = rng_() % space;
    value &= ~static_cast<uint64_t>(align - 1);
    if (chance(0.05)) value |= 1u << rnd(0, align == kStatusAlign ? 4 : 3);  // misaligned
    if (chance(0.03)) value = r32();                                          // anything, maybe beyond
    return static_cast<uint32_t>(value);
  };
  ds.sp_base = base(8);
  ds.gain_base = base(8);
  ds.ff_base = base(8);
  ds.ucap_base = base(8);
  ds.vcap_base = base(8);
  ds.status_base = base(kStatusAlign);
  auto data = [&]() { return kudu::sign_extend(r32(), kDataW); };
  ds.c = {data(), data()};
  ds.d = {data(), data()};
  ds.u0 = {data(), data()};
  ds.f = {kudu::sign_extend(r32(), 32), kudu::sign_extend(r32(), 32)};
  ds.w_half_t = kudu::sign_extend(r32(), 32);
  ds.detune_start = kudu::sign_extend(r32(), 32);
  ds.fill_slope = kudu::sign_extend(r32(), 32);
  ds.flat_slope = kudu::sign_extend(r32(), 32);
  ds.ub = {data(), data()};
  ds.ub_start = rnd(0, 0xFFFF);
  ds.ub_len = rnd(0, 0xFFFF);
  return ds;
}

// Encoded by the model; with noise, reserved bits and the ignored upper lane bits of the
// data-width fields are set at random, which every decoder must ignore (spec 5).
Words Bench::encode(const kudu::Descriptor& desc, bool reserved_noise) {
  Words words{};
  kudu::encode_descriptor(desc, words.data());
  if (reserved_noise) {
    words[0] |= (rng_() << 38);  // above pole_exact (bit 37)
    words[1] |= (rng_() << 48);
    words[12] |= (rng_() << 32);
    words[13] = rng_();
    words[14] = rng_();
    words[15] |= (rng_() << 32);
    uint64_t upper = ~((1ull << kDataW) - 1) & 0xFFFFFFFFull;
    for (int w : {5, 6, 7, 11}) words[w] ^= (rng_() & (upper | (upper << 32)));
  }
  return words;
}

Job Bench::make_job(const std::string& name, const kudu::Descriptor& desc, int torn_reads) {
  Job job;
  job.name = name;
  job.addr = static_cast<uint32_t>((rng_() % (1ull << axi_aw_)) & ~0x7Full);
  job.desc = desc;
  // Torn reads: word 0 and word 15 carry different tags, the body is a mix of versions.
  for (int i = 0; i < torn_reads; ++i) {
    kudu::Descriptor other = random_desc();
    Words words = encode(other, chance(0.5));
    uint32_t tag_last = r32();
    if (tag_last == (words[0] & 0xFFFFFFFFu)) tag_last ^= 1;
    words[15] = (words[15] & ~0xFFFFFFFFull) | tag_last;
    job.reads.push_back(words);
  }
  job.final_words = encode(desc, chance(0.5));
  if (torn_reads <= kDescRefetches) job.reads.push_back(job.final_words);
  return job;
}

// ---------------------------------------------------------------------------
// Running one fetch
// ---------------------------------------------------------------------------
void Bench::run_job(const Job& job) {
  auto* d = dut_.get();
  checker_.set_context(job.name);
  ++jobs_;
  const int n_reads = static_cast<int>(job.reads.size());
  // Expected outcome.
  int expect_reads = n_reads;
  bool expect_err = job.err_read >= 0 && job.err_read < n_reads;
  if (expect_err) expect_reads = job.err_read + 1;
  bool expect_torn = !expect_err && n_reads == kDescRefetches + 1 &&
                     (job.reads.back()[0] & 0xFFFFFFFFu) != (job.reads.back()[15] & 0xFFFFFFFFu);
  bool whole = !expect_err && !expect_torn;
  kudu::Config cfg;
  kudu::Descriptor want = kudu::decode_descriptor(job.final_words.data(), cfg);
  kudu::FetchResult valid = kudu::validate_descriptor(want, max_samples_, axi_aw_);

  long start = cyc_;
  if (verbose_)
    std::printf("fetch %d %s at %ld: reads %d err %d/%d abort %ld reset %ld whole %d\n", jobs_, job.name.c_str(),
                start, n_reads, job.err_read, job.err_beat, job.abort_after, job.reset_after, whole);
  int reads_seen = 0, dones = 0;
  long last_beat_at = -1, done_at = -1, abort_at = -1;
  std::deque<Burst> bursts;
  bool reset_done = false;
  std::vector<uint64_t> shadow_at_abort;
  long reset_until = -1;

  for (long step = 0;; ++step) {
    long c = cyc_;
    // ----- drive -----
    const bool in_reset = reset_until > c;
    // Reset in the middle of the fetch: rst_ni falls and rises away from the edge.
    if (in_reset) kudu_unit::assert_reset(d);
    else if (!d->rst_ni) kudu_unit::release_reset(d);
    d->start_i = step == 0;
    d->addr_i = job.addr;
    bool abort_now = job.abort_after >= 0 && step >= job.abort_after && (job.abort_hold || step == job.abort_after);
    d->abort_i = abort_now;
    if (abort_now && abort_at < 0) {
      abort_at = c;
      ++aborts_;
    }
    d->rd_req_ready_i = chance(0.6);
    // Beats: in order, random gaps, never back-pressured by the client.
    d->rd_beat_valid_i = 0;
    d->rd_beat_last_i = 0;
    d->rd_beat_err_i = 0;
    d->rd_beat_data_i = rng_();
    if (!bursts.empty() && c >= bursts.front().first_beat_at && chance(0.7) && !in_reset) {
      Burst& burst = bursts.front();
      d->rd_beat_valid_i = 1;
      d->rd_beat_data_i = job.reads[std::min(burst.read_index, n_reads - 1)][burst.next_beat];
      d->rd_beat_last_i = burst.next_beat == kDescBeats - 1;
      d->rd_beat_err_i = burst.read_index == job.err_read && burst.next_beat == job.err_beat;
      if (++burst.next_beat == kDescBeats) {
        last_beat_at = c;
        bursts.pop_front();
      }
    }
    // load_active_i at random, mostly once the fetch is done.
    d->load_active_i = !in_reset && chance(done_at >= 0 ? 0.05 : 0.01);
    if (d->load_active_i) ++loads_;
    d->eval();

    // ----- check -----
    if (!in_reset) {
      std::vector<uint64_t> shadow = shadow_fields(d), active = active_fields(d);
      // active changes only in the cycle after load_active_i, and then to the shadow whole.
      if (have_prev_) {
        if (prev_load_) check(active == prev_shadow_, "active set is not the shadow after a load");
        else check(active == prev_active_, "active set changed without load_active_i");
      }
      // Request: ARLEN 15 at the given address, payload held while not accepted.
      if (prev_req_valid_)
        check(d->rd_req_valid_o && d->rd_req_addr_o == prev_req_addr_ && d->rd_req_len_o == prev_req_len_,
              "read request dropped or changed before it was accepted");
      if (d->rd_req_valid_o) {
        uint64_t mask = axi_aw_ >= 64 ? ~0ull : ((1ull << axi_aw_) - 1);
        check(d->rd_req_len_o == kDescBeats - 1, "read length %u, expected 15", d->rd_req_len_o);
        check(d->rd_req_addr_o == (job.addr & mask), "read address 0x%llx, expected 0x%08x",
              static_cast<unsigned long long>(d->rd_req_addr_o), job.addr);
        check((d->rd_req_addr_o & 0x7F) == 0, "read address not 128-byte aligned");
        bool new_req = !prev_req_valid_;
        if (new_req) {
          check(abort_at < 0 || c <= abort_at, "new read request after abort_i");
        }
        if (d->rd_req_ready_i) {
          check(reads_seen < expect_reads || abort_at >= 0, "read %d, expected %d reads", reads_seen + 1,
                expect_reads);
          check(dones == 0, "read request after done_o");
          bursts.push_back({c + rnd(1, 40), reads_seen});
          ++reads_seen;
        }
      }
      prev_req_valid_ = d->rd_req_valid_o && !d->rd_req_ready_i;
      prev_req_addr_ = d->rd_req_addr_o;
      prev_req_len_ = d->rd_req_len_o;
      // done_o and result.
      if (d->done_o) {
        ++dones;
        check(dones == 1, "second done_o for one start");
        if (abort_at >= 0) {
          ++dones_after_abort_;
        } else {
          done_at = c;
          check(reads_seen == expect_reads && bursts.empty(),
                "done after %d reads with %zu bursts open, expected %d reads", reads_seen, bursts.size(),
                expect_reads);
          check(c >= last_beat_at && c <= last_beat_at + kDoneWindow, "done_o at %ld, last beat at %ld", c,
                last_beat_at);
          check(d->res_bus_err_o == expect_err, "result bus_err %d, expected %d", d->res_bus_err_o, expect_err);
          if (!expect_err)
            check(d->res_torn_o == expect_torn, "result torn %d, expected %d", d->res_torn_o, expect_torn);
          if (whole) {
            check(d->res_len_err_o == valid.len_err && d->res_align_err_o == valid.align_err &&
                      d->res_status_ok_o == valid.status_ok,
                  "result len_err %d align_err %d status_ok %d, model %d %d %d "
                  "(lens %u/%u/%u, status base 0x%08x, aw %d)",
                  d->res_len_err_o, d->res_align_err_o, d->res_status_ok_o, valid.len_err, valid.align_err,
                  valid.status_ok, want.fill_len, want.flat_len, want.decay_len, want.status_base, axi_aw_);
            if (valid.ok()) ++accepted_;
            if (valid.len_err) ++len_err_;
            if (valid.align_err) ++align_err_;
            if (!valid.status_ok) ++status_bad_;
            if (want.pole_exact) ++exact_poles_;
          }
          if (expect_torn) ++torn_;
          if (expect_err) ++bus_err_;
          max_refetch_ = std::max<long>(max_refetch_, reads_seen - 1);
        }
      }
      // The shadow after done: the model's decode of the whole read, stable from then on.
      if (done_at >= 0 && c > done_at && !reset_done) {
        if (whole) compare_desc("shadow", want, false);
        else check(shadow == prev_shadow_, "shadow changed after done_o");
      }
      // After an abort the result is dropped: the shadow does not move (a beat in the
      // abort's own cycle may still land).
      if (abort_at >= 0 && c == abort_at + 1) shadow_at_abort = shadow;
      if (abort_at >= 0 && c > abort_at + 1 && done_at < 0)
        check(shadow == shadow_at_abort, "shadow changed after abort_i");
      prev_shadow_ = shadow;
      prev_active_ = active;
      prev_load_ = d->load_active_i;
      have_prev_ = true;
    } else {
      have_prev_ = false;
      prev_req_valid_ = false;
    }

    clock();

    // Reset in the middle of the fetch: the responder is reset with the block.
    if (job.reset_after >= 0 && step == job.reset_after && !reset_done) {
      reset_done = true;
      ++resets_;
      reset_until = cyc_ + 3;
      bursts.clear();
      continue;
    }
    if (reset_done) {
      if (cyc_ >= reset_until + 30) {
        check(!d->rd_req_valid_o && !d->done_o, "read port or done active after reset");
        if (cyc_ >= reset_until + 60) break;
      } else if (cyc_ >= reset_until) {
        check(!d->rd_req_valid_o && !d->done_o, "read port or done active after reset");
      }
      continue;
    }
    bool quiet = bursts.empty() && !d->rd_req_valid_o;
    if (abort_at >= 0 && quiet && c > abort_at + 60 && c > last_beat_at + kDoneWindow + 2) break;
    if (done_at >= 0 && c > done_at + rnd(5, 40)) break;
    if (cyc_ - start > kJobTimeout) {
      check(false, "fetch did not finish within %ld cycles (reads %d, dones %d)", kJobTimeout, reads_seen, dones);
      reset_until = cyc_ + 3;  // recover
      reset_done = true;
      bursts.clear();
    }
  }
  if (job.abort_after < 0 && job.reset_after < 0) check(dones == 1, "%d done_o strobes for one fetch", dones);
  if (verbose_ && abort_at >= 0)
    std::printf("  abort at step %ld (hold %d): %d reads issued, %d done\n", abort_at - start, job.abort_hold,
                reads_seen, dones);
}

std::vector<Job> Bench::directed() {
  std::vector<Job> list;
  auto valid_desc = [&]() {
    kudu::Descriptor ds = random_desc();
    ds.fill_len = 10;
    ds.flat_len = 20;
    ds.decay_len = 5;
    ds.fb_en = ds.ff_en = ds.cap_en = true;
    ds.sp_base = 0x1000;
    ds.gain_base = 0x2000;
    ds.ff_base = 0x3000;
    ds.ucap_base = 0x4000;
    ds.vcap_base = 0x5000;
    ds.status_base = 0x6000;
    return ds;
  };
  list.push_back(make_job("basic", valid_desc(), 0));
  for (bool exact : {false, true}) {
    kudu::Descriptor ds = valid_desc();
    ds.pole_exact = exact;
    list.push_back(make_job(exact ? "pole_exact_set" : "pole_exact_clear", ds, 0));
  }
  // Tag tear: N unequal reads, accepted after N re-fetches; torn after exactly 3.
  for (int torn : {1, 2, 3, 4}) list.push_back(make_job("tag_tear", valid_desc(), torn));
  // A beat error anywhere: bus_err, no re-fetch, also on a re-fetch.
  for (int beat : {0, 1, 7, 14, 15}) {
    Job job = make_job("beat_error", valid_desc(), 0);
    job.err_read = 0;
    job.err_beat = beat;
    list.push_back(job);
  }
  {
    Job job = make_job("beat_error_on_refetch", valid_desc(), 2);
    job.err_read = 1;
    job.err_beat = 9;
    list.push_back(job);
  }
  // Validation corners (spec 8.4), expected from the model.
  uint32_t max = static_cast<uint32_t>(max_samples_);
  uint64_t space = 1ull << axi_aw_;
  auto with = [&](const char* name, auto edit) {
    kudu::Descriptor ds = valid_desc();
    edit(ds);
    list.push_back(make_job(name, ds, 0));
  };
  with("len_zero", [](kudu::Descriptor& ds) { ds.fill_len = ds.flat_len = ds.decay_len = 0; });
  with("len_max", [&](kudu::Descriptor& ds) {
    ds.fill_len = 1;
    ds.flat_len = max - 2;
    ds.decay_len = 1;
  });
  with("len_max_plus_1", [&](kudu::Descriptor& ds) {
    ds.fill_len = 1;
    ds.flat_len = max - 1;
    ds.decay_len = 1;
  });
  with("len_decay_only_max", [&](kudu::Descriptor& ds) {
    ds.fill_len = 0;
    ds.flat_len = 0;
    ds.decay_len = max;
  });
  with("len_all_ffff", [](kudu::Descriptor& ds) { ds.fill_len = ds.flat_len = ds.decay_len = 0xFFFF; });
  for (uint32_t off : {1u, 4u}) {
    with("sp_misaligned", [&](kudu::Descriptor& ds) { ds.sp_base += off; });
    with("gain_misaligned", [&](kudu::Descriptor& ds) { ds.gain_base += off; });
    with("ff_misaligned", [&](kudu::Descriptor& ds) { ds.ff_base += off; });
    with("ucap_misaligned", [&](kudu::Descriptor& ds) { ds.ucap_base += off; });
    with("vcap_misaligned", [&](kudu::Descriptor& ds) { ds.vcap_base += off; });
    with("sp_misaligned_fb_off", [&](kudu::Descriptor& ds) {
      ds.sp_base += off;
      ds.gain_base += off;
      ds.fb_en = false;
    });
    with("ff_misaligned_ff_off", [&](kudu::Descriptor& ds) {
      ds.ff_base += off;
      ds.ff_en = false;
    });
    with("cap_misaligned_cap_off", [&](kudu::Descriptor& ds) {
      ds.ucap_base += off;
      ds.vcap_base += off;
      ds.cap_en = false;
    });
  }
  // The status record is 32 bytes at a 32-byte aligned base: 8- and 16-byte
  // alignment is not enough; its last byte must lie below 2^AXI_AW.
  with("status_8_aligned", [](kudu::Descriptor& ds) { ds.status_base += 8; });
  with("status_16_aligned", [](kudu::Descriptor& ds) { ds.status_base += 16; });
  with("status_24_aligned", [](kudu::Descriptor& ds) { ds.status_base += 24; });
  with("status_32_aligned", [](kudu::Descriptor& ds) { ds.status_base += 32; });
  with("status_misaligned_and_len", [](kudu::Descriptor& ds) {
    ds.status_base += 16;
    ds.decay_len = 0xFFFF;
  });
  with("status_at_end", [&](kudu::Descriptor& ds) { ds.status_base = static_cast<uint32_t>(space - 32); });
  with("status_16_before_end", [&](kudu::Descriptor& ds) { ds.status_base = static_cast<uint32_t>(space - 16); });
  with("status_beyond", [&](kudu::Descriptor& ds) { ds.status_base = static_cast<uint32_t>(space); });
  // Buffer end at and beyond 2^AXI_AW, per buffer.
  for (int beyond : {0, 1}) {
    auto end_base = [&](uint32_t words) { return static_cast<uint32_t>(space - 8ull * words + 8ull * beyond); };
    with(beyond ? "sp_beyond_end" : "sp_at_end", [&](kudu::Descriptor& ds) { ds.sp_base = end_base(ds.n_tab()); });
    with(beyond ? "gain_beyond_end" : "gain_at_end",
         [&](kudu::Descriptor& ds) { ds.gain_base = end_base(ds.n_tab()); });
    with(beyond ? "ff_beyond_end" : "ff_at_end", [&](kudu::Descriptor& ds) { ds.ff_base = end_base(ds.n_tab()); });
    with(beyond ? "ucap_beyond_end" : "ucap_at_end",
         [&](kudu::Descriptor& ds) { ds.ucap_base = end_base(ds.n_all()); });
    with(beyond ? "vcap_beyond_end" : "vcap_at_end",
         [&](kudu::Descriptor& ds) { ds.vcap_base = end_base(ds.n_all()); });
    with(beyond ? "ff_beyond_end_ff_off" : "ff_at_end_ff_off", [&](kudu::Descriptor& ds) {
      ds.ff_base = end_base(ds.n_tab());
      ds.ff_en = false;
    });
  }
  with("zero_tables_all_off", [](kudu::Descriptor& ds) {
    ds.fb_en = ds.ff_en = ds.cap_en = false;
    ds.sp_base = ds.ff_base = ds.ucap_base = 3;
  });
  // Abort mid-fetch, with and without tears; reset mid-fetch.
  for (long after : {1L, 5L, 20L, 45L}) {
    for (int torn : {0, 2}) {
      Job job = make_job("abort_mid_fetch", valid_desc(), torn);
      job.abort_after = after;
      job.abort_hold = after % 2;
      list.push_back(job);
    }
    Job reset = make_job("reset_mid_fetch", valid_desc(), after % 3);
    reset.reset_after = after;
    list.push_back(reset);
    list.push_back(make_job("after_reset", valid_desc(), 0));
  }
  return list;
}

int Bench::run() {
  auto* d = dut_.get();
  d->clk_i = 0;
  d->start_i = 0;
  d->abort_i = 0;
  d->rd_beat_valid_i = 0;
  d->load_active_i = 0;
  kudu_unit::assert_reset(d);
  axi_aw_ = d->param_axi_aw_o;
  max_samples_ = d->param_max_samples_o;
  for (int i = 0; i < 4; ++i) clock();
  kudu_unit::release_reset(d);

  std::vector<Job> plan = directed();
  for (int i = 0; i < 300; ++i) {
    int torn = chance(0.2) ? static_cast<int>(rnd(1, 4)) : 0;
    Job job = make_job("random", random_desc(), torn);
    if (chance(0.1)) {
      job.err_read = static_cast<int>(rnd(0, static_cast<long>(job.reads.size()) - 1));
      job.err_beat = static_cast<int>(rnd(0, kDescBeats - 1));
    }
    if (chance(0.08)) {
      job.abort_after = rnd(1, 60);
      job.abort_hold = chance(0.5);
    } else if (chance(0.04)) {
      job.reset_after = rnd(1, 60);
    }
    plan.push_back(job);
  }
  size_t done = 0;
  for (const Job& job : plan) {
    // Idle gap between fetches, with random load_active_i.
    checker_.set_context("between fetches");
    for (long gap = rnd(1, 20); gap > 0; --gap) {
      d->start_i = 0;
      d->abort_i = 0;
      d->rd_beat_valid_i = 0;
      d->load_active_i = chance(0.1);
      d->eval();
      if (have_prev_) {
        std::vector<uint64_t> shadow = shadow_fields(d), active = active_fields(d);
        if (prev_load_) check(active == prev_shadow_, "active set is not the shadow after a load");
        else check(active == prev_active_, "active set changed without load_active_i");
        check(shadow == prev_shadow_, "shadow changed between fetches");
        check(!d->rd_req_valid_o && !d->done_o, "read request or done_o while idle");
        prev_shadow_ = shadow;
        prev_active_ = active;
        prev_load_ = d->load_active_i;
      }
      clock();
    }
    run_job(job);
    ++done;
  }
  checker_.set_context("");
  checker_.expect_no_rtl_errors(ctx_.get());
  dut_->final();
  std::printf("MEASURED desc_fetch_aw%d_fetches %d (accepted %d, torn %d, bus_err %d, len_err %d, align_err %d, "
              "status not ok %d, exact pole %d, aborted %d, reset %d)\n",
              axi_aw_, jobs_, accepted_, torn_, bus_err_, len_err_, align_err_, status_bad_, exact_poles_, aborts_,
              resets_);
  std::printf("MEASURED desc_fetch_aw%d_max_refetches %ld (spec limit %d)\n", axi_aw_, max_refetch_, kDescRefetches);
  std::printf("MEASURED desc_fetch_aw%d_done_after_abort %d of %d aborts\n", axi_aw_, dones_after_abort_, aborts_);
  check(done == plan.size(), "every fetch ran (%zu of %zu)", done, plan.size());
  check(checker_.checks() > 10000, "more than 10000 checks (%ld)", checker_.checks());
  return checker_.finish("AXI_AW=" + std::to_string(axi_aw_) + " MAX_SAMPLES=" + std::to_string(max_samples_) + ", " +
                         std::to_string(done) + " fetches");
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  // Coverage builds write their data on every way out (tb/coverage/coverage_write.h);
  // Checker::finish writes it at the end.
  kudu_cov::arm(bench.context());
  return bench.run();
}
